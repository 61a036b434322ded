  // stall steps

  localparam int StallRing = 0;
  localparam int StallUnicast = 1;
  localparam int StallSched = 2;
  localparam int StallFrameBytes = 1200;
  localparam int StallStream = 1;
  localparam int StallFirst = 30;

  int stall_trials;
  int stall_failed;
  string stall_failures[$];

  function automatic string stall_kind_name(int kind);
    case (kind)
      StallRing: return "ring";
      StallUnicast: return "unicast";
      default: return "scheduled";
    endcase
  endfunction

  function automatic mtm_expect copy_of(mtm_frame frame, int port);
    longint key = mtm_ref_model::copy_key(frame.id, port);
    if (frame.dest == port_bit(port)) return find(frame);
    if (!env.model.by_copy.exists(key)) return null;
    return env.model.by_copy[key];
  endfunction

  function automatic string from_s(longint cycle, longint s);
    return (cycle >= s) ? $sformatf("s+%0d", cycle - s) : $sformatf("s-%0d", s - cycle);
  endfunction

  // first beat after the held one that the egress presented later than the cycle after the
  // previous take
  function automatic int first_gap(mtm_egress_frame out, int after);
    for (int k = after + 1; k < out.offered.size(); k++)
      if (out.offered[k] > out.taken[k-1] + 1) return k;
    return -1;
  endfunction

  // One frame of StallFrameBytes from src at line rate. The MAC of egress stalled takes a beat in
  // every cycle, except that it holds tready low for cycles cycles from the cycle after beat
  // beat - 1 is taken. A ring frame is also sent to egress clean, whose MAC never stalls. Both
  // copies must leave intact, without an errored mark, a late beat or an underrun count. A second
  // hold of one cycle at beat second follows when second is set.
  task automatic stall_trial(int kind, int src, int stalled, int clean, int beat, int cycles,
                             int second = -1);
    mtm_frame frame;
    mtm_expect e;
    mtm_egress_frame out;
    mtm_egress_frame other;
    portmap_t dest;
    int old_count[2];
    int new_count[2];
    int sent[2];
    int ports[2];
    int count;
    int gap;
    longint s;
    longint start;
    bit failed;
    bit errored;
    string line;

    ports = '{stalled, clean};
    count = (kind == StallRing) ? 2 : 1;
    dest = port_bit(stalled);
    if (kind == StallRing) dest |= port_bit(clean);
    for (int i = 0; i < count; i++) begin
      env.egress[ports[i]].fast = 1;
      read_counter(1'b1, ports[i], CntUnderrun, old_count[i]);
      sent[i] = env.egress[ports[i]].frames_out;
    end
    env.egress[stalled].plan_stall(beat, cycles);
    if (second > beat) env.egress[stalled].plan_stall(second, 1);

    frame = send(src, dest, kind == StallSched, (kind == StallSched) ? StallStream : 0,
                 StallFrameBytes);
    if (kind == StallRing) mc_must_deliver(frame);
    else env.model.directive[frame.id] = MustDeliver;

    // both copies out
    start = env.now;
    forever begin
      bit done = 1;
      @(posedge clk);
      for (int i = 0; i < count; i++) done &= env.egress[ports[i]].frames_out > sent[i];
      if (done) break;
      if (env.now - start > 20000) begin
        mtm_log::error($sformatf("%0s stall trial: frame %0d not sent after %0d cycles (%0s)",
                                 stall_kind_name(kind), frame.id, env.now - start,
                                 env.egress[stalled].describe()));
        stall_trials++;
        stall_failed++;
        env.egress[stalled].stall_at.delete();
        env.egress[stalled].stall_for.delete();
        return;
      end
    end
    for (int i = 0; i < count; i++) read_counter(1'b1, ports[i], CntUnderrun, new_count[i]);
    stall_trials++;

    out = env.egress[stalled].last_frame;
    other = env.egress[clean].last_frame;
    e = copy_of(frame, stalled);
    failed = 0;
    if (mtm_ref_model::frame_id(out.words) != frame.id || e == null ||
        (kind == StallRing && mtm_ref_model::frame_id(other.words) != frame.id)) begin
      mtm_log::error($sformatf("%0s stall trial: egress %0d or %0d sent another frame than %0d",
                               stall_kind_name(kind), stalled, clean, frame.id));
      stall_failed++;
      return;
    end
    s = out.taken[0];
    errored = out.users[out.users.size()-1].errored;

    // the trial holds a presented beat, and stored frames start only when complete, scheduled
    // frames before their last ingress beat
    if (out.offered[beat] >= out.taken[beat]) begin
      mtm_log::error($sformatf("%0s stall trial: beat %0d presented in %0d, after the stall of %0d cycles",
                               stall_kind_name(kind), beat, out.offered[beat], cycles));
      failed = 1;
    end
    if ((kind == StallSched) != (out.first_valid < e.last_cycle)) begin
      mtm_log::error($sformatf("%0s stall trial: first beat presented in %0d, last ingress beat in %0d",
                               stall_kind_name(kind), out.first_valid, e.last_cycle));
      failed = 1;
    end

    // the MAC alone stalled, so no beat is late, none is marked and none is old_count
    if (out.late_beats != 0 || errored || new_count[0] != old_count[0]) failed = 1;
    if (kind == StallRing &&
        (other.late_beats != 0 || other.users[other.users.size()-1].errored || new_count[1] != old_count[1]))
      failed = 1;

    gap = first_gap(out, beat);
    line = $sformatf(
        "%0s frame %0d, %0d to egress %0d, ring of %0d banks: stall at beat %0d for %0d cycles, s = %0d, beat %0d presented %0s taken %0s",
        stall_kind_name(kind), frame.id, src, stalled, ring_banks_of(env.model.ring_size), beat,
        cycles, s, beat, from_s(out.offered[beat], s), from_s(out.taken[beat], s));
    if (second > beat && second < out.offered.size())
      line = {line, $sformatf(", beat %0d held one cycle, presented %0s taken %0s", second,
                              from_s(out.offered[second], s), from_s(out.taken[second], s))};
    if (gap >= 0)
      line = {line, $sformatf(", beats to %0d one a cycle, beat %0d presented %0s", gap - 1, gap,
                              from_s(out.offered[gap], s))};
    line = {line, $sformatf("; errored %0b, underrun count %0d, %0s", errored, new_count[0] - old_count[0],
                            out.late_text())};
    if (kind == StallRing)
      line = {line, $sformatf("; egress %0d errored %0b, underrun count %0d, %0s", clean,
                              other.users[other.users.size()-1].errored, new_count[1] - old_count[1],
                              other.late_text())};
    if (failed) begin
      stall_failed++;
      stall_failures.push_back(line);
      mtm_log::error({"stall trial failed: ", line});
    end else begin
      $display("stall trial passed: %0s", line);
    end
    wait_cycles(20);
  endtask

  task automatic stall_ring_size(int size);
    if (env.model.ring_size == size) return;
    drain();
    wait_ring_empty();
    ring_config(size);
  endtask

  task automatic stall_summary(string name);
    $display("%0s: %0d trials, %0d failed", name, stall_trials, stall_failed);
    foreach (stall_failures[i]) $display("  failed: %0s", stall_failures[i]);
  endtask

  // tests

  // Case A at the reset ring size, with the MAC of egress 1 holding beat 21 for 42 cycles, and
  // case B with a ring of N/2 banks, holding beat 20 for 37 cycles.
  task automatic test_stall_cases();
    mtm_log::max_errors = 200;
    env.model.no_loss = 1;
    set_stream(StallStream, 1'b1, MaxFrameBytes);
    stall_trial(StallRing, 0, 1, 2, 21, 42);
    stall_ring_size(RingSizeHalf);
    stall_trial(StallRing, 0, 1, 2, 20, 37);
    ring_finish();
    stall_summary("stall cases");
  endtask

  // Stalls of 2N consecutive lengths, over two rotations of the ring, at both ring sizes. The
  // first pass holds the beat of the cases, the second moves the held beat through the frame and
  // uses other ports. In every other trial of the second pass the MAC also holds for one cycle
  // one of the beats around the 16th after the stalled one, where the read-ahead buffer filled
  // during the stall runs out.
  task automatic test_stall_sweep(int kind);
    int sizes[2] = '{RingSizeFull, RingSizeHalf};
    int beats[8] = '{2, 9, 37, 64, 101, 150, 212, 290};
    int beat;

    mtm_log::max_errors = 1 << 30;
    env.model.no_loss = 1;
    set_stream(StallStream, 1'b1, MaxFrameBytes);
    foreach (sizes[r]) begin
      stall_ring_size(sizes[r]);
      for (int pass = 0; pass < 2; pass++) begin
        for (int i = 0; i < 2 * NumPorts; i++) begin
          if (pass == 0) begin
            beat = (sizes[r] == RingSizeFull) ? 21 : 20;
            stall_trial(kind, 0, 1, 2, beat, StallFirst + i);
          end else begin
            beat = beats[i%8];
            stall_trial(kind, NumPorts / 2, NumPorts - 1, 3, beat, StallFirst + i,
                        (i % 2 != 0 && beat < 250) ? beat + 15 + (i / 2) % 3 : -1);
          end
        end
      end
    end
    ring_finish();
    stall_summary($sformatf("%0s stall sweep, lengths %0d to %0d", stall_kind_name(kind),
                            StallFirst, StallFirst + 2 * NumPorts - 1));
  endtask

  // One frame through the due count of the model: each beat offered in offers[k] and taken in
  // takes[k], tready high whenever no beat is presented.
  function automatic void rule_trace(string name, longint offers[$], longint takes[$],
                                     int late, int first, longint due);
    mtm_egress_mac mac = new(NumPorts);
    mtm_egress_frame out;
    egr_user_t user = '0;
    int k = 0;
    int idle = 0;
    bit valid;
    for (longint c = offers[0]; c <= takes[takes.size()-1]; c++) begin
      valid = c >= offers[k];
      mac.ready = !valid || c == takes[k];
      if (!valid && k > 0) idle++;
      out = mac.sample(c, valid, word_t'(k), 4'hF, k == offers.size() - 1, user);
      if (valid && mac.ready) k++;
    end
    if (out == null || out.words.size() != offers.size()) begin
      mtm_log::error($sformatf("due rule, %0s: the model did not take the frame", name));
      return;
    end
    if (out.late_beats != late || out.first_late != first ||
        (first >= 0 && out.first_late_due != due))
      mtm_log::error($sformatf("due rule, %0s: model finds %0s, expected %0d late, first %0d due by %0d",
                               name, out.late_text(), late, first, due));
    else
      $display("due rule, %0s: %0s, %0d cycles with tready high and no beat inside the frame",
               name, out.late_text(), idle);
  endfunction

  // Due cycles worked out by hand: ceil(2.048 k) is 3, 5, 7, 9, 11 for k = 1 to 5, 35 for 17,
  // 37 for 18 and 39 for 19.
  function automatic void rule_traces();
    longint offers[$];
    longint takes[$];

    // a MAC faster than line rate, beats at half a word a cycle
    for (int k = 0; k < 300; k++) offers.push_back(longint'(100 + 2 * k));
    rule_trace("half a word a cycle", offers, offers, 0, -1, 0);

    // beats on their due cycles, then one cycle late
    offers = '{100, 103, 105, 107, 109, 111};
    rule_trace("on the due cycles", offers, offers, 0, -1, 0);
    offers = '{100, 103, 105, 107, 109, 112};
    rule_trace("beat 5 one cycle late", offers, offers, 1, 5, 111);

    // beat 21 held from 121 to 162, the count restarts at its take in 163
    offers.delete();
    for (int k = 0; k <= 21; k++) offers.push_back(longint'(100 + k));
    for (int k = 22; k <= 37; k++) offers.push_back(longint'(164 + k - 22));
    offers.push_back(184);
    offers.push_back(200);
    offers.push_back(203);
    takes = offers;
    takes[21] = 163;
    rule_trace("restart at a held beat", offers, takes, 1, 40, 202);

    // the first beat held, the count starts at its take
    offers = '{100, 153, 156};
    takes = '{150, 153, 156};
    rule_trace("first beat held", offers, takes, 1, 2, 155);

    // a late beat stays late when the MAC then holds it
    offers = '{100, 104, 113, 116};
    takes = '{100, 110, 113, 116};
    rule_trace("late beat held", offers, takes, 2, 1, 103);

    // a writer at a word every 3 cycles behind a MAC that takes on even cycles only: holds of
    // one cycle leave the count running
    offers = '{100, 103, 106, 109, 112};
    takes = '{100, 104, 106, 110, 112};
    rule_trace("one-cycle holds", offers, takes, 3, 2, 105);

    // beat 1 held in 102 and 103, the count restarts at its take in 104
    offers = '{100, 102, 107, 110};
    takes = '{100, 104, 107, 110};
    rule_trace("two-cycle hold", offers, takes, 1, 3, 109);

    // beats 0 to 5 a cycle apart, beat 5 held in 105 and 106 and taken in 107: the restart
    // gives 110 and 112 for beats 6 and 7, below 113 and 115 of the first count, which stay
    offers = '{100, 101, 102, 103, 104, 105, 113, 115, 118};
    takes = offers;
    takes[5] = 107;
    rule_trace("restart below the count", offers, takes, 1, 8, 117);
  endfunction

  // A frame presented at the pace of its writer or of the ring, to a MAC that takes every beat
  // at once, has no late beat. A writer slower than line rate after a cut-through start leaves
  // the egress behind, and the frame must leave errored with one underrun count.
  task automatic rule_frame(int src, int dst, portmap_t also, bit cls, int length, bit fast,
                            int slow_from, int slow_ps, int stall_beat, int stall_cycles,
                            bit late);
    mtm_frame frame;
    mtm_expect e;
    mtm_egress_frame out;
    int old_count;
    int new_count;
    int sent;
    int idle;
    longint start;
    bit errored;

    env.egress[dst].fast = fast;
    read_counter(1'b1, dst, CntUnderrun, old_count);
    sent = env.egress[dst].frames_out;
    frame = send(src, port_bit(dst) | also, cls, cls ? StallStream : 0, length);
    frame.slow_beat = slow_from;
    frame.slow_word_ps = slow_ps;
    frame.stall_beat = stall_beat;
    frame.stall_cycles = stall_cycles;
    if (also != '0) mc_must_deliver(frame);
    else env.model.directive[frame.id] = MustDeliver;
    start = env.now;
    while (env.egress[dst].frames_out == sent) begin
      @(posedge clk);
      if (env.now - start > 20000) begin
        mtm_log::error($sformatf("due rule: frame %0d not sent", frame.id));
        return;
      end
    end
    read_counter(1'b1, dst, CntUnderrun, new_count);
    out = env.egress[dst].last_frame;
    e = copy_of(frame, dst);
    errored = out.users[out.users.size()-1].errored;
    idle = 0;
    for (int k = 1; k < out.offered.size(); k++) idle += int'(out.offered[k] - out.taken[k-1] - 1);
    $display("due rule, frame %0d %0d to %0d %0s len %0d, ring of %0d banks, %0s MAC, writer slower from beat %0d, ingress pause %0d cycles at beat %0d: first beat presented %0d (first ingress beat %0d, last %0d), %0d cycles without a beat inside the frame, %0s, errored %0b, underrun count %0d",
             frame.id, src, dst, cls ? "sched" : (also != '0) ? "multicast" : "be", length,
             ring_banks_of(env.model.ring_size), fast ? "fast" : "line-rate", slow_from,
             stall_cycles, stall_beat, out.first_valid, e.first_cycle, e.last_cycle, idle,
             out.late_text(), errored, new_count - old_count);
    if (cls && out.first_valid >= e.last_cycle)
      mtm_log::error($sformatf("due rule: frame %0d did not start cut-through", frame.id));
    if ((out.late_beats > 0) != late)
      mtm_log::error($sformatf("due rule: frame %0d, %0s, expected %0s", frame.id,
                               out.late_text(), late ? "a late beat" : "none"));
    if (errored != late || new_count - old_count != int'(late))
      mtm_log::error($sformatf("due rule: frame %0d errored %0b and underrun count %0d, expected %0b and %0d",
                               frame.id, errored, new_count - old_count, late, late));
    wait_cycles(20);
  endtask

  task automatic test_underrun_rule();
    int slow_ps = WordPs * 21 / 20;

    rule_traces();
    set_stream(StallStream, 1'b1, MaxFrameBytes);

    // no beat late: cut-through frames to a fast and a line-rate MAC, ring frames at both sizes
    rule_frame(0, 1, '0, 1'b1, 1200, 1'b1, -1, WordPs, -1, 0, 1'b0);
    rule_frame(0, 1, '0, 1'b1, MaxFrameBytes, 1'b1, -1, WordPs, -1, 0, 1'b0);
    rule_frame(2, 3, '0, 1'b1, 1200, 1'b0, -1, WordPs, -1, 0, 1'b0);
    rule_frame(0, 1, port_bit(2), 1'b0, 1200, 1'b1, -1, WordPs, -1, 0, 1'b0);
    stall_ring_size(RingSizeHalf);
    rule_frame(0, 1, port_bit(2), 1'b0, 1200, 1'b1, -1, WordPs, -1, 0, 1'b0);

    // a writer 5% slower than line rate from beat 20, and a writer that pauses at beat 40
    rule_frame(4, 5, '0, 1'b1, 1500, 1'b1, 20, slow_ps, -1, 0, 1'b1);
    rule_frame(4, 5, '0, 1'b1, 1500, 1'b0, 20, slow_ps, -1, 0, 1'b1);
    rule_frame(6, 7, '0, 1'b1, 600, 1'b1, -1, WordPs, 40, 80, 1'b1);
    ring_finish();
  endtask

  // restart trials

  localparam int LeadStream = 5;
  localparam int LeadBeat = 100;
  localparam int LeadFirstStream = 8;
  localparam int LeadWriter = 0;
  localparam int LeadMac = 1;

  // A scheduled frame is reserved in the cycle after its first ingress beat and presents its first
  // beat eleven cycles after the reservation.
  localparam int LeadStart = 1 + 11;

  int lead_trials[2];
  int lead_failed[2];
  int lead_replaced[2];
  int lead_holds[3];

  // ingress cycle of beat k after the first beat, never later than ceil(2.048 k) and earlier by
  // 4 - delay[k]
  function automatic void lead_offsets(int delay[$], output longint offsets[$]);
    longint at;
    offsets.delete();
    offsets.push_back(0);
    for (int k = 1; k < delay.size(); k++) begin
      at = longint'(due_offset(k) + delay[k] - 4);
      offsets.push_back((at > offsets[k-1] + 1) ? at : offsets[k-1] + 1);
    end
  endfunction

  function automatic int lead_delay(int k);
    if (k < 20) return 4;
    if (k < 60) return 4 - (k - 20) / 10;
    if (k <= LeadBeat) return 0;
    return ((k - 96) / 5 < 4) ? (k - 96) / 5 : 4;
  endfunction

  // Late beats if a restart replaced the due cycles instead of raising them. A trial in which
  // this finds late beats tells the two readings of Underrun apart.
  function automatic int replaced_late(mtm_egress_frame out, output int first);
    longint from = out.taken[0];
    int base = 0;
    int late = 0;
    first = -1;
    for (int k = 1; k < out.offered.size(); k++) begin
      if (out.offered[k] > from + longint'(due_offset(k - base))) begin
        late++;
        if (first < 0) first = k;
      end
      if (out.taken[k] - out.offered[k] >= 2) begin
        from = out.taken[k];
        base = k;
      end
    end
    return late;
  endfunction

  function automatic bit lead_intact(mtm_frame frame, mtm_egress_frame out);
    int bytes = 0;
    if (out.words.size() != frame.beats()) return 0;
    foreach (out.words[k]) begin
      for (int b = 0; b < WordBytes; b++) begin
        if (!out.keeps[k][b]) continue;
        if (bytes >= frame.length() || out.words[k][8*b+:8] != frame.data[bytes]) return 0;
        bytes++;
      end
    end
    return bytes == frame.length();
  endfunction

  // One restart trial against the specification and the model. The frame must arrive intact,
  // present its first beat LeadStart cycles after its first ingress beat, and leave without a
  // late beat, an errored mark or an underrun count. With held set, beat held must be taken two
  // cycles after it is presented and every other beat in the cycle it is presented.
  function automatic void lead_check(int mode, mtm_frame frame, mtm_egress_frame out,
                                     int held, int underrun, int frames_out, string stimulus);
    mtm_expect e = find(frame);
    bit failed = 0;
    bit errored;
    int replaced;
    int first;
    int waited;
    int holds[3] = '{0, 0, 0};
    longint c;
    string line;

    lead_trials[mode]++;
    if (out == null || e == null || mtm_ref_model::frame_id(out.words) != frame.id) begin
      mtm_log::error($sformatf("restart trial: %0s, %0s not sent", stimulus, frame.describe()));
      lead_failed[mode]++;
      return;
    end
    c = e.first_cycle;
    errored = out.users[out.users.size()-1].errored;
    replaced = replaced_late(out, first);
    if (replaced > 0) lead_replaced[mode]++;
    foreach (out.offered[k]) begin
      waited = int'(out.taken[k] - out.offered[k]);
      holds[(waited < 2) ? waited : 2]++;
      if (held >= 0 && waited != ((k == held) ? 2 : 0)) failed = 1;
    end
    foreach (holds[i]) lead_holds[i] += holds[i];

    if (frame.accept_at.size() > 0 && c != frame.accept_at[0]) failed = 1;
    if (!lead_intact(frame, out) || out.offered[0] != c + LeadStart) failed = 1;
    if (errored || out.late_beats != 0 || underrun != 0 || frames_out != 1) failed = 1;

    line = $sformatf(
        "%0s, %0s to egress %0d, first ingress beat c = %0d: first beat presented c+%0d (rule c+%0d)",
        stimulus, frame.describe(), out.port, c, out.offered[0] - c, LeadStart);
    if (held >= 0 && held < out.offered.size())
      line = {line, $sformatf(", beat %0d accepted c+%0d presented c+%0d taken c+%0d", held,
                              (frame.accept_at.size() > held) ? frame.accept_at[held] - c : -1,
                              out.offered[held] - c, out.taken[held] - c)};
    line = {line, $sformatf(", %0d beats taken at once, %0d after one cycle, %0d after more, intact %0b",
                            holds[0], holds[1], holds[2], lead_intact(frame, out))};
    line = {line, $sformatf("; errored %0b, underrun count %0d, frame_out count %0d, %0s",
                            errored, underrun, frames_out, out.late_text())};
    line = {line, (replaced > 0) ?
                $sformatf("; a replaced count finds %0d beats late from beat %0d", replaced, first) :
                "; a replaced count finds no beat late"};
    if (failed) begin
      lead_failed[mode]++;
      mtm_log::error({"restart trial failed: ", line});
    end else begin
      $display("restart trial passed: %0s", line);
    end
  endfunction

  // Stream 5 of 1522 bytes, one frame of 800 bytes from ingress 0 to egress 1 with beat k
  // accepted lead_offsets() cycles after beat 0, and the MAC of egress 1 holding beat 100 for two
  // cycles. The writer is four cycles ahead of line rate at beat 100 and back on it from beat
  // 116.
  task automatic test_restart_lead();
    mtm_frame frame;
    mtm_egress_frame out;
    int delay[$];
    longint offsets[$];
    longint base;
    int underrun[2];
    int frames_out[2];
    int sent;
    int first;

    mtm_log::max_errors = 200;
    env.model.no_loss = 1;
    set_stream(LeadStream, 1'b1, MaxFrameBytes);
    wait_cycles(20);
    read_counter(1'b1, 1, CntUnderrun, underrun[0]);
    read_counter(1'b1, 1, CntFrameOut, frames_out[0]);
    sent = env.egress[1].frames_out;
    env.egress[1].fast = 1;
    env.egress[1].plan_hold(LeadBeat, 2);

    base = env.now;
    frame = send(0, port_bit(1), 1'b1, LeadStream, 800);
    for (int k = 0; k < frame.beats(); k++) delay.push_back(lead_delay(k));
    lead_offsets(delay, offsets);
    foreach (offsets[k]) frame.accept_at.push_back(base + 50 + offsets[k]);
    env.model.directive[frame.id] = MustDeliver;

    while (env.egress[1].frames_out == sent && env.now - base < 5000) @(posedge clk);
    read_counter(1'b1, 1, CntUnderrun, underrun[1]);
    read_counter(1'b1, 1, CntFrameOut, frames_out[1]);
    out = (env.egress[1].frames_out > sent) ? env.egress[1].last_frame : null;
    lead_check(0, frame, out, LeadBeat, underrun[1] - underrun[0], frames_out[1] - frames_out[0],
               "restart lead");
    if (out != null && replaced_late(out, first) == 0)
      mtm_log::error("restart lead: the trial finds no beat late under a replaced count either");

    drain();
    check_counters();
    $display("restart_lead: %0d trials, %0d failed", lead_trials[0], lead_failed[0]);
  endtask

  // One round of the random restart trials, one frame from every ingress port p to egress
  // (p + shift) mod N, each on a stream of its own and started up to 40 cycles apart. In the
  // writer mode the ingress is up to four cycles ahead of line rate, by a delay that moves at
  // most one cycle a beat, and the egress MAC takes every beat at once except one held two
  // cycles. The held beat is one after which the writer falls back most towards line rate, where
  // a restart from the take has the least lead, and of those the one with the longest run of
  // beats at the same delay before it, so that the egress has caught up with the writer. In the
  // MAC mode the writers keep line rate at a random phase and the MACs drop tready at random.
  task automatic lead_round(int mode);
    mtm_frame frames[NumPorts];
    int dest[NumPorts];
    int held[NumPorts];
    int sent[NumPorts];
    int underrun[2][NumPorts];
    int frames_out[2][NumPorts];
    string stimulus[NumPorts];
    int shift = $urandom_range(1, NumPorts - 1);
    int delay[$];
    longint offsets[$];
    int candidates[$];
    longint base;
    longint start;
    int rise[$];
    int steady[$];
    int later;
    int most;
    int longest;
    int phase;
    int next;
    bit done;
    mtm_egress_mac mac;

    for (int p = 0; p < NumPorts; p++) begin
      dest[p] = (p + shift) % NumPorts;
      read_counter(1'b1, dest[p], CntUnderrun, underrun[0][dest[p]]);
      read_counter(1'b1, dest[p], CntFrameOut, frames_out[0][dest[p]]);
      sent[p] = env.egress[dest[p]].frames_out;
    end

    base = env.now;
    for (int p = 0; p < NumPorts; p++) begin
      delay.delete();
      offsets.delete();
      candidates.delete();
      start = base + 20 + longint'($urandom_range(0, 40));
      mac = env.egress[dest[p]];
      frames[p] = send(p, port_bit(dest[p]), 1'b1, LeadFirstStream + p,
                       random_length(400, MaxFrameBytes));
      env.model.directive[frames[p].id] = MustDeliver;
      mac.fast = 1;
      held[p] = -1;
      if (mode == LeadWriter) begin
        mac.backpressure_percent = 0;
        delay.push_back($urandom_range(0, 4));
        for (int k = 1; k < frames[p].beats(); k++) begin
          next = delay[k-1] + int'($urandom_range(0, 2)) - 1;
          delay.push_back((next < 0) ? 0 : (next > 4) ? 4 : next);
        end
        lead_offsets(delay, offsets);
        rise.delete();
        for (int k = 0; k < frames[p].beats(); k++) rise.push_back(0);
        later = delay[frames[p].beats()-1];
        for (int k = frames[p].beats() - 2; k >= 1; k--) begin
          rise[k] = later - delay[k];
          if (delay[k] > later) later = delay[k];
        end
        steady.delete();
        steady.push_back(0);
        for (int k = 1; k < frames[p].beats(); k++)
          steady.push_back((delay[k] == delay[k-1]) ? steady[k-1] + 1 : 0);
        most = 0;
        longest = 0;
        for (int k = 1; k < frames[p].beats() - 20; k++) if (rise[k] > most) most = rise[k];
        for (int k = 1; k < frames[p].beats() - 20; k++)
          if (rise[k] == most && steady[k] > longest) longest = steady[k];
        for (int k = 1; k < frames[p].beats() - 20; k++)
          if (rise[k] == most && steady[k] == longest) candidates.push_back(k);
        held[p] = candidates[$urandom_range(0, candidates.size() - 1)];
        mac.plan_hold(held[p], 2);
        stimulus[p] = $sformatf("writer delay %0d at the held beat for %0d beats, rising by %0d after it",
                                delay[held[p]], longest + 1, most);
      end else begin
        phase = $urandom_range(0, 124);
        mac.backpressure_percent = $urandom_range(10, 40);
        for (int k = 0; k < frames[p].beats(); k++)
          offsets.push_back(longint'((256 * k - phase + 124) / 125));
        stimulus[p] = $sformatf("line-rate writer at phase %0d/125, tready low %0d%%", phase,
                                mac.backpressure_percent);
      end
      foreach (offsets[k]) frames[p].accept_at.push_back(start + offsets[k]);
    end

    do begin
      @(posedge clk);
      done = 1;
      for (int p = 0; p < NumPorts; p++) done &= env.egress[dest[p]].frames_out > sent[p];
    end while (!done && env.now - base < 10000);
    for (int p = 0; p < NumPorts; p++) begin
      env.egress[dest[p]].backpressure_percent = 0;
      read_counter(1'b1, dest[p], CntUnderrun, underrun[1][dest[p]]);
      read_counter(1'b1, dest[p], CntFrameOut, frames_out[1][dest[p]]);
    end
    for (int p = 0; p < NumPorts; p++) begin
      mac = env.egress[dest[p]];
      lead_check(mode, frames[p], (mac.frames_out > sent[p]) ? mac.last_frame : null, held[p],
                 underrun[1][dest[p]] - underrun[0][dest[p]],
                 frames_out[1][dest[p]] - frames_out[0][dest[p]],
                 {(mode == LeadWriter) ? "writer ahead" : "MAC stalls", ", ", stimulus[p]});
    end
    wait_cycles(20);
  endtask

  task automatic test_restart_lead_random();
    int rounds = 20;
    string names[2] = '{"writer ahead, one beat held two cycles", "line-rate writer, random tready"};

    void'($value$plusargs("rounds=%d", rounds));
    mtm_log::max_errors = 1 << 30;
    env.model.no_loss = 1;
    for (int p = 0; p < NumPorts; p++) set_stream(LeadFirstStream + p, 1'b1, MaxFrameBytes);
    wait_cycles(20);
    for (int mode = LeadWriter; mode <= LeadMac; mode++) begin
      lead_holds = '{0, 0, 0};
      for (int r = 0; r < rounds; r++) lead_round(mode);
      $display("restart_lead_random, %0s: %0d frames, %0d failed, %0d in which a replaced count finds a late beat; beats taken at once %0d, after one cycle %0d, after two or more %0d",
               names[mode], lead_trials[mode], lead_failed[mode], lead_replaced[mode],
               lead_holds[0], lead_holds[1], lead_holds[2]);
      if (mode == LeadMac && (lead_holds[1] == 0 || lead_holds[2] == 0))
        mtm_log::error("restart_lead_random: the MACs held no beat for one cycle or none for two");
    end
    drain();
    check_counters();
    $display("restart_lead_random: %0d frames, %0d failed", lead_trials[0] + lead_trials[1],
             lead_failed[0] + lead_failed[1]);
  endtask

  task automatic test_stall(string name);
    case (name)
      "stall_cases": test_stall_cases();
      "stall_ring": test_stall_sweep(StallRing);
      "stall_unicast": test_stall_sweep(StallUnicast);
      "stall_sched": test_stall_sweep(StallSched);
      "underrun_rule": test_underrun_rule();
      "restart_lead": test_restart_lead();
      "restart_lead_random": test_restart_lead_random();
      default: $fatal(1, "unknown test %0s", name);
    endcase
  endtask
