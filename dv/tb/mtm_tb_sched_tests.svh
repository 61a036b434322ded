  // scheduled reservations of one cycle against a frozen queue

  function automatic int unsigned sched_mark_addr(int q);
    return RegQueueWatermark + 4 * (NumPorts + q);
  endfunction

  function automatic bit sched_mark_is(string what, int q, word_t data, int words);
    if (int'(data) == words) return 1;
    mtm_log::error($sformatf("%0s: QUEUE_WATERMARK of scheduled queue %0d is %0d, expected %0d",
                             what, q, data, words));
    return 0;
  endfunction

  // the egress is idle, so from two cycles after the write the release position stays put
  task automatic sched_hold(int q);
    reg_write(RegEgressEn, word_t'(portmap_t'(~port_bit(q))));
    wait_cycles(4);
    env.model.sched_freeze(q);
    reg_write(sched_mark_addr(q), '0);
  endtask

  task automatic sched_settle();
    wait_ingress_idle();
    wait_cycles(SchedSettle + 8);
  endtask

  // a stream maximum whose reservation is the given number of words
  function automatic int sched_max_len(int words);
    int length = WordBytes * (words - 1) - int'($urandom_range(0, WordBytes - 1));
    if (length < MinFrameBytes) length = MinFrameBytes;
    if (length > MaxFrameBytes) length = MaxFrameBytes;
    return length;
  endfunction

  function automatic int sched_draw_words();
    int pick = $urandom_range(0, 99);
    if (pick < 45) return $urandom_range(17, 48);
    if (pick < 75) return $urandom_range(49, 160);
    return $urandom_range(161, 382);
  endfunction

  function automatic string sched_state_name(int state);
    case (state)
      SchedPlaced: return "placed";
      SchedDropped: return "dropped";
      default: return "unknown";
    endcase
  endfunction

  task automatic test_sched_fit();
    int q = 5;
    int streams[4] = '{3, 4, 5, 6};
    int hand_state[4] = '{SchedPlaced, SchedPlaced, SchedDropped, SchedPlaced};
    int hand_frame_in[5] = '{1, 1, 0, 1, 2};
    mtm_frame fill[2];
    mtm_frame group[4];
    mtm_expect e;
    mtm_expect order[$];
    longint c0;
    longint previous;
    word_t data;

    set_stream(2, 1'b1, 1522);
    set_stream(3, 1'b1, 308);
    set_stream(4, 1'b1, 648);
    set_stream(5, 1'b1, 320);
    set_stream(6, 1'b1, 64);
    sched_hold(q);

    // two frames of 382 words
    foreach (fill[i]) begin
      fill[i] = send(4, port_bit(q), 1'b1, 2, 64);
      sched_settle();
    end
    reg_read(sched_mark_addr(q), data);
    void'(sched_mark_is("two frames of port 4", q, data, 764));

    // 260 words left: 78 and 163 fit, 81 does not fit the 19 words left, 17 does
    foreach (group[i]) begin
      group[i] = send(i, port_bit(q), 1'b1, streams[i], 64);
      group[i].phase_ps = 0;
    end
    sched_settle();
    c0 = -1;
    foreach (group[i]) begin
      e = find(group[i]);
      if (e == null) begin
        mtm_log::error($sformatf("%0s was not seen at its ingress", group[i].describe()));
        continue;
      end
      if (c0 < 0) c0 = e.first_cycle;
      if (e.first_cycle != c0)
        mtm_log::error($sformatf("%0s started in cycle %0d, not with port 0 in cycle %0d",
                                 e.describe(), e.first_cycle, c0));
      if (e.sched_state != hand_state[i])
        mtm_log::error($sformatf("the model has %0s %0s, the hand calculation %0s", e.describe(),
                                 sched_state_name(e.sched_state), sched_state_name(hand_state[i])));
    end
    $display("first beats of ports 0 to 3 in cycle %0d, reserved in cycle %0d", c0, c0 + 1);
    reg_read(sched_mark_addr(q), data);
    void'(sched_mark_is("after the reservations of ports 0 to 3", q, data, 764 + 78 + 163 + 17));

    reg_write(RegEgressEn, word_t'({NumPorts{1'b1}}));
    drain(1500);

    // reservation order at egress 5
    order = {find(fill[0]), find(fill[1]), find(group[0]), find(group[1]), find(group[3])};
    previous = -1;
    foreach (order[i]) begin
      if (order[i] == null) continue;
      if (!order[i].delivered) begin
        mtm_log::error($sformatf("%0s was not sent", order[i].describe()));
        continue;
      end
      $display("egress %0d: %0s first beat in cycle %0d", q, order[i].describe(),
               order[i].first_valid);
      if (order[i].first_valid <= previous)
        mtm_log::error($sformatf("%0s left ahead of a frame reserved before it",
                                 order[i].describe()));
      previous = order[i].first_valid;
    end
    e = find(group[2]);
    if (e != null && e.delivered) mtm_log::error($sformatf("%0s was sent", e.describe()));

    check_counters();
    foreach (hand_frame_in[p]) begin
      expect_counter(1'b0, p, CntSchedFull, (p == 2) ? 1 : 0);
      expect_counter(1'b0, p, CntFrameIn, hand_frame_in[p]);
    end
    expect_counter(1'b1, q, CntFrameOut, 5);
    $display("%0s", env.model.sched.summary());
  endtask

  // Rounds of a queue held by its egress: frames from two or three ports leave it short of room,
  // then two cycles of first beats from several ports each. The model decides every request.
  task automatic test_sched_fit_random();
    int rounds;
    int q;
    int room;
    int fill_words;
    int fill_count;
    int count;
    int left;
    int pick;
    int sources[$];
    int ports[$];
    int words[$];
    int lengths[$];
    mtm_frame frames[$];
    mtm_frame frame;
    mtm_expect e;
    longint c0;
    word_t data;
    int groups;
    int group_errors;
    int lost;
    int sent_dropped;
    int counted[NumPorts];
    int predicted[NumPorts];
    string line;

    rounds = 40;
    void'($value$plusargs("rounds=%d", rounds));
    mtm_log::max_errors = 1 << 30;
    groups = 0;
    group_errors = 0;
    lost = 0;
    sent_dropped = 0;
    foreach (counted[p]) begin
      counted[p] = 0;
      predicted[p] = 0;
    end

    for (int round = 0; round < rounds; round++) begin
      q = $urandom_range(0, NumPorts - 1);
      sources.delete();
      for (int p = 0; p < NumPorts; p++) if (p != q) sources.push_back(p);
      sources.shuffle();
      sched_hold(q);

      // the room left after the fill, spread over frames of at most 382 words
      room = $urandom_range(8, 420);
      fill_words = SegWords - room;
      fill_count = (fill_words + 381) / 382;
      frames.delete();
      for (int i = 0; i < fill_count; i++) begin
        count = fill_words / fill_count + ((i < fill_words % fill_count) ? 1 : 0);
        set_stream(60 + i, 1'b1, sched_max_len(count));
      end
      for (int i = 0; i < fill_count; i++) begin
        frames.push_back(send(sources[i], port_bit(q), 1'b1, 60 + i, 64));
        wait_cycles(4);
      end
      sched_settle();
      if (env.model.sched.used[q] != fill_words)
        mtm_log::error($sformatf("stimulus: round %0d fills queue %0d with %0d words, planned %0d",
                                 round, q, env.model.sched.used[q], fill_words));
      reg_read(sched_mark_addr(q), data);
      $display("round %0d, queue %0d filled with %0d words by %0d frames, watermark %0d", round, q,
               env.model.sched.used[q], fill_count, data);
      void'(sched_mark_is($sformatf("round %0d fill", round), q, data, env.model.sched.used[q]));

      for (int g = 0; g < 2; g++) begin
        sources.shuffle();
        ports.delete();
        words.delete();
        count = $urandom_range(2, (NumPorts - 1 < 8) ? NumPorts - 1 : 8);
        for (int i = 0; i < count; i++) ports.push_back(sources[i]);
        ports.sort();
        foreach (ports[i]) words.push_back(sched_draw_words());

        // now and then one request takes exactly the room that the ports before it leave
        if ($urandom_range(0, 3) == 0) begin
          pick = $urandom_range(1, count - 1);
          left = env.model.sched.room(q);
          for (int i = 0; i < pick; i++) if (words[i] <= left) left -= words[i];
          if (left >= 17 && left <= 382) words[pick] = left;
        end

        lengths.delete();
        foreach (words[i]) begin
          lengths.push_back(sched_max_len(words[i]));
          set_stream(1 + 8 * g + i, 1'b1, lengths[i]);
        end
        line = $sformatf("round %0d group %0d, queue %0d with %0d words free:", round, g, q,
                         env.model.sched.room(q));
        foreach (ports[i]) begin
          frame = send(ports[i], port_bit(q), 1'b1, 1 + 8 * g + i,
                       $urandom_range(MinFrameBytes, (lengths[i] < 96) ? lengths[i] : 96));
          frame.phase_ps = 0;
          frames.push_back(frame);
        end
        sched_settle();
        groups++;

        // one cycle of first beats, and the model's decision for each
        c0 = -1;
        for (int i = frames.size() - count; i < frames.size(); i++) begin
          e = find(frames[i]);
          if (e == null) begin
            mtm_log::error($sformatf("%0s was not seen at its ingress", frames[i].describe()));
            continue;
          end
          if (c0 < 0) c0 = e.first_cycle;
          if (e.first_cycle != c0)
            mtm_log::error($sformatf("%0s started in cycle %0d, not in cycle %0d", e.describe(),
                                     e.first_cycle, c0));
          line = {line, $sformatf(" port %0d %0d words %0s,", e.src, e.sched_words,
                                  sched_state_name(e.sched_state))};
        end
        line = {line, $sformatf(" first beats in cycle %0d", c0)};
        reg_read(sched_mark_addr(q), data);
        $display("%0s, watermark %0d, model %0d", line, data, env.model.sched.used[q]);
        if (!sched_mark_is(line, q, data, env.model.sched.used[q])) group_errors++;
      end

      reg_write(RegEgressEn, word_t'({NumPorts{1'b1}}));
      drain(1500);
      foreach (frames[i]) begin
        e = find(frames[i]);
        if (e == null) continue;
        if (e.sched_state == SchedPlaced && !e.delivered) begin
          lost++;
          mtm_log::error($sformatf("round %0d: %0s was placed and not sent", round, e.describe()));
        end
        if (e.sched_state == SchedDropped && e.delivered) sent_dropped++;
      end

      // the drops of this round alone, so that one round's fault is not reported again
      for (int p = 0; p < NumPorts; p++) begin
        reg_read(counter_addr(1'b0, p, CntSchedFull), data);
        if (int'(data) - counted[p] != env.model.sched_drops[p] - predicted[p])
          mtm_log::error($sformatf("round %0d: ingress %0d sched_full rose by %0d, the model drops %0d",
                                   round, p, int'(data) - counted[p],
                                   env.model.sched_drops[p] - predicted[p]));
        counted[p] = int'(data);
        predicted[p] = env.model.sched_drops[p];
      end
    end

    check_counters();
    $display("%0d rounds, %0d groups, %0d with the queue's watermark off the model", rounds, groups,
             group_errors);
    $display("%0d placed frames not sent, %0d dropped frames sent", lost, sent_dropped);
    $display("%0s", env.model.sched.summary());
    if (env.model.sched.placed_after_drop == 0)
      mtm_log::error("no request was placed after a drop in its cycle");
  endtask
