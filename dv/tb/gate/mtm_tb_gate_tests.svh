  import mtm_tb_gate_pkg::*;

  mtm_gate_env gate;
  mtm_gate_timebase gate_time;

  initial begin
    string name;
    if ($value$plusargs("test=%s", name) && (name.substr(0, 4) == "gate_" ||
                                             name == "latency_gated"))
      gate = new();
  end

  always @(posedge clk) begin
    if (gate != null) begin
      gate.sample(rst_ni, time_ns, time_frac, s_axis_tvalid, s_axis_tready, s_axis_tdata,
                  s_axis_tkeep, s_axis_tlast, s_axis_tuser, m_axis_tvalid, m_axis_tready,
                  m_axis_tdata, m_axis_tkeep, m_axis_tlast);
      if (psel && penable && pready) gate.access_done(int'(paddr), pslverr);
    end
  end

  // register access to a port window

  task automatic gate_access(input bit write, input int port, input int unsigned offset,
                             input word_t wdata, output word_t rdata, output bit slverr);
    mtm_apb_txn txn = new();
    txn.write = write;
    txn.addr = GateWindow + GateStride * port + offset;
    txn.wdata = wdata;
    txn.check = 0;
    env.apb.queue.push_back(txn);
    while (!txn.done) @(posedge clk);
    rdata  = txn.rdata;
    slverr = txn.slverr;
  endtask

  task automatic gate_write(int port, int unsigned offset, word_t data);
    word_t rdata;
    bit slverr;
    gate_access(1'b1, port, offset, data, rdata, slverr);
    if (slverr)
      mtm_log::error($sformatf("gate %0d write 0x%03x data %08x returned PSLVERR", port, offset,
                               data));
  endtask

  task automatic gate_read(int port, int unsigned offset, output word_t data);
    bit slverr;
    gate_access(1'b0, port, offset, '0, data, slverr);
    if (slverr) mtm_log::error($sformatf("gate %0d read 0x%03x returned PSLVERR", port, offset));
  endtask

  task automatic gate_expect(int port, int unsigned offset, word_t value, word_t mask = '1);
    word_t data;
    gate_read(port, offset, data);
    if (((data ^ value) & mask) != 0)
      mtm_log::error($sformatf("gate %0d register 0x%03x reads %08x, expected %08x (mask %08x)",
                               port, offset, data, value, mask));
  endtask

  function automatic mtm_apb_txn gate_post(bit write, int port, int unsigned offset, word_t wdata);
    mtm_apb_txn txn = new();
    txn.write = write;
    txn.addr = GateWindow + GateStride * port + offset;
    txn.wdata = wdata;
    txn.check = 0;
    env.apb.queue.push_back(txn);
    return txn;
  endfunction

  // cycles from posting the base to PREADY of the commit, measured once
  longint commit_delay = -1;
  longint last_base_lead;

  // time input of a coming cycle at a fixed advance
  function automatic longint input_at(longint cycle);
    logic [71:0] value;
    value = gate.time_in[gate.now] + 72'((cycle - gate.now) * gate_time.advance);
    return longint'(value[71:8]);
  endfunction

  // write the shadow list, commit it and check the outcome against the base rule, with the
  // base either as given or aimed at a lead over the base figure M of the response
  task automatic gate_commit_list(int port, mtm_gate_list list, output bit accepted,
                                  input bit aim = 0, input longint lead = 0);
    mtm_apb_txn control;
    longint posted;
    longint response;
    longint figure;
    word_t status;
    bit base_past;

    for (int i = 0; i < list.length; i++)
      gate_write(port, GateEntry + 4 * i, {list.be[i], list.sched[i], 30'(list.offset[i])});
    gate_write(port, GateCycle, word_t'(list.cycle));
    gate_write(port, GateLength, word_t'(list.length));

    // base and commit back to back, so the response cycle is known in advance
    @(posedge clk);
    #1;
    posted = gate.now;
    if (aim && commit_delay > 0) list.base = input_at(posted + commit_delay - 3) + lead;
    void'(gate_post(1'b1, port, GateBaseLo, list.base[31:0]));
    void'(gate_post(1'b1, port, GateBaseHi, list.base[63:32]));
    control = gate_post(1'b1, port, GateControl, 32'h3);
    while (!control.done) @(posedge clk);
    #1;
    response = gate.access_cycle[control.addr] - 1;
    if (commit_delay < 0) commit_delay = response + 1 - posted;

    figure = gate.base_figure(response);
    last_base_lead = list.base - figure;
    base_past = list.base < figure + BaseMargin;
    gate_read(port, GateStatus, status);
    accepted = status[2];
    if (status[4:2] != (base_past ? 3'b110 : 3'b001))
      mtm_log::error($sformatf(
                     "gate %0d commit of %0s, response in cycle %0d, M = %0d, base M + %0d: STATUS %08x, expected %0s",
                     port,
                     list.describe(),
                     response,
                     figure,
                     list.base - figure,
                     status,
                     base_past ? "REFUSED and BASE_PAST" : "PENDING"
                     ));
    if (accepted) gate.ports[port].commit(list);
  endtask

  // commit with gating enabled, the list must be accepted
  task automatic gate_program(int port, mtm_gate_list list);
    bit accepted;
    gate_commit_list(port, list, accepted);
    if (!accepted)
      mtm_log::error($sformatf("gate %0d commit of %0s at time input %0d was refused", port,
                               list.describe(), input_now()));
  endtask

  function automatic longint input_now();
    return longint'(time_ns);
  endfunction

  // cycles until the time input reaches a value, at the nominal rate
  function automatic longint cycles_to(longint target);
    return (target - input_now()) * 16 / 250;
  endfunction

  task automatic wait_input(longint target);
    while (longint'(time_ns) < target) @(posedge clk);
  endtask

  task automatic wait_gate(longint target);
    while (!gate.gate_valid(gate.now) || gate.gate_ns(gate.now) < target) @(posedge clk);
  endtask

  // a 64-bit start time, on a 16 ns grid for the aligned tests
  task automatic gate_start(bit vary, int advance, mtm_gate_timebase base = null);
    int fixed;
    // the first time input after reset counts as a step
    while (env.now < env.first_cycle_out + 100) @(posedge clk);
    if ($value$plusargs("gate_fixed=%d", fixed)) begin
      vary = 0;
      advance = fixed;
    end
    if ($test$plusargs("gate_vary")) vary = 1;
    if (base != null) gate_time = base;
    else gate_time = new(vary, advance);
    env.timebase = gate_time;
    for (int p = 0; p < NumPorts; p++) begin
      gate.ports[p].mac = env.egress[p];
      env.egress[p].log_wire = 1;
    end
    gate.active = 1;
    if (!$test$plusargs("gate_nojump")) gate_time.jump({64'd5_000_000_000_000 + 64'($urandom_range(0, 1000)) * 64'd16, 8'h0});
    wait_cycles(200);
  endtask

  task automatic wait_frame_out(int port, mtm_frame frame, int limit);
    repeat (limit) begin
      if (gate.ports[port].starts.exists(frame.id) && gate.ports[port].ends.exists(frame.id)) break;
      @(posedge clk);
    end
  endtask

  function automatic longint start_of(int port, mtm_frame frame);
    if (!gate.ports[port].starts.exists(frame.id)) return -1;
    return gate.ports[port].starts[frame.id];
  endfunction

  function automatic longint start_time_of(int port, mtm_frame frame);
    if (!gate.ports[port].start_gate_time.exists(frame.id)) return -1;
    return gate.ports[port].start_gate_time[frame.id];
  endfunction

  function automatic longint first_open(int port, longint from);
    for (longint c = from; c <= gate.now; c++) if (gate.ports[port].sched_open_at(gate.now, c)) return c;
    return gate.now + 1;
  endfunction

  // first cycle whose gate time is at or after a value
  function automatic longint gate_cycle_at(longint from, longint target);
    for (longint c = from; c <= gate.now; c++)
      if (gate.gate_ns(c) >= target) return c;
    return -1;
  endfunction

  // the same over the recent history, for a time base without steps
  function automatic longint first_cycle_at(longint target);
    longint c = gate.now;
    while (c > gate.now - 60000 && gate.gate_valid(c - 1) && gate.gate_ns(c - 1) >= target) c--;
    return (gate.gate_ns(c) >= target) ? c : -1;
  endfunction

  // last ingress beat of a frame, in gate time
  function automatic longint ingress_end_gate_time(mtm_expect e);
    if (e == null) return -1;
    return gate.gate_ns(e.last_cycle);
  endfunction

  // Both gates close for 1.5 to 2 us before every scheduled window. With the time base up to 4%
  // fast, far beyond the covered rate range, a best-effort frame can end up to 0.5 us later in
  // gate time than the guard band allows for, and the closed entry keeps it off the window.
  function automatic mtm_gate_list schedule_list(longint base);
    mtm_gate_list list = new(base);
    list.add($urandom_range(1000, 2000), 1'b1, 1'b0);
    list.add($urandom_range(6000, 7000), 1'b0, 1'b1);
    list.add($urandom_range(6500, 7000), $urandom_range(0, 2) == 0, 1'b1);
    list.add($urandom_range(1500, 2000), 1'b0, 1'b0);
    list.add($urandom_range(1000, 1500), 1'b1, 1'b0);
    list.add($urandom_range(1000, 3000), 1'b0, 1'b1);
    list.add($urandom_range(1500, 2000), 1'b0, 1'b0);
    return list;
  endfunction

  // The gate_schedule cycle without the closed entries. With a length, the long best-effort
  // window holds two or more frames of that length back to back with 0 to 63 ns to spare, so a
  // backlogged queue often fills it to within a few tens of nanoseconds.
  function automatic mtm_gate_list rate_list(longint base, int length);
    mtm_gate_list list = new(base);
    longint run;
    longint first;
    if (length > 0) run = (13000 / wire_ns(length)) * wire_ns(length) + $urandom_range(0, 63);
    else run = $urandom_range(12500, 14000);
    first = run / 2 + $urandom_range(0, 1000) - 500;
    list.add($urandom_range(1000, 2000), 1'b1, 1'b0);
    list.add(first, 1'b0, 1'b1);
    list.add(run - first, $urandom_range(0, 2) == 0, 1'b1);
    list.add($urandom_range(1000, 1500), 1'b1, 1'b0);
    list.add($urandom_range(1000, 3000), 1'b0, 1'b1);
    return list;
  endfunction

  function automatic mtm_gate_list always_list(longint base, bit sched_open, bit be_open,
                                              longint cycle = 10000);
    mtm_gate_list list = new(base);
    list.add(cycle, sched_open, be_open);
    return list;
  endfunction

  task automatic gate_report();
    int exact_open;
    int exact_closed;
    int busy;
    int boundary;
    int be_checked;
    mtm_gate_wire_totals on_wire;
    // the MAC logs a frame in the cycle of its last beat, perhaps after this monitor
    wait_cycles(1);
    gate.summary(exact_open, exact_closed, busy, boundary, be_checked);
    on_wire = gate.wire_totals();
    foreach (gate.late_count[d])
      $display("scheduled frames presented %0d cycles from the model: %0d", d, gate.late_count[d]);
    $display("gate checks: scheduled exact %0d open and %0d closed, %0d behind a busy egress, %0d near a gate change, best effort %0d, gate steps %0d",
             exact_open, exact_closed, busy, boundary, be_checked, gate.gate_steps.size());
    $display("wire checks: %0s", on_wire.describe());
    if (on_wire.overlaps > 0)
      mtm_log::error($sformatf("%0d best-effort frames overlap a closed window on the wire",
                               on_wire.overlaps));
    if (on_wire.short_spare > 0)
      mtm_log::error($sformatf("%0d best-effort frames end less than %0d ns before a close",
                               on_wire.short_spare, SpareNs));
    if (on_wire.waiting > 0)
      mtm_log::error($sformatf("%0d frames left the egress without a line record of the MAC",
                               on_wire.waiting));
  endtask

  // a step aimed at a waiting handover or at the base of the active list, or a random one
  function automatic longint step_delta(output int aimed_port);
    longint delta = 0;
    aimed_port = -1;
    for (int p = 0; p < NumPorts && delta == 0; p++) begin
      mtm_gate_port g = gate.ports[p];
      if (g.view.pending != null && g.view.pending.base - input_now() inside {[2000:30000]} &&
          $urandom_range(0, 1) == 0)
        delta = g.view.pending.base - input_now() + $urandom_range(0, 20000);
      else if (g.view.pending == null && g.view.active != null &&
               input_now() - g.view.active.base inside {[2000:30000]} &&
               $urandom_range(0, 1) == 0)
        delta = g.view.active.base - input_now() - $urandom_range(1000, 20000);
      if (delta != 0) aimed_port = p;
    end
    if (aimed_port < 0) begin
      delta = $urandom_range(1000, 40000);
      if ($urandom_range(0, 1) == 0) delta = -delta;
    end
    return delta;
  endfunction

  // tests

  task automatic test_gate_schedule();
    int target;
    int ports;
    int stream_len[4];
    longint next_sched[NumPorts];
    longint next_step;
    longint next_commit[NumPorts];
    longint base;
    longint least;
    longint delta;
    int exact_open;
    int exact_closed;
    int busy;
    int boundary;
    int be_checked;
    int targeted;
    int aimed_port;
    mtm_frame frame;
    word_t data;
    mtm_gate_wire_totals on_wire;

    target = 1000;
    void'($value$plusargs("sched_cycles=%d", target));
    stream_len = '{64, 256, 700, 1200};
    foreach (stream_len[s]) set_stream(1 + s, 1'b1, stream_len[s]);
    gate_start(1'b1, 4000);

    // best effort at line rate into every output
    for (int p = 0; p < NumPorts; p++) begin
      env.traffic[p] = new(p);
      env.traffic[p].add(make_flow(1'b0, 0, DestFixed, port_bit((p + 1) % NumPorts), 64,
                                   MaxFrameBytes));
    end

    for (int p = 0; p < NumPorts; p++) begin
      gate_program(p, schedule_list(input_now() + 100_000 + 1000 * p));
      next_sched[p] = env.now + $urandom_range(0, 1000);
      next_commit[p] = env.now + $urandom_range(20000, 60000);
    end
    next_step = env.now + 5000;
    targeted = 0;

    forever begin
      wait_cycles(8);
      least = gate.ports[0].cycles_seen;
      for (int p = 1; p < NumPorts; p++)
        if (gate.ports[p].cycles_seen < least) least = gate.ports[p].cycles_seen;
      if (least >= target) break;

      // scheduled frames, the length is the stream maximum
      for (int q = 0; q < NumPorts; q++) begin
        if (env.now < next_sched[q]) continue;
        begin
          int s = $urandom_range(0, 3);
          frame = send((q + 3) % NumPorts, port_bit(q), 1'b1, 1 + s, stream_len[s]);
        end
        next_sched[q] = env.now + $urandom_range(600, 2000);
      end

      // steps, some of them across a waiting handover
      if (env.now >= next_step && gate_time.idle()) begin
        delta = step_delta(aimed_port);
        targeted += aimed_port >= 0;
        gate_time.step_by(delta);
        next_step = env.now + $urandom_range(2000, 8000);
        wait_cycles(2);
      end

      // new lists, never close to a step
      for (int p = 0; p < NumPorts; p++) begin
        mtm_gate_port g = gate.ports[p];
        if (env.now < next_commit[p] || g.view.pending != null) continue;
        if (env.now - g.handover_cycle < 200 || env.now - gate_time.last_step < 100) continue;
        if (next_step - env.now < 300) continue;
        gate_program(p, schedule_list(input_now() + longint'($urandom_range(40000, 200000))));
        next_commit[p] = env.now + $urandom_range(30000, 150000);
      end
    end

    stop_traffic();
    drain();
    check_counters();
    check_sched_drops(stream_len);

    gate.summary(exact_open, exact_closed, busy, boundary, be_checked);
    gate_report();
    $display("time steps %0d forward, %0d backward, %0d aimed at a handover",
             gate_time.forward, gate_time.backward, targeted);
    for (int p = 0; p < NumPorts; p++)
      $display("port %0d: %0d schedule cycles, %0d handovers, %0d frames out", p,
               gate.ports[p].cycles_seen, gate.ports[p].handovers, gate.ports[p].frames);
    for (int p = 0; p < NumPorts; p++) begin
      if (gate.ports[p].handovers < 2)
        mtm_log::error($sformatf("port %0d saw %0d handovers", p, gate.ports[p].handovers));
      expect_counter(1'b1, p, CntTooLong, 0);
    end
    on_wire = gate.wire_totals();
    if (exact_closed < target / 4 || exact_open < 10 || be_checked < target * NumPorts ||
        on_wire.checked < target * NumPorts)
      mtm_log::error("too few frames checked against the gate");
    if (gate_time.backward < 5 || gate_time.forward < 5 || targeted < 2)
      mtm_log::error("too few time steps");
  endtask

  // schedule cycles at the rate the time base is set to, with lists renewed on the way
  task automatic rate_phase(string name, int target, bit steps, int stream_len[4],
                            int fill[NumPorts], output mtm_gate_wire_totals totals,
                            output real mean_advance);
    longint first_cycles[NumPorts];
    longint phase_start;
    longint advance;
    longint advance_low;
    longint advance_high;
    longint advance_total;
    longint ordinary;
    longint next_sched[NumPorts];
    longint next_commit[NumPorts];
    longint next_step;
    longint least;
    longint delta;
    int stream;
    int aimed_port;

    for (int p = 0; p < NumPorts; p++) begin
      first_cycles[p] = gate.ports[p].cycles_seen;
      next_sched[p] = env.now + $urandom_range(0, 1000);
      next_commit[p] = env.now + $urandom_range(20000, 60000);
    end
    next_step = env.now + 3000;
    void'(gate.wire_take());
    phase_start = gate.now;

    forever begin
      wait_cycles(8);
      least = gate.ports[0].cycles_seen - first_cycles[0];
      for (int p = 1; p < NumPorts; p++)
        if (gate.ports[p].cycles_seen - first_cycles[p] < least)
          least = gate.ports[p].cycles_seen - first_cycles[p];
      if (least >= target) break;

      // scheduled frames of the stream maximum
      for (int q = 0; q < NumPorts; q++) begin
        if (env.now < next_sched[q]) continue;
        stream = $urandom_range(0, 3);
        void'(send((q + 3) % NumPorts, port_bit(q), 1'b1, 1 + stream, stream_len[stream]));
        next_sched[q] = env.now + $urandom_range(1000, 3000);
      end

      if (steps && env.now >= next_step && gate_time.idle()) begin
        delta = step_delta(aimed_port);
        if (aimed_port >= 0)
          $display("time step of %0d ns in cycle %0d, aimed at port %0d", delta, env.now,
                   aimed_port);
        else $display("time step of %0d ns in cycle %0d", delta, env.now);
        gate_time.step_by(delta);
        next_step = env.now + $urandom_range(2000, 8000);
        wait_cycles(2);
      end

      // new lists, never close to a step
      for (int p = 0; p < NumPorts; p++) begin
        mtm_gate_port g = gate.ports[p];
        if (env.now < next_commit[p] || g.view.pending != null) continue;
        if (env.now - g.handover_cycle < 200 || env.now - gate_time.last_step < 100) continue;
        if (steps && next_step - env.now < 300) continue;
        gate_program(p, rate_list(input_now() + longint'($urandom_range(40000, 200000)), fill[p]));
        next_commit[p] = env.now + $urandom_range(30000, 150000);
      end
    end

    totals = gate.wire_take();

    // ordinary advance of the time input over the phase, in 1/256 ns
    advance_low = OrdinaryHigh;
    advance_high = OrdinaryLow;
    advance_total = 0;
    ordinary = 0;
    for (longint c = phase_start + 1; c <= gate.now; c++) begin
      if (gate.step_in[c]) continue;
      advance = longint'(gate.time_in[c] - gate.time_in[c-1]);
      if (advance < advance_low) advance_low = advance;
      if (advance > advance_high) advance_high = advance;
      advance_total += advance;
      ordinary++;
    end
    mean_advance = (ordinary > 0) ? real'(advance_total) / real'(ordinary) : 0.0;
    $display("rate phase %0s: cycles %0d to %0d, %0d schedule cycles on every port, advance %0d to %0d, mean %0.3f (1/256 ns), %0s",
             name, phase_start, gate.now, least, advance_low, advance_high, mean_advance,
             totals.describe());
  endtask

  // A scheduled queue can fill while its gate stays closed, so a scheduled frame may be dropped,
  // but only when the frames reserved before it and not yet sent leave no room for it.
  task automatic check_sched_drops(int stream_len[4]);
    int dropped;
    foreach (env.model.all[i]) begin
      mtm_expect e = env.model.all[i];
      longint reserve;
      int held;
      if (!e.cls || e.delivered) continue;
      dropped++;
      reserve = e.first_cycle + 1;
      held = 0;
      foreach (env.model.all[k]) begin
        mtm_expect f = env.model.all[k];
        if (!f.cls || !f.delivered || f.dst != e.dst || f.first_cycle + 1 >= reserve) continue;
        if (gate.ports[e.dst].ends.exists(f.id) && gate.ports[e.dst].ends[f.id] + SchedSlack < reserve)
          continue;
        held += (stream_len[f.stream-1] + 3) / 4 + 1;
      end
      $display("scheduled %0s dropped with %0d words held in its queue", e.describe(), held);
      if (held + (stream_len[e.stream-1] + 3) / 4 + 1 <= SegWords)
        mtm_log::error($sformatf("scheduled %0s dropped with %0d of %0d words held", e.describe(),
                                 held, SegWords));
    end
    $display("%0d scheduled frames dropped for a full queue", dropped);
  endtask

  // frames held in a closed window and released by the next opening
  task automatic hold_closed(longint base, longint cycle, longint phase, int first_src);
    longint now_phase;
    mtm_frame frame;
    now_phase = (input_now() - base) % cycle;
    wait_input(input_now() - now_phase + cycle + phase);
    for (int p = 0; p < 8; p++) begin
      frame = send(first_src + p, port_bit(p), 1'b1, 1, 100);
      env.model.directive[frame.id] = MustDeliver;
    end
    wait_cycles(int'(cycle / 15));
  endtask

  // a backward step turns the scheduled gate back to an earlier state
  task automatic test_gate_step_back();
    longint base;
    longint step_cycle;
    longint phase;
    longint reach;
    mtm_frame held[4];
    mtm_frame near[8];
    int early;
    int late;

    set_stream(1, 1'b1, 200);
    gate_start(1'b0, 4000);
    base = input_now() + 100_000;

    // scheduled gate open for the first 4 us of every cycle
    for (int p = 0; p < 8; p++) begin
      mtm_gate_list list = new(base);
      list.add(4000, 1'b1, 1'b0);
      list.add(6000, 1'b0, 1'b1);
      gate_program(p, list);
    end
    wait_gate(base + 20_000);
    hold_closed(base, 10000, 5500, 8);

    // frames held in the closed window, then a step back into the open one
    phase = (input_now() - base) % 10000;
    wait_input(input_now() - phase + 10000 + 5500);
    for (int p = 0; p < 4; p++) begin
      held[p] = send(8 + p, port_bit(p), 1'b1, 1, 200);
      env.model.directive[held[p].id] = MustDeliver;
    end
    wait_input(input_now() + 2500);
    gate_time.step_by(-5000);
    wait_cycles(2);
    step_cycle = gate.gate_steps[$];
    wait_cycles(400);
    for (int p = 0; p < 4; p++) begin
      longint start = start_of(p, held[p]);
      if (start != step_cycle + SchedFromOpen)
        mtm_log::error($sformatf(
                       "port %0d: held scheduled frame presented in cycle %0d, the backward step opens the gate in cycle %0d, expected %0d",
                       p,
                       start,
                       step_cycle,
                       step_cycle + SchedFromOpen
                       ));
    end

    // the next opening without a step
    hold_closed(base, 10000, 5500, 8);

    // frames around a step from the open window back into the previous cycle
    wait_cycles(2000);
    phase = (input_now() - base) % 10000;
    wait_input(input_now() - phase + 10000 + 2000);
    gate_time.step_by(-4000);
    wait_cycles(2);
    step_cycle = gate.gate_steps[$];
    reach = step_cycle - SchedLatency - 4;
    for (int i = 0; i < 8; i++) begin
      while (env.now < reach + i) @(posedge clk);
      near[i] = send(8 + i, port_bit(4 + i % 4), 1'b1, 1, 64);
      env.model.directive[near[i].id] = MustDeliver;
    end
    drain();
    early = 0;
    late = 0;
    for (int i = 0; i < 8; i++) begin
      mtm_expect e = find(near[i]);
      longint start = start_of(4 + i % 4, near[i]);
      if (e == null || start < 0) begin
        mtm_log::error($sformatf("frame %0d near the step was not sent", near[i].id));
        continue;
      end
      if (e.first_cycle + SchedLatency - 1 < step_cycle) early++;
      else late++;
      if (e.first_cycle + SchedLatency - 1 >= step_cycle &&
          start <= first_open(4 + i % 4, step_cycle))
        mtm_log::error($sformatf(
                       "frame %0d first beat %0d started in cycle %0d though the step closed the gate in cycle %0d",
                       near[i].id,
                       e.first_cycle,
                       start,
                       step_cycle
                       ));
    end
    $display("frames around the step: %0d decided before it, %0d after", early, late);
    hold_closed(base, 10000, 5500, 8);
    hold_closed(base, 10000, 5500, 8);
    if (early == 0 || late == 0) mtm_log::error("the frames did not straddle the step");
    gate_report();
  endtask

  // the last word of a frame as its gate closes
  task automatic test_gate_edge();
    mtm_gate_list sched_list;
    mtm_gate_list be_list;
    longint base;
    longint phase;
    longint close_cycle;
    longint cycle_start;
    mtm_frame frame;
    mtm_frame fit;
    mtm_frame miss;
    mtm_frame sched[$];
    mtm_frame behind[$];
    int near_close;
    longint expect_cycle;

    set_stream(1, 1'b1, 256);
    gate_start(1'b0, 4096);
    base = input_now() + 100_000;
    base -= base % 16;

    // port 0 scheduled window of 4 us, port 1 best-effort window of exactly G(1000)
    sched_list = new(base);
    sched_list.add(4000, 1'b1, 1'b0);
    sched_list.add(16000, 1'b0, 1'b0);
    gate_program(0, sched_list);
    be_list = new(base);
    be_list.add(2000, 1'b0, 1'b0);
    be_list.add(guarded_ns(1000), 1'b0, 1'b1);
    be_list.add(16000 - 2000 - guarded_ns(1000), 1'b0, 1'b0);
    be_list.add(14000, 1'b0, 1'b1);
    gate_program(1, be_list);
    gate_expect(1, GateStatus, 32'h4, 32'h4);
    wait_gate(base + 1000);
    gate_expect(1, GateActWindow, 32'd14000, 32'hFFFF);

    // scheduled frames sweep their end across the close
    near_close = 0;
    for (int k = 0; k < 32; k++) begin
      phase = (input_now() - base) % 20000;
      cycle_start = input_now() - phase + 20000;
      wait_input(cycle_start + 2500 + 16 * k);
      frame = send(8, port_bit(0), 1'b1, 1, 256);
      env.model.directive[frame.id] = MustDeliver;
      sched.push_back(frame);
      wait_cycles(40);
      frame = send(9, port_bit(0), 1'b1, 1, 100);
      env.model.directive[frame.id] = MustDeliver;
      behind.push_back(frame);
    end
    drain();
    foreach (sched[k]) begin
      mtm_expect e = find(sched[k]);
      longint start = start_of(0, sched[k]);
      longint last;
      if (e == null || !e.delivered || start < 0) begin
        mtm_log::error($sformatf("scheduled frame %0d at the close was not sent", sched[k].id));
        continue;
      end
      last = gate.ports[0].ends[sched[k].id];
      close_cycle = gate_cycle_at(start, base + ((gate.gate_ns(start) - base) / 20000) * 20000 + 4000);
      if (last >= close_cycle - 1 && last <= close_cycle + 1) near_close++;
      $display("scheduled frame %0d: first beat at phase %0d, last beat %0d cycles from the close",
               sched[k].id, (gate.gate_ns(start) - base) % 20000, last - close_cycle);
      if (start != e.first_cycle + SchedLatency)
        mtm_log::error($sformatf("scheduled frame %0d latency %0d", sched[k].id,
                                 start - e.first_cycle));
    end
    $display("%0d scheduled frames ended within one cycle of the close", near_close);
    if (near_close == 0) mtm_log::error("no scheduled frame ended at the close");
    foreach (behind[k]) begin
      longint start = start_of(0, behind[k]);
      if (start < 0) mtm_log::error($sformatf("frame %0d behind was not sent", behind[k].id));
    end

    // best effort: 1000 bytes fits the window exactly, 1001 bytes waits for the long one
    for (int round = 0; round < 2; round++) begin
      phase = (input_now() - base) % 30000;
      cycle_start = input_now() - phase + 30000;
      wait_input(cycle_start + 17800);
      frame = send(5, port_bit(1), 1'b0, 0, 1000 + round);
      env.model.directive[frame.id] = MustDeliver;
      if (round == 0) fit = frame;
      else miss = frame;
      wait_frame_out(1, frame, 8000);
      wait_cycles(200);
    end
    begin
      longint t_fit = start_time_of(1, fit);
      longint t_miss = start_time_of(1, miss);
      longint fit_phase = (t_fit - base) % 30000;
      longint miss_phase = (t_miss - base) % 30000;
      $display("best effort 1000 bytes starts at phase %0d, 1001 bytes at phase %0d", fit_phase,
               miss_phase);
      if (t_fit < 0 || fit_phase != 2000)
        mtm_log::error($sformatf(
                       "best-effort frame of 1000 bytes (guarded wire time %0d ns, window %0d ns) started at phase %0d, expected exactly 2000",
                       guarded_ns(1000),
                       guarded_ns(1000),
                       fit_phase
                       ));
      if (t_miss < 0 || miss_phase != 16000)
        mtm_log::error($sformatf(
                       "best-effort frame of 1001 bytes started at phase %0d, expected exactly 16000 (the %0d ns window is %0d ns short)",
                       miss_phase,
                       guarded_ns(1000),
                       guarded_ns(1001) - guarded_ns(1000)
                       ));
    end
    expect_counter(1'b1, 1, CntTooLong, 0);
    gate_report();
  endtask

  // waiting lists as the guard band must see them
  task automatic test_gate_handover();
    mtm_gate_list list;
    longint base_close;
    longint base_step;
    longint base_late;
    mtm_frame long_close;
    mtm_frame short_close;
    mtm_frame long_late;
    mtm_frame held;
    mtm_frame held_back;
    mtm_frame held_open;
    longint base_open;
    longint step_cycle;
    longint start;
    longint base;
    word_t data;

    set_stream(1, 1'b1, 200);
    gate_start(1'b1, 4000);
    base_close = input_now() + 250_000;
    base_late = base_close + 37_000;
    base_step = base_close + 400_000;
    base_open = base_close + 100_000;

    // first lists, best effort always open
    base = input_now() + 100_000;
    gate_program(2, always_list(base, 1'b0, 1'b1));
    gate_program(3, always_list(base, 1'b0, 1'b1));
    gate_program(4, always_list(base, 1'b0, 1'b1));
    gate_program(5, always_list(base, 1'b0, 1'b1));
    wait_gate(base);
    wait_cycles(300);

    // port 2 closes best effort for 20 us at its handover
    list = new(base_close);
    list.add(20000, 1'b0, 1'b0);
    list.add(20000, 1'b0, 1'b1);
    gate_program(2, list);

    // port 4 keeps it open for 2 us after the handover
    list = new(base_late);
    list.add(2000, 1'b0, 1'b1);
    list.add(20000, 1'b0, 1'b0);
    list.add(18000, 1'b0, 1'b1);
    gate_program(4, list);

    // port 3 opens the scheduled gate from its handover
    list = new(base_step);
    list.add(20000, 1'b1, 1'b0);
    list.add(20000, 1'b0, 1'b1);
    gate_program(3, list);

    // port 5 opens the scheduled gate at its handover, without a step
    list = new(base_open);
    list.add(4000, 1'b1, 1'b0);
    list.add(16000, 1'b0, 1'b1);
    gate_program(5, list);
    held_open = send(13, port_bit(5), 1'b1, 1, 200);
    env.model.directive[held_open.id] = MustDeliver;

    // 1522 bytes complete about 5 us early each handover
    wait_input(base_close - 5000 + 1000 - 12200 - 300);
    long_close = send(10, port_bit(2), 1'b0, 0, 1522);
    env.model.directive[long_close.id] = MustDeliver;
    short_close = send(10, port_bit(2), 1'b0, 0, 64);
    env.model.directive[short_close.id] = MustDeliver;
    wait_input(base_late - 5000 + 1000 - 12200 - 300);
    long_late = send(11, port_bit(4), 1'b0, 0, 1522);
    env.model.directive[long_late.id] = MustDeliver;
    wait_frame_out(4, long_late, 20000);
    wait_frame_out(2, short_close, 20000);

    begin
      mtm_expect e = find(long_close);
      longint done = ingress_end_gate_time(e);
      longint t = start_time_of(2, long_close);
      $display("port 2: 1522 bytes complete at H - %0d ns, started at H + %0d ns", base_close - done,
               t - base_close);
      if (done <= base_close - wire_ns(1522) || done >= base_close - 1000)
        mtm_log::error($sformatf("port 2 frame complete at H - %0d ns, the case was not reached",
                                 base_close - done));
      if (start_of(2, long_close) != first_cycle_at(base_close + 20000))
        mtm_log::error($sformatf(
                       "port 2: 1522-byte frame asked at H - %0d ns started in cycle %0d at H + %0d ns, expected cycle %0d, the first at or after H + 20000 when best effort opens",
                       base_close - done,
                       start_of(2, long_close),
                       t - base_close,
                       first_cycle_at(base_close + 20000)
                       ));
    end
    begin
      mtm_expect e = find(long_late);
      longint done = ingress_end_gate_time(e);
      longint t = start_time_of(4, long_late);
      $display("port 4: 1522 bytes complete at H - %0d ns, started at H + %0d ns", base_late - done,
               t - base_late);
      if (done <= base_late - wire_ns(1522) || done >= base_late - 1000)
        mtm_log::error($sformatf("port 4 frame complete at H - %0d ns, the case was not reached",
                                 base_late - done));
      if (start_of(4, long_late) != first_cycle_at(base_late + 22000))
        mtm_log::error($sformatf(
                       "port 4: 1522-byte frame asked at H - %0d ns started in cycle %0d at H + %0d ns, expected cycle %0d, the first at or after H + 22000 when best effort reopens (the new list closes at H + 2000)",
                       base_late - done,
                       start_of(4, long_late),
                       t - base_late,
                       first_cycle_at(base_late + 22000)
                       ));
    end

    wait_frame_out(5, held_open, 20000);
    start = start_of(5, held_open);
    if (start != first_cycle_at(base_open) + SchedFromOpen)
      mtm_log::error($sformatf(
                     "port 5: held scheduled frame presented in cycle %0d, the handover opens the gate in cycle %0d, expected %0d",
                     start,
                     first_cycle_at(base_open),
                     first_cycle_at(base_open) + SchedFromOpen
                     ));

    // forward step over the handover of port 3
    held = send(12, port_bit(3), 1'b1, 1, 200);
    env.model.directive[held.id] = MustDeliver;
    wait_input(base_step - 3000);
    gate_time.step_by(8000);
    wait_cycles(2);
    step_cycle = gate.gate_steps[$];
    wait_frame_out(3, held, 2000);
    start = start_of(3, held);
    if (start != step_cycle + SchedFromOpen)
      mtm_log::error($sformatf(
                     "port 3: held scheduled frame presented in cycle %0d, the step over the handover opens the gate in cycle %0d, expected %0d",
                     start,
                     step_cycle,
                     step_cycle + SchedFromOpen
                     ));
    gate_expect(3, GateActBaseLo, base_step[31:0]);
    gate_expect(3, GateActBaseHi, base_step[63:32]);
    gate_expect(3, GateStatus, 32'h1, 32'h5);

    // backward step to early the base keeps the new list in entry 0
    wait_input(base_step + 30_000);
    held_back = send(12, port_bit(3), 1'b1, 1, 200);
    env.model.directive[held_back.id] = MustDeliver;
    wait_cycles(200);
    gate_time.step_by(-45_000);
    wait_cycles(2);
    step_cycle = gate.gate_steps[$];
    wait_frame_out(3, held_back, 2000);
    start = start_of(3, held_back);
    if (start != step_cycle + SchedFromOpen)
      mtm_log::error($sformatf(
                     "port 3: scheduled frame held in entry 1 presented in cycle %0d, the step back before the base opens the gate in cycle %0d, expected %0d",
                     start,
                     step_cycle,
                     step_cycle + SchedFromOpen
                     ));
    gate_expect(3, GateActBaseLo, base_step[31:0]);

    drain();
    gate_report();
  endtask

  task automatic test_gate_too_long();
    mtm_gate_list list;
    longint base;
    int lengths[10];
    bit too_long[10];
    mtm_frame frames[10];
    int expected_drops;
    int expected_out;

    gate_start(1'b0, 4096);
    base = input_now() + 100_000;
    base -= base % 16;
    list = new(base);
    list.add(8000, 1'b0, 1'b1);
    list.add(2000, 1'b0, 1'b0);
    list.add(8000, 1'b0, 1'b1);
    list.add(2000, 1'b1, 1'b0);
    gate_program(6, list);
    wait_gate(base + 100);
    gate_expect(6, GateActWindow, word_t'(list.window()));
    gate_expect(6, GateActLength, 32'd4);

    // G(973) + 18 ns = 7994 ns fits the 8000 ns window, G(974) + 18 ns = 8002 ns does not
    lengths = '{300, 1522, 500, 981, 976, 973, 974, 1000, 64, 200};
    expected_drops = 0;
    expected_out = 0;
    foreach (lengths[i]) begin
      too_long[i] = guarded_ns(lengths[i]) + FitMargin > list.window();
      expected_drops += too_long[i];
      expected_out += !too_long[i];
      frames[i] = send(9, port_bit(6), 1'b0, 0, lengths[i]);
      env.model.directive[frames[i].id] = too_long[i] ? MustSkip : MustDeliver;
      if (i == 3) wait_ingress_idle();
    end
    drain();

    foreach (frames[i]) begin
      mtm_expect e = find(frames[i]);
      bit sent = e != null && e.delivered;
      $display("frame of %0d bytes, guarded wire time %0d ns: %0s", lengths[i],
               guarded_ns(lengths[i]), sent ? "sent" : "dropped");
      if (sent == too_long[i])
        mtm_log::error($sformatf("frame of %0d bytes (guarded wire time %0d ns, window %0d ns) %0s",
                                 lengths[i], guarded_ns(lengths[i]), list.window(),
                                 sent ? "was sent" : "was not sent"));
    end
    expect_counter(1'b1, 6, CntTooLong, expected_drops);
    expect_counter(1'b1, 6, CntFrameOut, expected_out);
    expect_counter(1'b0, 9, CntBeFull, 0);
    gate_report();
  endtask

  task automatic test_latency_gated();
    int frames;
    int sched_in;
    int sched_out;
    int others_in[$];
    int others_out[$];
    mtm_gate_list list;
    mtm_frame frame;
    mtm_gate_port g;

    frames = 300;
    void'($value$plusargs("frames=%d", frames));
    sched_in = 2;
    sched_out = 9 % NumPorts;
    set_stream(5, 1'b1, MaxFrameBytes);
    gate_start(1'b1, 4000);

    list = new(input_now() + 50_000);
    list.add(12000, 1'b1, 1'b1);
    list.add(8000, 1'b0, 1'b1);
    gate_program(sched_out, list);

    for (int p = 0; p < NumPorts; p++) begin
      if (p != sched_in) others_in.push_back(p);
      if (p != sched_out) others_out.push_back(p);
    end
    foreach (others_in[i]) begin
      int p = others_in[i];
      env.traffic[p] = new(p);
      env.traffic[p].add(make_flow(1'b0, 0, DestFixed,
                                   port_bit(others_out[(i+1)%others_out.size()]), 64,
                                   MaxFrameBytes));
    end
    wait_gate(list.base);

    for (int i = 0; i < frames; i++) begin
      frame = send(sched_in, port_bit(sched_out), 1'b1, 5, random_length(64, MaxFrameBytes));
      frame.phase_ps = i * CyclePs / frames;
      frame.gap_ps = $urandom_range(8_000_000, 30_000_000);
      env.model.directive[frame.id] = MustDeliver;
    end
    while (!env.ingress[sched_in].idle()) @(posedge clk);
    stop_traffic();
    drain();
    check_counters();

    g = gate.ports[sched_out];
    gate_report();
    $display("latency of frames arriving with the gate open: min %0d max %0d cycles over %0d frames",
             g.latency_low, g.latency_high, g.sched_exact_open);
    if (g.sched_exact_open < frames / 10 || g.sched_exact_closed < frames / 20)
      mtm_log::error($sformatf("only %0d open and %0d closed arrivals checked exactly",
                               g.sched_exact_open, g.sched_exact_closed));
    if (g.latency_low != SchedLatency || g.latency_high != SchedLatency)
      mtm_log::error($sformatf("latency with the gate open from %0d to %0d, expected %0d",
                               g.latency_low, g.latency_high, SchedLatency));
  endtask

  // bases against the figure M, every outcome checked against B >= M + 25000 ns
  task automatic test_gate_commit();
    longint lead[9];
    longint aimed[4];
    longint seen[4];
    bit accepted;
    mtm_gate_list list;
    longint cycle;

    lead = '{2000, 20000, 30000, 32000, 33000, 34000, 36000, 40000, 100000};
    cycle = 10000;
    void'($value$plusargs("commit_cycle=%d", cycle));

    // the time input advances 16 ns a cycle with no fraction, so M is a whole number exactly
    gate_start(1'b0, 4096);
    foreach (lead[i]) begin
      list = always_list(input_now() + lead[i], 1'b1, 1'b1, cycle);
      gate_commit_list(i, list, accepted);
      $display("cycle %0d port %0d base M + %0d ns: %0s", env.now, i, last_base_lead,
               accepted ? "accepted" : "refused");
    end
    wait_cycles(3000);
    for (int i = 9; i < 12; i++) begin
      list = always_list(input_now() + lead[i-9], 1'b1, 1'b1, cycle);
      gate_commit_list(i, list, accepted);
      $display("cycle %0d port %0d base M + %0d ns: %0s", env.now, i, last_base_lead,
               accepted ? "accepted" : "refused");
    end

    // the boundary, aimed with the response delay of the commits above, and one cycle each side
    aimed = '{BaseMargin - 1, BaseMargin, BaseMargin - 16, BaseMargin + 16};
    $display("commit response %0d cycles after the base is posted", commit_delay);
    foreach (aimed[i]) begin
      list = always_list(0, 1'b1, 1'b1, cycle);
      gate_commit_list(12 + i, list, accepted, 1'b1, aimed[i]);
      seen[i] = last_base_lead;
      $display("cycle %0d port %0d base M + %0d ns (aimed at M + %0d): %0s", env.now, 12 + i,
               seen[i], aimed[i], accepted ? "accepted" : "refused");
    end
    if (seen[0] != BaseMargin - 1 || seen[1] != BaseMargin)
      mtm_log::info($sformatf("the exact boundary was missed, bases M + %0d and M + %0d", seen[0],
                              seen[1]));
    wait_cycles(3000);
    gate_report();
  endtask

  // best-effort frames on the wire with the time input at both limits of the covered rate range
  // and wandering inside it with steps
  task automatic test_gate_rate();
    int target;
    int stream_len[4];
    int fill[NumPorts];
    mtm_gate_rate_timebase rate;
    mtm_gate_wire_totals fast;
    mtm_gate_wire_totals slow;
    mtm_gate_wire_totals wander;
    mtm_gate_wire_totals rest;
    real fast_mean;
    real slow_mean;
    real wander_mean;
    int checked;
    int overlaps;
    int short_spare;

    target = 100;
    void'($value$plusargs("rate_cycles=%d", target));
    stream_len = '{64, 256, 700, 1200};
    foreach (stream_len[s]) set_stream(1 + s, 1'b1, stream_len[s]);
    rate = new(FastLimit128);
    gate_start(1'b0, NominalAdvance, rate);

    // best effort at line rate into every output, of one length on the even ports
    for (int q = 0; q < NumPorts; q++) fill[q] = (q % 2 == 0) ? $urandom_range(64, 780) : 0;
    for (int p = 0; p < NumPorts; p++) begin
      int q = (p + 1) % NumPorts;
      env.traffic[p] = new(p);
      env.traffic[p].add(make_flow(1'b0, 0, DestFixed, port_bit(q), fill[q] > 0 ? fill[q] : 64,
                                   fill[q] > 0 ? fill[q] : MaxFrameBytes));
    end
    for (int p = 0; p < NumPorts; p++)
      gate_program(p, rate_list(input_now() + 100_000 + 1000 * p, fill[p]));
    $display("best-effort lengths by port: %0p (0 for random lengths)", fill);

    rate.hold_at(FastLimit128);
    rate_phase("at the fast limit", target, 1'b0, stream_len, fill, fast, fast_mean);
    rate.hold_at(SlowLimit128);
    rate_phase("at the slow limit", target, 1'b0, stream_len, fill, slow, slow_mean);
    rate.wander_within(SlowLimit128, FastLimit128);
    rate_phase("wandering with steps", target, 1'b1, stream_len, fill, wander, wander_mean);

    stop_traffic();
    drain();
    check_counters();
    gate_report();
    rest = gate.wire_totals();

    checked = fast.checked + slow.checked + wander.checked + rest.checked;
    overlaps = fast.overlaps + slow.overlaps + wander.overlaps + rest.overlaps;
    short_spare = fast.short_spare + slow.short_spare + wander.short_spare + rest.short_spare;
    $display("gate_rate: %0d best-effort frames judged on the wire (fast limit %0d, slow limit %0d, wandering with steps %0d, drain %0d), %0d violations (%0d overlaps, %0d less than %0d ns before a close)",
             checked, fast.checked, slow.checked, wander.checked, rest.checked,
             overlaps + short_spare, overlaps, short_spare, SpareNs);

    // the phases must run at the rates they are named for
    if (fast_mean < real'(FastLimit128) / 128.0 - 0.01 ||
        slow_mean > real'(SlowLimit128) / 128.0 + 0.01 ||
        wander_mean < real'(SlowLimit128) / 128.0 || wander_mean > real'(FastLimit128) / 128.0)
      mtm_log::error($sformatf("mean advance %0.3f, %0.3f and %0.3f out of the phases' rates",
                               fast_mean, slow_mean, wander_mean));
    rate_verdict("at the fast limit", fast);
    rate_verdict("at the slow limit", slow);
    rate_verdict("wandering with steps", wander);

    // At the fast limit the test must reach the close. The slow limit ends every frame about a
    // tenth of its wire time early, so it is not asked to.
    if (fast.checked < target * NumPorts || slow.checked < target * NumPorts ||
        wander.checked < target * NumPorts)
      mtm_log::error("too few best-effort frames judged on the wire");
    if (fast.tight + fast.overlaps < NumPorts)
      mtm_log::error($sformatf("too few best-effort frames ended within %0d ns of a close", TightNs));

    // the last phase must cross steps
    if (wander.across_step == 0 || gate_time.forward < 3 || gate_time.backward < 3)
      mtm_log::error("too few time steps while frames were on the wire");
    for (int p = 0; p < NumPorts; p++) expect_counter(1'b1, p, CntTooLong, 0);
  endtask

  function automatic void rate_verdict(string name, mtm_gate_wire_totals totals);
    if (totals.overlaps > 0)
      mtm_log::error($sformatf("%0s: %0d best-effort frames overlap a close, worst by %0.3f ns",
                               name, totals.overlaps, real'(totals.worst_overshoot) / 256.0));
    if (totals.short_spare > 0)
      mtm_log::error($sformatf("%0s: %0d best-effort frames end less than %0d ns before a close",
                               name, totals.short_spare, SpareNs));
  endfunction

  // Best effort back to back for a long run with gating disabled and the time input at its
  // slowest ordinary advance, then gating enabled under a list that closes best effort for 20 us
  // of every 100 us. After each close best effort must resume within one frame time.
  task automatic test_gate_slow();
    int port;
    int src;
    int frames;
    int after;
    mtm_gate_list list;
    mtm_frame sent[$];
    longint enabled_tg;
    longint opening;
    longint worst;

    frames = 200;
    after = 30;
    void'($value$plusargs("frames=%d", frames));
    port = 3;
    src = 12 % NumPorts;
    gate_start(1'b0, 3584);

    list = new(input_now() + 60_000);
    list.add(20_000, 1'b1, 1'b0);
    list.add(80_000, 1'b1, 1'b1);
    gate_program(port, list);
    gate_write(port, GateControl, 32'h0);
    gate.ports[port].set_enable(1'b0);

    for (int i = 0; i < frames + after; i++) sent.push_back(send(src, port_bit(port), 1'b0, 0,
                                                                 MaxFrameBytes));
    while (gate.ports[port].frames < frames) @(posedge clk);
    gate_write(port, GateControl, 32'h1);
    gate.ports[port].set_enable(1'b1);
    enabled_tg = gate.gate_ns(gate.now);
    drain();
    check_counters();
    gate_report();

    // the first three openings after the enable
    opening = list.base + 20_000 + ((enabled_tg - list.base - 20_000) / 100_000 + 1) * 100_000;
    worst = 0;
    for (int k = 0; k < 3; k++) begin
      longint first = -1;
      foreach (sent[i]) begin
        longint t = start_time_of(port, sent[i]);
        if (t >= opening && (first < 0 || t < first)) first = t;
      end
      if (first < 0 || first - opening > wire_ns(MaxFrameBytes))
        mtm_log::error($sformatf(
                       "gate %0d best effort after the opening at gate time %0d resumed at %0d, later than one frame time (%0d ns)",
                       port, opening, first, wire_ns(MaxFrameBytes)));
      else if (first - opening > worst) worst = first - opening;
      $display("opening at gate time %0d: first best-effort frame at %0d", opening, first);
      opening += 100_000;
    end
    $display("gate_slow: %0d frames of %0d bytes with gating disabled at an advance of 14.0 ns, best effort resumed at most %0d ns after an opening",
             frames, MaxFrameBytes, worst);
  endtask

  task automatic gate_expect_error(bit write, int port, int unsigned offset, word_t wdata,
                                   bit expected, string what);
    word_t rdata;
    bit slverr;
    gate_access(write, port, offset, wdata, rdata, slverr);
    if (slverr != expected)
      mtm_log::error($sformatf("gate %0d %0s: PSLVERR %0b, expected %0b", port, what, slverr,
                               expected));
  endtask

  // a pending list withdrawn, changed and committed again, and a cancel that comes too late
  task automatic test_gate_cancel();
    int port;
    mtm_gate_list list;
    mtm_gate_list again;
    bit accepted;
    word_t data;

    port = 5;
    set_stream(1, 1'b1, 200);
    gate_start(1'b0, 4096);

    list = new(input_now() + 60_000);
    list.add(3000, 1'b0, 1'b1);
    list.add(7000, 1'b1, 1'b0);
    gate_program(port, list);
    gate_expect(port, GateStatus, 32'h4, 32'h1D);

    // the shadow list is locked while a list is pending
    gate_expect_error(1'b1, port, GateEntry, 32'h0, 1'b1, "ENTRY write while pending");
    gate_expect_error(1'b0, port, GateEntry + 4, 32'h0, 1'b1, "ENTRY read while pending");
    gate_expect_error(1'b1, port, GateBaseLo, 32'h0, 1'b1, "BASE_LO write while pending");
    gate_expect_error(1'b1, port, GateLength, 32'h1, 1'b1, "LENGTH write while pending");
    gate_expect_error(1'b1, port, GateControl, 32'h3, 1'b1, "commit while pending");
    gate_expect_error(1'b1, port, GateControl, 32'h7, 1'b1, "COMMIT with CANCEL");
    gate_expect(port, GateStatus, 32'h4, 32'h1D);

    // withdraw it, the committed values read back and nothing is handed over
    gate_expect_error(1'b1, port, GateControl, 32'h5, 1'b0, "cancel while pending");
    gate.ports[port].view = new(1'b1, gate.ports[port].view.active, null);
    gate_expect(port, GateStatus, 32'h0, 32'h1D);
    gate_expect(port, GateEntry, {1'b1, 1'b0, 30'd0});
    gate_expect(port, GateEntry + 4, {1'b0, 1'b1, 30'd3000});
    gate_expect(port, GateBaseLo, list.base[31:0]);
    gate_expect(port, GateBaseHi, list.base[63:32]);
    gate_expect(port, GateCycle, 32'd10000);
    gate_expect(port, GateLength, 32'd2);
    wait_gate(list.base + 2000);
    gate_expect(port, GateStatus, 32'h0, 32'h1D);
    gate_expect(port, GateActBaseLo, 32'h0);
    gate_expect(port, GateActLength, 32'h0);

    // changed and committed again
    again = new(input_now() + 60_000);
    again.add(4000, 1'b1, 1'b0);
    again.add(6000, 1'b0, 1'b1);
    gate_program(port, again);
    gate_expect(port, GateStatus, 32'h4, 32'h1D);

    // a cancel once the time input has reached the base is refused and the handover goes ahead
    wait_input(again.base + 100);
    gate_expect_error(1'b1, port, GateControl, 32'h5, 1'b1, "cancel after the time input reached H");
    wait_gate(again.base + 2000);
    gate_expect(port, GateStatus, 32'h1, 32'h1D);
    gate_expect(port, GateActBaseLo, again.base[31:0]);
    gate_expect(port, GateActBaseHi, again.base[63:32]);
    gate_expect(port, GateActLength, 32'd2);
    if (gate.ports[port].handovers != 1)
      mtm_log::error($sformatf("the model saw %0d handovers", gate.ports[port].handovers));

    // a cancel without a pending list only writes ENABLE
    gate_expect_error(1'b1, port, GateControl, 32'h4, 1'b0, "cancel without a pending list");
    gate.ports[port].set_enable(1'b0);
    gate_read(port, GateControl, data);
    if (data[2:0] != 3'b000) mtm_log::error($sformatf("CONTROL reads %08x, expected 0", data));
    gate_expect(port, GateActBaseLo, again.base[31:0]);
    gate_write(port, GateControl, 32'h1);
    gate.ports[port].set_enable(1'b1);
    gate_expect(port, GateStatus, 32'h1, 32'h1D);
    gate_report();
  endtask

  task automatic test_gate(string name);
    if (gate == null) $fatal(1, "unknown test %0s", name);
    void'($value$plusargs("max_errors=%d", mtm_log::max_errors));
    case (name)
      "gate_schedule": test_gate_schedule();
      "gate_rate": test_gate_rate();
      "gate_step_back": test_gate_step_back();
      "gate_edge": test_gate_edge();
      "gate_handover": test_gate_handover();
      "gate_too_long": test_gate_too_long();
      "latency_gated": test_latency_gated();
      "gate_commit": test_gate_commit();
      "gate_cancel": test_gate_cancel();
      "gate_slow": test_gate_slow();
      default: $fatal(1, "unknown test %0s", name);
    endcase
  endtask
