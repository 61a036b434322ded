  // hand placement of best-effort frames while no queue releases a word
`ifdef MTM_BUILD_SMALL
  localparam int HandSegments = 16;
`else
  localparam int HandSegments = 32;
`endif
  localparam int HandSegWords = 1024;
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
    int fixed_free = HandSegWords - hand_fixed[q];

    above = longint'(1024) * hand_used[q] > longint'(hand_threshold) * HandSegWords * (1 + hand_held[q]);
    if (!hand_in_pool[q]) begin
      want = hand_enable && hand_records[q] < 2 && (above || words > fixed_free);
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
  bit seen_inside[MapPorts];
  bit seen_on;

  task automatic watch_cycles();
    forever begin
      @(negedge clk);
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
  // scheduled frame. The frame is reserved in cycle c0 + 1, so its words are in the occupancy
  // of cycle c0 + 2 and later.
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
    rise = c0 + 2;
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

  // A clear is swept across the tlast of one frame. The counter reads 1 while the clear comes
  // early and 0 from the cycle it meets the increment on. Only the shape of the sweep is checked,
  // because the cycle in which frame_out counts is not visible at the ports.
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
    if (seen_last[dest].size() != 1) begin
      mtm_log::error("clear sweep: calibration frame not seen");
      return;
    end
    gap = int'(seen_last[dest][0] - start);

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
      if (seen_last[dest].size() != 1 || written < 0) begin
        mtm_log::error("clear sweep: frame or clear not seen");
        continue;
      end
      distance = int'(written - seen_last[dest][0]);
      if (data > 1 || (result.exists(distance) && result[distance] != int'(data)))
        mtm_log::error($sformatf("clear sweep: frame_out %0d with the clear %0d cycles after tlast",
                                 data, distance));
      result[distance] = int'(data);
    end

    last_counted = -1000;
    first_cleared = 1000;
    foreach (result[d]) begin
      if (result[d] == 1 && d > last_counted) last_counted = d;
      if (result[d] == 0 && d < first_cleared) first_cleared = d;
    end
    $display("clear sweep of egress %0d frame_out over %0d distances: counted up to %0d, cleared from %0d cycles after tlast",
             dest, result.size(), last_counted, first_cleared);
    if (last_counted == -1000 || first_cleared == 1000 || last_counted > first_cleared)
      mtm_log::error("clear sweep: frame_out does not turn once from counted to cleared");
    else if (last_counted + 1 != first_cleared)
      mtm_log::error($sformatf("clear sweep: no clear %0d cycles after tlast", last_counted + 1));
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
  // The counter reads 1 when the clear comes before the increment and 0 from the cycle in which
  // they meet. A 2 shows an increment that won over a clear in the same cycle.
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
      if (data > 1 || (result.exists(distance) && result[distance] != int'(data)))
        mtm_log::error($sformatf(
                       "runt clear sweep: runt counter %0d with the clear %0d cycles after tlast, counter %0d before",
                       data, distance, count + 1));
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
    if (last_counted == -1000 || first_cleared == 1000 || last_counted > first_cleared)
      mtm_log::error("runt clear sweep: the runt counter does not turn once from counted to cleared");
    else if (last_counted + 1 != first_cleared)
      mtm_log::error($sformatf("runt clear sweep: no clear %0d cycles after tlast", last_counted + 1));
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
      default: $fatal(1, "unknown test %0s", name);
    endcase
  endtask
