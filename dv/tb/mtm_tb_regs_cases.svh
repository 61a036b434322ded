  // hand placement of best-effort frames while no queue releases a word
  localparam int HandSegments = PoolSegs;
  localparam int HandSegWords = PoolSegmentWords;
  localparam int HandPlaced = 0;
  localparam int HandPoolFull = 1;
  localparam int HandBeFull = 2;

  int hand_used[MapPorts];
  int hand_held[MapPorts];
  bit hand_in_pool[MapPorts];
  int hand_offset[MapPorts];
  int hand_fixed[MapPorts];
  int hand_records[MapPorts];
  int hand_free;
  bit hand_enable;
  int hand_threshold;

  function automatic void hand_reset(bit enable, int threshold);
    for (int q = 0; q < MapPorts; q++) begin
      hand_used[q] = 0;
      hand_held[q] = 0;
      hand_in_pool[q] = 0;
      hand_offset[q] = 0;
      hand_fixed[q] = 0;
      hand_records[q] = 0;
    end
    hand_free = HandSegments;
    hand_enable = enable;
    hand_threshold = threshold;
  endfunction

  function automatic int hand_in_use();
    return HandSegments - hand_free;
  endfunction

  function automatic int be_words(int length);
    return (length + 3) / 4 + 1;
  endfunction

  function automatic int hand_place(int q, int words);
    bit above;
    bit want;
    int part;
    int fixed_free = SegWords - hand_fixed[q];

    above = longint'(1024) * hand_used[q] >
        longint'(hand_threshold) * (SegWords + HandSegWords * hand_held[q]);
    if (!hand_in_pool[q]) begin
      want = hand_enable && hand_records[q] < DetourRecords && (above || words > fixed_free);
      if (want && hand_free > 0) begin
        hand_free--;
        hand_held[q]++;
        hand_records[q]++;
        hand_in_pool[q] = 1;
        hand_offset[q] = words;
      end else if (words <= fixed_free) begin
        hand_fixed[q] += words;
      end else begin
        return want ? HandPoolFull : HandBeFull;
      end
      hand_used[q] += words;
      return HandPlaced;
    end

    if (hand_offset[q] + words <= HandSegWords) begin
      hand_offset[q] += words;
      hand_used[q] += words;
      return HandPlaced;
    end
    part = words - (HandSegWords - hand_offset[q]);
    want = hand_enable && (above || part > fixed_free);
    if (want && hand_free > 0) begin
      hand_free--;
      hand_held[q]++;
      hand_offset[q] = part;
    end else if (part <= fixed_free) begin
      hand_fixed[q] += part;
      hand_in_pool[q] = 0;
    end else begin
      return want ? HandPoolFull : HandBeFull;
    end
    hand_used[q] += words;
    return HandPlaced;
  endfunction

  function automatic string hand_outcome(int outcome);
    case (outcome)
      HandPlaced: return "placed";
      HandPoolFull: return "pool_full";
      default: return "be_full";
    endcase
  endfunction

  // register checks
  task automatic expect_reg(string what, int unsigned addr, word_t value);
    word_t data;
    reg_read(addr, data);
    if (data != value)
      mtm_log::error($sformatf("%0s: read 0x%04x (%0s) gave %0d (%08x), expected %0d (%08x)", what,
                               addr, map_name(addr), data, data, value, value));
  endtask

  // polls until a reservation or a drop shows, a time-out is an error
  task automatic wait_reg(string what, int unsigned addr, word_t value, int limit = 6000);
    word_t data;
    longint start = env.now;
    forever begin
      reg_read(addr, data);
      if (data == value) return;
      if (env.now - start > longint'(limit)) begin
        mtm_log::error($sformatf("%0s: read 0x%04x (%0s) gave %0d after %0d cycles, expected %0d",
                                 what, addr, map_name(addr), data, limit, value));
        return;
      end
      wait_cycles(16);
    end
  endtask

  task automatic expect_queue_marks(string what, int values[MapQueues]);
    for (int q = 0; q < MapQueues; q++) expect_reg(what, queue_mark_addr(q), word_t'(values[q]));
  endtask

  function automatic portmap_t all_but(portmap_t ports);
    return ~ports;
  endfunction

  // watermarks under real traffic
  task automatic test_regs_traffic();
    int port = 3;
    int be_lengths[5] = '{64, 100, 257, 1000, 1522};
    int pool_lengths[4] = '{400, 1522, 1522, 1522};
    int sched_lengths[3] = '{100, 300, 64};
    int sched_max = 300;
    int marks[MapQueues];
    int sched_words = 0;
    int outcome;
    mtm_frame frame;

    map_build();
    hand_reset(1'b1, 717);
    set_stream(7, 1'b1, sched_max);
    reg_write(MapEgressEn, word_t'(all_but(port_bit(port))));

    // fixed segment of both queues
    foreach (be_lengths[i]) begin
      outcome = hand_place(port, be_words(be_lengths[i]));
      if (outcome != HandPlaced) $fatal(1, "hand model drops frame %0d", i);
      frame = send(0, port_bit(port), 1'b0, 0, be_lengths[i]);
      env.model.directive[frame.id] = MustDeliver;
    end
    foreach (sched_lengths[i]) begin
      frame = send(1, port_bit(port), 1'b1, 7, sched_lengths[i]);
      env.model.directive[frame.id] = MustDeliver;
      sched_words += be_words(sched_max);
    end
    wait_ingress_idle();
    wait_reg("best-effort frames in the fixed segment", queue_mark_addr(port), hand_used[port]);
    wait_reg("scheduled frames", queue_mark_addr(MapPorts + port), sched_words);
    foreach (marks[q]) marks[q] = 0;
    marks[port] = hand_used[port];
    marks[MapPorts+port] = sched_words;
    expect_queue_marks("queues held", marks);
    expect_reg("no detour yet", MapPoolStatus, 0);
    expect_reg("no detour yet", MapPoolWatermark, 0);

    // a restart keeps the words still held
    reg_write(queue_mark_addr(port), '0);
    reg_write(queue_mark_addr(MapPorts + port), '1);
    expect_queue_marks("restart while held", marks);

    // above the threshold the queue takes pool segments
    foreach (pool_lengths[i]) begin
      outcome = hand_place(port, be_words(pool_lengths[i]));
      if (outcome != HandPlaced) $fatal(1, "hand model drops pool frame %0d", i);
      frame = send(0, port_bit(port), 1'b0, 0, pool_lengths[i]);
      env.model.directive[frame.id] = MustDeliver;
    end
    wait_ingress_idle();
    wait_reg("frames in the pool", queue_mark_addr(port), hand_used[port]);
    marks[port] = hand_used[port];
    expect_queue_marks("queues with pool segments", marks);
    expect_reg("segments held", MapPoolStatus, hand_in_use());
    expect_reg("segments held", MapPoolWatermark, hand_in_use());
    $display("port %0d holds %0d best-effort words in %0d pool segments, %0d scheduled words", port,
             hand_used[port], hand_in_use(), sched_words);

    // drained, the peaks stay and the idle queue returns its segments
    reg_write(MapEgressEn, word_t'(MapPortMask));
    drain();
    expect_queue_marks("peaks after the drain", marks);
    expect_reg("idle queues", MapPoolStatus, 0);
    expect_reg("peak after the drain", MapPoolWatermark, hand_in_use());

    for (int q = 0; q < MapQueues; q++) reg_write(queue_mark_addr(q), $urandom);
    reg_write(MapPoolWatermark, $urandom);
    foreach (marks[q]) marks[q] = 0;
    expect_queue_marks("restart when idle", marks);
    expect_reg("restart when idle", MapPoolWatermark, 0);
    check_counters();
  endtask

  // pool exhaustion, one frame at a time so that every decision is exact
  task automatic test_counters_pool();
    int queues[4] = '{0, 1, 2, 3};
    int sources[4] = '{4, 5, 6, 7};
    int lengths[6] = '{1522, 1522, 64, 900, 1522, 333};
    int pool_full[MapPorts];
    int be_full[MapPorts];
    int marks[MapQueues];
    int drops = 0;
    int frames = 0;
    int outcome;
    int q;
    int src;
    int length;
    portmap_t held = '0;
    mtm_frame frame;

    map_build();
    foreach (pool_full[p]) begin
      pool_full[p] = 0;
      be_full[p] = 0;
    end
    foreach (queues[k]) held |= port_bit(queues[k]);
    hand_reset(1'b1, 0);
    reg_write(MapPoolCfg, 32'h0001_0000);
    reg_write(MapEgressEn, word_t'(all_but(held)));

    for (int i = 0; i < 600 && drops < 8; i++) begin
      q = queues[i%4];
      src = sources[i%4];
      length = lengths[(i/4)%6];
      outcome = hand_place(q, be_words(length));
      frame = send(src, port_bit(q), 1'b0, 0, length);
      env.model.directive[frame.id] = (outcome == HandPlaced) ? MustDeliver : MustSkip;
      wait_ingress_idle();
      case (outcome)
        HandPlaced: wait_reg($sformatf("frame %0d placed", i), queue_mark_addr(q), hand_used[q]);
        HandPoolFull: begin
          pool_full[src]++;
          wait_reg($sformatf("frame %0d dropped", i), ing_addr(src, CntPoolFull), pool_full[src]);
        end
        default: begin
          be_full[src]++;
          wait_reg($sformatf("frame %0d dropped", i), ing_addr(src, CntBeFull), be_full[src]);
        end
      endcase
      frames++;
      if (outcome != HandPlaced) drops++;
      if (mtm_log::errors != 0) break;
    end
    $display("pool exhausted after %0d frames, %0d segments held, %0d pool_full drops", frames,
             hand_in_use(), drops);
    if (hand_in_use() != HandSegments) mtm_log::error("the hand model never took every segment");

    // with the pool disabled the same shortage is be_full
    hand_enable = 0;
    reg_write(MapPoolCfg, 32'h0000_0000);
    for (int k = 0; k < 4; k++) begin
      q = queues[k];
      src = sources[k];
      outcome = hand_place(q, be_words(MapMaxLength));
      frame = send(src, port_bit(q), 1'b0, 0, MapMaxLength);
      env.model.directive[frame.id] = (outcome == HandPlaced) ? MustDeliver : MustSkip;
      wait_ingress_idle();
      if (outcome == HandPlaced) begin
        wait_reg("frame placed with the pool off", queue_mark_addr(q), hand_used[q]);
      end else begin
        if (outcome == HandPoolFull) $fatal(1, "pool_full predicted with the pool off");
        be_full[src]++;
        wait_reg("frame dropped with the pool off", ing_addr(src, CntBeFull), be_full[src]);
      end
    end

    for (int p = 0; p < MapPorts; p++) begin
      expect_counter(1'b0, p, CntPoolFull, pool_full[p]);
      expect_counter(1'b0, p, CntBeFull, be_full[p]);
    end
    foreach (marks[k]) marks[k] = 0;
    foreach (queues[k]) marks[queues[k]] = hand_used[queues[k]];
    expect_queue_marks("queues at exhaustion", marks);
    expect_reg("every segment held", MapPoolStatus, HandSegments);
    expect_reg("every segment held", MapPoolWatermark, HandSegments);

    reg_write(MapPoolCfg, MapPoolCfgValue);
    reg_write(MapEgressEn, word_t'(MapPortMask));
    drain(8000);
    expect_reg("idle after exhaustion", MapPoolStatus, 0);
    expect_reg("peak after exhaustion", MapPoolWatermark, HandSegments);
    check_counters();
  endtask

  // bus and first beats seen in the middle of each cycle
  longint seen_setup[$];
  int unsigned seen_addr[$];
  bit seen_write[$];
  word_t seen_data[$];
  longint seen_first[MapPorts][$];
  longint seen_last[MapPorts][$];
  longint seen_in_last[MapPorts][$];
  longint seen_present[MapPorts][$];
  longint seen_tail[MapPorts][$];
  bit seen_inside[MapPorts];
  bit seen_out_inside[MapPorts];
  bit seen_tail_held[MapPorts];
  bit seen_on;

  task automatic watch_cycles();
    bit outside[MapPorts];
    bit tail_new[MapPorts];
    forever begin
      @(negedge clk);
      // egress frame starts and last beats are followed at all times, and reset cuts a frame
      for (int p = 0; p < MapPorts; p++) begin
        outside[p] = !seen_out_inside[p];
        tail_new[p] = m_axis_tvalid[p] && m_axis_tlast[p] && !seen_tail_held[p];
        if (env.in_reset) begin
          seen_out_inside[p] = 0;
          seen_tail_held[p] = 0;
        end else if (m_axis_tvalid[p]) begin
          seen_out_inside[p] = !(m_axis_tready[p] && m_axis_tlast[p]);
          seen_tail_held[p] = m_axis_tlast[p] && !m_axis_tready[p];
        end
      end
      if (!seen_on) continue;
      if (psel && !penable) begin
        seen_setup.push_back(env.now);
        seen_addr.push_back(int'(paddr));
        seen_write.push_back(pwrite);
      end
      if (psel && penable && pready) seen_data.push_back(prdata);
      for (int p = 0; p < MapPorts; p++) begin
        if (s_axis_tvalid[p] && s_axis_tready[p]) begin
          if (!seen_inside[p]) seen_first[p].push_back(env.now);
          seen_inside[p] = !s_axis_tlast[p];
          if (s_axis_tlast[p]) seen_in_last[p].push_back(env.now);
        end
        if (m_axis_tvalid[p] && outside[p]) seen_present[p].push_back(env.now);
        if (tail_new[p]) seen_tail[p].push_back(env.now);
        if (m_axis_tvalid[p] && m_axis_tready[p] && m_axis_tlast[p]) seen_last[p].push_back(env.now);
      end
    end
  endtask

  function automatic void watch_clear();
    seen_setup.delete();
    seen_addr.delete();
    seen_write.delete();
    seen_data.delete();
    for (int p = 0; p < MapPorts; p++) begin
      seen_first[p].delete();
      seen_last[p].delete();
      seen_in_last[p].delete();
      seen_present[p].delete();
      seen_tail[p].delete();
      seen_inside[p] = 0;
    end
  endfunction

  function automatic mtm_apb_txn queue_access(bit write, int unsigned addr, word_t wdata);
    mtm_apb_txn txn = new();
    txn.write = write;
    txn.addr  = addr;
    txn.wdata = wdata;
    env.apb.queue.push_back(txn);
    return txn;
  endfunction

  // Reads alone (restart 0) or write-read pairs (restart 1) around the reservation of one
  // scheduled frame. The frame is reserved in cycle c0 + 1 and placed at the end of c0 + 2, so
  // its words are in the occupancy of cycle c0 + 3 and later.
  task automatic latency_trial(int trial, bit restart, int phase, ref bit covered[4]);
    int dest = trial % 4;
    int src = 4 + trial % 4;
    int unsigned addr = queue_mark_addr(MapPorts + dest);
    int words = be_words(200);
    int expected;
    int checked = 0;
    longint c0;
    longint rise;
    mtm_apb_txn last;
    mtm_frame frame;

    reg_write(MapEgressEn, word_t'(all_but(port_bit(dest))));
    reg_write(addr, '0);
    watch_clear();
    seen_on = 1;
    for (int k = 0; k < 40; k++) begin
      if (restart) void'(queue_access(1'b1, addr, $urandom));
      last = queue_access(1'b0, addr, '0);
    end
    wait_cycles(6 + phase);
    frame = send(src, port_bit(dest), 1'b1, 9, 64 + 8 * trial);
    env.model.directive[frame.id] = MustDeliver;
    while (!last.done) @(posedge clk);
    wait_cycles(2);
    seen_on = 0;

    if (seen_first[src].size() != 1 || seen_setup.size() != seen_data.size()) begin
      mtm_log::error($sformatf("latency trial %0d: %0d first beats, %0d setups, %0d responses",
                               trial, seen_first[src].size(), seen_setup.size(), seen_data.size()));
      return;
    end
    c0 = seen_first[src][0];
    rise = c0 + 3;
    foreach (seen_setup[k]) begin
      if (seen_write[k] || seen_addr[k] != addr) continue;
      if (!restart) begin
        // a read set up in cycle s includes the values of cycles up to s - 2
        expected = (seen_setup[k] - 2 >= rise) ? words : 0;
        if (seen_setup[k] - rise == 1) covered[0] = 1;
        if (seen_setup[k] - rise == 2) covered[1] = 1;
      end else begin
        // the write completes in cycle w = setup + 1 and keeps the values from w - 1, the read
        // right after it sees exactly cycle w - 1
        if (k == 0 || !seen_write[k-1] || seen_setup[k] != seen_setup[k-1] + 2) continue;
        expected = (seen_setup[k-1] >= rise) ? words : 0;
        if (seen_setup[k-1] - rise == -1) covered[2] = 1;
        if (seen_setup[k-1] - rise == 0) covered[3] = 1;
      end
      checked++;
      if (seen_data[k] != word_t'(expected))
        mtm_log::error($sformatf(
                       "%0s: read of QUEUE_WATERMARK[%0d] set up %0d cycles after the first beat %0s gave %0d, expected %0d",
                       restart ? "restart" : "read latency",
                       MapPorts + dest,
                       seen_setup[k] - c0,
                       restart ? "behind a restart" : "",
                       seen_data[k],
                       expected
                       ));
    end
    if (checked < 10) mtm_log::error($sformatf("latency trial %0d checked %0d reads", trial, checked));

    reg_write(MapEgressEn, word_t'(MapPortMask));
    drain();
  endtask

  // A clear is swept across the tlast of one frame. frame_out counts in the cycle t in which the
  // last beat is first presented, so a clear whose access phase is in t - 1 or earlier leaves 1
  // and a clear in t or later leaves 0.
  task automatic clear_sweep(int dest, int src);
    int unsigned addr = egr_addr(dest, CntFrameOut);
    int result[int];
    int gap;
    int distance;
    int last_counted;
    int first_cleared;
    longint start;
    longint written;
    word_t data;
    mtm_frame frame;
    mtm_apb_txn txn;

    // calibration run
    watch_clear();
    seen_on = 1;
    frame = send(src, port_bit(dest), 1'b0, 0, 64);
    env.model.directive[frame.id] = MustDeliver;
    wait_ingress_idle();
    start = env.now;
    drain(2000);
    seen_on = 0;
    if (seen_tail[dest].size() != 1) begin
      mtm_log::error("clear sweep: calibration frame not seen");
      return;
    end
    gap = int'(seen_tail[dest][0] - start);

    // the frame timing moves by a cycle or two from run to run, so every offset is tried thrice
    for (int run = 0; run < 63; run++) begin
      int offset = gap - 10 + run % 21;
      reg_write(addr, '0);
      watch_clear();
      seen_on = 1;
      frame = send(src, port_bit(dest), 1'b0, 0, 64);
      env.model.directive[frame.id] = MustDeliver;
      wait_ingress_idle();
      if (offset > 0) wait_cycles(offset);
      txn = queue_access(1'b1, addr, $urandom);
      while (!txn.done) @(posedge clk);
      drain(2000);
      seen_on = 0;
      reg_read(addr, data);
      written = -1;
      foreach (seen_setup[k]) if (seen_write[k] && seen_addr[k] == addr) written = seen_setup[k] + 1;
      if (seen_tail[dest].size() != 1 || written < 0) begin
        mtm_log::error("clear sweep: frame or clear not seen");
        continue;
      end
      distance = int'(written - seen_tail[dest][0]);
      if (data != word_t'(distance < 0))
        mtm_log::error($sformatf("clear sweep: frame_out %0d with the clear %0d cycles after tlast was first presented, expected %0d",
                                 data, distance, distance < 0));
      result[distance] = int'(data);
    end

    last_counted = -1000;
    first_cleared = 1000;
    foreach (result[d]) begin
      if (result[d] == 1 && d > last_counted) last_counted = d;
      if (result[d] == 0 && d < first_cleared) first_cleared = d;
    end
    $display("clear sweep of egress %0d frame_out over %0d distances: counted up to %0d, cleared from %0d cycles after tlast was first presented",
             dest, result.size(), last_counted, first_cleared);
    if (!result.exists(-1) || !result.exists(0))
      mtm_log::error("clear sweep: the cycle before tlast or the cycle of tlast not reached");
  endtask

  task automatic test_regs_latency();
    bit covered[4] = '{0, 0, 0, 0};
    map_build();
    set_stream(9, 1'b1, 200);
    for (int trial = 0; trial < 16; trial++) latency_trial(trial, trial % 2 == 1, trial / 2, covered);
    $display("boundary cycles covered: read %b%b restart %b%b", covered[0], covered[1], covered[2],
             covered[3]);
    if (!(covered[0] && covered[1] && covered[2] && covered[3]))
      mtm_log::error("the sweeps did not reach both cycles at each boundary");
    check_counters();

    // the sweep clears frame_out behind the back of the reference model, so it comes last
    clear_sweep(2, 6);
  endtask

  // reset in the middle of traffic, with every new register away from its reset value
  task automatic test_reset_regs();
    portmap_t held = port_bit(1) | port_bit(2);
    word_t data;
    bit slverr;
    int busy;
    int unsigned checks[$];
    mtm_apb_txn reads[$];
    mtm_apb_txn txn;

    map_build();
    reg_write(MapPoolCfg, 32'h0001_0000);
    reg_write(MapEgressEn, word_t'(all_but(held)));
    set_stream(1, 1'b1, MapMaxLength);
    for (int p = 0; p < MapPorts; p++) begin
      env.traffic[p] = new(p);
      env.traffic[p].add(make_flow(1'b0, 0, DestFixed, port_bit((p % 2 != 0) ? 1 : 2), 600,
                                   MapMaxLength));
      env.traffic[p].add(make_flow(1'b1, 1, DestFixed, port_bit((p + 3) % MapPorts), 200,
                                   MapMaxLength));
    end
    env.model.pool.strict = 0;
    wait_cycles(6000);
    map_access(1'b0, MapPoolStatus, '0, '0, data, slverr);
    if (data == 0) mtm_log::error("no pool segment held before the reset");
    map_access(1'b0, queue_mark_addr(1), '0, '0, data, slverr);
    if (data == 0) mtm_log::error("QUEUE_WATERMARK[1] still 0 before the reset");

    // Each port gets one long frame behind the one it is sending, so that a beat is offered in
    // the first cycle and nothing is reserved before the reads below.
    busy = 0;
    for (int p = 0; p < MapPorts; p++) busy += env.ingress[p].current != null;
    stop_traffic();
    wait_cycles(1);
    #5;
    for (int p = 0; p < MapPorts; p++) begin
      env.ingress[p].queue.delete();
      void'(send(p, port_bit((p + 5) % MapPorts), 1'b0, 0, MapMaxLength));
    end
    rst_ni = 1'b0;
    env.burst_after_reset = 1;
    foreach (map_regs[k])
      if (map_regs[k].kind == KindWatermark || map_regs[k].kind == KindPoolCfg ||
          map_regs[k].addr == MapPoolStatus || map_regs[k].addr == MapEgressEn)
        checks.push_back(map_regs[k].addr);
    foreach (checks[k]) begin
      txn = queue_access(1'b0, checks[k], '0);
      txn.check = 0;
      reads.push_back(txn);
    end
    wait_cycles(3);
    @(posedge clk);
    rst_ni <= 1'b1;
    while (env.in_reset) @(posedge clk);
    while (!reads[reads.size()-1].done) @(posedge clk);
    env.burst_after_reset = 0;
    $display("reset with %0d ingress ports inside a frame, first cycle out %0d", busy,
             env.first_cycle_out);
    if (reads[0].waits != 0) mtm_log::error("APB access in the first cycle out of reset not ready");
    if (env.first_cycle_beats != '1)
      mtm_log::error($sformatf("first cycle out of reset accepted beats only on ports %b",
                               env.first_cycle_beats));
    map_reset_model();
    foreach (reads[k])
      if (reads[k].slverr || reads[k].rdata != map_expect[checks[k]])
        mtm_log::error($sformatf("read 0x%04x (%0s) after reset in traffic: %08x slverr %b, expected %08x",
                                 checks[k], map_name(checks[k]), reads[k].rdata, reads[k].slverr,
                                 map_expect[checks[k]]));

    // traffic again
    for (int p = 0; p < MapPorts; p++) void'(send(p, port_bit((p + 5) % MapPorts), 1'b0, 0, 200));
    drain();
    check_counters();
  endtask

  // register writes that meet a first beat
  localparam int MeetEnable = 0;
  localparam int MeetStream = 1;
  localparam int MeetLength = 2;
  localparam int MeetStreamIndex = 21;

  int meet_seen[int];
  int meet_totals[IngCounters];

  function automatic string meet_name(int kind);
    case (kind)
      MeetEnable: return "INGRESS_EN";
      MeetStream: return "STREAM enable";
      default: return "STREAM length";
    endcase
  endfunction

  function automatic int meet_key(int kind, int distance);
    return 1000 * kind + distance;
  endfunction

  task automatic expect_meet_counter(string what, int src, int index);
    word_t data;
    reg_read(ing_addr(src, index), data);
    if (data != word_t'(meet_totals[index]))
      mtm_log::error($sformatf("%0s: ingress %0d %0s is %0d, expected %0d", what, src,
                               ing_counter_name(index), data, meet_totals[index]));
  endtask

  // The write completes in cycle w (setup + 1) and the first beat is taken in cycle c0. The
  // frame uses the value before the write when w >= c0 and the written value when w < c0.
  task automatic meet_trial(int kind, int src, int dest, int lead);
    int unsigned addr = (kind == MeetEnable) ? MapIngressEn : MapStream + 4 * MeetStreamIndex;
    word_t kept;
    word_t written_value;
    bit cls = kind != MeetEnable;
    int length = (kind == MeetLength) ? 200 : 96;
    int distance;
    bit old_value;
    longint written;
    string what;
    mtm_frame frame;
    mtm_apb_txn txn;

    case (kind)
      MeetEnable: begin
        kept = MapPortMask;
        written_value = MapPortMask & ~word_t'(port_bit(src));
      end
      MeetStream: begin
        kept = stream_value(1'b1, MapMaxLength, '0);
        written_value = stream_value(1'b0, MapMaxLength, '0);
      end
      default: begin
        kept = stream_value(1'b1, MapMaxLength, '0);
        written_value = stream_value(1'b1, MapMinLength, '0);
      end
    endcase
    $display("%0s trial, write queued %0d cycles after the frame", meet_name(kind), lead);
    reg_write(addr, kept);
    wait_cycles(8);

    watch_clear();
    seen_on = 1;
    if (lead < 0) begin
      txn = queue_access(1'b1, addr, written_value);
      wait_cycles(-lead);
      frame = send(src, port_bit(dest), cls, MeetStreamIndex, length);
    end else begin
      frame = send(src, port_bit(dest), cls, MeetStreamIndex, length);
      wait_cycles(lead);
      txn = queue_access(1'b1, addr, written_value);
    end
    while (!txn.done) @(posedge clk);
    wait_ingress_idle();
    wait_cycles(4);
    seen_on = 0;
    reg_write(addr, kept);
    drain(1500);

    written = -1;
    foreach (seen_setup[k]) if (seen_write[k] && seen_addr[k] == addr) written = seen_setup[k] + 1;
    if (seen_first[src].size() != 1 || written < 0) begin
      mtm_log::error($sformatf("%0s trial lead %0d: %0d first beats, write seen %b",
                               meet_name(kind), lead, seen_first[src].size(), written >= 0));
      return;
    end
    distance  = int'(written - seen_first[src][0]);
    old_value = distance >= 0;
    if (!meet_seen.exists(meet_key(kind, distance))) meet_seen[meet_key(kind, distance)] = 0;
    meet_seen[meet_key(kind, distance)]++;

    // outcome by the value the first beat saw
    case (kind)
      MeetEnable: meet_totals[CntFrameIn] += old_value;
      MeetStream: begin
        if (old_value) meet_totals[CntFrameIn]++;
        else meet_totals[CntBadStream]++;
      end
      default: begin
        meet_totals[CntFrameIn]++;
        if (!old_value) meet_totals[CntTruncated]++;
      end
    endcase
    what = $sformatf("%0s write %0d cycles after the first beat", meet_name(kind), distance);
    $display("%0s write completes %0d cycles after the first beat, the frame sees the %0s value",
             meet_name(kind), distance, old_value ? "old" : "new");
    expect_meet_counter(what, src, CntFrameIn);
    expect_meet_counter(what, src, CntBadStream);
    expect_meet_counter(what, src, CntTruncated);
  endtask

  // A clear is swept across the tlast of a best-effort runt while the counter holds at least 1.
  // The runt counts in t + 2 for a tlast in t, so a clear whose access phase is in t + 1 or
  // earlier leaves 1 and a clear in t + 2 or later leaves 0. A 2 shows an increment that won
  // over a clear in the same cycle.
  task automatic runt_clear_sweep(int src, int dest);
    int unsigned addr = ing_addr(src, CntRunt);
    int result[int];
    int distance;
    int last_counted;
    int first_cleared;
    longint written;
    word_t count;
    word_t data;
    mtm_apb_txn txn;

    for (int run = 0; run < 96; run++) begin
      int lead = 16 + run % 48;

      reg_read(addr, count);
      void'(send(src, port_bit(dest), 1'b0, 0, 60));
      wait_ingress_idle();
      wait_reg("runt ahead of the sweep", addr, count + 1, 600);

      watch_clear();
      seen_on = 1;
      void'(send(src, port_bit(dest), 1'b0, 0, 60));
      wait_cycles(lead);
      txn = queue_access(1'b1, addr, $urandom);
      while (!txn.done) @(posedge clk);
      wait_ingress_idle();
      wait_cycles(60);
      seen_on = 0;
      reg_read(addr, data);

      written = -1;
      foreach (seen_setup[k]) if (seen_write[k] && seen_addr[k] == addr) written = seen_setup[k] + 1;
      if (seen_in_last[src].size() != 1 || written < 0) begin
        mtm_log::error("runt clear sweep: runt or clear not seen");
        continue;
      end
      distance = int'(written - seen_in_last[src][0]);
      if (data != word_t'(distance <= 1))
        mtm_log::error($sformatf(
                       "runt clear sweep: runt counter %0d with the clear %0d cycles after tlast, counter %0d before, expected %0d",
                       data, distance, count + 1, distance <= 1));
      result[distance] = int'(data);
    end

    last_counted = -1000;
    first_cleared = 1000;
    foreach (result[d]) begin
      if (result[d] == 1 && d > last_counted) last_counted = d;
      if (result[d] == 0 && d < first_cleared) first_cleared = d;
    end
    $display("clear sweep of ingress %0d runt over %0d distances: counted up to %0d, cleared from %0d cycles after tlast",
             src, result.size(), last_counted, first_cleared);
    if (!result.exists(1) || !result.exists(2))
      mtm_log::error("runt clear sweep: the clears 1 and 2 cycles after tlast not reached");
  endtask

  task automatic test_regs_meet(int kind);
    int src = 4;
    int dest = 5;

    map_build();
    env.model.no_loss = 1;
    foreach (meet_totals[i]) meet_totals[i] = 0;
    set_stream(MeetStreamIndex, 1'b1, MapMaxLength);
    for (int round = 0; round < 2; round++)
      for (int lead = -4; lead <= 3; lead++) meet_trial(kind, src, dest, lead);

    foreach (meet_seen[key])
      $display("write %0d cycles after the first beat: %0d trials", key - 1000 * kind, meet_seen[key]);
    if (!meet_seen.exists(meet_key(kind, -1)) || !meet_seen.exists(meet_key(kind, 0)))
      mtm_log::error($sformatf("%0s: the sweep missed the cycle before or the cycle of the first beat",
                               meet_name(kind)));
    check_counters();
  endtask

  // the sweep clears behind the back of the reference model, so every counter is cleared after it
  task automatic test_regs_clear_runt();
    map_build();
    runt_clear_sweep(6, 7);
    clear_counters();
    check_counters();
  endtask

  // the three sweeps and the clear sweep in one run, the order in which the guard assertion of
  // egress 5 fired
  task automatic test_regs_same_cycle();
    map_build();
    env.model.no_loss = 1;
    foreach (meet_totals[i]) meet_totals[i] = 0;
    set_stream(MeetStreamIndex, 1'b1, MapMaxLength);
    for (int kind = MeetEnable; kind <= MeetLength; kind++)
      for (int round = 0; round < 2; round++)
        for (int lead = -4; lead <= 3; lead++) meet_trial(kind, 4, 5, lead);
    check_counters();
    runt_clear_sweep(6, 7);
    clear_counters();
    check_counters();
  endtask

  // causes that need a particular sequence
  task automatic test_counters_cases();
    int sched_full;
    word_t data;
    mtm_frame frame;

    map_build();
    set_stream(1, 1'b1, MapMaxLength);

    // errored scheduled frame that also underruns
    frame = send(6, port_bit(7), 1'b1, 1, 600);
    frame.stall_beat = 40;
    frame.stall_cycles = 80;
    frame.fcs_error = 1;
    env.model.directive[frame.id] = MustDeliver;
    drain();
    expect_counter(1'b0, 6, CntFcsError, 1);
    expect_counter(1'b1, 7, CntCtErrored, 1);
    expect_counter(1'b1, 7, CntUnderrun, 1);
    expect_counter(1'b1, 7, CntCtSkipped, 0);
    expect_counter(1'b1, 7, CntFrameOut, 1);
    if (env.egress[7].underrun_frames != 1)
      mtm_log::error($sformatf("errored and stalled frame: %0d underrun frames seen, expected 1",
                               env.egress[7].underrun_frames));

    // Short scheduled frames back to back at one beat a cycle, each arriving while the one
    // before waits for the final header of its predecessor. The cycle of that header write is
    // not given, so the drops are checked against the frames missing and not predicted.
    for (int round = 0; round < 4; round++) begin
      frame = send(2, port_bit(3), 1'b1, 1, 64);
      frame.word_ps = CyclePs;
      frame.gap_ps = -GapBytes * BytePs;
      env.model.directive[frame.id] = MustDeliver;
      for (int k = 0; k < 4; k++) begin
        frame = send(2, port_bit(3), 1'b1, 1, 8 + 4 * (round % 2));
        frame.word_ps = CyclePs;
        frame.gap_ps = -GapBytes * BytePs;
      end
      drain(1500);
    end
    reg_read(ing_addr(2, CntSchedFull), data);
    sched_full = int'(data);
    $display("ingress 2 sched_full %0d after 16 runts behind 4 scheduled frames", sched_full);
    check_counters();
  endtask

  // multicast counters against a count of every counter

  int ring_ing[MapPorts][MapIngCounters];
  int ring_egr[MapPorts][MapEgrCounters];

  function automatic void ring_counts_reset();
    foreach (ring_ing[p, i]) ring_ing[p][i] = (i == CntResetDiscard);
    foreach (ring_egr[p, i]) ring_egr[p][i] = 0;
  endfunction

  function automatic void ring_count_out(portmap_t ports);
    for (int p = 0; p < MapPorts; p++) if (ports[p]) ring_egr[p][CntFrameOut]++;
  endfunction

  function automatic void ring_count_mc(portmap_t ports);
    for (int p = 0; p < MapPorts; p++) if (ports[p]) ring_egr[p][CntMcDrop]++;
  endfunction

  task automatic expect_ring_counts(string what);
    word_t data;
    for (int p = 0; p < MapPorts; p++) begin
      for (int i = 0; i < MapIngCounters; i++) begin
        reg_read(ing_addr(p, i), data);
        if (data != word_t'(ring_ing[p][i]))
          mtm_log::error($sformatf("%0s: ingress %0d %0s is %0d, expected %0d", what, p,
                                   ing_counter_name(i), data, ring_ing[p][i]));
      end
      for (int i = 0; i < MapEgrCounters; i++) begin
        reg_read(egr_addr(p, i), data);
        if (data != word_t'(ring_egr[p][i]))
          mtm_log::error($sformatf("%0s: egress %0d %0s is %0d, expected %0d", what, p,
                                   egr_counter_name(i), data, ring_egr[p][i]));
      end
    end
  endtask

  // a multicast frame whose copies go to deliver, and whose other destinations count mc_drop
  function automatic mtm_frame mc_send(int src, portmap_t dest, portmap_t deliver, int length);
    mtm_frame frame = send(src, dest, 1'b0, 0, length);
    mc_expect(frame, deliver, dest & ~deliver);
    ring_ing[src][CntFrameIn] += deliver != '0;
    ring_count_out(deliver);
    ring_count_mc(dest & ~deliver);
    return frame;
  endfunction

  // a multicast frame dropped whole at its source
  function automatic mtm_frame mc_send_dropped(int src, portmap_t dest, int length);
    mtm_frame frame = send(src, dest, 1'b0, 0, length);
    mc_expect(frame, '0, dest);
    ring_ing[src][CntRingDrop]++;
    return frame;
  endfunction

  function automatic mtm_frame unicast_send(int src, int dst, int words);
    mtm_frame frame = send_words(src, dst, words);
    ring_ing[src][CntFrameIn]++;
    ring_egr[dst][CntFrameOut]++;
    return frame;
  endfunction

  // Every cause of the Errors table for a multicast frame, with every counter of every port
  // compared with a count after each step. A destination that has no room for its reference
  // also has U = 1024 in the product builds, because SegWords equals the reference limit, so
  // the two causes are driven together.
  task automatic test_counters_ring();
    int src = 1;
    int a = 2;
    int b = 3;
    int c = 4;
    int limited = 5;
    int full = 6;
    int fill_limited = 7;
    int fill_full = 0;
    int ring_words;
    int room;
    int extra = 3;
    int words;
    int descs;
    portmap_t pair = port_bit(a) | port_bit(b);
    mtm_frame frame;

    map_build();
    env.model.no_loss = 1;
    env.model.mc_loss_allowed = 1;
    ring_counts_reset();
    set_stream(1, 1'b1, MapMaxLength);

    // ingress checks ahead of the ring
    frame = send(src, pair, 1'b0, 0, 200);
    frame.fcs_error = 1;
    ring_ing[src][CntFcsError]++;
    void'(send(src, pair, 1'b0, 0, MapMinLength - 4));
    ring_ing[src][CntRunt]++;
    void'(send(src, pair, 1'b0, 0, MapMaxLength + 8));
    ring_ing[src][CntOversize]++;
    frame = send(src, pair, 1'b0, 0, 200);
    frame.bad_keep_beat = 5;
    frame.bad_keep = 4'b0111;
    ring_ing[src][CntBadTkeep]++;
    void'(send(src, pair, 1'b1, 1, 200));
    ring_ing[src][CntBadDest]++;
    void'(send(src, '0, 1'b0, 0, 200));
    ring_ing[src][CntBadDest]++;
    frame = mc_send(src, pair | port_bit(src), pair | port_bit(src), 300);
    wait_ingress_idle();
    reg_write(MapIngressEn, MapPortMask & ~word_t'(port_bit(src)));
    void'(send(src, pair, 1'b0, 0, 100));
    wait_ingress_idle();
    wait_cycles(8);
    reg_write(MapIngressEn, MapPortMask);
    drain();
    expect_ring_counts("multicast frames at the ingress checks");

    // ring off, ahead of a disabled destination
    ring_config(RingSizeOff);
    egress_enable(~port_bit(a));
    void'(mc_send_dropped(src, pair, 100));
    void'(mc_send_dropped(src, port_bit(b) | port_bit(c), 300));
    void'(mc_send_dropped(src, port_bit(a) | port_bit(c), 64));
    void'(unicast_send(src, b, 30));
    drain(1000);
    expect_ring_counts("ring off");
    egress_enable('1);
    ring_config(RingSizeFull);

    // destinations disabled in EGRESS_EN, one of two and both
    egress_enable(~(port_bit(a) | port_bit(c)));
    void'(mc_send(src, pair, port_bit(b), 100));
    void'(mc_send(src, port_bit(b) | port_bit(c), port_bit(b), 120));
    void'(mc_send(src, port_bit(a) | port_bit(c), '0, 140));
    drain(1000);
    expect_ring_counts("destinations disabled");
    egress_enable('1);

    // 764 fixed words and a 259-word detour make U = 1023 with room left in the pool segment
    reg_write(queue_mark_addr(limited), '0);
    stall_egress(port_bit(limited));
    void'(unicast_send(fill_limited, limited, 382));
    void'(unicast_send(fill_limited, limited, 382));
    void'(unicast_send(fill_limited, limited, 259));
    wait_ingress_idle();
    wait_counter(1'b0, fill_limited, CntFrameIn, ring_ing[fill_limited][CntFrameIn]);
    void'(mc_send(src, port_bit(limited) | port_bit(b), port_bit(limited) | port_bit(b), 100));
    void'(mc_send(src, port_bit(limited) | port_bit(c), port_bit(c), 120));
    wait_ingress_idle();
    wait_counter(1'b1, limited, CntMcDrop, ring_egr[limited][CntMcDrop]);
    wait_counter(1'b0, src, CntFrameIn, ring_ing[src][CntFrameIn]);
    expect_reg("queue at the reference limit", queue_mark_addr(limited), 1024);
    expect_reg("queue at the reference limit", MapPoolStatus, 1);

    // 1023 fixed words with the pool off, one reference fits and the next has neither room nor
    // an occupancy below the limit
    reg_write(queue_mark_addr(full), '0);
    pool_config(0, 717);
    stall_egress(port_bit(limited) | port_bit(full));
    void'(unicast_send(fill_full, full, 382));
    void'(unicast_send(fill_full, full, 382));
    void'(unicast_send(fill_full, full, 259));
    wait_ingress_idle();
    wait_counter(1'b0, fill_full, CntFrameIn, ring_ing[fill_full][CntFrameIn]);
    void'(mc_send(src, port_bit(full) | port_bit(b), port_bit(full) | port_bit(b), 100));
    void'(mc_send(src, port_bit(full) | port_bit(b), port_bit(b), 120));
    void'(mc_send(src, port_bit(full) | port_bit(limited), '0, 140));
    wait_ingress_idle();
    wait_counter(1'b1, full, CntMcDrop, ring_egr[full][CntMcDrop]);
    wait_counter(1'b1, limited, CntMcDrop, ring_egr[limited][CntMcDrop]);
    wait_counter(1'b0, src, CntFrameIn, ring_ing[src][CntFrameIn]);
    expect_reg("fixed segment full", queue_mark_addr(full), 1024);
    expect_ring_status(RingSizeFull, 1'b0, 1'b0);
    stall_egress('0);
    pool_config(1, 717);
    drain();
    wait_ring_empty();
    expect_ring_counts("reference limit and room");

    // the half ring filled behind one stalled destination, then a frame for a disabled one
    ring_config(RingSizeHalf);
    expect_ring_status(RingSizeHalf, 1'b1, 1'b1);
    reg_write(MapRingWatermark, $urandom);
    reg_write(MapDescWatermark, $urandom);
    ring_marks(words, descs);
    if (words != 0 || descs != 0)
      mtm_log::error($sformatf("ring watermarks %0d words and %0d descriptors after a restart on an empty ring",
                               words, descs));
    ring_words = ring_banks_of(RingSizeHalf) * int'(BankWords);
    room = (ring_words - be_words(MapMaxLength)) / be_words(MapMinLength);
    stall_egress(port_bit(a));
    void'(mc_send(src, pair, pair, MapMaxLength));
    wait_ingress_idle();
    wait_counter(1'b0, src, CntFrameIn, ring_ing[src][CntFrameIn]);
    for (int i = 0; i < room + extra; i++) begin
      if (i < room) void'(mc_send(src, pair, pair, MapMinLength));
      else void'(mc_send_dropped(src, pair, MapMinLength));
    end
    wait_ingress_idle();
    wait_counter(1'b0, src, CntFrameIn, ring_ing[src][CntFrameIn], 40000);
    egress_enable(~port_bit(c));
    void'(mc_send_dropped(src, port_bit(c) | port_bit(b), MapMinLength));
    wait_ingress_idle();
    wait_counter(1'b0, src, CntRingDrop, ring_ing[src][CntRingDrop]);
    ring_marks(words, descs);
    $display("half ring of %0d words full with %0d frames: watermark %0d words, %0d descriptors",
             ring_words, room + 1, words, descs);
    if (words != be_words(MapMaxLength) + room * be_words(MapMinLength) || descs != room + 1)
      mtm_log::error($sformatf("full ring: watermark %0d words and %0d descriptors, expected %0d and %0d",
                               words, descs, be_words(MapMaxLength) + room * be_words(MapMinLength),
                               room + 1));
    expect_ring_status(RingSizeHalf, 1'b0, 1'b0);
    egress_enable('1);
    stall_egress('0);
    drain();
    wait_ring_empty();
    expect_ring_counts("ring full");

    // peaks kept after the drain, then restarted
    expect_reg("ring watermark after the drain", MapRingWatermark,
               be_words(MapMaxLength) + room * be_words(MapMinLength));
    expect_reg("descriptor watermark after the drain", MapDescWatermark, room + 1);
    reg_write(MapRingWatermark, '1);
    reg_write(MapDescWatermark, '1);
    expect_reg("ring watermark restarted", MapRingWatermark, 0);
    expect_reg("descriptor watermark restarted", MapDescWatermark, 0);
    ring_config(RingSizeFull);
    check_counters();
  endtask

  // Restarts of RING_WATERMARK or DESC_WATERMARK, each followed at once by a read, swept across
  // the reservation of one multicast frame. The read right after a restart shows the value of
  // the cycle before the restart completed, which is either the occupancy before the frame or
  // after it. The earlier peak lies above both, so a restart that is not taken shows.
  int mark_turns[string][int];

  task automatic ring_mark_trial(int trial, int src, portmap_t pair, portmap_t stalled,
                                 ref int in_count);
    bit desc = trial % 2 != 0;
    int unsigned addr = desc ? MapDescWatermark : MapRingWatermark;
    string name = desc ? "DESC_WATERMARK" : "RING_WATERMARK";
    int length = MapMinLength + 4 * (31 - trial);
    int low = desc ? 1 : be_words(MapMaxLength);
    int high = desc ? 2 : be_words(MapMaxLength) + be_words(length);
    int value;
    int distance;
    int last_low = -1000;
    int first_high = 1000;
    int checked = 0;
    longint last_in;
    longint start;
    word_t data;
    mtm_frame head;
    mtm_apb_txn last;

    // the next frame of the port is reserved once its writer has stored this one, which the
    // destination that is not stalled shows by sending it
    stall_egress(stalled);
    head = send(src, pair, 1'b0, 0, MapMaxLength);
    mc_must_deliver(head);
    in_count++;
    wait_ingress_idle();
    wait_counter(1'b0, src, CntFrameIn, in_count);
    start = env.now;
    while (!(env.model.mc_by_id.exists(head.id) &&
             (env.model.mc_by_id[head.id].sent & ~stalled) != '0)) begin
      if (env.now > start + 4000) begin
        mtm_log::error($sformatf("%0s trial %0d: the held frame never left the free destination",
                                 name, trial));
        break;
      end
      @(posedge clk);
    end
    wait_cycles(8);

    watch_clear();
    seen_on = 1;
    for (int k = 0; k < 48; k++) begin
      void'(queue_access(1'b1, addr, $urandom));
      last = queue_access(1'b0, addr, '0);
    end
    wait_cycles(4 + (trial / 2) % 4);
    mc_must_deliver(send(src, pair, 1'b0, 0, length));
    in_count++;
    while (!last.done) @(posedge clk);
    wait_cycles(2);
    seen_on = 0;
    reg_read(addr, data);
    if (data != word_t'(high))
      mtm_log::error($sformatf("%0s reads %0d after the sweep, expected %0d", name, data, high));

    if (seen_in_last[src].size() != 1 || seen_setup.size() != seen_data.size()) begin
      mtm_log::error($sformatf("%0s trial %0d: %0d last beats, %0d setups, %0d responses", name,
                               trial, seen_in_last[src].size(), seen_setup.size(),
                               seen_data.size()));
      return;
    end
    last_in = seen_in_last[src][0];
    for (int k = 0; k + 1 < seen_setup.size(); k++) begin
      if (!seen_write[k] || seen_addr[k] != addr || seen_write[k+1] || seen_addr[k+1] != addr ||
          seen_setup[k+1] != seen_setup[k] + 2)
        continue;
      value = int'(seen_data[k+1]);
      distance = int'(seen_setup[k] - last_in);
      checked++;
      if (value == low) begin
        if (first_high != 1000)
          mtm_log::error($sformatf("%0s: %0d again %0d cycles after the last beat, after %0d at %0d",
                                   name, value, distance, high, first_high));
        last_low = distance;
      end else if (value == high) begin
        if (distance <= 0)
          mtm_log::error($sformatf("%0s: %0d from a restart %0d cycles after the last beat, before the frame was complete",
                                   name, value, distance));
        if (first_high == 1000) first_high = distance;
      end else begin
        mtm_log::error($sformatf("%0s: read after a restart %0d cycles after the last beat gave %0d, expected %0d or %0d",
                                 name, distance, value, low, high));
      end
    end
    if (checked < 40 || last_low == -1000 || first_high == 1000)
      mtm_log::error($sformatf("%0s trial %0d: %0d restarts read, last low %0d, first high %0d",
                               name, trial, checked, last_low, first_high));
    else mark_turns[name][first_high]++;

    stall_egress('0);
    drain();
    wait_ring_empty();
  endtask

  task automatic test_regs_ring_marks();
    int src = 1;
    portmap_t pair = port_bit(2) | port_bit(3);
    int in_count = 0;
    int words;
    int descs;
    int peak_words;

    map_build();
    env.model.no_loss = 1;

    // a peak above every value of the sweep
    stall_egress(port_bit(2));
    mc_must_deliver(send(src, pair, 1'b0, 0, MapMaxLength));
    for (int k = 0; k < 4; k++) mc_must_deliver(send(src, pair, 1'b0, 0, 300));
    in_count += 5;
    wait_ingress_idle();
    wait_counter(1'b0, src, CntFrameIn, in_count);
    peak_words = be_words(MapMaxLength) + 4 * be_words(300);
    ring_marks(words, descs);
    if (words != peak_words || descs != 5)
      mtm_log::error($sformatf("five frames held: watermark %0d words and %0d descriptors, expected %0d and 5",
                               words, descs, peak_words));
    stall_egress('0);
    drain();
    wait_ring_empty();
    ring_marks(words, descs);
    if (words != peak_words || descs != 5)
      mtm_log::error($sformatf("peak after the drain: %0d words and %0d descriptors, expected %0d and 5",
                               words, descs, peak_words));

    for (int trial = 0; trial < 24; trial++)
      ring_mark_trial(trial, src, pair, port_bit(2), in_count);
    foreach (mark_turns[name, d])
      $display("%0s: first read of the new occupancy %0d cycles after the last beat in %0d trials",
               name, d, mark_turns[name][d]);
    ring_finish();
  endtask

  // A RING_CFG write of another size swept across the reservation of a multicast frame while
  // one destination is stalled. A write decided first is taken and the frame is decided under
  // the new size. A write decided after the frame finds a descriptor in use and is refused. The
  // two must turn once over the sweep.
  task automatic test_regs_ring_meet();
    int src = 1;
    portmap_t pair = port_bit(2) | port_bit(3);
    int sizes[2] = '{RingSizeOff, RingSizeHalf};
    int gap;
    int distance;
    int ring_drop;
    int frame_in;
    int now_drop;
    int now_in;
    int size_now;
    bit taken;
    int last_taken[2];
    int first_refused[2];
    int outcome[2][int];
    portmap_t sent;
    longint start;
    longint setup;
    word_t data;
    mtm_frame frame;
    mtm_apb_txn txn;

    map_build();
    env.model.no_loss = 1;
    env.model.mc_loss_allowed = 1;
    // the pool model does not follow a size change inside a decision window
    env.model.pool.strict = 0;

    // calibration
    watch_clear();
    seen_on = 1;
    start = env.now;
    mc_must_deliver(send(src, pair, 1'b0, 0, 100));
    wait_ingress_idle();
    seen_on = 0;
    drain(1000);
    gap = int'(seen_in_last[src][0] - start);
    read_counter(1'b0, src, CntRingDrop, ring_drop);
    read_counter(1'b0, src, CntFrameIn, frame_in);

    foreach (sizes[kind]) begin
      last_taken[kind] = -1000;
      first_refused[kind] = 1000;
      for (int run = 0; run < 34; run++) begin
        int lead = gap - 8 + run % 17;
        stall_egress(port_bit(2));
        watch_clear();
        seen_on = 1;
        frame = send(src, pair, 1'b0, 0, 100);
        wait_cycles(lead);
        txn = queue_access(1'b1, MapRingCfg, word_t'(sizes[kind]));
        while (!txn.done) @(posedge clk);
        wait_ingress_idle();
        wait_cycles(20);
        seen_on = 0;
        taken = !txn.slverr;
        setup = -1;
        foreach (seen_setup[k]) if (seen_write[k] && seen_addr[k] == MapRingCfg) setup = seen_setup[k];
        if (seen_in_last[src].size() != 1 || setup < 0) begin
          mtm_log::error("RING_CFG sweep: frame or write not seen");
          continue;
        end
        distance = int'(setup - seen_in_last[src][0]);
        reg_read(MapRingStatus, data);
        size_now = int'(data[1:0]);
        stall_egress('0);
        drain(1000);
        wait_ring_empty();
        read_counter(1'b0, src, CntRingDrop, now_drop);
        read_counter(1'b0, src, CntFrameIn, now_in);
        sent = env.model.mc_by_id.exists(frame.id) ? env.model.mc_by_id[frame.id].sent : '0;

        // the outcomes the specification allows
        if (taken && sizes[kind] == RingSizeOff) begin
          if (now_drop != ring_drop + 1 || now_in != frame_in || sent != '0 || size_now != RingSizeOff)
            mtm_log::error($sformatf("RING_CFG SIZE 0 taken %0d cycles after the last beat: ring_drop +%0d, frame_in +%0d, copies %b, SIZE %0d, expected a ring drop under SIZE 0",
                                     distance, now_drop - ring_drop, now_in - frame_in, sent, size_now));
        end else if (taken) begin
          if (now_drop != ring_drop || now_in != frame_in + 1 || sent != pair || size_now != sizes[kind])
            mtm_log::error($sformatf("RING_CFG SIZE %0d taken %0d cycles after the last beat: ring_drop +%0d, frame_in +%0d, copies %b, SIZE %0d",
                                     sizes[kind], distance, now_drop - ring_drop, now_in - frame_in,
                                     sent, size_now));
        end else begin
          if (now_drop != ring_drop || now_in != frame_in + 1 || sent != pair || size_now != RingSizeFull)
            mtm_log::error($sformatf("RING_CFG SIZE %0d refused %0d cycles after the last beat: ring_drop +%0d, frame_in +%0d, copies %b, SIZE %0d, expected the frame under SIZE 2",
                                     sizes[kind], distance, now_drop - ring_drop, now_in - frame_in,
                                     sent, size_now));
        end
        ring_drop = now_drop;
        frame_in = now_in;
        if (outcome[kind].exists(distance) && outcome[kind][distance] != int'(taken))
          mtm_log::error($sformatf("RING_CFG SIZE %0d %0d cycles after the last beat: taken and refused in different runs",
                                   sizes[kind], distance));
        outcome[kind][distance] = int'(taken);
        if (taken && distance > last_taken[kind]) last_taken[kind] = distance;
        if (!taken && distance < first_refused[kind]) first_refused[kind] = distance;
        if (size_now != RingSizeFull) ring_config(RingSizeFull);
      end
      $display("RING_CFG SIZE %0d against a multicast frame over %0d distances: taken up to %0d, refused from %0d cycles after its last beat",
               sizes[kind], outcome[kind].size(), last_taken[kind], first_refused[kind]);
      if (last_taken[kind] == -1000 || first_refused[kind] == 1000)
        mtm_log::error($sformatf("RING_CFG SIZE %0d sweep did not reach both outcomes", sizes[kind]));
      else if (last_taken[kind] > first_refused[kind])
        mtm_log::error($sformatf("RING_CFG SIZE %0d sweep does not turn once from taken to refused",
                                 sizes[kind]));
    end
    ring_finish();
  endtask

  // RING_STATUS read every other cycle across the life of one minimum multicast frame. With no
  // pool segment held CHANGE equals EMPTY. EMPTY falls once, not before the decision can have
  // been made, and rises once, not before the cycle after the descriptor can have been freed
  // (the first beat presented at every destination in cycle P gives a free descriptor from
  // P + 3 at the earliest, seen by a read set up in P + 4).
  task automatic test_regs_ring_status();
    int src = 1;
    portmap_t pair = port_bit(2) | port_bit(3);
    int sizes[3] = '{RingSizeFull, RingSizeHalf, RingSizeOff};
    int phase;
    int state;
    int fall;
    int rise;
    int min_fall[3];
    int min_rise[3];
    longint last_in;
    longint present;
    word_t value;
    mtm_frame frame;
    mtm_apb_txn last;

    map_build();
    env.model.no_loss = 1;
    env.model.mc_loss_allowed = 1;
    foreach (sizes[kind]) begin
      min_fall[kind] = 1000;
      min_rise[kind] = 1000;
      ring_config(sizes[kind]);
      for (int trial = 0; trial < 8; trial++) begin
        phase = trial % 2;
        watch_clear();
        seen_on = 1;
        for (int k = 0; k < 120; k++) last = queue_access(1'b0, MapRingStatus, '0);
        wait_cycles(6 + phase);
        frame = send(src, pair, 1'b0, 0, MapMinLength + 4 * trial);
        if (sizes[kind] == RingSizeOff) mc_expect(frame, '0, pair);
        else mc_must_deliver(frame);
        while (!last.done) @(posedge clk);
        wait_cycles(2);
        seen_on = 0;
        drain(1000);

        if (seen_in_last[src].size() != 1 || seen_setup.size() != seen_data.size() ||
            (sizes[kind] != RingSizeOff && (seen_present[2].size() != 1 || seen_present[3].size() != 1))) begin
          mtm_log::error($sformatf("RING_STATUS trial %0d at SIZE %0d: %0d last beats, %0d and %0d frame starts, %0d setups, %0d responses",
                                   trial, sizes[kind], seen_in_last[src].size(), seen_present[2].size(),
                                   seen_present[3].size(), seen_setup.size(), seen_data.size()));
          continue;
        end
        last_in = seen_in_last[src][0];
        present = -1;
        if (sizes[kind] != RingSizeOff)
          present = (seen_present[2][0] > seen_present[3][0]) ? seen_present[2][0] : seen_present[3][0];

        // EMPTY 1, then 0, then 1 again
        state = 0;
        fall = 1000;
        rise = 1000;
        foreach (seen_setup[k]) begin
          value = seen_data[k];
          if (value[31:4] != 0 || int'(value[1:0]) != sizes[kind] || value[2] != value[3]) begin
            mtm_log::error($sformatf("RING_STATUS %08x read %0d cycles after the last beat at SIZE %0d, CHANGE must equal EMPTY",
                                     value, seen_setup[k] - last_in, sizes[kind]));
            continue;
          end
          if (state == 0 && !value[3]) begin
            state = 1;
            fall = int'(seen_setup[k] - last_in);
          end else if (state == 1 && value[3]) begin
            state = 2;
            rise = int'(seen_setup[k] - present);
          end else if (state == 2 && !value[3]) begin
            mtm_log::error($sformatf("RING_STATUS.EMPTY falls twice at SIZE %0d", sizes[kind]));
            state = 3;
          end
        end
        if (sizes[kind] == RingSizeOff) begin
          if (state != 0) mtm_log::error("RING_STATUS.EMPTY fell with the ring off");
          continue;
        end
        if (state != 2) begin
          mtm_log::error($sformatf("RING_STATUS trial %0d at SIZE %0d: EMPTY did not fall and rise once",
                                   trial, sizes[kind]));
          continue;
        end
        if (fall < 4)
          mtm_log::error($sformatf("RING_STATUS.EMPTY 0 in a read %0d cycles after the last beat, before a decision can be in use",
                                   fall));
        if (rise < 4)
          mtm_log::error($sformatf("RING_STATUS.EMPTY 1 in a read %0d cycles after the last first beat, before the descriptor can be free",
                                   rise));
        if (fall < min_fall[kind]) min_fall[kind] = fall;
        if (rise < min_rise[kind]) min_rise[kind] = rise;
      end
      wait_ring_empty();
      $display("RING_STATUS at SIZE %0d: EMPTY first 0 %0d cycles after the last beat, first 1 again %0d cycles after the later first beat",
               sizes[kind], min_fall[kind], min_rise[kind]);
    end
    ring_config(RingSizeFull);
    ring_finish();
  endtask

  // reset while multicast frames are in the ring and a descriptor is held by a stalled port
  task automatic test_reset_ring();
    int stalled = 2;
    word_t data;
    bit slverr;
    int unsigned checks[$];
    mtm_apb_txn reads[$];
    mtm_apb_txn txn;
    mtm_frame frame;

    map_build();
    env.model.pool.strict = 0;
    env.model.mc_loss_allowed = 1;
    ring_config(RingSizeHalf);
    stall_egress(port_bit(stalled));
    for (int p = 0; p < MapPorts; p++) begin
      env.traffic[p] = new(p);
      env.traffic[p].load_percent = 50;
      env.traffic[p].add(make_flow(1'b0, 0, DestFixed,
                                   port_bit(stalled) | port_bit((p + 1) % MapPorts) |
                                   port_bit((p + 4) % MapPorts), 64, 600));
      env.traffic[p].add(make_flow(1'b0, 0, DestFixed, port_bit((p + 5) % MapPorts), 64, 600));
    end
    wait_cycles(5000);
    map_access(1'b0, MapRingStatus, '0, '0, data, slverr);
    if (data[3] || int'(data[1:0]) != RingSizeHalf)
      mtm_log::error($sformatf("RING_STATUS %08x before the reset, expected SIZE 1 and a descriptor in use",
                               data));
    map_access(1'b0, MapDescWatermark, '0, '0, data, slverr);
    if (data == 0) mtm_log::error("DESC_WATERMARK still 0 before the reset");
    map_access(1'b0, MapRingWatermark, '0, '0, data, slverr);
    if (data == 0) mtm_log::error("RING_WATERMARK still 0 before the reset");

    // every port has a multicast frame behind the one it is sending
    stop_traffic();
    wait_cycles(1);
    #5;
    for (int p = 0; p < MapPorts; p++) begin
      env.ingress[p].queue.delete();
      void'(send(p, others(p), 1'b0, 0, MapMaxLength));
    end
    rst_ni = 1'b0;
    env.burst_after_reset = 1;
    checks = '{MapRingCfg, MapRingStatus, MapRingWatermark, MapDescWatermark, MapPoolStatus,
               MapPoolWatermark, MapEgressEn};
    foreach (checks[k]) begin
      txn = queue_access(1'b0, checks[k], '0);
      txn.check = 0;
      reads.push_back(txn);
    end
    wait_cycles(3);
    @(posedge clk);
    rst_ni <= 1'b1;
    while (env.in_reset) @(posedge clk);
    while (!reads[reads.size()-1].done) @(posedge clk);
    env.burst_after_reset = 0;
    stall_egress('0);
    if (reads[0].waits != 0) mtm_log::error("APB access in the first cycle out of reset not ready");
    if (env.first_cycle_beats != '1)
      mtm_log::error($sformatf("first cycle out of reset accepted beats only on ports %b",
                               env.first_cycle_beats));
    map_reset_model();
    foreach (reads[k])
      if (reads[k].slverr || reads[k].rdata != map_expect[checks[k]])
        mtm_log::error($sformatf("read 0x%04x (%0s) after reset in multicast traffic: %08x slverr %b, expected %08x",
                                 checks[k], map_name(checks[k]), reads[k].rdata, reads[k].slverr,
                                 map_expect[checks[k]]));

    // the ring works again at its reset size
    expect_ring_status(RingSizeFull, 1'b1, 1'b1);
    for (int p = 0; p < MapPorts; p++) begin
      mc_must_deliver(send(p, others(p), 1'b0, 0, 200));
      frame = send(p, port_bit((p + 5) % MapPorts), 1'b0, 0, 300);
      env.model.directive[frame.id] = MustDeliver;
    end
    ring_finish();
    for (int p = 0; p < MapPorts; p++) expect_counter(1'b0, p, CntResetDiscard, 1);
  endtask

  // EGRESS_EN cleared for one port across the start of a best-effort frame. An egress decides a
  // start in the cycle before the first beat with the EGRESS_EN of that cycle, so with the
  // clear's access phase in W the frame starts in W + 1 at the latest, never later while the bit
  // stays clear, and completes once started.
  task automatic test_regs_meet_egress();
    int src = 4;
    int dest = 5;
    int gap;
    int offset;
    int held_max = -1000;
    int started_min = 1000;
    int start_min = 1000;
    int start_max = -1000;
    int last_cycle = 0;
    int held = 0;
    longint start;
    longint written;
    longint first;
    mtm_frame frame;
    mtm_apb_txn txn;

    map_build();
    env.model.no_loss = 1;

    // calibration
    watch_clear();
    seen_on = 1;
    start = env.now;
    frame = send(src, port_bit(dest), 1'b0, 0, MapMinLength);
    env.model.directive[frame.id] = MustDeliver;
    drain(1000);
    seen_on = 0;
    if (seen_present[dest].size() != 1) begin
      mtm_log::error("EGRESS_EN sweep: calibration frame not seen");
      return;
    end
    gap = int'(seen_present[dest][0] - start);

    for (int run = 0; run < 48; run++) begin
      int lead = gap - 12 + run % 24;
      watch_clear();
      seen_on = 1;
      frame = send(src, port_bit(dest), 1'b0, 0, MapMinLength);
      env.model.directive[frame.id] = MustDeliver;
      wait_cycles(lead);
      txn = queue_access(1'b1, MapEgressEn, MapPortMask & ~word_t'(port_bit(dest)));
      while (!txn.done) @(posedge clk);
      wait_ingress_idle();
      wait_cycles(120);
      seen_on = 0;

      written = -1;
      foreach (seen_setup[k])
        if (seen_write[k] && seen_addr[k] == MapEgressEn) written = seen_setup[k] + 1;
      if (seen_in_last[src].size() != 1 || written < 0) begin
        mtm_log::error("EGRESS_EN sweep: frame or write not seen");
        reg_write(MapEgressEn, MapPortMask);
        drain(1000);
        continue;
      end
      first = seen_in_last[src][0];
      if (seen_present[dest].size() > 0) begin
        offset = int'(seen_present[dest][0] - first);
        if (seen_present[dest][0] > written + 1)
          mtm_log::error($sformatf("EGRESS_EN clear in cycle W: egress %0d presented a first beat in W + %0d",
                                   dest, seen_present[dest][0] - written));
        if (seen_present[dest][0] == written + 1) last_cycle++;
        if (seen_last[dest].size() != 1)
          mtm_log::error("EGRESS_EN sweep: a frame started before the clear did not complete");
        if (offset < start_min) start_min = offset;
        if (offset > start_max) start_max = offset;
        if (int'(written - first) < started_min) started_min = int'(written - first);
      end else begin
        held++;
        if (int'(written - first) > held_max) held_max = int'(written - first);
      end
      reg_write(MapEgressEn, MapPortMask);
      drain(1000);
    end

    $display("EGRESS_EN sweep: %0d of 48 frames held, first beat %0d to %0d cycles after the last ingress beat, %0d started in the cycle after the clear",
             held, start_min, start_max, last_cycle);
    $display("EGRESS_EN sweep: held with the clear up to %0d cycles after the last ingress beat, started with the clear from %0d",
             held_max, started_min);
    if (held == 0 || held == 48 || last_cycle == 0)
      mtm_log::error("EGRESS_EN sweep: the clear never met the start decision");
    // with a fixed start the turn lies exactly at the decision cycle
    if (start_min == start_max && (held_max > start_min - 2 || started_min < start_min - 1))
      mtm_log::error($sformatf("EGRESS_EN sweep: start %0d cycles after the last ingress beat, yet held with the clear at %0d and started with it at %0d",
                               start_min, held_max, started_min));
    check_counters();
  endtask

  // An EGRESS_EN write swept across the decision of a multicast frame to two ports. The decision
  // in cycle y uses the value in force in y, so a write whose access phase is in y - 1 or earlier
  // decides the destination and a later one does not. The frame_in counter includes the frame
  // in a read set up in y + 2 or later, which places y in calibration runs of back-to-back reads
  // at three phases. One sweep clears the bit of a destination, which when accepted keeps its
  // reference until it is enabled again. The other sets the bit of a disabled destination, which
  // is dropped and counted (mc_drop) unless the write was in force first.
  task automatic test_regs_meet_mc_egress();
    int src = 1;
    int keep = 2;
    int dest = 3;
    portmap_t pair = port_bit(keep) | port_bit(dest);
    int low = -1000;
    int high = 1000;
    int found;
    int lead;
    int distance;
    int drops;
    int now_drops;
    int turn[2][int];
    int last_in[2];
    int first_out[2];
    bit accepted;
    longint start;
    longint first;
    longint written;
    int send_gap;
    word_t base;
    mtm_frame frame;
    mtm_apb_txn last;
    mtm_apb_txn txn;

    map_build();
    env.model.no_loss = 1;

    // decision cycle after the last ingress beat
    for (int phase = 0; phase < 3; phase++) begin
      reg_read(ing_addr(src, CntFrameIn), base);
      watch_clear();
      seen_on = 1;
      start = env.now;
      frame = send(src, pair, 1'b0, 0, MapMinLength);
      mc_must_deliver(frame);
      wait_cycles(phase);
      for (int k = 0; k < 90; k++) last = queue_access(1'b0, ing_addr(src, CntFrameIn), '0);
      while (!last.done) @(posedge clk);
      seen_on = 0;
      drain(1000);
      found = -1;
      foreach (seen_data[k]) if (found < 0 && seen_data[k] != base) found = k;
      if (found <= 0 || seen_in_last[src].size() != 1 || seen_setup.size() != seen_data.size()) begin
        mtm_log::error($sformatf("multicast EGRESS_EN calibration %0d: frame or counter change not seen",
                                 phase));
        continue;
      end
      first = seen_in_last[src][0];
      send_gap = int'(first - start);
      if (int'(seen_setup[found-1] - 1 - first) > low) low = int'(seen_setup[found-1] - 1 - first);
      if (int'(seen_setup[found] - 2 - first) < high) high = int'(seen_setup[found] - 2 - first);
    end
    $display("multicast decision %0d to %0d cycles after the last ingress beat", low, high);
    if (low != high)
      mtm_log::error("multicast EGRESS_EN calibration: the decision cycle is not placed exactly");
    // the sweep checks the copy to dest itself
    env.model.mc_loss_allowed = 1;

    // kind 0 clears the bit of dest, kind 1 sets it
    for (int kind = 0; kind < 2; kind++) begin
      last_in[kind] = -1000;
      first_out[kind] = 1000;
      for (int run = 0; run < 16; run++) begin
        lead = send_gap + low - 9 + run;
        reg_write(MapEgressEn, (kind == 0) ? MapPortMask : MapPortMask & ~word_t'(port_bit(dest)));
        read_counter(1'b1, dest, CntMcDrop, drops);
        watch_clear();
        seen_on = 1;
        frame = send(src, pair, 1'b0, 0, MapMinLength);
        mc_expect(frame, port_bit(keep), '0);
        wait_cycles(lead);
        txn = queue_access(1'b1, MapEgressEn,
                           (kind == 0) ? MapPortMask & ~word_t'(port_bit(dest)) : MapPortMask);
        while (!txn.done) @(posedge clk);
        wait_ingress_idle();
        wait_cycles(40);
        seen_on = 0;
        written = -1;
        foreach (seen_setup[k]) if (seen_write[k] && seen_addr[k] == MapEgressEn) written = seen_setup[k] + 1;
        reg_write(MapEgressEn, MapPortMask);
        drain(1000);
        wait_ring_empty();
        if (seen_in_last[src].size() != 1 || written < 0) begin
          mtm_log::error("multicast EGRESS_EN sweep: frame or write not seen");
          continue;
        end
        distance = int'(written - seen_in_last[src][0]);
        read_counter(1'b1, dest, CntMcDrop, now_drops);
        accepted = env.model.mc_by_id.exists(frame.id) && env.model.mc_by_id[frame.id].sent[dest];
        if (accepted == (now_drops != drops))
          mtm_log::error($sformatf("multicast EGRESS_EN sweep: copy to %0d sent %0d, mc_drop +%0d",
                                   dest, accepted, now_drops - drops));
        // a clear in force at the decision drops the destination, a set lets it be accepted
        if (low == high && accepted != ((distance <= low - 1) == (kind == 1)))
          mtm_log::error($sformatf("EGRESS_EN %0s of port %0d in cycle y%0s%0d of a multicast decision: destination %0s",
                                   (kind == 0) ? "clear" : "set", dest,
                                   (distance - low < 0) ? "" : "+", distance - low,
                                   accepted ? "accepted" : "dropped"));
        if (turn[kind].exists(distance) && turn[kind][distance] != int'(accepted))
          mtm_log::error($sformatf("multicast EGRESS_EN sweep: write at %0d cycles after the last beat both accepted and dropped",
                                   distance));
        turn[kind][distance] = int'(accepted);
        if ((accepted == (kind == 1)) && distance > last_in[kind]) last_in[kind] = distance;
        if ((accepted != (kind == 1)) && distance < first_out[kind]) first_out[kind] = distance;
      end
      $display("multicast EGRESS_EN %0s: in force up to %0d, too late from %0d cycles after the last beat",
               (kind == 0) ? "clear" : "set", last_in[kind], first_out[kind]);
      if (last_in[kind] == -1000 || first_out[kind] == 1000 || last_in[kind] > first_out[kind])
        mtm_log::error($sformatf("multicast EGRESS_EN %0s sweep does not turn once",
                                 (kind == 0) ? "clear" : "set"));
    end
    check_counters();
  endtask

  task automatic test_regs_case(string name);
    fork
      watch_cycles();
    join_none
    case (name)
      "regs_traffic": test_regs_traffic();
      "regs_latency": test_regs_latency();
      "counters_pool": test_counters_pool();
      "reset_regs": test_reset_regs();
      "regs_meet_enable": test_regs_meet(MeetEnable);
      "regs_meet_stream": test_regs_meet(MeetStream);
      "regs_meet_length": test_regs_meet(MeetLength);
      "regs_clear_runt": test_regs_clear_runt();
      "regs_same_cycle": test_regs_same_cycle();
      "counters_cases": test_counters_cases();
      "counters_ring": test_counters_ring();
      "regs_ring_marks": test_regs_ring_marks();
      "regs_ring_meet": test_regs_ring_meet();
      "regs_ring_status": test_regs_ring_status();
      "reset_ring": test_reset_ring();
      "regs_meet_egress": test_regs_meet_egress();
      "regs_meet_mc_egress": test_regs_meet_mc_egress();
      default: $fatal(1, "unknown test %0s", name);
    endcase
  endtask
