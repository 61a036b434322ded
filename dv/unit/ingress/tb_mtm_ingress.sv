module tb_mtm_ingress;
  import mtm_pkg::*;

  localparam int unsigned EvtW = $bits(ing_evt_t);
  localparam int unsigned RspDelay = 3;
  // a scheduled request made in cycle R is answered in R + SchedRspDelay
  localparam int unsigned SchedRspDelay = 2;
  // a scheduled data word is written no earlier than this many cycles after its beat
  localparam int unsigned SchedWordDelay = 3;
  localparam int StagingFrames = 64;

  typedef struct packed {
    logic  last;
    logic  rewrite;
    word_t data;
  } exp_word_t;

  typedef struct packed {
    portmap_t    dest;
    rsv_t        words;
    rsv_status_e status;
  } exp_be_req_t;

  typedef struct packed {
    port_t       dest;
    rsv_t        words;
    logic        ok;
    int unsigned c0;
  } exp_sched_req_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  logic s_tvalid = 1'b0;
  logic s_tready;
  word_t s_tdata = '0;
  keep_t s_tkeep = '0;
  logic s_tlast = 1'b0;
  ing_user_t s_tuser = '0;
  logic enable = 1'b1;
  stream_cfg_t [NumStreams-1:0] stream_cfg = '0;
  sched_rsv_req_t sched_rsv_req;
  sched_rsv_rsp_t sched_rsv_rsp = '0;
  sched_rsv_rsp_t sched_rsp_decided = '0;
  be_rsv_req_t be_rsv_req;
  logic be_rsv_ack;
  be_rsv_rsp_t be_rsv_rsp = '0;
  wr_req_t wr_req;
  logic wr_gnt;
  ing_evt_t evt;

  // responder and slot controls
  int unsigned gnt_percent = 100;
  int unsigned ack_percent = 100;
  logic gnt_allow = 1'b1;
  logic gnt_block = 1'b0;
  logic rewrite_block = 1'b0;
  logic ack_allow = 1'b1;
  logic ack_hold = 1'b0;
  logic exact_timing = 1'b0;

  exp_word_t exp_sched[$];
  exp_word_t exp_be[$];
  exp_be_req_t exp_be_req[$];
  exp_sched_req_t exp_sched_req[$];
  int unsigned sched_beat_cycle[$];
  int exp_evt[EvtW];
  int got_evt[EvtW];
  int errors = 0;
  int checked_sched = 0;
  int checked_be = 0;
  int checked_timing = 0;
  int sched_waited = 0;
  int unsigned sched_release_cycle = 0;
  rsv_status_e be_rsp_status[RspDelay];
  logic [RspDelay-1:0] be_rsp_pipe = '0;

  always #5 clk = ~clk;

  always_ff @(posedge clk) cycle <= cycle + 1;

  mtm_ingress u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_tvalid_i     (s_tvalid),
      .s_tready_o     (s_tready),
      .s_tdata_i      (s_tdata),
      .s_tkeep_i      (s_tkeep),
      .s_tlast_i      (s_tlast),
      .s_tuser_i      (s_tuser),
      .itime_i        (itime_t'(cycle)),
      .enable_i       (enable),
      .stream_cfg_i   (stream_cfg),
      .sched_rsv_req_o(sched_rsv_req),
      .sched_rsv_rsp_i(sched_rsv_rsp),
      .be_rsv_req_o   (be_rsv_req),
      .be_rsv_ack_i   (be_rsv_ack),
      .be_rsv_rsp_i   (be_rsv_rsp),
      .wr_req_o       (wr_req),
      .wr_gnt_i       (wr_gnt),
      .evt_o          (evt)
  );

  // reserve model
  // The reserve decides a scheduled request in the cycle after it and answers one cycle later.
  // A refused scheduled header is ignored, as the reserve does.
  assign wr_gnt = wr_req.valid && gnt_allow && !gnt_block && !(rewrite_block && wr_req.rewrite) &&
      !((wr_req.cls == ClassScheduled) && sched_rsv_rsp.valid && !sched_rsv_rsp.ok);
  assign be_rsv_ack = be_rsv_req.valid && ack_allow && !ack_hold;

  always @(negedge clk) begin
    gnt_allow <= ($urandom_range(99) < gnt_percent);
    ack_allow <= ($urandom_range(99) < ack_percent);
  end

  function automatic void fail(string msg);
    $display("%0d: MISMATCH %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many mismatches");
  endfunction

  // reserve responses and checks
  always @(posedge clk) begin
    sched_rsv_rsp <= sched_rsp_decided;
    sched_rsp_decided <= '0;
    be_rsv_rsp <= '0;
    be_rsp_pipe <= be_rsp_pipe << 1;
    for (int i = RspDelay - 1; i > 0; i--) be_rsp_status[i] <= be_rsp_status[i-1];
    if (be_rsp_pipe[RspDelay-1]) begin
      be_rsv_rsp <= '{valid: 1'b1, status: be_rsp_status[RspDelay-1], accepted: '0};
    end

    if (rst_n && sched_rsv_req.valid) begin
      if (exp_sched_req.size() == 0) begin
        fail("unexpected scheduled reservation");
      end else begin
        // the request follows the first beat, or the release of the previous frame's context
        automatic exp_sched_req_t e = exp_sched_req.pop_front();
        automatic int unsigned want = e.c0 + 1;
        if (sched_release_cycle + 1 > want) begin
          want = sched_release_cycle + 1;
          sched_waited++;
        end
        if (cycle != want) begin
          fail($sformatf(
               "sched request in %0d, expected %0d (first beat %0d, release %0d)",
               cycle,
               want,
               e.c0,
               sched_release_cycle
               ));
        end
        if (sched_rsv_req.dest != e.dest || sched_rsv_req.words != e.words) begin
          fail($sformatf("sched request %p, expected %p", sched_rsv_req, e));
        end
        sched_rsp_decided <= '{valid: 1'b1, ok: e.ok};
        if (!e.ok) sched_release_cycle = cycle + SchedRspDelay;
      end
    end

    if (rst_n && be_rsv_ack) begin
      if (exp_be_req.size() == 0) begin
        fail("unexpected best-effort reservation");
      end else begin
        automatic exp_be_req_t e = exp_be_req.pop_front();
        if (be_rsv_req.dest != e.dest || be_rsv_req.words != e.words) begin
          fail($sformatf("be request %p, expected %p", be_rsv_req, e));
        end
        be_rsp_pipe[0]   <= 1'b1;
        be_rsp_status[0] <= e.status;
      end
    end
  end

  // write monitor
  int unsigned sched_prev_cycle = 0;
  int unsigned sched_word_index = 0;
  int unsigned sched_c0 = 0;
  logic sched_expect_header = 1'b1;

  always @(posedge clk) begin
    if (rst_n && wr_gnt) begin
      exp_word_t got;
      got = '{last: wr_req.last, rewrite: wr_req.rewrite, data: wr_req.data};
      if (wr_req.cls == ClassScheduled) begin
        if (exp_sched.size() == 0) begin
          fail($sformatf("unexpected sched word %p", got));
        end else begin
          automatic exp_word_t e = exp_sched.pop_front();
          if (got != e) fail($sformatf("sched word %p, expected %p", got, e));
          checked_sched++;
        end

        // with every grant given, the header goes with the response and each data word leaves as
        // early as its beat allows
        if (exact_timing) begin
          int unsigned want;
          if (sched_expect_header) begin
            sched_c0 = sched_beat_cycle[0];
            want = sched_c0 + 1 + SchedRspDelay;
            sched_word_index = 0;
          end else if (wr_req.rewrite) begin
            want = sched_prev_cycle + 1;
          end else begin
            automatic int unsigned beat_cycle = sched_beat_cycle.pop_front();
            want = (sched_word_index == 0) ? sched_c0 + 2 + SchedRspDelay :
                beat_cycle + SchedWordDelay;
            if (want < sched_prev_cycle + 1) want = sched_prev_cycle + 1;
            sched_word_index++;
          end
          if (cycle != want) fail($sformatf("sched word in cycle %0d, expected %0d", cycle, want));
          sched_prev_cycle = cycle;
          checked_timing++;
        end
        sched_expect_header = wr_req.rewrite;
        if (wr_req.rewrite) sched_release_cycle = cycle;
      end else begin
        if (exp_be.size() == 0) begin
          fail($sformatf("unexpected be word %p", got));
        end else begin
          automatic exp_word_t e = exp_be.pop_front();
          if (got != e) fail($sformatf("be word %p, expected %p", got, e));
          checked_be++;
        end
      end
    end
    if (rst_n) begin
      for (int i = 0; i < EvtW; i++) got_evt[i] += int'(evt[i]);
    end
  end

  function automatic int evt_index(string name);
    ing_evt_t e = '0;
    case (name)
      "frame_in": e.frame_in = 1'b1;
      "staging_full": e.staging_full = 1'b1;
      "fcs_error": e.fcs_error = 1'b1;
      "runt": e.runt = 1'b1;
      "oversize": e.oversize = 1'b1;
      "bad_tkeep": e.bad_tkeep = 1'b1;
      "bad_dest": e.bad_dest = 1'b1;
      "bad_stream": e.bad_stream = 1'b1;
      "sched_full": e.sched_full = 1'b1;
      "be_full": e.be_full = 1'b1;
      "pool_full": e.pool_full = 1'b1;
      "ring_drop": e.ring_drop = 1'b1;
      "truncated": e.truncated = 1'b1;
      "reset_discard": e.reset_discard = 1'b1;
      default: $fatal(1, "unknown event %s", name);
    endcase
    for (int i = 0; i < EvtW; i++) if (e[i]) return i;
    return 0;
  endfunction

  function automatic void count(string name);
    exp_evt[evt_index(name)]++;
  endfunction

  function automatic rsv_t data_words(int len);
    return rsv_t'((len + 3) / 4);
  endfunction

  function automatic word_t frame_word(byte unsigned bytes[$], int k);
    word_t w = '0;
    for (int b = 0; b < 4; b++) begin
      if (4 * k + b < bytes.size()) w[8*b+:8] = bytes[4*k+b];
    end
    return w;
  endfunction

  // MAC model
  // Sends one frame and returns the cycle of its first beat. gap_max spaces the beats, and
  // bad_keep_beat puts a short keep on one non-last beat.
  task automatic send(input byte unsigned bytes[$], input class_e cls, input portmap_t dest,
                      input stream_t stream, input logic fcs, input int bad_keep_beat,
                      input int gap_max, output int unsigned first_cycle);
    int n = (bytes.size() + 3) / 4;
    for (int k = 0; k < n; k++) begin
      int gap = (k == 0) ? 0 : $urandom_range(gap_max);
      repeat (gap) @(negedge clk);
      s_tvalid = 1'b1;
      s_tdata  = frame_word(bytes, k);
      s_tlast  = (k == n - 1);
      if (k == n - 1) begin
        s_tkeep = keep_t'((1 << (bytes.size() - 4 * k)) - 1);
      end else begin
        s_tkeep = (k == bad_keep_beat) ? 4'b0111 : 4'b1111;
      end
      s_tuser = '{fcs_error: fcs && (k == n - 1), stream: stream, cls: cls, dest: dest};
      @(posedge clk);
      if (k == 0) first_cycle = cycle;
      if (cls == ClassScheduled && exact_timing) sched_beat_cycle.push_back(cycle);
      @(negedge clk);
      s_tvalid = 1'b0;
      s_tuser  = '0;
    end
  endtask

  function automatic void random_bytes(int len, ref byte unsigned bytes[$]);
    bytes = {};
    for (int i = 0; i < len; i++) bytes.push_back(byte'($urandom));
  endfunction

  function automatic header_t make_header(itime_t itime, logic errored, logic open, rsv_t rsv,
                                          int len);
    return
    '{
        itime: itime,
        mcref: 1'b0,
        errored: errored,
        open: open,
        rsv_words: rsv,
        len_bytes: len_t'(len)
    }
    ;
  endfunction

  // expected outcome of a scheduled frame, computed from what was sent
  task automatic sched_frame(int len, int dest_port, stream_t stream, logic fcs = 1'b0,
                             int bad_keep_beat = -1, int gap_max = 2, logic ok = 1'b1);
    byte unsigned bytes[$];
    int unsigned c0;
    int max_len = int'(stream_cfg[stream].max_len);
    rsv_t rsv = rsv_t'((max_len + 3) / 4 + 1);
    int sent = (len + 3) / 4;
    int stored = (sent < int'(rsv) - 1) ? sent : int'(rsv) - 1;
    logic truncated = sent > stored;
    int stored_len = truncated ? 4 * stored : len;
    logic runt = !truncated && stored_len < MinFrameBytes;
    logic bad_keep = bad_keep_beat >= 0 && bad_keep_beat < stored;
    logic errored = truncated || runt || bad_keep || (fcs && !truncated);
    // the first beat goes out at the coming edge, and words leave before the frame ends
    int unsigned expected_c0 = cycle;
    random_bytes(len, bytes);
    exp_sched_req.push_back('{dest: port_t'(dest_port), words: rsv, ok: ok, c0: expected_c0});
    sched_beat_cycle.delete();
    // the reservation outcome itself is counted by the registers from the response
    if (ok) begin
      expect_sched(bytes, expected_c0, rsv, stored, errored, stored_len);
      if (truncated) count("truncated");
      else if (runt) count("runt");
      else if (bad_keep) count("bad_tkeep");
      else if (fcs) count("fcs_error");
    end
    send(bytes, ClassScheduled, portmap_t'(1) << dest_port, stream, fcs, bad_keep_beat, gap_max,
         c0);
    if (c0 != expected_c0) fail("first beat not in the expected cycle");
  endtask

  function automatic void expect_sched(byte unsigned bytes[$], int unsigned c0, rsv_t rsv,
                                       int stored, logic errored, int stored_len);
    exp_sched.push_back('{last: 1'b0, rewrite: 1'b0,
                        data: make_header(itime_t'(c0), 1'b0, 1'b1, rsv, 0)});
    for (int k = 0; k < stored; k++) begin
      exp_sched.push_back('{last: k == stored - 1, rewrite: 1'b0, data: frame_word(bytes, k)});
    end
    exp_sched.push_back('{last: 1'b0, rewrite: 1'b1,
                        data: make_header(itime_t'(c0), errored, 1'b0, rsv, stored_len)});
  endfunction

  // expected outcome of a best-effort frame
  task automatic be_frame(int len, portmap_t dest, logic fcs = 1'b0, int bad_keep_beat = -1,
                          rsv_status_e status = RsvOk, logic staging_full = 1'b0, int gap_max = 2);
    byte unsigned bytes[$];
    int unsigned c0;
    rsv_t words = data_words(len);
    logic bad_keep = bad_keep_beat >= 0;
    random_bytes(len, bytes);
    send(bytes, ClassBestEffort, dest, '0, fcs, bad_keep_beat, gap_max, c0);
    if (staging_full) count("staging_full");
    else if (len > MaxFrameBytes) count("oversize");
    else if (len < MinFrameBytes) count("runt");
    else if (bad_keep) count("bad_tkeep");
    else if (fcs) count("fcs_error");
    else begin
      // frame_in, be_full, pool_full and ring_drop are counted by the registers from the
      // response, so the ingress reports none of them
      exp_be_req.push_back('{dest: dest, words: words + rsv_t'(1), status: status});
      if (status == RsvOk) begin
        exp_be.push_back('{last: 1'b0, rewrite: 1'b0,
                         data: make_header(itime_t'(c0), 1'b0, 1'b0, words + rsv_t'(1), len)});
        for (int k = 0; k < int'(words); k++) begin
          exp_be.push_back('{last: k == int'(words) - 1, rewrite: 1'b0,
                           data: frame_word(bytes, k)});
        end
      end
    end
  endtask

  task automatic drain();
    int unsigned limit = 0;
    while ((exp_sched.size() != 0 || exp_be.size() != 0 || exp_be_req.size() != 0) &&
           limit < 20000) begin
      @(negedge clk);
      limit++;
    end
    repeat (8) @(negedge clk);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    byte unsigned bytes         [$];
    int unsigned  c0;
    int           waited_before;
    int           held_frames;
    int           held_words;
    void'($urandom(7));
    stream_cfg[3] = '{enable: 1'b1, max_len: len_t'(200)};
    stream_cfg[5] = '{enable: 1'b1, max_len: len_t'(64)};
    stream_cfg[7] = '{enable: 1'b0, max_len: len_t'(300)};
    stream_cfg[9] = '{enable: 1'b1, max_len: len_t'(MaxFrameBytes)};

    // reset, then the tail of a frame cut by it
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    random_bytes(40, bytes);
    send(bytes, ClassBestEffort, portmap_t'(1), '0, 1'b0, -1, 1, c0);
    count("reset_discard");
    idle(4);

    // good frames with every grant given, timing checked
    exact_timing = 1'b1;
    sched_frame(100, 1, 3);
    idle(6);
    be_frame(64, portmap_t'(4));
    be_frame(MaxFrameBytes, portmap_t'(2));
    sched_frame(67, 2, 3, .gap_max(0));
    idle(6);
    sched_frame(80, 0, 9, .fcs(1'b1), .gap_max(3));
    idle(6);
    sched_frame(100, 3, 5);
    idle(6);
    sched_frame(20, 1, 3);
    idle(6);
    sched_frame(90, 1, 3, .bad_keep_beat(3));
    drain();
    exact_timing = 1'b0;

    // drops
    be_frame(40, portmap_t'(1));
    be_frame(100, portmap_t'(1), .fcs(1'b1));
    be_frame(100, portmap_t'(1), .bad_keep_beat(5));
    be_frame(1600, portmap_t'(1));
    random_bytes(80, bytes);
    send(bytes, ClassBestEffort, '0, '0, 1'b0, -1, 1, c0);
    count("bad_dest");
    send(bytes, ClassScheduled, portmap_t'(3), 3, 1'b0, -1, 1, c0);
    count("bad_dest");
    send(bytes, ClassScheduled, portmap_t'(1), 7, 1'b0, -1, 1, c0);
    count("bad_stream");
    enable = 1'b0;
    send(bytes, ClassBestEffort, portmap_t'(1), '0, 1'b0, -1, 1, c0);
    send(bytes, ClassScheduled, portmap_t'(1), 3, 1'b0, -1, 1, c0);
    enable = 1'b1;
    idle(4);
    sched_frame(100, 1, 3, .ok(1'b0));
    idle(4);
    be_frame(100, portmap_t'(2), .status(RsvQueueFull));
    be_frame(100, portmap_t'(2), .status(RsvPoolFull));
    be_frame(100, portmap_t'(6), .status(RsvRingDrop));
    be_frame(120, portmap_t'(2));
    drain();

    // multicast outcomes: the ring frame is written once like a unicast frame, a frame that no
    // destination accepted is dropped uncounted, and a request passed over at the acknowledge
    // stays up unchanged
    be_frame(200, portmap_t'(6));
    be_frame(MaxFrameBytes, portmap_t'(7));
    be_frame(90, portmap_t'(5), .status(RsvDestDrop));
    be_frame(300, portmap_t'(3), .status(RsvDestDrop));
    be_frame(80, portmap_t'(6), .status(RsvRingDrop));
    be_frame(64, portmap_t'(1));
    drain();
    ack_percent = 10;
    for (int i = 0; i < 12; i++) begin
      automatic portmap_t dest = portmap_t'($urandom_range(2 ** NumPorts - 1)) | portmap_t'(3);
      be_frame($urandom_range(MaxFrameBytes, 64), dest, .gap_max(1),
               .status(($urandom_range(3) == 0) ? RsvDestDrop : RsvOk));
    end
    ack_percent = 100;
    drain();

    // back-to-back scheduled frames while the writer is held: the second waits, the third is
    // refused
    gnt_block = 1'b1;
    waited_before = sched_waited;
    sched_frame(100, 1, 3, .gap_max(0));
    sched_frame(80, 2, 9, .gap_max(0));
    random_bytes(80, bytes);
    send(bytes, ClassScheduled, portmap_t'(4), 3, 1'b0, -1, 0, c0);
    count("sched_full");
    idle(30);
    gnt_block = 1'b0;
    drain();
    if (sched_waited != waited_before + 1) fail("second scheduled frame did not wait");

    // slow grants, pairs of back-to-back frames
    gnt_percent   = 25;
    waited_before = sched_waited;
    for (int i = 0; i < 6; i++) begin
      sched_frame($urandom_range(300, 64), $urandom_range(NumPorts - 1), 9, .gap_max(0));
      sched_frame($urandom_range(300, 64), $urandom_range(NumPorts - 1), 3, .gap_max(1),
                  .fcs(i == 2));
      drain();
    end
    gnt_percent = 100;
    if (sched_waited != waited_before + 6) fail("not every second frame waited");

    // a waiting frame is refused while the next one arrives from the release cycle of the frame
    // before to its response cycle, so one word of the next frame can precede the refusal
    for (int delay = 0; delay < 4; delay++) begin
      gnt_block = 1'b1;
      rewrite_block = 1'b1;
      sched_frame(120, 3, 9, .gap_max(0));
      sched_frame(100, 5, 9, .gap_max(0), .ok(1'b0));
      gnt_block = 1'b0;
      while (!(wr_req.valid && wr_req.rewrite)) @(negedge clk);
      rewrite_block = 1'b0;
      repeat (delay) @(negedge clk);
      sched_frame(90, 6, 3, .gap_max(0));
      drain();
    end

    // a short frame is refused while the next one follows it directly
    for (int len = 4; len <= 12; len += 4) begin
      sched_frame(len, 2, 3, .gap_max(0), .ok(1'b0));
      sched_frame(70, 4, 3, .gap_max(0));
      drain();
    end

    // a refused one-beat frame, then after 0 to 3 idle cycles a 16-beat frame and a third frame
    for (int gap = 0; gap < 4; gap++) begin
      sched_frame(4, 2, 3, .gap_max(0), .ok(1'b0));
      idle(gap);
      sched_frame(64, 4, 3, .gap_max(0));
      sched_frame(68, 5, 9, .gap_max(0));
      drain();
    end

    // 64 minimum frames fill the staging while no reservation is taken
    ack_hold = 1'b1;
    held_frames = 0;
    held_words = 0;
    for (int i = 0; i < 66; i++) begin
      automatic int   words = (MinFrameBytes + 3) / 4;
      automatic logic fits = held_frames < StagingFrames && held_words + words <= StagingWords;
      be_frame(MinFrameBytes, portmap_t'(1) << (i % NumPorts), .gap_max(0), .staging_full(!fits));
      if (fits) begin
        held_frames++;
        held_words += words;
      end
    end
    if (held_frames != StagingFrames) fail("staging burst not sized to the descriptor limit");
    idle(20);
    ack_hold = 1'b0;
    drain();

    // staging full while no reservation is taken
    ack_hold = 1'b1;
    be_frame(1500, portmap_t'(1), .gap_max(0));
    be_frame(1500, portmap_t'(2), .gap_max(0));
    be_frame(1500, portmap_t'(4), .gap_max(0), .staging_full(1'b1));
    idle(20);
    ack_hold = 1'b0;
    drain();

    // random traffic with grant stalls
    gnt_percent = 70;
    ack_percent = 50;
    for (int i = 0; i < 60; i++) begin
      automatic int len = $urandom_range(400, 64);
      if ($urandom_range(2) == 0) begin
        // the scheduled context must be free before the next scheduled frame starts
        while (exp_sched.size() != 0) @(negedge clk);
        idle(2);
        sched_frame(len, $urandom_range(NumPorts - 1), 9, .gap_max(2));
      end else begin
        be_frame(len, portmap_t'(1) << $urandom_range(NumPorts - 1), .gap_max(2));
      end
      idle($urandom_range(6));
    end
    drain();

    // results
    if (exp_sched.size() != 0 || exp_be.size() != 0 || exp_be_req.size() != 0 ||
        exp_sched_req.size() != 0) begin
      fail($sformatf(
           "left over: %0d sched words, %0d be words, %0d be requests",
           exp_sched.size(),
           exp_be.size(),
           exp_be_req.size()
           ));
    end
    for (int i = 0; i < EvtW; i++) begin
      if (exp_evt[i] != got_evt[i]) begin
        fail($sformatf("event bit %0d counted %0d, expected %0d", i, got_evt[i], exp_evt[i]));
      end
    end
    $display("checked %0d scheduled words (%0d timed), %0d best-effort words", checked_sched,
             checked_timing, checked_be);
    for (int i = EvtW - 1; i >= 0; i--) $display("event bit %0d: %0d", i, got_evt[i]);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "timeout");
  end

endmodule
