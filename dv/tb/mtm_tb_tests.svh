  // common steps

  int start_ring_size = RingSizeFull;

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apb_access(input bit write, input int unsigned addr, input word_t wdata,
                            input keep_t strb, output word_t rdata, output bit slverr);
    mtm_apb_txn txn = new();
    txn.write = write;
    txn.addr = addr;
    txn.wdata = wdata;
    txn.strb = strb;
    env.apb.queue.push_back(txn);
    while (!txn.done) @(posedge clk);
    rdata = txn.rdata;
    slverr = txn.slverr;
  endtask

  task automatic reg_write(int unsigned addr, word_t data, keep_t strb = 4'hF);
    word_t rdata;
    bit slverr;
    apb_access(1'b1, addr, data, strb, rdata, slverr);
  endtask

  task automatic reg_read(int unsigned addr, output word_t data);
    bit slverr;
    apb_access(1'b0, addr, '0, '0, data, slverr);
  endtask

  task automatic set_stream(int stream, bit enable, int max_len);
    reg_write(RegStream + 4 * stream, {enable, 20'h0, 11'(max_len)});
  endtask

  function automatic int unsigned counter_addr(bit egress, int port, int index);
    return (egress ? RegEgrCounter : RegIngCounter) + RegPortStride * port + 4 * index;
  endfunction

  task automatic expect_counter(bit egress, int port, int index, int value);
    word_t data;
    reg_read(counter_addr(egress, port, index), data);
    if (data != word_t'(value))
      mtm_log::error($sformatf("%0s %0d counter %0s is %0d, expected %0d",
                               egress ? "egress" : "ingress", port,
                               egress ? egr_counter_name(index) : ing_counter_name(index), data,
                               value));
  endtask

  function automatic mtm_frame send(int src, portmap_t dest, bit cls, int stream, int length);
    mtm_frame frame = new(src, dest, cls, stream, length);
    env.ingress[src].queue.push_back(frame);
    return frame;
  endfunction

  function automatic portmap_t port_bit(int port);
    return portmap_t'(1) << port;
  endfunction

  function automatic int random_length(int low, int high);
    return $urandom_range(low, high);
  endfunction

  function automatic mtm_flow make_flow(bit cls, int stream, int dest_mode, portmap_t dest,
                                        int len_min, int len_max);
    mtm_flow flow = new(cls, stream, dest_mode, dest, len_min, len_max);
    return flow;
  endfunction

  function automatic mtm_expect find(mtm_frame frame);
    if (!env.model.by_id.exists(frame.id)) return null;
    return env.model.by_id[frame.id];
  endfunction

  task automatic wait_ingress_idle();
    while (!env.ingress_idle()) @(posedge clk);
  endtask

  task automatic wait_egress_busy(int port);
    while (!env.egress[port].busy) @(posedge clk);
  endtask

  task automatic stop_traffic();
    for (int p = 0; p < NumPorts; p++) if (env.traffic[p] != null) env.traffic[p].active = 0;
  endtask

  // wait until every expected frame is out or nothing has moved for a while
  task automatic drain(int quiet = 4000);
    bit busy;
    wait_ingress_idle();
    forever begin
      @(posedge clk);
      busy = 0;
      for (int p = 0; p < NumPorts; p++) busy |= env.egress[p].busy;
      if (!busy && env.model.pending == 0 && env.model.parked.size() == 0) break;
      if (env.now - env.last_activity > longint'(quiet)) begin
        for (int p = 0; p < NumPorts; p++)
          if (env.egress[p].busy) mtm_log::error(env.egress[p].describe());
        break;
      end
    end
    wait_cycles(64);
  endtask

  task automatic check_counters();
    int ing_read[NumPorts][IngCounters];
    int egr_read[NumPorts][EgrCounters];
    int underrun_frames[NumPorts];
    int underrun_open[NumPorts];
    word_t data;
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < IngCounters; i++) begin
        reg_read(counter_addr(1'b0, p, i), data);
        ing_read[p][i] = int'(data);
      end
      for (int i = 0; i < EgrCounters; i++) begin
        reg_read(counter_addr(1'b1, p, i), data);
        egr_read[p][i] = int'(data);
      end
      underrun_frames[p] = env.egress[p].underrun_frames;
      underrun_open[p] = int'(env.egress[p].current != null && env.egress[p].current.late_beats > 0);
    end
    env.model.final_check(ing_read, egr_read, underrun_frames, underrun_open);
  endtask

  // counters are cleared only while nothing moves
  task automatic clear_counters();
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < IngCounters; i++) reg_write(counter_addr(1'b0, p, i), $urandom);
      for (int i = 0; i < EgrCounters; i++) reg_write(counter_addr(1'b1, p, i), $urandom);
      env.egress[p].clear_totals();
    end
    env.model.clear_accounting();
  endtask

  task automatic reset_dut(int hold);
    #1 rst_ni = 1'b0;
    wait_cycles(hold);
    rst_ni <= 1'b1;
    while (env.in_reset) @(posedge clk);
  endtask

  // the first frame after reset is discarded on every port
  task automatic flush_ingress();
    for (int p = 0; p < NumPorts; p++) void'(send(p, '0, 1'b0, 0, MinFrameBytes));
    wait_ingress_idle();
    wait_cycles(16);
  endtask

  function automatic int unsigned delivered_count();
    int unsigned count = 0;
    foreach (env.model.all[i]) count += env.model.all[i].delivered;
    return count;
  endfunction

  function automatic int ing_total(int index);
    int total = 0;
    for (int p = 0; p < NumPorts; p++) total += env.model.ing_last[p][index];
    return total;
  endfunction

  function automatic int egr_total(int index);
    int total = 0;
    for (int p = 0; p < NumPorts; p++) total += env.model.egr_last[p][index];
    return total;
  endfunction

  // best-effort frames that passed the ingress checks, by fate
  function automatic void report_be_fate();
    int offered = 0;
    int delivered = 0;
    int multicast = 0;
    int copies = 0;
    int copies_sent = 0;
    int none_sent = 0;
    foreach (env.model.all[i]) begin
      if (env.model.all[i].cls) continue;
      if (env.model.all[i].mc != null) begin
        copies++;
        copies_sent += env.model.all[i].delivered;
        continue;
      end
      offered++;
      delivered += env.model.all[i].delivered;
    end
    foreach (env.model.multicast[p]) multicast += env.model.multicast[p];
    foreach (env.model.mc_all[i]) none_sent += env.model.mc_all[i].sent == '0;
    $display("best effort: %0d unicast frames offered, %0d delivered, %0d multicast frames with %0d copies, %0d copies sent",
             offered, delivered, multicast, copies, copies_sent);
    $display("dropped: staging_full %0d be_full %0d pool_full %0d ring_drop %0d mc_drop %0d, %0d multicast frames sent nowhere",
             ing_total(CntStagingFull), ing_total(CntBeFull), ing_total(CntPoolFull),
             ing_total(CntRingDrop), egr_total(CntMcDrop), none_sent);
  endfunction

  // every copy of the frame must be sent
  function automatic void mc_must_deliver(mtm_frame frame);
    env.model.mc_deliver[frame.id] = frame.dest;
  endfunction

  // tests

  task automatic test_smoke();
    word_t data;
    mtm_frame frame;

    // reset values
    reg_read(RegId, data);
    reg_read(RegBuild, data);
    reg_read(RegIngressEn, data);
    reg_read(RegEgressEn, data);
    reg_read(RegStream, data);
    reg_read(RegStream + 4 * (NumStreams - 1), data);

    set_stream(1, 1'b1, MaxFrameBytes);
    set_stream(2, 1'b1, 256);

    for (int p = 0; p < NumPorts; p++) begin
      void'(send(p, port_bit((p + 1) % NumPorts), 1'b0, 0, random_length(64, 1522)));
      void'(send(p, port_bit((p + 3) % NumPorts), 1'b0, 0, random_length(64, 128)));
      frame = send(p, port_bit((p + 5) % NumPorts), 1'b1, 1, random_length(64, 1522));
      env.model.directive[frame.id] = MustDeliver;
      frame = send(p, port_bit((p + 2) % NumPorts), 1'b1, 2, random_length(64, 256));
      env.model.directive[frame.id] = MustDeliver;
      void'(send(p, port_bit((p + 1) % NumPorts), 1'b0, 0, 64));
    end
    env.model.no_loss = 1;
    drain();
    for (int p = 0; p < NumPorts; p++) expect_counter(1'b0, p, CntResetDiscard, 1);
    check_counters();
    if (delivered_count() != 5 * NumPorts)
      mtm_log::error($sformatf("%0d frames delivered, expected %0d", delivered_count(), 5 * NumPorts));

    // counter clear
    clear_counters();
    expect_counter(1'b0, 0, CntFrameIn, 0);
    expect_counter(1'b1, NumPorts - 1, CntFrameOut, 0);
    for (int p = 0; p < NumPorts; p++) void'(send(p, port_bit(NumPorts - 1 - p), 1'b0, 0, 100));
    drain();
    check_counters();
    expect_counter(1'b1, 0, CntFrameOut, 1);
  endtask

  task automatic test_latency();
    int sched_in;
    int sched_out;
    int frames;
    int others_in[$];
    int others_out[$];
    int low;
    int high;
    int count;
    int outliers;
    int spacing[4];
    int gap;
    int off_rule;
    longint rule;
    mtm_frame frame;

    frames = 1000;
    void'($value$plusargs("frames=%d", frames));
    sched_in = 2;
    sched_out = 9 % NumPorts;
    set_stream(5, 1'b1, MaxFrameBytes);

    // best effort at line rate on a permutation that avoids the scheduled output
    for (int p = 0; p < NumPorts; p++) begin
      if (p != sched_in) others_in.push_back(p);
      if (p != sched_out) others_out.push_back(p);
    end
    foreach (others_in[i]) begin
      int p = others_in[i];
      env.traffic[p] = new(p);
      env.traffic[p].add(make_flow(1'b0, 0, DestFixed, port_bit(others_out[(i+1)%others_out.size()]),
                             64, MaxFrameBytes));
    end

    // scheduled frames sweep the arrival phase over one cycle
    for (int i = 0; i < frames; i++) begin
      frame = send(sched_in, port_bit(sched_out), 1'b1, 5, random_length(64, MaxFrameBytes));
      frame.phase_ps = i * CyclePs / frames;
      env.model.directive[frame.id] = MustDeliver;
    end
    // one 1024-word queue per output can overflow at line rate, so best-effort be_full drops are
    // accepted here as long as each missing frame is counted
    env.model.no_loss = 1;
    env.model.be_full_allowed = 1;
    while (!env.ingress[sched_in].idle()) @(posedge clk);
    stop_traffic();
    drain();
    check_counters();
    report_be_fate();

    low = 1 << 30;
    high = -1;
    count = 0;
    outliers = 0;
    off_rule = 0;
    spacing = '{0, 0, 0, 0};
    foreach (env.model.all[i]) begin
      mtm_expect e = env.model.all[i];
      if (!e.cls || !e.delivered) continue;
      count++;
      gap = int'(e.second_cycle - e.first_cycle);
      if (gap >= 1 && gap <= 3) spacing[gap]++;
      rule = mtm_ref_model::sched_open_start(e.first_cycle);
      if (!e.reserve_known)
        mtm_log::error($sformatf("%0s may have waited behind its port's previous frame",
                                 e.describe()));
      if (e.first_valid != rule) begin
        off_rule++;
        if (outliers++ < 5)
          $display("latency %0d: %0s, first egress valid %0d, rule %0d", e.latency, e.describe(),
                   e.first_valid, rule);
      end
      if (e.latency < longint'(low)) low = int'(e.latency);
      if (e.latency > longint'(high)) high = int'(e.latency);
    end
    $display("latency over %0d scheduled frames: min %0d max %0d cycles, %0d off the rule at c0 + %0d",
             count, low, high, off_rule, SchedOpenLatency);
    $display("second beat after 2 cycles in %0d frames, after 3 cycles in %0d frames", spacing[2],
             spacing[3]);
    if (spacing[2] == 0 || spacing[3] == 0) mtm_log::error("arrival phases not covered");
    if (count != frames) mtm_log::error($sformatf("%0d of %0d scheduled frames measured", count, frames));
    if (low != high) mtm_log::error($sformatf("latency varies from %0d to %0d cycles", low, high));
    else $display("latency value %0d cycles", low);
    if (off_rule != 0)
      mtm_log::error($sformatf("%0d frames off the start rule, latency %0d to %0d cycles where the first beat must be presented at R + %0d = c0 + %0d",
                               off_rule, low, high, SchedStartLag, SchedOpenLatency));
  endtask

  task automatic test_uniform(int load);
    int run;
    longint start;
    word_t data;
    run = 200000;
    void'($value$plusargs("cycles=%d", run));
    for (int p = 0; p < NumPorts; p++) begin
      env.traffic[p] = new(p);
      env.traffic[p].load_percent = load;
      env.traffic[p].add(make_flow(1'b0, 0, DestOthers, '0, 64, MaxFrameBytes));
    end
    env.model.no_loss = 1;
    // the decision windows of the pool model do not hold under this much contention, and every
    // frame must arrive anyway
    env.model.pool.strict = $test$plusargs("pool_strict");

    // run to the end even with losses, so the drop figures are printed
    mtm_log::max_errors = 1 << 30;
    start = env.now;
    while (env.now < start + longint'(run)) @(posedge clk);
    stop_traffic();
    drain();
    check_counters();
    $display("%0d frames delivered in %0d cycles", delivered_count(), env.now - start);
    report_be_fate();
    reg_read(RegPoolWatermark, data);
    $display("at most %0d pool segments in use", data);
    $display("%0s", env.model.pool.summary());
  endtask

  task automatic test_errors();
    mtm_frame frame;
    mtm_frame slow;
    mtm_frame stall;
    mtm_frame skip;
    mtm_frame after;
    mtm_expect e;
    word_t data;
    int unsigned bad_addr[10];

    bad_addr = '{'h0030, 'h00FC, 'h0280, 'h0FFC, 'h1038, 'h103C, 'h1058, 'h107C,
                 RegIngCounter + RegPortStride * NumPorts, 'hFFFC};
    set_stream(1, 1'b1, MaxFrameBytes);
    set_stream(2, 1'b1, 256);
    set_stream(3, 1'b0, 100);

    // best-effort drops on port 0
    void'(send(0, '0, 1'b0, 0, 100));
    frame = send(0, port_bit(1), 1'b0, 0, 101);
    frame.bad_keep_beat = frame.beats() - 1;
    frame.bad_keep = 4'b0101;
    frame = send(0, port_bit(1), 1'b0, 0, 200);
    frame.bad_keep_beat = 3;
    frame.bad_keep = 4'b0111;
    frame = send(0, port_bit(1), 1'b0, 0, 100);
    frame.bad_keep_beat = frame.beats() - 1;
    frame.bad_keep = 4'b0000;
    frame = send(0, port_bit(1), 1'b0, 0, 40);
    frame.bad_keep_beat = frame.beats() - 1;
    frame.bad_keep = 4'b1010;
    void'(send(0, port_bit(1), 1'b0, 0, 60));
    frame = send(0, port_bit(1), 1'b0, 0, 40);
    frame.fcs_error = 1;
    void'(send(0, port_bit(1), 1'b0, 0, 1523));
    frame = send(0, port_bit(1), 1'b0, 0, 1600);
    frame.fcs_error = 1;
    frame = send(0, port_bit(1), 1'b0, 0, 500);
    frame.fcs_error = 1;
    mc_must_deliver(send(0, port_bit(1) | port_bit(2), 1'b0, 0, 300));
    mc_must_deliver(send(0, port_bit(3) | port_bit(5) | port_bit(6), 1'b0, 0, 300));
    frame = send(0, port_bit(1), 1'b0, 0, 200);
    env.model.directive[frame.id] = MustDeliver;

    // scheduled errors on port 1
    void'(send(1, port_bit(2) | port_bit(3), 1'b1, 1, 200));
    void'(send(1, '0, 1'b1, 1, 200));
    void'(send(1, port_bit(2), 1'b1, 3, 80));
    void'(send(1, port_bit(2), 1'b1, 2, 400));
    frame = send(1, port_bit(2), 1'b1, 2, 400);
    frame.fcs_error = 1;
    void'(send(1, port_bit(2), 1'b1, 1, 48));
    frame = send(1, port_bit(2), 1'b1, 1, 301);
    frame.bad_keep_beat = frame.beats() - 1;
    frame.bad_keep = 4'b0101;
    frame = send(1, port_bit(2), 1'b1, 1, 200);
    env.model.directive[frame.id] = MustDeliver;
    wait_ingress_idle();
    drain();

    // a bad FCS found while the frame is already on the wire
    frame = send(1, port_bit(2), 1'b1, 1, 1000);
    frame.fcs_error = 1;
    env.model.directive[frame.id] = MustDeliver;
    drain();

    // disabled ingress
    reg_write(RegIngressEn, word_t'(portmap_t'(~port_bit(3))));
    void'(send(3, port_bit(4), 1'b0, 0, 100));
    void'(send(3, port_bit(4), 1'b1, 1, 100));
    wait_ingress_idle();
    wait_cycles(32);
    reg_write(RegIngressEn, '1);
    frame = send(3, port_bit(4), 1'b0, 0, 100);
    env.model.directive[frame.id] = MustDeliver;

    // errored scheduled frame reached only after it is complete
    void'(send(6, port_bit(5), 1'b0, 0, MaxFrameBytes));
    wait_egress_busy(5);
    skip = send(4, port_bit(5), 1'b1, 1, 64);
    skip.fcs_error = 1;
    env.model.directive[skip.id] = MustSkip;
    after = send(4, port_bit(5), 1'b1, 1, 200);
    env.model.directive[after.id] = MustDeliver;
    drain();

    // a writer slower than line rate is sent only when complete
    slow = send(5, port_bit(6), 1'b1, 1, 500);
    slow.word_ps = 2 * WordPs;
    env.model.directive[slow.id] = MustDeliver;
    drain();

    // a writer that stalls after a cut-through start
    stall = send(6, port_bit(7), 1'b1, 1, 600);
    stall.stall_beat = 40;
    stall.stall_cycles = 80;
    env.model.directive[stall.id] = MustDeliver;
    drain();

    // register access errors
    reg_write(RegId, 32'h1234_5678);
    reg_write(RegBuild, '0);
    reg_read(RegId, data);
    reg_read(RegBuild, data);
    foreach (bad_addr[i]) begin
      reg_read(bad_addr[i], data);
      reg_write(bad_addr[i], '1);
    end
    reg_write(RegIngressEn, '0, 4'b0111);
    reg_write(RegIngressEn, '0, 4'b0000);
    reg_read(RegIngressEn, data);
    reg_write(RegEgressEn, '0, 4'b1110);
    reg_read(RegEgressEn, data);
    set_stream(10, 1'b1, 200);
    reg_write(RegStream + 40, {1'b1, 20'h0, 11'd63});
    reg_write(RegStream + 40, {1'b1, 20'h0, 11'd1523});
    reg_write(RegStream + 40, {1'b1, 20'h0, 11'd0});
    reg_write(RegStream + 40, {1'b1, 20'h0, 11'd2047});
    reg_write(RegStream + 40, {1'b0, 20'h0, 11'd300}, 4'b1110);
    reg_read(RegStream + 40, data);
    set_stream(11, 1'b0, 2047);
    set_stream(12, 1'b0, 0);
    set_stream(13, 1'b1, 64);
    set_stream(14, 1'b1, MaxFrameBytes);
    for (int s = 10; s <= 14; s++) reg_read(RegStream + 4 * s, data);
    reg_write(counter_addr(1'b0, 0, CntBadDest), '0, 4'b0011);

    drain();
    check_counters();

    // hand-counted totals
    expect_counter(1'b0, 0, CntBadDest, 1);
    expect_counter(1'b0, 0, CntBadTkeep, 3);
    expect_counter(1'b0, 0, CntRunt, 3);
    expect_counter(1'b0, 0, CntOversize, 2);
    expect_counter(1'b0, 0, CntFcsError, 1);
    expect_counter(1'b0, 0, CntRingDrop, 0);
    expect_counter(1'b0, 0, CntFrameIn, 3);
    expect_counter(1'b0, 1, CntBadDest, 2);
    expect_counter(1'b0, 1, CntBadStream, 1);
    expect_counter(1'b0, 1, CntTruncated, 2);
    expect_counter(1'b0, 1, CntRunt, 1);
    expect_counter(1'b0, 1, CntBadTkeep, 1);
    expect_counter(1'b0, 1, CntFcsError, 1);
    expect_counter(1'b0, 3, CntFrameIn, 1);
    expect_counter(1'b1, 5, CntCtSkipped, 1);
    expect_counter(1'b1, 5, CntCtErrored, 0);
    expect_counter(1'b0, 4, CntFcsError, 1);
    expect_counter(1'b1, 6, CntUnderrun, 0);
    expect_counter(1'b1, 7, CntCtErrored, 0);

    e = find(slow);
    if (e != null && e.delivered && e.first_valid <= e.last_cycle)
      mtm_log::error($sformatf("slow %0s started at cycle %0d before its last beat at %0d",
                               e.describe(), e.first_valid, e.last_cycle));
    if (env.egress[6].late_beats != 0) mtm_log::error("slow writer caused an underrun");
    if (env.egress[7].underrun_frames != 1)
      mtm_log::error($sformatf("stalled writer: %0d underrun frames seen, expected 1",
                               env.egress[7].underrun_frames));
  endtask

  task automatic test_backpressure();
    int run;
    longint start;
    run = 60000;
    void'($value$plusargs("cycles=%d", run));
    set_stream(1, 1'b1, MaxFrameBytes);
    set_stream(2, 1'b1, 512);
    for (int p = 0; p < NumPorts; p++) begin
      mtm_flow flow;
      env.traffic[p] = new(p);
      env.traffic[p].load_percent = 50;
      env.traffic[p].err_percent = 2;
      flow = make_flow(1'b0, 0, DestOthers, '0, 64, MaxFrameBytes);
      flow.weight = 3;
      env.traffic[p].add(flow);
      env.traffic[p].add(make_flow(1'b1, 1 + p % 2, DestFixed,
                                   port_bit((p + NumPorts / 2) % NumPorts), 64,
                                   (p % 2 != 0) ? 512 : MaxFrameBytes));
      env.egress[p].backpressure_percent = 30;
    end
    start = env.now;
    while (env.now < start + longint'(run)) @(posedge clk);
    stop_traffic();
    drain();
    check_counters();
    $display("%0d frames delivered in %0d cycles", delivered_count(), env.now - start);
  endtask

  task automatic test_reset();
    int rounds;
    bit ready;
    longint start;
    word_t data;
    mtm_apb_txn txn;

    rounds = 3;
    set_stream(1, 1'b1, MaxFrameBytes);
    for (int p = 0; p < NumPorts; p++) begin
      env.traffic[p] = new(p);
      env.traffic[p].add(make_flow(1'b0, 0, DestFixed, port_bit((p + 1) % NumPorts), 1000, MaxFrameBytes));
      env.traffic[p].add(make_flow(1'b1, 1, DestFixed, port_bit((p + 1) % NumPorts), 1000, MaxFrameBytes));
    end

    for (int round = 0; round < rounds; round++) begin
      // the stream table returns to its reset value
      set_stream(1, 1'b1, MaxFrameBytes);
      start = env.now;
      do begin
        @(posedge clk);
        ready = env.now > start + 3000;
        for (int p = 0; p < NumPorts; p++)
          ready &= env.ingress[p].current != null && env.egress[p].busy;
      end while (!ready && env.now < start + 40000);
      if (!ready) mtm_log::info("reset without every port in the middle of a frame");

      // asynchronous assertion between edges
      #3 rst_ni = 1'b0;
      env.burst_after_reset = 1;
      txn = new();
      txn.addr = RegId;
      env.apb.queue.push_back(txn);
      wait_cycles(2 + round);
      @(posedge clk);
      rst_ni <= 1'b1;
      while (env.in_reset) @(posedge clk);
      while (!txn.done) @(posedge clk);
      env.burst_after_reset = 0;
      if (txn.waits != 0) mtm_log::error("APB access right after reset was not ready");
      if (env.first_cycle_beats != '1)
        mtm_log::error($sformatf("first cycle out of reset accepted beats only on ports %b",
                                 env.first_cycle_beats));
      mtm_log::info($sformatf("reset %0d released, first cycle %0d", round, env.first_cycle_out));
    end

    set_stream(1, 1'b1, MaxFrameBytes);
    wait_cycles(20000);
    stop_traffic();
    drain();
    check_counters();
    for (int p = 0; p < NumPorts; p++) expect_counter(1'b0, p, CntResetDiscard, 1);
    reg_read(RegIngressEn, data);
  endtask

  task automatic test_review();
    mtm_frame frame;
    mtm_frame group[$];
    mtm_expect e;
    longint previous;
    int short_ports[2];

    set_stream(1, 1'b1, MaxFrameBytes);
    set_stream(2, 1'b1, 1000);
    set_stream(3, 1'b1, 64);

    // (a) a long frame staged ahead of a short one to another output
    for (int i = 0; i < 20; i++) begin
      frame = send(0, port_bit(5), 1'b0, 0, MaxFrameBytes - i);
      env.model.directive[frame.id] = MustDeliver;
      frame = send(0, port_bit(6), 1'b0, 0, 64 + i);
      env.model.directive[frame.id] = MustDeliver;
    end
    drain();

    // (b) errored scheduled frame behind a busy output, and a good one behind it
    void'(send(2, port_bit(3), 1'b0, 0, MaxFrameBytes));
    wait_egress_busy(3);
    frame = send(1, port_bit(3), 1'b1, 1, 64);
    frame.fcs_error = 1;
    env.model.directive[frame.id] = MustSkip;
    frame = send(1, port_bit(3), 1'b1, 1, 300);
    env.model.directive[frame.id] = MustDeliver;
    drain();
    expect_counter(1'b1, 3, CntCtSkipped, 1);
    expect_counter(1'b1, 3, CntCtErrored, 0);

    // (e) four scheduled frames to one output in the same cycle
    for (int i = 0; i < 4; i++) begin
      frame = send(4 + i, port_bit(0), 1'b1, 2, 1000);
      frame.phase_ps = 0;
      env.model.directive[frame.id] = MustDeliver;
      group.push_back(frame);
    end
    drain();
    previous = -1;
    e = find(group[0]);
    if (e != null && e.delivered && e.first_valid != mtm_ref_model::sched_open_start(e.first_cycle))
      mtm_log::error($sformatf("%0s started %0d cycles after its first beat, expected %0d",
                               e.describe(), e.latency,
                               mtm_ref_model::sched_open_start(e.first_cycle) - e.first_cycle));
    foreach (group[i]) begin
      e = find(group[i]);
      if (e == null || !e.delivered) continue;
      if (e.first_cycle != find(group[0]).first_cycle)
        mtm_log::error("the four scheduled frames did not start in one cycle");
      if (e.first_valid <= previous)
        mtm_log::error($sformatf("%0s left before a frame from a lower port", e.describe()));
      previous = e.first_valid;
    end

    // (f) short frames fill the scheduled queue behind an old long frame
    frame = send(1, port_bit(2), 1'b1, 1, MaxFrameBytes);
    env.model.directive[frame.id] = MustDeliver;
    wait_cycles(4);
    short_ports = '{3, 4};
    foreach (short_ports[k]) begin
      for (int i = 0; i < 18; i++) begin
        frame = send(short_ports[k], port_bit(2), 1'b1, 3, 64);
        env.model.directive[frame.id] = MustDeliver;
      end
    end
    drain();

    // the same queue overloaded, drops allowed but every frame sent intact
    for (int p = 1; p <= 4; p++) begin
      if (p == 2) continue;
      env.traffic[p] = new(p);
      env.traffic[p].add(make_flow(1'b1, (p == 1) ? 1 : 3, DestFixed, port_bit(2),
                             (p == 1) ? 1400 : 64, (p == 1) ? MaxFrameBytes : 64));
    end
    wait_cycles(30000);
    stop_traffic();
    drain();
    check_counters();
  endtask

  task automatic expect_counter_sum(int port, int first, int second, int value);
    word_t data;
    int total;
    reg_read(counter_addr(1'b1, port, first), data);
    total = int'(data);
    reg_read(counter_addr(1'b1, port, second), data);
    total += int'(data);
    if (total != value)
      mtm_log::error($sformatf("egress %0d counters %0s and %0s add up to %0d, expected %0d", port,
                               egr_counter_name(first), egr_counter_name(second), total, value));
  endtask

  task automatic test_counters();
    mtm_frame frame;
    mtm_frame skip;
    mtm_frame stall;
    word_t data;
    portmap_t fast_dest[4];
    int full_src[3];

    // too_long needs a gate list and is covered by the gate tests. Saturation needs 2^32 events,
    // which is out of reach in simulation time.
    full_src = '{0, 2, 5};
    set_stream(1, 1'b1, MaxFrameBytes);
    set_stream(2, 1'b1, 256);
    for (int p = 0; p < NumPorts; p++) expect_counter(1'b0, p, CntResetDiscard, 1);

    // best-effort ingress checks on port 0
    void'(send(0, '0, 1'b0, 0, 100));
    void'(send(0, port_bit(5), 1'b0, 0, 60));
    void'(send(0, port_bit(5), 1'b0, 0, 1600));
    frame = send(0, port_bit(5), 1'b0, 0, 200);
    frame.bad_keep_beat = 3;
    frame.bad_keep = 4'b0111;
    frame = send(0, port_bit(5), 1'b0, 0, 300);
    frame.fcs_error = 1;
    mc_must_deliver(send(0, port_bit(2) | port_bit(3), 1'b0, 0, 300));
    frame = send(0, port_bit(5), 1'b0, 0, 200);
    env.model.directive[frame.id] = MustDeliver;

    // scheduled ingress checks on port 1
    void'(send(1, port_bit(4), 1'b1, 5, 100));
    void'(send(1, port_bit(4) | port_bit(5), 1'b1, 1, 100));
    void'(send(1, port_bit(4), 1'b1, 2, 400));
    void'(send(1, port_bit(4), 1'b1, 1, 48));
    frame = send(1, port_bit(4), 1'b1, 1, 301);
    frame.bad_keep_beat = frame.beats() - 1;
    frame.bad_keep = 4'b0101;
    frame = send(1, port_bit(4), 1'b1, 1, 200);
    frame.fcs_error = 1;
    frame = send(1, port_bit(4), 1'b1, 1, 200);
    env.model.directive[frame.id] = MustDeliver;
    drain();
    check_counters();

    expect_counter(1'b0, 0, CntBadDest, 1);
    expect_counter(1'b0, 0, CntRunt, 1);
    expect_counter(1'b0, 0, CntOversize, 1);
    expect_counter(1'b0, 0, CntBadTkeep, 1);
    expect_counter(1'b0, 0, CntFcsError, 1);
    expect_counter(1'b0, 0, CntRingDrop, 0);
    expect_counter(1'b0, 0, CntFrameIn, 2);
    expect_counter(1'b0, 1, CntBadStream, 1);
    expect_counter(1'b0, 1, CntBadDest, 1);
    expect_counter(1'b0, 1, CntTruncated, 1);
    expect_counter(1'b0, 1, CntRunt, 1);
    expect_counter(1'b0, 1, CntBadTkeep, 1);
    expect_counter(1'b0, 1, CntFcsError, 1);
    expect_counter(1'b0, 1, CntFrameIn, 5);
    expect_counter_sum(4, CntCtErrored, CntCtSkipped, 4);
    expect_counter_sum(4, CntFrameOut, CntCtSkipped, 5);
    expect_counter(1'b1, 5, CntFrameOut, 1);

    // a write clears one counter and leaves its neighbours
    reg_write(counter_addr(1'b0, 0, CntBadDest), 32'h0000_0001);
    reg_write(counter_addr(1'b1, 5, CntFrameOut), '1);
    expect_counter(1'b0, 0, CntBadDest, 0);
    expect_counter(1'b0, 0, CntRunt, 1);
    expect_counter(1'b0, 1, CntBadDest, 1);
    expect_counter(1'b1, 5, CntFrameOut, 0);
    expect_counter(1'b0, 0, CntResetDiscard, 1);
    clear_counters();
    for (int i = 0; i < IngCounters; i++) expect_counter(1'b0, 1, i, 0);
    for (int i = 0; i < EgrCounters; i++) expect_counter(1'b1, 4, i, 0);

    // bad FCS found while the frame is on the wire
    frame = send(1, port_bit(2), 1'b1, 1, 1000);
    frame.fcs_error = 1;
    env.model.directive[frame.id] = MustDeliver;
    drain();

    // errored frame complete before its egress is free
    void'(send(6, port_bit(5), 1'b0, 0, MaxFrameBytes));
    wait_egress_busy(5);
    skip = send(4, port_bit(5), 1'b1, 1, 64);
    skip.fcs_error = 1;
    env.model.directive[skip.id] = MustSkip;
    frame = send(4, port_bit(5), 1'b1, 1, 200);
    env.model.directive[frame.id] = MustDeliver;
    drain();

    // writer stalls after the cut-through start
    stall = send(6, port_bit(7), 1'b1, 1, 600);
    stall.stall_beat = 40;
    stall.stall_cycles = 80;
    env.model.directive[stall.id] = MustDeliver;
    drain();

    // queues held full by a MAC that takes nothing, with the pool disabled so that the fixed
    // segment alone holds the best-effort frames
    reg_write(RegPoolCfg, 32'h0000_02CD);
    env.egress[1].backpressure_percent = 100;
    env.egress[3].backpressure_percent = 100;
    for (int i = 0; i < 6; i++) begin
      frame = send(3, port_bit(1), 1'b0, 0, 1000);
      env.model.directive[frame.id] = (i < 4) ? MustDeliver : MustSkip;
    end
    foreach (full_src[i]) begin
      wait_cycles(60);
      frame = send(full_src[i], port_bit(3), 1'b1, 1, 200);
      env.model.directive[frame.id] = (i < 2) ? MustDeliver : MustSkip;
    end
    wait_ingress_idle();
    wait_cycles(200);
    env.egress[1].backpressure_percent = 0;
    env.egress[3].backpressure_percent = 0;
    drain();
    reg_write(RegPoolCfg, PoolCfgReset);

    // at line rate the staging copy keeps up, so port 7 sends short frames at one beat a cycle
    fast_dest = '{port_bit(0), port_bit(2), port_bit(4), port_bit(6)};
    for (int i = 0; i < 1200; i++) begin
      frame = send(7, fast_dest[i%4], 1'b0, 0, MinFrameBytes);
      frame.word_ps = CyclePs;
      frame.gap_ps = -GapBytes * BytePs;
    end
    drain();
    check_counters();

    expect_counter(1'b0, 1, CntFcsError, 1);
    expect_counter(1'b1, 2, CntCtErrored, 1);
    expect_counter(1'b0, 4, CntFcsError, 1);
    expect_counter(1'b1, 5, CntCtSkipped, 1);
    expect_counter(1'b1, 5, CntCtErrored, 0);
    expect_counter(1'b1, 7, CntUnderrun, 1);
    if (env.egress[7].underrun_frames != 1)
      mtm_log::error($sformatf("stalled writer: %0d underrun frames seen, expected 1",
                               env.egress[7].underrun_frames));
    expect_counter(1'b0, 3, CntBeFull, 2);
    expect_counter(1'b1, 1, CntFrameOut, 4);
    expect_counter(1'b0, 5, CntSchedFull, 1);
    expect_counter(1'b1, 3, CntFrameOut, 2);
    expect_counter(1'b0, 7, CntBeFull, 0);
    reg_read(counter_addr(1'b0, 7, CntStagingFull), data);
    if (data == 0) mtm_log::error("port 7 never found its staging RAM full");

    // no segment is ever short here, pool_full is driven by pool_room and pool_c6
    for (int p = 0; p < NumPorts; p++) expect_counter(1'b0, p, CntPoolFull, 0);
    report_be_fate();

  endtask

  `include "mtm_tb_gate_tests.svh"
  `include "mtm_tb_regs_tests.svh"
  `include "mtm_tb_pool_tests.svh"
  `include "mtm_tb_ring_tests.svh"
  `include "mtm_tb_sched_tests.svh"
  `include "mtm_tb_stall_tests.svh"

  // test selection

  initial begin
    string name;
    longint limit;
    int errors;

    // a falling edge after time zero so that asynchronous resets see it
    rst_ni = 1'b1;
    s_axis_tvalid = '0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = '0;
    s_axis_tuser = '0;
    m_axis_tready = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    time_ns = '0;
    time_frac = '0;

    if (!$value$plusargs("test=%s", name)) name = "smoke";
    limit = 2_000_000;
    void'($value$plusargs("max_cycles=%d", limit));
    if ($value$plusargs("max_errors=%d", errors)) mtm_log::max_errors = errors;
    env = new(limit);

    reset_dut(10);
    flush_ingress();

    // The pool tests and the hand placement of the register tests run with every pool segment
    // unless a ring size is given. The hot-spot runs keep the reset size in both passes.
    start_ring_size = RingSizeFull;
    if (name.substr(0, 4) == "pool_" || name inside {"regs_traffic", "counters_pool", "reset_regs"})
      start_ring_size = RingSizeOff;
    void'($value$plusargs("ring_size=%d", start_ring_size));
    if (start_ring_size != RingSizeFull) reg_write(RegRingCfg, word_t'(start_ring_size));

    case (name)
      "smoke": test_smoke();
      "latency": test_latency();
      "uniform90": test_uniform(90);
      "errors": test_errors();
      "backpressure": test_backpressure();
      "reset": test_reset();
      "review": test_review();
      "counters": test_counters();
      "registers": test_registers();
      "regs_traffic", "regs_latency", "counters_pool", "reset_regs", "regs_meet_enable",
          "regs_meet_stream", "regs_meet_length", "regs_clear_runt", "regs_same_cycle",
          "counters_cases", "counters_ring", "regs_ring_marks", "regs_ring_meet",
          "regs_ring_status", "reset_ring", "regs_meet_egress", "regs_meet_mc_egress":
      test_regs_case(name);
      "pool_regs": test_pool_regs();
      "pool_threshold": test_pool_threshold();
      "pool_room": test_pool_room();
      "pool_release": test_pool_release();
      "pool_idle": test_pool_idle();
      "pool_c3": test_pool_c3();
      "pool_c5": test_pool_c5();
      "pool_c6": test_pool_c6();
      "pool_c7": test_pool_c7();
      "hotspot4": test_hotspot(4);
      "hotspot8": test_hotspot(8);
      "ring_order", "ring_dest_drop", "ring_desc", "ring_off", "ring_size", "ring_broadcast",
          "ring_broadcast_half", "ring_review5", "ring_retry", "ring_resize", "ring_detour",
          "ring_lend", "ring_readahead", "ring_ack_order":
      test_ring(name);
      "sched_fit": test_sched_fit();
      "sched_fit_random": test_sched_fit_random();
      "stall_cases", "stall_ring", "stall_unicast", "stall_sched", "underrun_rule",
          "restart_lead", "restart_lead_random":
      test_stall(name);
      default: test_gate(name);
    endcase

    env.model.check_ring_answers();
    if (mtm_log::errors != 0) $fatal(1, "TEST %0s FAIL with %0d errors", name, mtm_log::errors);
    $display("TEST %0s PASS (%0d cycles)", name, env.now);
    $finish;
  end
