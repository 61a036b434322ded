  // ring steps

  // A stalled egress may read ahead into its ring buffer, so a ring filled behind stalled ports
  // starts with a frame longer than any buffer, followed by minimum frames.
  localparam int RingMinWords = (MinFrameBytes + WordBytes - 1) / WordBytes + 1;
  localparam int RingHeadWords = (MaxFrameBytes + WordBytes - 1) / WordBytes + 1;
  localparam int RingLimitFrames = 1 + (NumPorts * BankWords - RingHeadWords) / RingMinWords;
  localparam int RingLimitWords = RingHeadWords + (RingLimitFrames - 1) * RingMinWords;

  task automatic ring_config(int size, bit refused = 0);
    word_t rdata;
    bit slverr;
    apb_access(1'b1, RegRingCfg, word_t'(size), 4'hF, rdata, slverr);
    if (slverr != refused)
      mtm_log::error($sformatf("RING_CFG write of SIZE %0d: pslverr %b, expected %b", size, slverr,
                               refused));
  endtask

  task automatic expect_ring_status(int size, bit change, bit empty);
    word_t data;
    word_t value = {28'h0, empty, change, 2'(size)};
    reg_read(RegRingStatus, data);
    if (data != value)
      mtm_log::error($sformatf("RING_STATUS reads %08x, expected %08x (SIZE %0d CHANGE %0d EMPTY %0d)",
                               data, value, size, change, empty));
  endtask

  task automatic wait_ring_empty(int limit = 40000);
    word_t data;
    longint start = env.now;
    forever begin
      reg_read(RegRingStatus, data);
      if (data[3]) return;
      if (env.now - start > longint'(limit)) begin
        mtm_log::error($sformatf("RING_STATUS.EMPTY still 0 after %0d cycles", limit));
        return;
      end
      wait_cycles(32);
    end
  endtask

  function automatic portmap_t others(int port);
    return ~port_bit(port);
  endfunction

  function automatic portmap_t random_group(int src);
    portmap_t dest;
    do dest = portmap_t'({$urandom, $urandom}) & others(src); while ($countones(dest) < 2);
    return dest;
  endfunction

  // a destination bit may name the source port itself
  function automatic portmap_t random_group_any();
    portmap_t dest;
    do dest = portmap_t'({$urandom, $urandom}); while ($countones(dest) < 2);
    return dest;
  endfunction

  // copies named in deliver must be sent, those in skip must not
  function automatic void mc_expect(mtm_frame frame, portmap_t deliver, portmap_t skip);
    env.model.mc_deliver[frame.id] = deliver;
    env.model.mc_skip[frame.id] = skip;
  endfunction

  task automatic counter_total(bit egress, int index, output int total);
    word_t data;
    total = 0;
    for (int p = 0; p < NumPorts; p++) begin
      reg_read(counter_addr(egress, p, index), data);
      total += int'(data);
    end
  endtask

  task automatic read_counter(bit egress, int port, int index, output int value);
    word_t data;
    reg_read(counter_addr(egress, port, index), data);
    value = int'(data);
  endtask

  // the reservations of every frame sent so far show in frame_in and ring_drop
  task automatic wait_decided_total(int total, int limit = 40000);
    int accepted;
    int dropped;
    longint start = env.now;
    wait_ingress_idle();
    forever begin
      counter_total(1'b0, CntFrameIn, accepted);
      counter_total(1'b0, CntRingDrop, dropped);
      if (accepted + dropped >= total) begin
        if (accepted + dropped > total)
          mtm_log::error($sformatf("frame_in %0d and ring_drop %0d add up to more than the %0d frames sent",
                                   accepted, dropped, total));
        return;
      end
      if (env.now - start > longint'(limit)) begin
        mtm_log::error($sformatf("frame_in %0d and ring_drop %0d of %0d frames after %0d cycles",
                                 accepted, dropped, total, limit));
        return;
      end
      wait_cycles(16);
    end
  endtask

  task automatic wait_counter(bit egress, int port, int index, int value, int limit = 20000);
    int seen;
    longint start = env.now;
    forever begin
      read_counter(egress, port, index, seen);
      if (seen == value) return;
      if (env.now - start > longint'(limit) || seen > value) begin
        mtm_log::error($sformatf("%0s %0d counter %0s is %0d, expected %0d",
                                 egress ? "egress" : "ingress", port,
                                 egress ? egr_counter_name(index) : ing_counter_name(index), seen,
                                 value));
        return;
      end
      wait_cycles(16);
    end
  endtask

  task automatic stall_egress(portmap_t ports);
    for (int p = 0; p < NumPorts; p++) env.egress[p].backpressure_percent = ports[p] ? 100 : 0;
  endtask

  task automatic ring_marks(output int words, output int descs);
    word_t data;
    reg_read(RegRingWatermark, data);
    words = int'(data[13:0]);
    reg_read(RegDescWatermark, data);
    descs = int'(data[9:0]);
  endtask

  task automatic ring_finish();
    int words;
    int descs;
    stall_egress('0);
    egress_enable('1);
    drain();
    wait_ring_empty();
    check_counters();
    report_be_fate();
    ring_marks(words, descs);
    $display("ring watermark %0d words, %0d descriptors", words, descs);
    $display("%0s", env.model.pool.summary());
  endtask

  // ring tests

  // Unicast and multicast frames in rounds. A round is sent only once every frame of the one
  // before has been reserved, so each egress must send the rounds in order, and frames of one
  // source in their arrival order. Each ring size runs once with the egress MACs stalled, so the
  // queues fill with references between unicast frames, and once with them taking beats.
  task automatic test_ring_order();
    int rounds;
    int sizes[2];
    int sent;
    int copies;
    int unicast;
    mtm_frame frame;
    portmap_t dest;

    rounds = 4;
    void'($value$plusargs("rounds=%d", rounds));
    sizes = '{RingSizeFull, RingSizeHalf};
    env.model.no_loss = 1;
    sent = 0;
    copies = 0;
    unicast = 0;
    foreach (sizes[part]) begin
      wait_ring_empty();
      ring_config(sizes[part]);
      for (int stalled = 1; stalled >= 0; stalled--) begin
        stall_egress(stalled ? '1 : '0);
        for (int r = 0; r < rounds; r++) begin
          env.model.round_now++;
          for (int p = 0; p < NumPorts; p++) begin
            int count = $urandom_range(1, 2);
            for (int k = 0; k < count; k++) begin
              if ($urandom_range(0, 1) != 0) begin
                dest = ($urandom_range(0, 3) == 0) ? random_group_any() : random_group(p);
                frame = send(p, dest, 1'b0, 0, random_length(MinFrameBytes, 300));
                mc_must_deliver(frame);
                copies += $countones(dest);
              end else begin
                dest = port_bit((p + $urandom_range(1, NumPorts - 1)) % NumPorts);
                frame = send(p, dest, 1'b0, 0, random_length(MinFrameBytes, 300));
                env.model.directive[frame.id] = MustDeliver;
                unicast++;
              end
              sent++;
            end
          end
          wait_decided_total(sent);
        end
        stall_egress('0);
      end
      drain();
    end
    ring_finish();
    $display("%0d rounds, %0d frames: %0d unicast, %0d multicast copies, order checked at every egress",
             env.model.round_now + 1, sent, unicast, copies);
  endtask

  // per-destination drops: a disabled egress, a queue without room for a reference, and a queue
  // at the reference limit while its pool segment still has room
  task automatic test_ring_dest_drop();
    int src_mc;
    int src_fill;
    int src_fill2;
    int q_off;
    int q_full;
    int q_ok;
    int q_limit;
    int fill[3];
    int in_total;
    mtm_frame frame;
    mtm_frame fills[$];

    src_mc = 7;
    src_fill = 5;
    src_fill2 = 1;
    q_off = 2;
    q_full = 3;
    q_ok = 4;
    q_limit = 6;
    fill = '{382, 382, 259};
    in_total = 0;
    env.model.no_loss = 1;
    env.model.mc_loss_allowed = 1;

    // 1023 words in the fixed segment of q_full, with the pool off
    pool_config(0, 717);
    egress_enable(~port_bit(q_off));
    stall_egress(port_bit(q_full) | port_bit(q_limit));
    foreach (fill[i]) fills.push_back(send_words(src_fill, q_full, fill[i]));
    in_total += 3;
    wait_decided_total(in_total);

    // one word of room and U = 1023, then U = 1024 and no room
    frame = send(src_mc, port_bit(q_full) | port_bit(q_ok) | port_bit(q_off), 1'b0, 0, 100);
    mc_expect(frame, port_bit(q_full) | port_bit(q_ok), port_bit(q_off));
    frame = send(src_mc, port_bit(q_full) | port_bit(q_ok), 1'b0, 0, 120);
    mc_expect(frame, port_bit(q_ok), port_bit(q_full));
    frame = send(src_mc, port_bit(q_full) | port_bit(q_off), 1'b0, 0, 140);
    mc_expect(frame, '0, port_bit(q_full) | port_bit(q_off));
    in_total += 2;
    wait_ingress_idle();
    wait_counter(1'b1, q_full, CntMcDrop, 2);
    wait_counter(1'b1, q_off, CntMcDrop, 2);
    wait_decided_total(in_total);

    // q_limit: 764 fixed words, then 259 words detour above the threshold, U = 1023
    pool_config(1, 717);
    foreach (fill[i]) fills.push_back(send_words(src_fill2, q_limit, fill[i]));
    in_total += 3;
    wait_decided_total(in_total);
    frame = send(src_mc, port_bit(q_limit) | port_bit(q_ok), 1'b0, 0, 100);
    mc_expect(frame, port_bit(q_limit) | port_bit(q_ok), '0);
    frame = send(src_mc, port_bit(q_limit) | port_bit(q_ok), 1'b0, 0, 200);
    mc_expect(frame, port_bit(q_ok), port_bit(q_limit));
    in_total += 2;
    wait_ingress_idle();
    wait_counter(1'b1, q_limit, CntMcDrop, 1);
    wait_decided_total(in_total);
    expect_ring_status(RingSizeFull, 1'b0, 1'b0);

    ring_finish();
    expect_counter(1'b1, q_off, CntMcDrop, 2);
    expect_counter(1'b1, q_full, CntMcDrop, 2);
    expect_counter(1'b1, q_limit, CntMcDrop, 1);
    expect_counter(1'b1, q_ok, CntMcDrop, 0);
    expect_counter(1'b0, src_mc, CntFrameIn, 4);
    expect_counter(1'b0, src_mc, CntRingDrop, 0);
    expect_counter(1'b1, q_ok, CntFrameOut, 4);
    expect_counter(1'b1, q_full, CntFrameOut, 4);
    expect_counter(1'b1, q_limit, CntFrameOut, 4);
    expect_counter(1'b1, q_off, CntFrameOut, 0);
  endtask

  function automatic int ring_words_of(int size);
    return ring_banks_of(size) * BankWords;
  endfunction

  // the head frame for which the minimum frames behind it leave exactly room words of the ring
  function automatic int ring_head_words(int ring_words, int room);
    for (int head = RingHeadWords; head > RingMinWords; head--)
      if ((ring_words - head - room) % RingMinWords == 0) return head;
    return RingHeadWords;
  endfunction

  // One long frame and minimum frames behind two stalled destinations, until the ring holds all
  // but room words. Every later frame is refused for lack of ring room.
  task automatic ring_fill(int size, int room, int extra, ref int total, ref int accepted,
                           ref int dropped);
    int ring_words;
    int head;
    int fits;
    int words;
    int descs;
    mtm_frame frame;
    portmap_t dest;

    ring_words = ring_words_of(size);
    head = ring_head_words(ring_words, room);
    fits = (ring_words - head - room) / RingMinWords;
    dest = port_bit(1) | port_bit(2);
    reg_write(RegRingWatermark, '0);
    reg_write(RegDescWatermark, '0);
    stall_egress(dest);
    mc_must_deliver(send(0, dest, 1'b0, 0, words_bytes(head)));
    for (int i = 0; i < fits + extra; i++) begin
      frame = send(0, dest, 1'b0, 0, MinFrameBytes);
      if (i < fits) mc_must_deliver(frame);
      else mc_expect(frame, '0, dest);
    end
    total += 1 + fits + extra;
    accepted += 1 + fits;
    dropped += extra;
    wait_decided_total(total, 60000);
    expect_counter(1'b0, 0, CntRingDrop, dropped);
    expect_counter(1'b0, 0, CntFrameIn, accepted);
    ring_marks(words, descs);
    $display("ring of %0d words, head frame of %0d words and %0d of %0d words: watermark %0d words, %0d of %0d descriptors, frame %0d refused first",
             ring_words, head, fits, RingMinWords, words, descs, NumDescs, fits + 2);
    if (words != ring_words - room || descs != 1 + fits)
      mtm_log::error($sformatf("ring watermark %0d words and %0d descriptors, expected %0d and %0d",
                               words, descs, ring_words - room, 1 + fits));
    expect_ring_status(size, 1'b0, 1'b0);
    stall_egress('0);
    drain();
    wait_ring_empty();
  endtask

  // The descriptor table covers a full ring of minimum frames, so the ring room runs out first
  // and the descriptors in use reach their highest number with the ring full. At each ring size
  // the ring is filled exactly, then to 16 words short of full, behind two stalled egress ports.
  // Then one old frame whose destination stalls holds the ring while every newer frame is read,
  // and at last the descriptor index wraps.
  task automatic test_ring_desc();
    int extra;
    int total;
    int accepted;
    int words;
    int descs;
    int seen;
    int dropped;
    int wrap;
    int sizes[2];
    mtm_frame frame;

    extra = 8;
    total = 0;
    accepted = 0;
    dropped = 0;
    sizes = '{RingSizeFull, RingSizeHalf};
    env.model.no_loss = 1;
    env.model.mc_loss_allowed = 1;
    foreach (sizes[i]) begin
      ring_config(sizes[i]);
      ring_fill(sizes[i], 0, extra, total, accepted, dropped);
      ring_fill(sizes[i], RingMinWords - 1, extra, total, accepted, dropped);
    end
    ring_config(RingSizeFull);

    // a frame in the ring refuses a size change
    stall_egress(port_bit(1) | port_bit(2));
    mc_must_deliver(send(0, port_bit(1) | port_bit(2), 1'b0, 0, MaxFrameBytes));
    total++;
    wait_decided_total(total, 60000);
    expect_ring_status(RingSizeFull, 1'b0, 1'b0);
    ring_config(RingSizeHalf, 1'b1);
    stall_egress('0);
    drain();
    wait_ring_empty();

    // one old frame for a stalled port holds back the release of every newer frame
    reg_write(RegRingWatermark, '0);
    reg_write(RegDescWatermark, '0);
    stall_egress(port_bit(1));
    frame = send(0, port_bit(1) | port_bit(2), 1'b0, 0, MaxFrameBytes);
    mc_must_deliver(frame);
    for (int i = 1; i < RingLimitFrames + extra; i++) begin
      frame = send(0, port_bit(2) | port_bit(3), 1'b0, 0, MinFrameBytes);
      if (i < RingLimitFrames) mc_must_deliver(frame);
      else mc_expect(frame, '0, port_bit(2) | port_bit(3));
    end
    total += RingLimitFrames + extra;
    dropped += extra;
    wait_decided_total(total, 60000);
    expect_counter(1'b0, 0, CntRingDrop, dropped);
    ring_marks(words, descs);
    $display("ring held by its oldest frame: watermark %0d words, %0d descriptors", words, descs);
    if (words != RingLimitWords || descs != RingLimitFrames)
      mtm_log::error($sformatf("ring watermark %0d words and %0d descriptors, expected %0d and %0d",
                               words, descs, RingLimitWords, RingLimitFrames));
    stall_egress('0);
    drain();
    wait_ring_empty();

    // index wrap with the egress ports reading
    wrap = NumDescs + 64;
    for (int i = 0; i < wrap; i++) mc_must_deliver(send(0, port_bit(1) | port_bit(2), 1'b0, 0,
                                                        MinFrameBytes));
    total += wrap;
    wait_decided_total(total, 80000);
    ring_finish();
    read_counter(1'b0, 0, CntRingDrop, seen);
    $display("%0d multicast frames, %0d dropped for lack of ring room", total, seen);
    if (seen != dropped) mtm_log::error($sformatf("ring_drop %0d, expected %0d", seen, dropped));
  endtask

  // R = 0: every multicast frame is dropped whole and counted, and the pool gets every segment
  task automatic test_ring_off();
    mtm_frame frame;
    mtm_frame held[$];
    int words;
    int descs;

    env.model.no_loss = 1;
    env.model.mc_loss_allowed = 1;
    ring_config(RingSizeOff);
    expect_ring_status(RingSizeOff, 1'b1, 1'b1);
    for (int p = 0; p < NumPorts; p++) begin
      frame = send(p, port_bit((p + 1) % NumPorts), 1'b0, 0, random_length(64, 1522));
      env.model.directive[frame.id] = MustDeliver;
      frame = send(p, random_group(p), 1'b0, 0, random_length(64, 1522));
      mc_expect(frame, '0, frame.dest);
      frame = send(p, others(p), 1'b0, 0, random_length(64, 300));
      mc_expect(frame, '0, frame.dest);
      frame = send(p, port_bit((p + 2) % NumPorts), 1'b0, 0, random_length(64, 300));
      env.model.directive[frame.id] = MustDeliver;
    end
    drain();
    check_counters();
    for (int p = 0; p < NumPorts; p++) begin
      expect_counter(1'b0, p, CntRingDrop, 2);
      expect_counter(1'b0, p, CntFrameIn, 2);
      expect_counter(1'b1, p, CntMcDrop, 0);
      expect_counter(1'b1, p, CntFrameOut, 2);
    end
    ring_marks(words, descs);
    if (words != 0 || descs != 0)
      mtm_log::error($sformatf("ring off, yet ring watermark %0d words and %0d descriptors", words,
                               descs));

    // every pool segment can be granted
    egress_enable('0);
    fill_pool(port_bit(0), PoolSegs, held);
    expect_pool_status(PoolSegs);
    expect_ring_status(RingSizeOff, 1'b0, 1'b1);
    ring_config(RingSizeFull, 1'b1);
    ring_config(RingSizeHalf, 1'b1);
    pool_finish();

    // back on
    expect_ring_status(RingSizeOff, 1'b1, 1'b1);
    ring_config(RingSizeFull);
    for (int p = 0; p < NumPorts; p++) mc_must_deliver(send(p, others(p), 1'b0, 0, 200));
    ring_finish();
  endtask

  // size changes: refused while a descriptor is in use or a claimed segment is held, taken when
  // the ring is empty, and while the reservation pipeline is busy with unicast frames
  task automatic test_ring_size();
    mtm_frame frame;
    mtm_frame held[$];
    int target;
    int holders;
    int accepted;
    int tries;
    word_t rdata;
    bit slverr;
    portmap_t skip;

    env.model.no_loss = 1;
    expect_ring_status(RingSizeFull, 1'b1, 1'b1);
    ring_config(3, 1'b1);
    ring_config(RingSizeFull);

    // a frame read by one destination but not the other
    stall_egress(port_bit(4));
    frame = send(0, port_bit(4) | port_bit(5), 1'b0, 0, MaxFrameBytes);
    mc_must_deliver(frame);
    wait_decided_total(1);
    wait_counter(1'b1, 5, CntFrameOut, 1);
    expect_ring_status(RingSizeFull, 1'b0, 1'b0);
    ring_config(RingSizeHalf, 1'b1);
    ring_config(RingSizeOff, 1'b1);
    ring_config(RingSizeFull);
    stall_egress('0);
    wait_counter(1'b1, 4, CntFrameOut, 1);
    wait_ring_empty();
    expect_ring_status(RingSizeFull, 1'b1, 1'b1);
    ring_config(RingSizeHalf);
    expect_ring_status(RingSizeHalf, 1'b1, 1'b1);

    // with R = N/2 the queues hold the lowest segment that R = N claims
    target = PoolSegs - NumPorts / PoolSegmentBanks + 1;
    holders = target / 2;
    skip = '0;
    for (int q = holders; q < NumPorts; q++) skip[q] = 1'b1;
    egress_enable('0);
    fill_pool(skip, target, held);
    expect_pool_status(target);
    expect_ring_status(RingSizeHalf, 1'b0, 1'b1);
    ring_config(RingSizeFull, 1'b1);
    ring_config(RingSizeOff);
    ring_config(RingSizeHalf);
    ring_config(RingSizeFull, 1'b1);
    pool_finish();
    expect_ring_status(RingSizeHalf, 1'b1, 1'b1);
    ring_config(RingSizeFull);
    expect_ring_status(RingSizeFull, 1'b1, 1'b1);

    // writes while unicast frames keep the pipeline busy, each answered within three waits. The
    // pool model does not follow the segments a size change claims in the middle of a decision
    // window, so it only counts here, and every frame must still arrive.
    env.model.pool.strict = 0;
    for (int p = 0; p < NumPorts; p++) begin
      env.traffic[p] = new(p);
      env.traffic[p].load_percent = 40;
      env.traffic[p].add(make_flow(1'b0, 0, DestOthers, '0, 64, 600));
    end
    wait_cycles(2000);
    accepted = 0;
    tries = 40;
    for (int i = 0; i < tries; i++) begin
      apb_access(1'b1, RegRingCfg, word_t'((i % 2 != 0) ? RingSizeHalf : RingSizeFull), 4'hF,
                 rdata, slverr);
      accepted += !slverr;
      wait_cycles($urandom_range(10, 200));
    end
    stop_traffic();
    $display("%0d of %0d size changes taken under unicast traffic", accepted, tries);
    drain();
    ring_config(RingSizeFull);
    for (int p = 0; p < NumPorts; p++) mc_must_deliver(send(p, others(p), 1'b0, 0, 500));
    ring_finish();
  endtask

  // one port broadcasts at line rate, every copy must leave without an underrun
  task automatic test_ring_broadcast(bit half);
    int run;
    int size;
    int src;
    longint start;
    int words;
    int descs;
    int frames;
    int copies;
    int underruns;

    run = 200000;
    size = RingSizeFull;
    src = 0;
    if (half) size = RingSizeHalf;
    void'($value$plusargs("cycles=%d", run));
    ring_config(size);
    env.model.no_loss = 1;
    env.traffic[src] = new(src);
    env.traffic[src].add(make_flow(1'b0, 0, DestFixed, others(src), 64, MaxFrameBytes));
    start = env.now;
    while (env.now < start + longint'(run)) @(posedge clk);
    stop_traffic();
    ring_finish();

    frames = 0;
    copies = 0;
    foreach (env.model.mc_all[i]) begin
      frames++;
      copies += $countones(env.model.mc_all[i].sent);
    end
    underruns = 0;
    for (int p = 0; p < NumPorts; p++) underruns += env.egress[p].underrun_frames;
    ring_marks(words, descs);
    $display("broadcast at line rate, ring of %0d banks: %0d frames in %0d cycles, %0d copies sent of %0d, %0d underrun frames",
             ring_banks_of(size), frames, run, copies, frames * (NumPorts - 1), underruns);
    $display("broadcast ring watermark %0d words, %0d descriptors", words, descs);
    if (copies != frames * (NumPorts - 1))
      mtm_log::error($sformatf("%0d copies sent, expected %0d", copies, frames * (NumPorts - 1)));
  endtask

  // Design review finding 5: two broadcast sources, and long unicast frames from two more ports
  // keep one destination busy. The other ports must keep reserving and no staging RAM may
  // overflow. Drops at the overloaded destination are allowed and counted.
  task automatic test_ring_review5();
    int run;
    int windows;
    int hot;
    int previous[NumPorts];
    int now_in[NumPorts];
    int decided[NumPorts];
    int stalls;
    int value;
    longint start;
    mtm_flow flow;

    run = 60000;
    void'($value$plusargs("cycles=%d", run));
    windows = 8;
    hot = 4;
    env.model.mc_loss_allowed = 1;
    for (int p = 0; p < NumPorts; p++) begin
      env.traffic[p] = new(p);
      if (p < 2) begin
        env.traffic[p].load_percent = 40;
        env.traffic[p].add(make_flow(1'b0, 0, DestFixed, others(p), 64, MaxFrameBytes));
      end else if (p < hot) begin
        env.traffic[p].add(make_flow(1'b0, 0, DestFixed, port_bit(hot), 1400, MaxFrameBytes));
      end else begin
        env.traffic[p].load_percent = 20;
        flow = make_flow(1'b0, 0, DestInSet, others(hot) & others(p), 64, MaxFrameBytes);
        env.traffic[p].add(flow);
      end
    end

    // every port has frames decided in every window, accepted or dropped
    stalls = 0;
    for (int p = 0; p < NumPorts; p++) previous[p] = 0;
    start = env.now;
    for (int w = 0; w < windows; w++) begin
      wait_cycles(run / windows);
      for (int p = 0; p < NumPorts; p++) begin
        read_counter(1'b0, p, CntFrameIn, now_in[p]);
        decided[p] = now_in[p];
        read_counter(1'b0, p, CntBeFull, value);
        decided[p] += value;
        read_counter(1'b0, p, CntPoolFull, value);
        decided[p] += value;
        read_counter(1'b0, p, CntRingDrop, value);
        decided[p] += value;
        if (decided[p] == previous[p]) begin
          stalls++;
          mtm_log::error($sformatf("ingress %0d had no frame decided in window %0d", p, w));
        end
        previous[p] = decided[p];
      end
    end
    stop_traffic();
    drain();
    check_counters();
    report_be_fate();
    for (int p = 0; p < NumPorts; p++) begin
      read_counter(1'b0, p, CntStagingFull, value);
      if (value != 0) mtm_log::error($sformatf("ingress %0d staging_full is %0d", p, value));
      if (env.egress[p].underrun_frames != 0)
        mtm_log::error($sformatf("egress %0d underran in %0d frames", p, env.egress[p].underrun_frames));
    end
    for (int p = 0; p < NumPorts; p++) begin
      read_counter(1'b1, p, CntMcDrop, value);
      $display("port %0d: %0d frames reserved, mc_drop %0d", p, now_in[p], value);
    end
    $display("%0d windows of %0d cycles, %0d without a reservation at some port", windows,
             run / windows, stalls);
  endtask

  // Multicast requests that meet a pending reference or a request in the pipeline are passed over
  // and retried. In every round each port but the last ends a multicast frame to one group in the
  // same cycle, followed by a unicast frame into the group and a multicast frame to a group that
  // shares a port with it. The last port sends unicast frames outside both groups. The first two
  // rounds of each ring size run with every egress MAC stalled, and hold at most 2 x 2 x (N - 1)
  // frames of 33 words in the ring.
  task automatic test_ring_retry();
    int rounds;
    int sizes[2];
    int sent[NumPorts];
    int total;
    int bystander;
    int outside;
    int members[$];
    portmap_t group;
    portmap_t second;
    mtm_frame first[$];
    mtm_frame frame;
    longint last;
    int length;
    int count;

    rounds = 6;
    void'($value$plusargs("rounds=%d", rounds));
    sizes = '{RingSizeFull, RingSizeHalf};
    bystander = NumPorts - 1;
    total = 0;
    foreach (sent[p]) sent[p] = 0;
    env.model.no_loss = 1;
    foreach (sizes[part]) begin
      wait_ring_empty();
      ring_config(sizes[part]);
      for (int r = 0; r < rounds; r++) begin
        // the group ports get two frames from every other port in a round, far above line rate,
        // so a round that is read starts with an empty ring
        stall_egress((r < 2) ? '1 : '0);
        if (r >= 2) wait_ring_empty();
        env.model.round_now++;

        // two groups among the first N - 1 ports that share one port
        members.delete();
        for (int p = 0; p < bystander; p++) members.push_back(p);
        members.shuffle();
        group = '0;
        count = $urandom_range(2, 4);
        for (int k = 0; k < count; k++) group[members[k]] = 1'b1;
        second = port_bit(members[0]);
        count = $urandom_range(1, 2);
        for (int k = 4; k < 4 + count; k++) second[members[k]] = 1'b1;
        outside = members[6];

        length = random_length(MinFrameBytes, 128);
        first.delete();
        for (int p = 0; p < bystander; p++) begin
          frame = send(p, group, 1'b0, 0, length);
          frame.phase_ps = 0;
          mc_must_deliver(frame);
          first.push_back(frame);
          frame = send(p, port_bit(members[$urandom_range(0, 1)]), 1'b0, 0,
                       random_length(MinFrameBytes, 96));
          env.model.directive[frame.id] = MustDeliver;
          mc_must_deliver(send(p, second, 1'b0, 0, random_length(MinFrameBytes, 128)));
          sent[p] += 3;
        end
        for (int k = 0; k < 6; k++) begin
          frame = send(bystander, port_bit(outside), 1'b0, 0, MinFrameBytes);
          env.model.directive[frame.id] = MustDeliver;
        end
        sent[bystander] += 6;
        total += 3 * bystander + 6;
        wait_decided_total(total);

        // the first frames of all ports ended in one cycle
        last = -1;
        foreach (first[i]) begin
          if (!env.model.mc_by_id.exists(first[i].id)) continue;
          if (last >= 0 && env.model.mc_by_id[first[i].id].last_cycle != last)
            mtm_log::error($sformatf("round %0d: multicast frames to %b did not end in one cycle",
                                     env.model.round_now, group));
          last = env.model.mc_by_id[first[i].id].last_cycle;
        end
      end
      stall_egress('0);
      drain();
    end
    ring_finish();
    for (int p = 0; p < NumPorts; p++) begin
      expect_counter(1'b0, p, CntFrameIn, sent[p]);
      expect_counter(1'b0, p, CntRingDrop, 0);
      expect_counter(1'b1, p, CntMcDrop, 0);
    end
    $display("%0d rounds, %0d frames, %0d pairs of multicast frames compared at two egress ports",
             env.model.round_now + 1, total, env.model.merge_pairs);
  endtask

  // Multicast bursts under unicast traffic at 40% load, and a size change between bursts once the
  // ring is empty: N to N/2, to 0, to N, to 0, to N/2, to N. While POOL_WATERMARK stays at or
  // below the lowest segment that a ring of N banks claims, no claimed segment has been granted,
  // so every write must be taken. Frames of a burst at size 0 are dropped whole.
  task automatic test_ring_resize();
    int plan[7];
    int bursts;
    int boundary;
    int ring_drops[NumPorts];
    int value;
    word_t data;
    mtm_frame burst[$];
    mtm_frame frame;
    longint start;
    bit waiting;

    plan = '{RingSizeFull, RingSizeHalf, RingSizeOff, RingSizeFull, RingSizeOff, RingSizeHalf,
             RingSizeFull};
    bursts = 3;
    boundary = PoolSegs - NumPorts / PoolSegmentBanks;
    foreach (ring_drops[p]) ring_drops[p] = 0;
    env.model.no_loss = 1;
    env.model.mc_loss_allowed = 1;
    for (int p = 0; p < NumPorts; p++) begin
      env.traffic[p] = new(p);
      env.traffic[p].load_percent = 40;
      env.traffic[p].add(make_flow(1'b0, 0, DestOthers, '0, 64, 600));
    end
    wait_cycles(2000);

    foreach (plan[step]) begin
      if (step > 0) begin
        reg_read(RegPoolWatermark, data);
        if (int'(data[5:0]) > boundary)
          mtm_log::error($sformatf("POOL_WATERMARK %0d above segment %0d, the size write cannot be predicted",
                                   data[5:0], boundary));
        ring_config(plan[step]);
        expect_ring_status(plan[step], 1'b1, 1'b1);
      end

      // a burst of multicast frames from every port
      burst.delete();
      for (int k = 0; k < bursts; k++) begin
        for (int p = 0; p < NumPorts; p++) begin
          frame = send(p, random_group(p), 1'b0, 0, random_length(MinFrameBytes, 200));
          if (plan[step] == RingSizeOff) begin
            mc_expect(frame, '0, frame.dest);
            ring_drops[p]++;
          end else begin
            mc_must_deliver(frame);
          end
          burst.push_back(frame);
        end
      end

      // every frame of the burst decided, and every copy sent
      start = env.now;
      do begin
        wait_cycles(32);
        waiting = 0;
        foreach (burst[i]) begin
          if (!env.model.mc_by_id.exists(burst[i].id)) waiting = 1;
          else if (plan[step] != RingSizeOff && env.model.mc_by_id[burst[i].id].resolved !=
                   burst[i].dest)
            waiting = 1;
        end
      end while (waiting && env.now < start + 60000);
      if (waiting) mtm_log::error($sformatf("burst at ring size %0d not sent after 60000 cycles",
                                            plan[step]));
      if (plan[step] == RingSizeOff)
        for (int p = 0; p < NumPorts; p++) wait_counter(1'b0, p, CntRingDrop, ring_drops[p]);
      wait_ring_empty();
    end

    stop_traffic();
    ring_finish();
    for (int p = 0; p < NumPorts; p++) begin
      expect_counter(1'b0, p, CntRingDrop, ring_drops[p]);
      expect_counter(1'b1, p, CntMcDrop, 0);
    end
    reg_read(RegPoolWatermark, data);
    $display("%0d size changes under unicast traffic, %0d multicast frames dropped whole at size 0, at most %0d pool segments in use",
             $size(plan) - 1, bursts * NumPorts * 2, data[5:0]);
  endtask

  // A unicast detour and references in one queue. The queue fills its fixed segment to 696 words
  // and detours into a pool segment up to word 1023. Its MAC then takes every frame but the last
  // one in the segment, so U is 259. A reference fills the segment, the next one finds the
  // continuation open and returns it to the fixed segment at offset 696. A unicast frame is placed
  // there, one above a threshold of 0 detours into a second segment, a reference follows it in that
  // segment, and a unicast frame after it. Each step is decided before the next one is sent, so
  // the egress must send them in this order.
  task automatic test_ring_detour();
    int queue;
    int other;
    int src_uni;
    int src_mc;
    int sizes[6];
    int outcomes[6];
    int total;
    mtm_frame frames[$];
    mtm_frame frame;

    queue = 3;
    other = 5;
    src_uni = 1;
    src_mc = 6;
    sizes = '{17, 382, 297, 382, 100, 29};
    outcomes = '{PlaceFixed, PlaceFixed, PlaceFixed, PlaceDetour, PlaceSegment, PlaceSegment};
    env.model.no_loss = 1;
    total = 0;

    egress_enable(~port_bit(queue));
    env.model.round_now++;
    foreach (sizes[i]) begin
      frame = send_words(src_uni, queue, sizes[i]);
      expect_outcome(frame, outcomes[i]);
      frames.push_back(frame);
    end
    total += $size(sizes);
    wait_decided_total(total);
    expect_pool_status(1);

    // 696 fixed words, then 382 + 100 + 29 words in the pool segment, up to its word 510. The
    // MAC takes frames up to the second one in the pool segment, so 29 words are in use and the
    // fixed words before the return count 696 are released.
    egress_enable('1);
    wait_sent(frames[4]);
    stall_egress(port_bit(queue));
    wait_cycles(200);

    // reference at word 511 of the segment, then one that returns to fixed offset 696
    for (int k = 0; k < 2; k++) begin
      env.model.round_now++;
      mc_must_deliver(send(src_mc, port_bit(queue) | port_bit(other), 1'b0, 0, 100 + 20 * k));
      total++;
      wait_decided_total(total);
    end

    // below the threshold (U = 31) with 1023 fixed words free: placed in the fixed segment
    env.model.round_now++;
    frames.push_back(send_words(src_uni, queue, 382));
    total++;
    wait_decided_total(total);
    expect_pool_status(1);

    // above a threshold of 0 with one of eight detour records in use: a second segment for 51
    // words, a reference in it and 26 words after it
    pool_config(1, 0);
    env.model.round_now++;
    frames.push_back(send_words(src_uni, queue, 200));
    total++;
    wait_decided_total(total);
    expect_pool_status(2);
    env.model.round_now++;
    mc_must_deliver(send(src_mc, port_bit(queue) | port_bit(other), 1'b0, 0, 300));
    total++;
    wait_decided_total(total);
    env.model.round_now++;
    frames.push_back(send_words(src_uni, queue, 100));
    total++;
    wait_decided_total(total);
    expect_pool_status(2);
    pool_config(1, 717);

    stall_egress('0);
    ring_finish();
    wait_cycles(100);
    expect_pool_status(0);
    expect_counter(1'b0, src_uni, CntFrameIn, 9);
    expect_counter(1'b0, src_mc, CntFrameIn, 3);
    expect_counter(1'b1, queue, CntFrameOut, 12);
    expect_counter(1'b1, queue, CntMcDrop, 0);
    for (int p = 0; p < NumPorts; p++) begin
      expect_counter(1'b0, p, CntBeFull, 0);
      expect_counter(1'b0, p, CntPoolFull, 0);
    end
  endtask

  // RING_STATUS with LENT, read past the register model
  task automatic expect_ring_lent(int size, bit change, bit empty, bit lent);
    mtm_apb_txn txn = new();
    word_t value = {27'h0, lent, empty, change, 2'(size)};
    txn.write = 0;
    txn.addr = RegRingStatus;
    txn.strb = '0;
    txn.check = 0;
    env.apb.queue.push_back(txn);
    while (!txn.done) @(posedge clk);
    if (txn.slverr || txn.rdata != value)
      mtm_log::error($sformatf("RING_STATUS reads %08x, expected %08x (SIZE %0d CHANGE %0d EMPTY %0d LENT %0d)",
                               txn.rdata, value, size, change, empty, lent));
  endtask

  // The model bounds a queue with an open reference loosely, so it may allow a grant that the
  // hand calculation rules out. The drop is then checked by its counter, the pool status and the
  // frame never being sent, and the model must only allow it.
  task automatic expect_allowed(mtm_frame frame, int outcome);
    mtm_pool_frame entry;
    wait_decided(frame);
    entry = pool_entry(frame);
    if (entry == null || !entry.outcomes[outcome])
      mtm_log::error($sformatf("%0s: the hand calculation gives %0s, which the pool model rules out",
                               frame.describe(), outcome_names(1 << outcome)));
  endtask

  // The ring at N lends its segments to enabled queues while it is empty. The queues take every
  // segment it does not claim with their egress disabled, then two of them are enabled with their
  // MACs stalled. A spare queue, enabled and stalled, fills its fixed segment so that it stays
  // above the threshold even if its egress has read the two short frames at its head, so its
  // next frame must take a pool segment and cannot fit in the fixed free words. A
  // multicast frame held at a stalled destination keeps a descriptor in use, so that frame is
  // dropped as pool_full. Once the ring is empty a crossing frame of the first queue takes the
  // lowest claimed segment, a multicast frame finds no ring room and stops the lending, so the
  // spare queue is refused a claimed segment again. After the first queue has drained, a
  // multicast frame is stored again.
  //
  // A crossing frame of a stalled holder is not used for the drops, because a return to its
  // fixed segment is allowed whenever no segment is free and the words fit, and the fixed free
  // words depend on how far its egress has read ahead.
  task automatic test_ring_lend();
    int unclaimed;
    int holder;
    int other;
    int spare;
    int holder_segs;
    int holder_frames;
    int offset;
    int spare_words[4] = '{17, 17, 382, 382};
    int src;
    int total;
    portmap_t dest;
    mtm_frame held[$];
    mtm_frame mine[$];
    mtm_frame step[$];
    mtm_frame frame;

    unclaimed = PoolSegs - NumPorts / PoolSegmentBanks;
    src = 0;
    spare = NumPorts - 3;
    dest = port_bit(NumPorts - 2) | port_bit(NumPorts - 1);
    env.model.no_loss = 1;
    egress_enable('0);
    fill_pool(dest | port_bit(spare), unclaimed, held);
    expect_pool_status(unclaimed);
    holder = fill_holders[0];
    other = fill_holders[1];
    if (fill_holders[fill_holders.size()-1] >= spare)
      $fatal(1, "ring_lend: the spare queue or the multicast destinations hold segments");
    total = held.size();

    // The first holder has 781 fixed words and its pool frames of 382 words: large 5 frames in
    // 4 segments, the last at offset 374, small 6 in 5, offset 244. Its next 382-word frame
    // therefore crosses the segment end. With at most the 17-word frame read, U is at least
    // 2674 of C 3072 (small 3056 of 3584), above 717/1024, so the continuation of that frame
    // takes a new segment whenever one is free for the queue.
    holder_segs = fill_counts[0];
    holder_frames = 0;
    while (fill_segments(holder_frames) < holder_segs) holder_frames++;
    offset = 382 * holder_frames - (holder_segs - 1) * PoolSegmentWords;
    if (offset + 382 <= PoolSegmentWords ||
        1024 * (781 - 17 + 382 * holder_frames) <=
        ThresholdReset * (SegWords + holder_segs * PoolSegmentWords))
      $fatal(1, "ring_lend: the first holder's next frame does not cross above the threshold");
    stall_egress(port_bit(holder) | port_bit(other) | port_bit(NumPorts - 2) | port_bit(spare));
    egress_enable(dest | port_bit(holder) | port_bit(other) | port_bit(spare));
    wait_cycles(200);

    // the spare queue: 798 fixed words, at most the first two frames read, so U is at least 764
    foreach (spare_words[k]) begin
      frame = send_words(spare + 1, spare, spare_words[k]);
      step.push_back(frame);
      mine.push_back(frame);
    end
    total += step.size();
    foreach (step[k]) expect_outcome(step[k], PlaceFixed);

    // a descriptor in use, and a frame above the threshold that finds only claimed segments free
    mc_must_deliver(send(src, dest, 1'b0, 0, MaxFrameBytes));
    total++;
    wait_decided_total(total);
    env.model.pool.ring_held = 1;
    frame = send(spare + 1, port_bit(spare), 1'b0, 0, MaxFrameBytes);
    env.model.directive[frame.id] = MustSkip;
    expect_allowed(frame, DropPoolFull);
    expect_pool_status(unclaimed);
    expect_counter(1'b0, spare + 1, CntPoolFull, 1);

    // the ring empties and lends the lowest claimed segment, large 48 and small 24, which the
    // crossing frame takes with 244 (small 114) of its words
    stall_egress(port_bit(holder) | port_bit(other) | port_bit(spare));
    env.model.pool.ring_held = 0;
    wait_ring_empty();
    wait_cycles(100);
    frame = send_words(holder + 1, holder, 382);
    expect_outcome(frame, PlaceContinue);
    mine.push_back(frame);
    total++;
    expect_pool_status(unclaimed + 1);
    expect_ring_lent(RingSizeFull, 1'b1, 1'b1, 1'b1);

    // no ring room while the segment is lent, and the refusal stops the lending
    frame = send(src, dest, 1'b0, 0, 200);
    mc_expect(frame, '0, dest);
    total++;
    wait_decided_total(total);
    expect_counter(1'b0, src, CntRingDrop, 1);
    env.model.pool.lend_stopped = 1;
    frame = send(spare + 1, port_bit(spare), 1'b0, 0, MaxFrameBytes);
    env.model.directive[frame.id] = MustSkip;
    expect_allowed(frame, DropPoolFull);
    expect_counter(1'b0, spare + 1, CntPoolFull, 2);
    expect_pool_status(unclaimed + 1);

    // the first queue drains and gives back its segments and the lent one
    stall_egress(port_bit(other) | port_bit(spare));
    foreach (held[i]) if (port_index(held[i].dest) == holder) wait_sent(held[i]);
    foreach (mine[i]) if (port_index(mine[i].dest) == holder) wait_sent(mine[i]);
    wait_cycles(500);
    expect_pool_status(unclaimed + 1 - (holder_segs + 1));
    expect_ring_lent(RingSizeFull, 1'b1, 1'b1, 1'b0);
    mc_must_deliver(send(src, dest, 1'b0, 0, 300));
    total++;
    wait_decided_total(total);
    env.model.pool.lend_stopped = 0;

    stall_egress('0);
    pool_finish();
    wait_ring_empty();
    expect_counter(1'b0, src, CntRingDrop, 1);
    expect_counter(1'b0, src, CntFrameIn, 2);
    expect_counter(1'b0, holder + 1, CntPoolFull, 0);
    expect_counter(1'b0, spare + 1, CntPoolFull, 2);
    expect_counter(1'b1, NumPorts - 2, CntFrameOut, 2);
  endtask

  // A MAC that holds the first beat of a ring frame lets its egress read at most 17 data words of
  // it, the presented beat and 16 buffered words. A frame of 18 data words therefore keeps its
  // descriptor while both destinations stall, and a frame of 17 may be freed.
  task automatic test_ring_readahead();
    portmap_t dest = port_bit(NumPorts - 2) | port_bit(NumPorts - 1);
    int lengths[2] = '{72, 68};
    word_t data;
    mtm_frame frame;

    env.model.no_loss = 1;
    foreach (lengths[k]) begin
      stall_egress(dest);
      frame = send(1, dest, 1'b0, 0, lengths[k]);
      mc_must_deliver(frame);
      wait_ingress_idle();
      wait_cycles(2000);
      for (int d = NumPorts - 2; d < NumPorts; d++)
      if (env.egress[d].first_valid < 0 || env.egress[d].current != null)
        mtm_log::error($sformatf("ring read-ahead: egress %0d does not hold the first beat of the frame (%0s)",
                                 d, env.egress[d].describe()));
      reg_read(RegRingStatus, data);
      if (k == 0 && data[3])
        mtm_log::error("RING_STATUS.EMPTY 1 while both MACs hold the first beat of a ring frame of 18 data words");
      $display("ring frame of %0d data words, both MACs stalled at its first beat: EMPTY %0d",
               (lengths[k] + WordBytes - 1) / WordBytes, data[3]);
      stall_egress('0);
      wait_ring_empty();
    end
    ring_finish();
  endtask

  function automatic longint copy_first(mtm_frame frame, int port);
    longint key = mtm_ref_model::copy_key(frame.id, port);
    if (!env.model.by_copy.exists(key) || !env.model.by_copy[key].delivered) return -1;
    return env.model.by_copy[key].first_valid;
  endfunction

  // Multicast requests that wait in one cycle are acknowledged one a cycle in round-robin order
  // from the port after the one acknowledged last. In each round the first frame ends two
  // cycles ahead of the others and is acknowledged alone, and its destinations hold the others
  // back until its references are written, so they wait together. Each destination must send
  // the frames in that order.
  task automatic test_ring_ack_order();
    portmap_t dest = port_bit(NumPorts - 2) | port_bit(NumPorts - 1);
    int sources[2][4] = '{'{3, 0, 1, 2}, '{1, 0, 2, 4}};
    int expected[2][4] = '{'{3, 0, 1, 2}, '{1, 2, 4, 0}};
    mtm_frame frames[4];
    longint start;
    longint first;
    int order[$];

    env.model.no_loss = 1;
    foreach (sources[r]) begin
      wait_cycles(200);
      foreach (sources[r][k]) begin
        frames[k] = new(sources[r][k], dest, 1'b0, 0, 100);
        if (k > 0) begin
          frames[k].stall_beat = 0;
          frames[k].stall_cycles = 2;
        end
        mc_must_deliver(frames[k]);
      end
      foreach (frames[k]) env.ingress[frames[k].src].queue.push_back(frames[k]);
      start = env.now;
      wait_ingress_idle();
      forever begin
        bit done = 1;
        foreach (frames[k])
        for (int d = NumPorts - 2; d < NumPorts; d++) if (copy_first(frames[k], d) < 0) done = 0;
        if (done) break;
        if (env.now - start > 20000) begin
          mtm_log::error($sformatf("ring acknowledgement order: round %0d not sent", r));
          break;
        end
        wait_cycles(16);
      end
      for (int d = NumPorts - 2; d < NumPorts; d++) begin
        order.delete();
        for (int n = 0; n < 4; n++) begin
          int next = -1;
          foreach (frames[k]) begin
            first = copy_first(frames[k], d);
            if (first < 0 || (n > 0 && first <= copy_first(frames[order[n-1]], d))) continue;
            if (next < 0 || first < copy_first(frames[next], d)) next = k;
          end
          if (next < 0) break;
          order.push_back(next);
        end
        foreach (order[n])
        if (frames[order[n]].src != expected[r][n]) begin
          mtm_log::error($sformatf("ring acknowledgement order: egress %0d sent the frames of ports %0d %0d %0d %0d, expected %0d %0d %0d %0d",
                                   d, frames[order[0]].src, frames[order[1]].src,
                                   frames[order[2]].src, frames[order[3]].src, expected[r][0],
                                   expected[r][1], expected[r][2], expected[r][3]));
          break;
        end
        if (order.size() != 4)
          mtm_log::error($sformatf("ring acknowledgement order: egress %0d sent %0d of 4 frames",
                                   d, order.size()));
      end
    end
    ring_finish();
  endtask

  task automatic test_ring(string name);
    case (name)
      "ring_order": test_ring_order();
      "ring_dest_drop": test_ring_dest_drop();
      "ring_desc": test_ring_desc();
      "ring_off": test_ring_off();
      "ring_size": test_ring_size();
      "ring_broadcast": test_ring_broadcast(1'b0);
      "ring_broadcast_half": test_ring_broadcast(1'b1);
      "ring_review5": test_ring_review5();
      "ring_retry": test_ring_retry();
      "ring_resize": test_ring_resize();
      "ring_detour": test_ring_detour();
      "ring_lend": test_ring_lend();
      "ring_readahead": test_ring_readahead();
      "ring_ack_order": test_ring_ack_order();
      default: $fatal(1, "unknown test %0s", name);
    endcase
  endtask
