module tb_mtm_reserve;
  import mtm_pkg::*;

  localparam int unsigned Seed = 32'h5eed_0003;
  localparam int RandomCycles = 40000;
  localparam int DrainCycles = 20000;
  localparam int BeLatency = 3;
  localparam int VposMod = 1 << VposW;
  localparam int AgeMax = (1 << AgeW) - 1;
  localparam int N = NumPorts;
  localparam int SlowDest = 3;

  typedef enum int {
    Idle,
    Request,
    WaitResponse,
    Header,
    Data,
    Rewrite
  } phase_e;

  logic                           clk;
  logic                           rst_n;
  sched_rsv_req_t [        N-1:0] sched_req;
  sched_rsv_rsp_t [        N-1:0] sched_rsp;
  be_rsv_req_t    [        N-1:0] be_req;
  logic           [        N-1:0] be_ack;
  be_rsv_rsp_t    [        N-1:0] be_rsp;
  wr_req_t        [        N-1:0] wr_req;
  logic           [        N-1:0] wr_gnt;
  bank_cmd_t      [        N-1:0] wr_cmd;
  logic           [ NumBanks-1:0] rd_busy;
  vpos_t          [NumQueues-1:0] frontier;
  vpos_t          [NumQueues-1:0] rsv_ptr;
  head_status_t   [        N-1:0] head_status;
  vpos_t          [NumQueues-1:0] release_pos;

  mtm_reserve dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sched_rsv_req_i(sched_req),
      .sched_rsv_rsp_o(sched_rsp),
      .be_rsv_req_i   (be_req),
      .be_rsv_ack_o   (be_ack),
      .be_rsv_rsp_o   (be_rsp),
      .wr_req_i       (wr_req),
      .wr_gnt_o       (wr_gnt),
      .wr_cmd_o       (wr_cmd),
      .rd_busy_i      (rd_busy),
      .frontier_o     (frontier),
      .rsv_ptr_o      (rsv_ptr),
      .head_status_o  (head_status),
      .release_i      (release_pos)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reference model state
  typedef struct {
    bit          active;
    bit          done;
    int          queue;
    int          base;
    int          next;
    int          words;
    logic [31:0] final_hdr;
    int          age;
    longint      serial;
  } context_m_t;

  typedef struct {
    bit       valid;
    int       port;
    portmap_t dest;
    int       words;
  } be_item_t;

  typedef struct {
    longint serial;
    int     base;
    int     words;
  } frame_m_t;

  context_m_t                     ctx_m           [NumContexts];
  int                             ptr_m           [  NumQueues];
  int                             release_m       [  NumQueues];
  longint                         serial_m;
  int                             rr_m;
  be_item_t                       be_pipe_m       [          2];
  sched_rsv_rsp_t [        N-1:0] sched_rsp_m;
  be_rsv_rsp_t    [        N-1:0] be_rsp_m;
  bit                             retired_m       [longint];
  frame_m_t                       egress_m        [  NumQueues] [       $];
  int                             slot_vpos       [  NumQueues] [SegWords];

  // expected outputs of the current cycle
  logic           [        N-1:0] exp_ack;
  logic           [        N-1:0] exp_gnt;
  bank_cmd_t      [        N-1:0] exp_cmd;
  vpos_t          [NumQueues-1:0] exp_frontier;
  head_status_t   [        N-1:0] exp_head;
  bit                             live            [          N];
  int                             live_ctx        [          N];
  int                             live_vpos       [          N];
  int                             live_bank       [          N];

  // drivers
  phase_e                         s_phase         [          N];
  int                             s_dest          [          N];
  int                             s_words         [          N];
  int                             s_ndata         [          N];
  int                             s_sent          [          N];
  bit                             s_errored       [          N];
  bit                             s_hold          [          N];
  bit                             s_hold_rewrite  [          N];
  bit                             s_extra         [          N];
  bit                             s_extra_wait    [          N];
  phase_e                         b_phase         [          N];
  portmap_t                       b_dest          [          N];
  int                             b_words         [          N];
  int                             b_sent          [          N];
  bit                             b_hold          [          N];
  longint                         b_ack_cycle     [          N];
  bit                             generate_on;
  bit                             busy_random;
  logic           [ NumBanks-1:0] busy_force;
  bit                             egress_stall    [  NumQueues];
  int                             egress_rate     [  NumQueues];

  // results
  longint                         cycle;
  longint                         checks;
  int                             n_collision;
  int                             n_read_block;
  int                             n_sched_full;
  int                             n_sched_busy;
  int                             n_be_full;
  int                             n_ring_drop;
  int                             n_same_cycle;
  int                             n_back_to_back;
  int                             n_frames;
  int                             n_age_saturated;

  // observed outputs of the last cycle
  logic           [        N-1:0] obs_gnt;
  sched_rsv_rsp_t [        N-1:0] obs_sched_rsp;
  be_rsv_rsp_t    [        N-1:0] obs_be_rsp;
  vpos_t          [NumQueues-1:0] obs_frontier;
  bank_cmd_t      [        N-1:0] obs_cmd;
  head_status_t   [        N-1:0] obs_head;

  function automatic int wrap(int value);
    return ((value % VposMod) + VposMod) % VposMod;
  endfunction

  function automatic int distance(int from, int to);
    return wrap(to - from);
  endfunction

  function automatic int bank_of(int queue, int vpos);
    return queue * FixedBanks + vpos % FixedBanks;
  endfunction

  function automatic int row_of(int vpos);
    return (vpos / FixedBanks) % BankWords;
  endfunction

  function automatic int oldest(int queue);
    int found = -1;
    for (int c = 0; c < NumContexts; c++) begin
      if (ctx_m[c].active && ctx_m[c].queue == queue) begin
        if (found < 0 || ctx_m[c].serial < ctx_m[found].serial) found = c;
      end
    end
    return found;
  endfunction

  function automatic int one_dest(portmap_t dest);
    for (int p = 0; p < N; p++) if (dest[p]) return p;
    return -1;
  endfunction

  function automatic void fail(string what);
    $fatal(1, "cycle %0d: %s", cycle, what);
  endfunction

  function automatic void expect_that(bit condition, string what);
    if (!condition) fail(what);
  endfunction

  function automatic void model_reset();
    foreach (ctx_m[c]) begin
      ctx_m[c] = '{default: 0};
    end
    foreach (ptr_m[q]) begin
      ptr_m[q] = 0;
      release_m[q] = 0;
      egress_m[q].delete();
      for (int s = 0; s < SegWords; s++) slot_vpos[q][s] = -1;
    end
    serial_m = 0;
    rr_m = 0;
    be_pipe_m[0] = '{default: 0};
    be_pipe_m[1] = '{default: 0};
    sched_rsp_m = '0;
    be_rsp_m = '0;
  endfunction

  // drive inputs
  function automatic word_t sched_word(int p);
    header_t hdr;
    hdr = '0;
    hdr.itime = itime_t'(p * 7 + s_words[p]);
    hdr.rsv_words = rsv_t'(s_words[p]);
    if (s_phase[p] == Rewrite) begin
      hdr.len_bytes = len_t'(4 * s_ndata[p]);
      hdr.errored   = s_errored[p];
    end else if (s_phase[p] == Data) begin
      return word_t'({p[7:0], 8'h5c, s_sent[p][15:0]});
    end else begin
      hdr.open = 1'b1;
    end
    return word_t'(hdr);
  endfunction

  function automatic void drive_inputs();
    for (int p = 0; p < N; p++) begin
      bit sched_word_ready;
      bit be_word_ready;
      sched_req[p] = '0;
      be_req[p] = '0;
      wr_req[p] = '0;

      if (s_phase[p] == Request || s_extra[p]) begin
        sched_req[p].valid = 1'b1;
        sched_req[p].dest  = port_t'(s_dest[p]);
        sched_req[p].words = rsv_t'(s_words[p]);
      end
      if (b_phase[p] == Request) begin
        be_req[p].valid = 1'b1;
        be_req[p].dest  = b_dest[p];
        be_req[p].words = rsv_t'(b_words[p]);
      end

      sched_word_ready = !s_hold[p] && (s_phase[p] inside {WaitResponse, Header, Data} ||
                                        (s_phase[p] == Rewrite && !s_hold_rewrite[p]));
      be_word_ready = !b_hold[p] && (b_phase[p] inside {Header, Data} ||
                                     (b_phase[p] == WaitResponse && be_rsp_m[p].valid &&
                                      be_rsp_m[p].status == RsvOk));
      if (sched_word_ready) begin
        wr_req[p].valid = 1'b1;
        wr_req[p].cls = ClassScheduled;
        wr_req[p].last = s_phase[p] == Data && s_sent[p] == s_ndata[p] - 1;
        wr_req[p].rewrite = s_phase[p] == Rewrite;
        wr_req[p].data = sched_word(p);
      end else if (be_word_ready) begin
        wr_req[p].valid = 1'b1;
        wr_req[p].cls = ClassBestEffort;
        wr_req[p].last = b_phase[p] == Data && b_sent[p] == b_words[p] - 2;
        wr_req[p].rewrite = 1'b0;
        wr_req[p].data = word_t'({p[7:0], 8'hbe, b_sent[p][15:0]});
      end
    end

    if (busy_random) begin
      for (int b = 0; b < NumBanks; b++) rd_busy[b] = $urandom_range(7) == 0;
    end else begin
      rd_busy = busy_force;
    end
    for (int q = 0; q < NumQueues; q++) release_pos[q] = vpos_t'(release_m[q]);
  endfunction

  // expected outputs
  function automatic void model_outputs();
    exp_ack = '0;
    for (int k = 0; k < N; k++) begin
      int p = (rr_m + k) % N;
      if (be_req[p].valid) begin
        exp_ack[p] = 1'b1;
        break;
      end
    end

    for (int p = 0; p < N; p++) begin
      live[p] = 0;
      if (wr_req[p].valid) begin
        int c = wr_req[p].cls == ClassScheduled ? N + p : p;
        if (ctx_m[c].active && !ctx_m[c].done) begin
          live[p] = 1;
          live_ctx[p] = c;
          live_vpos[p] = wr_req[p].rewrite ? ctx_m[c].base : ctx_m[c].next;
          live_bank[p] = bank_of(ctx_m[c].queue, live_vpos[p]);
        end
      end
    end
    exp_gnt = '0;
    exp_cmd = '0;
    for (int p = 0; p < N; p++) begin
      if (live[p]) begin
        bit win = !rd_busy[live_bank[p]];
        if (!win) n_read_block++;
        for (int o = 0; o < N; o++) begin
          if (o != p && live[o] && live_bank[o] == live_bank[p]) begin
            if (ctx_m[live_ctx[o]].serial < ctx_m[live_ctx[p]].serial) win = 0;
            if (o > p) n_collision++;
          end
        end
        if (win) begin
          exp_gnt[p] = 1'b1;
          exp_cmd[p].en = 1'b1;
          exp_cmd[p].bank = bank_t'(live_bank[p]);
          exp_cmd[p].row = row_t'(row_of(live_vpos[p]));
        end
      end
    end

    for (int q = 0; q < NumQueues; q++) begin
      int c = oldest(q);
      exp_frontier[q] = vpos_t'(c < 0 ? ptr_m[q] : ctx_m[c].next);
    end
    for (int p = 0; p < N; p++) begin
      int c = oldest(N + p);
      exp_head[p] = '0;
      if (c >= 0) begin
        exp_head[p].valid = 1'b1;
        exp_head[p].base = vpos_t'(ctx_m[c].base);
        exp_head[p].done = ctx_m[c].done;
        exp_head[p].final_hdr = ctx_m[c].done ? header_t'(ctx_m[c].final_hdr) : '0;
        exp_head[p].age = age_t'(ctx_m[c].age);
      end
    end
  endfunction

  function automatic void compare();
    for (int p = 0; p < N; p++) begin
      if (sched_rsp[p] !== sched_rsp_m[p])
        fail($sformatf("sched_rsv_rsp[%0d] %h, model %h", p, sched_rsp[p], sched_rsp_m[p]));
      if (be_rsp[p] !== be_rsp_m[p])
        fail($sformatf("be_rsv_rsp[%0d] %h, model %h", p, be_rsp[p], be_rsp_m[p]));
      if (head_status[p] !== exp_head[p])
        fail($sformatf("head_status[%0d] %h, model %h", p, head_status[p], exp_head[p]));
      if (wr_cmd[p] !== exp_cmd[p])
        fail($sformatf("wr_cmd[%0d] %h, model %h", p, wr_cmd[p], exp_cmd[p]));
    end
    if (be_ack !== exp_ack) fail($sformatf("be_rsv_ack %b, model %b", be_ack, exp_ack));
    if (wr_gnt !== exp_gnt) fail($sformatf("wr_gnt %b, model %b", wr_gnt, exp_gnt));
    for (int q = 0; q < NumQueues; q++) begin
      if (frontier[q] !== exp_frontier[q])
        fail($sformatf("frontier[%0d] %0d, model %0d", q, frontier[q], exp_frontier[q]));
      if (rsv_ptr[q] !== vpos_t'(ptr_m[q]))
        fail($sformatf("rsv_ptr[%0d] %0d, model %0d", q, rsv_ptr[q], ptr_m[q]));
    end
    checks++;
    obs_gnt = wr_gnt;
    obs_cmd = wr_cmd;
    obs_sched_rsp = sched_rsp;
    obs_be_rsp = be_rsp;
    obs_frontier = frontier;
    obs_head = head_status;
  endfunction

  function automatic void create_context(int c, int queue, int base, int words);
    if (ctx_m[c].active && !ctx_m[c].done) fail($sformatf("context %0d reserved while busy", c));
    ctx_m[c] = '{
        active: 1,
        done: 0,
        queue: queue,
        base: base,
        next: base,
        words: words,
        final_hdr: '0,
        age: 0,
        serial: serial_m
    };
    egress_m[queue].push_back('{serial: serial_m, base: base, words: words});
    serial_m++;
  endfunction

  function automatic void model_update();
    int room[NumQueues];
    int running[NumQueues];
    int advance[NumQueues];
    bit sched_ok[N];
    int sched_base[N];
    int requests[NumQueues];
    be_item_t item;
    bit be_ok;
    rsv_status_e be_status;
    int be_queue;
    int be_base;

    // scheduled reservations, ascending port
    for (int q = 0; q < NumQueues; q++) begin
      room[q] = SegWords - distance(release_m[q], ptr_m[q]);
      running[q] = 0;
      advance[q] = 0;
      requests[q] = 0;
    end
    for (int p = 0; p < N; p++) begin
      sched_ok[p] = 0;
      if (sched_req[p].valid) begin
        int c = N + p;
        int q = N + int'(sched_req[p].dest);
        requests[q]++;
        if (ctx_m[c].active && !ctx_m[c].done) begin
          n_sched_busy++;
        end else begin
          running[q] += int'(sched_req[p].words);
          if (running[q] <= room[q]) begin
            sched_ok[p]   = 1;
            sched_base[p] = wrap(ptr_m[q] + running[q] - int'(sched_req[p].words));
            advance[q] += int'(sched_req[p].words);
          end else begin
            n_sched_full++;
          end
        end
      end
    end
    for (int q = 0; q < NumQueues; q++) if (requests[q] > 1) n_same_cycle++;

    // best-effort decision, two cycles after the request was taken
    item = be_pipe_m[1];
    be_ok = 0;
    be_status = RsvOk;
    be_queue = 0;
    be_base = 0;
    if (item.valid) begin
      if ($countones(item.dest) != 1) begin
        be_status = RsvRingDrop;
        n_ring_drop++;
      end else begin
        be_queue = one_dest(item.dest);
        if (item.words <= SegWords - distance(release_m[be_queue], ptr_m[be_queue])) begin
          be_ok   = 1;
          be_base = ptr_m[be_queue];
          if (be_pipe_m[0].valid && be_pipe_m[0].dest == item.dest) n_back_to_back++;
        end else begin
          be_status = RsvQueueFull;
          n_be_full++;
        end
      end
    end

    // retire contexts in their done cycle, then age the rest
    for (int c = 0; c < NumContexts; c++) begin
      if (ctx_m[c].active && ctx_m[c].done) begin
        ctx_m[c].active = 0;
        retired_m[ctx_m[c].serial] = 1;
      end
      if (ctx_m[c].active) begin
        if (ctx_m[c].age == AgeMax - 1) n_age_saturated++;
        if (ctx_m[c].age < AgeMax) ctx_m[c].age++;
      end
    end

    // granted writes
    for (int p = 0; p < N; p++) begin
      if (exp_gnt[p]) begin
        int c = live_ctx[p];
        int v = live_vpos[p];
        int q = ctx_m[c].queue;
        int slot = v % SegWords;
        int old = slot_vpos[q][slot];
        if (distance(release_m[q], v) >= distance(release_m[q], ptr_m[q]))
          fail($sformatf("write at vpos %0d of queue %0d outside release..rsv_ptr", v, q));
        if (old >= 0 && old != v && distance(release_m[q], old) < distance(release_m[q], ptr_m[q]))
          fail($sformatf("vpos %0d of queue %0d overwrites unread vpos %0d", v, q, old));
        slot_vpos[q][slot] = v;
        if (wr_req[p].rewrite) begin
          ctx_m[c].done = 1;
          ctx_m[c].final_hdr = wr_req[p].data;
          ctx_m[c].next = wrap(ctx_m[c].base + ctx_m[c].words);
        end else begin
          if (distance(ctx_m[c].base, v) >= ctx_m[c].words)
            fail($sformatf("context %0d writes past its reservation", c));
          ctx_m[c].next = wrap(v + 1);
          if (wr_req[p].cls == ClassBestEffort && wr_req[p].last) begin
            ctx_m[c].active = 0;
            retired_m[ctx_m[c].serial] = 1;
          end
        end
      end
    end

    // new contexts, scheduled first in ascending port, then best effort
    for (int p = 0; p < N; p++) begin
      sched_rsp_m[p] = '0;
      if (sched_req[p].valid) begin
        sched_rsp_m[p].valid = 1'b1;
        sched_rsp_m[p].ok = sched_ok[p];
      end
      if (sched_ok[p]) begin
        create_context(N + p, N + int'(sched_req[p].dest), sched_base[p], int'(sched_req[p].words));
      end
    end
    for (int q = 0; q < NumQueues; q++) ptr_m[q] = wrap(ptr_m[q] + advance[q]);
    be_rsp_m = '0;
    if (item.valid) begin
      be_rsp_m[item.port].valid = 1'b1;
      be_rsp_m[item.port].status = be_status;
      be_rsp_m[item.port].accepted = be_ok ? item.dest : '0;
      if (be_ok) begin
        if (ctx_m[item.port].active) fail("best-effort reservation while the context is busy");
        create_context(item.port, be_queue, be_base, item.words);
        ptr_m[be_queue] = wrap(ptr_m[be_queue] + item.words);
      end
    end

    // pipeline and round robin
    be_pipe_m[1] = be_pipe_m[0];
    be_pipe_m[0] = '{default: 0};
    for (int p = 0; p < N; p++) begin
      if (exp_ack[p]) begin
        be_pipe_m[0] = '{valid: 1, port: p, dest: be_req[p].dest, words: int'(be_req[p].words)};
        rr_m = (p + 1) % N;
      end
    end

    // egress releases whole frames whose writer has retired
    for (int q = 0; q < NumQueues; q++) begin
      if (egress_m[q].size() > 0 && !egress_stall[q]) begin
        frame_m_t frame = egress_m[q][0];
        if (retired_m.exists(frame.serial) && $urandom_range(99) < egress_rate[q]) begin
          release_m[q] = wrap(frame.base + frame.words);
          retired_m.delete(frame.serial);
          void'(egress_m[q].pop_front());
        end
      end
    end
  endfunction

  // driver state after the cycle
  function automatic void update_drivers();
    for (int p = 0; p < N; p++) begin
      bit sched_granted = exp_gnt[p] && wr_req[p].cls == ClassScheduled;
      bit be_granted = exp_gnt[p] && wr_req[p].cls == ClassBestEffort;

      if (s_extra_wait[p]) begin
        expect_that(obs_sched_rsp[p].valid && !obs_sched_rsp[p].ok,
                    "request from a busy scheduled context accepted");
        s_extra_wait[p] = 0;
      end
      if (s_extra[p]) begin
        s_extra[p] = 0;
        s_extra_wait[p] = 1;
      end

      case (s_phase[p])
        Request: s_phase[p] = WaitResponse;
        WaitResponse: begin
          expect_that(obs_sched_rsp[p].valid, "scheduled response missing");
          if (obs_sched_rsp[p].ok) s_phase[p] = sched_granted ? Data : Header;
          else s_phase[p] = Idle;
          if (!obs_sched_rsp[p].ok) expect_that(!sched_granted, "refused header granted");
          s_sent[p] = 0;
        end
        Header:  if (sched_granted) s_phase[p] = Data;
        Data:
        if (sched_granted) begin
          s_sent[p]++;
          if (s_sent[p] == s_ndata[p]) s_phase[p] = Rewrite;
        end
        Rewrite:
        if (sched_granted) begin
          s_phase[p] = Idle;
          n_frames++;
        end
        default: ;
      endcase

      case (b_phase[p])
        Request:
        if (exp_ack[p]) begin
          b_phase[p] = WaitResponse;
          b_ack_cycle[p] = cycle;
        end
        WaitResponse:
        if (obs_be_rsp[p].valid) begin
          expect_that(cycle - b_ack_cycle[p] == longint'(BeLatency),
                      "best-effort response latency");
          if (obs_be_rsp[p].status == RsvOk) b_phase[p] = be_granted ? Data : Header;
          else b_phase[p] = Idle;
          b_sent[p] = 0;
        end
        Header:  if (be_granted) b_phase[p] = Data;
        Data:
        if (be_granted) begin
          b_sent[p]++;
          if (b_sent[p] == b_words[p] - 1) begin
            b_phase[p] = Idle;
            n_frames++;
          end
        end
        default: ;
      endcase

      if (generate_on) begin
        if (s_phase[p] == Idle && !s_extra_wait[p] && $urandom_range(999) < 12) begin
          s_phase[p] = Request;
          s_dest[p] = $urandom_range(3) == 0 ? SlowDest : $urandom_range(N - 1);
          s_words[p] = $urandom_range(3) == 0 ? $urandom_range(382, 2) : $urandom_range(40, 2);
          s_ndata[p] = $urandom_range(s_words[p] - 1, 1);
          s_errored[p] = $urandom_range(7) == 0;
        end else if (s_phase[p] inside {Header, Data, Rewrite} && !s_extra_wait[p] &&
                     $urandom_range(
                999
            ) < 3) begin
          s_extra[p] = 1;
          s_dest[p]  = $urandom_range(N - 1);
        end
        // a presented word stays presented until granted
        if (wr_req[p].valid && !exp_gnt[p] && wr_req[p].cls == ClassScheduled &&
            s_phase[p] != Idle) begin
          s_hold[p] = 0;
          s_hold_rewrite[p] = 0;
        end else begin
          s_hold[p] = $urandom_range(2) == 0;
          s_hold_rewrite[p] = $urandom_range(3) == 0;
        end
        if (b_phase[p] == Idle && $urandom_range(99) < 20) begin
          b_phase[p] = Request;
          b_dest[p] = '0;
          b_dest[p][$urandom_range(N-1)] = 1'b1;
          if ($urandom_range(19) == 0) b_dest[p][$urandom_range(N-1)] = 1'b1;
          b_words[p] = $urandom_range(4) == 0 ? $urandom_range(382, 17) : $urandom_range(40, 17);
        end
        if (!(wr_req[p].valid && !exp_gnt[p] && wr_req[p].cls == ClassBestEffort))
          b_hold[p] = $urandom_range(9) == 0;
      end
    end
  endfunction

  task automatic step();
    drive_inputs();
    #1;
    model_outputs();
    compare();
    model_update();
    update_drivers();
    @(posedge clk);
    #1;
    cycle++;
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  function automatic bit all_idle();
    for (int p = 0; p < N; p++) begin
      if (s_phase[p] != Idle || b_phase[p] != Idle || s_extra[p] || s_extra_wait[p]) return 0;
    end
    for (int c = 0; c < NumContexts; c++) if (ctx_m[c].active) return 0;
    return be_pipe_m[0].valid == 0 && be_pipe_m[1].valid == 0;
  endfunction

  task automatic settle();
    int guard = 0;
    while (!all_idle()) begin
      step();
      guard++;
      expect_that(guard < DrainCycles, "traffic did not drain");
    end
    step();
    step();
  endtask

  task automatic settle_port(int p);
    int guard = 0;
    while (s_phase[p] != Idle) begin
      step();
      guard = wait_guard(guard);
    end
  endtask

  function automatic void sched_frame(int p, int dest, int words, int ndata);
    s_phase[p] = Request;
    s_dest[p] = dest;
    s_words[p] = words;
    s_ndata[p] = ndata;
    s_errored[p] = 1'b1;
  endfunction

  function automatic void be_frame(int p, portmap_t dest, int words);
    b_phase[p] = Request;
    b_dest[p]  = dest;
    b_words[p] = words;
  endfunction

  function automatic int wait_guard(int guard);
    expect_that(guard < 100, "directed step did not happen");
    return guard + 1;
  endfunction

  // two best-effort writers of one queue meet on a bank
  task automatic test_collision();
    int queue = 2;
    int guard = 0;
    int start = ptr_m[queue];
    expect_that(start % FixedBanks == 0, "collision test needs an even start");
    be_frame(0, portmap_t'(1) << queue, 4);
    be_frame(1, portmap_t'(1) << queue, 4);
    b_hold[0] = 1;
    b_hold[1] = 1;
    while (!(ctx_m[0].active && ctx_m[1].active)) begin
      step();
      guard = wait_guard(guard);
    end
    expect_that(ctx_m[0].base == start && ctx_m[1].base == wrap(start + 4), "collision bases");
    b_hold[0] = 0;
    b_hold[1] = 0;
    step();
    expect_that(obs_gnt[0] && !obs_gnt[1], "older writer must win the bank");
    expect_that(obs_cmd[0].bank == bank_t'(queue * FixedBanks), "collision bank");
    step();
    expect_that(obs_gnt[0] && obs_gnt[1], "younger writer must retry in the next cycle");
    settle();
  endtask

  // a read takes the bank of a write
  task automatic test_read_wins();
    int queue = 5;
    int guard = 0;
    int bank;
    be_frame(3, portmap_t'(1) << queue, 5);
    b_hold[3] = 1;
    while (!ctx_m[3].active) begin
      step();
      guard = wait_guard(guard);
    end
    bank = bank_of(queue, ctx_m[3].next);
    busy_force = '0;
    busy_force[bank] = 1'b1;
    b_hold[3] = 0;
    step();
    expect_that(!obs_gnt[3] && !obs_cmd[3].en, "write granted on a read bank");
    step();
    expect_that(!obs_gnt[3], "write granted on a read bank");
    busy_force = '0;
    step();
    expect_that(obs_gnt[3], "write must retry after the read");
    settle();
  endtask

  // four scheduled reservations to one queue in one cycle
  task automatic test_four_sched();
    int dest = 4;
    int queue = N + dest;
    int start = ptr_m[queue];
    int lengths[4] = '{10, 20, 30, 40};
    for (int p = 0; p < 4; p++) begin
      sched_frame(p, dest, lengths[p], 3);
      s_hold[p] = 1;
    end
    step();
    step();
    for (int p = 0; p < 4; p++) begin
      expect_that(obs_sched_rsp[p].valid && obs_sched_rsp[p].ok, "four scheduled, response");
    end
    expect_that(ctx_m[N].base == start && ctx_m[N+1].base == wrap(start + 10
                ) && ctx_m[N+2].base == wrap(start + 30) && ctx_m[N+3].base == wrap(start + 60),
                "four scheduled, bases in port order");
    expect_that(ptr_m[queue] == wrap(start + 100), "four scheduled, pointer");
    expect_that(
        obs_head[dest].valid && obs_head[dest].base == vpos_t'(start) && obs_head[dest].age == 0,
        "four scheduled, head writer");
    for (int p = 0; p < 4; p++) s_hold[p] = 0;
    step();
    expect_that(obs_gnt[3:0] == 4'b0001, "four scheduled, port 0 oldest");
    settle();
  endtask

  // room refusal for both reservation paths
  task automatic test_room();
    int dest = 6;
    int queue = N + dest;
    int room;
    egress_stall[queue] = 1;
    egress_stall[dest] = 1;

    // scheduled: the third overflows, so the fourth is refused as well
    room = SegWords - distance(release_m[queue], ptr_m[queue]);
    sched_frame(0, dest, 300, 2);
    sched_frame(1, dest, 300, 2);
    sched_frame(2, dest, room - 600 + 1, 2);
    sched_frame(3, dest, 2, 1);
    step();
    step();
    expect_that(obs_sched_rsp[0].ok && obs_sched_rsp[1].ok, "room, first two accepted");
    expect_that(!obs_sched_rsp[2].ok && !obs_sched_rsp[3].ok, "room, later two refused");
    settle();
    room = SegWords - distance(release_m[queue], ptr_m[queue]);
    sched_frame(5, dest, room, 1);
    step();
    step();
    expect_that(obs_sched_rsp[5].ok, "room, exact fit");
    settle();
    sched_frame(6, dest, 2, 1);
    step();
    step();
    expect_that(!obs_sched_rsp[6].ok, "room, full queue");
    settle();

    // best effort
    room = SegWords - distance(release_m[dest], ptr_m[dest]);
    be_frame(7, portmap_t'(1) << dest, 382);
    settle();
    be_frame(7, portmap_t'(1) << dest, 382);
    settle();
    room = SegWords - distance(release_m[dest], ptr_m[dest]);
    be_frame(8, portmap_t'(1) << dest, room + 1);
    settle();
    expect_that(n_be_full > 0, "room, best-effort refusal");
    be_frame(8, portmap_t'(1) << dest, room);
    settle();
    expect_that(distance(release_m[dest], ptr_m[dest]) == SegWords, "room, best-effort fill");

    egress_stall[queue] = 0;
    egress_stall[dest]  = 0;
    steps(400);
  endtask

  // a header rewrite must not land on a later frame
  task automatic test_late_rewrite();
    int dest = 1;
    int queue = N + dest;
    int guard = 0;
    int base_a;
    int next_a;
    int room;
    sched_frame(0, dest, 382, 16);
    s_hold_rewrite[0] = 1;
    while (!(s_phase[0] == Rewrite)) begin
      step();
      guard = wait_guard(guard);
    end
    base_a = ctx_m[N].base;
    next_a = ctx_m[N].next;
    expect_that(next_a == wrap(base_a + 17), "late rewrite, data written");

    // the busy context refuses a new frame
    s_extra[0] = 1;
    step();
    step();

    // a frame behind it completes first
    sched_frame(1, dest, 200, 199);
    guard = 0;
    while (s_phase[1] != Idle) begin
      step();
      expect_that(obs_frontier[queue] == vpos_t'(next_a), "late rewrite, frontier moved");
      expect_that(obs_head[dest].base == vpos_t'(base_a) && !obs_head[dest].done,
                  "late rewrite, head writer");
      guard++;
      expect_that(guard < 400, "late rewrite, second frame stuck");
    end

    // the egress holds its release at the open header, so the room ends there
    room = SegWords - distance(release_m[queue], ptr_m[queue]);
    expect_that(release_m[queue] == base_a, "late rewrite, release held");
    sched_frame(2, dest, room + 1, 1);
    step();
    step();
    expect_that(!obs_sched_rsp[2].ok, "late rewrite, reservation over the open header");
    settle_port(2);
    sched_frame(2, dest, room, 1);
    step();
    step();
    expect_that(obs_sched_rsp[2].ok, "late rewrite, reservation up to the open header");

    // the head status ages and saturates
    steps(AgeMax + 8);
    expect_that(obs_head[dest].age == age_t'(AgeMax), "late rewrite, age saturates");
    expect_that(obs_frontier[queue] == vpos_t'(next_a), "late rewrite, frontier held");

    s_hold_rewrite[0] = 0;
    step();
    expect_that(obs_gnt[0] && obs_cmd[0].bank == bank_t'(bank_of(queue, base_a
                )) && obs_cmd[0].row == row_t'(row_of(base_a)), "late rewrite lands at its base");
    step();
    expect_that(
        obs_head[dest].done && obs_head[dest].final_hdr.errored && !obs_head[dest].final_hdr.open,
        "late rewrite, done status");
    expect_that(obs_frontier[queue] == vpos_t'(wrap(base_a + 382)),
                "late rewrite, frontier in done cycle");
    step();
    expect_that(obs_frontier[queue] == vpos_t'(ptr_m[queue]), "late rewrite, frontier after");
    settle();
  endtask

  // multicast is refused while the ring is off
  task automatic test_multicast();
    be_frame(9, portmap_t'(3), 20);
    settle();
    expect_that(n_ring_drop > 0, "multicast, ring drop");
  endtask

  initial begin
    void'($urandom(Seed));
    rst_n = 1'b0;
    sched_req = '0;
    be_req = '0;
    wr_req = '0;
    rd_busy = '0;
    release_pos = '0;
    cycle = 0;
    checks = 0;
    generate_on = 0;
    busy_random = 0;
    busy_force = '0;
    for (int p = 0; p < N; p++) begin
      s_phase[p] = Idle;
      b_phase[p] = Idle;
      s_hold[p] = 0;
      s_hold_rewrite[p] = 0;
      s_extra[p] = 0;
      s_extra_wait[p] = 0;
      b_hold[p] = 0;
    end
    for (int q = 0; q < NumQueues; q++) begin
      egress_stall[q] = 0;
      egress_rate[q]  = 50;
    end
    model_reset();
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    test_collision();
    test_read_wins();
    test_four_sched();
    test_room();
    test_late_rewrite();
    test_multicast();
    $display("directed tests done at cycle %0d", cycle);

    for (int q = 0; q < NumQueues; q++) egress_rate[q] = (q % 5 == 0) ? 3 : 40;
    egress_rate[N+SlowDest] = 1;
    generate_on = 1;
    busy_random = 1;
    steps(RandomCycles);
    generate_on = 0;
    for (int p = 0; p < N; p++) begin
      s_hold[p] = 0;
      s_hold_rewrite[p] = 0;
      b_hold[p] = 0;
    end
    settle();

    $display("cycles %0d checks %0d frames %0d", cycle, checks, n_frames);
    $display("collisions %0d read blocks %0d same-cycle queues %0d back-to-back %0d", n_collision,
             n_read_block, n_same_cycle, n_back_to_back);
    $display("refused: scheduled full %0d scheduled busy %0d best-effort full %0d ring %0d",
             n_sched_full, n_sched_busy, n_be_full, n_ring_drop);
    expect_that(n_collision > 100 && n_read_block > 100 && n_same_cycle > 10, "coverage, writes");
    expect_that(n_back_to_back > 10 && n_sched_full > 10 && n_sched_busy > 10, "coverage, rsv");
    expect_that(n_be_full > 10 && n_ring_drop > 10 && n_age_saturated > 0, "coverage, refusals");
    expect_that(n_frames > 1000, "coverage, frames");
    $display("PASS");
    $finish;
  end

endmodule
