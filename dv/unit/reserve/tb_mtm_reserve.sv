module tb_mtm_reserve;
  import mtm_pkg::*;

  localparam int unsigned Seed = 32'h5eed_0003;
  localparam int RandomCycles = 40000;
  localparam int GreedyRounds = 300;
  localparam int DrainCycles = 20000;
  localparam int BeLatency = 3;
  localparam int VposMod = 1 << VposW;
  localparam int FixMod = 2 * SegWords;
  localparam int AgeMax = (1 << AgeW) - 1;
  localparam int N = NumPorts;
  localparam int S = NumPoolSegs;
  localparam int PoolWords = PoolSegBanks * BankWords;
  localparam int SlowDest = 3;
  localparam int RingQ = NumQueues;
  localparam int RingMod = 1 << RingVposW;
  localparam int W = 2 * N;

  typedef enum int {
    Idle,
    Request,
    Decide,
    WaitResponse,
    Header,
    Data,
    Rewrite
  } phase_e;

  typedef enum int {
    PlaceNone,
    PlaceFixed,
    PlaceSegment,
    PlaceDetour,
    PlaceContinue,
    PlaceReturn
  } place_e;

  logic                                           clk;
  logic                                           rst_n;
  sched_rsv_req_t [        N-1:0]                 sched_req;
  sched_rsv_rsp_t [        N-1:0]                 sched_rsp;
  be_rsv_req_t    [        N-1:0]                 be_req;
  logic           [        N-1:0]                 be_ack;
  be_rsv_rsp_t    [        N-1:0]                 be_rsp;
  wr_req_t        [        N-1:0]                 wr_req;
  logic           [        N-1:0]                 wr_gnt;
  bank_cmd_t      [        N-1:0]                 wr_cmd;
  logic           [ NumBanks-1:0]                 rd_busy;
  vpos_t          [NumQueues-1:0]                 frontier;
  vpos_t          [NumQueues-1:0]                 rsv_ptr;
  head_status_t   [        N-1:0]                 head_status;
  vpos_t          [NumQueues-1:0]                 release_pos;
  pool_cfg_t                                      pool_cfg;
  be_read_evt_t   [        N-1:0]                 be_read_evt;
  logic           [        N-1:0]                 be_idle;
  detour_t        [        N-1:0][MaxDetours-1:0] be_detour;
  logic           [        N-1:0]                 be_idle_return;
  logic                                           pool_free_valid;
  seg_t                                           pool_free_seg;
  seg_count_t     [        N-1:0]                 pool_held;
  logic                                           pool_grant;
  port_t                                          pool_grant_port;
  logic                                           pool_link_set;
  seg_t                                           pool_link_seg;
  link_t                                          pool_link_value;
  logic           [        N-1:0]                 pool_idle_free;
  seg_t           [        N-1:0]                 pool_idle_seg;
  link_t          [        S-1:0]                 pool_link;
  pool_status_t                                   pool_status;
  portmap_t                                       egress_en;
  ring_size_e                                     ring_size;
  ring_vpos_t                                     ring_rsv;
  ring_vpos_t                                     ring_room;
  logic                                           desc_free;
  desc_t                                          desc_next;
  logic                                           rsv_hold;
  logic                                           rsv_busy;
  ring_alloc_t                                    ring_alloc;
  portmap_t                                       ref_return;
  seg_t           [        N-1:0]                 ref_return_seg;
  portmap_t                                       mc_drop;
  ring_vpos_t                                     ring_frontier;
  bank_cmd_t      [        N-1:0]                 ref_wr_cmd;
  word_t          [        N-1:0]                 ref_wr_data;
  ring_size_req_t                                 ring_size_req;
  ring_size_rsp_t                                 ring_size_rsp;
  desc_clear_t    [        N-1:0]                 desc_clear;
  ring_status_t                                   ring_status;

  mtm_reserve dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sched_rsv_req_i  (sched_req),
      .sched_rsv_rsp_o  (sched_rsp),
      .be_rsv_req_i     (be_req),
      .be_rsv_ack_o     (be_ack),
      .be_rsv_rsp_o     (be_rsp),
      .wr_req_i         (wr_req),
      .wr_gnt_o         (wr_gnt),
      .wr_cmd_o         (wr_cmd),
      .rd_busy_i        (rd_busy),
      .frontier_o       (frontier),
      .rsv_ptr_o        (rsv_ptr),
      .head_status_o    (head_status),
      .release_i        (release_pos),
      .pool_cfg_i       (pool_cfg),
      .be_read_evt_i    (be_read_evt),
      .be_idle_i        (be_idle),
      .be_detour_o      (be_detour),
      .be_idle_return_o (be_idle_return),
      .pool_free_valid_i(pool_free_valid),
      .pool_free_seg_i  (pool_free_seg),
      .pool_held_i      (pool_held),
      .pool_grant_o     (pool_grant),
      .pool_grant_port_o(pool_grant_port),
      .pool_link_set_o  (pool_link_set),
      .pool_link_seg_o  (pool_link_seg),
      .pool_link_o      (pool_link_value),
      .pool_idle_free_o (pool_idle_free),
      .pool_idle_seg_o  (pool_idle_seg),
      .egress_en_i      (egress_en),
      .ring_size_i      (ring_size),
      .ring_rsv_i       (ring_rsv),
      .ring_room_i      (ring_room),
      .desc_free_i      (desc_free),
      .desc_next_i      (desc_next),
      .rsv_hold_i       (rsv_hold),
      .rsv_busy_o       (rsv_busy),
      .ring_alloc_o     (ring_alloc),
      .ref_return_o     (ref_return),
      .ref_return_seg_o (ref_return_seg),
      .mc_drop_o        (mc_drop),
      .ring_frontier_o  (ring_frontier),
      .ref_wr_cmd_o     (ref_wr_cmd),
      .ref_wr_data_o    (ref_wr_data)
  );

  mtm_pool u_pool (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .free_valid_o    (pool_free_valid),
      .free_seg_o      (pool_free_seg),
      .grant_i         (pool_grant),
      .grant_port_i    (pool_grant_port),
      .link_set_i      (pool_link_set),
      .link_seg_i      (pool_link_seg),
      .link_i          (pool_link_value),
      .read_evt_i      (be_read_evt),
      .idle_free_i     (pool_idle_free),
      .idle_seg_i      (pool_idle_seg),
      .link_o          (pool_link),
      .held_o          (pool_held),
      .status_o        (pool_status),
      .ring_size_req_i (ring_size_req),
      .ring_size_rsp_o (ring_size_rsp),
      .rsv_hold_o      (rsv_hold),
      .rsv_busy_i      (rsv_busy),
      .ring_size_o     (ring_size),
      .ring_rsv_o      (ring_rsv),
      .ring_room_o     (ring_room),
      .desc_free_o     (desc_free),
      .desc_next_o     (desc_next),
      .ring_alloc_i    (ring_alloc),
      .ref_return_i    (ref_return),
      .ref_return_seg_i(ref_return_seg),
      .desc_clear_i    (desc_clear),
      .ring_status_o   (ring_status)
  );

  // the scheduled reservation alone, against a greedy fit in port order
  logic                           alone_clk;
  logic                           alone_rst_n;
  sched_rsv_req_t [N-1:0]         alone_req;
  sched_rsv_rsp_t [N-1:0]         alone_rsp;
  logic           [N-1:0]         alone_free;
  vpos_t          [N-1:0]         alone_ptr;
  vpos_t          [N-1:0]         alone_release;
  logic           [N-1:0]         alone_accept;
  port_t          [N-1:0]         alone_dest;
  vpos_t          [N-1:0]         alone_base;
  vpos_t          [N-1:0]         alone_end;
  vpos_t          [N-1:0]         alone_ptr_next;

  mtm_reserve_sched u_sched_alone (
      .clk_i          (alone_clk),
      .rst_ni         (alone_rst_n),
      .sched_rsv_req_i(alone_req),
      .sched_rsv_rsp_o(alone_rsp),
      .ctx_free_i     (alone_free),
      .release_i      (alone_release),
      .rsv_ptr_i      (alone_ptr),
      .accept_o       (alone_accept),
      .dest_o         (alone_dest),
      .base_o         (alone_base),
      .end_o          (alone_end),
      .rsv_ptr_o      (alone_ptr_next)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reference model state
  typedef struct {
    bit pool;
    int seg;
    int start;
  } part_m_t;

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
    part_m_t     first;
    int          split;
    part_m_t     second;
    bit          ring;
    int          desc;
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
    int     fixed_words;
    int     seg_end;
    bit     mcref;
    int     desc;
  } frame_m_t;

  // where the reservation position of a best-effort queue stands
  typedef struct {
    bit in_pool;
    int seg;
    int offset;
    int fix_count;
  } queue_m_t;

  typedef struct {
    int leave;
    int first;
    int ret_count;
  } record_m_t;

  context_m_t                     ctx_m             [NumContexts];
  int                             ptr_m             [  NumQueues];
  int                             release_m         [  NumQueues];
  longint                         serial_m;
  int                             rr_m;
  be_item_t                       be_pipe_m         [          2];
  sched_rsv_rsp_t [        N-1:0] sched_rsp_m;
  bit                             stage_valid_m     [          N];
  bit                             stage_free_m      [          N];
  int                             stage_dest_m      [          N];
  int                             stage_words_m     [          N];
  int                             stage_release_m   [  NumQueues];
  be_rsv_rsp_t    [        N-1:0] be_rsp_m;
  bit                             retired_m         [longint];
  frame_m_t                       egress_m          [  NumQueues] [        $];
  int                             cell_queue        [   NumBanks] [BankWords];
  int                             cell_vpos         [   NumBanks] [BankWords];

  // pool model
  queue_m_t                       queue_m           [          N];
  record_m_t                      record_m          [          N] [        $];
  int                             owner_m           [          S];
  link_t                          link_m            [          S];
  int                             held_m            [          N];
  int                             wait_seg_m        [          N];
  int                             fixed_rel_m       [          N];
  be_read_evt_t   [        N-1:0] evt_m;
  logic           [        N-1:0] idle_m;
  pool_cfg_t                      cfg_m;
  place_e                         place_m           [          N];

  // ring model
  ring_size_e                     ring_size_m;
  int                             ring_rsv_m;
  int                             ring_rel_m;
  int                             desc_head_m;
  int                             desc_count_m;
  portmap_t                       desc_bits_m       [   NumDescs];
  int                             desc_words_m      [   NumDescs];
  bit                             desc_written_m    [   NumDescs];
  bit                             ref_pending_m     [          N];
  int                             ref_vpos_m        [          N];
  longint                         ref_serial_m      [          N];
  int                             ref_bank_m        [          N];
  int                             ref_row_m         [          N];
  word_t                          ref_word_m        [          N];
  portmap_t                       egress_en_m;
  portmap_t                       mc_drop_m;
  desc_clear_t    [        N-1:0] clear_m;
  bit                             size_req_m;
  ring_size_e                     size_req_value_m;
  int                             size_result_m;
  portmap_t                       accepted_m        [          N];

  // expected outputs of the current cycle
  logic           [        N-1:0] exp_ack;
  logic           [        N-1:0] exp_gnt;
  bank_cmd_t      [        N-1:0] exp_cmd;
  vpos_t          [NumQueues-1:0] exp_frontier;
  head_status_t   [        N-1:0] exp_head;
  logic           [        N-1:0] exp_idle_return;
  bit                             live              [          N];
  int                             live_ctx          [          N];
  int                             live_vpos         [          N];
  int                             live_bank         [          N];
  int                             live_row          [          N];
  bit                             w_live            [          W];
  int                             w_bank            [          W];
  int                             w_row             [          W];
  int                             w_queue           [          W];
  longint                         w_serial          [          W];
  bit                             exp_ref_gnt       [          N];
  bank_cmd_t      [        N-1:0] exp_ref_cmd;
  ring_vpos_t                     exp_ring_frontier;

  // drivers
  phase_e                         s_phase           [          N];
  int                             s_dest            [          N];
  int                             s_words           [          N];
  int                             s_ndata           [          N];
  int                             s_sent            [          N];
  bit                             s_errored         [          N];
  bit                             s_hold            [          N];
  bit                             s_hold_rewrite    [          N];
  bit                             s_extra           [          N];
  int                             s_extra_wait      [          N];
  phase_e                         b_phase           [          N];
  portmap_t                       b_dest            [          N];
  int                             b_words           [          N];
  int                             b_sent            [          N];
  bit                             b_hold            [          N];
  longint                         b_ack_cycle       [          N];
  rsv_status_e                    b_status          [          N];
  bit                             generate_on;
  bit                             busy_random;
  logic           [ NumBanks-1:0] busy_force;
  bit                             egress_stall      [  NumQueues];
  int                             egress_rate       [  NumQueues];
  int                             egress_credit     [  NumQueues];
  bit                             idle_block        [          N];

  // results
  longint                         cycle;
  longint                         checks;
  int                             n_collision;
  int                             n_read_block;
  int                             n_sched_full;
  int                             n_sched_busy;
  int                             n_be_full;
  int                             n_pool_full;
  int                             n_ring_drop;
  int                             n_same_cycle;
  int                             n_back_to_back;
  int                             n_frames;
  int                             n_age_saturated;
  int                             n_place           [    place_e];
  int                             n_exact_end;
  int                             n_open_decided;
  int                             n_all_records;
  int                             n_idle_return;
  int                             n_seg_free;
  int                             n_retire;
  int                             n_pool_writes;
  int                             n_mc_ok;
  int                             n_retry;
  int                             n_dest_drop;
  int                             n_mc_dest_dropped;
  int                             n_ref_fixed;
  int                             n_ref_segment;
  int                             n_ref_return;
  int                             n_ref_blocked;
  int                             n_ref_collision;
  int                             n_ring_collision;
  int                             n_ring_writes;
  int                             n_desc_full;
  int                             n_ring_full;
  int                             n_lent_drop;
  int                             n_lent;
  int                             n_lend_disabled;
  bit                             lend_stop_m;
  int                             n_size_ok;
  int                             n_size_error;
  int                             n_hold_cycles;

  // observed outputs of the last cycle
  logic           [        N-1:0] obs_gnt;
  sched_rsv_rsp_t [        N-1:0] obs_sched_rsp;
  be_rsv_rsp_t    [        N-1:0] obs_be_rsp;
  vpos_t          [NumQueues-1:0] obs_frontier;
  bank_cmd_t      [        N-1:0] obs_cmd;
  head_status_t   [        N-1:0] obs_head;
  logic           [        N-1:0] obs_idle_return;

  function automatic int wrap(int value);
    return ((value % VposMod) + VposMod) % VposMod;
  endfunction

  function automatic int distance(int from, int to);
    return wrap(to - from);
  endfunction

  function automatic int fix_wrap(int value);
    return ((value % FixMod) + FixMod) % FixMod;
  endfunction

  function automatic int ring_wrap(int value);
    return ((value % RingMod) + RingMod) % RingMod;
  endfunction

  function automatic int ring_distance(int from, int to);
    return ring_wrap(to - from);
  endfunction

  // ring geometry from the Multicast ring section
  function automatic int ring_bank_count(ring_size_e size);
    return size == RingFull ? N : (size == RingHalf ? N / 2 : 0);
  endfunction

  function automatic int ring_word_count(ring_size_e size);
    return ring_bank_count(size) * BankWords;
  endfunction

  function automatic bit seg_claimed(ring_size_e size, int seg);
    return seg >= S - ring_bank_count(size) / PoolSegBanks;
  endfunction

  // a claimed segment held by a queue, lent while the ring was empty
  function automatic bit ring_lent();
    for (int s = 0; s < S; s++) if (seg_claimed(ring_size_m, s) && owner_m[s] >= 0) return 1;
    return 0;
  endfunction

  function automatic int ring_room_m();
    if (ring_size_m == RingOff || ring_lent()) return 0;
    return ring_word_count(ring_size_m) - ring_distance(ring_rel_m, ring_rsv_m);
  endfunction

  function automatic word_t ref_word_of(int desc, int vpos);
    word_t word;
    word = '0;
    word[21:0] = 22'(vpos);
    word[22] = 1'b1;
    word[31:23] = 9'(desc);
    return word;
  endfunction

  // a segment of either kind: word k in bank base + k mod B, row k div B, B banks a segment
  function automatic int seg_bank(bit pool, int seg, int queue, int word);
    int banks = pool ? PoolSegBanks : FixedBanks;
    int first_bank = pool ? NumFixedBanks + seg * PoolSegBanks : queue * FixedBanks;
    return first_bank + (word % (banks * BankWords)) % banks;
  endfunction

  function automatic int seg_row(bit pool, int word);
    int banks = pool ? PoolSegBanks : FixedBanks;
    return ((word % (banks * BankWords)) / banks) % BankWords;
  endfunction

  function automatic int bank_of(int queue, int vpos);
    return seg_bank(0, 0, queue, vpos);
  endfunction

  function automatic int row_of(int vpos);
    return seg_row(0, vpos);
  endfunction

  function automatic void place_word(int c, int vpos, output int bank, output int row);
    int k = distance(ctx_m[c].base, vpos);
    part_m_t part;
    int word;
    if (ctx_m[c].ring) begin
      int banks = ring_bank_count(ring_size_m);
      bank = NumBanks - banks + ring_wrap(vpos) % banks;
      row  = (ring_wrap(vpos) / banks) % BankWords;
      return;
    end
    if (k >= ctx_m[c].split) begin
      part = ctx_m[c].second;
      word = part.start + k - ctx_m[c].split;
    end else begin
      part = ctx_m[c].first;
      word = part.start + k;
    end
    bank = seg_bank(part.pool, part.seg, ctx_m[c].queue, word);
    row  = seg_row(part.pool, word);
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

  // oldest outstanding write of a queue: a context's next word or a pending reference
  function automatic bit oldest_write(int queue, output int vpos);
    longint serial = -1;
    for (int c = 0; c < NumContexts; c++) begin
      if (ctx_m[c].active && ctx_m[c].queue == queue &&
          (serial < 0 || ctx_m[c].serial < serial)) begin
        serial = ctx_m[c].serial;
        vpos   = ctx_m[c].next;
      end
    end
    if (queue < N && ref_pending_m[queue] && (serial < 0 || ref_serial_m[queue] < serial)) begin
      serial = ref_serial_m[queue];
      vpos   = ref_vpos_m[queue];
    end
    return serial >= 0;
  endfunction

  function automatic int one_dest(portmap_t dest);
    for (int p = 0; p < N; p++) if (dest[p]) return p;
    return -1;
  endfunction

  // the segments of an empty ring are granted too, the lowest number first, until a multicast
  // frame is refused for one of them
  function automatic bit grantable(int s);
    return owner_m[s] < 0 && !(seg_claimed(ring_size_m, s) && (desc_count_m != 0 || lend_stop_m));
  endfunction

  function automatic int lowest_free();
    for (int s = 0; s < S; s++) if (grantable(s)) return s;
    return -1;
  endfunction

  function automatic int free_count();
    int count = 0;
    for (int s = 0; s < S; s++) if (grantable(s)) count++;
    return count;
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
    end
    for (int b = 0; b < NumBanks; b++) begin
      for (int r = 0; r < BankWords; r++) cell_queue[b][r] = -1;
    end
    for (int q = 0; q < N; q++) begin
      queue_m[q] = '{default: 0};
      record_m[q].delete();
      held_m[q] = 0;
      wait_seg_m[q] = -1;
      fixed_rel_m[q] = 0;
      place_m[q] = PlaceNone;
    end
    for (int s = 0; s < S; s++) begin
      owner_m[s] = -1;
      link_m[s]  = '0;
    end
    evt_m = '0;
    idle_m = '1;
    ring_size_m = RingFull;
    ring_rsv_m = 0;
    ring_rel_m = 0;
    desc_head_m = 0;
    desc_count_m = 0;
    lend_stop_m = 0;
    for (int d = 0; d < NumDescs; d++) begin
      desc_bits_m[d] = '0;
      desc_words_m[d] = 0;
      desc_written_m[d] = 0;
    end
    for (int q = 0; q < N; q++) ref_pending_m[q] = 0;
    egress_en_m = '1;
    mc_drop_m = '0;
    clear_m = '0;
    size_req_m = 0;
    size_result_m = 0;
    serial_m = 0;
    rr_m = 0;
    be_pipe_m[0] = '{default: 0};
    be_pipe_m[1] = '{default: 0};
    sched_rsp_m = '0;
    for (int p = 0; p < N; p++) begin
      stage_valid_m[p] = 0;
      stage_free_m[p] = 0;
      stage_dest_m[p] = 0;
      stage_words_m[p] = 0;
    end
    foreach (stage_release_m[q]) stage_release_m[q] = 0;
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
    pool_cfg = cfg_m;
    be_read_evt = evt_m;
    be_idle = idle_m;
    egress_en = egress_en_m;
    desc_clear = clear_m;
    ring_size_req.valid = size_req_m;
    ring_size_req.size = size_req_value_m;
  endfunction

  // expected outputs
  function automatic void model_outputs();
    portmap_t inflight;
    bit eligible[N];
    exp_ack = '0;
    if (size_req_m) n_hold_cycles++;

    // a multicast request is passed over while a queue it names has a pending reference or is
    // named by a multicast request in the pipeline
    inflight = '0;
    for (int k = 0; k < 2; k++) begin
      if (be_pipe_m[k].valid && $countones(be_pipe_m[k].dest) > 1) inflight |= be_pipe_m[k].dest;
    end
    for (int p = 0; p < N; p++) begin
      eligible[p] = be_req[p].valid;
      if (be_req[p].valid && $countones(be_req[p].dest) > 1) begin
        for (int d = 0; d < N; d++) begin
          if (be_req[p].dest[d] && (ref_pending_m[d] || inflight[d])) eligible[p] = 0;
        end
        if (!eligible[p] && !size_req_m) n_retry++;
      end
    end
    for (int k = 0; k < N && !size_req_m; k++) begin
      int p = (rr_m + k) % N;
      if (eligible[p]) begin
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
          place_word(c, live_vpos[p], live_bank[p], live_row[p]);
        end
      end
    end
    // ingress writers, then the reference writers
    for (int w = 0; w < W; w++) begin
      int p = w % N;
      if (w < N) begin
        w_live[w] = live[p];
        if (live[p]) begin
          w_bank[w] = live_bank[p];
          w_row[w] = live_row[p];
          w_queue[w] = ctx_m[live_ctx[p]].queue;
          w_serial[w] = ctx_m[live_ctx[p]].serial;
        end
      end else begin
        w_live[w] = ref_pending_m[p];
        w_bank[w] = ref_bank_m[p];
        w_row[w] = ref_row_m[p];
        w_queue[w] = p;
        w_serial[w] = ref_serial_m[p];
      end
    end
    exp_gnt = '0;
    exp_cmd = '0;
    exp_ref_cmd = '0;
    for (int p = 0; p < N; p++) exp_ref_gnt[p] = 0;
    for (int w = 0; w < W; w++) begin
      int p = w % N;
      if (w_live[w]) begin
        bit win = !rd_busy[w_bank[w]];
        if (!win) begin
          if (w < N) n_read_block++;
          else n_ref_blocked++;
        end
        for (int o = 0; o < W; o++) begin
          if (o != w && w_live[o] && w_bank[o] == w_bank[w]) begin
            if (w_queue[o] != w_queue[w])
              fail($sformatf("writers %0d and %0d write one bank for two queues", o, w));
            if (w_serial[o] < w_serial[w]) win = 0;
            if (o > w) begin
              if (o >= N || w >= N) n_ref_collision++;
              else if (w_queue[w] == RingQ) n_ring_collision++;
              else n_collision++;
            end
          end
        end
        if (win && w < N) begin
          exp_gnt[p] = 1'b1;
          exp_cmd[p].en = 1'b1;
          exp_cmd[p].bank = bank_t'(w_bank[w]);
          exp_cmd[p].row = row_t'(w_row[w]);
        end else if (win) begin
          exp_ref_gnt[p] = 1;
          exp_ref_cmd[p].en = 1'b1;
          exp_ref_cmd[p].bank = bank_t'(w_bank[w]);
          exp_ref_cmd[p].row = row_t'(w_row[w]);
        end
      end
    end

    for (int q = 0; q < NumQueues; q++) begin
      int vpos;
      exp_frontier[q] = vpos_t'(oldest_write(q, vpos) ? vpos : ptr_m[q]);
    end
    begin
      int c = oldest(RingQ);
      exp_ring_frontier = ring_vpos_t'(c < 0 ? ring_rsv_m : ctx_m[c].base);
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

    // idle-queue return, held off by a request anywhere in the pipeline
    for (int q = 0; q < N; q++) begin
      int vpos;
      exp_idle_return[q] = queue_m[q].in_pool && idle_m[q] && release_m[q] == ptr_m[q] &&
          !oldest_write(q, vpos) && !(be_pipe_m[0].valid && be_pipe_m[0].dest[q]) &&
          !(be_pipe_m[1].valid && be_pipe_m[1].dest[q]);
    end
  endfunction

  function automatic void compare();
    int in_use = 0;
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
    for (int p = 0; p < N; p++) begin
      if (ref_wr_cmd[p] !== exp_ref_cmd[p])
        fail($sformatf("ref_wr_cmd[%0d] %h, model %h", p, ref_wr_cmd[p], exp_ref_cmd[p]));
      if (exp_ref_gnt[p] && ref_wr_data[p] !== ref_word_m[p])
        fail($sformatf("ref_wr_data[%0d] %h, model %h", p, ref_wr_data[p], ref_word_m[p]));
    end
    if (ring_frontier !== exp_ring_frontier)
      fail($sformatf("ring frontier %0d, model %0d", ring_frontier, exp_ring_frontier));
    if (mc_drop !== mc_drop_m) fail($sformatf("mc_drop %b, model %b", mc_drop, mc_drop_m));
    if (rsv_busy !== (be_pipe_m[0].valid || be_pipe_m[1].valid))
      fail($sformatf(
           "rsv_busy %b with the pipeline %b%b", rsv_busy, be_pipe_m[0].valid, be_pipe_m[1].valid));
    if (rsv_hold !== size_req_m)
      fail($sformatf("rsv_hold %b, size request %b", rsv_hold, size_req_m));
    if (ring_size !== ring_size_m)
      fail($sformatf("ring size %s, model %s", ring_size.name(), ring_size_m.name()));
    if (ring_rsv !== ring_vpos_t'(ring_rsv_m))
      fail($sformatf("ring rsv %0d, model %0d", ring_rsv, ring_rsv_m));
    if (ring_room !== ring_vpos_t'(ring_room_m()))
      fail($sformatf("ring room %0d, model %0d", ring_room, ring_room_m()));
    if (desc_free !== (desc_count_m < NumDescs))
      fail($sformatf("desc free %b, model count %0d", desc_free, desc_count_m));
    if (desc_next !== desc_t'((desc_head_m + desc_count_m) % NumDescs))
      fail($sformatf("desc next %0d, model %0d", desc_next, (desc_head_m + desc_count_m) % NumDescs
           ));
    if (wr_gnt !== exp_gnt) fail($sformatf("wr_gnt %b, model %b", wr_gnt, exp_gnt));
    for (int q = 0; q < NumQueues; q++) begin
      if (frontier[q] !== exp_frontier[q])
        fail($sformatf("frontier[%0d] %0d, model %0d", q, frontier[q], exp_frontier[q]));
      if (rsv_ptr[q] !== vpos_t'(ptr_m[q]))
        fail($sformatf("rsv_ptr[%0d] %0d, model %0d", q, rsv_ptr[q], ptr_m[q]));
    end

    // detours and pool
    if (be_idle_return !== exp_idle_return)
      fail($sformatf("be_idle_return %b, model %b", be_idle_return, exp_idle_return));
    for (int q = 0; q < N; q++) begin
      for (int r = 0; r < MaxDetours; r++) begin
        detour_t expected = '0;
        if (r < record_m[q].size()) begin
          expected.valid = 1'b1;
          expected.leave = vpos_t'(record_m[q][r].leave);
          expected.first = seg_t'(record_m[q][r].first);
          expected.ret_count = fix_count_t'(record_m[q][r].ret_count);
        end
        if (be_detour[q][r] !== expected)
          fail($sformatf("be_detour[%0d][%0d] %h, model %h", q, r, be_detour[q][r], expected));
      end
      if (pool_held[q] !== seg_count_t'(held_m[q]))
        fail($sformatf("pool held[%0d] %0d, model %0d", q, pool_held[q], held_m[q]));
    end
    for (int s = 0; s < S; s++) begin
      if (pool_link[s] !== link_m[s])
        fail($sformatf("pool link[%0d] %h, model %h", s, pool_link[s], link_m[s]));
      if (owner_m[s] >= 0) in_use++;
    end
    if (pool_status.in_use !== seg_count_t'(in_use))
      fail($sformatf("pool in_use %0d, model %0d", pool_status.in_use, in_use));

    checks++;
    obs_gnt = wr_gnt;
    obs_cmd = wr_cmd;
    obs_sched_rsp = sched_rsp;
    obs_be_rsp = be_rsp;
    obs_frontier = frontier;
    obs_head = head_status;
    obs_idle_return = be_idle_return;
  endfunction

  function automatic void create_context(int c, int queue, int base, int words, part_m_t first,
                                         int split, part_m_t second, int fixed_words, int seg_end);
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
        serial: serial_m,
        first: first,
        split: split,
        second: second,
        ring: 0,
        desc: 0
    };
    egress_m[queue].push_back('{serial: serial_m, base: base, words: words,
                              fixed_words: fixed_words, seg_end: seg_end, mcref: 0, desc: 0});
    serial_m++;
  endfunction

  // placement of a best-effort frame, from the Placement rules
  function automatic void be_place(int q, int words, int port, output bit ok,
                                   output rsv_status_e status);
    int used = distance(release_m[q], ptr_m[q]);
    longint capacity = longint'(SegWords) + longint'(PoolWords) * longint'(held_m[q]);
    bit above = 1024 * longint'(used) > longint'(cfg_m.threshold) * capacity;
    int fixed_free = SegWords - fix_wrap(queue_m[q].fix_count - int'(evt_m[q].fixed_release));
    int records = record_m[q].size();
    int free_seg = lowest_free();
    int base = ptr_m[q];
    bit want_pool;
    part_m_t first;
    part_m_t second;
    int split = words;
    int fixed_words = 0;
    int seg_end = -1;
    place_e kind = PlaceNone;

    first  = '{default: 0};
    second = '{default: 0};
    if (free_seg >= 0 && seg_claimed(ring_size_m, free_seg) && !egress_en_m[q]) begin
      free_seg = -1;
      n_lend_disabled++;
    end
    if (records == MaxDetours) n_all_records++;
    if (!queue_m[q].in_pool) begin
      want_pool = cfg_m.enable && records < MaxDetours && (above || words > fixed_free);
      if (want_pool && free_seg >= 0) begin
        kind  = PlaceDetour;
        first = '{pool: 1, seg: free_seg, start: 0};
        record_m[q].push_back('{leave: base, first: free_seg, ret_count: queue_m[q].fix_count});
        owner_m[free_seg] = q;
        link_m[free_seg]  = '0;
        held_m[q]++;
        if (seg_claimed(ring_size_m, free_seg)) n_lent++;
        queue_m[q].in_pool = 1;
        queue_m[q].seg = free_seg;
        queue_m[q].offset = words;
        if (words == PoolWords) seg_end = free_seg;
      end else if (words <= fixed_free) begin
        kind = PlaceFixed;
        first = '{pool: 0, seg: 0, start: queue_m[q].fix_count % SegWords};
        fixed_words = words;
        queue_m[q].fix_count = fix_wrap(queue_m[q].fix_count + words);
      end
    end else begin
      int offset = queue_m[q].offset;
      int seg = queue_m[q].seg;
      first = '{pool: 1, seg: seg, start: offset};
      if (offset + words <= PoolWords) begin
        kind = PlaceSegment;
        queue_m[q].offset = offset + words;
        if (queue_m[q].offset == PoolWords) begin
          seg_end = seg;
          n_exact_end++;
        end
        want_pool = 0;
      end else begin
        int head = PoolWords - offset;
        int rest = words - head;
        want_pool = cfg_m.enable && (above || rest > fixed_free);
        split = head;
        if (head > 0) seg_end = seg;
        if (want_pool && free_seg >= 0) begin
          kind = PlaceContinue;
          second = '{pool: 1, seg: free_seg, start: 0};
          link_m[seg] = '{set: 1'b1, ret: 1'b0, next: seg_t'(free_seg)};
          owner_m[free_seg] = q;
          link_m[free_seg] = '0;
          held_m[q]++;
          if (seg_claimed(ring_size_m, free_seg)) n_lent++;
          queue_m[q].seg = free_seg;
          queue_m[q].offset = rest;
          if (rest == PoolWords) seg_end = free_seg;
        end else if (rest <= fixed_free) begin
          kind = PlaceReturn;
          second = '{pool: 0, seg: 0, start: queue_m[q].fix_count % SegWords};
          link_m[seg] = '{set: 1'b1, ret: 1'b1, next: '0};
          fixed_words = rest;
          queue_m[q].fix_count = fix_wrap(queue_m[q].fix_count + rest);
          queue_m[q].in_pool = 0;
          queue_m[q].offset = 0;
        end
        if (kind != PlaceNone && head == 0) n_open_decided++;
      end
    end

    ok = kind != PlaceNone;
    place_m[port] = kind;
    n_place[kind]++;
    if (ok) begin
      status = RsvOk;
      create_context(port, q, base, words, first, split, second, fixed_words, seg_end);
      ptr_m[q] = wrap(base + words);
    end else if (want_pool && free_seg < 0) begin
      status = RsvPoolFull;
      n_pool_full++;
    end else begin
      status = RsvQueueFull;
      n_be_full++;
    end
  endfunction

  // multicast decision, from Reservation of a multicast frame
  function automatic void mc_decide(be_item_t item, output rsv_status_e status,
                                    output portmap_t accepted, output portmap_t dropped);
    int words = item.words;
    int base;
    int desc;
    int c = item.port;
    portmap_t returns;
    seg_t [N-1:0] return_seg;
    accepted = '0;
    dropped = '0;
    returns = '0;
    return_seg = '0;
    place_m[item.port] = PlaceNone;
    if (ring_size_m == RingOff) begin
      status = RsvRingDrop;
      n_ring_drop++;
      expect_that(!ring_alloc.valid && ref_return == '0, "ring off, nothing allocated");
      return;
    end
    for (int d = 0; d < N; d++) begin
      if (item.dest[d] && ref_pending_m[d]) fail("multicast decision with a pending reference");
    end
    if (desc_count_m == NumDescs || words > ring_room_m()) begin
      status = RsvRingDrop;
      n_ring_drop++;
      if (desc_count_m == NumDescs) n_desc_full++;
      else if (ring_lent()) n_lent_drop++;
      else n_ring_full++;
      if (ring_lent()) lend_stop_m = 1;
      expect_that(!ring_alloc.valid && ref_return == '0, "ring full, nothing allocated");
      return;
    end

    // destinations
    for (int d = 0; d < N; d++) begin
      if (item.dest[d]) begin
        int used = distance(release_m[d], ptr_m[d]);
        int fixed_free = SegWords - fix_wrap(queue_m[d].fix_count - int'(evt_m[d].fixed_release));
        bit room;
        if (!queue_m[d].in_pool) room = fixed_free >= 1;
        else if (queue_m[d].offset < PoolWords) room = 1;
        else room = fixed_free >= 1;
        if (egress_en_m[d] && used < RefLimit && room) accepted[d] = 1'b1;
      end
    end
    dropped = item.dest & ~accepted;
    n_mc_dest_dropped += $countones(dropped);
    if (accepted == '0) begin
      status = RsvDestDrop;
      n_dest_drop++;
      expect_that(!ring_alloc.valid && ref_return == '0, "no destination, nothing allocated");
      return;
    end
    status = RsvOk;
    n_mc_ok++;

    // ring frame and descriptor
    base = ring_rsv_m;
    desc = (desc_head_m + desc_count_m) % NumDescs;
    expect_that(ring_alloc.valid && int'(ring_alloc.words) == words && ring_alloc.dests == accepted,
                $sformatf("ring alloc %h, model words %0d dests %b", ring_alloc, words, accepted));
    if (ctx_m[c].active) fail("multicast reservation while the context is busy");
    ctx_m[c] = '{
        active: 1,
        done: 0,
        queue: RingQ,
        base: base,
        next: base,
        words: words,
        final_hdr: '0,
        age: 0,
        serial: serial_m,
        first: '{default: 0},
        split: words,
        second: '{default: 0},
        ring: 1,
        desc: desc
    };
    serial_m++;
    desc_bits_m[desc] = accepted;
    desc_words_m[desc] = words;
    desc_written_m[desc] = 0;
    desc_count_m++;
    lend_stop_m = 0;
    ring_rsv_m  = ring_wrap(base + words);

    // one reference per accepted destination
    for (int d = 0; d < N; d++) begin
      if (accepted[d]) begin
        int fixed_words = 0;
        int seg_end = -1;
        if (queue_m[d].in_pool && queue_m[d].offset < PoolWords) begin
          int seg = queue_m[d].seg;
          ref_bank_m[d] = seg_bank(1, seg, d, queue_m[d].offset);
          ref_row_m[d]  = seg_row(1, queue_m[d].offset);
          queue_m[d].offset++;
          if (queue_m[d].offset == PoolWords) seg_end = seg;
          n_ref_segment++;
        end else begin
          if (queue_m[d].in_pool) begin
            int seg = queue_m[d].seg;
            link_m[seg] = '{set: 1'b1, ret: 1'b1, next: '0};
            returns[d] = 1'b1;
            return_seg[d] = seg_t'(seg);
            queue_m[d].in_pool = 0;
            queue_m[d].offset = 0;
            n_ref_return++;
          end else begin
            n_ref_fixed++;
          end
          ref_bank_m[d] = seg_bank(0, 0, d, queue_m[d].fix_count % SegWords);
          ref_row_m[d] = seg_row(0, queue_m[d].fix_count % SegWords);
          queue_m[d].fix_count = fix_wrap(queue_m[d].fix_count + 1);
          fixed_words = 1;
        end
        ref_pending_m[d] = 1;
        ref_vpos_m[d] = ptr_m[d];
        ref_serial_m[d] = serial_m;
        ref_word_m[d] = ref_word_of(desc, base);
        egress_m[d].push_back('{serial: serial_m, base: ptr_m[d], words: 1,
                              fixed_words: fixed_words, seg_end: seg_end, mcref: 1, desc: desc
                              });
        serial_m++;
        ptr_m[d] = wrap(ptr_m[d] + 1);
      end
    end
    if (ref_return !== returns) fail($sformatf("ref_return %b, model %b", ref_return, returns));
    for (int d = 0; d < N; d++) begin
      if (returns[d] && ref_return_seg[d] !== return_seg[d])
        fail($sformatf("ref_return_seg[%0d] %0d, model %0d", d, ref_return_seg[d], return_seg[d]));
    end
  endfunction

  // a write lands in a cell, which must not hold an unread word of any queue or the ring
  function automatic void store_cell(int b, int r, int q, int v);
    int old_queue = cell_queue[b][r];
    int old_vpos = cell_vpos[b][r];
    bit unread = 0;
    if (old_queue == RingQ) begin
      unread = ring_distance(ring_rel_m, old_vpos) < ring_distance(ring_rel_m, ring_rsv_m);
    end else if (old_queue >= 0) begin
      unread = distance(release_m[old_queue], old_vpos) <
          distance(release_m[old_queue], ptr_m[old_queue]);
    end
    if (unread && !(old_queue == q && old_vpos == v))
      fail(
          $sformatf(
          "vpos %0d of queue %0d overwrites unread vpos %0d of queue %0d", v, q, old_vpos, old_queue
          ));
    cell_queue[b][r] = q;
    cell_vpos[b][r]  = v;
  endfunction

  // a pool segment returns to the free set
  function automatic void free_segment(int q, int seg);
    if (owner_m[seg] != q) fail($sformatf("segment %0d released by queue %0d", seg, q));
    owner_m[seg] = -1;
    link_m[seg]  = '0;
    held_m[q]--;
  endfunction

  function automatic void model_update();
    int room[NumQueues];
    int advance[NumQueues];
    bit sched_ok[N];
    int sched_base[N];
    bit requested[N];
    int decided_dest[N];
    int decided_words[N];
    int requests[NumQueues];
    be_item_t item;
    bit be_ok;
    rsv_status_e be_status;
    logic [N-1:0] idle_return;

    bit ring_free_now;
    portmap_t mc_accepted;
    portmap_t mc_dropped;

    idle_return = exp_idle_return;

    // ring size decision, in the first cycle of the request with an empty pipeline
    if (size_req_m && !be_pipe_m[0].valid && !be_pipe_m[1].valid) begin
      bit ok = 1;
      if (size_req_value_m != ring_size_m) begin
        if (desc_count_m != 0) ok = 0;
        for (int s = 0; s < S; s++) begin
          if (seg_claimed(size_req_value_m, s) && !seg_claimed(ring_size_m, s) && owner_m[s] >= 0)
            ok = 0;
        end
      end
      if (!(ring_size_rsp.done && ring_size_rsp.error == !ok))
        fail($sformatf(
             "ring size response %b%b, model ok %b", ring_size_rsp.done, ring_size_rsp.error, ok));
      size_result_m = ok ? 1 : 2;
      if (ok) begin
        ring_size_m = size_req_value_m;
        n_size_ok++;
      end else begin
        n_size_error++;
      end
      size_req_m = 0;
    end else if (ring_size_rsp.done) begin
      fail("ring size response without a decision");
    end

    // the oldest descriptor with an empty bitmap is freed in this cycle, after the decision
    ring_free_now = desc_count_m > 0 && desc_bits_m[desc_head_m] == '0;

    // Scheduled reservations of the cycle before, ascending port, with the release positions
    // and the free contexts of that cycle and the reservation positions of this one.
    for (int q = 0; q < NumQueues; q++) begin
      room[q] = SegWords - distance(stage_release_m[q], ptr_m[q]);
      advance[q] = 0;
      requests[q] = 0;
    end
    for (int p = 0; p < N; p++) begin
      sched_ok[p] = 0;
      requested[p] = stage_valid_m[p];
      decided_dest[p] = stage_dest_m[p];
      decided_words[p] = stage_words_m[p];
      if (stage_valid_m[p]) begin
        int q = N + stage_dest_m[p];
        requests[q]++;
        if (!stage_free_m[p]) begin
          n_sched_busy++;
        end else begin
          // a refused frame takes no room from the frames after it
          if (advance[q] + stage_words_m[p] <= room[q]) begin
            sched_ok[p]   = 1;
            sched_base[p] = wrap(ptr_m[q] + advance[q]);
            advance[q] += stage_words_m[p];
          end else begin
            n_sched_full++;
          end
        end
      end
    end
    for (int q = 0; q < NumQueues; q++) if (requests[q] > 1) n_same_cycle++;

    // requests of this cycle, decided in the next
    for (int p = 0; p < N; p++) begin
      stage_valid_m[p] = sched_req[p].valid;
      stage_free_m[p]  = !(ctx_m[N+p].active && !ctx_m[N+p].done);
      stage_dest_m[p]  = int'(sched_req[p].dest);
      stage_words_m[p] = int'(sched_req[p].words);
    end
    for (int q = 0; q < NumQueues; q++) stage_release_m[q] = release_m[q];

    // a record retired by the egress in this cycle no longer counts
    for (int q = 0; q < N; q++) begin
      if (evt_m[q].retire) begin
        if (record_m[q].size() == 0) fail($sformatf("retire of queue %0d without a record", q));
        void'(record_m[q].pop_front());
        n_retire++;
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
        int b = live_bank[p];
        int r = live_row[p];
        if (q == RingQ) begin
          n_ring_writes++;
          if (ring_distance(ring_rel_m, v) >= ring_distance(ring_rel_m, ring_rsv_m))
            fail($sformatf("ring write at %0d outside release..rsv_ptr", v));
          if (ring_distance(ctx_m[c].base, v) >= ctx_m[c].words)
            fail($sformatf("context %0d writes past its ring frame", c));
        end else begin
          if (b >= NumFixedBanks) n_pool_writes++;
          if (distance(release_m[q], v) >= distance(release_m[q], ptr_m[q]))
            fail($sformatf("write at vpos %0d of queue %0d outside release..rsv_ptr", v, q));
        end
        store_cell(b, r, q, v);
        if (q == RingQ) begin
          ctx_m[c].next = ring_wrap(v + 1);
          if (wr_req[p].last) begin
            ctx_m[c].active = 0;
            desc_written_m[ctx_m[c].desc] = 1;
          end
        end else if (wr_req[p].rewrite) begin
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

    // reference writes
    for (int d = 0; d < N; d++) begin
      if (exp_ref_gnt[d]) begin
        if (ref_bank_m[d] >= NumFixedBanks) n_pool_writes++;
        store_cell(ref_bank_m[d], ref_row_m[d], d, ref_vpos_m[d]);
        retired_m[ref_serial_m[d]] = 1;
        ref_pending_m[d] = 0;
      end
    end

    // new contexts, scheduled first in ascending port, then best effort
    for (int p = 0; p < N; p++) begin
      sched_rsp_m[p] = '0;
      if (requested[p]) begin
        sched_rsp_m[p].valid = 1'b1;
        sched_rsp_m[p].ok = sched_ok[p];
      end
      if (sched_ok[p]) begin
        int q = N + decided_dest[p];
        int words = decided_words[p];
        part_m_t fixed = '{pool: 0, seg: 0, start: sched_base[p] % SegWords};
        create_context(N + p, q, sched_base[p], words, fixed, words, fixed, 0, -1);
      end
    end
    for (int q = 0; q < NumQueues; q++) ptr_m[q] = wrap(ptr_m[q] + advance[q]);

    // best-effort decision, two cycles after the request was taken
    item = be_pipe_m[1];
    be_ok = 0;
    be_status = RsvOk;
    mc_accepted = '0;
    mc_dropped = '0;
    if (item.valid) begin
      if ($countones(item.dest) != 1) begin
        if (ctx_m[item.port].active) fail("best-effort reservation while the context is busy");
        mc_decide(item, be_status, mc_accepted, mc_dropped);
      end else begin
        int q = one_dest(item.dest);
        if (ctx_m[item.port].active) fail("best-effort reservation while the context is busy");
        if (be_pipe_m[0].valid && be_pipe_m[0].dest == item.dest) n_back_to_back++;
        be_place(q, item.words, item.port, be_ok, be_status);
      end
    end
    be_rsp_m = '0;
    if (item.valid) begin
      be_rsp_m[item.port].valid = 1'b1;
      be_rsp_m[item.port].status = be_status;
      be_rsp_m[item.port].accepted = be_ok ? item.dest : mc_accepted;
    end
    mc_drop_m = mc_dropped;
    if (!item.valid || $countones(item.dest) == 1)
      expect_that(!ring_alloc.valid && ref_return == '0, "ring allocation without a multicast");

    // ring release of the oldest free descriptor, then the bit clears of this cycle
    if (ring_free_now) begin
      ring_rel_m  = ring_wrap(ring_rel_m + desc_words_m[desc_head_m]);
      desc_head_m = (desc_head_m + 1) % NumDescs;
      desc_count_m--;
    end
    for (int q = 0; q < N; q++) begin
      if (clear_m[q].valid) begin
        if (!desc_bits_m[clear_m[q].desc][q]) fail($sformatf("clear of a clear bit by %0d", q));
        desc_bits_m[clear_m[q].desc][q] = 1'b0;
      end
    end

    // segments released by the egress and by idle returns, free from the next cycle
    for (int q = 0; q < N; q++) begin
      if (evt_m[q].seg_free) begin
        free_segment(q, int'(evt_m[q].seg));
        n_seg_free++;
      end
      if (idle_return[q]) begin
        if (record_m[q].size() != 1) fail($sformatf("idle return of queue %0d", q));
        free_segment(q, queue_m[q].seg);
        void'(record_m[q].pop_front());
        if (wait_seg_m[q] == queue_m[q].seg) wait_seg_m[q] = -1;
        queue_m[q].in_pool = 0;
        queue_m[q].offset  = 0;
        n_idle_return++;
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

    // egress: whole frames whose writer has retired, and the segment events that follow
    evt_m   = '0;
    clear_m = '0;
    for (int q = 0; q < NumQueues; q++) begin
      bit may_release = egress_credit[q] > 0 || (!egress_stall[q] && $urandom_range(
          99
      ) < egress_rate[q]);
      if (q < N && wait_seg_m[q] >= 0) begin
        if (link_m[wait_seg_m[q]].set) begin
          evt_m[q].seg_free = 1'b1;
          evt_m[q].seg = seg_t'(wait_seg_m[q]);
          evt_m[q].retire = link_m[wait_seg_m[q]].ret;
          wait_seg_m[q] = -1;
        end
      end else if (egress_m[q].size() > 0 && may_release) begin
        frame_m_t frame = egress_m[q][0];
        if (retired_m.exists(frame.serial) && (!frame.mcref || desc_written_m[frame.desc])) begin
          release_m[q] = wrap(frame.base + frame.words);
          retired_m.delete(frame.serial);
          void'(egress_m[q].pop_front());
          if (frame.mcref) begin
            clear_m[q].valid = 1'b1;
            clear_m[q].desc  = desc_t'(frame.desc);
          end
          if (egress_credit[q] > 0) egress_credit[q]--;
          if (q < N) begin
            fixed_rel_m[q] = fix_wrap(fixed_rel_m[q] + frame.fixed_words);
            if (frame.seg_end >= 0) begin
              if (link_m[frame.seg_end].set) begin
                evt_m[q].seg_free = 1'b1;
                evt_m[q].seg = seg_t'(frame.seg_end);
                evt_m[q].retire = link_m[frame.seg_end].ret;
              end else begin
                wait_seg_m[q] = frame.seg_end;
              end
            end
          end
        end
      end
      if (q < N) begin
        evt_m[q].fixed_release = fix_count_t'(fixed_rel_m[q]);
        idle_m[q] = egress_m[q].size() == 0 && !idle_block[q];
      end
    end
  endfunction

  // driver state after the cycle
  function automatic void update_drivers();
    for (int p = 0; p < N; p++) begin
      bit sched_granted = exp_gnt[p] && wr_req[p].cls == ClassScheduled;
      bit be_granted = exp_gnt[p] && wr_req[p].cls == ClassBestEffort;

      // the response to a request from a busy context comes two cycles after it
      if (s_extra_wait[p] == 1) begin
        expect_that(obs_sched_rsp[p].valid && !obs_sched_rsp[p].ok,
                    "request from a busy scheduled context accepted");
      end
      if (s_extra_wait[p] > 0) s_extra_wait[p]--;
      if (s_extra[p]) begin
        s_extra[p] = 0;
        s_extra_wait[p] = 2;
      end

      case (s_phase[p])
        Request: s_phase[p] = Decide;
        Decide: begin
          expect_that(!obs_sched_rsp[p].valid, "scheduled response a cycle early");
          s_phase[p] = WaitResponse;
        end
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
          b_status[p]   = obs_be_rsp[p].status;
          accepted_m[p] = obs_be_rsp[p].accepted;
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
          if ($urandom_range(9) == 0) begin
            for (int k = 0; k < 3; k++) b_dest[p][$urandom_range(N-1)] = 1'b1;
          end
          if ($urandom_range(99) == 0) b_dest[p] = '1;
          b_words[p] = $urandom_range(4) == 0 ? $urandom_range(382, 17) : $urandom_range(40, 17);
        end
        if (!(wr_req[p].valid && !exp_gnt[p] && wr_req[p].cls == ClassBestEffort))
          b_hold[p] = $urandom_range(9) == 0;
      end
    end
  endfunction

  // one process runs the model every cycle, so the tests only wait for it
  event stepped;
  bit   running;

  initial begin : engine
    wait (running);
    forever begin
      #1;
      drive_inputs();
      #1;
      model_outputs();
      compare();
      model_update();
      update_drivers();
      @(posedge clk);
      #1;
      cycle++;
      ->stepped;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  function automatic bit all_idle();
    for (int p = 0; p < N; p++) begin
      if (s_phase[p] != Idle || b_phase[p] != Idle || s_extra[p] || s_extra_wait[p]) return 0;
    end
    for (int c = 0; c < NumContexts; c++) if (ctx_m[c].active) return 0;
    for (int q = 0; q < N; q++) if (ref_pending_m[q]) return 0;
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

  function automatic void set_pool(bit enable, int threshold);
    cfg_m.enable = enable;
    cfg_m.threshold = threshold_t'(threshold);
  endfunction

  // one best-effort frame, reserved and written
  task automatic be_wait(int p);
    int guard = 0;
    while (b_phase[p] != Idle) begin
      step();
      guard++;
      expect_that(guard < 1000, "best-effort frame stuck");
    end
  endtask

  task automatic be_put(int p, int queue, int words);
    be_frame(p, portmap_t'(1) << queue, words);
    be_wait(p);
  endtask

  task automatic be_expect(int p, int queue, int words, place_e kind, string what);
    be_put(p, queue, words);
    expect_that(place_m[p] == kind, $sformatf("%s: placed as %s", what, place_m[p].name()));
  endtask

  task automatic be_refused(int p, int queue, int words, rsv_status_e status, string what);
    be_put(p, queue, words);
    expect_that(place_m[p] == PlaceNone && b_status[p] == status, $sformatf(
                "%s: %s, placed as %s", what, b_status[p].name(), place_m[p].name()));
  endtask

  // let the egress release exactly count frames of a stalled queue
  task automatic release_frames(int queue, int count);
    int guard = 0;
    egress_credit[queue] += count;
    while (egress_credit[queue] > 0) begin
      step();
      guard++;
      expect_that(guard < 2000, "egress release stuck");
    end
  endtask

  // release everything of the queue and wait for the idle return
  task automatic drain(int queue);
    int guard = 0;
    egress_stall[queue] = 0;
    egress_rate[queue]  = 100;
    while (egress_m[queue].size() > 0 || (queue < N && queue_m[queue].in_pool)) begin
      step();
      guard++;
      expect_that(guard < 4000, $sformatf("queue %0d did not drain", queue));
    end
    steps(4);
    egress_rate[queue] = 50;
  endtask

  function automatic int fixed_free(int queue);
    return SegWords - fix_wrap(queue_m[queue].fix_count - fixed_rel_m[queue]);
  endfunction

  function automatic void fill_request(int p, int queue, int words);
    be_frame(p, portmap_t'(1) << queue, words);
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
    int row;
    be_frame(3, portmap_t'(1) << queue, 5);
    b_hold[3] = 1;
    while (!ctx_m[3].active) begin
      step();
      guard = wait_guard(guard);
    end
    place_word(3, ctx_m[3].next, bank, row);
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
    steps(3);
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

    // scheduled: the third overflows by one word, and the fourth fits in what is left
    room = SegWords - distance(release_m[queue], ptr_m[queue]);
    expect_that(room >= 602, "room, queue too full for the test");
    sched_frame(0, dest, 300, 2);
    sched_frame(1, dest, 300, 2);
    sched_frame(2, dest, room - 600 + 1, 2);
    sched_frame(3, dest, 2, 1);
    steps(3);
    expect_that(obs_sched_rsp[0].ok && obs_sched_rsp[1].ok, "room, first two accepted");
    expect_that(!obs_sched_rsp[2].ok, "room, third refused");
    expect_that(obs_sched_rsp[3].ok, "room, fourth accepted after the refusal");
    settle();
    room = SegWords - distance(release_m[queue], ptr_m[queue]);
    sched_frame(5, dest, room, 1);
    steps(3);
    expect_that(obs_sched_rsp[5].ok, "room, exact fit");
    settle();
    sched_frame(6, dest, 2, 1);
    steps(3);
    expect_that(!obs_sched_rsp[6].ok, "room, full queue");
    settle();

    // best effort, fixed segment only
    cfg_m.enable = 1'b0;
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
    cfg_m.enable = 1'b1;

    egress_stall[queue] = 0;
    egress_stall[dest] = 0;
    steps(400);
  endtask

  // the header write of every accepted port lands on the base expected for it
  task automatic expect_headers(int queue[N], logic [N-1:0] accepted, int base[N], string what);
    logic [N-1:0] seen = '0;
    int guard = 0;
    while (seen != accepted) begin
      step();
      for (int p = 0; p < N; p++) begin
        if (accepted[p] && !seen[p] && obs_gnt[p]) begin
          seen[p] = 1'b1;
          expect_that(obs_cmd[p].bank == bank_t'(bank_of(queue[p], base[p])) &&
                      obs_cmd[p].row == row_t'(row_of(base[p])),
                      $sformatf("%s, header of port %0d at bank %0d row %0d, expected base %0d",
                                what, p, obs_cmd[p].bank, obs_cmd[p].row, base[p]));
        end
      end
      guard++;
      expect_that(guard < 200, $sformatf("%s, header writes missing", what));
    end
  endtask

  // a refused frame takes no room from a later frame of its cycle
  task automatic test_fit_after_drop();
    int dest = 5;
    int queue = N + dest;
    int lengths[4] = '{78, 163, 81, 17};
    int start;
    int base[N];
    int queues[N];
    logic [N-1:0] accepted;
    queues = '{default: queue};
    egress_stall[queue] = 1;
    expect_that(distance(release_m[queue], ptr_m[queue]) == 0, "fit after drop, queue not empty");
    for (int k = 0; k < 2; k++) begin
      sched_frame(4, dest, 382, 1);
      settle();
    end
    expect_that(distance(release_m[queue], ptr_m[queue]) == 764, "fit after drop, 764 reserved");
    start = ptr_m[queue];

    // 260 words of room: 78 and 163 fit, 81 does not fit in 19, 17 does
    for (int p = 0; p < 4; p++) begin
      sched_frame(p, dest, lengths[p], 1);
      s_hold[p] = 1;
    end
    steps(3);
    expect_that(obs_sched_rsp[0].ok && obs_sched_rsp[1].ok, "fit after drop, ports 0 and 1");
    expect_that(obs_sched_rsp[2].valid && !obs_sched_rsp[2].ok, "fit after drop, port 2 refused");
    expect_that(obs_sched_rsp[3].ok, "fit after drop, port 3 accepted");
    expect_that(rsv_ptr[queue] == vpos_t'(wrap(start + 258)), "fit after drop, pointer");
    base = '{default: 0};
    base[0] = start;
    base[1] = wrap(start + 78);
    base[3] = wrap(start + 241);
    accepted = '0;
    accepted[0] = 1'b1;
    accepted[1] = 1'b1;
    accepted[3] = 1'b1;
    for (int p = 0; p < 4; p++) s_hold[p] = 0;
    expect_headers(queues, accepted, base, "fit after drop");
    settle();
    drain(queue);
    egress_stall[queue] = 0;
  endtask

  // random scheduled requests of one cycle to two queues, against a greedy fit in port order
  task automatic test_sched_greedy();
    int fit_after_drop = 0;
    int refused = 0;
    int both = 0;
    for (int round = 0; round < GreedyRounds; round++) begin
      int dest[2];
      int left[2];
      int next[2];
      int base[2][N];
      int base_all[N];
      int queue[N];
      logic [N-1:0] accepted[2];
      logic [N-1:0] requested;
      logic [1:0] dropped;
      logic [1:0] asked;
      int fills;

      dest[0] = $urandom_range(N - 1);
      dest[1] = (dest[0] + $urandom_range(N - 1, 1)) % N;
      for (int k = 0; k < 2; k++) egress_stall[N+dest[k]] = 1;

      // fill the first queue to a random depth
      fills = $urandom_range(3);
      for (int k = 0; k < fills; k++) begin
        sched_frame(N - 1, dest[0], $urandom_range(382, 100), 1);
        settle();
      end

      for (int k = 0; k < 2; k++) begin
        int queue = N + dest[k];
        left[k] = SegWords - distance(release_m[queue], ptr_m[queue]);
        next[k] = ptr_m[queue];
        accepted[k] = '0;
        base[k] = '{default: 0};
      end
      dropped = '0;
      asked = '0;
      requested = '0;
      for (int p = 0; p < N; p++) begin
        if ($urandom_range(9) < 7) begin
          int k = $urandom_range(3) == 0 ? 1 : 0;
          int words = $urandom_range(1) == 0 ? $urandom_range(382, 2) : $urandom_range(60, 2);
          sched_frame(p, dest[k], words, 1);
          s_hold[p] = 1;
          requested[p] = 1'b1;
          asked[k] = 1'b1;
          if (words <= left[k]) begin
            accepted[k][p] = 1'b1;
            base[k][p] = next[k];
            next[k] = wrap(next[k] + words);
            left[k] -= words;
            if (dropped[k]) fit_after_drop++;
          end else begin
            dropped[k] = 1'b1;
            refused++;
          end
        end
      end
      if (asked == 2'b11) both++;
      steps(3);

      for (int p = 0; p < N; p++) begin
        expect_that(obs_sched_rsp[p].valid == requested[p] &&
                    obs_sched_rsp[p].ok == (accepted[0][p] || accepted[1][p]), $sformatf(
                    "greedy round %0d, port %0d response %b%b, expected %b%b", round, p,
                    obs_sched_rsp[p].valid, obs_sched_rsp[p].ok, requested[p],
                    accepted[0][p] || accepted[1][p]));
      end
      for (int k = 0; k < 2; k++) begin
        expect_that(rsv_ptr[N+dest[k]] == vpos_t'(next[k]), $sformatf(
                    "greedy round %0d, pointer of queue %0d", round, N + dest[k]));
      end
      for (int p = 0; p < N; p++) begin
        queue[p] = accepted[1][p] ? N + dest[1] : N + dest[0];
        base_all[p] = accepted[1][p] ? base[1][p] : base[0][p];
        s_hold[p] = 0;
      end
      expect_headers(queue, accepted[0] | accepted[1], base_all, $sformatf(
                     "greedy round %0d", round));
      settle();
      for (int k = 0; k < 2; k++) begin
        drain(N + dest[k]);
        egress_stall[N+dest[k]] = 0;
      end
    end
    $display("greedy: refused %0d accepted after a refusal %0d rounds with two queues %0d",
             refused, fit_after_drop, both);
    expect_that(fit_after_drop > 50 && refused > 100 && both > 50, "coverage, greedy");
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
    steps(3);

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
    steps(3);
    expect_that(!obs_sched_rsp[2].ok, "late rewrite, reservation over the open header");
    settle_port(2);
    sched_frame(2, dest, room, 1);
    steps(3);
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

  // above the threshold a frame leaves the fixed segment although it fits
  task automatic test_threshold_detour();
    int queue = 7;
    int writes;
    int returns = n_idle_return;
    set_pool(1, ThresholdReset);
    egress_stall[queue] = 1;
    be_expect(0, queue, 382, PlaceFixed, "threshold, first");
    be_expect(0, queue, 382, PlaceFixed, "threshold, second");
    writes = n_pool_writes;
    be_expect(0, queue, 100, PlaceDetour, "threshold, third above 717");
    expect_that(n_pool_writes - writes == 100, "threshold, writes in the pool segment");
    expect_that(
        record_m[queue].size() == 1 && record_m[queue][0].leave == ctx_m[0].base &&
                record_m[queue][0].ret_count == 764,
        "threshold, detour record");
    be_expect(0, queue, 50, PlaceSegment, "threshold, next in the segment");
    drain(queue);
    expect_that(n_idle_return == returns + 1 && held_m[queue] == 0 && record_m[queue].size() == 0,
                "threshold, idle return");
    be_expect(0, queue, 20, PlaceFixed, "threshold, back at the return count");
    drain(queue);
  endtask

  // a frame that does not fit the fixed free words detours, then crosses segment ends
  task automatic test_fit_detour();
    int queue = 8;
    int p = 1;
    set_pool(1, 1023);
    egress_stall[queue] = 1;
    be_expect(p, queue, 382, PlaceFixed, "fit, fixed 1");
    be_expect(p, queue, 382, PlaceFixed, "fit, fixed 2");
    be_expect(p, queue, 236, PlaceFixed, "fit, fixed 3");
    be_expect(p, queue, 40, PlaceDetour, "fit, 40 words over 24 free");
    be_expect(p, queue, 382, PlaceSegment, "fit, segment 1");
    be_expect(p, queue, 300, PlaceContinue, "fit, across the end into a new segment");
    expect_that(ctx_m[p].split == PoolWords - 422, "fit, split of the crossing frame");
    release_frames(queue, 3);
    expect_that(fixed_free(queue) == SegWords, "fit, fixed words released");
    be_expect(p, queue, 250, PlaceSegment, "fit, segment 2");
    be_expect(p, queue, 300, PlaceReturn, "fit, across the end into the return point");
    expect_that(ctx_m[p].split == PoolWords - 460 && ctx_m[p].second.start == 1000,
                "fit, return placement");
    expect_that(record_m[queue].size() == 1 && held_m[queue] == 2, "fit, record and segments");
    be_expect(p, queue, 100, PlaceFixed, "fit, fixed after the return");
    drain(queue);
    expect_that(held_m[queue] == 0 && record_m[queue].size() == 0, "fit, all released");
  endtask

  // a frame that ends exactly at a segment end leaves the continuation to the next frame
  task automatic test_exact_end();
    int queue = 9;
    int p = 2;
    int seg;
    int returns;
    set_pool(1, 1023);
    egress_stall[queue] = 1;
    be_expect(p, queue, 382, PlaceFixed, "exact, fixed 1");
    be_expect(p, queue, 382, PlaceFixed, "exact, fixed 2");
    be_expect(p, queue, 236, PlaceFixed, "exact, fixed 3");
    be_expect(p, queue, 40, PlaceDetour, "exact, detour");
    seg = queue_m[queue].seg;
    be_expect(p, queue, 382, PlaceSegment, "exact, segment 1");
    be_expect(p, queue, PoolWords - 422, PlaceSegment, "exact, to the segment end");
    expect_that(queue_m[queue].offset == PoolWords && !pool_link[seg].set, "exact, open link");
    steps(3);
    expect_that(!pool_link[seg].set, "exact, link stays open");
    be_expect(p, queue, 50, PlaceContinue, "exact, next frame decides the continuation");
    expect_that(ctx_m[p].split == 0 && pool_link[seg].set && !pool_link[seg].ret,
                "exact, continuation set");

    // the open end of a drained queue goes with the idle return
    be_expect(p, queue, 382, PlaceSegment, "exact, second segment 1");
    be_expect(p, queue, PoolWords - 432, PlaceSegment, "exact, second segment end");
    expect_that(queue_m[queue].offset == PoolWords, "exact, second segment full");
    returns = n_idle_return;
    drain(queue);
    expect_that(n_idle_return == returns + 1 && held_m[queue] == 0, "exact, idle return");
  endtask

  // every detour record in use, and the next detour refused as be_full
  task automatic test_all_records();
    int queue = 10;
    int p = 3;
    int step;
    int last_free;
    set_pool(1, 1023);
    egress_stall[queue] = 1;
    be_expect(p, queue, 382, PlaceFixed, "records, fixed 1");
    be_expect(p, queue, 382, PlaceFixed, "records, fixed 2");
    be_expect(p, queue, 236, PlaceFixed, "records, fixed 3");
    be_expect(p, queue, 40, PlaceDetour, "records, first detour");
    release_frames(queue, 3);
    be_expect(p, queue, 382, PlaceSegment, "records, segment 1");
    be_expect(p, queue, 300, PlaceReturn, "records, first return");
    expect_that(fixed_free(queue) == SegWords - 300 + PoolWords - 422, "records, first return words");
    be_expect(p, queue, 382, PlaceFixed, "records, fixed 4");
    be_expect(p, queue, 252, PlaceFixed, "records, fixed 5");
    be_expect(p, queue, 300, PlaceDetour, "records, second detour");
    expect_that(record_m[queue].size() == 2, "records, two in use");
    be_expect(p, queue, PoolWords - 340, PlaceSegment, "records, second segment 1");
    be_expect(p, queue, 80, PlaceReturn, "records, second return");
    expect_that(fixed_free(queue) == 140, "records, fixed free words");

    // each later detour returns with step words to the fixed segment, so that the 140 free
    // words last until the last record
    step = 120 / (MaxDetours - 2);
    for (int r = 3; r <= MaxDetours; r++) begin
      be_expect(p, queue, 300, PlaceDetour, $sformatf("records, detour %0d", r));
      be_expect(p, queue, PoolWords - 300 - step, PlaceSegment,
                $sformatf("records, segment of detour %0d", r));
      be_expect(p, queue, 2 * step, PlaceReturn, $sformatf("records, return %0d", r));
    end
    last_free = 140 - step * (MaxDetours - 2);
    expect_that(record_m[queue].size() == MaxDetours && held_m[queue] == MaxDetours,
                "records, every record in use");
    expect_that(fixed_free(queue) == last_free, "records, fixed free words at the last record");
    be_refused(p, queue, 382, RsvQueueFull, "records, no detour past the last record");
    be_expect(p, queue, last_free, PlaceFixed, "records, the rest of the fixed segment");
    drain(queue);
    expect_that(held_m[queue] == 0 && record_m[queue].size() == 0, "records, all released");
  endtask

  // every segment taken: pool_full while the pool is on, be_full while it is off
  task automatic test_pool_full();
    int probe = 15;
    int guard = 0;
    set_ring_size(RingHalf, 1, "pool full, half ring");
    set_pool(1, 1023);
    egress_stall[probe] = 1;
    be_expect(4, probe, 382, PlaceFixed, "pool full, probe fixed 1");
    be_expect(4, probe, 382, PlaceFixed, "pool full, probe fixed 2");
    be_expect(4, probe, 236, PlaceFixed, "pool full, probe fixed 3");

    // with threshold 0 every frame after the first wants the pool, and queues whose egress is
    // disabled take every segment outside the ring but none of the ring's
    set_pool(1, 0);
    for (int k = 0; k < 4; k++) begin
      egress_stall[11+k] = 1;
      egress_en_m[11+k]  = 1'b0;
    end
    for (int round = 0; round < 2 || !seg_claimed(ring_size_m, lowest_free()); round++) begin
      for (int k = 0; k < 4; k++) fill_request(5 + k, 11 + k, 382);
      settle();
      guard++;
      expect_that(guard < 60, "pool full, pool did not fill");
    end
    for (int k = 0; k < 4; k++) fill_request(5 + k, 11 + k, 382);
    settle();
    expect_that(
        pool_status.in_use == seg_count_t'(S - N / 2 / PoolSegBanks) && pool_free_valid &&
                    !ring_lent() && !ring_status.lent,
        "pool full, no lent segment for a disabled egress");
    lend_sweep();

    // enabled, they take the ring's segments too
    egress_en_m = '1;
    while (free_count() > 0) begin
      for (int k = 0; k < 4; k++) fill_request(5 + k, 11 + k, 382);
      settle();
      guard++;
      expect_that(guard < 90, "pool full, pool did not fill");
    end
    expect_that(
        pool_status.in_use == seg_count_t'(S) && !pool_free_valid && ring_lent() &&
                    ring_status.lent,
        "pool full, the empty ring lends its segments");
    mc_expect(9, dests(0, 1), 20, RsvRingDrop, '0, "pool full, no ring room while lent");
    expect_that(lend_stop_m, "pool full, lending stopped");
    set_ring_size(RingFull, 0, "pool full, a full ring claims held segments");
    set_ring_size(RingHalf, 1, "pool full, the size in force");
    be_refused(4, probe, 40, RsvPoolFull, "pool full, detour without a free segment");
    set_pool(0, 0);
    be_refused(4, probe, 40, RsvQueueFull, "pool full, pool off");
    set_pool(1, 1023);
    be_expect(4, probe, 24, PlaceFixed, "pool full, exact fixed fit");
    be_refused(4, probe, 1, RsvPoolFull, "pool full, fixed segment full and above 1023");
    set_pool(1, 0);
    for (int k = 0; k < 4; k++) drain(11 + k);
    drain(probe);
    expect_that(free_count() == S - N / 2 / PoolSegBanks && pool_free_valid && !ring_status.lent,
                "pool full, no lending after the refusal");
    set_ring_size(RingFull, 1, "pool full, full ring again");

    // a ring that holds a frame lends nothing
    egress_stall[0] = 1;
    mc_expect(9, dests(0, 1), 20, RsvOk, dests(0, 1), "pool full, ring frame stored");
    expect_that(free_count() == S - N / PoolSegBanks && lowest_free() == 0,
                "pool full, a full ring claims N banks");
    egress_stall[0] = 0;
    drain(0);
    drain(1);
    wait_ring_empty();
    expect_that(free_count() == S, "pool full, ring empty again");
  endtask

  // A unicast frame that takes a claimed segment and a broadcast, requested 0 to 3 cycles apart, so
  // that the two decisions fall in adjacent cycles in either order. Every segment outside the
  // ring is held, and the cycle model checks both outcomes.
  task automatic lend_sweep();
    int queue = 10;
    int grant_first = 0;
    int ring_first = 0;
    egress_stall[queue] = 1;
    for (int gap = 0; gap < 4; gap++) begin
      be_expect(5, queue, 382, PlaceFixed, "lend sweep, fixed");
      be_frame(5, portmap_t'(1) << queue, 382);
      steps(gap);
      be_frame(6, dests(0, 1), 20);
      be_wait(5);
      be_wait(6);
      if (place_m[5] == PlaceDetour) begin
        expect_that(b_status[6] == RsvRingDrop && lend_stop_m,
                    "lend sweep, refused after the grant");
        grant_first++;
      end else begin
        expect_that(b_status[6] == RsvOk && place_m[5] == PlaceFixed,
                    "lend sweep, no claimed segment while the ring holds a frame");
        ring_first++;
      end
      drain(queue);
      drain(0);
      drain(1);
      wait_ring_empty();
      if (lend_stop_m) begin
        mc_expect(6, dests(0, 1), 20, RsvOk, dests(0, 1), "lend sweep, ring frame after release");
        drain(0);
        drain(1);
        wait_ring_empty();
      end
      egress_stall[queue] = 1;
    end
    $display("lend sweep: grant first %0d, ring frame first %0d", grant_first, ring_first);
    expect_that(grant_first > 0, "lend sweep, a grant decided before the broadcast");
    egress_stall[queue] = 0;
  endtask

  // 412 unread words in the pool segment and 650 in the fixed segment
  task automatic test_fixed_room();
    int queue = 3;
    int p = 9;
    set_pool(1, 1023);
    egress_stall[queue] = 1;
    be_expect(p, queue, 382, PlaceFixed, "fixed room, fixed 1");
    be_expect(p, queue, 382, PlaceFixed, "fixed room, fixed 2");
    be_expect(p, queue, 236, PlaceFixed, "fixed room, fixed 3");
    be_expect(p, queue, 100, PlaceDetour, "fixed room, detour");
    be_expect(p, queue, 100, PlaceSegment, "fixed room, segment 1");
    be_expect(p, queue, PoolWords - 200, PlaceSegment, "fixed room, segment end");
    release_frames(queue, 3);
    be_expect(p, queue, 382, PlaceReturn, "fixed room, return with nothing in the segment");
    expect_that(ctx_m[p].split == 0, "fixed room, whole frame at the return point");
    be_expect(p, queue, 268, PlaceFixed, "fixed room, fixed 4");
    release_frames(queue, 2);
    expect_that(distance(release_m[queue], ptr_m[queue]) == PoolWords - 200 + 650 &&
                fixed_free(queue) == 374, "fixed room, segment end and 650 unread words");
    set_pool(0, ThresholdReset);
    be_refused(p, queue, 382, RsvQueueFull, "fixed room, 382 words over 374 free");
    set_pool(1, ThresholdReset);
    be_expect(p, queue, 382, PlaceDetour, "fixed room, second detour instead");
    drain(queue);
  endtask

  // C4: the second of two back-to-back requests sees the first one's placement
  task automatic test_forward_queue();
    int queue = 13;
    set_pool(1, 1023);
    egress_stall[queue] = 1;
    be_expect(11, queue, 382, PlaceFixed, "C4, fixed 1");
    be_expect(11, queue, 382, PlaceFixed, "C4, fixed 2");
    be_expect(11, queue, 236, PlaceFixed, "C4, fixed 3");
    be_frame(11, portmap_t'(1) << queue, 40);
    step();
    be_frame(12, portmap_t'(1) << queue, 60);
    settle();
    expect_that(place_m[11] == PlaceDetour && place_m[12] == PlaceSegment, "C4, placements");
    expect_that(
        ctx_m[12].first.pool && ctx_m[12].first.start == 40 &&
                ctx_m[12].first.seg == ctx_m[11].first.seg,
        "C4, second frame after the first");
    drain(queue);
  endtask

  // C5: two grants in consecutive cycles take different segments
  task automatic test_live_shared();
    set_pool(1, 1023);
    for (int q = 14; q <= 15; q++) begin
      egress_stall[q] = 1;
      be_expect(13, q, 382, PlaceFixed, "C5, fixed 1");
      be_expect(13, q, 382, PlaceFixed, "C5, fixed 2");
      be_expect(13, q, 236, PlaceFixed, "C5, fixed 3");
    end
    be_frame(13, portmap_t'(1) << 14, 40);
    step();
    be_frame(14, portmap_t'(1) << 15, 40);
    settle();
    expect_that(place_m[13] == PlaceDetour && place_m[14] == PlaceDetour, "C5, both detour");
    expect_that(record_m[14][0].first != record_m[15][0].first, "C5, distinct segments");
    drain(14);
    drain(15);
  endtask

  // C6: a release in the decision cycle brings the queue below its threshold
  task automatic test_live_release();
    int queue = 6;
    int p = 15;
    int guard = 0;
    drain(queue);
    set_pool(1, ThresholdReset);
    egress_stall[queue] = 1;
    be_expect(p, queue, 382, PlaceFixed, "C6, fixed 1");
    be_expect(p, queue, 382, PlaceFixed, "C6, fixed 2");
    be_frame(p, portmap_t'(1) << queue, 20);
    while (!be_pipe_m[0].valid) begin
      step();
      guard = wait_guard(guard);
    end
    egress_credit[queue] = 1;
    step();
    expect_that(distance(release_m[queue], ptr_m[queue]) == 382, "C6, release at the decision");
    be_wait(p);
    expect_that(place_m[p] == PlaceFixed, "C6, frame stays in the fixed segment");
    be_expect(p, queue, 400 - 65, PlaceFixed, "C6, below the threshold");
    be_expect(p, queue, 20, PlaceDetour, "C6, above the threshold");
    drain(queue);
  endtask

  // C7: the idle return waits for a request of its queue in the pipeline
  task automatic test_idle_interlock();
    int queue = 4;
    int p = 10;
    int guard = 0;
    int returns;
    set_pool(1, 0);
    egress_stall[queue] = 1;
    be_expect(p, queue, 20, PlaceFixed, "C7, fixed");
    be_expect(p, queue, 20, PlaceDetour, "C7, detour");
    idle_block[queue] = 1;
    release_frames(queue, 2);
    steps(3);
    expect_that(queue_m[queue].in_pool && release_m[queue] == ptr_m[queue], "C7, drained");

    // idle seen while the request is in stage 1 and stage 2
    returns = n_idle_return;
    be_frame(p, portmap_t'(1) << queue, 20);
    while (!be_pipe_m[0].valid) begin
      step();
      guard = wait_guard(guard);
    end
    idle_block[queue] = 0;
    be_wait(p);
    expect_that(place_m[p] == PlaceSegment && n_idle_return == returns, "C7, held off");
    release_frames(queue, 1);
    steps(3);
    expect_that(n_idle_return == returns + 1 && !queue_m[queue].in_pool, "C7, returned after");

    // a request taken in the cycle of the return finds the fixed segment
    be_expect(p, queue, 20, PlaceFixed, "C7, fixed again");
    be_expect(p, queue, 20, PlaceDetour, "C7, detour again");
    idle_block[queue] = 1;
    release_frames(queue, 2);
    steps(3);
    idle_block[queue] = 0;
    step();
    returns = n_idle_return;
    be_frame(p, portmap_t'(1) << queue, 20);
    step();
    expect_that(obs_idle_return[queue] && n_idle_return == returns + 1, "C7, return at the take");
    be_wait(p);
    expect_that(place_m[p] == PlaceFixed, "C7, placed after the return");
    drain(queue);
  endtask

  // ring size change through the pool's request, decided with the pipeline empty
  task automatic set_ring_size(ring_size_e size, bit expect_ok, string what);
    int guard = 0;
    size_req_m = 1;
    size_req_value_m = size;
    size_result_m = 0;
    while (size_req_m) begin
      step();
      guard = wait_guard(guard);
    end
    expect_that(size_result_m == (expect_ok ? 1 : 2), $sformatf(
                "%s: size result %0d", what, size_result_m));
  endtask

  task automatic mc_expect(int p, portmap_t dest, int words, rsv_status_e status,
                           portmap_t accepted, string what);
    be_frame(p, dest, words);
    be_wait(p);
    expect_that(b_status[p] == status && accepted_m[p] == accepted, $sformatf(
                "%s: %s accepted %b", what, b_status[p].name(), accepted_m[p]));
  endtask

  function automatic portmap_t dests(int a, int b, int c = -1);
    portmap_t map = '0;
    map[a] = 1'b1;
    map[b] = 1'b1;
    if (c >= 0) map[c] = 1'b1;
    return map;
  endfunction

  // multicast while the ring is off, and size changes with nothing in the ring
  task automatic test_ring_off();
    int drops = n_ring_drop;
    settle();
    set_ring_size(RingOff, 1, "ring off");
    mc_expect(9, dests(0, 1), 20, RsvRingDrop, '0, "ring off, multicast");
    expect_that(n_ring_drop == drops + 1, "ring off, counted");
    set_ring_size(RingOff, 1, "ring off, same size");
    set_ring_size(RingHalf, 1, "half ring");
    mc_expect(9, dests(0, 1), 20, RsvOk, dests(0, 1), "half ring, multicast");
    settle();
    set_ring_size(RingFull, 0, "full ring while a frame is in the ring");
    drain(0);
    drain(1);
    wait_ring_empty();
    set_ring_size(RingFull, 1, "full ring after the drain");
  endtask

  // a broadcast reaches every queue in reservation order with unicast frames around it
  task automatic test_multicast_refs();
    int refs = n_ref_fixed + n_ref_segment + n_ref_return;
    int frames = n_mc_ok;
    set_pool(1, ThresholdReset);
    be_put(6, 5, 30);
    mc_expect(4, dests(2, 5, 9), 30, RsvOk, dests(2, 5, 9), "refs, three destinations");
    be_put(6, 5, 20);
    mc_expect(7, '1, 64, RsvOk, '1, "refs, broadcast");
    expect_that(n_mc_ok == frames + 2 && n_ref_fixed + n_ref_segment + n_ref_return == refs + 3 + N,
                "refs, references placed");
    settle();
    for (int q = 0; q < N; q++) drain(q);
    wait_ring_empty();
  endtask

  // destinations dropped one by one, and the whole frame when none is left
  task automatic test_dest_drops();
    int queue = 12;
    int dropped = n_mc_dest_dropped;
    set_pool(0, ThresholdReset);
    egress_en_m[3] = 1'b0;
    mc_expect(0, dests(3, 4), 24, RsvOk, dests(4, 4), "drops, disabled destination");
    step();
    egress_en_m[4] = 1'b0;
    mc_expect(0, dests(3, 4), 24, RsvDestDrop, '0, "drops, every destination disabled");
    egress_en_m = '1;
    expect_that(n_mc_dest_dropped == dropped + 3, "drops, counted per destination");

    // a queue at the reference limit
    egress_stall[queue] = 1;
    be_expect(1, queue, 382, PlaceFixed, "drops, fill 1");
    be_expect(1, queue, 382, PlaceFixed, "drops, fill 2");
    be_expect(1, queue, SegWords - 764 - 1, PlaceFixed, "drops, fill 3");
    mc_expect(0, dests(queue, 4), 24, RsvOk, dests(queue, 4), "drops, one word below the limit");
    mc_expect(0, dests(queue, 4), 24, RsvOk, dests(4, 4), "drops, at the limit");
    settle();
    set_pool(1, ThresholdReset);
    drain(queue);
    drain(4);
  endtask

  // a pending reference refuses a multicast request for its queue until it is written
  task automatic test_retry();
    int queue = 10;
    int guard = 0;
    int retries;
    int bank;
    settle();
    bank = seg_bank(0, 0, queue, queue_m[queue].fix_count % SegWords);
    busy_force = '0;
    busy_force[bank] = 1'b1;
    mc_expect(2, dests(queue, 11), 10, RsvOk, dests(queue, 11), "retry, first reference");
    expect_that(ref_pending_m[queue], "retry, reference held by a read");
    retries = n_retry;
    be_frame(3, dests(queue, 13), 12);
    be_frame(5, portmap_t'(1) << queue, 8);
    while (n_retry < retries + 3) begin
      step();
      guard = wait_guard(guard);
    end
    expect_that(place_m[5] == PlaceFixed, "retry, unicast placed behind the reference");
    expect_that(b_phase[3] != Idle && ref_pending_m[queue], "retry, request still waiting");
    busy_force = '0;
    be_wait(3);
    be_wait(5);
    expect_that(b_status[3] == RsvOk && accepted_m[3] == dests(queue, 13), "retry, accepted after");
    settle();
    drain(queue);
    drain(11);
    drain(13);
  endtask

  // references in a pool segment, at its exact end, and never as a detour
  task automatic test_ref_segments();
    int queue = 8;
    int p = 1;
    int segment_refs = n_ref_segment;
    int returns = n_ref_return;
    int fixed_refs = n_ref_fixed;
    settle();
    drain(queue);
    set_pool(1, 1023);
    egress_stall[queue] = 1;
    be_expect(p, queue, 382, PlaceFixed, "ref seg, fixed 1");
    be_expect(p, queue, 382, PlaceFixed, "ref seg, fixed 2");
    be_expect(p, queue, 236, PlaceFixed, "ref seg, fixed 3");
    be_expect(p, queue, 40, PlaceDetour, "ref seg, detour");
    release_frames(queue, 3);
    mc_expect(0, dests(queue, 0), 20, RsvOk, dests(queue, 0), "ref seg, reference in the segment");
    expect_that(n_ref_segment == segment_refs + 1, "ref seg, placed in the segment");
    be_expect(p, queue, 382, PlaceSegment, "ref seg, segment 1");
    be_expect(p, queue, PoolWords - 423, PlaceSegment, "ref seg, to the segment end");
    expect_that(queue_m[queue].offset == PoolWords, "ref seg, segment full");
    release_frames(queue, 3);
    mc_expect(0, dests(queue, 0), 20, RsvOk, dests(queue, 0), "ref seg, reference at the end");
    expect_that(n_ref_return == returns + 1 && !queue_m[queue].in_pool,
                "ref seg, continuation set to the return point");
    drain(queue);
    drain(0);

    // above the threshold a reference stays in the fixed segment
    set_pool(1, 0);
    egress_stall[queue] = 1;
    be_expect(p, queue, 20, PlaceFixed, "ref no detour, first frame");
    mc_expect(0, dests(queue, 0), 20, RsvOk, dests(queue, 0), "ref no detour, reference");
    expect_that(n_ref_fixed >= fixed_refs + 2 && !queue_m[queue].in_pool,
                "ref no detour, fixed segment");
    be_expect(p, queue, 20, PlaceDetour, "ref no detour, unicast detours");
    drain(queue);
    drain(0);
    set_pool(1, ThresholdReset);
  endtask

  // every descriptor in use, then a ring without room
  task automatic test_ring_exhaustion();
    int slow = 14;
    int other = 15;
    int guard = 0;
    settle();
    egress_stall[slow] = 1;
    while (desc_count_m < NumDescs) begin
      for (int p = 0; p < 4; p++) begin
        if (b_phase[p] == Idle && desc_count_m + p < NumDescs) be_frame(p, dests(slow, other), 2);
      end
      step();
      guard++;
      expect_that(guard < 40 * NumDescs, "exhaustion, descriptors did not fill");
    end
    settle();
    mc_expect(5, dests(slow, other), 2, RsvRingDrop, '0, "exhaustion, no descriptor");
    expect_that(n_desc_full > 0, "exhaustion, counted");
    drain(slow);
    drain(other);
    wait_ring_empty();

    // ring words
    egress_stall[slow] = 1;
    guard = 0;
    while (ring_room_m() >= 382) begin
      mc_expect(6, dests(slow, other), 382, RsvOk, dests(slow, other), "room, fill");
      guard++;
      expect_that(guard < 100, "room, ring did not fill");
    end
    mc_expect(6, dests(slow, other), 382, RsvRingDrop, '0, "room, no room");
    expect_that(n_ring_full > 0, "room, counted");
    if (ring_room_m() >= 2)
      mc_expect(6, dests(slow, other), 2, RsvOk, dests(slow, other),
                "room, small frame still fits");
    drain(slow);
    drain(other);
    wait_ring_empty();
  endtask

  task automatic wait_ring_empty();
    int guard = 0;
    while (desc_count_m != 0) begin
      step();
      guard++;
      expect_that(guard < 2 * NumDescs + 100, "ring did not empty");
    end
  endtask

  // random traffic stops, every queue drains and the ring takes a new size
  task automatic quiet_size_change(ring_size_e size);
    generate_on = 0;
    for (int p = 0; p < N; p++) begin
      s_hold[p] = 0;
      s_hold_rewrite[p] = 0;
      b_hold[p] = 0;
      idle_block[p] = 0;
    end
    settle();
    for (int q = 0; q < NumQueues; q++) egress_rate[q] = 100;
    for (int q = 0; q < N; q++) drain(q);
    wait_ring_empty();
    set_ring_size(size, 1, "random, size change");
    generate_on = 1;
  endtask

  // a size request waits for the pipeline and holds the acknowledges
  task automatic test_size_hold();
    int guard = 0;
    settle();
    be_frame(9, dests(1, 2), 20);
    be_frame(10, portmap_t'(1) << 3, 20);
    step();
    size_req_m = 1;
    size_req_value_m = RingFull;
    size_result_m = 0;
    while (size_req_m) begin
      step();
      guard = wait_guard(guard);
    end
    expect_that(size_result_m == 1 && n_hold_cycles > 0, "hold, same size taken");
    settle();
    drain(1);
    drain(2);
    drain(3);
  endtask


  // Random cycles of the scheduled reservation alone, on few queues with little room, against
  // a greedy fit in ascending port order. A round presents the requests, the free contexts and
  // the release positions in one cycle and the reservation positions in the next, in which the
  // decisions are checked, and the response follows a cycle later. The inputs of the other cycle
  // are random, as they must not count.
  task automatic test_sched_alone();
    localparam int Rounds = 20000;
    int after_refusal = 0;
    int refused = 0;
    int exact = 0;
    int crowded = 0;
    int wrapped = 0;
    alone_clk = 1'b0;
    alone_rst_n = 1'b0;
    alone_req = '0;
    alone_free = '0;
    alone_ptr = '0;
    alone_release = '0;
    repeat (3) begin
      #1;
      alone_clk = 1'b1;
      #1;
      alone_clk = 1'b0;
    end
    alone_rst_n = 1'b1;
    #1;
    for (int round = 0; round < Rounds; round++) begin
      int queues[4];
      int spread;
      int ptr[N];
      int used[N];
      int placed[N];
      int words[N];
      int queue_of_port[N];
      logic [N-1:0] valid;
      logic [N-1:0] accepted;
      logic [N-1:0] dropped;
      int base[N];
      int count[N];

      spread = $urandom_range(3) == 0 ? 1 : $urandom_range(4, 1);
      for (int k = 0; k < 4; k++) queues[k] = $urandom_range(N - 1);
      for (int d = 0; d < N; d++) begin
        case ($urandom_range(3))
          0: used[d] = $urandom_range(SegWords);
          1: used[d] = 0;
          default: used[d] = SegWords - $urandom_range(600);
        endcase
        ptr[d] = $urandom_range(7) == 0 ? VposMod - 1 - $urandom_range(400) : $urandom_range(
            VposMod - 1);
        alone_ptr[d] = vpos_t'($urandom_range(VposMod - 1));
        alone_release[d] = vpos_t'(wrap(ptr[d] - used[d]));
        placed[d] = 0;
        count[d] = 0;
      end
      for (int p = 0; p < N; p++) begin
        int pick = $urandom_range(9);
        valid[p] = $urandom_range(7) != 0;
        words[p] = pick < 5 ? $urandom_range(60, 1) : pick < 9 ? $urandom_range(382, 61) :
            $urandom_range((1 << RsvW) - 1, 383);
        alone_req[p].valid = valid[p];
        queue_of_port[p] = queues[$urandom_range(spread - 1)];
        alone_req[p].dest = port_t'(queue_of_port[p]);
        alone_req[p].words = rsv_t'(valid[p] ? words[p] : $urandom_range((1 << RsvW) - 1));
        alone_free[p] = $urandom_range(9) != 0;
      end

      // expected decisions
      accepted = '0;
      dropped = '0;
      for (int p = 0; p < N; p++) begin
        int d = int'(alone_req[p].dest);
        if (valid[p] && alone_free[p]) begin
          count[d]++;
          if (words[p] <= SegWords - used[d] - placed[d]) begin
            accepted[p] = 1'b1;
            base[p] = wrap(ptr[d] + placed[d]);
            if (words[p] == SegWords - used[d] - placed[d]) exact++;
            if (base[p] + words[p] >= VposMod) wrapped++;
            placed[d] += words[p];
            if (dropped[d]) after_refusal++;
          end else begin
            dropped[d] = 1'b1;
            refused++;
          end
        end
      end
      for (int d = 0; d < N; d++) begin
        if (count[d] >= 8) crowded++;
      end

      // request cycle, then the decision cycle with other requests, contexts and releases
      #1;
      alone_clk = 1'b1;
      #1;
      alone_clk = 1'b0;
      for (int p = 0; p < N; p++) begin
        alone_req[p].valid = 1'b0;
        alone_req[p].dest = port_t'($urandom_range(N - 1));
        alone_req[p].words = rsv_t'($urandom_range((1 << RsvW) - 1));
        alone_free[p] = $urandom_range(1);
      end
      for (int d = 0; d < N; d++) begin
        alone_ptr[d] = vpos_t'(ptr[d]);
        alone_release[d] = vpos_t'($urandom_range(VposMod - 1));
      end
      #1;
      for (int p = 0; p < N; p++) begin
        expect_that(!alone_rsp[p].valid, $sformatf("alone round %0d, port %0d early response",
                                                   round, p));
        if (valid[p]) begin
          expect_that(alone_dest[p] == port_t'(queue_of_port[p]), $sformatf(
                      "alone round %0d, port %0d destination", round, p));
        end
        expect_that(alone_accept[p] == accepted[p], $sformatf(
                    "alone round %0d, port %0d accept %b, expected %b", round, p, alone_accept[p],
                    accepted[p]));
        if (accepted[p]) begin
          expect_that(alone_base[p] == vpos_t'(base[p]) && alone_end[p] == vpos_t'(wrap(
                      base[p] + words[p])), $sformatf(
                      "alone round %0d, port %0d base %0d end %0d, expected %0d and %0d", round,
                      p, alone_base[p], alone_end[p], base[p], wrap(base[p] + words[p])));
        end
      end
      for (int d = 0; d < N; d++) begin
        expect_that(alone_ptr_next[d] == vpos_t'(wrap(ptr[d] + placed[d])),
                    $sformatf("alone round %0d, pointer of queue %0d", round, d));
      end

      alone_clk = 1'b1;
      #1;
      alone_clk = 1'b0;
      for (int p = 0; p < N; p++) begin
        expect_that(alone_rsp[p].valid == valid[p] && alone_rsp[p].ok == accepted[p], $sformatf(
                    "alone round %0d, port %0d response", round, p));
      end
      checks++;
    end
    $display(
        "alone: refused %0d accepted after a refusal %0d exact fits %0d crowded queues %0d wrapped %0d",
        refused, after_refusal, exact, crowded, wrapped);
    expect_that(refused > 20000 && after_refusal > 5000 && exact > 200 && crowded > 2000 &&
                wrapped > 500, "coverage, scheduled reservation alone");
  endtask

  initial begin
    static int thresholds[5] = '{0, 300, ThresholdReset, 900, 1023};
    static ring_size_e ring_sizes[3] = '{RingHalf, RingOff, RingFull};
    void'($urandom(Seed));
    rst_n = 1'b0;
    sched_req = '0;
    be_req = '0;
    wr_req = '0;
    rd_busy = '0;
    release_pos = '0;
    pool_cfg = '0;
    egress_en = '1;
    ring_size = RingOff;
    ring_rsv = '0;
    ring_room = '0;
    desc_free = 1'b0;
    desc_next = '0;
    rsv_hold = 1'b0;
    be_read_evt = '0;
    be_idle = '0;
    cycle = 0;
    checks = 0;
    running = 0;
    generate_on = 0;
    busy_random = 0;
    busy_force = '0;
    set_pool(1, ThresholdReset);
    for (int p = 0; p < N; p++) begin
      s_phase[p] = Idle;
      b_phase[p] = Idle;
      s_hold[p] = 0;
      s_hold_rewrite[p] = 0;
      s_extra[p] = 0;
      s_extra_wait[p] = 0;
      b_hold[p] = 0;
      idle_block[p] = 0;
    end
    for (int q = 0; q < NumQueues; q++) begin
      egress_stall[q]  = 0;
      egress_rate[q]   = 50;
      egress_credit[q] = 0;
    end
    model_reset();
    test_sched_alone();
    repeat (4) @(posedge clk);
    #1;
    rst_n   = 1'b1;
    running = 1'b1;

    test_collision();
    test_read_wins();
    test_four_sched();
    test_room();
    test_fit_after_drop();
    test_sched_greedy();
    test_late_rewrite();
    test_ring_off();
    test_threshold_detour();
    test_fit_detour();
    test_exact_end();
    test_all_records();
    test_fixed_room();
    test_pool_full();
    test_forward_queue();
    test_live_shared();
    test_live_release();
    test_idle_interlock();
    test_multicast_refs();
    test_dest_drops();
    test_retry();
    test_ref_segments();
    test_ring_exhaustion();
    test_size_hold();
    $display("directed tests done at cycle %0d", cycle);

    for (int q = 0; q < NumQueues; q++) egress_rate[q] = (q % 5 == 0) ? 3 : 40;
    egress_rate[N+SlowDest] = 1;
    generate_on = 1;
    busy_random = 1;
    for (int k = 0; k < RandomCycles / 1000; k++) begin
      set_pool($urandom_range(3) != 0, thresholds[$urandom_range(4)]);
      for (int q = 0; q < N; q++) begin
        idle_block[q]  = $urandom_range(7) == 0;
        egress_rate[q] = $urandom_range(3) == 0 ? 0 : 40;
      end
      egress_en_m = '1;
      if ($urandom_range(3) == 0) egress_en_m[$urandom_range(N-1)] = 1'b0;
      if (k % 10 == 9) quiet_size_change(ring_sizes[(k/10)%3]);
      steps(1000);
    end

    // closing phase with the pool off and half the queues stalled, for best-effort refusals
    // under random traffic, which the pool phases seldom reach
    for (int k = 0; k < 4; k++) begin
      set_pool(0, thresholds[$urandom_range(4)]);
      for (int q = 0; q < N; q++) begin
        idle_block[q]  = $urandom_range(7) == 0;
        egress_rate[q] = $urandom_range(1) == 0 ? 0 : 40;
      end
      steps(1000);
    end
    generate_on = 0;
    for (int p = 0; p < N; p++) begin
      s_hold[p] = 0;
      s_hold_rewrite[p] = 0;
      b_hold[p] = 0;
      idle_block[p] = 0;
    end
    settle();
    for (int q = 0; q < NumQueues; q++) begin
      egress_rate[q] = 100;
    end
    for (int q = 0; q < N; q++) drain(q);
    wait_ring_empty();
    expect_that(free_count() == S, "segments left held after the drain");

    $display("cycles %0d checks %0d frames %0d", cycle, checks, n_frames);
    $display("collisions %0d read blocks %0d same-cycle queues %0d back-to-back %0d", n_collision,
             n_read_block, n_same_cycle, n_back_to_back);
    $display(
        "refused: scheduled full %0d scheduled busy %0d best-effort full %0d pool full %0d ring %0d",
        n_sched_full, n_sched_busy, n_be_full, n_pool_full, n_ring_drop);
    $display("placed: fixed %0d segment %0d detour %0d continue %0d return %0d",
             n_place[PlaceFixed], n_place[PlaceSegment], n_place[PlaceDetour],
             n_place[PlaceContinue], n_place[PlaceReturn]);
    $display(
        "exact ends %0d open decided %0d all records %0d idle returns %0d seg frees %0d retires %0d pool writes %0d",
        n_exact_end, n_open_decided, n_all_records, n_idle_return, n_seg_free, n_retire,
        n_pool_writes);
    expect_that(n_collision > 100 && n_read_block > 100 && n_same_cycle > 10, "coverage, writes");
    expect_that(n_back_to_back > 10 && n_sched_full > 10 && n_sched_busy > 10, "coverage, rsv");
    expect_that(n_be_full > 10 && n_ring_drop > 10 && n_age_saturated > 0, "coverage, refusals");
    expect_that(n_pool_full > 0 && n_all_records > 0, "coverage, pool refusals");
    expect_that(
        n_place[PlaceDetour] > 100 && n_place[PlaceContinue] > 20 && n_place[PlaceReturn] > 20,
        "coverage, placements");
    expect_that(n_exact_end > 0 && n_open_decided > 0 && n_idle_return > 20 && n_retire > 20,
                "coverage, segment ends");
    expect_that(n_frames > 1000, "coverage, frames");
    $display("multicast: ok %0d retry %0d destination drops %0d frames without destination %0d",
             n_mc_ok, n_retry, n_mc_dest_dropped, n_dest_drop);
    $display("references: fixed %0d segment %0d return %0d read blocks %0d collisions %0d",
             n_ref_fixed, n_ref_segment, n_ref_return, n_ref_blocked, n_ref_collision);
    $display("ring: writes %0d collisions %0d no descriptor %0d no room %0d sizes %0d refused %0d",
             n_ring_writes, n_ring_collision, n_desc_full, n_ring_full, n_size_ok, n_size_error);
    $display("lent segments: grants %0d multicast drops %0d refused to a disabled egress %0d",
             n_lent, n_lent_drop, n_lend_disabled);
    expect_that(n_mc_ok > 200 && n_retry > 20 && n_mc_dest_dropped > 10 && n_dest_drop > 0,
                "coverage, multicast");
    expect_that(
        n_ref_segment > 10 && n_ref_return > 0 && n_ref_collision > 10 && n_ref_blocked > 10,
        "coverage, references");
    expect_that(n_ring_collision > 10 && n_desc_full > 0 && n_ring_full > 0 && n_size_error > 0,
                "coverage, ring");
    expect_that(n_lent > 0 && n_lent_drop > 0 && n_lend_disabled > 0, "coverage, lent segments");
    $display("PASS");
    $finish;
  end

endmodule
