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

  task automatic test_stall(string name);
    case (name)
      "stall_cases": test_stall_cases();
      "stall_ring": test_stall_sweep(StallRing);
      "stall_unicast": test_stall_sweep(StallUnicast);
      "stall_sched": test_stall_sweep(StallSched);
      "underrun_rule": test_underrun_rule();
      default: $fatal(1, "unknown test %0s", name);
    endcase
  endtask
