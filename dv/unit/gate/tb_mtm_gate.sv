module tb_mtm_gate;

  import mtm_pkg::*;
  import mtm_gate_pkg::gate_tb_t;

  // figures of the gate specification, typed in independently of the RTL package
  localparam int Delay = 64;
  localparam int MinEntry = 1000;
  localparam int StepLow = 3584;
  localparam int StepHigh = 4416;
  localparam longint unsigned BaseMargin = 25_000;
  localparam longint unsigned FitMargin = 18;
  localparam longint unsigned GuardNs = 32;
  localparam longint unsigned LineFloor = 17;
  localparam int MaxCycles = 1_600_000;
  localparam longint unsigned Never = 64'hFFFF_FFFF_FFFF_FFFF;

  localparam int OffBaseLo = 'h100;
  localparam int OffBaseHi = 'h104;
  localparam int OffCycle = 'h108;
  localparam int OffLength = 'h10C;
  localparam int OffControl = 'h110;
  localparam int OffStatus = 'h114;
  localparam int OffActBaseLo = 'h118;
  localparam int OffActWindow = 'h128;
  localparam logic [31:0] CtlEnable = 32'h1;
  localparam logic [31:0] CtlCommit = 32'h2;
  localparam logic [31:0] CtlCancel = 32'h4;

  class GateList;
    longint unsigned base;
    longint unsigned cycle;
    int n;
    longint unsigned off[64];
    bit sched[64];
    bit be[64];
    int ready = -1;
    int cancel = -1;
  endclass

  // clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   first = 0;

  // the clock stops when the main scenario hands over to the slow-input run
  bit   main_done = 1'b0;
  logic slow_done;

  initial begin
    while (!main_done) #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc == MaxCycles - 8) $fatal(1, "scenario ran out of cycles");
  end

  // dut
  logic [63:0] time_ns;
  logic [7:0] time_frac;
  gate_tb_t tb_bus;
  reg_req_t req;
  reg_rsp_t rsp;
  gate_query_t query;
  gate_status_t status;
  tx_start_t tx;

  mtm_gate_timebase u_timebase (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .time_ns_i  (time_ns),
      .time_frac_i(time_frac),
      .tb_o       (tb_bus)
  );

  mtm_gate #(
      .Port(0)
  ) u_gate (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .tb_i      (tb_bus),
      .cfg_req_i (req),
      .cfg_rsp_o (rsp),
      .query_i   (query),
      .status_o  (status),
      .tx_start_i(tx)
  );

  tb_mtm_gate_slow u_slow (
      .start_i(main_done),
      .done_o (slow_done)
  );

  // time input history, hist[c] is the time input during cycle c
  logic [71:0] hist[MaxCycles];
  bit step_req = 1'b0;
  int step_at = 0;
  logic [71:0] step_to;
  int adv = 4000;
  int adv_hold = 0;
  int adv_force = -1;
  int adv_lock = -1;
  // a rate given as rate_num / rate_den of an advance per cycle, spread evenly
  longint rate_num = 0;
  longint rate_den = 0;
  longint rate_acc = 0;
  int last_step = 0;
  int steps_done = 0;

  function automatic bit is_step(int c);
    logic [71:0] d;
    if (c == first) return 1'b1;
    if (c < first) return 1'b0;
    d = hist[c] - hist[c-1];
    return (d < 72'(StepLow)) || (d > 72'(StepHigh));
  endfunction

  function automatic longint unsigned in_ns(int c);
    return hist[c][71:8];
  endfunction

  function automatic bit gate_valid(int c);
    return (c - Delay) >= first;
  endfunction

  function automatic longint unsigned gate_ns(int c);
    return hist[c-Delay][71:8];
  endfunction

  function automatic bit gate_step(int c);
    return gate_valid(c) && is_step(c - Delay);
  endfunction

  initial begin
    hist[0]   = {64'd1_000_000_000, 8'd0};
    time_ns   = hist[0][71:8];
    time_frac = hist[0][7:0];
  end

  always @(posedge clk) begin
    logic [71:0] next;
    if (step_req && (step_at == cyc + 1)) begin
      next = step_to;
      step_req <= 1'b0;
    end else begin
      if (adv_hold == 0) begin
        adv = 3840 + int'($urandom % 321);
        adv_hold = 8 + int'($urandom % 56);
      end
      adv_hold--;
      if (adv_force >= 0) begin
        next = hist[cyc] + 72'(adv_force);
      end else if (rate_den > 0) begin
        rate_acc += rate_num;
        next = hist[cyc] + 72'(rate_acc / rate_den);
        rate_acc = rate_acc % rate_den;
      end else if (adv_lock >= 0) begin
        next = hist[cyc] + 72'(adv_lock);
      end else next = hist[cyc] + 72'(adv);
      adv_force = -1;
    end
    hist[cyc+1] = next;
    time_ns   <= next[71:8];
    time_frac <= next[7:0];
  end

  // reference gate lists
  GateList lists[$];
  int act_id = -1;
  int pend_id = -1;
  int list_at[MaxCycles];
  int pend_at[MaxCycles];
  longint unsigned wire_at[MaxCycles];
  // wire time left at the start of each cycle on the line-rate count, in 1/8 ns
  longint unsigned line8_at[MaxCycles];
  bit en_model = 1'b0;
  int handovers = 0;
  int schedule_cycles = 0;

  function automatic void eval(GateList l, longint unsigned t, output int idx,
                               output longint unsigned start);
    longint unsigned r;
    idx = 0;
    if (t < l.base) begin
      start = l.base;
      return;
    end
    r = (t - l.base) % longint'(l.cycle);
    start = t - r;
    for (int i = 0; i < l.n; i++) begin
      if (longint'(l.off[i]) <= r) idx = i;
    end
  endfunction

  function automatic bit sched_at(GateList l, longint unsigned t);
    int idx;
    longint unsigned cs;
    eval(l, t, idx, cs);
    return l.sched[idx];
  endfunction

  function automatic bit be_at(GateList l, longint unsigned t);
    int idx;
    longint unsigned cs;
    eval(l, t, idx, cs);
    return l.be[idx];
  endfunction

  // start of the first closed best-effort window after t
  function automatic longint unsigned close_after(GateList l, longint unsigned t);
    int idx;
    longint unsigned cs;
    longint unsigned stop;
    eval(l, t, idx, cs);
    for (int s = 0; s < l.n; s++) begin
      idx++;
      if (idx == l.n) begin
        idx = 0;
        cs += l.cycle;
      end
      if (s == 0) stop = cs + l.off[idx];
      // a close 65535 ns or more past the end of the current entry counts as none
      if (!l.be[idx]) return (cs + l.off[idx] - stop >= 65535) ? Never : cs + l.off[idx];
    end
    return Never;
  endfunction

  // a waiting list counts for queries from two cycles after its commit to two after its cancel
  function automatic bit counts(GateList l, int c);
    return (c >= l.ready + 2) && (l.cancel < 0 || c <= l.cancel + 2);
  endfunction

  function automatic longint unsigned next_close(int a, int b, longint unsigned t);
    longint unsigned close_a;
    longint unsigned h;
    h = (b >= 0) ? lists[b].base : 0;
    close_a = (a >= 0) ? close_after(lists[a], t) : Never;
    if (b < 0 || close_a < h) return close_a;
    if (!lists[b].be[0]) return h;
    return close_after(lists[b], h);
  endfunction

  function automatic int longest_window(GateList l);
    longint unsigned best = 0;
    bit any_closed = 1'b0;
    for (int i = 0; i < l.n; i++) any_closed |= !l.be[i];
    if (!any_closed) return 65535;
    for (int i = 0; i < l.n; i++) begin
      int prev = (i == 0) ? l.n - 1 : i - 1;
      if (l.be[i] && !l.be[prev]) begin
        longint unsigned run = 0;
        int k = i;
        while (l.be[k]) begin
          int nk = (k + 1 == l.n) ? 0 : k + 1;
          run += ((nk == 0) ? l.cycle : l.off[nk]) - l.off[k];
          k = nk;
        end
        if (run > best) best = run;
      end
    end
    return (best > 65535) ? 65535 : int'(best);
  endfunction

  function automatic longint unsigned wire_of(int len);
    longint unsigned bytes = longint'(len) + 64'd20;
    return bytes * 8;
  endfunction

  // guarded wire time W(L) + 32 ns
  function automatic longint unsigned guard_of(int len);
    return wire_of(len) + GuardNs;
  endfunction

  // Time the guard band counts a query of cycle c from: the latest of its gate time, the end of
  // the nominal busy time and the line-rate count seen from the gate time of cycle c - 2.
  function automatic longint unsigned reach_of(int c);
    longint unsigned r;
    longint unsigned line;
    r = gate_ns(c + 2);
    if (wire_at[c-1] > r) r = wire_at[c-1];
    line = gate_ns(c - 2) + LineFloor + line8_at[c-1] * 4097 / 32768;
    return (line > r) ? line : r;
  endfunction

  // list in force at each gate cycle, computed three cycles ahead of the checks
  always @(posedge clk) begin
    int x;
    x = cyc + 3;
    // a cancelled list is kept a few cycles for the guard checks of queries it still counted for
    if (pend_id >= 0 && lists[pend_id].cancel >= 0 && x > lists[pend_id].cancel + 8) pend_id = -1;
    if (gate_valid(
            x
        ) && (pend_id >= 0) && (x >= lists[pend_id].ready) && lists[pend_id].cancel < 0 && (gate_ns(
            x
        ) >= lists[pend_id].base)) begin
      act_id  = pend_id;
      pend_id = -1;
      handovers++;
    end
    list_at[x] = act_id;
    pend_at[x] = pend_id;
    if (gate_valid(x) && gate_valid(x - 1) && act_id >= 0 && list_at[x-1] == act_id) begin
      int idx_now;
      int idx_before;
      longint unsigned start_now;
      longint unsigned start_before;
      eval(lists[act_id], gate_ns(x), idx_now, start_now);
      eval(lists[act_id], gate_ns(x - 1), idx_before, start_before);
      if (!gate_step(x) && start_now != start_before) schedule_cycles++;
    end
  end

  // register access
  int ready_cycle;
  int request_cycle;

  task automatic bus_access(bit write, int off, logic [31:0] data, output logic [31:0] rdata,
                            output bit err, input int at = -1);
    int start;
    if (at >= 0) begin
      while (cyc != at - 1) @(posedge clk);
    end else begin
      @(posedge clk);
    end
    start = cyc;
    request_cycle = cyc + 1;
    req <= '{valid: 1'b1, write: write, addr: 16'(16'h8000 + off), wdata: data};
    do begin
      @(posedge clk);
      if (cyc > start + 1000) $fatal(1, "no response to the access of 0x%0h", off);
    end while (!rsp.ready);
    err = rsp.error;
    rdata = rsp.rdata;
    ready_cycle = cyc;
    req <= '0;
  endtask

  task automatic wr(int off, logic [31:0] data, bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    bus_access(1'b1, off, data, rdata, err);
    if (err != expect_err) $fatal(1, "write 0x%0h error %0d, expected %0d", off, err, expect_err);
  endtask

  task automatic rd(int off, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    bus_access(1'b0, off, 0, data, err);
    if (err != expect_err) $fatal(1, "read 0x%0h error %0d, expected %0d", off, err, expect_err);
  endtask

  task automatic load_list(GateList l, int length_field = -1);
    for (int i = 0; i < l.n && i < 64; i++) begin
      wr(4 * i, {l.be[i], l.sched[i], 30'(l.off[i])});
    end
    wr(OffBaseLo, l.base[31:0]);
    wr(OffBaseHi, l.base[63:32]);
    wr(OffCycle, l.cycle[31:0]);
    wr(OffLength, (length_field >= 0) ? length_field : l.n);
  endtask

  // largest time input of cycles r - 66 to r - 2 for a response in cycle r
  function automatic longint unsigned recent_ns(int r);
    longint unsigned m = 0;
    for (int y = r - 66; y <= r - 2; y++) begin
      if (y >= first && in_ns(y) > m) m = in_ns(y);
    end
    return m;
  endfunction

  // expected refusal bits: base, short, order, cycle, length from bit 4 up
  function automatic logic [4:0] refusal(GateList l, int length_field, longint unsigned in_time);
    logic [4:0] why = '0;
    why[0] = (in_time + BaseMargin < in_time) || (l.base < in_time + BaseMargin);
    if (length_field < 1 || length_field > 64) why[4] = 1'b1;
    if (l.cycle < longint'(MinEntry) || l.cycle > 64'd1073741824) why[3] = 1'b1;
    if (why[4] || why[3]) return why;
    if (l.off[0] != 0) why[2] = 1'b1;
    for (int i = 0; i < length_field; i++) begin
      longint d = ((i + 1 == length_field) ? longint'(l.cycle) : longint'(l.off[i+1])) -
                  longint'(l.off[i]);
      if (d <= 0) why[2] = 1'b1;
      else if (d < longint'(MinEntry)) why[1] = 1'b1;
    end
    return why;
  endfunction

  int commits_in_flight = 0;
  int commit_ready;

  task automatic commit(GateList l, bit enable, int length_field = -1, bit expect_pending = 1'b1,
                        int at = -1);
    logic [31:0] st;
    logic [31:0] rdata;
    logic [4:0] why;
    bit err;
    int len = (length_field >= 0) ? length_field : l.n;
    bus_access(1'b1, OffControl, CtlCommit | 32'(enable), rdata, err, at);
    if (err) $fatal(1, "commit returned PSLVERR");
    commit_ready = ready_cycle;
    why = refusal(l, len, recent_ns(ready_cycle));
    // the response comes a fixed time after the request, steps in flight or not
    if (ready_cycle != request_cycle + ((len < 1 || len > 64 || l.cycle < longint'(MinEntry) ||
                                         l.cycle > 64'd1073741824) ? 3 : 2 * len + 5)) begin
      $fatal(1, "commit of length %0d requested in cycle %0d answered in cycle %0d", len,
             request_cycle, ready_cycle);
    end
    for (int y = ready_cycle - 66; y <= ready_cycle - 2; y++) begin
      if (is_step(y)) begin
        commits_in_flight++;
        break;
      end
    end
    if (why == '0) begin
      l.ready = ready_cycle;
      lists.push_back(l);
      pend_id = lists.size() - 1;
    end
    rd(OffStatus, st);
    if (st[8:4] != why) $fatal(1, "refusal bits %b, expected %b", st[8:4], why);
    if (st[3] != (why != '0)) $fatal(1, "refused flag %b", st[3]);
    if (st[2] != (why == '0)) $fatal(1, "pending flag %b", st[2]);
    if ((why == '0) != expect_pending) $fatal(1, "commit outcome not as planned");
  endtask

  // cancel of a waiting list, refused once the time input has reached its base
  int cancels_taken = 0;
  int cancels_refused = 0;

  task automatic cancel(bit expect_err, int at = -1);
    logic [31:0] rdata;
    bit err;
    bit exp_err;
    int x;
    int p;
    bus_access(1'b1, OffControl, CtlCancel | 32'(en_model), rdata, err, at);
    x = ready_cycle - 1;
    p = pend_at[x];
    exp_err = 1'b0;
    if (p >= 0) begin
      for (int y = lists[p].ready - 1; y <= x - 1; y++) exp_err |= in_ns(y) >= lists[p].base;
    end
    if (err != exp_err) $fatal(1, "cancel in cycle %0d error %0d, expected %0d", x, err, exp_err);
    if (err != expect_err) $fatal(1, "cancel in cycle %0d not as planned", x);
    if (p >= 0 && !err) begin
      lists[p].cancel = x;
      cancels_taken++;
    end
    cancels_refused += int'(err);
  endtask

  // steps of the time input
  task automatic schedule_step(longint unsigned target, int at);
    if (at < cyc + 2 || at < last_step + Delay) $fatal(1, "step at cycle %0d cannot be placed", at);
    step_to   = {target, 8'($urandom)};
    step_at   = at;
    step_req  = 1'b1;
    last_step = at;
    steps_done++;
  endtask

  task automatic step_to_ns(longint unsigned target, int spacing = Delay + 8);
    while (cyc < last_step + spacing) @(posedge clk);
    @(posedge clk);
    step_to   = {target, 8'($urandom)};
    step_at   = cyc + 2;
    step_req  = 1'b1;
    last_step = step_at;
    steps_done++;
    while (step_req) @(posedge clk);
  endtask

  // time input of a future cycle while the advance is locked
  function automatic longint unsigned predict_ns(int c);
    logic [71:0] v;
    int span;
    span = adv_lock * (c - cyc);
    v = hist[cyc] + 72'(span);
    return v[71:8];
  endfunction

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic longint unsigned rnd(longint unsigned m);
    return longint'($urandom) % m;
  endfunction

  function automatic longint unsigned now_ns();
    return in_ns(cyc);
  endfunction

  // first gate cycle whose gate time reaches h
  function automatic int reach_cycle(longint unsigned h);
    for (int c = cyc - Delay; c <= cyc; c++) begin
      if (c >= first && in_ns(c) >= h) return c + Delay;
    end
    return -1;
  endfunction

  // checks every cycle
  gate_query_t query_prev;
  int checks_gate = 0;
  int checks_fits = 0;
  int fits_seen = 0;
  int never_seen = 0;
  int frames_started = 0;
  int tx_hold = 0;
  int trim_at = -1;
  int trim_unused = 0;
  int trims_sent = 0;
  bit traffic = 1'b1;
  int focus_len = 0;
  int first_fits = 0;
  int resolve_worst = 0;
  int line_decides = 0;

  // Frames on the wire at line rate, in thousandths of a cycle: a frame taken in cycle y starts at
  // 1000 y or at the end of the frame before it and lasts 64 W(L).
  typedef struct {
    longint stop;
    longint unsigned close;
    int start;
    int len;
  } on_wire_t;
  longint wire_free = 0;
  bit rate_check = 1'b0;
  on_wire_t on_wire[$];
  int wire_checked = 0;
  int wire_phase = 0;
  longint wire_worst = 0;

  // rate scenario: queries sized to the limit, with an idle wire, behind a frame about to end or
  // behind any number of frames
  bit rate_mode = 1'b0;
  int rate_blank = 0;
  int rate_late = -1;
  int rate_len = 0;
  bit at_limit[MaxCycles];
  bit chained[MaxCycles];
  int policy_of[MaxCycles];
  int limit_single = 0;
  int limit_chained = 0;
  int limit_late = 0;

  function automatic gate_query_t rate_query_for(int c);
    gate_query_t q;
    longint unsigned t;
    longint unsigned close;
    longint unsigned reach;
    int policy;
    int lmax;
    bit busy;
    q = '0;
    at_limit[c] = 1'b0;
    chained[c] = 1'b0;
    t = gate_ns(c + 2);
    if (act_id < 0 || pend_id >= 0 || !be_at(lists[act_id], t)) return q;
    policy = int'(((t - lists[act_id].base) / lists[act_id].cycle) % 3);
    policy_of[c] = policy;
    busy = (wire_at[c-1] > t) || (line8_at[c-1] != 0);
    if (policy == 0 && busy) return q;
    if (policy == 1 && line8_at[c-1] > 8 * 200) return q;
    close = next_close(act_id, -1, t);
    reach = reach_of(c);
    lmax  = 1522;
    if (close != Never) begin
      while (lmax >= 64 && reach + guard_of(lmax) > close) lmax--;
    end
    if (lmax < 64) return q;
    at_limit[c] = lmax < 1522;
    chained[c] = busy;
    q = '{valid: 1'b1, len_bytes: 11'((lmax < 1522) ? lmax : 64 + int'($urandom % 1459))};
    return q;
  endfunction

  always @(posedge clk) begin
    int k;
    bit exp_sched;
    bit exp_be;
    k = cyc;
    if (rst_n && (k > first + 1)) begin
      // gate states against the time input Delay cycles earlier
      exp_sched = 1'b1;
      exp_be = 1'b1;
      if (en_model && gate_valid(k) && list_at[k] >= 0) begin
        exp_sched = sched_at(lists[list_at[k]], gate_ns(k));
        exp_be = be_at(lists[list_at[k]], gate_ns(k));
      end
      if (status.sched_open !== exp_sched || status.be_open !== exp_be) begin
        $fatal(1, "cycle %0d gate time %0d: sched %b be %b, expected %b %b", k, gate_ns(k),
               status.sched_open, status.be_open, exp_sched, exp_be);
      end
      checks_gate++;

      // guard band for the query of the previous cycle
      if (k > first + Delay + 8) begin
        bit exp_fits;
        bit exp_never;
        int x;
        longint unsigned guard_len;
        bit blank;
        x = k + 1;
        guard_len = guard_of(int'(query_prev.len_bytes));
        blank = gate_step(k - 2) || gate_step(k - 1) || gate_step(k) || gate_step(k + 1);
        exp_never = 1'b0;
        if (!query_prev.valid) begin
          exp_fits = 1'b0;
        end else if (!en_model) begin
          exp_fits = 1'b1;
        end else begin
          bit open_now;
          int counted;
          longint unsigned t;
          longint unsigned start;
          longint unsigned close;
          t = gate_ns(x);
          open_now = (list_at[x] < 0) || be_at(lists[list_at[x]], t);
          counted = (pend_at[x] >= 0 && counts(lists[pend_at[x]], k - 1)) ? pend_at[x] : -1;
          close = next_close(list_at[x], counted, t);
          start = reach_of(k - 1);
          exp_fits = open_now && !blank && ((close == Never) || (start + guard_len <= close));
          if (exp_fits && close != Never && start > t && start > wire_at[k-2]) line_decides++;
          // a frame that is not refused fits from the first cycle of the longest window
          if (open_now && !blank && list_at[x] >= 0 && list_at[x-1] == list_at[x] &&
              counted < 0 && !be_at(
                  lists[list_at[x]], gate_ns(x - 1)
              ) && wire_at[k-2] <= t && line8_at[k-2] == 0 &&
                  !(guard_len + FitMargin > longint'(longest_window(
                  lists[list_at[x]]
              )))) begin
            int idx;
            longint unsigned cs;
            eval(lists[list_at[x]], t, idx, cs);
            if (close_after(
                    lists[list_at[x]], t
                ) - (cs + lists[list_at[x]].off[idx]) == longint'(longest_window(
                    lists[list_at[x]]
                ))) begin
              if (!exp_fits) $fatal(1, "cycle %0d: longest window does not take the frame", k);
              if (int'(query_prev.len_bytes) == focus_len) first_fits++;
            end
          end
          exp_never = (list_at[x] >= 0) &&
              (guard_len + FitMargin > longint'(longest_window(lists[list_at[x]])));
        end
        if (status.be_fits !== exp_fits || status.be_never_fits !== exp_never) begin
          $fatal(1, "cycle %0d len %0d: fits %b never %b, expected %b %b", k, query_prev.len_bytes,
                 status.be_fits, status.be_never_fits, exp_fits, exp_never);
        end
        checks_fits++;
        fits_seen += int'(status.be_fits && en_model);
        never_seen += int'(status.be_never_fits);
      end
    end

    // enable as seen by the status of the next cycle
    if (rsp.ready && !rsp.error && req.write && (int'(req.addr) == 'h8000 + OffControl)) begin
      en_model = req.wdata[0];
    end

    // line-rate count of the wire
    line8_at[k+1] = line8_at[k];
    if (tx.trim) begin
      line8_at[k+1] = (line8_at[k+1] > 64 * longint'(tx.trim_bytes)) ?
          line8_at[k+1] - 64 * longint'(tx.trim_bytes) : 0;
    end
    line8_at[k+1] += tx.valid ? 64 * (longint'(tx.len_bytes) + 20) : 0;
    line8_at[k+1] = (line8_at[k+1] > 125) ? line8_at[k+1] - 125 : 0;

    // Frames on the wire in gate time through the advances actually applied. The end of a frame
    // is checked once the time input of its last cycle is known.
    if (tx.valid) begin
      longint from;
      from = (wire_free > longint'(k) * 1000) ? wire_free : longint'(k) * 1000;
      wire_free = from + 64 * longint'(wire_of(int'(tx.len_bytes)));
      if (rate_check && tx.cls == ClassBestEffort && en_model && list_at[k] >= 0) begin
        longint unsigned close;
        close = next_close(list_at[k], -1, gate_ns(k));
        if (close != Never) begin
          on_wire.push_back('{stop: wire_free, close: close, start: k, len: int'(tx.len_bytes)
                            });
        end
      end
    end
    while (on_wire.size() > 0 && on_wire[0].stop / 1000 - Delay + 1 <= k) begin
      on_wire_t frame;
      int last;
      longint part;
      longint over;
      logic [71:0] time_last;
      logic [71:0] time_next;
      frame = on_wire.pop_front();
      last  = int'(frame.stop / 1000);
      part  = frame.stop % 1000;
      for (int y = frame.start; y <= last + 1; y++) begin
        if (gate_step(y))
          $fatal(1, "step while the frame of cycle %0d is on the wire", frame.start);
      end
      // gate time at the end less the close, in 1/256000 ns
      time_last = hist[last-Delay];
      time_next = hist[last-Delay+1];
      over = longint'(time_last - {frame.close, 8'h0}) * 1000 + part * longint'(time_next - time_last);
      if (over > 0) begin
        $fatal(1, "frame of %0d bytes taken in cycle %0d ends %0.3f ns after the close at %0d",
               frame.len, frame.start, real'(over) / 256000.0, frame.close);
      end
      if (wire_phase == 0 || -over < wire_worst) wire_worst = -over;
      wire_phase++;
      wire_checked++;
    end

    // wire model
    if (gate_valid(k)) begin
      longint unsigned w;
      w = wire_at[k];
      if (tx.trim && gate_valid(k - 1)) begin
        w = (w > gate_ns(k - 1) + 8 * longint'(tx.trim_bytes)) ? w - 8 * longint'(tx.trim_bytes) :
            gate_ns(k - 1);
      end
      if (gate_step(k) && gate_valid(k - 1)) begin
        w = gate_ns(k) + ((w > gate_ns(k - 1)) ? w - gate_ns(k - 1) : 0);
      end
      if (tx.valid) begin
        longint unsigned start;
        start = (w > gate_ns(k)) ? w : gate_ns(k);
        // a best-effort frame started on be_fits must leave the wire before the gate closes
        if (tx.cls == ClassBestEffort && en_model) begin
          longint unsigned close;
          int counted;
          counted = (pend_at[k] >= 0 && counts(lists[pend_at[k]], k - 2)) ? pend_at[k] : -1;
          if (list_at[k] >= 0 && !be_at(lists[list_at[k]], start)) begin
            $fatal(1, "cycle %0d frame starts in a closed window", k);
          end
          close = next_close(list_at[k], counted, start);
          if (close != Never && start + wire_of(int'(tx.len_bytes)) > close) begin
            $fatal(1, "cycle %0d frame of %0d bytes overlaps the close at %0d", k, tx.len_bytes,
                   close);
          end
          frames_started++;
        end
        w = start + wire_of(int'(tx.len_bytes));
      end
      // F is held to the line-rate count
      if (w > gate_ns(k) + LineFloor + line8_at[k+1] / 8) begin
        w = gate_ns(k) + LineFloor + line8_at[k+1] / 8;
      end
      wire_at[k+1] = w;
    end else begin
      wire_at[k+1] = 0;
    end

    // egress model: query every cycle, start a frame the cycle after be_fits
    tx <= '0;
    if (tx_hold > 0) tx_hold--;
    if (trim_at == k + 1 && trim_unused > 0) begin
      tx <= '{valid: 1'b0, cls: ClassScheduled, len_bytes: '0, trim: 1'b1,
              trim_bytes: 11'(trim_unused)};
      trims_sent++;
    end
    if (rate_mode) begin
      gate_query_t next_query;
      next_query = '0;
      if (rate_late == k + 1) begin
        tx <= '{valid: 1'b1, cls: ClassBestEffort, len_bytes: 11'(rate_len), trim: 1'b0, trim_bytes: '0};
        rate_late  = -1;
        rate_blank = 2;
      end else if (rate_late < 0 && rate_blank > 0) begin
        rate_blank--;
      end else if (rate_late < 0 && status.be_fits && query_prev.valid) begin
        // A line-rate MAC takes the first beat when the wire is free or within the cycle after,
        // the others in cycle c + 2, or a cycle late when the wire becomes free within it.
        int take;
        rate_len = int'(query_prev.len_bytes);
        take = k + 1;
        if (policy_of[k-1] == 1) begin
          if (wire_free / 1000 + longint'($urandom % 2) > longint'(take)) begin
            take = int'(wire_free / 1000) + int'($urandom % 2);
          end
        end else if (wire_free > longint'(k + 1) * 1000 && wire_free <= longint'(k + 2) * 1000 &&
                     $urandom % 2 == 0) begin
          take = k + 2;
        end
        if (take > k + 1) begin
          rate_late = take;
          limit_late += int'(at_limit[k-1]);
        end else begin
          tx <= '{valid: 1'b1, cls: ClassBestEffort, len_bytes: query_prev.len_bytes, trim: 1'b0, trim_bytes: '0};
          rate_blank = 2;
        end
        if (at_limit[k-1] && chained[k-1]) limit_chained++;
        if (at_limit[k-1] && !chained[k-1]) limit_single++;
      end else if (rate_late < 0) begin
        next_query = rate_query_for(k + 1);
      end
      query_prev = query;
      query <= next_query;
    end else begin
      if (traffic && status.be_fits && query_prev.valid && tx_hold == 0 && ($urandom % 4 == 0)) begin
        tx <= '{valid: 1'b1, cls: ClassBestEffort, len_bytes: query_prev.len_bytes, trim: 1'b0, trim_bytes: '0};
        tx_hold = int'(wire_of(int'(query_prev.len_bytes)) / 16) + 2;
      end else if (traffic && status.sched_open && tx_hold == 0 && ($urandom % 400 == 0)) begin
        int sent;
        sent = 64 + int'($urandom % 200);
        trim_unused = 4 * int'($urandom % 100);
        tx <= '{valid: 1'b1, cls: ClassScheduled, len_bytes: 11'(sent + trim_unused), trim: 1'b0,
                trim_bytes: '0};
        // the last beat of a line-rate frame hands back the unused reserved bytes
        trim_at = k + 2 + 2 * ((sent + 3) / 4);
        tx_hold = trim_at - k + 2;
      end
      query_prev = query;
      if (focus_len > 0) begin
        query <= '{valid: 1'b1, len_bytes: 11'(focus_len - 1 + int'($urandom % 3))};
      end else begin
        query <= '{
            valid: ($urandom % 10 != 0),
            len_bytes: 11'(($urandom % 8 == 0) ? $urandom % 2048 : 64 + $urandom % 1459)
        };
      end
    end
  end

  // resolver result against the cycle the executor takes it, 59 cycles after the step
  int resolve_step = -1;

  always @(posedge clk) begin
    if (rst_n && cyc > first && is_step(cyc)) resolve_step = cyc;
    if (resolve_step >= 0 && cyc > resolve_step + 2 && u_gate.u_resolve.done) begin
      if (cyc - resolve_step > resolve_worst) resolve_worst = cyc - resolve_step;
      if (cyc - resolve_step > Delay - 6) begin
        $fatal(1, "step of cycle %0d resolved in cycle %0d", resolve_step, cyc);
      end
      resolve_step = -1;
    end
  end

  // list builders
  function automatic GateList make_list(longint unsigned base, longint unsigned cycle,
                                        longint unsigned offs[$], bit sched[$], bit be[$]);
    GateList l = new();
    l.base = base;
    l.cycle = cycle;
    l.n = offs.size();
    for (int i = 0; i < l.n && i < 64; i++) begin
      l.off[i] = offs[i];
      l.sched[i] = sched[i];
      l.be[i] = be[i];
    end
    return l;
  endfunction

  // commit whose base lies a given distance after the largest recent time input, the advance locked
  task automatic commit_margin(GateList l, longint unsigned margin, bit expect_pending);
    int at;
    longint unsigned m;
    load_list(l);
    at = cyc + 30;
    m = predict_ns(at + 2 * l.n + 3);
    l.base = m + margin;
    wr(OffBaseLo, l.base[31:0]);
    wr(OffBaseHi, l.base[63:32]);
    commit(l, 1'b1, -1, expect_pending, at);
    if (recent_ns(commit_ready) != m) $fatal(1, "time prediction missed");
  endtask

  function automatic GateList copy_list(GateList l);
    GateList n = new();
    n.base = l.base;
    n.cycle = l.cycle;
    n.n = l.n;
    n.off = l.off;
    n.sched = l.sched;
    n.be = l.be;
    return n;
  endfunction

  // two entries, the best-effort window of the given length ending the cycle
  function automatic GateList window_list(longint unsigned base, longint unsigned cycle,
                                          longint unsigned window);
    return make_list(base, cycle, '{0, cycle - window}, '{1, 0}, '{0, 1});
  endfunction

  // handover in a cycle that also meets an event of the active list, the advance locked
  int directed = 0;

  task automatic handover_near_event(int lock, longint unsigned late, longint unsigned lead,
                                     longint unsigned target = 0);
    GateList o;
    GateList n;
    int h;
    int hc;
    int span;
    int travel;
    longint unsigned tg;
    longint unsigned hand;
    longint unsigned ev;
    span = lock / 256;
    adv_lock = lock;
    if (target != 0) begin
      travel = span * (4500 - Delay);
      step_to_ns(target - 64'(travel));
      h = last_step + 4500;
      run(Delay + 4);
    end else begin
      run(2);
      h = cyc + 4500;
    end
    tg = predict_ns(h - Delay);
    hand = tg - late;
    ev = hand - lead;

    // the active list closes both gates at ev
    o = make_list(0, 4_000, '{0, 2_000}, '{1, 0}, '{1, 0});
    o.base = ev - 2_000 - ((ev - 2_000 - now_ns() - 30_000) / 4_000) * 4_000;
    load_list(o);
    commit(o, 1'b1);
    while (reach_cycle(o.base) < 0) @(posedge clk);
    hc = reach_cycle(o.base);
    while (cyc <= hc + 2) @(posedge clk);

    // the new list opens both gates at its base
    n = make_list(hand, 4_000, '{0, 2_000}, '{1, 0}, '{1, 0});
    load_list(n);
    commit(n, 1'b1);
    while (cyc <= h + 4) @(posedge clk);
    if (!(gate_ns(h - 1) < hand && gate_ns(h) >= hand && gate_ns(h) == tg)) begin
      $fatal(1, "handover time %0d missed cycle %0d", hand, h);
    end
    if (list_at[h-1] != lists.size() - 2 || list_at[h] != lists.size() - 1) begin
      $fatal(1, "new list not in force from cycle %0d", h);
    end
    $display("handover at %0d in cycle %0d, event of the active list at %0d, gate times %0d %0d",
             hand, h, ev, gate_ns(h - 1), gate_ns(h));
    directed++;
    adv_lock = -1;
  endtask

  // A rate of the time input held over a number of 20 us cycles of the active list. Every
  // best-effort frame must leave the wire in gate time before the close.
  task automatic rate_phase(string name, longint num, longint den, int windows, bit fast);
    int singles;
    int chains;
    int lates;
    int decides;
    singles = limit_single;
    chains = limit_chained;
    lates = limit_late;
    decides = line_decides;
    rate_acc = 0;
    rate_num = num;
    rate_den = den;
    run(200);
    wire_phase = 0;
    rate_late  = -1;
    rate_blank = 0;
    rate_check = 1'b1;
    rate_mode  = 1'b1;
    run(windows * 1280);
    rate_mode  = 1'b0;
    rate_check = 1'b0;
    run(2000);
    singles = limit_single - singles;
    chains  = limit_chained - chains;
    lates   = limit_late - lates;
    decides = line_decides - decides;
    $display("rate %s: %0d frames checked on the wire, closest end %0.3f ns before the close",
             name, wire_phase, real'(wire_worst) / 256000.0);
    $display("rate %s: at the limit %0d on an idle wire, %0d chained, %0d taken a cycle late",
             name, singles, chains, lates);
    if (wire_phase == 0 || singles == 0 || chains == 0 || lates == 0) begin
      $fatal(1, "rate %s did not reach the limit in every case", name);
    end
    if (fast && decides == 0) $fatal(1, "rate %s: the line-rate count never decided a fit", name);
  endtask

  // scenario
  initial begin
    GateList a, b, c, d, bad;
    GateList w[3];
    logic [31:0] value;
    int hc;
    int unsigned pick;
    longint unsigned h;

    for (int i = 0; i < MaxCycles; i++) begin
      list_at[i] = -1;
      pend_at[i] = -1;
    end
    req = '0;
    query = '0;
    query_prev = '0;
    tx = '0;
    repeat (4) @(posedge clk);
    first = cyc + 1;
    last_step = first;
    rst_n <= 1'b1;
    run(Delay + 20);

    // refused lists
    bad = make_list(now_ns() + 200_000, 5000, '{0, 3000, 3000}, '{1, 0, 1}, '{0, 1, 0});
    load_list(bad);
    commit(bad, 1'b0, -1, 1'b0);
    bad = make_list(now_ns() + 200_000, 5000, '{5, 3000}, '{1, 0}, '{0, 1});
    load_list(bad);
    commit(bad, 1'b0, -1, 1'b0);
    bad = make_list(now_ns() + 200_000, 5000, '{0, 3000, 3500}, '{1, 0, 1}, '{0, 1, 0});
    load_list(bad);
    commit(bad, 1'b0, -1, 1'b0);
    bad = make_list(now_ns() + 200_000, 5000, '{0, 6000}, '{1, 0}, '{0, 1});
    load_list(bad);
    commit(bad, 1'b0, -1, 1'b0);
    bad = make_list(now_ns() + 200_000, 4400, '{0, 3000, 3500}, '{1, 0, 1}, '{0, 1, 0});
    load_list(bad);
    commit(bad, 1'b0, -1, 1'b0);
    bad = make_list(now_ns() + 200_000, 999, '{0}, '{1}, '{1});
    load_list(bad);
    commit(bad, 1'b0, -1, 1'b0);
    bad = make_list(now_ns() + 200_000, 5000, '{0, 3000}, '{1, 0}, '{0, 1});
    load_list(bad, 0);
    commit(bad, 1'b0, 0, 1'b0);
    load_list(bad, 65);
    commit(bad, 1'b0, 65, 1'b0);
    bad = make_list(now_ns() - 10, 5000, '{0, 3000}, '{1, 0}, '{0, 1});
    load_list(bad);
    commit(bad, 1'b0, -1, 1'b0);
    rd(OffStatus, value);
    if (value[0] || value[2]) $fatal(1, "a refused list became active or pending");
    $display("refusals checked");

    // list A, then the write lock while it waits
    a = make_list(
        now_ns() + 40_000,
        40_000,
        '{0, 2000, 6000, 20000, 23000, 36000},
        '{1, 0, 0, 1, 0, 1},
        '{0, 1, 1, 0, 1, 1}
    );
    load_list(a);
    commit(a, 1'b1);
    wr(OffBaseLo, 32'h1234, 1'b1);
    wr(OffControl, 32'h3, 1'b1);
    rd(0, value, 1'b1);
    while (reach_cycle(a.base) < 0) @(posedge clk);
    hc = reach_cycle(a.base);
    begin
      bit err;
      bus_access(1'b1, OffBaseLo, 32'h5555, value, err, hc - 1);
      if (!err) $fatal(1, "write one cycle before the handover was accepted");
    end
    run(10);
    rd(OffStatus, value);
    if (value[2:0] != 3'b011) $fatal(1, "list A not active after its handover: %b", value[2:0]);
    rd(OffActWindow, value);
    if (value != longest_window(a)) $fatal(1, "window %0d, expected %0d", value, longest_window(a));
    // shadow read back
    wr(4 * 7, 32'hC000_2710);
    rd(4 * 7, value);
    if (value != 32'hC000_2710) $fatal(1, "shadow entry read back %h", value);
    wr(OffStatus, 32'h0, 1'b1);
    rd('h12C, value, 1'b1);
    wr('h3FC, 32'h0, 1'b1);
    $display("list A active at cycle %0d", hc);

    // steps across events and cycle boundaries of A
    run(3000);
    step_to_ns(now_ns() - 5_000);
    run(400);
    step_to_ns(now_ns() + 3 * 40_000 + 17_000);
    run(400);
    begin
      int idx;
      longint unsigned cs;
      eval(a, now_ns(), idx, cs);
      step_to_ns(cs - 300);
      run(300);
      eval(a, now_ns(), idx, cs);
      step_to_ns(cs + 40_000 + 20_000 - 1);
      run(300);
      eval(a, now_ns(), idx, cs);
      step_to_ns(cs + 40_000 + 23_000);
      run(300);
      step_to_ns(now_ns() - 40_000 * 7 - 2_000);
    end
    run(Delay);
    step_to_ns(now_ns() + 100);
    run(Delay - 2);
    step_to_ns(now_ns() + 64'd1_000_000_012_345);
    run(500);
    adv_force = StepHigh;
    run(200);
    adv_force = StepLow;
    run(200);
    adv_force = StepHigh + 1;
    run(200);
    adv_force = 0;
    run(200);
    last_step = cyc;
    step_to_ns(64'h0000_0100_0000_0000 + 12_345);
    run(2000);
    $display("steps on list A done");

    // list B waits with its first window closed, steps before and across its handover
    h = now_ns() + 300_000;
    b = make_list(h, 13_000, '{0, 1500, 8000, 11000}, '{1, 0, 1, 0}, '{0, 1, 1, 0});
    load_list(b);
    step_to_ns(now_ns() + 1_000);
    commit(b, 1'b1);
    if (ready_cycle > last_step + 66) $fatal(1, "the commit did not meet a step in flight");
    run(1500);
    step_to_ns(now_ns() - 50_000);
    run(2000);
    step_to_ns(h - 20_000);
    run(1000);
    step_to_ns(h);
    run(200);
    rd(OffStatus, value);
    if (value[2:0] != 3'b001) $fatal(1, "list B not active after the forward step: %b", value);
    step_to_ns(h - 20_000);
    run(3000);
    step_to_ns(h + 13_000 * 3 + 7_999);
    run(2000);
    $display("list B active, handover by step");

    // list C waits with its first window open and takes over at its base
    c = make_list(now_ns() + 150_000, 7_000, '{0, 4000, 5000}, '{0, 1, 0}, '{1, 0, 1});
    load_list(c);
    commit(c, 1'b1);
    run(300);
    step_to_ns(now_ns() - 30_000);
    while (reach_cycle(c.base) < 0) @(posedge clk);
    hc = reach_cycle(c.base);
    step_to_ns(c.base - 30_000);
    if (cyc >= hc - 2) $fatal(1, "step after the handover reached the gate");
    begin
      bit err;
      bus_access(1'b1, OffBaseLo, 32'h0BAD_CAFE, value, err, hc);
      if (err) $fatal(1, "write in the handover cycle was refused");
    end
    rd(OffBaseLo, value);
    if (value != 32'h0BAD_CAFE) $fatal(1, "write in the handover cycle went elsewhere");
    rd(OffActBaseLo, value);
    if (value != c.base[31:0]) $fatal(1, "active base %h", value);
    $display("list C active at cycle %0d", hc);

    // gating off and on
    run(1000);
    wr(OffControl, 32'h0);
    run(2000);
    wr(OffControl, 32'h1);

    // a long run on C with a rate-corrected time base and steps both ways
    for (int i = 0; i < 260; i++) begin
      longint unsigned t;
      int idx;
      longint unsigned cs;
      run(1500 + int'($urandom % 2000));
      t = now_ns();
      eval(c, t, idx, cs);
      pick = $urandom % 6;
      unique case (pick)
        0: step_to_ns(t - 1 - rnd(20_000));
        1: step_to_ns(t + 1 + rnd(200_000));
        2: step_to_ns(cs + 7_000 * (1 + rnd(5)) + c.off[int'(rnd(3))]);
        3: step_to_ns(cs - 7_000 * (rnd(5)) + c.off[int'(rnd(3))] - 1);
        4: step_to_ns(cs - 7_000 * (1 + rnd(3)));
        default: step_to_ns(t + 64'd1_000_000_000 * (1 + rnd(4)) + rnd(7_000));
      endcase
    end
    $display("long run on list C done");

    // a full list of 64 entries, reached by a pending handover and stepped around
    begin
      longint unsigned offs[$];
      bit s[$];
      bit e[$];
      for (int i = 0; i < 64; i++) begin
        offs.push_back(i * 1100 + ((i > 0) ? rnd(80) : 0));
        s.push_back(1'($urandom));
        e.push_back(1'($urandom));
      end
      // the base falls on an event of list C
      d = make_list(
          c.base + ((now_ns() + 120_000 - c.base) / 7_000 + 1) * 7_000 + 4_000,
          64 * 1100 + 500,
          offs,
          s,
          e
      );
    end
    load_list(d);
    commit(d, 1'b1);
    while (reach_cycle(d.base) < 0) @(posedge clk);
    run(400);
    for (int i = 0; i < 80; i++) begin
      longint unsigned t;
      int idx;
      longint unsigned cs;
      run(1500 + int'($urandom % 1500));
      t = now_ns();
      eval(d, t, idx, cs);
      pick = $urandom % 4;
      unique case (pick)
        0: step_to_ns(t - 1 - rnd(100_000));
        1: step_to_ns(cs + d.cycle * (1 + rnd(9)) + d.off[int'(rnd(64))]);
        2: step_to_ns(cs + d.off[int'(rnd(64))] - 1);
        default: step_to_ns(t + rnd(300_000));
      endcase
    end
    run(3000);

    // far from the base of the 64-entry list, where the remainder takes every quotient bit
    for (int i = 0; i < 6; i++) begin
      run(1200 + int'($urandom % 800));
      step_to_ns(d.base + (64'h7FFF_FFFF_FFFF_0000 / d.cycle + rnd(1000
                 )) * d.cycle + d.off[int'(rnd(64))] - 64'(i % 2));
    end
    run(2000);
    $display("list D far from its base done");

    // a commit among steps exactly 64 cycles apart
    begin
      GateList g;
      int s0;
      g = make_list(now_ns() + 60_000, 9_000, '{0, 3000, 6500}, '{1, 0, 1}, '{1, 0, 1});
      load_list(g);
      s0 = cyc + 10;
      fork
        begin
          for (int i = 0; i < 160; i++) begin
            longint unsigned t;
            // the target counts from the input one step spacing before the step
            t = in_ns(cyc) + 1_000;
            schedule_step((i % 3 == 2) ? t - 2_500 : t + 300 + rnd(700), s0 + Delay * i);
            while (step_req) @(posedge clk);
          end
        end
      join_none
      run(100);
      commit(g, 1'b1);
      wait (cyc > s0 + Delay * 160 + 10);
      if (list_at[cyc] != lists.size() - 1) $fatal(1, "list did not take over among the steps");
    end
    $display("commit among steps 64 cycles apart done");

    // base margin, with the advance locked to 16 ns
    adv_lock = 4096;
    traffic  = 1'b0;
    run(200);
    wr(OffControl, CtlCancel | CtlEnable);
    wr(OffControl, CtlCommit | CtlCancel | CtlEnable, 1'b1);
    begin
      GateList m0;
      GateList m1;
      m0 = window_list(0, 20_000, 9_000);
      commit_margin(m0, BaseMargin - 1, 1'b0);
      m1 = window_list(0, 20_000, 9_000);
      commit_margin(m1, BaseMargin, 1'b1);
      cancel(1'b0);
      rd(OffStatus, value);
      if (value[2]) $fatal(1, "list still pending after its cancel");
      rd(0, value);
      if (value != {m1.be[0], m1.sched[0], 30'(m1.off[0])}) $fatal(1, "shadow entry %h", value);
      rd(OffBaseLo, value);
      if (value != m1.base[31:0]) $fatal(1, "shadow base %h after the cancel", value);
      wr(OffBaseLo, 32'h0);
    end

    // a backward step in flight raises the figure the base is held against
    for (int i = 0; i < 2; i++) begin
      GateList m2;
      int s1;
      int at;
      m2 = window_list(0, 20_000, 9_000);
      load_list(m2);
      while (cyc < last_step + Delay + 8) @(posedge clk);
      s1 = cyc + 4;
      schedule_step(now_ns() - 500_000, s1);
      while (cyc <= s1) @(posedge clk);
      // the response comes 65 (in flight) or 66 cycles after the step
      at = s1 + 65 + i - (2 * m2.n + 5);
      m2.base = predict_ns(at + 2 * m2.n + 3) + 30_000;
      wr(OffBaseLo, m2.base[31:0]);
      wr(OffBaseHi, m2.base[63:32]);
      commit(m2, 1'b1, -1, i == 1, at);
      if (i == 1) cancel(1'b0);
    end
    $display("base margin checked");

    // cancel against the cycle the time input reaches the base
    for (int i = 0; i < 2; i++) begin
      GateList q;
      int y;
      q = window_list(0, 20_000, 9_000);
      commit_margin(q, 40_000, 1'b1);
      y = cyc;
      while (predict_ns(y) < q.base) y++;
      cancel(i == 1, y + i);
      if (!(in_ns(y - 1) < q.base && in_ns(y) >= q.base)) $fatal(1, "time prediction missed");
      run(Delay + 100);
    end
    adv_lock = -1;
    traffic  = 1'b1;
    rd(OffActWindow, value);
    if (value != 9_000) $fatal(1, "window %0d after a refused cancel", value);

    // cancel in h - 1 and in h, then a step in flight, on lists with windows near the saturation
    begin
      w[0] = window_list(now_ns() + 60_000, 70_000, 65_534);
      load_list(w[0]);
      commit(w[0], 1'b1);
      while (reach_cycle(w[0].base) < 0) @(posedge clk);
      hc = reach_cycle(w[0].base);
      cancel(1'b1, hc - 1);
      run(10);
      rd(OffActWindow, value);
      if (value != longest_window(w[0])) $fatal(1, "window %0d", value);

      w[1] = window_list(now_ns() + 60_000, 70_000, 65_535);
      load_list(w[1]);
      commit(w[1], 1'b1);
      while (reach_cycle(w[1].base) < 0) @(posedge clk);
      hc = reach_cycle(w[1].base);
      cancel(1'b0, hc);
      rd(OffStatus, value);
      if (value[2] || !value[0]) $fatal(1, "status %b after a cancel in the handover cycle", value);
      rd(OffActWindow, value);
      if (value != longest_window(w[1])) $fatal(1, "window %0d", value);

      // the step onto the base is placed before the cancel is presented
      w[2] = window_list(now_ns() + 60_000, 70_000, 65_536);
      load_list(w[2]);
      commit(w[2], 1'b1);
      for (int i = 0; i < 2; i++) begin
        int s2;
        while (cyc < last_step + Delay + 8) @(posedge clk);
        s2 = cyc + 6;
        schedule_step(w[2].base + 5_000, s2);
        cancel(i == 1, s2 + i);
        run(Delay + 200);
        if (i == 0) begin
          w[2] = copy_list(w[2]);
          w[2].base = now_ns() + 60_000;
          wr(OffBaseLo, w[2].base[31:0]);
          wr(OffBaseHi, w[2].base[63:32]);
          commit(w[2], 1'b1);
        end
      end
      rd(OffActWindow, value);
      if (value != longest_window(w[2])) $fatal(1, "window %0d", value);
    end
    $display("cancel checked");

    // the longest window takes a frame of exactly its length less the margin
    begin
      GateList f;
      // the base falls 40 ns after an event of the active list, while the executor fetches
      f = window_list(0, 20_000, guard_of(1000) + FitMargin);
      f.base = w[2].base + ((now_ns() + 60_000 - w[2].base) / w[2].cycle + 1) * w[2].cycle +
          w[2].off[1] + 40;
      load_list(f);
      commit(f, 1'b1);
      while (reach_cycle(f.base + 2_000) < 0) @(posedge clk);
      traffic   = 1'b0;
      focus_len = 1000;
      run(25_000);
      focus_len = 0;
      traffic   = 1'b1;
      if (first_fits == 0) $fatal(1, "no frame tried at the opening of the longest window");
    end

    // a short cycle far from its base
    begin
      GateList e;
      e = make_list(now_ns() + 60_000, 2_000, '{0, 1000}, '{1, 0}, '{0, 1});
      load_list(e);
      commit(e, 1'b1);
      while (reach_cycle(e.base + 2_000) < 0) @(posedge clk);
      for (int i = 0; i < 8; i++) begin
        run(600);
        step_to_ns(e.base + ((64'hFFFF_FFFF_0000_0000 - e.base) / e.cycle - rnd(64'h1_0000_0000
                   )) * e.cycle + e.off[i%2] - longint'(i >= 4));
      end
      run(1000);
    end
    $display("short cycle far from its base done");

    // the handover wins over an event of the active list due in the same cycle
    handover_near_event(4096, 0, 1, 64'd5_000_007_969_636);
    handover_near_event(4096, 0, 7);
    handover_near_event(4096, 0, 15);
    handover_near_event(4096, 0, 0);
    handover_near_event(4096, 4, 7);
    handover_near_event(4096, 0, 16);
    handover_near_event(4096, 0, 23);
    handover_near_event(3840, 0, 7, 64'd5_000_007_969_635);
    handover_near_event(3840, 0, 15);
    $display("handovers next to events of the active list done");

    // time input fast and slow against the block clock, frames admitted at the limit
    begin
      GateList r;
      r = make_list(now_ns() + 60_000, 20_000, '{0, 14_000}, '{1, 0}, '{1, 0});
      load_list(r);
      commit(r, 1'b1);
      while (reach_cycle(r.base) < 0) @(posedge clk);
      traffic = 1'b0;
      run(3000);
      rate_phase("+200 ppm", 20_004, 5, 60, 1'b1);
      rate_phase("-200 ppm", 19_996, 5, 60, 1'b0);
      rate_phase("+244 ppm", 512_125, 128, 60, 1'b1);
      rate_den = 0;
      traffic  = 1'b1;
    end

    if (handovers != 12 + 2 * directed) begin
      $fatal(1, "%0d handovers, expected %0d", handovers, 12 + 2 * directed);
    end
    if (commits_in_flight < 2)
      $fatal(1, "only %0d commits met a step in flight", commits_in_flight);
    if (cancels_taken != 4 || cancels_refused != 3) begin
      $fatal(1, "cancels taken %0d refused %0d", cancels_taken, cancels_refused);
    end
    if (schedule_cycles < 1000) $fatal(1, "only %0d schedule cycles", schedule_cycles);
    if (trims_sent < 10) $fatal(1, "only %0d cut-through trims", trims_sent);
    if (fits_seen == 0 || never_seen == 0 || frames_started == 0) begin
      $fatal(1, "guard band not exercised: fits %0d never %0d frames %0d", fits_seen, never_seen,
             frames_started);
    end
    $display("cycles %0d, schedule cycles %0d, gate checks %0d, guard checks %0d", cyc,
             schedule_cycles, checks_gate, checks_fits);
    $display("steps %0d, best-effort frames %0d, fits %0d, never fits %0d, trims %0d", steps_done,
             frames_started, fits_seen, never_seen, trims_sent);
    $display("commits with a step in flight %0d, cancels %0d taken %0d refused", commits_in_flight,
             cancels_taken, cancels_refused);
    $display("openings of the longest window taking the frame %0d, resolver worst case %0d cycles",
             first_fits, resolve_worst);
    main_done = 1'b1;
    wait (slow_done);
    $display("PASS");
    $finish;
  end

endmodule
