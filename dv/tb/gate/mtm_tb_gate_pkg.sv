package mtm_tb_gate_pkg;

  import mtm_pkg::*;
  import mtm_tb_pkg::*;

  localparam int GateLag = 64;
  localparam int OrdinaryLow = 3584;
  localparam int OrdinaryHigh = 4416;
  localparam int HistoryDepth = 65536;
  localparam int ListEntries = 64;
  localparam longint WindowCap = 65535;
  localparam longint FitMargin = 18;
  localparam longint BaseMargin = 25_000;
  localparam int SchedFromReserve = 11;
  localparam int SchedFromOpen = 8;
  localparam int SchedLatency = 1 + SchedFromReserve;
  localparam int SchedSlack = 16;
  localparam int QueuedGap = 32;

  // wire checks, advances in 1/256 ns
  localparam int NominalAdvance = 4000;
  localparam int JudgedLag = 4;
  localparam longint SpareNs = 11;
  localparam longint TightNs = 48;
  localparam longint CloseSearch = 200_000;
  localparam int OverlapsShown = 20;

  // covered rate range of the guard band, in 1/128 of an advance unit on average
  localparam int FastLimit128 = 4000 * 128 + 125;
  localparam int SlowLimit128 = 3584 * 128;
  localparam int FastAdvance = 4001;

  // gate register window
  localparam int unsigned GateWindow = 'h8000;
  localparam int unsigned GateStride = 'h400;
  localparam int unsigned GateEntry = 'h000;
  localparam int unsigned GateBaseLo = 'h100;
  localparam int unsigned GateBaseHi = 'h104;
  localparam int unsigned GateCycle = 'h108;
  localparam int unsigned GateLength = 'h10C;
  localparam int unsigned GateControl = 'h110;
  localparam int unsigned GateStatus = 'h114;
  localparam int unsigned GateActBaseLo = 'h118;
  localparam int unsigned GateActBaseHi = 'h11C;
  localparam int unsigned GateActCycle = 'h120;
  localparam int unsigned GateActLength = 'h124;
  localparam int unsigned GateActWindow = 'h128;

  // frame marks placed in byte 1 by mtm_frame
  localparam byte unsigned MarkSched = 8'hC5;
  localparam byte unsigned MarkBestEffort = 8'hB5;

  function automatic longint wire_ns(int length);
    return longint'(8 * (8 + length + 12));
  endfunction

  function automatic longint guarded_ns(int length);
    return longint'(8 * (length + 24));
  endfunction

  // times compare unsigned, because the time input starts anywhere in 64 bits
  function automatic longint max_of(longint a, longint b);
    return ($unsigned(a) > $unsigned(b)) ? a : b;
  endfunction

  class mtm_gate_list;
    longint base;
    longint cycle;
    int length;
    longint offset[ListEntries];
    bit sched[ListEntries];
    bit be[ListEntries];

    function new(longint base);
      this.base = base;
      cycle = 0;
      length = 0;
    endfunction

    function void add(longint span, bit sched_open, bit be_open);
      offset[length] = cycle;
      sched[length] = sched_open;
      be[length] = be_open;
      length++;
      cycle += span;
    endfunction

    function longint span(int index);
      return ((index + 1 < length) ? offset[index+1] : cycle) - offset[index];
    endfunction

    function int entry_at(longint t);
      longint phase;
      if (t < base) return 0;
      phase = (t - base) % cycle;
      for (int i = length - 1; i > 0; i--) if (phase >= offset[i]) return i;
      return 0;
    endfunction

    // entry 0 stays in force up to the base
    function longint entry_end(longint t);
      longint phase;
      int index;
      if (t < base) return base;
      phase = (t - base) % cycle;
      index = entry_at(t);
      return t - phase + ((index + 1 < length) ? offset[index+1] : cycle);
    endfunction

    function longint cycle_number(longint t);
      if (t < base) return -1;
      return (t - base) / cycle;
    endfunction

    function longint window();
      longint best;
      longint run;
      int count;
      best  = 0;
      count = 0;
      for (int i = 0; i < length; i++) count += be[i];
      if (count == length) return WindowCap;
      for (int i = 0; i < length; i++) begin
        if (!be[i] || be[(i+length-1)%length]) continue;
        run = 0;
        for (int k = 0; k < length && be[(i+k)%length]; k++) run += span((i + k) % length);
        if (run > best) best = run;
      end
      return (best > WindowCap) ? WindowCap : best;
    endfunction

    function string describe();
      string text;
      text = $sformatf("base %0d cycle %0d:", base, cycle);
      for (int i = 0; i < length; i++)
      text = {text, $sformatf(" %0d%0s%0s", offset[i], sched[i] ? "S" : "-", be[i] ? "B" : "-")};
      return text;
    endfunction
  endclass

  // active and waiting list as seen by one port at one moment
  class mtm_gate_view;
    bit enabled;
    mtm_gate_list active;
    mtm_gate_list pending;

    function new(bit enabled, mtm_gate_list active, mtm_gate_list pending);
      this.enabled = enabled;
      this.active  = active;
      this.pending = pending;
    endfunction

    function mtm_gate_list list_at(longint t);
      if (pending != null && t >= pending.base) return pending;
      return active;
    endfunction

    function bit sched_at(longint t);
      mtm_gate_list list = list_at(t);
      if (!enabled || list == null) return 1;
      return list.sched[list.entry_at(t)];
    endfunction

    function bit be_at(longint t);
      mtm_gate_list list = list_at(t);
      if (!enabled || list == null) return 1;
      return list.be[list.entry_at(t)];
    endfunction

    // first time in [from, to) with the best-effort gate closed, or -1
    function longint first_be_close(longint from, longint to);
      longint at;
      longint next;
      mtm_gate_list list;
      if (!enabled) return -1;
      at = from;
      while (at < to) begin
        list = list_at(at);
        if (list == null) begin
          if (pending == null || pending.base <= at) return -1;
          at = pending.base;
          continue;
        end
        if (!list.be[list.entry_at(at)]) return at;
        next = list.entry_end(at);
        if (pending != null && list != pending && pending.base > at && pending.base < next)
          next = pending.base;
        at = next;
      end
      return -1;
    endfunction
  endclass

  // a frame seen at the egress, waiting for its line record from the MAC
  class mtm_gate_wire_job;
    int unsigned id;
    longint first_cycle;
    longint last_cycle;
    mtm_gate_view view;
    bit sched;
  endclass

  class mtm_gate_sched_rec;
    int unsigned id;
    int src;
    int dst;
    longint first_cycle;
    int length;
    bit queued;
  endclass

  // per-port gate model, wire model and egress observation
  class mtm_gate_port;
    int port;
    mtm_gate_view view;
    bit sched_ring[HistoryDepth];
    bit be_ring[HistoryDepth];
    longint handover_cycle = -1;
    int handovers;
    longint cycles_seen;
    longint last_cycle_number = -2;

    // egress frame in progress
    bit busy;
    longint first_valid = -1;
    bit started;
    longint start_cycle;
    longint start_tg;
    mtm_gate_view start_view;
    bit start_sched;
    word_t words[$];
    int bytes;
    longint last_end = -100000;
    int frames;

    // results
    int be_checked;
    int be_violations;
    int sched_exact_open;
    int sched_exact_closed;
    int sched_busy;
    int sched_boundary;
    int sched_queued;
    int sched_unmatched;
    longint latency_low = 1 << 30;
    longint latency_high = -1;
    longint starts[int unsigned];
    longint ends[int unsigned];
    longint start_gate_time[int unsigned];

    // line records of the MAC, and whether a late beat has stretched the line's busy run
    mtm_egress_mac mac;
    mtm_gate_wire_job wire_jobs[$];
    bit run_stalled;

    // wire results, margins in 1/256 ns
    int wire_checked;
    int wire_overlaps;
    int wire_short;
    int wire_across_step;
    int wire_at_limit;
    int wire_tight;
    int wire_disabled;
    int wire_no_gate_time;
    int wire_underrun;
    int wire_mac_late;
    longint wire_least_margin = 64'h7FFF_FFFF_FFFF_FFFF;
    longint wire_worst_overshoot;

    function new(int port);
      this.port = port;
      view = new(0, null, null);
      foreach (sched_ring[i]) begin
        sched_ring[i] = 1;
        be_ring[i] = 1;
      end
    endfunction

    function void wire_clear();
      wire_checked = 0;
      wire_overlaps = 0;
      wire_short = 0;
      wire_mac_late = 0;
      wire_across_step = 0;
      wire_at_limit = 0;
      wire_tight = 0;
      wire_disabled = 0;
      wire_no_gate_time = 0;
      wire_underrun = 0;
      wire_least_margin = 64'h7FFF_FFFF_FFFF_FFFF;
      wire_worst_overshoot = 0;
    endfunction

    function void commit(mtm_gate_list list);
      view = new(1, view.active, list);
    endfunction

    function void set_enable(bit enabled);
      view = new(enabled, view.active, view.pending);
    endfunction

    function bit sched_open_at(longint now, longint cycle);
      if (cycle <= now - HistoryDepth || cycle > now)
        mtm_log::error($sformatf("gate history of port %0d has no cycle %0d", port, cycle));
      return sched_ring[cycle%HistoryDepth];
    endfunction

    function void update(longint now, bit valid, longint tg);
      mtm_gate_list list;
      longint number;
      if (valid && view.pending != null && tg >= view.pending.base) begin
        view = new(view.enabled, view.pending, null);
        handover_cycle = now;
        handovers++;
      end
      sched_ring[now%HistoryDepth] = valid ? view.sched_at(tg) : 1'b1;
      be_ring[now%HistoryDepth] = valid ? view.be_at(tg) : 1'b1;

      list = view.active;
      if (valid && list != null) begin
        number = list.cycle_number(tg);
        if (number >= 0 && number != last_cycle_number) cycles_seen++;
        last_cycle_number = number;
      end
    endfunction
  endclass

  // wire results over all ports
  class mtm_gate_wire_totals;
    int checked;
    int overlaps;
    int short_spare;
    int mac_late;
    int across_step;
    int at_limit;
    int tight;
    int disabled;
    int no_gate_time;
    int underrun;
    int waiting;
    longint least_margin = 64'h7FFF_FFFF_FFFF_FFFF;
    longint worst_overshoot;

    function void add(mtm_gate_port g);
      checked += g.wire_checked;
      overlaps += g.wire_overlaps;
      short_spare += g.wire_short;
      mac_late += g.wire_mac_late;
      across_step += g.wire_across_step;
      at_limit += g.wire_at_limit;
      tight += g.wire_tight;
      disabled += g.wire_disabled;
      no_gate_time += g.wire_no_gate_time;
      underrun += g.wire_underrun;
      waiting += g.wire_jobs.size();
      if (g.wire_least_margin < least_margin) least_margin = g.wire_least_margin;
      if (g.wire_worst_overshoot > worst_overshoot) worst_overshoot = g.wire_worst_overshoot;
    endfunction

    function string describe();
      string text;
      text = $sformatf(
          "%0d best-effort frames judged on the wire, %0d overlaps, %0d less than %0d ns before a close, %0d within %0d ns, %0d across a step, %0d capped at the covered rate; not judged: %0d gating disabled, %0d before the gate time, %0d after an underrun, %0d taken late by the MAC",
          checked,
          overlaps,
          short_spare,
          SpareNs,
          tight,
          TightNs,
          across_step,
          at_limit,
          disabled,
          no_gate_time,
          underrun,
          mac_late
      );
      if (checked > 0 && least_margin >= 0)
        text = {
          text, $sformatf("; closest end %0.3f ns before a close", real'(least_margin) / 256.0)
        };
      if (overlaps > 0)
        text = {text, $sformatf("; worst overlap %0.3f ns", real'(worst_overshoot) / 256.0)};
      return text;
    endfunction
  endclass

  class mtm_gate_env;
    mtm_gate_port ports[NumPorts];
    mtm_gate_sched_rec sched_by_id[int unsigned];

    longint now = -1;
    bit active;
    bit in_reset = 1;
    longint first_out = -1;
    logic [71:0] time_in[$];
    bit step_in[$];
    longint gate_steps[$];

    // running sums by time input cycle of the ordinary gate-time advance in 1/256 ns, and of
    // the cycles that advance faster than the covered range allows
    longint advance_sum[$];
    int beyond_sum[$];
    longint last_ordinary = NominalAdvance;
    int overlaps_shown;

    // ingress frames in progress
    bit in_frame[NumPorts];
    longint in_first[NumPorts];
    ing_user_t in_user[NumPorts];
    word_t in_word0[NumPorts];
    int in_beats[NumPorts];
    mtm_gate_sched_rec in_rec[NumPorts];
    longint in_sched_end[NumPorts];

    // APB completions by address
    longint access_cycle[int unsigned];
    bit access_error[int unsigned];

    int late_count[longint];
    int be_margin;
    bit check_sched = 1;
    bit check_be = 1;

    function new();
      for (int p = 0; p < NumPorts; p++) begin
        ports[p] = new(p);
        in_frame[p] = 0;
        in_sched_end[p] = -100000;
      end

      // widens the checked wire time, to show that the check can fire
      be_margin = 0;
      void'($value$plusargs("gate_be_margin=%d", be_margin));
    endfunction

    function bit gate_valid(longint cycle);
      return first_out >= 0 && cycle - GateLag >= first_out && cycle < time_in.size() + GateLag;
    endfunction

    function longint gate_ns(longint cycle);
      return longint'(time_in[cycle-GateLag][71:8]);
    endfunction

    function bit gate_step(longint cycle);
      return step_in[cycle-GateLag];
    endfunction

    // time input of a past cycle in ns
    function longint input_ns(longint cycle);
      return longint'(time_in[cycle][71:8]);
    endfunction

    function void access_done(int unsigned addr, bit slverr);
      access_cycle[addr] = now;
      access_error[addr] = slverr;
    endfunction

    // largest time input of cycles r - 66 to r - 2 for a response in cycle r
    function longint base_figure(longint response);
      longint figure;
      figure = input_ns(response - 66);
      for (longint c = response - 65; c <= response - 2; c++) figure = max_of(figure, input_ns(c));
      return figure;
    endfunction

    function void sample (
        bit rst_n, logic [63:0] time_ns, logic [7:0] time_frac, logic [NumPorts-1:0] s_tvalid,
        logic [NumPorts-1:0] s_tready, word_t [NumPorts-1:0] s_tdata, keep_t [NumPorts-1:0] s_tkeep,
        logic [NumPorts-1:0] s_tlast, ing_user_t [NumPorts-1:0] s_tuser,
        logic [NumPorts-1:0] m_tvalid, logic [NumPorts-1:0] m_tready, word_t [NumPorts-1:0] m_tdata,
        keep_t [NumPorts-1:0] m_tkeep, logic [NumPorts-1:0] m_tlast);
      logic [71:0] value;
      logic [71:0] advance;
      bit step;
      bit valid;
      longint tg;

      now++;
      value = {time_ns, time_frac};

      // time history and steps
      if (!rst_n) begin
        in_reset = 1;
        step = 1;
      end else if (in_reset) begin
        in_reset = 0;
        if (first_out < 0) first_out = now;
        step = 1;
      end else begin
        advance = value - time_in[now-1];
        step = advance < 72'(OrdinaryLow) || advance > 72'(OrdinaryHigh);
      end
      sum_advance(value, step);
      time_in.push_back(value);
      step_in.push_back(step);
      if (step && rst_n && now > first_out) begin
        if (gate_steps.size() > 0 && now + GateLag - gate_steps[$] < GateLag)
          mtm_log::error($sformatf(
                         "the time input steps in cycles %0d and %0d, less than %0d cycles apart (advance %0d)",
                         gate_steps[$] - GateLag,
                         now,
                         GateLag,
                         longint'(value - time_in[now-1])
                         ));
        gate_steps.push_back(now + GateLag);
      end

      valid = gate_valid(now);
      tg = valid ? gate_ns(now) : 0;
      for (int p = 0; p < NumPorts; p++) ports[p].update(now, valid, tg);

      if (!active || !rst_n) return;

      for (int p = 0; p < NumPorts; p++) begin
        ingress_beat(p, s_tvalid[p] && s_tready[p], s_tdata[p], s_tlast[p], s_tuser[p]);
        egress_beat(p, m_tvalid[p], m_tready[p], m_tdata[p], m_tkeep[p], m_tlast[p], tg);
        wire_poll(ports[p]);
      end
    endfunction

    // A step cycle counts the previous ordinary advance, so that the sum continues the timeline
    // that was in force before the step.
    function void sum_advance(logic [71:0] value, bit step);
      longint ordinary;
      bit beyond;
      ordinary = 0;
      beyond   = 0;
      if (first_out >= 0 && now > first_out) begin
        if (!step) begin
          last_ordinary = longint'(value - time_in[now-1]);
          beyond = last_ordinary > FastAdvance;
        end
        ordinary = last_ordinary;
      end
      advance_sum.push_back((now > 0 ? advance_sum[now-1] : 0) + ordinary);
      beyond_sum.push_back((now > 0 ? beyond_sum[now-1] : 0) + beyond);
    endfunction

    function longint advance_at(longint cycle);
      return advance_sum[cycle-GateLag];
    endfunction

    function int beyond_at(longint cycle);
      return beyond_sum[cycle-GateLag];
    endfunction

    function bit step_between(longint first, longint last);
      for (int i = gate_steps.size() - 1; i >= 0 && gate_steps[i] >= first; i--)
      if (gate_steps[i] <= last) return 1;
      return 0;
    endfunction

    // pair the frames seen at the egress with the line records of the MAC, both in order
    function void wire_poll(mtm_gate_port g);
      mtm_egress_mac::wire_t line;
      mtm_gate_wire_job job;
      if (g.mac == null) return;
      while (g.mac.wire_log.size() > 0 && g.wire_jobs.size() > 0) begin
        line = g.mac.wire_log.pop_front();
        if (line.free_ps <= line.first_taken * CyclePs) g.run_stalled = 0;
        if (line.end_ps > line.start_ps + longint'(line.bytes + GapBytes) * BytePs)
          g.run_stalled = 1;
        if (line.first_valid < g.wire_jobs[0].first_cycle) continue;
        job = g.wire_jobs.pop_front();
        if (line.first_valid != job.first_cycle || line.last_cycle != job.last_cycle) begin
          mtm_log::error($sformatf(
                         "port %0d frame %0d from cycle %0d to %0d has a MAC line record from cycle %0d to %0d",
                         g.port,
                         job.id,
                         job.first_cycle,
                         job.last_cycle,
                         line.first_valid,
                         line.last_cycle
                         ));
          continue;
        end
        if (!job.sched) wire_judge(g, job, line);
      end
    endfunction

    // Judge a best-effort frame by its line occupancy, from the cycle of its first beat to the
    // end of its gap, in the timeline and gate lists in force at its start.
    function void wire_judge(mtm_gate_port g, mtm_gate_wire_job job, mtm_egress_mac::wire_t line);
      longint first;
      longint query;
      longint last;
      longint advance;
      longint limit;
      longint from;
      longint close;
      longint margin;
      bit in_range;

      // a frame started with gating disabled keeps that judgement when ENABLE is set
      first = job.first_cycle;
      if (!gate_valid(first) || !job.view.enabled) begin
        g.wire_disabled++;
        return;
      end

      // the fit counts from the gate time of cycle c - 2 for a first beat in cycle c + 2
      query = first - JudgedLag;
      if (!gate_valid(query)) begin
        g.wire_no_gate_time++;
        return;
      end

      // the wire model counts W(L) of block time a frame, which a late beat stretches
      if (g.run_stalled) begin
        g.wire_underrun++;
        return;
      end

      // the bound assumes the first beat is taken when offered or within a cycle of a free wire
      if (line.first_taken > line.first_valid &&
          line.first_taken * CyclePs > line.free_ps + CyclePs) begin
        g.wire_mac_late++;
        return;
      end

      // Convert the end through the time input applied from the judged cycle on, fraction
      // included. Beyond the fastest covered rate the guard band promises nothing, so the
      // advance is capped there, with one unit of slack for the range and one for the last
      // part cycle.
      last = line.end_ps / CyclePs;
      advance = advance_at(last) - advance_at(query) +
          (line.end_ps - last * CyclePs) * (advance_at(last + 1) - advance_at(last)) / CyclePs;
      limit = (line.end_ps - query * CyclePs) * FastLimit128 / (128 * CyclePs) + 2;
      in_range = advance <= limit && beyond_at(last + 1) == beyond_at(query);
      if (advance > limit) begin
        advance = limit;
        g.wire_at_limit++;
      end

      // A step that reaches the gate while the frame is out does not move its end, because the
      // frame keeps the timeline of its start.
      if (step_between(first + 1, last + 1)) g.wire_across_step++;

      // the gate compares nanosecond parts, so the close is at or after X for a start before X
      from  = gate_ns(first);
      close = job.view.first_be_close(from, from + CloseSearch);
      g.wire_checked++;
      if (close < 0) return;
      margin = (close - gate_ns(query)) * 256 - longint'(time_in[query-GateLag][7:0]) - advance;
      if (close == from) margin = -1;
      if (margin < g.wire_least_margin) g.wire_least_margin = margin;
      if (margin >= 0 && margin < TightNs * 256) g.wire_tight++;
      if (margin >= SpareNs * 256 || margin >= 0 && !in_range) return;
      if (margin >= 0) begin
        g.wire_short++;
      end else begin
        g.wire_overlaps++;
        if (-margin > g.wire_worst_overshoot) g.wire_worst_overshoot = -margin;
      end
      if (overlaps_shown++ < OverlapsShown)
        $display(
            "WIRE port %0d best-effort frame %0d (%0d bytes): first beat offered in cycle %0d and taken in cycle %0d at gate time %0d, gap ends in cycle %0d at gate time %0.3f, %0.3f ns %0s the best-effort close at %0d",
            g.port,
            job.id,
            line.bytes,
            first,
            line.first_taken,
            from,
            last,
            real'(close) - real'(margin) / 256.0,
            real'(margin < 0 ? -margin : margin) / 256.0,
            margin < 0 ? "after" : "before",
            close
        );
    endfunction

    function void ingress_beat(int p, bit beat, word_t data, bit last, ing_user_t user);
      mtm_gate_sched_rec rec;
      if (!beat) return;
      if (!in_frame[p]) begin
        in_frame[p] = 1;
        in_first[p] = now;
        in_user[p]  = user;
        in_word0[p] = data;
        in_beats[p] = 0;
      end
      in_beats[p]++;
      if (in_beats[p] == 2 && in_user[p].cls == ClassScheduled && $countones(
              in_user[p].dest
          ) == 1) begin
        rec = new();
        rec.id = {data[15:0], in_word0[p][31:16]};
        rec.src = p;
        rec.first_cycle = in_first[p];
        rec.queued = in_first[p] - in_sched_end[p] < QueuedGap;
        for (int d = 0; d < NumPorts; d++) if (in_user[p].dest[d]) rec.dst = d;
        sched_by_id[rec.id] = rec;
      end
      if (last) begin
        in_frame[p] = 0;
        if (in_user[p].cls == ClassScheduled) in_sched_end[p] = now;
      end
    endfunction

    function void egress_beat(int p, bit tvalid, bit tready, word_t data, keep_t keep, bit last,
                              longint tg);
      mtm_gate_port g = ports[p];

      // first beat presented
      if (tvalid && !g.started) begin
        g.started = 1;
        g.start_cycle = now;
        g.start_tg = tg;
        g.start_view = g.view;
        g.start_sched = data[15:8] == MarkSched;
        g.words.delete();
        g.bytes = 0;
      end
      if (!(tvalid && tready)) return;
      g.words.push_back(data);
      g.bytes += $countones(keep);
      if (!last) return;

      g.started = 0;
      g.frames++;
      frame_done(g);
      g.last_end = now;
    endfunction

    function void wire_queue(mtm_gate_port g, int unsigned id);
      mtm_gate_wire_job job = new();
      job.id = id;
      job.first_cycle = g.start_cycle;
      job.last_cycle = now;
      job.view = g.start_view;
      job.sched = g.start_sched;
      g.wire_jobs.push_back(job);
    endfunction

    function void frame_done(mtm_gate_port g);
      longint wire_start;
      longint wire_end;
      longint close;
      int unsigned id;

      id = (g.words.size() >= 2) ? {g.words[1][15:0], g.words[0][31:16]} : 0;
      g.starts[id] = g.start_cycle;
      g.ends[id] = now;
      g.start_gate_time[id] = g.start_tg;
      wire_queue(g, id);

      // Best effort against the schedule of its first cycle. The nominal busy time in gate time is
      // held to the line-rate count, so it no longer delays the frame here, and a frame queued
      // behind another is judged on the line records of the MAC (wire_judge).
      if (!g.start_sched && check_be && gate_valid(g.start_cycle) && g.start_view.enabled) begin
        wire_start = g.start_tg;
        wire_end = wire_start + guarded_ns(g.bytes) + be_margin;
        close = g.start_view.first_be_close(g.start_tg, wire_end);
        g.be_checked++;
        if (close >= 0) begin
          g.be_violations++;
          mtm_log::error($sformatf(
                         "port %0d best-effort frame %0d (%0d bytes) first beat in cycle %0d at gate time %0d occupies the wire from %0d to %0d, the best-effort gate is closed at %0d",
                         g.port,
                         id,
                         g.bytes,
                         g.start_cycle,
                         g.start_tg,
                         wire_start,
                         wire_end,
                         close
                         ));
        end
      end

      if (g.start_sched && check_sched) sched_done(g, id);
    endfunction

    // first cycle from a lower bound whose eight previous cycles all have the scheduled gate
    // open, which is max(R + 11, g + 8) with g the opening of the window in force
    function longint sched_start_from(mtm_gate_port g, longint from, longint limit);
      longint open_run;
      open_run = 0;
      for (longint c = from - SchedFromOpen; c <= limit; c++) begin
        open_run = g.sched_open_at(now, c) ? open_run + 1 : 0;
        if (c + 1 >= from && open_run >= SchedFromOpen) return c + 1;
      end
      return limit + 1;
    endfunction

    function void sched_done(mtm_gate_port g, int unsigned id);
      mtm_gate_sched_rec rec;
      longint reserve;
      longint predicted;
      longint lower;
      longint start;
      bit open_at_reserve;
      bit boundary;

      if (!sched_by_id.exists(id)) begin
        g.sched_unmatched++;
        mtm_log::error($sformatf(
                       "port %0d sent a scheduled frame %0d never seen at an ingress", g.port, id));
        return;
      end
      rec = sched_by_id[id];
      sched_by_id.delete(id);
      start   = g.start_cycle;
      reserve = rec.first_cycle + 1;

      if (!g.sched_open_at(now, start - 1)) begin
        mtm_log::error($sformatf(
                       "port %0d scheduled frame %0d (first ingress beat %0d) presented in cycle %0d, the scheduled gate was closed in cycle %0d",
                       g.port,
                       id,
                       rec.first_cycle,
                       start,
                       start - 1
                       ));
        return;
      end

      predicted = sched_start_from(g, reserve + SchedFromReserve, start);
      open_at_reserve = predicted == reserve + SchedFromReserve;

      // egress busy or the frame waited behind its port's previous one
      if (g.last_end >= predicted - SchedFromOpen || rec.queued) begin
        if (rec.queued) g.sched_queued++;
        else g.sched_busy++;
        // The egress is not idle in the cycle of the last beat, so the start is decided one
        // cycle later at the earliest and the first beat follows in the cycle after that.
        lower = sched_start_from(g, max_of(predicted, g.last_end + 2), start);
        // A start that the slack delays past a close is put back and follows the next opening.
        for (longint c = lower; c <= lower + SchedSlack && c < start; c++) begin
          if (!g.sched_open_at(now, c)) begin
            lower = sched_start_from(g, c + 1, start);
            break;
          end
        end
        if (start < predicted || start > lower + SchedSlack)
          mtm_log::error($sformatf(
                         "port %0d scheduled frame %0d (first ingress beat %0d) behind a busy egress presented in cycle %0d, expected from %0d to %0d (previous frame ended %0d, last step at the gate %0d, last handover %0d, gate time %0d in cycle %0d and %0d in cycle %0d, active list %0s)",
                         g.port,
                         id,
                         rec.first_cycle,
                         start,
                         predicted,
                         lower + SchedSlack,
                         g.last_end,
                         last_step_before(
                             start
                         ),
                         g.handover_cycle,
                         gate_ns(
                             lower
                         ),
                         lower,
                         gate_ns(
                             start - SchedFromOpen
                         ),
                         start - SchedFromOpen,
                         g.view.active == null ? "none" : g.view.active.describe()
                         ));
        return;
      end

      // gate change up to the first possible start
      boundary = 0;
      for (longint c = reserve; c < reserve + SchedFromReserve; c++)
      if (g.sched_open_at(now, c) != g.sched_open_at(now, reserve)) boundary = 1;
      if (boundary) g.sched_boundary++;
      if (open_at_reserve) g.sched_exact_open++;
      else g.sched_exact_closed++;

      if (open_at_reserve) begin
        if (start - rec.first_cycle < g.latency_low) g.latency_low = start - rec.first_cycle;
        if (start - rec.first_cycle > g.latency_high) g.latency_high = start - rec.first_cycle;
      end
      if (start != predicted) begin
        if (late_count.exists(start - predicted)) late_count[start-predicted]++;
        else late_count[start-predicted] = 1;
        mtm_log::error($sformatf(
                       "port %0d scheduled frame %0d first ingress beat %0d, reserved %0d, gate %0s at R + %0d: presented in cycle %0d, expected %0d (gate opens in cycle %0d at gate time %0d, previous cycle %0d, last step at the gate %0d, last handover %0d, previous frame ended %0d)",
                       g.port,
                       id,
                       rec.first_cycle,
                       reserve,
                       g.sched_open_at(
                           now, reserve + SchedFromReserve - 1
                       ) ? "open" : "closed",
                       SchedFromReserve - 1,
                       start,
                       predicted,
                       predicted - SchedFromOpen,
                       gate_ns(
                           predicted - SchedFromOpen
                       ),
                       gate_ns(
                           predicted - SchedFromOpen - 1
                       ),
                       last_step_before(
                           start
                       ),
                       g.handover_cycle,
                       g.last_end
                       ));
      end
    endfunction

    function mtm_gate_wire_totals wire_totals();
      mtm_gate_wire_totals totals = new();
      foreach (ports[p]) totals.add(ports[p]);
      return totals;
    endfunction

    // totals so far, and counting starts again
    function mtm_gate_wire_totals wire_take();
      mtm_gate_wire_totals totals = wire_totals();
      foreach (ports[p]) ports[p].wire_clear();
      return totals;
    endfunction

    function longint last_step_before(longint cycle);
      for (int i = gate_steps.size() - 1; i >= 0; i--)
      if (gate_steps[i] <= cycle) return gate_steps[i];
      return -1;
    endfunction

    function void summary(output int exact_open, output int exact_closed, output int busy,
                          output int boundary, output int be_checked);
      exact_open = 0;
      exact_closed = 0;
      busy = 0;
      boundary = 0;
      be_checked = 0;
      foreach (ports[p]) begin
        exact_open += ports[p].sched_exact_open;
        exact_closed += ports[p].sched_exact_closed;
        busy += ports[p].sched_busy + ports[p].sched_queued;
        boundary += ports[p].sched_boundary;
        be_checked += ports[p].be_checked;
      end
    endfunction
  endclass

  // time input with rate corrections and steps
  class mtm_gate_timebase extends mtm_timebase;
    bit vary;
    int advance = 4000;
    int hold;
    int low = 3840;
    int high = 4160;
    int hold_min = 20;
    int hold_max = 60;
    bit jump_pending;
    logic [71:0] jump_value;
    longint step_pending_ns;
    bit delta_pending;
    longint last_step = -1000000;
    logic [71:0] last_value;
    longint last_now = -1;
    int forward;
    int backward;

    function new(bit vary, int advance);
      this.vary = vary;
      this.advance = advance;
      hold = 0;
    endfunction

    function void jump(logic [71:0] value);
      jump_value   = value;
      jump_pending = 1;
    endfunction

    function void step_by(longint delta_ns);
      step_pending_ns = delta_ns;
      delta_pending   = 1;
    endfunction

    function bit idle();
      return !jump_pending && !delta_pending;
    endfunction

    // Under Verilator 5.052 next() runs once for each part of the concatenation that takes its
    // result, so a second call in the same cycle returns the first result instead of advancing.
    virtual function logic [71:0] next(longint now, logic [71:0] current);
      if (now != last_now) begin
        last_value = advance_time(now, current);
        last_now   = now;
      end
      return last_value;
    endfunction

    virtual function logic [71:0] advance_time(longint now, logic [71:0] current);
      logic [71:0] value;
      if (vary) begin
        if (hold <= 0) begin
          advance = $urandom_range(low, high);
          hold = $urandom_range(hold_min, hold_max);
        end
        hold--;
      end
      value = current + 72'(advance);
      if (jump_pending || delta_pending) begin
        if (now - last_step < 64) mtm_log::error("time steps less than 64 cycles apart");
        if (jump_pending) value = jump_value;
        else value = current + 72'(advance) + {64'(step_pending_ns), 8'h0};
        if (value > current) forward++;
        else backward++;
        jump_pending = 0;
        delta_pending = 0;
        last_step = now;
      end
      return value;
    endfunction
  endclass

  // time input at a mean advance given in 1/128 of the unit, held or wandering between two
  // values, with the steps of the base class
  class mtm_gate_rate_timebase extends mtm_gate_timebase;
    int rate;
    bit wander;
    int rate_low;
    int rate_high;
    int rate_hold;
    int remainder;

    function new(int rate);
      super.new(1'b0, NominalAdvance);
      this.rate = rate;
    endfunction

    function void hold_at(int rate);
      this.rate = rate;
      wander = 0;
    endfunction

    function void wander_within(int low, int high);
      rate_low = low;
      rate_high = high;
      wander = 1;
      rate_hold = 0;
    endfunction

    // mostly within 250 ppm of nominal, sometimes anywhere in the range
    virtual function logic [71:0] advance_time(longint now, logic [71:0] current);
      if (wander) begin
        if (rate_hold <= 0) begin
          if ($urandom_range(0, 3) == 0) rate = $urandom_range(rate_low, rate_high);
          else rate = $urandom_range(NominalAdvance * 128 - 128, rate_high);
          rate_hold = $urandom_range(20, 2000);
        end
        rate_hold--;
      end
      remainder += rate;
      advance = remainder / 128;
      remainder -= advance * 128;
      return super.advance_time(now, current);
    endfunction
  endclass

endpackage
