package mtm_tb_pkg;

  import mtm_pkg::*;

  // counter indices
  localparam int IngCounters = 14;
  localparam int EgrCounters = 6;

  localparam int CntResetDiscard = 0;
  localparam int CntTruncated = 1;
  localparam int CntRingDrop = 2;
  localparam int CntPoolFull = 3;
  localparam int CntBeFull = 4;
  localparam int CntSchedFull = 5;
  localparam int CntBadStream = 6;
  localparam int CntBadDest = 7;
  localparam int CntBadTkeep = 8;
  localparam int CntOversize = 9;
  localparam int CntRunt = 10;
  localparam int CntFcsError = 11;
  localparam int CntStagingFull = 12;
  localparam int CntFrameIn = 13;

  localparam int CntTooLong = 0;
  localparam int CntUnderrun = 1;
  localparam int CntCtSkipped = 2;
  localparam int CntCtErrored = 3;
  localparam int CntFrameOut = 4;
  localparam int CntMcDrop = 5;

  // register map
  localparam int unsigned RegId = 'h0000;
  localparam int unsigned RegBuild = 'h0004;
  localparam int unsigned RegIngressEn = 'h0008;
  localparam int unsigned RegEgressEn = 'h000C;
  localparam int unsigned RegRingCfg = 'h001C;
  localparam int unsigned RegRingStatus = 'h0020;
  localparam int unsigned RegRingWatermark = 'h0024;
  localparam int unsigned RegDescWatermark = 'h0028;
  localparam int unsigned RegStream = 'h0100;
  localparam int unsigned RegIngCounter = 'h1000;
  localparam int unsigned RegEgrCounter = 'h1040;
  localparam int unsigned RegPortStride = 'h80;
  localparam word_t IdValue = 32'h4D54_4D01;

  // line timing in picoseconds
  localparam int CyclePs = 15625;
  localparam int WordPs = 32000;
  localparam int BytePs = 8000;
  localparam int GapBytes = 20;
  localparam int IdleCredit = WordPs + CyclePs - 1;

  // per-frame directives
  localparam int MustAny = 0;
  localparam int MustDeliver = 1;
  localparam int MustSkip = 2;

  // error kinds for generated traffic
  localparam int ErrNone = 0;
  localparam int ErrFcs = 1;
  localparam int ErrRunt = 2;
  localparam int ErrLong = 3;
  localparam int ErrKeep = 4;

  function automatic string ing_counter_name(int index);
    case (index)
      CntResetDiscard: return "reset_discard";
      CntTruncated: return "truncated";
      CntRingDrop: return "ring_drop";
      CntPoolFull: return "pool_full";
      CntBeFull: return "be_full";
      CntSchedFull: return "sched_full";
      CntBadStream: return "bad_stream";
      CntBadDest: return "bad_dest";
      CntBadTkeep: return "bad_tkeep";
      CntOversize: return "oversize";
      CntRunt: return "runt";
      CntFcsError: return "fcs_error";
      CntStagingFull: return "staging_full";
      default: return "frame_in";
    endcase
  endfunction

  function automatic string egr_counter_name(int index);
    case (index)
      CntTooLong: return "too_long";
      CntUnderrun: return "underrun";
      CntCtSkipped: return "ct_skipped";
      CntCtErrored: return "ct_errored";
      CntMcDrop: return "mc_drop";
      default: return "frame_out";
    endcase
  endfunction

  function automatic bit keep_is_tail(keep_t keep);
    return keep == 4'b0001 || keep == 4'b0011 || keep == 4'b0111 || keep == 4'b1111;
  endfunction

  typedef class mtm_ref_model;
  typedef class mtm_mc_frame;

  class mtm_log;
    static int errors = 0;
    static int max_errors = 20;
    static longint now = 0;

    static function void error(string msg);
      errors++;
      $display("ERROR cycle %0d: %0s", now, msg);
      if (errors >= max_errors) $fatal(1, "stopping after %0d errors", errors);
    endfunction

    static function void info(string msg);
      $display("cycle %0d: %0s", now, msg);
    endfunction
  endclass

  class mtm_frame;
    static int unsigned next_id = 1;

    int unsigned id;
    int src;
    portmap_t dest;
    bit cls;
    int stream;
    bit fcs_error;
    byte unsigned data[];
    int bad_keep_beat = -1;
    keep_t bad_keep;
    int phase_ps = -1;
    int word_ps = WordPs;
    int gap_ps = 0;
    int stall_beat = -1;
    int stall_cycles = 0;
    int slow_beat = -1;
    int slow_word_ps = WordPs;

    // the cycle in which each beat is accepted, in place of the line timing when it is set
    longint accept_at[$];

    // source port and identifier are placed in bytes 0 to 5
    function new(int src, portmap_t dest, bit cls, int stream, int length);
      this.id = next_id++;
      this.src = src;
      this.dest = dest;
      this.cls = cls;
      this.stream = stream;
      data = new[length];
      foreach (data[i]) data[i] = 8'($urandom);
      if (length > 0) data[0] = 8'(src);
      if (length > 1) data[1] = cls ? 8'hC5 : 8'hB5;
      for (int i = 0; i < 4; i++) if (length > 2 + i) data[2+i] = 8'(id >> (8 * i));
    endfunction

    function int beats();
      return (data.size() + WordBytes - 1) / WordBytes;
    endfunction

    // time of one beat at the ingress, slower from slow_beat on when it is set
    function int beat_ps(int index);
      return (slow_beat >= 0 && index >= slow_beat) ? slow_word_ps : word_ps;
    endfunction

    function int length();
      return data.size();
    endfunction

    function void beat(int index, output word_t word, output keep_t keep, output bit last);
      int remain;
      word   = $urandom;
      remain = data.size() - WordBytes * index;
      for (int b = 0; b < WordBytes; b++) if (b < remain) word[8*b+:8] = data[WordBytes*index+b];
      keep = (remain >= WordBytes) ? 4'hF : keep_t'((1 << remain) - 1);
      if (index == bad_keep_beat) keep = bad_keep;
      last = (index == beats() - 1);
    endfunction

    function string describe();
      return $sformatf(
          "frame %0d src %0d dest %b %0s stream %0d len %0d%0s%0s",
          id,
          src,
          dest,
          cls ? "sched" : "be",
          stream,
          data.size(),
          fcs_error ? " fcs" : "",
          bad_keep_beat >= 0 ? $sformatf(
              " keep %b@%0d", bad_keep, bad_keep_beat
          ) : ""
      );
    endfunction
  endclass

  class mtm_flow;
    bit cls;
    int stream;
    int dest_mode;
    portmap_t dest;
    int len_min;
    int len_max;
    int weight = 1;

    function new(bit cls, int stream, int dest_mode, portmap_t dest, int len_min, int len_max);
      this.cls = cls;
      this.stream = stream;
      this.dest_mode = dest_mode;
      this.dest = dest;
      this.len_min = len_min;
      this.len_max = len_max;
    endfunction
  endclass

  // dest_mode values
  localparam int DestFixed = 0;
  localparam int DestOthers = 1;
  localparam int DestInSet = 2;
  localparam int DestHot = 3;

  class mtm_traffic;
    int port;
    mtm_flow flows[$];
    int load_percent = 100;
    int err_percent = 0;
    bit random_phase = 1;
    int frames_left = -1;
    bit active = 1;

    // lengths and destination draws laid down in advance, so that a run can be repeated
    int plan_length[$];
    int plan_draw[$];
    static int hot_port = 0;
    static int hot_weight = 1;

    function new(int port);
      this.port = port;
    endfunction

    // the hot output weighs hot_weight, every other output but the source one
    function portmap_t hot_dest(int draw);
      int pick;
      pick = draw % (NumPorts - 1 + ((hot_port != port) ? hot_weight - 1 : 0));
      if (hot_port != port) begin
        if (pick < hot_weight) return portmap_t'(1) << hot_port;
        pick -= hot_weight;
      end
      for (int i = 0; i < NumPorts; i++) begin
        if (i == port || i == hot_port) continue;
        if (pick == 0) return portmap_t'(1) << i;
        pick--;
      end
      return '0;
    endfunction

    function void add(mtm_flow flow);
      flows.push_back(flow);
    endfunction

    function portmap_t pick_dest(mtm_flow flow);
      int choice;
      int count;
      case (flow.dest_mode)
        DestFixed: return flow.dest;
        DestOthers: begin
          choice = $urandom_range(0, NumPorts - 2);
          if (choice >= port) choice++;
          return portmap_t'(1) << choice;
        end
        default: begin
          count  = $countones(flow.dest);
          choice = $urandom_range(0, count - 1);
          for (int i = 0; i < NumPorts; i++) begin
            if (flow.dest[i]) begin
              if (choice == 0) return portmap_t'(1) << i;
              choice--;
            end
          end
          return '0;
        end
      endcase
    endfunction

    function mtm_frame next();
      mtm_flow flow;
      mtm_frame frame;
      int total;
      int pick;
      int length;
      int kind;
      int draw;
      total = 0;
      foreach (flows[i]) total += flows[i].weight;
      pick = $urandom_range(0, total - 1);
      flow = flows[0];
      foreach (flows[i]) begin
        if (pick < flows[i].weight) begin
          flow = flows[i];
          break;
        end
        pick -= flows[i].weight;
      end

      length = $urandom_range(flow.len_min, flow.len_max);
      draw   = 0;
      if (flow.dest_mode == DestHot) begin
        if (plan_length.size() > 0) begin
          length = plan_length.pop_front();
          draw   = plan_draw.pop_front();
        end else begin
          draw = int'($urandom_range(0, 1 << 30));
        end
      end
      kind = ErrNone;
      if (err_percent > 0 && $urandom_range(0, 99) < err_percent)
        kind = $urandom_range(ErrFcs, ErrKeep);
      if (kind == ErrRunt) length = $urandom_range(24, MinFrameBytes - 1);
      if (kind == ErrLong) length = flow.len_max + $urandom_range(4, 80);
      // the length of a frame with a bad tkeep is not defined, so it stays clear of both limits
      if (kind == ErrKeep && length < MinFrameBytes + WordBytes) length = MinFrameBytes + WordBytes;
      if (kind == ErrKeep && length > MaxFrameBytes - WordBytes) length = MaxFrameBytes - WordBytes;

      frame = new(port, (flow.dest_mode == DestHot) ? hot_dest(draw) : pick_dest(flow), flow.cls,
                  flow.stream, length);
      if (kind == ErrFcs) frame.fcs_error = 1;
      if (kind == ErrKeep) begin
        frame.bad_keep_beat = $urandom_range(2, frame.beats() - 1);
        frame.bad_keep = (frame.bad_keep_beat == frame.beats() - 1) ? 4'b0101 : 4'b0111;
      end
      if (random_phase) frame.phase_ps = $urandom_range(0, CyclePs - 1);
      if (load_percent < 100)
        frame.gap_ps = (length + GapBytes) * BytePs * (100 - load_percent) / load_percent;
      if (frames_left > 0) frames_left--;
      return frame;
    endfunction

    function bit has_next();
      return active && frames_left != 0 && flows.size() > 0;
    endfunction
  endclass

  // line-rate ingress MAC, never waits for tready
  class mtm_ingress_mac;
    int port;
    mtm_frame queue[$];
    mtm_frame current;
    int beat_index;
    int credit;
    bit stalled;
    bit force_beat;

    // the cycle in which the beat of this step is accepted
    longint cycle;

    bit valid;
    word_t data;
    keep_t keep;
    bit last;
    ing_user_t user;

    function new(int port);
      this.port = port;
      credit = IdleCredit;
      valid = 0;
      data = '0;
      keep = '0;
      last = 0;
      user = '0;
    endfunction

    function bit idle();
      return current == null && queue.size() == 0;
    endfunction

    function void beat_out();
      valid = 1;
      current.beat(beat_index, data, keep, last);
      user = ing_user_t'($urandom);
      if (beat_index == 0) begin
        user.dest = current.dest;
        user.cls = class_e'(current.cls);
        user.stream = stream_t'(current.stream);
      end
      if (last) user.fcs_error = current.fcs_error;
    endfunction

    function void idle_out();
      valid = 0;
      data  = $urandom;
      keep  = keep_t'($urandom);
      last  = 1'($urandom);
      user  = ing_user_t'($urandom);
    endfunction

    // beats on the cycles of accept_at
    function void step_timed();
      if (current == null) begin
        if (cycle > queue[0].accept_at[0])
          mtm_log::error($sformatf("ingress %0d: %0s missed its first cycle %0d", port,
                                   queue[0].describe(), queue[0].accept_at[0]));
        if (cycle < queue[0].accept_at[0]) begin
          idle_out();
          return;
        end
        current = queue.pop_front();
        beat_index = 0;
      end
      if (cycle > current.accept_at[beat_index])
        mtm_log::error($sformatf("ingress %0d: beat %0d of %0s missed its cycle %0d", port,
                                 beat_index, current.describe(), current.accept_at[beat_index]));
      if (cycle < current.accept_at[beat_index]) begin
        idle_out();
        return;
      end
      beat_out();
      if (last) current = null;
      else beat_index++;
    endfunction

    function void step();
      int bytes_last;
      credit += CyclePs;
      if ((current != null) ? current.accept_at.size() > 0 :
          queue.size() > 0 && queue[0].accept_at.size() > 0) begin
        credit = IdleCredit;
        step_timed();
        force_beat = 0;
        return;
      end

      // frame start, a requested phase only ever delays it
      if (current == null) begin
        if (queue.size() > 0 && (credit >= WordPs || force_beat)) begin
          current = queue.pop_front();
          beat_index = 0;
          stalled = 0;
          if (current.phase_ps >= 0 && !force_beat) begin
            if (credit >= WordPs + current.phase_ps) credit = WordPs + current.phase_ps;
            else credit = WordPs + current.phase_ps - CyclePs;
          end
        end else if (credit > IdleCredit) begin
          credit = IdleCredit;
        end
      end

      if (current != null && beat_index == current.stall_beat && !stalled) begin
        credit -= current.stall_cycles * CyclePs;
        stalled = 1;
      end

      // beat or idle
      if (current != null && (credit >= current.beat_ps(beat_index) || force_beat)) begin
        if (credit < current.beat_ps(beat_index)) credit = current.beat_ps(beat_index);
        beat_out();
        credit -= current.beat_ps(beat_index);
        if (last) begin
          bytes_last = current.length() - WordBytes * beat_index;
          credit -= GapBytes * BytePs + current.gap_ps - (WordBytes - bytes_last) * BytePs;
          current = null;
        end else begin
          beat_index++;
        end
      end else begin
        idle_out();
      end
      force_beat = 0;
    endfunction
  endclass

  class mtm_egress_frame;
    int port;
    word_t words[$];
    keep_t keeps[$];
    egr_user_t users[$];
    longint first_valid;
    longint end_cycle;

    // first cycle each beat was presented and the cycle it was taken
    longint offered[$];
    longint taken[$];

    // beats presented after their due cycle of Underrun
    int late_beats;
    int first_late = -1;
    longint first_late_due;

    function string late_text();
      if (first_late < 0) return "no beat late";
      return $sformatf("%0d beats late, first beat %0d presented in %0d, due by %0d", late_beats,
                       first_late, offered[first_late], first_late_due);
    endfunction
  endclass

  // beat k is due ceil(2.048 k) cycles after the beat taken at the restart of the count
  function automatic int due_offset(int beats);
    return (256 * beats + 124) / 125;
  endfunction

  // start rule of scheduled frames
  localparam int SchedReserveLag = 1;
  localparam int SchedStartLag = 11;
  localparam int SchedOpenLag = 8;
  localparam int SchedAgeOrigin = 2;
  localparam int SchedOpenLatency = SchedReserveLag + SchedStartLag;
  localparam int SchedNoWaitGap = 10;

  function automatic longint sched_reserve_cycle(longint first_cycle);
    return first_cycle + longint'(SchedReserveLag);
  endfunction

  // first beat of a frame reserved in cycle reserve whose gate window opened in cycle open_from
  function automatic longint sched_first_beat(longint reserve, longint open_from);
    longint by_reserve = reserve + longint'(SchedStartLag);
    longint by_gate = open_from + longint'(SchedOpenLag);
    return (by_reserve > by_gate) ? by_reserve : by_gate;
  endfunction

  function automatic int sched_decision_age(longint reserve, longint decision);
    return int'(decision - reserve - longint'(SchedAgeOrigin));
  endfunction

  // data words written at decision age a, 1 + floor(125 (a - 3) / 256)
  function automatic int sched_start_words(int age);
    int scaled = 125 * (age - 3);
    return 1 + ((scaled >= 0) ? scaled / 256 : -((255 - scaled) / 256));
  endfunction

  // line-rate egress MAC with optional backpressure
  class mtm_egress_mac;
    int port;
    int credit;
    bit busy;
    bit ready;
    int backpressure_percent = 0;
    bit random_phase = 1;
    mtm_egress_frame current;
    mtm_egress_frame last_frame;
    longint first_valid;
    int frames_out;
    int underrun_frames;
    int late_beats;

    // a fast MAC takes a beat in every cycle, and the stall plan holds tready low for
    // stall_for[i] cycles from the cycle after beat stall_at[i] - 1 of the next frame is taken
    bit fast;
    int stall_at[$];
    int stall_for[$];
    int stall_left;

    // the hold plan keeps tready low for beat hold_at[i] of the next frame until the beat has been
    // presented in hold_for[i] cycles, and takes it in the cycle after
    int hold_at[$];
    int hold_for[$];
    longint sampled;

    // due counts of Underrun, started at the first beat and restarted at every beat held two
    // cycles or more, where a beat is due by the latest cycle that any of them gives
    longint due_from[$];
    int due_beat[$];
    longint offer;

    // line occupancy of every frame, logged for the gate checks
    typedef struct {
      longint first_valid;
      longint first_taken;
      longint last_cycle;
      longint free_ps;
      longint start_ps;
      longint end_ps;
      int bytes;
    } wire_t;
    bit log_wire;
    longint line_free_ps;
    wire_t line_entry;
    wire_t wire_log[$];

    function new(int port);
      this.port = port;
      abort();
      ready = 1;
    endfunction

    // The line clock is locked to the block clock, so a cycle is 15,625 ps and a byte 8,000 ps of
    // the same time. A frame goes on the line at the start of the cycle that takes its first beat,
    // or when the previous gap ends, and a late last beat holds back its own bytes and the gap.
    function void log_line(longint now, keep_t tkeep);
      longint tail;
      line_entry.bytes = 0;
      foreach (current.keeps[i]) line_entry.bytes += $countones(current.keeps[i]);
      line_entry.last_cycle = now;
      line_entry.end_ps = line_entry.start_ps + longint'(line_entry.bytes + GapBytes) * BytePs;
      tail = (now + 1) * CyclePs + longint'($countones(tkeep) + 12) * BytePs;
      if (tail > line_entry.end_ps) line_entry.end_ps = tail;
      line_free_ps = line_entry.end_ps;
      if (log_wire) wire_log.push_back(line_entry);
    endfunction

    function void abort();
      busy = 0;
      current = null;
      first_valid = -1;
      offer = -1;
      credit = IdleCredit;
      stall_left = 0;
      hold_at.delete();
      hold_for.delete();
    endfunction

    function void plan_stall(int beat, int cycles);
      stall_at.push_back(beat);
      stall_for.push_back(cycles);
    endfunction

    function void plan_hold(int beat, int cycles);
      hold_at.push_back(beat);
      hold_for.push_back(cycles);
    endfunction

    function string describe();
      if (current == null) return $sformatf("egress %0d idle", port);
      return $sformatf("egress %0d stopped after %0d beats of frame %0d, first valid %0d", port,
                       current.words.size(), mtm_ref_model::frame_id(current.words),
                       current.first_valid);
    endfunction

    function void clear_totals();
      frames_out = 0;
      underrun_frames = 0;
      late_beats = 0;
    endfunction

    function longint due_cycle(int beat);
      longint due = due_from[0] + longint'(due_offset(beat - due_beat[0]));
      foreach (due_from[i])
        if (due_from[i] + longint'(due_offset(beat - due_beat[i])) > due)
          due = due_from[i] + longint'(due_offset(beat - due_beat[i]));
      return due;
    endfunction

    // A restart that reaches the due cycle of beat j of an earlier count makes every later beat
    // due no earlier than that count does, because ceil(a + b) <= ceil(a) + ceil(b), so the
    // earlier count is dropped.
    function void restart_due(longint now, int beat);
      for (int i = due_from.size() - 1; i >= 0; i--) begin
        if (now >= due_from[i] + longint'(due_offset(beat - due_beat[i]))) begin
          due_from.delete(i);
          due_beat.delete(i);
        end
      end
      due_from.push_back(now);
      due_beat.push_back(beat);
    endfunction

    function mtm_egress_frame sample (longint now, bit tvalid, word_t tdata, keep_t tkeep,
                                      bit tlast, egr_user_t tuser);
      mtm_egress_frame done;
      longint due;
      int beat;
      done = null;
      sampled = now;
      if (tvalid && !busy && first_valid < 0) first_valid = now;

      // a beat presented after its due cycle is an underrun, whatever the MAC does
      if (tvalid && offer < 0) begin
        offer = now;
        if (busy) begin
          beat = current.words.size();
          due  = due_cycle(beat);
          current.offered.push_back(now);
          if (now > due) begin
            current.late_beats++;
            if (current.first_late < 0) begin
              current.first_late = beat;
              current.first_late_due = due;
            end
          end
        end
      end

      if (tvalid && ready) begin
        if (!busy) begin
          busy = 1;
          current = new();
          current.port = port;
          current.first_valid = first_valid;
          current.late_beats = 0;
          current.offered.push_back(offer);
          due_from.delete();
          due_beat.delete();
          restart_due(now, 0);
          line_entry.first_valid = first_valid;
          line_entry.first_taken = now;
          line_entry.free_ps = line_free_ps;
          line_entry.start_ps = (now * CyclePs > line_free_ps) ? now * CyclePs : line_free_ps;
          // a MAC that waited has no phase of its own yet
          if (random_phase && credit >= IdleCredit)
            credit = WordPs + int'($urandom_range(0, CyclePs - 1));
        end else if (offer < now - 1) begin
          restart_due(now, current.words.size());
        end
        offer = -1;
        current.taken.push_back(now);
        current.words.push_back(tdata);
        current.keeps.push_back(tkeep);
        current.users.push_back(tuser);
        if (tlast) begin
          credit -= $countones(tkeep) * BytePs + GapBytes * BytePs;
          current.end_cycle = now;
          log_line(now, tkeep);
          done = current;
          last_frame = current;
          frames_out++;
          if (current.late_beats > 0) begin
            underrun_frames++;
            late_beats += current.late_beats;
          end
          busy = 0;
          current = null;
          first_valid = -1;
          stall_at.delete();
          stall_for.delete();
          hold_at.delete();
          hold_for.delete();
        end else begin
          credit -= WordPs;
        end
      end
      return done;
    endfunction

    function void step();
      credit += CyclePs;
      if (credit > IdleCredit) credit = IdleCredit;
      ready = fast || credit >= WordPs;
      if (backpressure_percent > 0 && $urandom_range(0, 99) < backpressure_percent) ready = 0;
      if (stall_left == 0 && busy && stall_at.size() > 0 &&
          current.words.size() == stall_at[0]) begin
        stall_left = stall_for.pop_front();
        void'(stall_at.pop_front());
      end
      if (stall_left > 0) begin
        ready = 0;
        stall_left--;
      end
      if (hold_at.size() > 0 && (busy ? current.words.size() : 0) == hold_at[0]) begin
        if (offer >= 0 && sampled - offer + 1 >= longint'(hold_for[0])) begin
          void'(hold_at.pop_front());
          void'(hold_for.pop_front());
        end else begin
          ready = 0;
        end
      end
    endfunction
  endclass

  class mtm_apb_txn;
    bit write;
    int unsigned addr;
    word_t wdata;
    keep_t strb = 4'hF;
    word_t rdata;
    bit slverr;
    bit done;
    int waits;
    bit check = 1;
  endclass

  class mtm_apb_master;
    mtm_apb_txn queue[$];
    mtm_apb_txn current;
    bit access;

    bit psel;
    bit penable;
    bit pwrite;
    logic [ApbAddrW-1:0] paddr;
    word_t pwdata;
    keep_t pstrb;
    logic [2:0] pprot;

    function new();
      psel = 0;
      penable = 0;
      pwrite = 0;
      paddr = '0;
      pwdata = '0;
      pstrb = '0;
      pprot = '0;
    endfunction

    function mtm_apb_txn sample (bit pready, word_t prdata, bit pslverr);
      mtm_apb_txn done;
      done = null;
      if (access) begin
        if (pready) begin
          current.rdata = prdata;
          current.slverr = pslverr;
          current.done = 1;
          done = current;
          current = null;
          access = 0;
        end else begin
          current.waits++;
        end
      end
      return done;
    endfunction

    function void step();
      if (current != null) begin
        access  = 1;
        penable = 1;
      end else if (queue.size() > 0) begin
        current = queue.pop_front();
        access = 0;
        psel = 1;
        penable = 0;
        pwrite = current.write;
        paddr = ApbAddrW'(current.addr);
        pwdata = current.write ? current.wdata : word_t'($urandom);
        pstrb = current.write ? current.strb : '0;
        pprot = 3'($urandom);
      end else begin
        psel = 0;
        penable = 0;
        pwrite = 1'($urandom);
        paddr = ApbAddrW'($urandom);
        pwdata = $urandom;
        pstrb = keep_t'($urandom);
      end
    endfunction

    function void abort();
      if (current != null) begin
        current.done   = 1;
        current.slverr = 1;
        current.check  = 0;
      end
      current = null;
      access = 0;
      psel = 0;
      penable = 0;
    endfunction
  endclass

  class mtm_ingress_obs;
    int src;
    word_t words[$];
    keep_t keeps[$];
    ing_user_t user;
    bit fcs_error;
    bit enabled;
    bit stream_en;
    int stream_len;
    longint first_cycle;
    longint second_cycle;
    longint last_cycle;
    itime_t itime;
    int sched_state;
    int sched_seq = -1;
    longint beat_cycles[$];
    bit reserve_known;
  endclass

  class mtm_expect;
    int unsigned id;
    int src;
    int dst;
    bit cls;
    int stream;
    byte unsigned data[$];
    int loose_words = -1;
    bit errored;
    bit ingress_error;
    bit may_drop;
    bit may_skip;
    int directive;
    longint first_cycle;
    longint second_cycle;
    longint last_cycle;
    itime_t itime;
    bit delivered;
    bit missing;
    longint first_valid;
    longint latency;
    int in_len;
    bit must_place;
    bit must_drop;
    int drop_causes = 3;
    mtm_mc_frame mc;
    bit reference;
    int round = -1;
    int sched_state;
    int sched_seq = -1;
    int sched_words;
    bit truncated;
    bit reserve_known;
    longint beat_cycles[$];

    function string describe();
      return $sformatf(
          "frame %0d %0d->%0d %0s%0s stream %0d len %0d first beat %0d%0s",
          id,
          src,
          dst,
          cls ? "sched" : "be",
          (mc != null) ? " multicast" : "",
          stream,
          in_len,
          first_cycle,
          errored ? " errored" : ""
      );
    endfunction
  endclass

  // ring sizes and their bank counts
  localparam int RingSizeOff = 0;
  localparam int RingSizeHalf = 1;
  localparam int RingSizeFull = 2;
  localparam int RingWatermarkMask = 'h3FFF;
  localparam int DescWatermarkMask = 'h3FF;
  localparam int RingMinFrameWords = (MinFrameBytes + WordBytes - 1) / WordBytes + 1;
  localparam int DescLimit = (NumPorts * BankWords / RingMinFrameWords < NumDescs) ?
      NumPorts * BankWords / RingMinFrameWords : NumDescs;

  function automatic int ring_banks_of(int size);
    return (size == RingSizeFull) ? NumPorts : (size == RingSizeHalf) ? NumPorts / 2 : 0;
  endfunction

  // A multicast frame that passed the ingress checks, with one expected copy per destination.
  // The frame is either dropped whole (ring_drop or staging_full at its source), or every
  // destination is either sent a copy or counted in mc_drop at that destination.
  class mtm_mc_frame;
    int unsigned id;
    int src;
    portmap_t dest;
    int words;
    longint last_cycle;
    mtm_expect copies[NumPorts];
    bit [NumPorts-1:0] sent = '0;
    bit [NumPorts-1:0] resolved = '0;
    int busy_index = -1;
    longint busy_end = -1;
    bit [NumPorts-1:0] skipped = '0;

    function int dest_count();
      return $countones(dest);
    endfunction
  endclass

  // pool rules of the best-effort queues
  localparam int SegWords = FixedBanks * BankWords;
  localparam int DetourRecords = MaxDetours;
  // pool segments of the package's shape, F banks each or fewer
  localparam int PoolSegs = NumPoolSegs;
  localparam int PoolSegmentBanks = NumPoolBanks / NumPoolSegs;
  localparam int PoolSegmentWords = PoolSegmentBanks * BankWords;
  localparam word_t PoolCountMask = (PoolSegs >= 64) ? 'h7F : 'h3F;
  localparam int unsigned RegPoolCfg = 'h0010;
  localparam int unsigned RegPoolStatus = 'h0014;
  localparam int unsigned RegPoolWatermark = 'h0018;
  localparam int unsigned RegQueueWatermark = 'h0200;
  localparam word_t PoolCfgReset = 32'h0001_02CD;
  localparam word_t PoolCfgMask = 32'h0001_03FF;

  // The decision cycle of a frame is not visible, so the model gives each frame a window. It
  // opens after the last ingress beat and closes once the port's earlier frames could have been
  // copied out at two words in three cycles, plus a full round of the reservation pipeline.
  localparam int ReleaseSlack = 8;
  localparam int IdleSlack = 32;
  // data words an egress may read beyond the last beat its MAC has taken
  localparam int ReadAheadWords = 17;
  localparam int DecideSlack = 4 * NumPorts + 32;

  // placement outcomes, one bit each
  localparam int PlaceFixed = 0;
  localparam int PlaceDetour = 1;
  localparam int PlaceSegment = 2;
  localparam int PlaceContinue = 3;
  localparam int PlaceReturn = 4;
  localparam int DropPoolFull = 5;
  localparam int DropBeFull = 6;
  localparam int PlaceMask = 'h1F;
  localparam int DropMask = 'h60;

  function automatic string outcome_names(int outcomes);
    string names[7] = '{"fixed", "detour", "segment", "continue", "return", "pool_full", "be_full"};
    string text = "";
    for (int i = 0; i < 7; i++)
    if (outcomes[i]) text = (text == "") ? names[i] : {text, "|", names[i]};
    return text;
  endfunction

  class mtm_pool_frame;
    mtm_expect e;
    int queue;
    int src;
    int words;
    longint ready;
    longint deadline;
    bit processed;
    int outcomes;
    int vpos;
    bit header_in_pool;
    int fixed_before;
    int chain_return;
    longint end_cycle = -1;
    longint decided_by = -1;
  endclass

  // drop and frame_in counters of one ingress port and POOL_STATUS, read in turn, with the
  // cycle the first read was asked for and the cycle the last one returned
  class mtm_drop_sample;
    longint asked;
    longint returned;
    int staging_full;
    int pool_full;
    int be_full;
    int frame_in;
    int in_use;
  endclass

  class mtm_pool_chain;
    int return_count;
    bit returned;
    int return_end;
  endclass

  class mtm_pool_segment;
    int base;
    bit linked;
  endclass

  // One best-effort queue as the placement rules see it. Positions are vpos without the wrap.
  // While the queue is known, every frame it holds has a fixed placement. It becomes unknown
  // when a decision has more than one outcome and is known again once it has drained.
  class mtm_pool_queue;
    int index;
    bit known;
    int rsv;
    bit in_pool;
    int offset;
    int fixed_count;
    mtm_pool_chain chains[$];
    mtm_pool_segment segs[$];
    mtm_pool_frame frames[$];
    mtm_pool_frame unresolved[$];
    longint last_end;
    int refs_open;
    int grants_unknown;

    function new(int index);
      this.index = index;
      last_end = -100000;
      refs_open = 0;
      restart();
    endfunction

    function void restart();
      known = 1;
      rsv = 0;
      in_pool = 0;
      offset = 0;
      fixed_count = 0;
      chains.delete();
      segs.delete();
      frames.delete();
      unresolved.delete();
      grants_unknown = 0;
    endfunction

    function void forget();
      if (!known) return;
      known = 0;
      foreach (frames[i]) if (frames[i].end_cycle < 0) unresolved.push_back(frames[i]);
      frames.delete();
    endfunction

    // release bounds, the last beat of a frame is taken only after the egress has read it
    function int release_low(longint t);
      foreach (frames[i])
      if (frames[i].end_cycle < 0 || frames[i].end_cycle + ReleaseSlack > t) return frames[i].vpos;
      return rsv;
    endfunction

    // The release position passes a frame once its first beat is presented and its last read
    // issued, so it stops at the header of the first frame not yet presented. The frame presented
    // is passed only if its egress can have read every data word of it, at most ReadAheadWords
    // beyond the beats its MAC has taken.
    function int release_high(bit presenting, int taken);
      bit skip = presenting;
      foreach (frames[i]) begin
        if (frames[i].end_cycle >= 0) continue;
        if (skip) begin
          skip = 0;
          if (frames[i].words - 1 > taken + ReadAheadWords) return frames[i].vpos;
          continue;
        end
        return frames[i].vpos;
      end
      return rsv;
    endfunction

    function int fixed_released(int r);
      if (r >= rsv) return in_pool ? chains[chains.size()-1].return_count : fixed_count;
      foreach (frames[i])
      if (frames[i].vpos == r)
        return frames[i].header_in_pool ? frames[i].chain_return : frames[i].fixed_before;
      mtm_log::error($sformatf("pool model: queue %0d has no frame at vpos %0d", index, r));
      return fixed_count;
    endfunction

    function int held(int r);
      int count = 0;
      foreach (segs[i]) if (!(segs[i].linked && r >= segs[i].base + PoolSegmentWords)) count++;
      return count;
    endfunction

    function int records(int r);
      int count = 0;
      foreach (chains[i]) if (!(chains[i].returned && r >= chains[i].return_end)) count++;
      return count;
    endfunction

    function bit drained();
      foreach (frames[i]) if (frames[i].end_cycle < 0) return 0;
      return 1;
    endfunction

    function bit idle_certain(longint t);
      return in_pool && drained() && refs_open == 0 && last_end + IdleSlack <= t;
    endfunction

    function void idle_return();
      in_pool = 0;
      offset = 0;
      chains.delete();
      segs.delete();
    endfunction

    // An unknown queue holds at most the segments it held when it was forgotten and one for each
    // later frame that may have been granted one. A delivered frame does not count as released,
    // because its segment stays held until a later frame sets the continuation.
    function int held_max(longint t);
      int bound;
      if (!known) begin
        if (unresolved.size() == 0 && refs_open == 0 && last_end + IdleSlack <= t) return 0;
        bound = unresolved.size() + 2;
        if (segs.size() + grants_unknown < bound) bound = segs.size() + grants_unknown;
        return (bound > PoolSegs) ? PoolSegs : bound;
      end
      if (idle_certain(t)) return 0;
      return held(release_low(t));
    endfunction

    function int held_min(bit presenting, int taken);
      int r;
      if (!known) return 0;
      r = release_high(presenting, taken);
      return (r >= rsv) ? 0 : held(r);
    endfunction

    // segments, records and frames that every later decision sees released
    function void prune(longint t);
      int r;
      // the segments of a forgotten queue bound what it holds, see held_max
      if (!known) return;
      r = release_low(t);
      while (frames.size() > 0 && frames[0].end_cycle >= 0 &&
             frames[0].end_cycle + ReleaseSlack + IdleSlack < t && frames[0].vpos + frames[0].words <= r)
        void'(frames.pop_front());
      while (segs.size() > 0 && segs[0].linked && r >= segs[0].base + PoolSegmentWords)
        void'(segs.pop_front());
      while (chains.size() > 0 && chains[0].returned && r >= chains[0].return_end)
        void'(chains.pop_front());
    endfunction

    function void place(mtm_pool_frame f, int outcome);
      mtm_pool_chain chain;
      mtm_pool_segment seg;
      int part;
      f.vpos = rsv;
      f.header_in_pool = in_pool;
      f.fixed_before = fixed_count;
      if (chains.size() > 0) f.chain_return = chains[chains.size()-1].return_count;
      case (outcome)
        PlaceFixed: fixed_count += f.words;
        PlaceDetour: begin
          chain = new();
          chain.return_count = fixed_count;
          chains.push_back(chain);
          seg = new();
          seg.base = rsv;
          segs.push_back(seg);
          in_pool = 1;
          offset = f.words;
          f.header_in_pool = 1;
          f.chain_return = fixed_count;
        end
        PlaceSegment: offset += f.words;
        PlaceContinue: begin
          segs[segs.size()-1].linked = 1;
          seg = new();
          seg.base = segs[segs.size()-1].base + PoolSegmentWords;
          segs.push_back(seg);
          offset = f.words - (PoolSegmentWords - offset);
        end
        default: begin
          chain = chains[chains.size()-1];
          segs[segs.size()-1].linked = 1;
          chain.returned = 1;
          chain.return_end = segs[segs.size()-1].base + PoolSegmentWords;
          part = f.words - (PoolSegmentWords - offset);
          // a frame that starts right after a full segment has its header in the fixed segment
          if (offset == PoolSegmentWords) f.header_in_pool = 0;
          fixed_count += part;
          in_pool = 0;
          offset = 0;
        end
      endcase
      rsv += f.words;
      frames.push_back(f);
    endfunction
  endclass

  class mtm_pool_model;
    mtm_pool_queue queues[NumPorts];
    mtm_pool_frame by_id[int unsigned];
    mtm_pool_frame staged[$];
    mtm_pool_frame recent[$];
    longint port_free[NumPorts];
    bit presenting[NumPorts];
    int taken[NumPorts];
    logic [NumPorts-1:0] egress_en;
    longint quiet_since[NumPorts];
    longint now;

    // EGRESS_EN values, each in force from its cycle on
    longint en_time[$];
    logic [NumPorts-1:0] en_value[$];

    // POOL_CFG values, each from its cycle on
    longint cfg_time[$];
    bit cfg_enable[$];
    int cfg_threshold[$];
    bit enabled_since_clear;

    // the exact rules are checked only where the decision windows hold, see the tests
    bit strict = 1;
    int segs_avail;

    // Segments left to the queues while the ring lends none, each from its cycle on. The ring
    // lends its segments while no descriptor is in use and lending is not stopped, and only to
    // queues whose egress is enabled.
    longint ring_time[$];
    int ring_avail[$];

    // cycles in which a multicast frame may hold a descriptor, open while a copy is unresolved,
    // and a test's word that one surely does
    longint mc_from[$];
    longint mc_to[$];
    bit ring_held;
    int grants_possible;

    // cycles in which lending may be stopped by a refused multicast frame, and a test's word that
    // it surely is
    longint stop_from[$];
    longint stop_to[$];
    bit lend_stopped;
    int status_low;
    int status_high;
    int decided;
    int undecided;
    int must_place;
    int must_drop;
    int free_outcome;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (queues[q]) queues[q] = new(q);
      by_id.delete();
      staged.delete();
      recent.delete();
      foreach (port_free[p]) begin
        port_free[p]  = 0;
        presenting[p] = 0;
        taken[p] = 0;
        quiet_since[p] = 0;
      end
      egress_en = '1;
      en_time.delete();
      en_value.delete();
      en_time.push_back(-1000000);
      en_value.push_back('1);
      ring_time.delete();
      ring_avail.delete();
      mc_from.delete();
      mc_to.delete();
      ring_held = 0;
      grants_possible = 0;
      stop_from.delete();
      stop_to.delete();
      lend_stopped = 0;
      ring_size(-1000000, RingSizeFull);
      cfg_time.delete();
      cfg_enable.delete();
      cfg_threshold.delete();
      config_value(-1000000, PoolCfgReset);
      enabled_since_clear = 0;
      decided = 0;
      undecided = 0;
      must_place = 0;
      must_drop = 0;
      free_outcome = 0;
    endfunction

    function void config_value(longint t, word_t value);
      cfg_time.push_back(t);
      cfg_enable.push_back(value[16]);
      cfg_threshold.push_back(int'(value[9:0]));
    endfunction

    function word_t config_now();
      int last = cfg_time.size() - 1;
      return {15'h0, cfg_enable[last], 6'h0, 10'(cfg_threshold[last])};
    endfunction

    // a write seen at its response applies from the next cycle, two cycles of margin either way
    function bit config_in_window(int i, longint first, longint last);
      longint from = cfg_time[i] - 2;
      longint to = (i + 1 < cfg_time.size()) ? cfg_time[i+1] + 2 : last;
      return from <= last && to >= first;
    endfunction

    function void clear_counts();
      enabled_since_clear = 0;
    endfunction

    // bit d of EGRESS_EN in every cycle from first to last
    function bit egress_bit_always(int d, bit value, longint first, longint last);
      longint to;
      foreach (en_time[i]) begin
        to = (i + 1 < en_time.size()) ? en_time[i+1] - 1 : last;
        if (en_time[i] > last || to < first) continue;
        if (en_value[i][d] != value) return 0;
      end
      return 1;
    endfunction

    // the ring claims the highest segments, which detours never get
    function void ring_size(longint t, int size);
      segs_avail = PoolSegs - ring_banks_of(size) / PoolSegmentBanks;
      ring_time.push_back(t);
      ring_avail.push_back(segs_avail);
    endfunction

    function int mc_open(longint from);
      mc_from.push_back(from);
      mc_to.push_back(-1);
      return mc_from.size() - 1;
    endfunction

    function void mc_close(int index, longint to);
      if (index >= 0 && index < mc_to.size()) mc_to[index] = to;
    endfunction

    function bit ring_busy(longint first, longint last);
      foreach (mc_from[i])
      if (mc_from[i] <= last && (mc_to[i] < 0 || mc_to[i] + ReleaseSlack >= first)) return 1;
      return 0;
    endfunction

    function void stop_open(longint t);
      if (stop_to.size() > 0 && stop_to[stop_to.size()-1] < 0) return;
      stop_from.push_back(t);
      stop_to.push_back(-1);
    endfunction

    // a stored multicast frame decided after the refusal has allocated a descriptor
    function void stop_close(longint after, longint t);
      int last = stop_to.size() - 1;
      if (last >= 0 && stop_to[last] < 0 && stop_from[last] < after) stop_to[last] = t;
    endfunction

    function bit stop_possible(longint first, longint last);
      foreach (stop_from[i])
      if (stop_from[i] <= last && (stop_to[i] < 0 || stop_to[i] + ReleaseSlack >= first)) return 1;
      return 0;
    endfunction

    // Lent segments that may be held. While lending is blocked they are not free, but they are
    // held, so the free count of the unclaimed segments is that much higher.
    function int lent_max(longint t);
      int high = 0;
      foreach (queues[q]) high += queues[q].held_max(t);
      return (high > segs_avail) ? high - segs_avail : 0;
    endfunction

    // A size change seen at its response applies from that cycle, two cycles of margin either way.
    // A queue below 0 stands for any enabled queue.
    function void avail_range(longint first, longint last, int queue, output int low,
                              output int high);
      longint from;
      longint to;
      bit blocked_low;
      bit blocked_high;
      bit disabled_any;
      bit disabled_all;
      // the decision uses the EGRESS_EN value in force in its cycle
      disabled_any = queue >= 0 && !egress_bit_always(queue, 1'b1, first, last);
      disabled_all = queue >= 0 && egress_bit_always(queue, 1'b0, first, last);
      blocked_low = disabled_any || ring_busy(first, last) || stop_possible(first, last);
      blocked_high = disabled_all || ring_held || lend_stopped;
      low  = PoolSegs;
      high = 0;
      foreach (ring_time[i]) begin
        from = ring_time[i] - 2;
        to   = (i + 1 < ring_time.size()) ? ring_time[i+1] + 2 : last;
        if (from > last || to < first) continue;
        if (blocked_low && ring_avail[i] < low) low = ring_avail[i];
        if (blocked_high) begin
          if (ring_avail[i] + lent_max(first) > high) high = ring_avail[i] + lent_max(first);
        end else begin
          high = PoolSegs;
        end
      end
      if (high > PoolSegs) high = PoolSegs;
      if (high < low) begin
        low  = segs_avail;
        high = PoolSegs;
      end
    endfunction

    // A queue may hold a segment that the ring claims, so a multicast frame may find no room.
    // Only unicast frames take segments, so no more can be held than such frames could take.
    function bit lend_possible(longint t);
      int high = 0;
      int grants = grants_possible;
      foreach (staged[i]) if (staged[i].ready <= t) grants++;
      foreach (queues[q]) high += queues[q].held_max(t);
      return high > segs_avail && grants > segs_avail;
    endfunction

    // A reference takes one word of its queue outside the placement model, so the queue is
    // no longer known until its references are resolved and it has drained.
    function void reference(int queue);
      queues[queue].forget();
      queues[queue].refs_open++;
    endfunction

    function void reference_done(int queue, longint end_cycle);
      if (queues[queue].refs_open > 0) queues[queue].refs_open--;
      if (end_cycle > queues[queue].last_end) queues[queue].last_end = end_cycle;
    endfunction

    function void stage(mtm_expect e, longint last_cycle);
      mtm_pool_frame f = new();
      longint start;
      f.e = e;
      f.queue = e.dst;
      f.src = e.src;
      f.words = (e.in_len + WordBytes - 1) / WordBytes + 1;
      f.ready = last_cycle + 1;
      start = (port_free[e.src] > f.ready) ? port_free[e.src] : f.ready;
      f.deadline = start + DecideSlack;
      port_free[e.src] = f.deadline + 2 * f.words + 64;
      by_id[e.id] = f;
      staged.push_back(f);
    endfunction

    function int decide(bit in_pool, int offset, int words, bit enable, int threshold, int occupancy,
                        int capacity, int fixed_free, int records, bit segment_free);
      bit above;
      bit want;
      int part;
      above = longint'(1024) * occupancy > longint'(threshold) * capacity;
      if (!in_pool) begin
        want = enable && records < DetourRecords && (above || words > fixed_free);
        if (want && segment_free) return 1 << PlaceDetour;
        if (words <= fixed_free) return 1 << PlaceFixed;
        return want ? (1 << DropPoolFull) : (1 << DropBeFull);
      end
      if (offset + words <= PoolSegmentWords) return 1 << PlaceSegment;
      part = words - (PoolSegmentWords - offset);
      want = enable && (above || part > fixed_free);
      if (want && segment_free) return 1 << PlaceContinue;
      if (part <= fixed_free) return 1 << PlaceReturn;
      return want ? (1 << DropPoolFull) : (1 << DropBeFull);
    endfunction

    function void tick(longint now, bit presenting[NumPorts], int taken[NumPorts],
                       logic [NumPorts-1:0] egress_en);
      this.now = now;
      this.presenting = presenting;
      this.taken = taken;
      this.egress_en = egress_en;
      // a write seen at its access phase is in force from the next cycle
      if (en_value[en_value.size()-1] != egress_en) begin
        en_time.push_back(now + 1);
        en_value.push_back(egress_en);
      end
      foreach (quiet_since[p]) if (presenting[p] || !egress_en[p]) quiet_since[p] = now;
      while (staged.size() > 0 && staged[0].deadline < now) process(staged.pop_front());
      if (now % 256 == 0) foreach (queues[q]) infer_drops(queues[q]);
    endfunction

    function void flush();
      while (staged.size() > 0) process(staged.pop_front());
    endfunction

    // An unknown queue whose egress has stood enabled and idle for long has dropped the frames
    // that were written before. A gate that stays closed that long breaks this, so the wait is
    // generous.
    function void infer_drops(mtm_pool_queue q);
      longint quiet = quiet_since[q.index];
      if (q.known || now - quiet < 2000) return;
      while (q.unresolved.size() > 0 &&
             q.unresolved[0].deadline + 2 * q.unresolved[0].words + 64 < quiet)
        void'(q.unresolved.pop_front());
    endfunction

    function void process(mtm_pool_frame f);
      mtm_pool_queue q = queues[f.queue];
      bit ambiguous;
      bit idle_maybe;
      int outcomes;
      int r_low;
      int r_high;
      int others_max;
      int others_min;
      int pending;
      int granted;
      int occupancy;
      int held;
      int fixed_free;
      int records;
      int free_low;
      int free_high;
      int avail_low;
      int avail_high;
      int boundary[$];

      f.processed = 1;
      foreach (cfg_time[c])
      if (cfg_enable[c] && config_in_window(c, f.ready, f.deadline)) enabled_since_clear = 1;
      for (int i = recent.size() - 1; i >= 0; i--) if (recent[i].deadline < f.ready) recent.delete(i);
      foreach (queues[k]) queues[k].prune(f.ready);

      // order against frames of other ports to the same queue
      ambiguous = 0;
      foreach (recent[i])
      if (recent[i].queue == f.queue && recent[i].src != f.src && recent[i].deadline >= f.ready)
        ambiguous = 1;
      foreach (staged[i]) begin
        if (staged[i].ready > f.deadline) break;
        if (staged[i].queue == f.queue && staged[i].src != f.src) ambiguous = 1;
      end
      if (!q.known && q.unresolved.size() == 0 && q.refs_open == 0 &&
          q.last_end + IdleSlack <= f.ready && !ambiguous)
        q.restart();
      recent.push_back(f);
      if (!strict || !q.known || ambiguous) begin
        q.forget();
        if (f.end_cycle < 0) q.unresolved.push_back(f);
        f.outcomes = PlaceMask | DropMask;
        q.grants_unknown++;
        grants_possible++;
        undecided++;
        return;
      end

      // release and pool bounds over the window
      if (q.idle_certain(f.ready)) q.idle_return();
      r_low = q.release_low(f.ready);
      r_high = q.release_high(presenting[f.queue], taken[f.queue]);
      idle_maybe = q.in_pool && r_high >= q.rsv;
      others_max = 0;
      others_min = 0;
      foreach (queues[k]) begin
        if (k == f.queue) continue;
        others_max += queues[k].held_max(f.ready);
        others_min += queues[k].held_min(presenting[k], taken[k]);
      end
      pending = 0;
      foreach (staged[i]) begin
        if (staged[i].ready > f.deadline) break;
        if (staged[i].queue != f.queue) pending++;
      end
      granted = 0;
      foreach (recent[i])
      if (recent[i] != f && recent[i].queue != f.queue &&
          (recent[i].outcomes & ((1 << PlaceDetour) | (1 << PlaceContinue))) != 0)
        granted++;

      avail_range(f.ready, f.deadline, f.queue, avail_low, avail_high);
      foreach (q.frames[i])
      if (q.frames[i].vpos >= r_low && q.frames[i].vpos <= r_high) boundary.push_back(q.frames[i].vpos);
      if (r_high >= q.rsv) boundary.push_back(q.rsv);

      outcomes = 0;
      foreach (cfg_time[c]) begin
        if (!config_in_window(c, f.ready, f.deadline)) continue;
        foreach (boundary[b]) begin
          occupancy = q.rsv - boundary[b];
          held = q.held(boundary[b]);
          fixed_free = SegWords - (q.fixed_count - q.fixed_released(boundary[b]));
          records = q.records(boundary[b]);
          free_low = avail_low - held - others_max - pending;
          free_high = avail_high - held - others_min + granted;
          outcomes |= decide(q.in_pool, q.offset, f.words, cfg_enable[c], cfg_threshold[c],
                             occupancy, SegWords + held * PoolSegmentWords, fixed_free, records,
                             free_low > 0);
          outcomes |= decide(q.in_pool, q.offset, f.words, cfg_enable[c], cfg_threshold[c],
                             occupancy, SegWords + held * PoolSegmentWords, fixed_free, records,
                             free_high > 0);
        end
        // the queue may have gone back to its fixed segment in the window
        if (idle_maybe) begin
          free_low = avail_low - others_max - pending;
          free_high = avail_high - others_min + granted;
          outcomes |= decide(0, 0, f.words, cfg_enable[c], cfg_threshold[c], 0, SegWords, SegWords,
                             0, free_low > 0);
          outcomes |= decide(0, 0, f.words, cfg_enable[c], cfg_threshold[c], 0, SegWords, SegWords,
                             0, free_high > 0);
        end
      end
      f.outcomes = outcomes;
      if ((outcomes & ((1 << PlaceDetour) | (1 << PlaceContinue))) != 0) grants_possible++;
      f.e.drop_causes = (outcomes & DropMask) >> DropPoolFull;

      if ((outcomes & DropMask) == 0) begin
        f.e.must_place = 1;
        must_place++;
      end
      if ((outcomes & PlaceMask) == 0) begin
        f.e.must_drop = 1;
        must_drop++;
        if (f.end_cycle >= 0)
          mtm_log::error($sformatf("%0s was sent, the pool rules drop it (%0s)", f.e.describe(),
                                   outcome_names(outcomes)));
      end

      if ($countones(outcomes) == 1 && !idle_maybe && f.e.must_place) begin
        q.place(f, $clog2(outcomes));
        decided++;
      end else if (f.e.must_drop && !idle_maybe) begin
        decided++;
      end else begin
        q.forget();
        // a short frame can leave before its window closes
        if (f.end_cycle < 0) q.unresolved.push_back(f);
        if ((outcomes & ((1 << PlaceDetour) | (1 << PlaceContinue))) != 0) q.grants_unknown++;
        free_outcome++;
      end
    endfunction

    function void deliver(int unsigned id, longint end_cycle);
      mtm_pool_frame f;
      mtm_pool_queue q;
      int index;
      if (!by_id.exists(id)) return;
      f = by_id[id];
      f.end_cycle = end_cycle;
      q = queues[f.queue];
      if (end_cycle > q.last_end) q.last_end = end_cycle;
      if (!f.processed) return;
      index = -1;
      if (q.known) begin
        foreach (q.frames[i]) begin
          if (q.frames[i] == f) begin
            index = i;
            break;
          end
          // frames of different ports can pass each other only if a decision fell outside its
          // window, so the model gives up the queue rather than report it
          if (q.frames[i].end_cycle < 0 && q.frames[i].e.directive != MustSkip) begin
            mtm_log::info($sformatf("pool model: %0s left queue %0d ahead of %0s", f.e.describe(),
                                    q.index, q.frames[i].e.describe()));
            q.forget();
            break;
          end
        end
        if (q.known && index < 0) q.forget();
        if (q.known) return;
      end
      foreach (q.unresolved[i]) begin
        if (q.unresolved[i] == f) begin
          index = i;
          break;
        end
      end
      if (index < 0) return;
      q.unresolved.delete(index);
      // frames decided for certain before this one and still not sent were dropped
      for (int i = index - 1; i >= 0; i--)
      if (q.unresolved[i].deadline < f.ready) q.unresolved.delete(i);
    endfunction

    // POOL_STATUS shows the cycle before the setup phase, two cycles before the response
    function void check_status(longint t, int value);
      int low = 0;
      int high = 0;
      int avail_low;
      int avail_high;
      avail_range(t - 4, t, -1, avail_low, avail_high);
      foreach (queues[q]) begin
        low += queues[q].held_min(presenting[q], taken[q]);
        high += queues[q].held_max(t - 2 - IdleSlack);
      end
      foreach (recent[i])
      if (recent[i].deadline >= t - 3 &&
          (recent[i].outcomes & ((1 << PlaceDetour) | (1 << PlaceContinue))) != 0)
        low--;
      foreach (staged[i]) if (staged[i].ready <= t) high++;
      if (low < 0) low = 0;
      if (high > avail_high) high = avail_high;
      if (value < low || value > high)
        mtm_log::error($sformatf("POOL_STATUS shows %0d segments in use, the model allows %0d to %0d",
                                 value, low, high));
      status_low = low;
      status_high = high;
    endfunction

    // Outcomes fixed whatever the order of decisions. A queue holding U words has at least
    // SegWords - U fixed free words, so a frame of W words with U + W <= SegWords is placed in every
    // state of the queue. With the pool disabled the queue stays in its fixed segment, so a frame
    // is placed exactly when U + W <= SegWords, and a drop counts as be_full.
    // A frame is decided after its ready cycle and before the bound a test has set, before its
    // first egress beat when sent, and before the next frame of its port that was sent. Frames
    // that leave an egress ahead of a frame were reserved before it. A frame is surely held
    // while its egress has not presented the frame ahead of it, and may be held until
    // ReleaseSlack cycles after its last beat has left.
    function void check_room();
      mtm_pool_frame queue_frames[NumPorts][$];
      mtm_pool_frame port_frames[NumPorts][$];
      mtm_pool_frame sent[$];
      longint ahead_start[int unsigned];
      longint bound[int unsigned];
      longint next_decided;
      longint first_ready;
      longint latest;
      bit pool_off;
      int high;
      int low;
      int checked_drops;
      int checked_sent;

      first_ready = -1;
      foreach (by_id[id]) begin
        mtm_pool_frame f = by_id[id];
        if (f.e.mc != null || f.e.cls) continue;
        queue_frames[f.queue].push_back(f);
        port_frames[f.src].push_back(f);
        if (first_ready < 0 || f.ready < first_ready) first_ready = f.ready;
      end
      if (first_ready < 0) return;

      // decision bounds
      for (int p = 0; p < NumPorts; p++) begin
        port_frames[p].sort(f) with (f.ready);
        next_decided = now;
        for (int i = port_frames[p].size() - 1; i >= 0; i--) begin
          mtm_pool_frame f = port_frames[p][i];
          if (f.e.delivered && f.e.first_valid < next_decided) next_decided = f.e.first_valid;
          if (f.decided_by >= 0 && f.decided_by < next_decided) next_decided = f.decided_by;
          bound[f.e.id] = next_decided;
        end
      end

      // egress order and the first beat of the frame ahead
      for (int q = 0; q < NumPorts; q++) begin
        foreach (queue_frames[q][i]) if (queue_frames[q][i].e.delivered) sent.push_back(queue_frames[q][i]);
        sent.sort(f) with (f.e.first_valid);
        foreach (sent[i]) ahead_start[sent[i].e.id] = (i > 0) ? sent[i-1].e.first_valid : -1;
        sent.delete();
        queue_frames[q].sort(f) with (f.ready);
      end

      checked_drops = 0;
      checked_sent = 0;
      for (int q = 0; q < NumPorts; q++) begin
        foreach (queue_frames[q][i]) begin
          mtm_pool_frame f = queue_frames[q][i];
          latest = bound[f.e.id];
          pool_off = 1;
          foreach (cfg_time[c]) if (cfg_enable[c] && config_in_window(c, first_ready, latest)) pool_off = 0;

          // words that may be held when a dropped frame is decided
          if (!f.e.delivered) begin
            high = 0;
            foreach (queue_frames[q][j]) begin
              mtm_pool_frame g = queue_frames[q][j];
              if (g.ready > latest) break;
              if (g == f || !g.e.delivered || (g.src == f.src && g.ready > f.ready)) continue;
              if (g.end_cycle < 0 || g.end_cycle + ReleaseSlack >= f.ready) high += g.words;
            end
            if (high + f.words <= SegWords) begin
              if (!f.e.must_place) must_place++;
              f.e.must_place = 1;
            end
            checked_drops++;
            if (pool_off) f.e.drop_causes = 2;
            continue;
          end

          // words surely held when a frame sent with the pool disabled is decided
          if (!pool_off) continue;
          low = 0;
          foreach (queue_frames[q][j]) begin
            mtm_pool_frame g = queue_frames[q][j];
            if (g == f || !g.e.delivered || g.e.first_valid >= f.e.first_valid) continue;
            if (ahead_start[g.e.id] > latest + 2) low += g.words;
          end
          checked_sent++;
          if (low + f.words > SegWords)
            mtm_log::error($sformatf("%0s was sent with the pool disabled, yet its queue held at least %0d words",
                                     f.e.describe(), low));
        end
      end
      mtm_log::info($sformatf("pool rules whatever the order: %0d dropped and %0d sent frames checked",
                              checked_drops, checked_sent));
    endfunction

    function string summary();
      return $sformatf(
          "pool model: %0d decisions exact, %0d free, %0d not decided (order or queue unknown), %0d frames must be placed, %0d must be dropped",
          decided, free_outcome, undecided, must_place, must_drop);
    endfunction
  endclass

  // Scheduled reservations of the queues whose release position is known. A test freezes a queue
  // while its egress is disabled and the queue is empty, so its release position stays at its
  // reservation position of that cycle, and every later request is decided against the words
  // placed since. A request is taken in the cycle after its first beat unless it waits behind its
  // port's previous frame, whose final header write has no given cycle, so a request to a frozen
  // queue within SchedSettle cycles of its port's previous last beat is a stimulus error.
  localparam int SchedSettle = 256;
  localparam int SchedUnknown = 0;
  localparam int SchedPlaced = 1;
  localparam int SchedDropped = 2;

  class mtm_sched_model;
    bit frozen[NumPorts];
    int used[NumPorts];
    int next_seq[NumPorts];
    int last_seq[NumPorts];
    longint last_end[NumPorts];

    // the requests of the current cycle for each queue
    longint cycle_of[NumPorts];
    int in_cycle[NumPorts];
    bit dropped_before[NumPorts];

    // figures of the frozen queues
    int requests;
    int placed;
    int dropped;
    int placed_after_drop;
    int exact_fits;
    int contended_cycles;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (frozen[q]) begin
        frozen[q] = 0;
        used[q] = 0;
        last_end[q] = -longint'(SchedSettle);
        cycle_of[q] = -1;
        in_cycle[q] = 0;
        dropped_before[q] = 0;
        next_seq[q] = 0;
        last_seq[q] = -1;
      end
    endfunction

    static function int words_of(int max_len);
      return (max_len + WordBytes - 1) / WordBytes + 1;
    endfunction

    function int room(int q);
      return SegWords - used[q];
    endfunction

    function void freeze(int q);
      frozen[q] = 1;
      used[q] = 0;
      cycle_of[q] = -1;
    endfunction

    function void thaw(int q);
      frozen[q] = 0;
    endfunction

    // in ascending port order within one cycle
    function int reserve(int src, int q, int max_len, longint c0, output int seq);
      int words = words_of(max_len);
      seq = -1;
      if (!frozen[q]) return SchedUnknown;
      if (c0 - last_end[src] < longint'(SchedSettle))
        mtm_log::error($sformatf("stimulus: scheduled frame of port %0d to frozen queue %0d starts in cycle %0d, %0d cycles after the port's previous last beat, and may wait",
                                 src, q, c0, c0 - last_end[src]));
      if (cycle_of[q] != c0) begin
        cycle_of[q] = c0;
        in_cycle[q] = 0;
        dropped_before[q] = 0;
      end
      if (++in_cycle[q] == 2) contended_cycles++;
      requests++;
      if (words <= room(q)) begin
        if (words == room(q)) exact_fits++;
        if (dropped_before[q]) placed_after_drop++;
        used[q] += words;
        seq = next_seq[q]++;
        placed++;
        return SchedPlaced;
      end
      dropped_before[q] = 1;
      dropped++;
      return SchedDropped;
    endfunction

    function string summary();
      return $sformatf("scheduled requests to frozen queues: %0d, %0d cycles with several requests to one queue, %0d placed (%0d exactly filling the room, %0d after a drop in the same cycle), %0d dropped",
                       requests, contended_cycles, placed, exact_fits, placed_after_drop, dropped);
    endfunction
  endclass

  class mtm_ref_model;
    // register copy
    logic [NumPorts-1:0] ingress_en;
    logic [NumPorts-1:0] egress_en;
    bit stream_en[NumStreams];
    int stream_len[NumStreams];
    word_t pool_cfg;
    mtm_pool_model pool;
    mtm_sched_model sched;

    // frame accounting since reset or the last counter clear
    bit discard_pending[NumPorts];
    int ing_count[NumPorts][IngCounters];
    int egr_count[NumPorts][EgrCounters];
    int multicast[NumPorts];
    int ring_lend[NumPorts];
    int expected_from[NumPorts];
    int errored_sched_out[NumPorts];
    int frames_out[NumPorts];
    int sched_drops[NumPorts];
    int sched_open[NumPorts];

    // Each port's last scheduled frame, for the reservation cycle of the next one. A frame is
    // reserved in c0 + 1 when the previous one, itself reserved so and received at line rate,
    // ended SchedNoWaitGap cycles or more before c0.
    longint sched_prev_last[NumPorts];
    bit sched_prev_clear[NumPorts];

    // start rule figures
    int starts_checked = 0;
    int starts_cut_through = 0;
    int starts_unknown = 0;
    int start_lead_low = 1 << 30;
    int start_age_high = -1;

    mtm_expect by_id[int unsigned];
    mtm_expect flows[2*NumPorts*NumPorts][$];
    mtm_expect all[$];
    mtm_egress_frame parked[$];
    int pending;
    int directive[int unsigned];
    bit no_loss;
    bit be_full_allowed;
    bit check_latency;
    int ing_last[NumPorts][IngCounters];

    // multicast frames, their copies by identifier and destination, and per-destination
    // directives of the tests
    int ring_size;
    mtm_mc_frame mc_by_id[int unsigned];
    mtm_mc_frame mc_all[$];
    mtm_expect by_copy[longint];
    portmap_t mc_deliver[int unsigned];
    portmap_t mc_skip[int unsigned];
    bit mc_loss_allowed;

    // RING_CFG size writes and RING_STATUS reads, by the cycle they were decided or sampled in,
    // checked again at the end of the test against the frames then known to hold a descriptor
    longint ring_answer_cycle[$];
    bit ring_answer_taken[$];
    int ring_answer_from[$];
    longint ring_empty_cycle[$];
    int ring_exact;
    int ring_free;

    // multicast copies in the order each egress sent them
    mtm_mc_frame mc_order[NumPorts][$];
    int mc_pos[longint];
    int merge_pairs;

    // frames of one round are reserved before any frame of the next one ends at its ingress,
    // so each egress must send the rounds in order
    int round_now = -1;
    int last_round[NumPorts];
    int egr_last[NumPorts][EgrCounters];

    function new();
      pool = new();
      sched = new();
      reset_registers();
      clear_accounting();
      sched_writers_idle();
    endfunction

    function void sched_writers_idle();
      foreach (sched_prev_last[p]) begin
        sched_prev_last[p]  = -longint'(SchedSettle);
        sched_prev_clear[p] = 1;
      end
    endfunction

    function void reset_registers();
      ingress_en = '1;
      egress_en  = '1;
      pool_cfg   = PoolCfgReset;
      ring_size  = RingSizeFull;
      foreach (stream_en[s]) begin
        stream_en[s]  = 0;
        stream_len[s] = 0;
      end
    endfunction

    function void clear_accounting();
      foreach (ing_count[p, i]) ing_count[p][i] = 0;
      foreach (egr_count[p, i]) egr_count[p][i] = 0;
      foreach (multicast[p]) begin
        multicast[p] = 0;
        ring_lend[p] = 0;
        expected_from[p] = 0;
        errored_sched_out[p] = 0;
        frames_out[p] = 0;
        sched_drops[p] = 0;
        sched_open[p] = 0;
      end
      by_id.delete();
      foreach (flows[k]) flows[k].delete();
      all.delete();
      pending = 0;
      pool.clear_counts();
      mc_by_id.delete();
      mc_all.delete();
      by_copy.delete();
      foreach (mc_order[p]) mc_order[p].delete();
      mc_pos.delete();
      merge_pairs = 0;
      foreach (last_round[p]) last_round[p] = -1;
    endfunction

    // No multicast frame can hold a descriptor in cycle t. A frame is decided three cycles after
    // its last beat at the earliest, and its descriptor is free a few cycles after the last beat
    // of its last copy. A copy that is neither sent nor known to be dropped keeps it in doubt.
    function bit desc_free_certain(longint t);
      foreach (mc_all[i]) begin
        if (mc_all[i].busy_index < 0 || mc_all[i].last_cycle + 3 >= t) continue;
        if ((mc_all[i].resolved | mc_all[i].skipped) != mc_all[i].dest) return 0;
        if (mc_all[i].busy_end + ReleaseSlack >= t) return 0;
      end
      return 1;
    endfunction

    // A descriptor is in use in cycle t when a copy of its frame was presented by cycle t, so
    // the frame was decided before, and another copy was first presented after t, so that
    // destination clears its bit after t + 1.
    function bit desc_used_certain(longint t);
      longint first;
      longint last;
      foreach (mc_all[i]) begin
        first = -1;
        last  = -1;
        foreach (mc_all[i].copies[d]) begin
          if (mc_all[i].copies[d] == null || !mc_all[i].copies[d].delivered) continue;
          if (first < 0 || mc_all[i].copies[d].first_valid < first)
            first = mc_all[i].copies[d].first_valid;
          if (mc_all[i].copies[d].first_valid > last) last = mc_all[i].copies[d].first_valid;
        end
        if (first >= 0 && first <= t && last > t) return 1;
      end
      return 0;
    endfunction

    // pool segments that queues may hold in cycle t, frames still in their windows included
    function int segs_held_max(longint t);
      int high = 0;
      foreach (pool.queues[q]) high += pool.queues[q].held_max(t);
      foreach (pool.staged[i]) if (pool.staged[i].ready <= t) high++;
      return high;
    endfunction

    function int segs_held_min();
      int low = 0;
      foreach (pool.queues[q]) low += pool.queues[q].held_min(pool.presenting[q], pool.taken[q]);
      return low;
    endfunction

    // A RING_CFG write of another size decided in cycle y is taken when no descriptor is in use
    // and no queue holds a segment that only the new size claims. Segments are granted lowest
    // first but released in any order, so a held segment is placed only by counting.
    function void ring_size_answer(longint y, int size, bit refused);
      int keep_segs = PoolSegs - ring_banks_of(size) / PoolSegmentBanks;
      int ring_segs = ring_banks_of(ring_size) / PoolSegmentBanks;
      bit grows = ring_banks_of(size) > ring_banks_of(ring_size);
      bit must_take;
      bit must_refuse;
      must_take = desc_free_certain(y) && (!grows || segs_held_max(y) == 0);
      must_refuse = grows && segs_held_min() > keep_segs + ring_segs;
      if (must_take && refused)
        mtm_log::error($sformatf("RING_CFG SIZE %0d refused in cycle %0d with no descriptor in use and no segment of the new size held",
                                 size, y));
      if (must_refuse && !refused)
        mtm_log::error($sformatf("RING_CFG SIZE %0d taken in cycle %0d while queues hold more segments than lie outside the new ring",
                                 size, y));
      if (must_take || must_refuse) ring_exact++;
      else begin
        ring_answer_cycle.push_back(y);
        ring_answer_taken.push_back(!refused);
        ring_answer_from.push_back(ring_size);
      end
    endfunction

    // RING_STATUS of cycle t: EMPTY, CHANGE and LENT where the model is certain of them
    function void ring_status_value(longint t, word_t value);
      bit free = desc_free_certain(t);
      bit unheld = segs_held_max(t) == 0;
      if (free && !value[3])
        mtm_log::error($sformatf("RING_STATUS %08x of cycle %0d: EMPTY 0 with no descriptor in use", value, t));
      if (free && unheld && !value[2])
        mtm_log::error($sformatf("RING_STATUS %08x of cycle %0d: CHANGE 0 with no descriptor in use and no segment held",
                                 value, t));
      if (unheld && value[4])
        mtm_log::error($sformatf("RING_STATUS %08x of cycle %0d: LENT 1 with no segment held", value, t));
      if (value[3]) ring_empty_cycle.push_back(t);
    endfunction

    // the answers left open, against the copies sent since
    function void check_ring_answers();
      foreach (ring_answer_cycle[i]) begin
        if (ring_answer_taken[i] && desc_used_certain(ring_answer_cycle[i])) begin
          mtm_log::error($sformatf("RING_CFG write taken in cycle %0d (SIZE %0d before) while a descriptor was in use",
                                   ring_answer_cycle[i], ring_answer_from[i]));
          ring_exact++;
        end else if (!ring_answer_taken[i] && desc_used_certain(ring_answer_cycle[i])) begin
          ring_exact++;
        end else begin
          ring_free++;
        end
      end
      foreach (ring_empty_cycle[i])
      if (desc_used_certain(ring_empty_cycle[i]))
        mtm_log::error($sformatf("RING_STATUS.EMPTY 1 in cycle %0d while a descriptor was in use",
                                 ring_empty_cycle[i]));
      ring_answer_cycle.delete();
      ring_answer_taken.delete();
      ring_answer_from.delete();
      ring_empty_cycle.delete();
      $display("ring size answers: %0d predicted, %0d left open by the decision windows", ring_exact,
               ring_free);
    endfunction

    function void set_ring_size(int size, longint t);
      ring_size = size;
      pool.ring_size(t, size);
    endfunction

    static function longint copy_key(int unsigned id, int port);
      return longint'(id) * 64 + port;
    endfunction

    // one expected copy for every destination of a multicast frame
    function void add_multicast(mtm_expect e, portmap_t dest);
      mtm_mc_frame f;
      mtm_expect c;
      int unsigned id;
      bit lend;
      bit stored;
      id = (e.data.size() >= 6) ? frame_id_bytes(e.data) : 0;
      if (id == 0 || by_id.exists(id) || mc_by_id.exists(id)) begin
        mtm_log::error($sformatf("stimulus frame without a unique identifier: %0s", e.describe()));
        return;
      end
      f = new();
      f.id = id;
      f.src = e.src;
      f.dest = dest;
      f.words = (e.in_len + WordBytes - 1) / WordBytes + 1;
      f.last_cycle = e.last_cycle;
      mc_by_id[id] = f;
      mc_all.push_back(f);
      lend = ring_size != RingSizeOff && pool.lend_possible(e.last_cycle);
      if (lend) begin
        ring_lend[e.src]++;
        pool.stop_open(e.last_cycle);
      end
      stored = 0;
      for (int d = 0; d < NumPorts; d++) begin
        if (!dest[d]) continue;
        c = new();
        c.id = id;
        c.src = e.src;
        c.dst = d;
        c.cls = 0;
        c.stream = -1;
        c.first_cycle = e.first_cycle;
        c.second_cycle = e.second_cycle;
        c.last_cycle = e.last_cycle;
        c.itime = e.itime;
        c.in_len = e.in_len;
        c.data = e.data;
        c.round = round_now;
        c.mc = f;
        c.may_drop = !no_loss || mc_loss_allowed || ring_size == RingSizeOff || !egress_en[d] || lend;
        if (mc_deliver.exists(id) && mc_deliver[id][d]) begin
          c.directive = MustDeliver;
          c.may_drop  = 0;
        end
        if (mc_skip.exists(id) && mc_skip[id][d]) begin
          c.directive = MustSkip;
          c.may_drop  = 1;
        end
        f.copies[d] = c;
        by_copy[copy_key(id, d)] = c;
        flows[flow_key(c.src, d, 1'b0)].push_back(c);
        all.push_back(c);
        pending++;
        // a copy that is dropped for certain never has a reference in its queue
        if (c.directive != MustSkip && ring_size != RingSizeOff) begin
          c.reference = 1;
          pool.reference(d);
        end
        if (c.directive != MustSkip) stored = 1;
        else f.skipped[d] = 1'b1;
      end
      // a frame that no destination can take never holds a descriptor
      if (stored) f.busy_index = pool.mc_open(e.last_cycle);

      for (int i = parked.size() - 1; i >= 0; i--) begin
        if (frame_id(parked[i].words) == id && by_copy.exists(copy_key(id, parked[i].port))) begin
          mtm_egress_frame frame = parked[i];
          parked.delete(i);
          check(frame, by_copy[copy_key(id, frame.port)]);
        end
      end
    endfunction

    // frames in flight are lost, counters and registers return to reset values
    function void reset();
      foreach (parked[i])
      mtm_log::error($sformatf(
                     "egress port %0d sent a frame (id %0d) that never arrived at an ingress",
                     parked[i].port,
                     frame_id(
                         parked[i].words
                     )
                     ));
      parked.delete();
      pool.reset();
      sched.reset();
      reset_registers();
      clear_accounting();
      sched_writers_idle();
      foreach (discard_pending[p]) discard_pending[p] = 1;
    endfunction

    static function bit line_rate(longint cycles[$]);
      foreach (cycles[k]) if (cycles[k] - cycles[0] > longint'(due_offset(k))) return 0;
      return 1;
    endfunction

    // first beat of a frame whose scheduled gate is open at its reservation and whose egress is
    // idle, the gate window having opened in the reservation cycle at the latest
    static function longint sched_open_start(longint first_cycle);
      longint reserve = sched_reserve_cycle(first_cycle);
      return sched_first_beat(reserve, reserve);
    endfunction

    // The start is decided in the cycle before the first beat and sees the writes of the cycles
    // before the decision. Writes issue one a cycle from R + 2 on, header first, and never before
    // their word is accepted, which bounds the data words written and the cycle the frame can be
    // complete. A cut-through start needs the words of the start check.
    function void sched_start_check(mtm_expect e, longint first_valid);
      longint reserve = sched_reserve_cycle(e.first_cycle);
      longint decision = first_valid - 1;
      longint complete_from;
      int words = e.beat_cycles.size();
      int age;
      int written;
      int needed;

      if (first_valid < sched_open_start(e.first_cycle))
        mtm_log::error($sformatf("%0s first presented in cycle %0d, before R + %0d = %0d",
                                 e.describe(), first_valid, SchedStartLag,
                                 sched_open_start(e.first_cycle)));
      if (!e.reserve_known || e.truncated || words == 0) begin
        starts_unknown++;
        return;
      end
      starts_checked++;
      complete_from = reserve + longint'(SchedAgeOrigin + words + 1);
      if (e.last_cycle > complete_from) complete_from = e.last_cycle;
      if (complete_from <= decision - 1) return;

      age = sched_decision_age(reserve, decision);
      needed = sched_start_words(age);
      written = 0;
      foreach (e.beat_cycles[k])
      if (e.beat_cycles[k] <= decision - 1 && reserve + longint'(SchedAgeOrigin + k + 1) <= decision - 1)
        written++;
      starts_cut_through++;
      if (written - needed < start_lead_low) start_lead_low = written - needed;
      if (age > start_age_high) start_age_high = age;
      if (written < needed)
        mtm_log::error($sformatf("%0s started cut-through, decided in cycle %0d at age %0d, which needs %0d data words written, and at most %0d can have been",
                                 e.describe(), decision, age, needed, written));
    endfunction

    function string start_summary();
      if (starts_cut_through == 0)
        return $sformatf("start rule: %0d scheduled starts checked, none cut-through, %0d with the reservation cycle unknown",
                         starts_checked, starts_unknown);
      return $sformatf("start rule: %0d scheduled starts checked, %0d cut-through at ages up to %0d with at least %0d words to spare, %0d with the reservation cycle unknown",
                       starts_checked, starts_cut_through, start_age_high, start_lead_low,
                       starts_unknown);
    endfunction

    static function int unsigned frame_id(const ref word_t words[$]);
      if (words.size() < 2) return 0;
      return {words[1][15:0], words[0][31:16]};
    endfunction

    function int flow_key(int src, int dst, bit cls);
      return (src * NumPorts + dst) * 2 + int'(cls);
    endfunction

    // at the first beat, so that the requests of one cycle are taken in ascending port order
    function void sched_request(mtm_ingress_obs obs);
      bit cls;
      int q;
      obs.sched_state = SchedUnknown;
      obs.sched_seq = -1;
      obs.reserve_known = sched_prev_clear[obs.src] &&
          obs.first_cycle - sched_prev_last[obs.src] >= longint'(SchedNoWaitGap);
      cls = obs.user.cls;
      if (discard_pending[obs.src] || !obs.enabled || !cls || !obs.stream_en) return;
      if ($countones(obs.user.dest) != 1) return;
      for (int i = 0; i < NumPorts; i++) if (obs.user.dest[i]) q = i;
      obs.sched_state = sched.reserve(obs.src, q, obs.stream_len, obs.first_cycle, obs.sched_seq);
    endfunction

    // Every scheduled frame placed in queue q since its last freeze must have left by now. One
    // that did not is reported here and not again at the end.
    function void sched_freeze(int q);
      int key;
      if (egress_en[q])
        mtm_log::error($sformatf("scheduled queue %0d frozen while egress %0d is enabled", q, q));
      foreach (all[i]) begin
        mtm_expect e = all[i];
        if (!e.cls || e.dst != q || e.delivered || e.missing || e.sched_state == SchedDropped)
          continue;
        if (!e.may_drop && !e.may_skip)
          mtm_log::error($sformatf("%0s was not sent before its queue was frozen again",
                                   e.describe()));
        e.missing  = 1;
        e.may_drop = 1;
        pending--;
        key = flow_key(e.src, e.dst, e.cls);
        foreach (flows[key][k]) begin
          if (flows[key][k] == e) begin
            flows[key].delete(k);
            break;
          end
        end
      end
      sched.freeze(q);
    endfunction

    function void predict(mtm_ingress_obs obs);
      int p;
      int beats;
      int length;
      int dest_count;
      int limit_words;
      bit keep_ok;
      int first_bad;
      bit cls;
      int stream;
      mtm_expect e;
      int unsigned id;

      p = obs.src;
      if (discard_pending[p]) begin
        discard_pending[p] = 0;
        ing_count[p][CntResetDiscard]++;
        return;
      end
      if (!obs.enabled) return;

      // frame shape
      beats = obs.words.size();
      keep_ok = 1;
      first_bad = -1;
      for (int k = 0; k < beats; k++) begin
        if ((k < beats - 1) ? (obs.keeps[k] != 4'hF) : !keep_is_tail(obs.keeps[k])) begin
          keep_ok = 0;
          if (first_bad < 0) first_bad = k;
        end
      end
      length = WordBytes * (beats - 1) + (keep_ok ? $countones(obs.keeps[beats-1]) : WordBytes);
      cls = obs.user.cls;
      stream = int'(obs.user.stream);
      dest_count = $countones(obs.user.dest);

      // classification, first matching row
      if (dest_count == 0 || (cls && dest_count > 1)) begin
        ing_count[p][CntBadDest]++;
        return;
      end
      if (cls && !obs.stream_en) begin
        ing_count[p][CntBadStream]++;
        return;
      end
      if (cls) begin
        sched.last_end[p] = obs.last_cycle;
        sched_prev_last[p] = obs.last_cycle;
        sched_prev_clear[p] = obs.reserve_known && line_rate(obs.beat_cycles);
      end

      e = new();
      e.src = p;
      e.cls = cls;
      e.stream = cls ? stream : -1;
      e.first_cycle = obs.first_cycle;
      e.second_cycle = obs.second_cycle;
      e.last_cycle = obs.last_cycle;
      e.itime = obs.itime;
      e.in_len = length;
      for (int i = 0; i < NumPorts; i++) if (obs.user.dest[i]) e.dst = i;

      if (!cls) begin
        if (length > MaxFrameBytes) ing_count[p][CntOversize]++;
        else if (length < MinFrameBytes) ing_count[p][CntRunt]++;
        else if (!keep_ok) ing_count[p][CntBadTkeep]++;
        else if (obs.fcs_error) ing_count[p][CntFcsError]++;
        else if (dest_count > 1) begin
          multicast[p]++;
          for (int k = 0; k < beats; k++)
          for (int b = 0; b < WordBytes; b++)
          if (k < beats - 1 || obs.keeps[k][b]) e.data.push_back(obs.words[k][8*b+:8]);
          add_multicast(e, obs.user.dest);
        end else begin
          e.may_drop = !no_loss || be_full_allowed;
          e.round = round_now;
          for (int k = 0; k < beats; k++)
          for (int b = 0; b < WordBytes; b++)
          if (k < beats - 1 || obs.keeps[k][b]) e.data.push_back(obs.words[k][8*b+:8]);
          add(e);
          if (e.id != 0 && by_id.exists(e.id) && by_id[e.id] == e) pool.stage(e, obs.last_cycle);
        end
        return;
      end

      // scheduled: forwarded, errored when anything went wrong
      limit_words = (obs.stream_len + WordBytes - 1) / WordBytes;
      e.may_drop = !no_loss;
      e.sched_state = obs.sched_state;
      e.sched_seq = obs.sched_seq;
      e.sched_words = mtm_sched_model::words_of(obs.stream_len);
      e.reserve_known = obs.reserve_known;
      e.beat_cycles = obs.beat_cycles;
      case (e.sched_state)
        SchedPlaced: e.may_drop = 0;
        SchedDropped: begin
          e.may_drop = 1;
          sched_drops[p]++;
        end
        default: sched_open[p]++;
      endcase
      if (beats > limit_words) begin
        ing_count[p][CntTruncated]++;
        e.ingress_error = 1;
        e.truncated = 1;
        if (first_bad >= 0 && first_bad < limit_words) e.loose_words = first_bad;
        for (int k = 0; k < limit_words; k++)
        for (int b = 0; b < WordBytes; b++) e.data.push_back(obs.words[k][8*b+:8]);
      end else begin
        if (!keep_ok) e.loose_words = first_bad;
        if (length < MinFrameBytes) begin
          ing_count[p][CntRunt]++;
          e.ingress_error = 1;
        end else if (!keep_ok) begin
          ing_count[p][CntBadTkeep]++;
          e.ingress_error = 1;
        end else if (obs.fcs_error) begin
          ing_count[p][CntFcsError]++;
          e.ingress_error = 1;
        end
        for (int k = 0; k < beats; k++)
        for (int b = 0; b < WordBytes; b++)
        if (k < beats - 1 || !keep_ok || obs.keeps[k][b]) e.data.push_back(obs.words[k][8*b+:8]);
      end
      e.errored  = e.ingress_error;
      e.may_skip = e.ingress_error;
      add(e);
    endfunction

    function void add(mtm_expect e);
      e.id = (e.data.size() >= 6) ? frame_id_bytes(e.data) : 0;
      if (e.id == 0 || by_id.exists(e.id)) begin
        mtm_log::error($sformatf("stimulus frame without a unique identifier: %0s", e.describe()));
        return;
      end
      if (directive.exists(e.id)) e.directive = directive[e.id];
      if (e.directive == MustDeliver) begin
        e.may_drop = 0;
        e.may_skip = 0;
      end
      by_id[e.id] = e;
      all.push_back(e);
      expected_from[e.src]++;
      // a frame that its frozen queue drops is not awaited
      if (e.sched_state != SchedDropped) begin
        flows[flow_key(e.src, e.dst, e.cls)].push_back(e);
        pending++;
      end

      // egress frames seen before their ingress ended
      for (int i = 0; i < parked.size(); i++) begin
        if (frame_id(parked[i].words) == e.id) begin
          mtm_egress_frame frame = parked[i];
          parked.delete(i);
          check(frame, e);
          break;
        end
      end
    endfunction

    static function int unsigned frame_id_bytes(const ref byte unsigned data[$]);
      return {data[5], data[4], data[3], data[2]};
    endfunction

    function void deliver(mtm_egress_frame frame);
      int unsigned id;
      frames_out[frame.port]++;
      id = frame_id(frame.words);
      if (by_copy.exists(copy_key(id, frame.port))) begin
        check(frame, by_copy[copy_key(id, frame.port)]);
        return;
      end
      if (mc_by_id.exists(id)) begin
        mtm_log::error($sformatf("multicast frame %0d from port %0d left on port %0d, outside its destinations %b",
                                 id, mc_by_id[id].src, frame.port, mc_by_id[id].dest));
        return;
      end
      if (!by_id.exists(id)) begin
        parked.push_back(frame);
        return;
      end
      check(frame, by_id[id]);
    endfunction

    function void copy_resolved(mtm_expect e, longint end_cycle);
      longint seen = (end_cycle >= 0) ? end_cycle : pool.now;
      e.mc.resolved[e.dst] = 1;
      if (seen > e.mc.busy_end) e.mc.busy_end = seen;
      if ((e.mc.resolved | e.mc.skipped) == e.mc.dest) pool.mc_close(e.mc.busy_index, e.mc.busy_end);
      if (e.delivered) e.mc.sent[e.dst] = 1;
      if (e.reference) pool.reference_done(e.dst, end_cycle);
      e.reference = 0;
    endfunction

    function void check(mtm_egress_frame frame, mtm_expect e);
      int key;
      int beats;
      byte unsigned seen[$];
      bit errored;
      bit keep_ok;
      int compare_bytes;

      if (e.delivered) begin
        mtm_log::error($sformatf("port %0d sent %0s a second time", frame.port, e.describe()));
        return;
      end
      if (e.missing) begin
        mtm_log::error($sformatf(
                       "port %0d sent %0s after a later frame of its flow", frame.port, e.describe()
                       ));
        return;
      end
      if (frame.port != e.dst) begin
        mtm_log::error($sformatf("%0s left on port %0d", e.describe(), frame.port));
        return;
      end

      // reservation order of a frozen queue
      if (e.sched_state == SchedDropped) begin
        mtm_log::error($sformatf("%0s was sent, its queue had no room for its %0d words at reservation",
                                 e.describe(), e.sched_words));
        e.delivered = 1;
        return;
      end
      if (e.sched_seq >= 0) begin
        if (e.sched_seq <= sched.last_seq[e.dst])
          mtm_log::error($sformatf("%0s left as reservation %0d of its queue after reservation %0d",
                                   e.describe(), e.sched_seq, sched.last_seq[e.dst]));
        else sched.last_seq[e.dst] = e.sched_seq;
      end

      // flow order: everything ahead of this frame is now missing
      key = flow_key(e.src, e.dst, e.cls);
      while (flows[key].size() > 0 && flows[key][0] != e) begin
        mtm_expect gone = flows[key].pop_front();
        gone.missing = 1;
        pending--;
        if (gone.mc != null) copy_resolved(gone, -1);
        if (!gone.may_drop && !gone.may_skip)
          mtm_log::error($sformatf(
                         "%0s is missing, %0s arrived behind it", gone.describe(), e.describe()));
      end
      if (flows[key].size() > 0) void'(flows[key].pop_front());
      e.delivered = 1;
      pending--;
      e.first_valid = frame.first_valid;
      e.latency = frame.first_valid - e.first_cycle;
      if (e.cls) sched_start_check(e, frame.first_valid);
      e.beat_cycles.delete();

      // rounds at one egress
      if (!e.cls && e.round >= 0) begin
        if (e.round < last_round[e.dst])
          mtm_log::error($sformatf("%0s of round %0d left after a frame of round %0d", e.describe(),
                                   e.round, last_round[e.dst]));
        else last_round[e.dst] = e.round;
      end

      if (e.directive == MustSkip)
        mtm_log::error($sformatf("%0s should have been skipped but was sent", e.describe()));
      if (e.must_drop)
        mtm_log::error($sformatf("%0s was sent, the pool rules drop it (%0s)", e.describe(),
                                 outcome_names(pool.by_id[e.id].outcomes)));

      // beats and bytes
      beats   = frame.words.size();
      keep_ok = 1;
      for (int k = 0; k < beats; k++) begin
        if ((k < beats - 1) ? (frame.keeps[k] != 4'hF) : !keep_is_tail(frame.keeps[k])) keep_ok = 0;
        for (int b = 0; b < WordBytes; b++)
        if (k < beats - 1 || frame.keeps[k][b]) seen.push_back(frame.words[k][8*b+:8]);
        if (frame.users[k].itime != e.itime)
          mtm_log::error(
              $sformatf(
              "%0s beat %0d itime %0d, expected %0d", e.describe(), k, frame.users[k].itime, e.itime
              ));
      end
      if (!keep_ok)
        mtm_log::error($sformatf("%0s sent with an illegal tkeep pattern", e.describe()));

      if (e.loose_words >= 0) begin
        compare_bytes = WordBytes * e.loose_words;
        if (seen.size() < compare_bytes)
          mtm_log::error($sformatf(
                         "%0s sent with %0d bytes, at least %0d expected",
                         e.describe(),
                         seen.size(),
                         compare_bytes
                         ));
      end else begin
        compare_bytes = e.data.size();
        if (seen.size() != e.data.size())
          mtm_log::error(
              $sformatf(
              "%0s sent with %0d bytes, expected %0d", e.describe(), seen.size(), e.data.size()));
      end
      for (int i = 0; i < compare_bytes && i < seen.size(); i++) begin
        if (seen[i] != e.data[i]) begin
          mtm_log::error($sformatf(
                         "%0s byte %0d is %02x, expected %02x", e.describe(), i, seen[i], e.data[i]
                         ));
          break;
        end
      end

      // errored flag on the last beat
      errored = frame.users[beats-1].errored;
      if (errored && !e.errored && frame.late_beats == 0)
        mtm_log::error($sformatf("%0s marked errored without a cause, first beat taken in %0d, %0s",
                                 e.describe(), frame.taken[0], frame.late_text()));
      if (!errored && (e.errored || frame.late_beats > 0))
        mtm_log::error($sformatf(
                       "%0s not marked errored (ingress error %0d, %0s)",
                       e.describe(),
                       e.ingress_error,
                       frame.late_text()
                       ));
      if (e.cls && e.ingress_error) errored_sched_out[e.dst]++;
      e.data.delete();
      if (e.mc != null) begin
        // the decision lies between three cycles after the last beat and the copy's first beat
        if (pool.egress_bit_always(e.dst, 1'b0, e.mc.last_cycle + 3, frame.first_valid - 2))
          mtm_log::error($sformatf("%0s was sent, its egress was disabled in every cycle in which the frame can have been decided",
                                   e.describe()));
        pool.stop_close(e.mc.last_cycle, frame.end_cycle);
        mc_pos[copy_key(e.id, e.dst)] = mc_order[e.dst].size();
        mc_order[e.dst].push_back(e.mc);
        copy_resolved(e, frame.end_cycle);
      end else begin
        pool.deliver(e.id, frame.end_cycle);
      end
    endfunction

    // A multicast frame takes its place in every accepted queue in one cycle, so two frames sent
    // at two common egress ports leave both in the same order.
    function void check_merge_order();
      int errors = 0;
      int last;
      int pos;
      merge_pairs = 0;
      for (int d = 0; d < NumPorts; d++) begin
        for (int x = 0; x < NumPorts; x++) begin
          if (x == d) continue;
          last = -1;
          foreach (mc_order[d][i]) begin
            if (!mc_pos.exists(copy_key(mc_order[d][i].id, x))) continue;
            pos = mc_pos[copy_key(mc_order[d][i].id, x)];
            if (x > d) merge_pairs++;
            if (pos < last) begin
              if (errors++ < 5)
                mtm_log::error($sformatf(
                               "multicast frame %0d left egress %0d after frame %0d, and egress %0d before it",
                               mc_order[d][i].id, d, mc_order[x][last].id, x));
            end else begin
              last = pos;
            end
          end
        end
      end
      if (errors > 5) mtm_log::error($sformatf("%0d multicast merge order violations", errors));
    endfunction

    // at the end of a test, with every counter read over APB
    function void final_check(int ing_read[NumPorts][IngCounters],
                              int egr_read[NumPorts][EgrCounters], int underrun_frames[NumPorts],
                              int underrun_open[NumPorts]);
      int missing_be[NumPorts];
      int missing_sched[NumPorts];
      int missing_sched_err_src[NumPorts];
      int missing_sched_err_dst[NumPorts];
      int total_sched_missing;
      int total_sched_counted;
      int resource;
      int lost;
      int place_missing[NumPorts];
      int pool_only[NumPorts];
      int be_only[NumPorts];
      int skipped[NumPorts];
      int forwarded_causes[4] = '{CntTruncated, CntBadTkeep, CntRunt, CntFcsError};
      int deficit;
      int mc_none[NumPorts];
      int none_sizes[NumPorts][$];
      int copies_missing[NumPorts];
      int copies_none[NumPorts];
      int whole;
      int nodest[NumPorts];
      int mc_low;
      int mc_high;
      int mc_counted;
      int mc_missing;

      pool.flush();
      if (!pool.strict && mc_all.size() == 0) pool.check_room();
      check_merge_order();
      $display("%0s", start_summary());
      foreach (missing_be[p]) begin
        place_missing[p] = 0;
        pool_only[p] = 0;
        be_only[p] = 0;
        skipped[p] = 0;
        missing_be[p] = 0;
        missing_sched[p] = 0;
        missing_sched_err_src[p] = 0;
        missing_sched_err_dst[p] = 0;
        mc_none[p] = 0;
        copies_missing[p] = 0;
        copies_none[p] = 0;
        nodest[p] = 0;
      end
      lost = 0;
      ing_last = ing_read;
      egr_last = egr_read;
      foreach (parked[i])
      mtm_log::error($sformatf(
                     "port %0d sent an unknown frame (id %0d, %0d beats)",
                     parked[i].port,
                     frame_id(
                         parked[i].words
                     ),
                     parked[i].words.size()
                     ));
      parked.delete();

      foreach (all[i]) begin
        mtm_expect e = all[i];
        if (e.delivered) continue;
        e.missing = 1;
        // a unicast drop that the test directs is no loss
        if (e.directive == MustSkip && e.mc == null && !e.cls) skipped[e.src]++;
        else if (e.directive == MustDeliver || (!e.may_drop && !e.may_skip)) begin
          if (lost < 10) mtm_log::error($sformatf("%0s never arrived", e.describe()));
          lost++;
        end
        if (e.mc != null) continue;
        if (!e.cls) begin
          missing_be[e.src]++;
          if (e.must_place && e.directive != MustSkip) begin
            place_missing[e.src]++;
            mtm_log::info($sformatf("%0s missing, the pool rules place it", e.describe()));
          end else if (e.drop_causes == 1) pool_only[e.src]++;
          else if (e.drop_causes == 2) be_only[e.src]++;
        end else if (!e.ingress_error) missing_sched[e.src]++;
        else begin
          missing_sched_err_src[e.src]++;
          missing_sched_err_dst[e.dst]++;
        end
      end
      if (lost > 0) mtm_log::error($sformatf("%0d frames lost in total", lost));

      // multicast frames without any copy sent, and copies missing from the others
      foreach (mc_all[i]) begin
        mtm_mc_frame f = mc_all[i];
        if (f.sent == '0) begin
          mc_none[f.src]++;
          none_sizes[f.src].push_back(f.dest_count());
          for (int d = 0; d < NumPorts; d++) if (f.dest[d]) copies_none[d]++;
        end else begin
          for (int d = 0; d < NumPorts; d++) if (f.dest[d] && !f.sent[d]) copies_missing[d]++;
        end
      end
      mc_low = 0;
      mc_high = 0;
      mc_counted = 0;
      mc_missing = 0;

      total_sched_missing = 0;
      total_sched_counted = 0;
      for (int p = 0; p < NumPorts; p++) begin
        foreach (ing_count[p][i]) begin
          if (i inside {CntRingDrop, CntPoolFull, CntBeFull, CntSchedFull, CntStagingFull, CntFrameIn,
                        CntTruncated, CntBadTkeep, CntRunt, CntFcsError})
            continue;
          if (ing_read[p][i] != ing_count[p][i])
            mtm_log::error($sformatf(
                           "ingress %0d counter %0s is %0d, expected %0d",
                           p,
                           ing_counter_name(
                               i
                           ),
                           ing_read[p][i],
                           ing_count[p][i]
                           ));
        end

        // A scheduled frame dropped as sched_full is counted there alone, so the counters of the
        // forwarded errors fall short by exactly the errored frames among those drops.
        deficit = 0;
        foreach (forwarded_causes[k]) begin
          int i = forwarded_causes[k];
          if (ing_read[p][i] > ing_count[p][i])
            mtm_log::error($sformatf("ingress %0d counter %0s is %0d, expected at most %0d", p,
                                     ing_counter_name(i), ing_read[p][i], ing_count[p][i]));
          deficit += ing_count[p][i] - ing_read[p][i];
        end
        if (deficit != ing_read[p][CntSchedFull] - missing_sched[p])
          mtm_log::error($sformatf(
                         "ingress %0d: truncated, bad_tkeep, runt and fcs_error %0d short of the frames seen, sched_full %0d with %0d frames without error missing",
                         p, deficit, ing_read[p][CntSchedFull], missing_sched[p]));

        // resource drops
        resource = ing_read[p][CntStagingFull] + ing_read[p][CntBeFull] + ing_read[p][CntPoolFull];
        if (no_loss && (resource - skipped[p] - (be_full_allowed ? ing_read[p][CntBeFull] : 0) != 0 ||
                        ing_read[p][CntSchedFull] != sched_drops[p]))
          mtm_log::error($sformatf(
                         "ingress %0d dropped frames for lack of room (staging %0d be %0d pool %0d sched %0d)",
                         p,
                         ing_read[p][CntStagingFull],
                         ing_read[p][CntBeFull],
                         ing_read[p][CntPoolFull],
                         ing_read[p][CntSchedFull]
                         ));
        // multicast frames dropped whole at their source, the rest of those without a copy lost
        // every destination to mc_drop
        whole = resource + ing_read[p][CntRingDrop] - missing_be[p];
        if (ing_read[p][CntRingDrop] > mc_none[p] || whole < 0 || whole > mc_none[p])
          mtm_log::error($sformatf(
                         "ingress %0d: %0d unicast best-effort frames missing and %0d of %0d multicast frames without a copy sent, counted staging_full %0d be_full %0d pool_full %0d ring_drop %0d",
                         p,
                         missing_be[p],
                         mc_none[p],
                         multicast[p],
                         ing_read[p][CntStagingFull],
                         ing_read[p][CntBeFull],
                         ing_read[p][CntPoolFull],
                         ing_read[p][CntRingDrop]
                         ));
        else begin
          nodest[p] = mc_none[p] - whole;
          none_sizes[p].sort();
          for (int k = 0; k < nodest[p]; k++) begin
            mc_low += none_sizes[p][k];
            mc_high += none_sizes[p][none_sizes[p].size()-1-k];
          end
        end
        // a frame may find the ring without room while a queue holds a lent segment
        if (no_loss && !mc_loss_allowed && ing_read[p][CntRingDrop] > ring_lend[p])
          mtm_log::error($sformatf("ingress %0d dropped %0d multicast frames (ring_drop), %0d of them met a lent segment at most",
                                   p, ing_read[p][CntRingDrop], ring_lend[p]));
        // exact where every scheduled request of the port went to a frozen queue
        if (sched_open[p] == 0 && ing_read[p][CntSchedFull] != sched_drops[p])
          mtm_log::error($sformatf("ingress %0d sched_full is %0d, its frozen queues dropped %0d of its frames",
                                   p, ing_read[p][CntSchedFull], sched_drops[p]));
        if (ing_read[p][CntSchedFull] < missing_sched[p] ||
            ing_read[p][CntSchedFull] > missing_sched[p] + missing_sched_err_src[p])
          mtm_log::error($sformatf(
                         "ingress %0d: %0d scheduled frames missing (%0d more errored), sched_full %0d",
                         p,
                         missing_sched[p],
                         missing_sched_err_src[p],
                         ing_read[p][CntSchedFull]
                         ));
        // every missing best-effort frame is counted once, under a cause its decision allows
        if (ing_read[p][CntStagingFull] < place_missing[p] ||
            ing_read[p][CntStagingFull] + ing_read[p][CntPoolFull] < place_missing[p] + pool_only[p] ||
            ing_read[p][CntStagingFull] + ing_read[p][CntBeFull] < place_missing[p] + be_only[p])
          mtm_log::error($sformatf(
                         "ingress %0d: %0d frames missing that the pool rules place, %0d that only pool_full and %0d that only be_full can count, counted staging_full %0d pool_full %0d be_full %0d",
                         p,
                         place_missing[p],
                         pool_only[p],
                         be_only[p],
                         ing_read[p][CntStagingFull],
                         ing_read[p][CntPoolFull],
                         ing_read[p][CntBeFull]
                         ));
        if (!pool.enabled_since_clear && ing_read[p][CntPoolFull] != 0)
          mtm_log::error($sformatf("ingress %0d pool_full is %0d with the pool disabled", p,
                                   ing_read[p][CntPoolFull]));
        total_sched_missing += missing_sched[p] + missing_sched_err_src[p];
        total_sched_counted += ing_read[p][CntSchedFull] + egr_read[p][CntCtSkipped];

        if (ing_read[p][CntFrameIn] != expected_from[p] + multicast[p] - resource
                                       - ing_read[p][CntSchedFull] - ing_read[p][CntRingDrop] - nodest[p])
          mtm_log::error($sformatf(
                         "ingress %0d frame_in is %0d, expected %0d",
                         p,
                         ing_read[p][CntFrameIn],
                         expected_from[p] + multicast[p] - resource -
                                   ing_read[p][CntSchedFull] - ing_read[p][CntRingDrop] - nodest[p]
                         ));

        // mc_drop at each destination
        mc_counted += egr_read[p][CntMcDrop];
        mc_missing += copies_missing[p];
        if (egr_read[p][CntMcDrop] < copies_missing[p] ||
            egr_read[p][CntMcDrop] > copies_missing[p] + copies_none[p])
          mtm_log::error($sformatf(
                         "egress %0d mc_drop is %0d, %0d copies missing from frames sent elsewhere and %0d from frames sent nowhere",
                         p,
                         egr_read[p][CntMcDrop],
                         copies_missing[p],
                         copies_none[p]
                         ));
        if (no_loss && !mc_loss_allowed && egr_read[p][CntMcDrop] != 0)
          mtm_log::error($sformatf("egress %0d mc_drop is %0d", p, egr_read[p][CntMcDrop]));

        // egress
        if (egr_read[p][CntCtSkipped] > missing_sched_err_dst[p])
          mtm_log::error($sformatf(
                         "egress %0d ct_skipped is %0d, only %0d errored frames missing",
                         p,
                         egr_read[p][CntCtSkipped],
                         missing_sched_err_dst[p]
                         ));
        if (egr_read[p][CntCtErrored] != errored_sched_out[p])
          mtm_log::error($sformatf(
                         "egress %0d ct_errored is %0d, expected %0d",
                         p,
                         egr_read[p][CntCtErrored],
                         errored_sched_out[p]
                         ));
        if (egr_read[p][CntFrameOut] != frames_out[p])
          mtm_log::error($sformatf(
                         "egress %0d frame_out is %0d, expected %0d",
                         p,
                         egr_read[p][CntFrameOut],
                         frames_out[p]
                         ));
        // a frame still on its way may not be counted yet
        if (egr_read[p][CntUnderrun] < underrun_frames[p] ||
            egr_read[p][CntUnderrun] > underrun_frames[p] + underrun_open[p])
          mtm_log::error($sformatf(
                         "egress %0d underrun is %0d, %0d frames sent and %0d in progress had a late beat",
                         p,
                         egr_read[p][CntUnderrun],
                         underrun_frames[p],
                         underrun_open[p]
                         ));
        if (no_loss && underrun_frames[p] + underrun_open[p] != 0)
          mtm_log::error($sformatf("egress %0d underran in %0d frames", p,
                                   underrun_frames[p] + underrun_open[p]));
        if (egr_read[p][CntTooLong] != 0)
          mtm_log::error($sformatf(
                         "egress %0d too_long is %0d with open gates", p, egr_read[p][CntTooLong]));
      end
      if (mc_counted < mc_missing + mc_low || mc_counted > mc_missing + mc_high)
        mtm_log::error($sformatf(
                       "mc_drop adds up to %0d, the copies missing explain %0d to %0d",
                       mc_counted,
                       mc_missing + mc_low,
                       mc_missing + mc_high
                       ));
      if (total_sched_counted != total_sched_missing)
        mtm_log::error($sformatf(
                       "%0d scheduled frames missing, sched_full plus ct_skipped is %0d",
                       total_sched_missing,
                       total_sched_counted
                       ));
    endfunction
  endclass

  // time input, one call per cycle
  class mtm_timebase;
    virtual function logic [71:0] next(longint now, logic [71:0] current);
      return current + 72'd4000;
    endfunction
  endclass

  class mtm_env;
    mtm_ingress_mac ingress[NumPorts];
    mtm_egress_mac egress[NumPorts];
    mtm_traffic traffic[NumPorts];
    mtm_apb_master apb;
    mtm_ref_model model;
    mtm_ingress_obs ingress_obs[NumPorts];
    mtm_timebase timebase;

    longint now;
    logic [63:0] time_ns;
    logic [7:0] time_frac;
    bit [2:0] reset_history;
    int low_edges;
    bit in_reset;
    longint first_cycle_out;
    longint last_activity;
    longint cycle_limit;
    int resets;
    bit burst_after_reset;
    logic [NumPorts-1:0] first_cycle_beats;

    // egress stability
    bit held_valid[NumPorts];
    word_t held_data[NumPorts];
    keep_t held_keep[NumPorts];
    bit held_last[NumPorts];
    egr_user_t held_user[NumPorts];

    // drive values
    logic [NumPorts-1:0] s_tvalid;
    word_t [NumPorts-1:0] s_tdata;
    keep_t [NumPorts-1:0] s_tkeep;
    logic [NumPorts-1:0] s_tlast;
    ing_user_t [NumPorts-1:0] s_tuser;
    logic [NumPorts-1:0] m_tready;

    function new(longint cycle_limit);
      for (int p = 0; p < NumPorts; p++) begin
        ingress[p] = new(p);
        egress[p] = new(p);
        traffic[p] = null;
        held_valid[p] = 0;
      end
      apb = new();
      model = new();
      timebase = new();
      this.cycle_limit = cycle_limit;
      now = 0;
      time_ns = {32'($urandom), 32'($urandom)};
      time_frac = 8'($urandom);
      reset_history = '0;
      low_edges = 0;
      in_reset = 0;
      first_cycle_out = -1;
      last_activity = 0;
      drive();
    endfunction

    function void drive();
      for (int p = 0; p < NumPorts; p++) begin
        s_tvalid[p] = ingress[p].valid;
        s_tdata[p]  = ingress[p].data;
        s_tkeep[p]  = ingress[p].keep;
        s_tlast[p]  = ingress[p].last;
        s_tuser[p]  = ingress[p].user;
        m_tready[p] = egress[p].ready;
      end
    endfunction

    function bit ingress_idle();
      for (int p = 0; p < NumPorts; p++) begin
        if (!ingress[p].idle()) return 0;
        if (traffic[p] != null && traffic[p].has_next()) return 0;
      end
      return 1;
    endfunction

    function void enter_reset();
      resets++;
      model.reset();
      for (int p = 0; p < NumPorts; p++) begin
        egress[p].abort();
        egress[p].clear_totals();
        ingress_obs[p] = null;
        held_valid[p]  = 0;
      end
      apb.abort();
    endfunction

    function void tick(bit rst_n, logic [NumPorts-1:0] s_tready, logic [NumPorts-1:0] m_tvalid,
                       word_t [NumPorts-1:0] m_tdata, keep_t [NumPorts-1:0] m_tkeep,
                       logic [NumPorts-1:0] m_tlast, egr_user_t [NumPorts-1:0] m_tuser, bit pready,
                       word_t prdata, bit pslverr);
      mtm_apb_txn txn;
      mtm_egress_frame frame;
      bit reset_now;
      bit launch;
      bit presenting[NumPorts];
      int taken[NumPorts];

      mtm_log::now = now;
      if (now > cycle_limit) $fatal(1, "watchdog: cycle limit %0d reached", cycle_limit);

      reset_history = {reset_history[1:0], rst_n};
      reset_now = reset_history != 3'b111;
      low_edges = rst_n ? 0 : low_edges + 1;

      if (reset_now) begin
        if (!in_reset) enter_reset();
        in_reset = 1;
        // the first edge after rst_ni falls is not checked, because a synchronizer whose random
        // initial output is already low gives no reset edge in zero-delay simulation, so the flops
        // clear only at that clock edge, while in silicon the reset acts at once
        if (low_edges != 1 && (s_tready != '0 || m_tvalid != '0 || pready))
          mtm_log::error(
              $sformatf(
              "outputs active in reset: tready %h tvalid %h pready %b", s_tready, m_tvalid, pready
              ));
      end else begin
        if (in_reset) begin
          first_cycle_out   = now;
          first_cycle_beats = '0;
        end
        in_reset = 0;
        if (s_tready != '1)
          mtm_log::error($sformatf("s_axis_tready_o low outside reset: %h", s_tready));

        for (int p = 0; p < NumPorts; p++) begin
          // ingress monitor
          if (s_tvalid[p] && s_tready[p]) begin
            last_activity = now;
            if (now == first_cycle_out) first_cycle_beats[p] = 1;
            if (ingress_obs[p] == null) begin
              ingress_obs[p] = new();
              ingress_obs[p].src = p;
              ingress_obs[p].user = s_tuser[p];
              ingress_obs[p].first_cycle = now;
              ingress_obs[p].itime = time_ns[ITimeLsb+:ITimeW];
              ingress_obs[p].enabled = model.ingress_en[p];
              ingress_obs[p].stream_en = model.stream_en[s_tuser[p].stream];
              ingress_obs[p].stream_len = model.stream_len[s_tuser[p].stream];
              model.sched_request(ingress_obs[p]);
            end
            if (ingress_obs[p].words.size() == 1) ingress_obs[p].second_cycle = now;
            ingress_obs[p].words.push_back(s_tdata[p]);
            ingress_obs[p].keeps.push_back(s_tkeep[p]);
            if (ingress_obs[p].user.cls) ingress_obs[p].beat_cycles.push_back(now);
            if (s_tlast[p]) begin
              ingress_obs[p].fcs_error  = s_tuser[p].fcs_error;
              ingress_obs[p].last_cycle = now;
              model.predict(ingress_obs[p]);
              ingress_obs[p] = null;
            end
          end

          // egress stability
          if (held_valid[p] && (!m_tvalid[p] || m_tdata[p] != held_data[p] ||
                                m_tkeep[p] != held_keep[p] || m_tlast[p] != held_last[p] ||
                                m_tuser[p] != held_user[p]))
            mtm_log::error($sformatf("egress %0d changed a beat before the MAC took it", p));
          held_valid[p] = m_tvalid[p] && !m_tready[p];
          held_data[p]  = m_tdata[p];
          held_keep[p]  = m_tkeep[p];
          held_last[p]  = m_tlast[p];
          held_user[p]  = m_tuser[p];

          // egress monitor
          if (m_tvalid[p] && m_tready[p]) last_activity = now;
          if (m_tvalid[p] && model.sched.frozen[p])
            mtm_log::error($sformatf("egress %0d presents a beat while EGRESS_EN holds its frozen queue",
                                     p));
          frame =
              egress[p].sample(now, m_tvalid[p], m_tdata[p], m_tkeep[p], m_tlast[p], m_tuser[p]);
          if (frame != null) model.deliver(frame);
        end

        txn = apb.sample(pready, prdata, pslverr);
        if (txn != null) register_access(txn);
        for (int p = 0; p < NumPorts; p++) begin
          presenting[p] = egress[p].busy || egress[p].first_valid >= 0 || m_tvalid[p];
          taken[p] = (egress[p].current != null) ? egress[p].current.words.size() : 0;
        end
        model.pool.tick(now, presenting, taken, model.egress_en);
      end

      // next cycle, the last one in reset may launch a beat on every port and an APB access
      launch = reset_now && reset_history[1:0] == 2'b11;
      for (int p = 0; p < NumPorts; p++) begin
        if (traffic[p] != null && traffic[p].has_next() && ingress[p].queue.size() == 0)
          ingress[p].queue.push_back(traffic[p].next());
        if (launch && burst_after_reset) ingress[p].force_beat = 1;
        ingress[p].cycle = now + 1;
        ingress[p].step();
        egress[p].step();
      end
      if (!reset_now || launch) apb.step();
      drive();
      {time_ns, time_frac} = timebase.next(now, {time_ns, time_frac});
      now++;
    endfunction

    // register model, checked at the completion of every access
    function void register_access(mtm_apb_txn txn);
      bit expect_error;
      bit compare;
      word_t expect_data;
      word_t mask;
      int unsigned addr;
      int unsigned offset;
      int index;
      int max_waits;

      addr = txn.addr;
      max_waits = 0;
      expect_error = 0;
      compare = 0;
      mask = '1;
      expect_data = '0;
      // tests that check their own accesses still move the ring size of the model
      if (!txn.check) begin
        if (txn.write && addr == RegRingCfg && txn.strb == 4'hF && !txn.slverr &&
            txn.wdata[1:0] != 2'd3)
          model.set_ring_size(int'(txn.wdata[1:0]), now);
        return;
      end
      if (txn.write && txn.strb != 4'hF) expect_error = 1;

      if (addr == RegId) begin
        if (txn.write) expect_error = 1;
        compare = 1;
        expect_data = IdValue;
      end else if (addr == RegBuild) begin
        if (txn.write) expect_error = 1;
        compare = 1;
        expect_data = {8'(PoolSegWords / BankWords), 8'(FixedBanks), 8'($clog2(NumBanks)),
                       8'(NumPorts)};
      end else if (addr == RegIngressEn || addr == RegEgressEn) begin
        compare = 1;
        mask = word_t'({NumPorts{1'b1}});
        if (txn.write && !expect_error) begin
          if (addr == RegIngressEn) model.ingress_en = txn.wdata[NumPorts-1:0];
          else model.egress_en = txn.wdata[NumPorts-1:0];
          for (int q = 0; q < NumPorts; q++)
          if (addr == RegEgressEn && txn.wdata[q] && model.sched.frozen[q]) model.sched.thaw(q);
        end
        expect_data = (addr == RegIngressEn) ? word_t'(model.ingress_en) : word_t'(model.egress_en);
      end else if (addr == RegPoolCfg) begin
        compare = 1;
        mask = PoolCfgMask;
        if (txn.write && txn.wdata[15:10] != 0) expect_error = 1;
        if (txn.write && !expect_error) begin
          model.pool_cfg = txn.wdata & PoolCfgMask;
          model.pool.config_value(now + 1, model.pool_cfg);
        end
        expect_data = model.pool_cfg;
      end else if (addr == RegRingCfg) begin
        // a size other than the one in force is refused while the ring or a claimed segment is
        // in use, which the ring tests check by hand
        compare = 1;
        mask = 32'h0000_0003;
        if (txn.write && txn.wdata[1:0] == 2'd3) expect_error = 1;
        // the answer comes in the cycle after the decision, a refusal from another size only
        if (txn.write && !expect_error) begin
          max_waits = 3;
          if (txn.waits == 0)
            mtm_log::error("RING_CFG write answered without waiting for the reservation pipeline");
          if (int'(txn.wdata[1:0]) != model.ring_size) begin
            model.ring_size_answer(now - 1, int'(txn.wdata[1:0]), txn.slverr);
            expect_error = txn.slverr;
          end
          if (!txn.slverr) model.set_ring_size(int'(txn.wdata[1:0]), now);
        end
        expect_data = word_t'(model.ring_size);
      end else if (addr == RegRingStatus) begin
        if (txn.write) expect_error = 1;
        compare = 1;
        // CHANGE, EMPTY and LENT are checked where the windows of the model decide them
        mask = 32'hFFFF_FFE3;
        expect_data = word_t'(model.ring_size);
        if (!txn.write && !txn.slverr) model.ring_status_value(now - 2, txn.rdata);
        // CHANGE needs every descriptor free, which is EMPTY
        if (!txn.write && !txn.slverr && txn.rdata[2] && !txn.rdata[3])
          mtm_log::error($sformatf("RING_STATUS %08x: CHANGE set while EMPTY is clear", txn.rdata));
      end else if (addr == RegRingWatermark || addr == RegDescWatermark) begin
        compare = 1;
        mask = (addr == RegRingWatermark) ? ~word_t'(RingWatermarkMask) : ~word_t'(DescWatermarkMask);
        if (!txn.write && addr == RegRingWatermark && int'(txn.rdata[13:0]) > NumPorts * BankWords)
          mtm_log::error($sformatf("RING_WATERMARK %0d above %0d words", txn.rdata[13:0],
                                   NumPorts * BankWords));
        // every descriptor in use holds a frame of at least 17 ring words
        if (!txn.write && addr == RegDescWatermark && int'(txn.rdata[9:0]) > DescLimit)
          mtm_log::error($sformatf("DESC_WATERMARK %0d above %0d descriptors", txn.rdata[9:0],
                                   DescLimit));
      end else if (addr == RegPoolStatus) begin
        if (txn.write) expect_error = 1;
        if (!txn.write && !expect_error) model.pool.check_status(now, int'(txn.rdata));
        mask = ~PoolCountMask;
        compare = 1;
      end else if (addr == RegPoolWatermark ||
                   (addr >= RegQueueWatermark && addr < RegQueueWatermark + 8 * NumPorts &&
                    addr[1:0] == 0)) begin
        // watermarks are checked for their range only
        mask = (addr == RegPoolWatermark) ? ~PoolCountMask : 32'hFFFE_0000;
        compare = 1;
        if (addr == RegPoolWatermark && !txn.write && int'(txn.rdata & PoolCountMask) > PoolSegs)
          mtm_log::error($sformatf("POOL_WATERMARK %0d above %0d segments", txn.rdata[5:0],
                                   PoolSegs));
      end else if (addr >= RegStream && addr < RegStream + 4 * NumStreams && addr[1:0] == 0) begin
        index = (addr - RegStream) / 4;
        compare = 1;
        mask = 32'h8000_07FF;
        if (txn.write && txn.wdata[31] && (int'(txn.wdata[10:0]) < MinFrameBytes ||
                                           int'(txn.wdata[10:0]) > MaxFrameBytes))
          expect_error = 1;
        if (txn.write && !expect_error) begin
          model.stream_en[index]  = txn.wdata[31];
          model.stream_len[index] = int'(txn.wdata[10:0]);
        end
        expect_data = {model.stream_en[index], 20'h0, 11'(model.stream_len[index])};
      end else if (addr >= RegIngCounter && addr < RegIngCounter + RegPortStride * NumPorts &&
                   addr[1:0] == 0) begin
        offset = (addr - RegIngCounter) % RegPortStride;
        if (!(offset < 4 * IngCounters || (offset >= 'h40 && offset < 'h40 + 4 * EgrCounters)))
          expect_error = 1;
      end else begin
        expect_error = 1;
      end

      if (txn.slverr != expect_error)
        mtm_log::error($sformatf(
                       "APB %0s 0x%04x data %08x strb %b: pslverr %b, expected %b",
                       txn.write ? "write" : "read",
                       addr,
                       txn.wdata,
                       txn.strb,
                       txn.slverr,
                       expect_error
                       ));
      if (!txn.write && !expect_error && compare && ((txn.rdata ^ expect_data) & mask) != 0)
        mtm_log::error($sformatf(
                       "APB read 0x%04x returned %08x, expected %08x (mask %08x)",
                       addr,
                       txn.rdata,
                       expect_data,
                       mask
                       ));
      if (txn.waits > max_waits)
        mtm_log::error($sformatf("APB access to 0x%04x took %0d wait states", addr, txn.waits));
    endfunction
  endclass

endpackage
