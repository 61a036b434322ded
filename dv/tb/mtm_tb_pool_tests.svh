  // pool steps

  function automatic int words_bytes(int words);
    return (words >= 382) ? MaxFrameBytes : WordBytes * (words - 1);
  endfunction

  function automatic int port_index(portmap_t ports);
    for (int p = 0; p < NumPorts; p++) if (ports[p]) return p;
    return -1;
  endfunction

  task automatic pool_config(bit enable, int threshold);
    reg_write(RegPoolCfg, {15'h0, enable, 6'h0, 10'(threshold)});
  endtask

  task automatic egress_enable(portmap_t ports);
    reg_write(RegEgressEn, word_t'(ports));
  endtask

  function automatic mtm_frame send_words(int src, int dst, int words);
    mtm_frame frame = send(src, port_bit(dst), 1'b0, 0, words_bytes(words));
    env.model.directive[frame.id] = MustDeliver;
    return frame;
  endfunction

  function automatic mtm_pool_frame pool_entry(mtm_frame frame);
    if (!env.model.pool.by_id.exists(frame.id)) return null;
    return env.model.pool.by_id[frame.id];
  endfunction

  // the model decides a frame once its decision window has closed
  task automatic wait_decided(mtm_frame frame);
    mtm_pool_frame entry;
    longint start = env.now;
    forever begin
      entry = pool_entry(frame);
      if (entry != null && entry.processed) break;
      if (env.now > start + 20000) begin
        mtm_log::error($sformatf("%0s never reached a decision", frame.describe()));
        break;
      end
      @(posedge clk);
    end
  endtask

  // each directed frame is worked out by hand as well, and the model must agree
  task automatic expect_outcome(mtm_frame frame, int outcome);
    mtm_pool_frame entry;
    wait_decided(frame);
    entry = pool_entry(frame);
    if (entry != null && entry.outcomes != (1 << outcome))
      mtm_log::error($sformatf("%0s: the pool model decides %0s, the hand calculation %0s",
                               frame.describe(), outcome_names(entry.outcomes),
                               outcome_names(1 << outcome)));
  endtask

  task automatic wait_sent(mtm_frame frame);
    mtm_expect e;
    longint start = env.now;
    forever begin
      e = find(frame);
      if (e != null && (e.delivered || e.missing)) break;
      if (env.now > start + 40000) begin
        mtm_log::error($sformatf("%0s was not sent", frame.describe()));
        break;
      end
      @(posedge clk);
    end
  endtask

  // returns once the first two beats of the frame are out
  task automatic wait_started(mtm_frame frame);
    mtm_egress_frame current;
    mtm_expect e;
    int port = port_index(frame.dest);
    longint start = env.now;
    forever begin
      current = env.egress[port].current;
      if (current != null && current.words.size() >= 2 &&
          mtm_ref_model::frame_id(current.words) == frame.id)
        break;
      e = find(frame);
      if (e != null && e.delivered) break;
      if (env.now > start + 40000) begin
        mtm_log::error($sformatf("%0s did not start", frame.describe()));
        break;
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_until(longint cycle);
    while (env.now < cycle) @(posedge clk);
  endtask

  // segments that detours of a queue with its egress disabled can take
  function automatic int pool_segs_free();
    return env.model.pool.segs_avail;
  endfunction

  // windows of the model past, so that the next frames are decided alone
  task automatic settle(mtm_frame frames[$]);
    wait_ingress_idle();
    foreach (frames[i]) wait_decided(frames[i]);
    wait_cycles(1000);
  endtask

  // Every queue outside skip takes pool segments with its egress held, at least two each and the
  // first ones one more where the segments asked for do not share out evenly. Holders are dropped
  // from the top while they would need more than the segments asked for. Each holder is fed by
  // the next port up. A holder sends 17 + 2 x 382 words into its fixed segment, then 382-word
  // frames. The first detours above the threshold (781 of 1024), and every later one that crosses
  // a segment end takes a new segment, because U/C is at least 1545/2048 before each of them.
  // After n frames in the pool a holder therefore holds ceil(382n / PoolSegWords) segments.
  // Frames that take a segment are spaced 160 cycles apart so that their decision windows never
  // meet.
  int fill_holders[$];
  int fill_counts[$];

  function automatic int fill_segments(int frames);
    return (frames * 382 + PoolSegmentWords - 1) / PoolSegmentWords;
  endfunction

  task automatic fill_pool(portmap_t skip, int segments, ref mtm_frame held[$]);
    int holders[$];
    int counts[$];
    int steps;
    int outcome;
    mtm_frame step[$];
    mtm_frame frame;

    for (int q = 0; q < NumPorts; q++) if (!skip[q]) holders.push_back(q);
    while (2 * holders.size() > segments) void'(holders.pop_back());
    if (holders.size() == 0) $fatal(1, "fill_pool: %0d segments and no holder", segments);
    foreach (holders[i])
      counts.push_back(segments / holders.size() + ((i < segments % holders.size()) ? 1 : 0));
    fill_holders = holders;
    fill_counts = counts;

    // fixed segments
    foreach (holders[i]) begin
      for (int k = 0; k < 3; k++) begin
        frame = send_words((holders[i] + 1) % NumPorts, holders[i], (k == 0) ? 17 : 382);
        step.push_back(frame);
        held.push_back(frame);
      end
    end
    settle(step);
    foreach (step[i]) expect_outcome(step[i], PlaceFixed);
    step.delete();

    // pool frames, one step at a time
    steps = 0;
    while (fill_segments(steps) < counts[0]) steps++;
    for (int n = 1; n <= steps; n++) begin
      outcome = (n == 1) ? PlaceDetour :
                (fill_segments(n) > fill_segments(n - 1)) ? PlaceContinue : PlaceSegment;
      foreach (holders[i]) begin
        if (fill_segments(n - 1) >= counts[i]) continue;
        frame = send_words((holders[i] + 1) % NumPorts, holders[i], 382);
        step.push_back(frame);
        held.push_back(frame);
        if (outcome != PlaceSegment) wait_cycles(160);
      end
      settle(step);
      foreach (step[i]) expect_outcome(step[i], outcome);
      step.delete();
    end
  endtask

  task automatic expect_pool_status(int value);
    word_t data;
    reg_read(RegPoolStatus, data);
    if (data != word_t'(value))
      mtm_log::error($sformatf("POOL_STATUS reads %0d, expected %0d", data, value));
  endtask

  // every queue drained and back in its fixed segment
  task automatic pool_finish();
    egress_enable('1);
    drain();
    wait_cycles(100);
    expect_pool_status(0);
    check_counters();
    $display("%0s", env.model.pool.summary());
  endtask

  // pool tests

  task automatic test_pool_regs();
    word_t data;
    reg_read(RegPoolCfg, data);
    if (data != 32'h0001_02CD) mtm_log::error($sformatf("POOL_CFG reset value %08x", data));
    expect_pool_status(0);
    reg_read(RegPoolWatermark, data);
    if (data != 0) mtm_log::error($sformatf("POOL_WATERMARK reset value %08x", data));

    // a threshold above 1023 is refused
    reg_write(RegPoolCfg, 32'hFFFF_FFFF);
    reg_write(RegPoolCfg, 32'h0000_FC00);
    reg_write(RegPoolCfg, 32'h0001_0400);
    reg_read(RegPoolCfg, data);
    if (data != 32'h0001_02CD) mtm_log::error($sformatf("POOL_CFG reads %08x after refused writes", data));
    reg_write(RegPoolCfg, 32'hFFFE_03FF);
    reg_read(RegPoolCfg, data);
    if (data != 32'h0000_03FF) mtm_log::error($sformatf("POOL_CFG reads %08x", data));
    reg_write(RegPoolCfg, 32'h0000_0000);
    reg_read(RegPoolCfg, data);
    if (data != 32'h0000_0000) mtm_log::error($sformatf("POOL_CFG reads %08x after zero", data));
    reg_write(RegPoolCfg, 32'hA5A1_0155);
    reg_read(RegPoolCfg, data);
    if (data != 32'h0001_0155) mtm_log::error($sformatf("POOL_CFG reads %08x", data));

    // a write without every strobe changes nothing
    reg_write(RegPoolCfg, 32'h0000_0000, 4'b0111);
    reg_write(RegPoolCfg, 32'h0000_0000, 4'b1000);
    reg_read(RegPoolCfg, data);
    if (data != 32'h0001_0155)
      mtm_log::error($sformatf("POOL_CFG reads %08x after partial writes", data));
    reg_write(RegPoolStatus, 32'h0000_0001);
    expect_pool_status(0);
    reg_write(RegPoolCfg, 32'h0001_02CD);

    // traffic runs with the restored value
    for (int p = 0; p < NumPorts; p++) void'(send_words(p, (p + 1) % NumPorts, 100));
    pool_finish();
  endtask

  // design review case 17: 68% of the fixed segment in use, nothing in the pool
  task automatic test_pool_threshold();
    int queue_on;
    int queue_off;
    int src_on;
    int src_off;
    int preload[3];
    mtm_frame frames[$];
    mtm_frame frame;
    mtm_frame placed;
    mtm_frame dropped;

    queue_on = 5;
    queue_off = 6;
    src_on = 2;
    src_off = 3;
    preload = '{17, 382, 297};
    egress_enable(~(port_bit(queue_on) | port_bit(queue_off)));

    // 696 words in each fixed segment, 328 words free
    foreach (preload[i]) begin
      frames.push_back(send_words(src_on, queue_on, preload[i]));
      frames.push_back(send_words(src_off, queue_off, preload[i]));
    end
    settle(frames);
    foreach (frames[i]) expect_outcome(frames[i], PlaceFixed);

    // below the threshold, 382 words do not fit, a segment is free
    placed = send_words(src_on, queue_on, 382);
    expect_outcome(placed, PlaceDetour);

    // the same with the pool disabled is dropped as be_full
    pool_config(0, 717);
    dropped = send(src_off, port_bit(queue_off), 1'b0, 0, MaxFrameBytes);
    env.model.directive[dropped.id] = MustSkip;
    expect_outcome(dropped, DropBeFull);
    pool_config(1, 717);

    pool_finish();
    expect_counter(1'b0, src_on, CntBeFull, 0);
    expect_counter(1'b0, src_on, CntPoolFull, 0);
    expect_counter(1'b0, src_off, CntBeFull, 1);
    expect_counter(1'b0, src_off, CntPoolFull, 0);
  endtask

  // design review case 1: back from a one-segment detour with unread words in both segments
  task automatic test_pool_room();
    int queue;
    int holder;
    mtm_frame held[$];
    mtm_frame first[$];
    mtm_frame fixed_after[$];
    mtm_frame dropped;
    mtm_frame placed;
    int sizes[6];
    int outcomes[6];

    queue = 3;
    sizes = '{17, 382, 297, 382, 100, 282};
    outcomes = '{PlaceFixed, PlaceFixed, PlaceFixed, PlaceDetour, PlaceSegment, PlaceReturn};
    egress_enable('0);

    // 696 fixed words, 382 words that do not fit in the 328 left, 100 more in the segment, and a
    // frame that puts 30 words in the segment and returns 252 to the fixed segment while the pool
    // is disabled
    for (int i = 0; i < 5; i++) first.push_back(send_words(0, queue, sizes[i]));
    settle(first);
    pool_config(0, 717);
    first.push_back(send_words(0, queue, sizes[5]));
    wait_decided(first[5]);
    pool_config(1, 717);
    foreach (first[i]) expect_outcome(first[i], outcomes[i]);

    // every other segment taken
    fill_pool(port_bit(queue), pool_segs_free() - 1, held);
    expect_pool_status(pool_segs_free());

    // the reader leaves the first fixed words and stops in the pool segment
    egress_enable(port_bit(queue));
    wait_started(first[3]);
    egress_enable('0);
    wait_sent(first[3]);
    wait_cycles(200);

    // The fixed words before the return count 696 are released, so 772 are free. Two frames fit
    // there (U 382 and 764, not above the 1075.5 of C = 1536) and leave 1016 fixed words unread,
    // 8 free and 1146 words of 1536 in use. A full frame fits the capacity but not the fixed free
    // words, and the queue is above its threshold with a free detour record.
    for (int i = 0; i < 2; i++) fixed_after.push_back(send_words(0, queue, 382));
    settle(fixed_after);
    foreach (fixed_after[i]) expect_outcome(fixed_after[i], PlaceFixed);
    dropped = send(0, port_bit(queue), 1'b0, 0, MaxFrameBytes);
    env.model.directive[dropped.id] = MustSkip;
    expect_outcome(dropped, DropPoolFull);

    // the last holder drains and gives its segments back at the idle return
    holder = fill_holders[fill_holders.size()-1];
    egress_enable(port_bit(holder));
    foreach (held[i]) if (port_index(held[i].dest) == holder) wait_sent(held[i]);
    wait_cycles(500);
    egress_enable('0);
    expect_pool_status(pool_segs_free() - fill_counts[fill_counts.size()-1]);
    placed = send_words(0, queue, 382);
    expect_outcome(placed, PlaceDetour);

    pool_finish();
    expect_counter(1'b0, 0, CntPoolFull, 1);
    for (int p = 0; p < NumPorts; p++) expect_counter(1'b0, p, CntBeFull, 0);
  endtask

  // Murphi counterexample C3 on full segments: A takes 768 fixed words, B detours and fills the
  // pool segment but its last word (382 + 100 + 29 of 512), A is read, C starts on that last word
  // and returns across the end of the fixed segment, B is read but its last frame, C2 fills the
  // fixed segment further, and D arrives with C and C2 unread. Two ports take turns.
  task automatic test_pool_c3();
    int queue;
    int sizes[6];
    int outcomes[6];
    mtm_frame frames[$];
    mtm_frame frame;

    queue = 4;
    sizes = '{17, 382, 369, 382, 100, 29};
    outcomes = '{PlaceFixed, PlaceFixed, PlaceFixed, PlaceDetour, PlaceSegment, PlaceSegment};
    egress_enable('0);
    foreach (sizes[i]) begin
      frame = send_words(1 + i % 2, queue, sizes[i]);
      expect_outcome(frame, outcomes[i]);
      frames.push_back(frame);
    end

    // A is read, 1024 fixed words free, U = 511 not above the 1075.5 of C = 1536: 1 word in the
    // segment and 381 at fixed offsets 768 to 1023 and 0 to 124
    egress_enable(port_bit(queue));
    wait_started(frames[2]);
    egress_enable('0);
    wait_sent(frames[2]);
    wait_cycles(200);
    frame = send_words(1, queue, 382);
    expect_outcome(frame, PlaceReturn);
    frames.push_back(frame);

    // B but its last frame is read, the fixed words before the return count 768 are released,
    // 643 free and U = 411
    egress_enable(port_bit(queue));
    wait_started(frames[4]);
    egress_enable('0);
    wait_sent(frames[4]);
    wait_cycles(200);
    frame = send_words(2, queue, 382);
    expect_outcome(frame, PlaceFixed);
    frames.push_back(frame);

    // 261 fixed words free and U = 793 of C = 1536. D fits the capacity and the queue is below its
    // threshold, but D does not fit the fixed free words, so it detours.
    frame = send_words(1, queue, 382);
    expect_outcome(frame, PlaceDetour);

    pool_finish();
    expect_counter(1'b0, 1, CntBeFull, 0);
    expect_counter(1'b0, 1, CntPoolFull, 0);
  endtask

  // Murphi counterexample C5 across queues. Every port ends a frame in the same cycle and each
  // request takes a new segment in the next cycle: even queues detour from a fixed segment with
  // 781 words (above the threshold), odd queues cross the end of their pool segment. An odd queue
  // stands at word 382 of its segment, so 252 words go on, more than its 243 fixed free words.
  task automatic test_pool_c5();
    mtm_frame frames[$];
    mtm_frame last[NumPorts];
    mtm_frame frame;

    egress_enable('0);
    for (int q = 0; q < NumPorts; q++)
    for (int k = 0; k < 3; k++) frames.push_back(send_words((q + 1) % NumPorts, q, (k == 0) ? 17 : 382));
    settle(frames);
    frames.delete();
    for (int q = 1; q < NumPorts; q += 2) begin
      frame = send_words((q + 1) % NumPorts, q, 382);
      frames.push_back(frame);
      wait_cycles(160);
    end
    settle(frames);
    foreach (frames[i]) expect_outcome(frames[i], PlaceDetour);

    // every staging RAM completes a frame in the same cycle
    for (int q = 0; q < NumPorts; q++) begin
      last[q] = send_words((q + 1) % NumPorts, q, 382);
      last[q].phase_ps = 0;
    end
    for (int q = 0; q < NumPorts; q++) expect_outcome(last[q], (q % 2 == 0) ? PlaceDetour : PlaceContinue);
    for (int q = 1; q < NumPorts; q++)
      if (find(last[q]).last_cycle != find(last[0]).last_cycle)
        mtm_log::error("the last frames did not end in the same cycle");

    pool_finish();
    for (int p = 0; p < NumPorts; p++) begin
      expect_counter(1'b0, p, CntPoolFull, 0);
      expect_counter(1'b0, p, CntBeFull, 0);
    end
  endtask

  // Murphi counterexample C6: with every segment held and 10 fixed words free, a 17-word frame
  // completes near the release of a 382-word frame. Before the release it is dropped as
  // pool_full, after it the frame is placed. The arrival is swept across the release.
  task automatic test_pool_c6();
    int queue;
    int rounds;
    int offset;
    int placed;
    int dropped;
    mtm_frame held[$];
    mtm_frame fill[3];
    mtm_frame probe;
    mtm_frame marker;
    mtm_expect e;
    longint start;

    queue = 2;
    rounds = 12;
    void'($value$plusargs("rounds=%d", rounds));
    placed = 0;
    dropped = 0;
    egress_enable('0);
    fill_pool(port_bit(queue), pool_segs_free(), held);

    for (int round = 0; round < rounds; round++) begin
      offset = -520 + round * 680 / (rounds - 1);
      fill[0] = send_words(3, queue, 382);
      fill[1] = send_words(3, queue, 382);
      fill[2] = send_words(3, queue, 250);
      expect_outcome(fill[0], PlaceFixed);
      expect_outcome(fill[1], PlaceFixed);
      expect_outcome(fill[2], PlaceFixed);
      wait_cycles(1000);

      // the last beat of the probe lands offset cycles after the last beat of fill[0]
      egress_enable(port_bit(queue));
      wait_started(fill[0]);
      start = env.now;
      wait_until(start + 782 + offset - 33);
      probe = send(4, port_bit(queue), 1'b0, 0, MinFrameBytes);
      wait_decided(probe);

      // a frame behind the probe and after the release tells a dropped probe from a late one
      wait_sent(fill[0]);
      wait_cycles(100);
      marker = send_words(4, queue, 17);
      wait_sent(marker);
      foreach (fill[i]) wait_sent(fill[i]);
      wait_cycles(200);
      e = find(probe);
      if (e != null && e.delivered) placed++;
      else dropped++;
      mtm_log::info($sformatf("release sweep offset %0d: probe %0s, model %0s", offset,
                              (e != null && e.delivered) ? "placed" : "dropped",
                              outcome_names(pool_entry(probe).outcomes)));
      egress_enable('0);
    end
    $display("release sweep: %0d probes placed, %0d dropped", placed, dropped);
    if (placed == 0 || dropped == 0) mtm_log::error("the sweep did not cross the release");
    pool_finish();
    expect_counter(1'b0, 4, CntBeFull, 0);
    expect_counter(1'b0, 4, CntPoolFull, dropped);
  endtask

  // Murphi counterexample C7: a queue in a pool segment sends its last frame, and a request for
  // it completes near the idle-queue return, swept across it. A second queue takes a new segment
  // right after, which is the one given back if the return has happened.
  task automatic test_pool_c7();
    int queue;
    int other;
    int rounds;
    int offset;
    int sizes[4];
    int outcomes[4];
    mtm_frame frames[$];
    mtm_frame probe;
    mtm_frame taker;
    longint start;

    queue = 1;
    other = 4;
    rounds = 11;
    void'($value$plusargs("rounds=%d", rounds));
    sizes = '{17, 382, 382, 382};
    outcomes = '{PlaceFixed, PlaceFixed, PlaceFixed, PlaceDetour};

    for (int round = 0; round < rounds; round++) begin
      offset = -80 + round * 160 / (rounds - 1);
      egress_enable('0);
      frames.delete();
      for (int i = 0; i < 4; i++) frames.push_back(send_words(2, queue, sizes[i]));
      for (int i = 0; i < 3; i++) frames.push_back(send_words(5, other, sizes[i]));
      settle(frames);
      for (int i = 0; i < 4; i++) expect_outcome(frames[i], outcomes[i]);

      egress_enable(port_bit(queue));
      wait_started(frames[3]);
      start = env.now;
      wait_until(start + 782 + offset - 33);
      probe = send_words(6, queue, 17);
      wait_cycles(2);
      taker = send_words(5, other, 17);
      wait_decided(probe);
      wait_decided(taker);
      mtm_log::info($sformatf("idle sweep offset %0d: probe %0s, taker %0s", offset,
                              outcome_names(pool_entry(probe).outcomes),
                              outcome_names(pool_entry(taker).outcomes)));
      egress_enable('1);
      drain();
    end
    pool_finish();
  endtask

  // a pool segment is released while the crossing frame of another queue takes a new segment,
  // swept across the release
  task automatic test_pool_release();
    int first;
    int second;
    int rounds;
    int offset;
    mtm_frame frames[$];
    mtm_frame a[5];
    mtm_frame b[3];
    int a_words[5] = '{17, 100, 382, 382, 100};
    int b_words[3] = '{17, 100, 382};
    mtm_frame crossing;
    longint start;

    first = 1;
    second = 4;
    rounds = 10;
    void'($value$plusargs("rounds=%d", rounds));

    // With threshold 0 every frame after the first one of a queue goes to the pool. The first
    // queue detours with 100 words, adds 382 in the segment and crosses its end with the next 382
    // (352 words on), then adds 100. The second queue stands at word 482 of its segment, so its
    // crossing frame takes a new segment whether or not the released one is free yet.
    pool_config(1, 0);
    for (int round = 0; round < rounds; round++) begin
      offset = -460 + round * 560 / (rounds - 1);
      egress_enable('0);
      frames.delete();
      foreach (a[i]) begin
        a[i] = send_words(2, first, a_words[i]);
        frames.push_back(a[i]);
      end
      wait_cycles(1000);
      foreach (b[i]) begin
        b[i] = send_words(5, second, b_words[i]);
        frames.push_back(b[i]);
      end
      settle(frames);
      expect_outcome(a[0], PlaceFixed);
      expect_outcome(a[1], PlaceDetour);
      expect_outcome(a[2], PlaceSegment);
      expect_outcome(a[3], PlaceContinue);
      expect_outcome(a[4], PlaceSegment);
      expect_outcome(b[0], PlaceFixed);
      expect_outcome(b[1], PlaceDetour);
      expect_outcome(b[2], PlaceSegment);

      // the first segment of the first queue is released when a[3] has been read
      egress_enable(port_bit(first));
      wait_started(a[2]);
      start = env.now;
      wait_until(start + 782 + offset);
      crossing = send_words(5, second, 382);
      expect_outcome(crossing, PlaceContinue);
      egress_enable('1);
      drain();
    end
    pool_config(1, 717);
    pool_finish();
  endtask

  // An idle queue standing in a pool segment goes back to its fixed segment and gives the segment
  // back. POOL_STATUS shows the count, and taking every segment afterwards shows it in use.
  task automatic test_pool_idle();
    int queue;
    int sizes[$];
    mtm_frame frames[$];
    mtm_frame held[$];
    mtm_frame last;

    queue = 1;

    // a one-frame detour from 781 fixed words, then a detour that ends exactly at the end of its
    // segment (382 + 130 words)
    for (int round = 0; round < 2; round++) begin
      egress_enable(~port_bit(queue));
      frames.delete();
      sizes = (round == 0) ? '{17, 382, 382, 382} : '{17, 382, 382, 382, 130};
      foreach (sizes[i]) frames.push_back(send_words(2, queue, sizes[i]));
      settle(frames);
      foreach (frames[i])
        expect_outcome(frames[i], (i < 3) ? PlaceFixed : ((i == 3) ? PlaceDetour : PlaceSegment));
      egress_enable('1);
      drain();
      wait_cycles(500);
      expect_pool_status(0);
    end

    // every segment taken, the last one only if the queue gave its segment back
    egress_enable('0);
    fill_pool(port_bit(queue), pool_segs_free(), held);
    expect_pool_status(pool_segs_free());

    // its fixed segment is whole again, and the last frame finds the queue above the threshold
    // (764 words) but no segment free, so it takes 250 of the 260 fixed words left
    frames.delete();
    sizes = '{382, 382, 250};
    foreach (sizes[i]) begin
      last = send_words(2, queue, sizes[i]);
      expect_outcome(last, PlaceFixed);
    end

    pool_finish();
    for (int p = 0; p < NumPorts; p++) begin
      expect_counter(1'b0, p, CntPoolFull, 0);
      expect_counter(1'b0, p, CntBeFull, 0);
    end
  endtask

  // drop counters of every port, read in turn while hot-spot traffic runs
  mtm_drop_sample drop_samples[NumPorts][$];
  bit drop_polling;

  task automatic poll_drops();
    word_t data;
    mtm_drop_sample sample;
    while (drop_polling) begin
      for (int p = 0; p < NumPorts; p++) begin
        sample = new();
        sample.asked = env.now;
        reg_read(counter_addr(1'b0, p, CntStagingFull), data);
        sample.staging_full = int'(data);
        reg_read(counter_addr(1'b0, p, CntPoolFull), data);
        sample.pool_full = int'(data);
        reg_read(counter_addr(1'b0, p, CntBeFull), data);
        sample.be_full = int'(data);
        reg_read(counter_addr(1'b0, p, CntFrameIn), data);
        sample.frame_in = int'(data);
        reg_read(RegPoolStatus, data);
        sample.in_use = int'(data & PoolCountMask);
        sample.returned = env.now;
        drop_samples[p].push_back(sample);
      end
    end
  endtask

  // output classes of a frame by the cycle of its last beat
  localparam int ClassHot = 0;
  localparam int ClassPrevious = 1;
  localparam int ClassOther = 2;
  // drop causes, the last one for drops the counters could not place
  localparam int CauseStaging = 0;
  localparam int CausePool = 1;
  localparam int CauseBe = 2;
  localparam int CauseUnknown = 3;

  function automatic int output_class(longint cycle, int dst, int period);
    int slot = int'(cycle / period);
    if (dst == slot % NumPorts) return ClassHot;
    if (slot > 0 && dst == (slot - 1) % NumPorts) return ClassPrevious;
    return ClassOther;
  endfunction

  // The counters of a port are read in turn, so a drop is known to lie between two samples. A
  // port's frames are decided in arrival order, so its k-th drop by be_full or pool_full is its
  // k-th lost frame that staging kept. staging_full counts in the cycle two after the last beat.
  // A port's k-th frame has been decided once the four counts less the lost later frames that
  // staging may have dropped reach k, which bounds the decision cycle of every frame.
  function automatic void hotspot_drops(string name, longint start, int period);
    mtm_expect frames[$];
    mtm_expect lost[$];
    mtm_drop_sample samples[$];
    mtm_drop_sample sample;
    mtm_drop_sample earlier;
    int cause[int unsigned];
    int at[int unsigned];
    int count[4][3];
    longint bytes[4][3];
    int uncertain;
    int unplaced;
    int next;
    int later;
    int total;
    int s;
    int k;
    int step[3];
    int candidates[$];
    int order[$];
    longint stored[NumPorts];
    longint held_sum[3];
    longint stored_sum[3];
    longint beyond_sum[3];
    longint queue_sum[3];
    int exhausted[3];
    int measured[3];
    string cause_names[4] = '{"staging_full", "pool_full   ", "be_full     ", "unattributed"};

    foreach (count[c, o]) begin
      count[c][o] = 0;
      bytes[c][o] = 0;
    end
    foreach (held_sum[c]) begin
      held_sum[c] = 0;
      stored_sum[c] = 0;
      beyond_sum[c] = 0;
      queue_sum[c] = 0;
      exhausted[c] = 0;
      measured[c] = 0;
    end
    uncertain = 0;
    unplaced = 0;

    for (int p = 0; p < NumPorts; p++) begin
      frames.delete();
      lost.delete();
      foreach (env.model.all[i])
      if (!env.model.all[i].cls && env.model.all[i].mc == null && env.model.all[i].src == p)
        frames.push_back(env.model.all[i]);
      frames.sort(f) with (f.last_cycle);
      foreach (frames[i]) if (!frames[i].delivered) lost.push_back(frames[i]);
      samples = drop_samples[p];

      // decision bounds
      s = 0;
      foreach (frames[i]) begin
        k = i + 1;
        while (s < samples.size()) begin
          sample = samples[s];
          total = sample.staging_full + sample.pool_full + sample.be_full + sample.frame_in;
          later = 0;
          foreach (lost[j])
          if (lost[j].last_cycle > frames[i].last_cycle && lost[j].last_cycle <= sample.returned)
            later++;
          if (total - later >= k) break;
          s++;
        end
        if (s < samples.size() && env.model.pool.by_id.exists(frames[i].id))
          env.model.pool.by_id[frames[i].id].decided_by = samples[s].returned + 2;
      end

      // staging drops by the cycle of their last beat
      for (int n = 1; n < samples.size(); n++) begin
        earlier = samples[n-1];
        sample = samples[n];
        step[0] = sample.staging_full - earlier.staging_full;
        if (step[0] == 0) continue;
        candidates.delete();
        foreach (lost[j])
        if (!cause.exists(lost[j].id) && lost[j].last_cycle + 2 >= earlier.asked - 2 &&
            lost[j].last_cycle + 2 <= sample.returned + 2)
          candidates.push_back(j);
        if (candidates.size() != step[0]) uncertain += step[0];
        for (int c = 0; c < step[0] && c < candidates.size(); c++) begin
          cause[lost[candidates[c]].id] = CauseStaging;
          at[lost[candidates[c]].id] = n;
        end
      end

      // decision drops in arrival order
      order.delete();
      foreach (lost[j]) if (!cause.exists(lost[j].id)) order.push_back(j);
      next = 0;
      for (int n = 1; n < samples.size(); n++) begin
        earlier = samples[n-1];
        sample = samples[n];
        step[1] = sample.pool_full - earlier.pool_full;
        step[2] = sample.be_full - earlier.be_full;
        if (step[1] > 0 && step[2] > 0) uncertain += step[1] + step[2];
        for (int c = CausePool; c <= CauseBe; c++) begin
          for (int m = 0; m < step[c]; m++) begin
            if (next < order.size()) begin
              cause[lost[order[next]].id] = c;
              at[lost[order[next]].id] = n;
              next++;
            end else begin
              unplaced++;
            end
          end
        end
      end

      foreach (lost[j]) begin
        int c = cause.exists(lost[j].id) ? cause[lost[j].id] : CauseUnknown;
        int o = output_class(lost[j].last_cycle - start, lost[j].dst, period);
        count[c][o]++;
        bytes[c][o] += lost[j].in_len;
        if (c == CauseUnknown || c == CauseStaging) continue;

        // storage held and words stored when the drop was counted
        sample = samples[at[lost[j].id]];
        foreach (stored[q]) stored[q] = 0;
        foreach (env.model.all[i]) begin
          mtm_expect g = env.model.all[i];
          if (g.cls || g.mc != null || !g.delivered || g.last_cycle >= sample.returned) continue;
          if (env.model.pool.by_id.exists(g.id) && env.model.pool.by_id[g.id].end_cycle > sample.returned)
            stored[g.dst] += (g.in_len + WordBytes - 1) / WordBytes + 1;
        end
        measured[c]++;
        held_sum[c] += longint'(sample.in_use) * PoolSegmentWords;
        if (sample.in_use == PoolSegs) exhausted[c]++;
        foreach (stored[q]) begin
          stored_sum[c] += stored[q];
          if (stored[q] > SegWords) beyond_sum[c] += stored[q] - SegWords;
        end
        queue_sum[c] += stored[lost[j].dst];
      end
    end

    $display("%0s drops                hot  previous     other     total  bytes lost", name);
    for (int c = 0; c < 4; c++)
      $display("%0s   %0s %9d %9d %9d %9d %11d", name, cause_names[c], count[c][ClassHot],
               count[c][ClassPrevious], count[c][ClassOther],
               count[c][ClassHot] + count[c][ClassPrevious] + count[c][ClassOther],
               bytes[c][ClassHot] + bytes[c][ClassPrevious] + bytes[c][ClassOther]);
    $display("%0s   drops whose cause or order the samples leave open: %0d, counts without a lost frame: %0d",
             name, uncertain, unplaced);
    for (int c = CausePool; c <= CauseBe; c++) begin
      if (measured[c] == 0) continue;
      $display("%0s   at %0s mean words: pool held %0d, stored %0d, stored beyond the fixed segments %0d, in the dropping queue %0d, pool exhausted at %0d of %0d",
               name, (c == CausePool) ? "pool_full" : "be_full", held_sum[c] / measured[c], stored_sum[c] / measured[c],
               beyond_sum[c] / measured[c], queue_sum[c] / measured[c], exhausted[c], measured[c]);
    end
  endfunction

  // offered frames, one a line: cycle of the last beat from the start, input, output, bytes
  function automatic void write_trace(string path, int weight, int period, int run, longint start);
    int fd;
    mtm_expect frames[$];
    fd = $fopen(path, "w");
    if (fd == 0) begin
      mtm_log::error($sformatf("cannot write the trace %0s", path));
      return;
    end
    foreach (env.model.all[i])
    if (!env.model.all[i].cls && env.model.all[i].mc == null) frames.push_back(env.model.all[i]);
    frames.sort(f) with (f.last_cycle);
    $fdisplay(fd, "# bias=%0d period=%0d ports=%0d cycles=%0d", weight, period, NumPorts, run);
    foreach (frames[i])
      $fdisplay(fd, "%0d %0d %0d %0d", frames[i].last_cycle - start, frames[i].src, frames[i].dst,
                frames[i].in_len);
    $fclose(fd);
  endfunction

  // Hot-spot workload of Switch Architecture with Banked Multi-port Memory, section 4.2. Every
  // input sends best effort at full load with random lengths, the hot output weighs weight times
  // every other output and moves on every 5,000 cycles. The same traffic runs with the pool
  // disabled and, after a reset, enabled.
  task automatic test_hotspot(int weight);
    int run;
    int period;
    int plan_frames;
    int plan_length[NumPorts][$];
    int plan_draw[NumPorts][$];
    int offered[2];
    int lost[2];
    longint offered_bytes[2];
    longint lost_bytes[2];
    real frame_loss[2];
    real byte_loss[2];
    real frame_ratio;
    real byte_ratio;
    longint start;
    mtm_flow flow;
    string trace;
    string name;

    run = 200000;
    period = 5000;
    void'($value$plusargs("cycles=%d", run));
    plan_frames = run / 40 + 64;
    for (int p = 0; p < NumPorts; p++) begin
      for (int k = 0; k < plan_frames; k++) begin
        plan_length[p].push_back($urandom_range(MinFrameBytes, MaxFrameBytes));
        plan_draw[p].push_back(int'($urandom_range(0, 1 << 30)));
      end
    end

    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        reset_dut(10);
        flush_ingress();
        if (start_ring_size != RingSizeFull) reg_write(RegRingCfg, word_t'(start_ring_size));
      end
      pool_config(pass == 1, 717);
      // the decision windows do not hold under this much contention, so the exact decisions are
      // not checked, only the outcomes that hold in any order (check_room)
      env.model.pool.strict = 0;
      mtm_traffic::hot_weight = weight;
      mtm_traffic::hot_port = 0;
      for (int p = 0; p < NumPorts; p++) begin
        env.traffic[p] = new(p);
        env.traffic[p].random_phase = 0;
        env.traffic[p].plan_length = plan_length[p];
        env.traffic[p].plan_draw = plan_draw[p];
        flow = make_flow(1'b0, 0, DestHot, '0, MinFrameBytes, MaxFrameBytes);
        env.traffic[p].add(flow);
      end

      foreach (drop_samples[p]) drop_samples[p].delete();
      drop_polling = 1;
      fork
        poll_drops();
      join_none
      start = env.now;
      while (env.now < start + longint'(run)) begin
        mtm_traffic::hot_port = int'((env.now - start) / period) % NumPorts;
        @(posedge clk);
      end
      stop_traffic();
      drain();
      wait_cycles(100);
      drop_polling = 0;
      wait_cycles(400);
      expect_pool_status(0);

      name = $sformatf("hotspot%0d pool %0s", weight, (pass == 1) ? "on" : "off");
      hotspot_drops(name, start, period);
      if (pass == 0 && $value$plusargs("hotspot_trace=%s", trace))
        write_trace(trace, weight, period, run, start);
      check_counters();
      report_be_fate();

      offered[pass] = 0;
      lost[pass] = 0;
      offered_bytes[pass] = 0;
      lost_bytes[pass] = 0;
      foreach (env.model.all[i]) begin
        mtm_expect e = env.model.all[i];
        if (e.cls) continue;
        offered[pass]++;
        offered_bytes[pass] += e.in_len;
        if (!e.delivered) begin
          lost[pass]++;
          lost_bytes[pass] += e.in_len;
        end
      end
      frame_loss[pass] = (offered[pass] > 0) ? real'(lost[pass]) / real'(offered[pass]) : 0.0;
      byte_loss[pass] = (offered_bytes[pass] > 0) ? real'(lost_bytes[pass]) / real'(offered_bytes[pass]) : 0.0;
      $display("%0s: %0d cycles, %0d frames offered, %0d lost, %0d bytes offered, %0d lost, ended at cycle %0d",
               name, run, offered[pass], lost[pass], offered_bytes[pass], lost_bytes[pass], env.now);
    end

    frame_ratio = (frame_loss[0] > 0.0) ? frame_loss[1] / frame_loss[0] : 0.0;
    byte_ratio = (byte_loss[0] > 0.0) ? byte_loss[1] / byte_loss[0] : 0.0;
    $display(
        "HOTSPOT%0d %0d cycles per run: frame loss %.2f%% without pool, %.2f%% with pool, byte loss %.2f%% without, %.2f%% with, ratio %.3f (frames) %.3f (bytes)",
        weight, run, 100.0 * frame_loss[0], 100.0 * frame_loss[1], 100.0 * byte_loss[0],
        100.0 * byte_loss[1], frame_ratio, byte_ratio);
    if (offered[0] == 0 || offered[1] != offered[0] || offered_bytes[1] != offered_bytes[0])
      mtm_log::error($sformatf("the two runs offered %0d and %0d frames", offered[0], offered[1]));
    if (frame_loss[1] > 0.5 * frame_loss[0])
      mtm_log::error($sformatf("loss with the pool %.2f%% is more than half of %.2f%% without it",
                               100.0 * frame_loss[1], 100.0 * frame_loss[0]));
  endtask
