module mtm_formal_core
  import mtm_pkg::*;
  import mtm_check_pkg::*;
#(
    // property groups: 0 words, 1 order, 2 banks, 3 grant bound, 4 tracked value, 5 segments,
    // 6 ring, 7 fixed bank owner
    parameter logic [7:0] Check = 8'b11111111,
    // ring size set once after reset: 0 off, 1 half, 2 full
    parameter int unsigned RingSize = 0,
    parameter int unsigned GrantBound = 24,
    // longest run of reads on one bank, 0 for no limit
    parameter int unsigned ReadRun = 0,
    parameter int unsigned SeqW = 3,
    // pool threshold, with the pool enabled
    parameter int unsigned Threshold = ThresholdReset,
    // covers: 0 frame sequences, 1 lending beside ring decisions, 2 frame sequences up to
    // step 15, 3 continuations and releases by the reader
    parameter int unsigned Covers = 0
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    // ingress choices
    input logic     [NumPorts-1:0] sched_go_i,
    input port_t    [NumPorts-1:0] sched_dest_i,
    input rsv_t     [NumPorts-1:0] sched_words_i,
    input logic     [NumPorts-1:0] be_go_i,
    input portmap_t [NumPorts-1:0] be_dest_i,
    input rsv_t     [NumPorts-1:0] be_words_i,
    input logic     [NumPorts-1:0] sched_ready_i,
    input logic     [NumPorts-1:0] be_ready_i,
    input logic     [NumPorts-1:0] last_i,
    input word_t    [NumPorts-1:0] data_i,
    // read choices
    input logic     [NumPorts-1:0] read_go_i,
    input class_e   [NumPorts-1:0] read_cls_i,
    // tracked word and tracked pair of reservations
    input logic                    track_pick_i,
    input port_t                   track_port_i,
    input logic                    first_pick_i,
    input port_t                   first_port_i,
    input class_e                  first_cls_i,
    input port_t                   first_dest_i,
    input logic                    second_pick_i,
    input port_t                   second_port_i,
    input class_e                  second_cls_i,
    input port_t                   second_dest_i
);

  localparam int unsigned IndexW = $clog2(MaxFrameWords + 1);
  localparam int unsigned WaitW = $clog2(GrantBound + 2);
  localparam int unsigned RunW = $clog2(ReadRun + 2);
  localparam ring_size_e RingSet = ring_size_e'(RingSize);
  localparam int unsigned RingBanks = ring_banks(RingSet);
  localparam int unsigned RingWords = ring_words(RingSet);
  localparam bit RingOn = RingBanks != 0;
  localparam int unsigned DetourSegs = NumPoolSegs - RingBanks / FixedBanks;

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [IndexW-1:0] index_t;

  // what a stored word is: its frame and its place in the frame
  // A ring word waits for every destination in left, and a reference names a ring frame.
  typedef struct packed {
    logic     unread;
    portmap_t left;
    logic     mcref;
    ctx_t     ctx;
    seq_t     seq;
    index_t   index;
  } cell_t;

  typedef struct packed {
    queue_t     owner;
    index_t     words;
    logic       closed;
    index_t     used;
    logic       mc;
    portmap_t   dests;
    ring_vpos_t vpos;
    desc_t      desc;
  } frame_t;

  // ring frame allocated by the last decision
  typedef struct packed {
    logic       valid;
    rsv_t       words;
    portmap_t   dests;
    ring_vpos_t vpos;
    desc_t      desc;
  } alloc_t;

  typedef struct packed {
    logic     used;
    rsv_t     words;
    portmap_t bits;
  } ghost_desc_t;

  // reference expected at a best-effort queue, from its decision until its write
  typedef struct packed {
    logic       valid;
    ctx_t       ctx;
    seq_t       seq;
    ring_vpos_t vpos;
    desc_t      desc;
  } ref_expect_t;

  // where a best-effort position lies: fixed count in the fixed segment, offset in a pool segment
  typedef struct packed {
    logic       pool;
    seg_t       seg;
    fix_count_t offset;
  } place_t;

  // the harness alone starts from a known first cycle, to hold reset there
  /* verilator lint_off PROCASSINIT */
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  function automatic logic vpos_ahead(vpos_t a, vpos_t b);
    vpos_t diff;
    diff = a - b;
    return (diff != '0) && !diff[VposW-1];
  endfunction

  function automatic logic bank_of_queue(bank_t bank, queue_t owner);
    return (int'(bank) >= int'(fixed_bank(owner, '0))) &&
        (int'(bank) < int'(fixed_bank(owner, '0)) + FixedBanks);
  endfunction

  function automatic logic ring_bank(ring_size_e size, bank_t bank);
    return int'(bank) >= NumBanks - int'(ring_banks(size));
  endfunction

  function automatic bank_cmd_t place_cmd(queue_t owner, place_t at);
    bank_cmd_t cmd;
    cmd.en = 1'b1;
    if (at.pool) begin
      cmd.bank = bank_t'(NumFixedBanks + (int'(at.seg) << FixedShift) +
                         (int'(at.offset) & (FixedBanks - 1)));
    end else begin
      cmd.bank = bank_t'((int'(owner) << FixedShift) + (int'(at.offset) & (FixedBanks - 1)));
    end
    cmd.row = row_t'(int'(at.offset) >> FixedShift);
    return cmd;
  endfunction

  // design under proof
  sched_rsv_req_t [ NumPorts-1:0]      sched_rsv_req;
  sched_rsv_rsp_t [ NumPorts-1:0]      sched_rsv_rsp;
  be_rsv_req_t    [ NumPorts-1:0]      be_rsv_req;
  logic           [ NumPorts-1:0]      be_rsv_ack;
  be_rsv_rsp_t    [ NumPorts-1:0]      be_rsv_rsp;
  wr_req_t        [ NumPorts-1:0]      wr_req;
  logic           [ NumPorts-1:0]      wr_gnt;
  bank_cmd_t      [ NumPorts-1:0]      wr_cmd;
  word_t          [ NumPorts-1:0]      wr_data;
  logic           [ NumBanks-1:0]      rd_busy;
  vpos_t          [NumQueues-1:0]      frontier;
  vpos_t          [NumQueues-1:0]      rsv_ptr;
  // the reader takes frame lengths from the frame table, not from the head writer
  /* verilator lint_off UNUSEDSIGNAL */
  head_status_t   [ NumPorts-1:0]      head_status;
  /* verilator lint_on UNUSEDSIGNAL */
  vpos_t          [NumQueues-1:0]      release_vpos;
  bank_cmd_t      [ NumPorts-1:0]      rd_cmd_q;
  word_t          [ NumPorts-1:0]      rd_data;

  // pool and detours
  pool_cfg_t                                      pool_cfg;
  be_read_evt_t   [   NumPorts-1:0]               be_read_evt;
  logic           [   NumPorts-1:0]               be_idle;
  detour_t        [   NumPorts-1:0][MaxDetours-1:0] be_detour;
  logic           [   NumPorts-1:0]               be_idle_return;
  logic                                           pool_free_valid;
  seg_t                                           pool_free_seg;
  seg_count_t     [   NumPorts-1:0]               pool_held;
  logic                                           pool_grant;
  port_t                                          pool_grant_port;
  logic                                           pool_link_set;
  seg_t                                           pool_link_seg;
  link_t                                          pool_link_value;
  logic           [   NumPorts-1:0]               pool_idle_free;
  seg_t           [   NumPorts-1:0]               pool_idle_seg;
  link_t          [NumPoolSegs-1:0]               pool_link;
  // the pool count is not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  pool_status_t                                   pool_status;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pool_cfg = '{enable: 1'b1, threshold: threshold_t'(Threshold)};

  // ingress view
  logic           [ NumPorts-1:0]      wr_real;
  port_t          [ NumPorts-1:0]      wr_dest;
  seq_t           [ NumPorts-1:0]      wr_seq;
  rsv_t           [ NumPorts-1:0]      wr_index;
  logic           [ NumPorts-1:0][1:0] new_frame;
  port_t          [ NumPorts-1:0][1:0] new_dest;
  rsv_t           [ NumPorts-1:0][1:0] new_words;
  logic           [ NumPorts-1:0][1:0] new_multicast;
  seq_t           [ NumPorts-1:0][1:0] new_seq;
  logic           [ NumPorts-1:0]      close;
  seq_t           [ NumPorts-1:0]      close_seq;
  rsv_t           [ NumPorts-1:0]      close_used;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    mtm_formal_ingress #(
        .SeqW(SeqW)
    ) u_ingress (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .sched_go_i     (sched_go_i[p]),
        .sched_dest_i   (sched_dest_i[p]),
        .sched_words_i  (sched_words_i[p]),
        .be_go_i        (be_go_i[p]),
        .be_dest_i      (be_dest_i[p]),
        .be_words_i     (be_words_i[p]),
        .sched_ready_i  (sched_ready_i[p]),
        .be_ready_i     (be_ready_i[p]),
        .last_i         (last_i[p]),
        .data_i         (data_i[p]),
        .sched_rsv_req_o(sched_rsv_req[p]),
        .sched_rsv_rsp_i(sched_rsv_rsp[p]),
        .be_rsv_req_o   (be_rsv_req[p]),
        .be_rsv_ack_i   (be_rsv_ack[p]),
        .be_rsv_rsp_i   (be_rsv_rsp[p]),
        .wr_req_o       (wr_req[p]),
        .wr_gnt_i       (wr_gnt[p]),
        .wr_real_o      (wr_real[p]),
        .wr_dest_o      (wr_dest[p]),
        .wr_seq_o       (wr_seq[p]),
        .wr_index_o     (wr_index[p]),
        .new_o          (new_frame[p]),
        .new_dest_o     (new_dest[p]),
        .new_words_o    (new_words[p]),
        .new_multicast_o(new_multicast[p]),
        .new_seq_o      (new_seq[p]),
        .close_o        (close[p]),
        .close_seq_o    (close_seq[p]),
        .close_used_o   (close_used[p])
    );

    assign wr_data[p] = wr_req[p].data;
  end

  // The ring size is set to RingSize once after reset.
  ring_size_req_t              ring_size_req;
  ring_size_rsp_t              ring_size_rsp;
  logic                        ring_set_q;
  logic                        rsv_hold;
  logic                        rsv_busy;
  ring_size_e                  ring_size;
  ring_vpos_t                  ring_rsv;
  ring_vpos_t                  ring_room;
  logic                        desc_free;
  desc_t                       desc_next;
  ring_alloc_t                 ring_alloc;
  portmap_t                    ref_return;
  seg_t         [NumPorts-1:0] ref_return_seg;
  /* verilator lint_off UNUSEDSIGNAL */
  portmap_t                    mc_drop;
  ring_status_t                ring_status;
  /* verilator lint_on UNUSEDSIGNAL */
  ring_vpos_t                  ring_frontier;
  desc_clear_t  [NumPorts-1:0] desc_clear;
  bank_cmd_t    [NumPorts-1:0] ref_wr_cmd;
  word_t        [NumPorts-1:0] ref_wr_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_set_q <= 1'b0;
    end else if (ring_size_rsp.done) begin
      ring_set_q <= 1'b1;
    end
  end

  assign ring_size_req = '{valid: !ring_set_q, size: RingSet};

  mtm_reserve u_reserve (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sched_rsv_req_i  (sched_rsv_req),
      .sched_rsv_rsp_o  (sched_rsv_rsp),
      .be_rsv_req_i     (be_rsv_req),
      .be_rsv_ack_o     (be_rsv_ack),
      .be_rsv_rsp_o     (be_rsv_rsp),
      .wr_req_i         (wr_req),
      .wr_gnt_o         (wr_gnt),
      .wr_cmd_o         (wr_cmd),
      .rd_busy_i        (rd_busy),
      .frontier_o       (frontier),
      .rsv_ptr_o        (rsv_ptr),
      .head_status_o    (head_status),
      .release_i        (release_vpos),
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
      .egress_en_i      ('1),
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
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .free_valid_o(pool_free_valid),
      .free_seg_o  (pool_free_seg),
      .grant_i     (pool_grant),
      .grant_port_i(pool_grant_port),
      .link_set_i  (pool_link_set),
      .link_seg_i  (pool_link_seg),
      .link_i      (pool_link_value),
      .read_evt_i  (be_read_evt),
      .idle_free_i (pool_idle_free),
      .idle_seg_i  (pool_idle_seg),
      .link_o      (pool_link),
      .held_o      (pool_held),
      .status_o    (pool_status),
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

  mtm_bankarray u_bankarray (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_cmd_i (wr_cmd),
      .wr_data_i(wr_data),
      .ref_wr_cmd_i (ref_wr_cmd),
      .ref_wr_data_i(ref_wr_data),
      .rd_cmd_i (rd_cmd_q),
      .rd_busy_o(rd_busy),
      .rd_data_o(rd_data)
  );

  // frame table, indexed by context and sequence number
  frame_t    [NumContexts-1:0][(1<<SeqW)-1:0] frame_d;
  frame_t    [NumContexts-1:0][(1<<SeqW)-1:0] frame_q;

  // one entry per bank word
  cell_t     [   NumBanks-1:0][BankWords-1:0] cell_d;
  cell_t     [   NumBanks-1:0][BankWords-1:0] cell_q;

  // reader of each queue
  vpos_t     [  NumQueues-1:0]                read_ptr_d;
  vpos_t     [  NumQueues-1:0]                read_ptr_q;
  vpos_t     [  NumQueues-1:0]                base_d;
  vpos_t     [  NumQueues-1:0]                base_q;
  logic      [  NumQueues-1:0]                in_frame_d;
  logic      [  NumQueues-1:0]                in_frame_q;
  index_t    [  NumQueues-1:0]                frame_words_d;
  index_t    [  NumQueues-1:0]                frame_words_q;
  logic      [  NumQueues-1:0]                frame_closed_d;
  logic      [  NumQueues-1:0]                frame_closed_q;
  index_t    [  NumQueues-1:0]                frame_used_d;
  index_t    [  NumQueues-1:0]                frame_used_q;
  ctx_t      [  NumQueues-1:0]                frame_ctx_d;
  ctx_t      [  NumQueues-1:0]                frame_ctx_q;
  seq_t      [  NumQueues-1:0]                frame_seq_d;
  seq_t      [  NumQueues-1:0]                frame_seq_q;
  index_t    [  NumQueues-1:0]                offset_d;
  index_t    [  NumQueues-1:0]                offset_q;
  logic      [  NumQueues-1:0]                finish;

  // best-effort read and release places, indexed by port
  place_t    [   NumPorts-1:0]                read_at_d;
  place_t    [   NumPorts-1:0]                read_at_q;
  place_t    [   NumPorts-1:0]                release_at_d;
  place_t    [   NumPorts-1:0]                release_at_q;
  fix_count_t[   NumPorts-1:0]                return_d;
  fix_count_t[   NumPorts-1:0]                return_q;
  logic      [   NumPorts-1:0]                moving;
  logic      [   NumPorts-1:0]                follow_next;
  logic      [   NumPorts-1:0]                follow_return;
  logic      [   NumPorts-1:0]                leave;
  logic      [   NumPorts-1:0]                seg_free;
  logic      [   NumPorts-1:0]                retire;
  be_read_evt_t [NumPorts-1:0]                read_evt_q;

  // reads decided this cycle, one per egress port
  logic      [   NumPorts-1:0]                read;
  queue_t    [   NumPorts-1:0]                read_queue;
  bank_cmd_t [   NumPorts-1:0]                read_place;
  cell_t     [   NumPorts-1:0]                read_cell;
  logic      [   NumPorts-1:0]                read_header;
  ctx_t      [   NumPorts-1:0]                expect_ctx;
  seq_t      [   NumPorts-1:0]                expect_seq;
  index_t    [   NumPorts-1:0]                expect_index;
  logic      [   NumPorts-1:0]                read_ok;
  logic      [   NumPorts-1:0]                read_ring;
  logic      [   NumPorts-1:0]                read_ref;
  logic      [   NumPorts-1:0]                ring_end;
  logic      [   NumPorts-1:0]                frame_start;

  // ring frame being read by each egress
  logic       [NumPorts-1:0] ring_mode_d;
  logic       [NumPorts-1:0] ring_mode_q;
  ring_vpos_t [NumPorts-1:0] ring_head_d;
  ring_vpos_t [NumPorts-1:0] ring_head_q;
  ring_vpos_t [NumPorts-1:0] ring_pos_d;
  ring_vpos_t [NumPorts-1:0] ring_pos_q;
  index_t     [NumPorts-1:0] ring_index_d;
  index_t     [NumPorts-1:0] ring_index_q;
  index_t     [NumPorts-1:0] ring_words_d;
  index_t     [NumPorts-1:0] ring_words_q;
  ctx_t       [NumPorts-1:0] ring_ctx_d;
  ctx_t       [NumPorts-1:0] ring_ctx_q;
  seq_t       [NumPorts-1:0] ring_seq_d;
  seq_t       [NumPorts-1:0] ring_seq_q;
  desc_t      [NumPorts-1:0] ring_desc_d;
  desc_t      [NumPorts-1:0] ring_desc_q;
  desc_clear_t [NumPorts-1:0] clear_d;
  desc_clear_t [NumPorts-1:0] clear_q;
  logic       [NumPorts-1:0] offered;
  port_t                     phase_q;

  // a ring frame is read once it is completely written
  function automatic logic ring_complete(ring_vpos_t head);
    ring_vpos_t ahead;
    ahead = ring_frontier - head;
    return (ahead != '0) && (int'(ahead) <= RingWords);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= port_t'((int'(phase_q) + 1) % NumPorts);
    end
  end

  assign desc_clear = clear_q;

  for (genvar q = 0; q < NumQueues; q++) begin : g_release
    assign release_vpos[q] = base_q[q];
  end

  // release report of the best-effort queues, registered with the release position
  for (genvar d = 0; d < NumPorts; d++) begin : g_read_evt
    assign be_read_evt[d].seg_free = read_evt_q[d].seg_free;
    assign be_read_evt[d].seg = read_evt_q[d].seg;
    assign be_read_evt[d].retire = read_evt_q[d].retire;
    assign be_read_evt[d].fixed_release = release_at_q[d].pool ? return_q[d] :
        release_at_q[d].offset;
    assign be_idle[d] = !in_frame_q[queue_of(ClassBestEffort, port_t'(d))] && !ring_mode_q[d];
  end

  always_comb begin
    read_ptr_d = read_ptr_q;
    base_d = base_q;
    in_frame_d = in_frame_q;
    frame_ctx_d = frame_ctx_q;
    frame_seq_d = frame_seq_q;
    offset_d = offset_q;
    read_at_d = read_at_q;
    return_d = return_q;

    frame_words_d = frame_words_q;
    frame_closed_d = frame_closed_q;
    frame_used_d = frame_used_q;

    ring_mode_d = ring_mode_q;
    ring_head_d = ring_head_q;
    ring_pos_d = ring_pos_q;
    ring_index_d = ring_index_q;
    ring_words_d = ring_words_q;
    ring_ctx_d = ring_ctx_q;
    ring_seq_d = ring_seq_q;
    ring_desc_d = ring_desc_q;
    clear_d = '0;

    // a frame is left once its length is final and its words are read
    for (int unsigned q = 0; q < NumQueues; q++) begin
      finish[q] = in_frame_q[q] && frame_closed_q[q] && (offset_q[q] == frame_used_q[q] + index_t'(1));
      if (finish[q]) begin
        base_d[q] = base_q[q] + vpos_t'(frame_words_q[q]);
        read_ptr_d[q] = base_q[q] + vpos_t'(frame_words_q[q]);
        in_frame_d[q] = 1'b0;
      end
    end

    // A best-effort reader at the end of a pool segment follows its continuation, and one at the
    // leave point of a detour record goes to word 0 of its segment. Either move takes a cycle
    // without a read of that queue.
    for (int unsigned d = 0; d < NumPorts; d++) begin
      link_t link;
      link = pool_link[read_at_q[d].seg];
      moving[d] = 1'b0;
      follow_next[d] = 1'b0;
      follow_return[d] = 1'b0;
      leave[d] = 1'b0;
      if (read_at_q[d].pool && (read_at_q[d].offset == fix_count_t'(SegWords))) begin
        moving[d] = 1'b1;
        follow_next[d] = link.set && !link.ret;
        follow_return[d] = link.set && link.ret;
        if (follow_next[d]) begin
          read_at_d[d] = '{pool: 1'b1, seg: link.next, offset: '0};
        end
        if (follow_return[d]) begin
          read_at_d[d] = '{pool: 1'b0, seg: '0, offset: return_q[d]};
        end
      end else if (!read_at_q[d].pool) begin
        for (int unsigned r = 0; r < MaxDetours; r++) begin
          if (be_detour[d][r].valid &&
              (be_detour[d][r].leave == read_ptr_q[queue_of(ClassBestEffort, port_t'(d))])) begin
            moving[d] = 1'b1;
            leave[d] = 1'b1;
            read_at_d[d] = '{pool: 1'b1, seg: be_detour[d][r].first, offset: '0};
            return_d[d] = be_detour[d][r].ret_count;
          end
        end
      end
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      frame_t entry;
      index_t limit;
      ring_offer_t offer;
      bank_cmd_t ring_at;
      read_queue[p] = queue_of(read_cls_i[p], port_t'(p));
      limit = frame_closed_q[read_queue[p]] ? frame_used_q[read_queue[p]] :
          frame_words_q[read_queue[p]] - index_t'(1);

      // a ring read takes the bank offered to its egress in the cycle the command reaches it
      offer = ring_offer(ring_size, port_t'((int'(phase_q) + 1) % NumPorts), port_t'(p));
      ring_at = ring_place(ring_size, ring_pos_q[p]);
      offered[p] = offer.valid &&
          (int'(ring_at.bank) == NumBanks - int'(ring_banks(ring_size)) + int'(offer.bank));
      read_ring[p] = RingOn && (read_cls_i[p] == ClassBestEffort) && ring_mode_q[p];

      if (read_ring[p]) begin
        read[p] = read_go_i[p] && offered[p] && ring_complete(ring_head_q[p]) &&
            (ring_index_q[p] < ring_words_q[p]) && !moving[p];
        read_place[p] = ring_at;
      end else begin
        read[p] = read_go_i[p] && vpos_ahead(frontier[read_queue[p]], read_ptr_q[read_queue[p]]) &&
            (!in_frame_q[read_queue[p]] || (offset_q[read_queue[p]] <= limit)) &&
            !((read_cls_i[p] == ClassBestEffort) && moving[p]);
        if (read_cls_i[p] == ClassBestEffort) begin
          read_place[p] = place_cmd(read_queue[p], read_at_q[p]);
        end else begin
          read_place[p].bank = fixed_bank(read_queue[p], read_ptr_q[read_queue[p]]);
          read_place[p].row  = fixed_row(read_ptr_q[read_queue[p]]);
        end
      end
      read_place[p].en = read[p];
      read_cell[p] = cell_q[read_place[p].bank][read_place[p].row];
      read_header[p] = !read_ring[p] && !in_frame_q[read_queue[p]];
      read_ref[p] = RingOn && read_header[p] && (read_cls_i[p] == ClassBestEffort) &&
          read_cell[p].mcref;
      if (read_ring[p]) begin
        expect_ctx[p]   = ring_ctx_q[p];
        expect_seq[p]   = ring_seq_q[p];
        expect_index[p] = ring_index_q[p];
      end else if (read_header[p]) begin
        expect_ctx[p]   = read_cell[p].ctx;
        expect_seq[p]   = read_cell[p].seq;
        expect_index[p] = '0;
      end else begin
        expect_ctx[p]   = frame_ctx_q[read_queue[p]];
        expect_seq[p]   = frame_seq_q[read_queue[p]];
        expect_index[p] = offset_q[read_queue[p]];
      end
      entry = frame_q[expect_ctx[p]][expect_seq[p]];
      frame_start[p] = read_ring[p] ? (ring_index_q[p] == '0) : (read_header[p] && !read_ref[p]);

      if (read_ring[p]) begin
        read_ok[p] = read_cell[p].left[p] && !read_cell[p].mcref &&
            (read_cell[p].ctx == expect_ctx[p]) && (read_cell[p].seq == expect_seq[p]) &&
            (read_cell[p].index == expect_index[p]);
      end else if (read_ref[p]) begin
        read_ok[p] = read_cell[p].unread && entry.mc && entry.dests[p];
      end else begin
        read_ok[p] = read_cell[p].unread && !read_cell[p].mcref && (read_cell[p].left == '0) &&
            (read_cell[p].ctx == expect_ctx[p]) && (read_cell[p].seq == expect_seq[p]) &&
            (read_cell[p].index == expect_index[p]) &&
            (!read_header[p] || ((entry.owner == read_queue[p]) && !entry.mc));
      end

      // the descriptor bit is cleared in the cycle after the read of the last ring word
      ring_end[p] = read[p] && read_ring[p] && (ring_index_q[p] + index_t'(1) == ring_words_q[p]);

      if (read[p] && read_ring[p]) begin
        ring_pos_d[p] = ring_pos_q[p] + ring_vpos_t'(1);
        ring_index_d[p] = ring_index_q[p] + index_t'(1);
        if (ring_end[p]) begin
          ring_mode_d[p] = 1'b0;
          clear_d[p] = '{valid: 1'b1, desc: ring_desc_q[p]};
          base_d[read_queue[p]] = base_q[read_queue[p]] + vpos_t'(1);
        end
      end else if (read[p]) begin
        read_ptr_d[read_queue[p]] = read_ptr_q[read_queue[p]] + vpos_t'(1);
        if (read_cls_i[p] == ClassBestEffort) begin
          read_at_d[p].offset = read_at_q[p].offset + fix_count_t'(1);
        end
        if (read_ref[p]) begin
          ring_mode_d[p] = 1'b1;
          ring_head_d[p] = entry.vpos;
          ring_pos_d[p] = entry.vpos;
          ring_index_d[p] = '0;
          ring_words_d[p] = entry.words;
          ring_ctx_d[p] = expect_ctx[p];
          ring_seq_d[p] = expect_seq[p];
          ring_desc_d[p] = entry.desc;
        end else begin
          offset_d[read_queue[p]] = expect_index[p] + index_t'(1);
          if (read_header[p]) begin
            in_frame_d[read_queue[p]] = 1'b1;
            frame_ctx_d[read_queue[p]] = expect_ctx[p];
            frame_seq_d[read_queue[p]] = expect_seq[p];
            frame_words_d[read_queue[p]] = entry.words;
            frame_closed_d[read_queue[p]] = entry.closed;
            frame_used_d[read_queue[p]] = entry.used;
          end
        end
      end
    end

    // an idle queue returns to its fixed segment at the return count
    for (int unsigned d = 0; d < NumPorts; d++) begin
      if (be_idle_return[d]) begin
        read_at_d[d] = '{pool: 1'b0, seg: '0, offset: return_q[d]};
      end
    end

    // The release position is the header of the frame being read, or the read position between
    // frames. Leaving a pool segment releases it, except at an idle-queue return.
    for (int unsigned d = 0; d < NumPorts; d++) begin
      release_at_d[d] = (in_frame_d[queue_of(ClassBestEffort, port_t'(d))] || ring_mode_d[d]) ?
          release_at_q[d] : read_at_d[d];
      seg_free[d] = release_at_q[d].pool && !be_idle_return[d] &&
          !(release_at_d[d].pool && (release_at_d[d].seg == release_at_q[d].seg));
      retire[d] = seg_free[d] && !release_at_d[d].pool;
    end

    // a rewrite closes the frame being read
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (close[p] && in_frame_d[q] && (frame_ctx_d[q] == ctx_of(
                ClassScheduled, port_t'(p)
            )) && (frame_seq_d[q] == close_seq[p])) begin
          frame_closed_d[q] = 1'b1;
          frame_used_d[q]   = index_t'(close_used[p]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_at_q <= '0;
      release_at_q <= '0;
      return_q <= '0;
      read_evt_q <= '0;
      ring_mode_q <= '0;
      ring_head_q <= '0;
      ring_pos_q <= '0;
      ring_index_q <= '0;
      ring_words_q <= '0;
      ring_ctx_q <= '0;
      ring_seq_q <= '0;
      ring_desc_q <= '0;
      clear_q <= '0;
    end else begin
      ring_mode_q <= ring_mode_d;
      ring_head_q <= ring_head_d;
      ring_pos_q <= ring_pos_d;
      ring_index_q <= ring_index_d;
      ring_words_q <= ring_words_d;
      ring_ctx_q <= ring_ctx_d;
      ring_seq_q <= ring_seq_d;
      ring_desc_q <= ring_desc_d;
      clear_q <= clear_d;
      read_at_q <= read_at_d;
      release_at_q <= release_at_d;
      return_q <= return_d;
      for (int unsigned d = 0; d < NumPorts; d++) begin
        read_evt_q[d].seg_free <= seg_free[d];
        read_evt_q[d].seg <= release_at_q[d].seg;
        read_evt_q[d].retire <= retire[d];
        read_evt_q[d].fixed_release <= '0;
      end
    end
  end

  // fairness of the read side
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumBanks-1:0][RunW-1:0] read_run_q;
  /* verilator lint_on UNUSEDSIGNAL */

  if (ReadRun != 0) begin : g_fair
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_run_q <= '0;
      end else begin
        for (int unsigned b = 0; b < NumBanks; b++) begin
          read_run_q[b] <= rd_busy[b] ? read_run_q[b] + 1'b1 : '0;
        end
      end
    end

    always_comb begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (rst_ni && read_run_q[b] >= RunW'(ReadRun)) begin
          assume (!rd_busy[b]);
        end
      end
    end
  end else begin : g_unfair
    assign read_run_q = '0;
  end

  // ring decisions: the allocation of cycle y answers its port in cycle y + 1
  alloc_t                                alloc_q;
  logic        [ NumPorts-1:0]           mc_new;
  logic        [ NumPorts-1:0]           ring_writer_d;
  logic        [ NumPorts-1:0]           ring_writer_q;
  portmap_t    [ NumPorts-1:0]           ring_left_d;
  portmap_t    [ NumPorts-1:0]           ring_left_q;
  ref_expect_t [ NumPorts-1:0]           ref_expect_d;
  ref_expect_t [ NumPorts-1:0]           ref_expect_q;
  logic        [ NumPorts-1:0]           ref_write;

  // descriptors and ring positions as the specification frees them
  ghost_desc_t [ NumDescs-1:0]           desc_d;
  ghost_desc_t [ NumDescs-1:0]           desc_q;
  desc_t                                 desc_alloc_d;
  desc_t                                 desc_alloc_q;
  desc_t                                 desc_oldest_d;
  desc_t                                 desc_oldest_q;
  ring_vpos_t                            ring_rsv_d;
  ring_vpos_t                            ring_rsv_q;
  ring_vpos_t                            ring_release_d;
  ring_vpos_t                            ring_release_q;
  logic                                  desc_freed;

  always_comb begin
    ring_writer_d = ring_writer_q;
    ring_left_d = ring_left_q;
    ref_expect_d = ref_expect_q;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      mc_new[p] = RingOn && new_frame[p][ClassBestEffort] && new_multicast[p][ClassBestEffort];
      if (new_frame[p][ClassBestEffort]) begin
        ring_writer_d[p] = mc_new[p];
        ring_left_d[p] = mc_new[p] ? alloc_q.dests : '0;
      end
    end
    for (int unsigned d = 0; d < NumPorts; d++) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (mc_new[p] && alloc_q.dests[d]) begin
          ref_expect_d[d] = '{
              valid: 1'b1,
              ctx: ctx_of(ClassBestEffort, port_t'(p)),
              seq: new_seq[p][ClassBestEffort],
              vpos: alloc_q.vpos,
              desc: alloc_q.desc
          };
        end
      end
      ref_write[d] = RingOn && ref_wr_cmd[d].en;
    end
  end

  always_comb begin
    desc_d = desc_q;
    desc_alloc_d = desc_alloc_q;
    desc_oldest_d = desc_oldest_q;
    ring_rsv_d = ring_rsv_q;
    ring_release_d = ring_release_q;
    desc_freed = RingOn && desc_q[desc_oldest_q].used && (desc_q[desc_oldest_q].bits == '0);
    if (desc_freed) begin
      desc_d[desc_oldest_q].used = 1'b0;
      desc_oldest_d = desc_oldest_q + desc_t'(1);
      ring_release_d = ring_release_q + ring_vpos_t'(desc_q[desc_oldest_q].words);
    end
    for (int unsigned d = 0; d < NumPorts; d++) begin
      if (RingOn && clear_q[d].valid) begin
        desc_d[clear_q[d].desc].bits[d] = 1'b0;
      end
    end
    if (RingOn && ring_alloc.valid) begin
      desc_d[desc_alloc_q] = '{used: 1'b1, words: ring_alloc.words, bits: ring_alloc.dests};
      desc_alloc_d = desc_alloc_q + desc_t'(1);
      ring_rsv_d = ring_rsv_q + ring_vpos_t'(ring_alloc.words);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
      ring_writer_q <= '0;
      ring_left_q <= '0;
      ref_expect_q <= '0;
      desc_q <= '0;
      desc_alloc_q <= '0;
      desc_oldest_q <= '0;
      ring_rsv_q <= '0;
      ring_release_q <= '0;
    end else begin
      alloc_q <= '{
          valid: RingOn && ring_alloc.valid,
          words: ring_alloc.words,
          dests: ring_alloc.dests,
          vpos: ring_rsv,
          desc: desc_next
      };
      ring_writer_q <= ring_writer_d;
      ring_left_q <= ring_left_d;
      for (int unsigned d = 0; d < NumPorts; d++) begin
        ref_expect_q[d] <= ref_expect_d[d];
        if (ref_write[d]) begin
          ref_expect_q[d].valid <= 1'b0;
        end
      end
      desc_q <= desc_d;
      desc_alloc_q <= desc_alloc_d;
      desc_oldest_q <= desc_oldest_d;
      ring_rsv_q <= ring_rsv_d;
      ring_release_q <= ring_release_d;
    end
  end

  // ghost tables
  always_comb begin
    frame_d = frame_q;
    cell_d  = cell_q;

    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        if (new_frame[p][c]) begin
          frame_d[ctx_of(
            class_e'(c), port_t'(p)
          )][new_seq[p][c]] =
          '{
              owner: queue_of(class_e'(c), new_dest[p][c]),
              words: index_t'(new_words[p][c]),
              closed: (class_e'(c) == ClassBestEffort),
              used: index_t'(new_words[p][c] - rsv_t'(1)),
              mc: 1'b0,
              dests: '0,
              vpos: '0,
              desc: '0
          };
          if ((class_e'(c) == ClassBestEffort) && mc_new[p]) begin
            frame_d[ctx_of(class_e'(c), port_t'(p))][new_seq[p][c]].mc = 1'b1;
            frame_d[ctx_of(class_e'(c), port_t'(p))][new_seq[p][c]].dests = alloc_q.dests;
            frame_d[ctx_of(class_e'(c), port_t'(p))][new_seq[p][c]].vpos = alloc_q.vpos;
            frame_d[ctx_of(class_e'(c), port_t'(p))][new_seq[p][c]].desc = alloc_q.desc;
          end
        end
      end
      if (close[p]) begin
        frame_d[ctx_of(ClassScheduled, port_t'(p))][close_seq[p]].closed = 1'b1;
        frame_d[ctx_of(ClassScheduled, port_t'(p))][close_seq[p]].used   = index_t'(close_used[p]);
      end
    end

    // a ring word stays unread until its last destination reads it
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (read[p] && read_ring[p]) begin
        cell_d[read_place[p].bank][read_place[p].row].left[p] = 1'b0;
        cell_d[read_place[p].bank][read_place[p].row].unread =
            (cell_d[read_place[p].bank][read_place[p].row].left != '0);
      end else if (read[p]) begin
        cell_d[read_place[p].bank][read_place[p].row].unread = 1'b0;
      end
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (wr_gnt[p] && !wr_req[p].rewrite) begin
        cell_d[wr_cmd[p].bank][wr_cmd[p].row] = '{
            unread: 1'b1,
            left: (wr_req[p].cls == ClassBestEffort) ? ring_left_d[p] : '0,
            mcref: 1'b0,
            ctx: ctx_of(wr_req[p].cls, port_t'(p)),
            seq: wr_seq[p],
            index: index_t'(wr_index[p])
        };
      end
      if (ref_write[p]) begin
        cell_d[ref_wr_cmd[p].bank][ref_wr_cmd[p].row] = '{
            unread: 1'b1,
            left: '0,
            mcref: 1'b1,
            ctx: ref_expect_d[p].ctx,
            seq: ref_expect_d[p].seq,
            index: '0
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
      cell_q <= '0;
      read_ptr_q <= '0;
      base_q <= '0;
      in_frame_q <= '0;
      frame_words_q <= '0;
      frame_closed_q <= '0;
      frame_used_q <= '0;
      frame_ctx_q <= '0;
      frame_seq_q <= '0;
      offset_q <= '0;
      rd_cmd_q <= '0;
    end else begin
      frame_q <= frame_d;
      cell_q <= cell_d;
      read_ptr_q <= read_ptr_d;
      base_q <= base_d;
      in_frame_q <= in_frame_d;
      frame_words_q <= frame_words_d;
      frame_closed_q <= frame_closed_d;
      frame_used_q <= frame_used_d;
      frame_ctx_q <= frame_ctx_d;
      frame_seq_q <= frame_seq_d;
      offset_q <= offset_d;
      rd_cmd_q <= read_place;
    end
  end

  // tracked word
  logic track_valid_q;
  ctx_t track_ctx_q;
  seq_t track_seq_q;
  index_t track_index_q;
  word_t track_data_q;
  logic [1:0] track_reads_q;
  logic track_ring_q;
  portmap_t track_by_q;
  logic [2:0] track_pipe_q;
  word_t [2:1] track_pipe_data_q;
  port_t [2:0] track_pipe_port_q;

  logic track_new;
  port_t track_new_port;
  logic [NumPorts-1:0] track_read;
  logic [NumPorts-1:0] track_rewrite;
  port_t track_read_port;

  always_comb begin
    track_new = 1'b0;
    track_new_port = track_port_i;
    if (track_pick_i && !track_valid_q && wr_gnt[track_port_i] && !wr_req[track_port_i].rewrite) begin
      track_new = 1'b1;
    end
    track_read_port = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      track_read[p] = track_valid_q && read[p] && !read_ref[p] && (expect_ctx[p] == track_ctx_q) &&
          (expect_seq[p] == track_seq_q) && (expect_index[p] == track_index_q);
      track_rewrite[p] = track_valid_q && (track_reads_q == '0) && wr_gnt[p] &&
          wr_req[p].rewrite && (ctx_of(ClassScheduled, port_t'(p)) == track_ctx_q) &&
          (wr_seq[p] == track_seq_q) && (track_index_q == '0);
      if (track_read[p]) begin
        track_read_port = port_t'(p);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= 1'b0;
      track_ctx_q <= '0;
      track_seq_q <= '0;
      track_index_q <= '0;
      track_data_q <= '0;
      track_reads_q <= '0;
      track_ring_q <= 1'b0;
      track_by_q <= '0;
      track_pipe_q <= '0;
      track_pipe_data_q <= '0;
      track_pipe_port_q <= '0;
    end else begin
      if (track_new) begin
        track_valid_q <= 1'b1;
        track_ctx_q   <= ctx_of(wr_req[track_new_port].cls, track_new_port);
        track_seq_q   <= wr_seq[track_new_port];
        track_index_q <= index_t'(wr_index[track_new_port]);
        track_data_q  <= wr_req[track_new_port].data;
        track_ring_q  <= (wr_req[track_new_port].cls == ClassBestEffort) &&
            (ring_left_d[track_new_port] != '0);
      end
      track_by_q <= track_by_q | track_read;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (track_rewrite[p]) begin
          track_data_q <= wr_req[p].data;
        end
      end
      if ((track_read != '0) && (track_reads_q != 2'd3)) begin
        track_reads_q <= track_reads_q + 1'b1;
      end
      // the word is sampled when the command reaches the bank, after a same-cycle rewrite
      track_pipe_q <= {track_pipe_q[1:0], track_read != '0};
      track_pipe_data_q <= {track_pipe_data_q[1], track_data_q};
      track_pipe_port_q <= {track_pipe_port_q[1:0], track_read_port};
    end
  end

  // tracked pair of reservations in one queue
  logic first_valid_q;
  ctx_t first_ctx_q;
  seq_t first_seq_q;
  queue_t first_queue_q;
  logic first_read_q;
  logic second_valid_q;
  ctx_t second_ctx_q;
  seq_t second_seq_q;
  logic second_read_q;

  logic first_new;
  logic second_new;
  queue_t first_queue;
  queue_t second_queue;
  logic [NumPorts-1:0] first_header_read;
  logic [NumPorts-1:0] second_header_read;

  always_comb begin
    // a multicast frame is tracked in the queue of one of its accepted destinations
    first_queue = queue_of(first_cls_i, new_multicast[first_port_i][first_cls_i] ? first_dest_i :
                           new_dest[first_port_i][first_cls_i]);
    second_queue = queue_of(second_cls_i, new_multicast[second_port_i][second_cls_i] ?
                            second_dest_i : new_dest[second_port_i][second_cls_i]);
    first_new = first_pick_i && !first_valid_q && new_frame[first_port_i][first_cls_i] &&
        (!new_multicast[first_port_i][first_cls_i] || alloc_q.dests[first_dest_i]);
    second_new = second_pick_i && !second_valid_q && new_frame[second_port_i][second_cls_i] &&
        (!new_multicast[second_port_i][second_cls_i] || alloc_q.dests[second_dest_i]);
    if (first_valid_q) begin
      second_new = second_new && (second_queue == first_queue_q);
    end else begin
      // same cycle: scheduled reservations are placed in ascending port order
      second_new = second_new && first_new && (second_queue == first_queue) &&
          (first_cls_i == ClassScheduled) && (second_cls_i == ClassScheduled) &&
          (first_port_i < second_port_i);
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      first_header_read[p] = first_valid_q && read[p] && frame_start[p] &&
          (read_queue[p] == first_queue_q) &&
          (expect_ctx[p] == first_ctx_q) && (expect_seq[p] == first_seq_q);
      second_header_read[p] = second_valid_q && read[p] && frame_start[p] &&
          (read_queue[p] == first_queue_q) &&
          (expect_ctx[p] == second_ctx_q) && (expect_seq[p] == second_seq_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
      first_ctx_q <= '0;
      first_seq_q <= '0;
      first_queue_q <= '0;
      first_read_q <= 1'b0;
      second_valid_q <= 1'b0;
      second_ctx_q <= '0;
      second_seq_q <= '0;
      second_read_q <= 1'b0;
    end else begin
      if (first_new) begin
        first_valid_q <= 1'b1;
        first_ctx_q   <= ctx_of(first_cls_i, first_port_i);
        first_seq_q   <= new_seq[first_port_i][first_cls_i];
        first_queue_q <= first_queue;
      end
      if (second_new) begin
        second_valid_q <= 1'b1;
        second_ctx_q   <= ctx_of(second_cls_i, second_port_i);
        second_seq_q   <= new_seq[second_port_i][second_cls_i];
      end
      if (first_header_read != '0) begin
        first_read_q <= 1'b1;
      end
      if (second_header_read != '0) begin
        second_read_q <= 1'b1;
      end
    end
  end

  // pool segment holders, set by a grant and cleared by a release or an idle-queue return
  logic       [NumPoolSegs-1:0] seg_held_q;
  port_t      [NumPoolSegs-1:0] seg_owner_q;
  logic       [NumPoolSegs-1:0] seg_used_q;
  logic       [NumPoolSegs-1:0] seg_empty;
  seg_count_t [   NumPorts-1:0] held_count;

  always_comb begin
    for (int unsigned s = 0; s < NumPoolSegs; s++) begin
      seg_empty[s] = 1'b1;
      for (int unsigned b = 0; b < FixedBanks; b++) begin
        for (int unsigned r = 0; r < BankWords; r++) begin
          if (cell_q[NumFixedBanks+(s<<FixedShift)+b][r].unread) begin
            seg_empty[s] = 1'b0;
          end
        end
      end
    end
    for (int unsigned d = 0; d < NumPorts; d++) begin
      held_count[d] = '0;
      for (int unsigned s = 0; s < NumPoolSegs; s++) begin
        if (seg_held_q[s] && (seg_owner_q[s] == port_t'(d))) begin
          held_count[d] = held_count[d] + seg_count_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_held_q  <= '0;
      seg_owner_q <= '0;
      seg_used_q  <= '0;
    end else begin
      for (int unsigned d = 0; d < NumPorts; d++) begin
        if (be_read_evt[d].seg_free) begin
          seg_held_q[be_read_evt[d].seg] <= 1'b0;
        end
        if (pool_idle_free[d]) begin
          seg_held_q[pool_idle_seg[d]] <= 1'b0;
        end
      end
      if (pool_grant) begin
        seg_held_q[pool_free_seg]  <= 1'b1;
        seg_owner_q[pool_free_seg] <= pool_grant_port;
        seg_used_q[pool_free_seg]  <= 1'b1;
      end
    end
  end

  // cycles a write request has waited
  logic [NumPorts-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (wr_req[p].valid && wr_real[p] && !wr_gnt[p]) begin
          if (wait_q[p] != '1) begin
            wait_q[p] <= wait_q[p] + 1'b1;
          end
        end else begin
          wait_q[p] <= '0;
        end
      end
    end
  end

  // words are neither lost nor duplicated
  logic checking;

  assign checking = past_valid_q && rst_ni;

  for (genvar p = 0; p < NumPorts; p++) begin : g_check_port
    cell_t write_cell;

    assign write_cell = cell_q[wr_cmd[p].bank][wr_cmd[p].row];

    always_ff @(posedge clk_i) begin
      if (checking && Check[0]) begin
        if (wr_gnt[p]) begin
          GrantOnlyReserved : assert (wr_real[p]);
        end
        // a scheduled request is answered two cycles after it was made, refused or not
        SchedAnswerInTime :
        assert (sched_rsv_rsp[p].valid == (g_port[p].u_ingress.sched_state_q == SchedWait));
        if (wr_gnt[p] && !wr_req[p].rewrite) begin
          WriteOnFreeWord : assert (!write_cell.unread);
        end
        if (wr_gnt[p] && wr_req[p].rewrite) begin
          RewriteOwnHeader :
          assert (write_cell.ctx == ctx_of(
              ClassScheduled, port_t'(p)
          ) && write_cell.seq == wr_seq[p] && write_cell.index == '0);
        end
        if (read[p]) begin
          ReadWrittenWord : assert (read_ok[p]);
        end
        if (ref_write[p]) begin
          RefOnFreeWord :
          assert (ref_expect_d[p].valid &&
                  !cell_q[ref_wr_cmd[p].bank][ref_wr_cmd[p].row].unread);
        end
        if (be_idle_return[p]) begin
          IdleReturnWhenIdle :
          assert (be_idle[p] && read_at_q[p].pool &&
                  release_vpos[queue_of(ClassBestEffort, port_t'(p))] ==
                  rsv_ptr[queue_of(ClassBestEffort, port_t'(p))]);
        end
      end

      if (checking && Check[4]) begin
        if (track_read[p]) begin
          TrackedReadOnce : assert (track_ring_q ? !track_by_q[p] : (track_reads_q == '0));
        end
        if (clear_q[p].valid && track_valid_q && track_ring_q && ring_ctx_q[p] == track_ctx_q &&
            ring_seq_q[p] == track_seq_q) begin
          TrackedRingNotPassed : assert (track_by_q[p]);
        end
      end

      if (checking && (Covers == 0 || Covers == 2)) begin
        WordReused : cover (wr_gnt[p] && !wr_req[p].rewrite && write_cell.seq != '0);
      end

      // frames of a queue are read in reservation order
      if (checking && Check[1]) begin
        if (second_header_read[p]) begin
          SecondAfterFirst : assert (first_read_q);
        end
      end

      // bank use
      if (checking && Check[7]) begin
        if (wr_cmd[p].en && !pool_bank(wr_cmd[p].bank)) begin
          WriteOwnBank :
          assert (bank_of_queue(wr_cmd[p].bank, queue_of(wr_req[p].cls, wr_dest[p])));
        end
      end

      // The lemmas tie the destination that the reserve keeps for each context, and the bank of
      // the next best-effort word, to the ingress model, so that WriteOwnBank is inductive.
      if (checking && Check[7]) begin
        if (g_port[p].u_ingress.sched_state_q inside {SchedHeader, SchedData, SchedRewrite}) begin
          OwnSchedDest :
          assert (u_reserve.active_q[ctx_of(ClassScheduled, port_t'(p))] &&
                  u_reserve.dest_q[ctx_of(ClassScheduled, port_t'(p))] ==
                  g_port[p].u_ingress.sched_dest_q);
        end
        if (g_port[p].u_ingress.sched_state_q == SchedWait &&
            u_reserve.active_q[ctx_of(ClassScheduled, port_t'(p))] &&
            !u_reserve.done_q[ctx_of(ClassScheduled, port_t'(p))]) begin
          OwnSpecDest :
          assert (u_reserve.dest_q[ctx_of(ClassScheduled, port_t'(p))] ==
                  g_port[p].u_ingress.sched_dest_q);
        end
        if (g_port[p].u_ingress.sched_state_q == SchedIdle) begin
          OwnSchedIdle :
          assert (!u_reserve.active_q[ctx_of(ClassScheduled, port_t'(p))] ||
                  u_reserve.done_q[ctx_of(ClassScheduled, port_t'(p))]);
        end
        if (g_port[p].u_ingress.sched_state_q == SchedDecide) begin
          OwnDecideFree : assert (!u_reserve.active_q[ctx_of(ClassScheduled, port_t'(p))]);
        end
        if (g_port[p].u_ingress.be_state_q inside {BeIdle, BeRequest}) begin
          OwnBestEffortIdle : assert (!u_reserve.active_q[ctx_of(ClassBestEffort, port_t'(p))]);
        end
        if (g_port[p].u_ingress.be_state_q == BeWrite && !u_reserve.ring_q[p]) begin
          OwnBestEffortDest :
          assert (u_reserve.active_q[ctx_of(ClassBestEffort, port_t'(p))] &&
                  u_reserve.dest_q[ctx_of(ClassBestEffort, port_t'(p))] ==
                  g_port[p].u_ingress.be_dest_q);
        end
        if (g_port[p].u_ingress.be_state_q == BeWait && !u_reserve.ring_q[p] &&
            u_reserve.active_q[ctx_of(ClassBestEffort, port_t'(p))]) begin
          OwnBestEffortWaitDest :
          assert (u_reserve.dest_q[ctx_of(ClassBestEffort, port_t'(p))] ==
                  g_port[p].u_ingress.be_dest_q);
        end
        if (u_reserve.active_q[ctx_of(ClassBestEffort, port_t'(p))]) begin
          OwnNextBank :
          assert (pool_bank(u_reserve.be_word_q[p].bank) ||
                  !u_reserve.ring_q[p] && bank_of_queue(u_reserve.be_word_q[p].bank, queue_of(
                  ClassBestEffort, u_reserve.dest_q[ctx_of(ClassBestEffort, port_t'(p))])));
        end
        if (g_port[p].u_ingress.held_q && g_port[p].u_ingress.held_req_q.cls == ClassScheduled) begin
          OwnHeldSched :
          assert (g_port[p].u_ingress.held_req_q.valid &&
                  g_port[p].u_ingress.sched_state_q inside {SchedHeader, SchedData, SchedRewrite} &&
                  g_port[p].u_ingress.held_req_q.rewrite ==
                  (g_port[p].u_ingress.sched_state_q == SchedRewrite) &&
                  g_port[p].u_ingress.held_dest_q == g_port[p].u_ingress.sched_dest_q);
        end
        if (g_port[p].u_ingress.held_q && g_port[p].u_ingress.held_req_q.cls == ClassBestEffort) begin
          OwnHeldBestEffort :
          assert (g_port[p].u_ingress.held_req_q.valid &&
                  g_port[p].u_ingress.be_state_q == BeWrite &&
                  !g_port[p].u_ingress.held_req_q.rewrite &&
                  g_port[p].u_ingress.held_dest_q == g_port[p].u_ingress.be_dest_q);
        end
      end

      // pool segment holders
      if (checking && Check[5]) begin
        if (wr_cmd[p].en && pool_bank(wr_cmd[p].bank) &&
            !(wr_req[p].cls == ClassBestEffort && ring_writer_d[p])) begin
          WriteOwnSegment :
          assert (wr_req[p].cls == ClassBestEffort && seg_held_q[seg_of_bank(wr_cmd[p].bank)] &&
                  seg_owner_q[seg_of_bank(wr_cmd[p].bank)] == wr_dest[p]);
        end
        if (read[p] && !read_ring[p] && pool_bank(read_place[p].bank)) begin
          ReadOwnSegment :
          assert (read_cls_i[p] == ClassBestEffort && seg_held_q[seg_of_bank(read_place[p].bank)] &&
                  seg_owner_q[seg_of_bank(read_place[p].bank)] == port_t'(p));
        end
        if (be_read_evt[p].seg_free) begin
          SegFreedEmpty :
          assert (seg_held_q[be_read_evt[p].seg] && seg_owner_q[be_read_evt[p].seg] == port_t'(p) &&
                  seg_empty[be_read_evt[p].seg]);
        end
        if (pool_idle_free[p]) begin
          IdleSegFreedEmpty :
          assert (seg_held_q[pool_idle_seg[p]] && seg_owner_q[pool_idle_seg[p]] == port_t'(p) &&
                  seg_empty[pool_idle_seg[p]]);
        end
      end

      // a write waits a bounded time
      if (checking && Check[3]) begin
        GrantInBound : assert (wait_q[p] < WaitW'(GrantBound));
      end
    end

    for (genvar o = 0; o < NumPorts; o++) begin : g_pair
      always_ff @(posedge clk_i) begin
        if (checking && Check[2]) begin
          if (wr_cmd[p].en && rd_cmd_q[o].en) begin
            NoWriteOnReadBank : assert (wr_cmd[p].bank != rd_cmd_q[o].bank);
          end
          if (o > p && wr_cmd[p].en && wr_cmd[o].en) begin
            OneWritePerBank : assert (wr_cmd[p].bank != wr_cmd[o].bank);
          end
          if (ref_write[p] && rd_cmd_q[o].en) begin
            NoRefOnReadBank : assert (ref_wr_cmd[p].bank != rd_cmd_q[o].bank);
          end
          if (ref_write[p] && wr_cmd[o].en) begin
            RefBesideWrite : assert (ref_wr_cmd[p].bank != wr_cmd[o].bank);
          end
          if (o > p && ref_write[p] && ref_write[o]) begin
            OneRefPerBank : assert (ref_wr_cmd[p].bank != ref_wr_cmd[o].bank);
          end
          if (o > p && wr_cmd[p].en && wr_cmd[o].en && wr_cmd[p].bank == wr_cmd[o].bank) begin
            OneQueuePerBank :
            assert (queue_of(wr_req[p].cls, wr_dest[p]) == queue_of(wr_req[o].cls, wr_dest[o]));
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (checking && Check[5] && pool_grant) begin
      GrantFreeSegment : assert (pool_free_valid && !seg_held_q[pool_free_seg]);
    end
    if (checking && Check[2] && pool_grant) begin
      for (int unsigned s = 0; s < NumPoolSegs; s++) begin
        if (seg_t'(s) < pool_free_seg) begin
          GrantLowestSegment : assert (seg_held_q[s]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (checking && Check[4] && track_pipe_q[2]) begin
      TrackedValue : assert (rd_data[track_pipe_port_q[2]] == track_pipe_data_q[2]);
    end
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_check_queue
    // a best-effort queue has a segment of room for each pool segment it holds
    int room_limit;

    if (q < NumPorts) begin : g_best_effort
      assign room_limit = SegWords * (1 + int'(held_count[q]));
    end else begin : g_scheduled
      assign room_limit = SegWords;
    end

    always_ff @(posedge clk_i) begin
      if (checking && Check[4]) begin
        if (finish[q] && track_valid_q && frame_ctx_q[q] == track_ctx_q &&
            frame_seq_q[q] == track_seq_q) begin
          TrackedNotPassed : assert (track_reads_q == 2'd1);
        end
      end
      // the room rule also belongs to the segment rules, whose tasks run deeper
      if (checking && (Check[0] || Check[5])) begin
        RoomBound : assert (int'(vpos_t'(rsv_ptr[q] - base_q[q])) <= room_limit);
      end
      if (checking && Check[0]) begin
        FrontierBehindRsvPtr :
        assert (vpos_t'(frontier[q] - base_q[q]) <= vpos_t'(rsv_ptr[q] - base_q[q]));
        ReadBehindFrontier :
        assert (vpos_t'(read_ptr_q[q] - base_q[q]) <= vpos_t'(frontier[q] - base_q[q]));
      end
    end
  end

  // ring rules
  logic [NumPoolSegs-1:0] claimed_segs;
  logic ring_checking;
  ring_vpos_t ring_release;
  logic [NumPorts-1:0][WaitW-1:0] ref_wait_q;

  assign ring_checking = checking && Check[6];

  // the ring holds a frame, and lending is stopped by a frame refused while a segment is lent
  logic ring_used;
  logic lend_stop_q;
  logic lend_q;

  always_comb begin
    ring_used = 1'b0;
    for (int unsigned i = 0; i < NumDescs; i++) begin
      ring_used |= desc_q[i].used;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lend_stop_q <= 1'b0;
      lend_q <= 1'b0;
    end else begin
      if (ring_alloc.refused && ((seg_held_q & claimed_segs) != '0)) begin
        lend_stop_q <= 1'b1;
      end
      if (ring_alloc.valid) begin
        lend_stop_q <= 1'b0;
      end
      lend_q <= pool_grant && claimed_segs[pool_free_seg];
    end
  end

  always_ff @(posedge clk_i) begin
    if (checking && Check[5] && pool_grant && claimed_segs[pool_free_seg]) begin
      GrantOutsideRing : assert (!ring_used && !ring_alloc.valid && !lend_stop_q);
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumPoolSegs; s++) begin
      claimed_segs[s] = ring_claims(ring_size, seg_t'(s));
    end
  end
  assign ring_release = ring_rsv - ring_status.words;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_wait_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NumPorts; d++) begin
        if (ref_expect_q[d].valid && !ref_write[d]) begin
          if (ref_wait_q[d] != '1) begin
            ref_wait_q[d] <= ref_wait_q[d] + 1'b1;
          end
        end else begin
          ref_wait_q[d] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    // descriptors and ring positions follow the decisions and the clears
    if (ring_checking) begin
      RingRsvExact : assert (ring_rsv == ring_rsv_q);
      RingReleaseExact : assert (ring_release == ring_release_q);
      if (ring_alloc.valid) begin
        DescInOrder : assert (desc_next == desc_alloc_q && !desc_q[desc_alloc_q].used);
      end
      if (alloc_q.valid) begin
        AllocAnswered : assert (mc_new != '0);
      end
      // no queue holds a segment that the ring claims while the ring holds a frame
      if (ring_alloc.valid) begin
        RingAllocNoLent : assert ((seg_held_q & claimed_segs) == '0);
      end
    end
  end

  // oldest descriptor in use that still waits for each destination
  desc_t [NumPorts-1:0] clear_next;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      logic found;
      found = 1'b0;
      clear_next[p] = desc_oldest_q;
      for (int unsigned i = 0; i < NumDescs; i++) begin
        if (!found && desc_q[desc_t'(desc_oldest_q + desc_t'(i))].used &&
            desc_q[desc_t'(desc_oldest_q + desc_t'(i))].bits[p]) begin
          found = 1'b1;
          clear_next[p] = desc_t'(desc_oldest_q + desc_t'(i));
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_check_ring
    always_ff @(posedge clk_i) begin
      if (ring_checking) begin
        if (mc_new[p]) begin
          MulticastAllocated : assert (alloc_q.valid);
        end
        if (ref_write[p]) begin
          RefWordRight :
          assert (ref_wr_data[p] == ref_word(ref_expect_d[p].desc, ref_expect_d[p].vpos));
          if (pool_bank(ref_wr_cmd[p].bank)) begin
            RefOwnSegment :
            assert (seg_held_q[seg_of_bank(ref_wr_cmd[p].bank)] &&
                    seg_owner_q[seg_of_bank(ref_wr_cmd[p].bank)] == port_t'(p));
          end else begin
            RefOwnBank :
            assert (bank_of_queue(ref_wr_cmd[p].bank, queue_of(ClassBestEffort, port_t'(p))));
          end
        end
        // ring banks take exactly the words of multicast frames
        if (wr_cmd[p].en && !wr_req[p].rewrite && wr_req[p].cls == ClassBestEffort &&
            ring_writer_d[p]) begin
          RingWriteInRing : assert (ring_bank(ring_size, wr_cmd[p].bank));
        end
        if (wr_cmd[p].en && ring_bank(ring_size, wr_cmd[p].bank)) begin
          RingBankOnlyRing :
          assert ((wr_req[p].cls == ClassBestEffort && ring_writer_d[p]) ? ring_used : !ring_used);
        end
        if (clear_q[p].valid) begin
          ClearOfSetBit : assert (desc_q[clear_q[p].desc].used && desc_q[clear_q[p].desc].bits[p]);
          ClearInOrder : assert (clear_q[p].desc == clear_next[p]);
        end
      end
      if (checking && Check[3]) begin
        RefInBound : assert (ref_wait_q[p] < WaitW'(GrantBound));
      end
    end

    // ring reads of different egresses never meet in one bank
    for (genvar o = p + 1; o < NumPorts; o++) begin : g_pair
      always_ff @(posedge clk_i) begin
        if (ring_checking && rd_cmd_q[p].en && rd_cmd_q[o].en) begin
          ReadsApart : assert (rd_cmd_q[p].bank != rd_cmd_q[o].bank);
        end
      end
    end
  end

  // a ring word that a destination has still to read lies before the ring reservation position
  // and not before the release position
  if (RingOn) begin : g_ring_words
    for (genvar j = 0; j < RingBanks; j++) begin : g_bank
      for (genvar r = 0; r < BankWords; r++) begin : g_row
        ring_vpos_t offset;

        assign offset = ring_vpos_t'((r * RingBanks + j) - int'(ring_release)) &
            ring_vpos_t'(RingWords - 1);

        always_ff @(posedge clk_i) begin
          if (ring_checking && ring_set_q && cell_q[NumBanks-RingBanks+j][r].left != '0) begin
            RingFreedRead : assert (offset < ring_status.words);
          end
        end
      end
    end
  end

  // A segment is released while a write of its queue lands in the segment that continues it.
  logic release_beside_write;

  always_comb begin
    link_t link;
    link = pool_link[be_read_evt[0].seg];
    release_beside_write = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (be_read_evt[0].seg_free && link.set && !link.ret && wr_gnt[p] &&
          (wr_req[p].cls == ClassBestEffort) && (wr_dest[p] == '0) && pool_bank(wr_cmd[p].bank) &&
          (seg_of_bank(wr_cmd[p].bank) == link.next)) begin
        release_beside_write = 1'b1;
      end
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (checking && (Covers == 0 || Covers == 2)) begin
      TrackedReadBack : cover (track_pipe_q[2] && track_ctx_q >= ctx_t'(NumPorts));
      SecondRead : cover (second_read_q && first_read_q);
      LongWait : cover (wait_q[0] == WaitW'(GrantBound - 1));
      PoolWordRead : cover (read[0] && pool_bank(read_place[0].bank));
      DetourEntered : cover (leave != '0);
      IdleReturn : cover (be_idle_return != '0);
      SegmentReused : cover (pool_grant && seg_used_q[pool_free_seg]);
    end
    if (checking && (Covers == 0 || Covers == 3)) begin
      ReturnFollowed : cover (follow_return != '0);
      SegmentReleased : cover (be_read_evt[0].seg_free);
    end
  end

  if (RingOn) begin : g_ring_reach
    always_ff @(posedge clk_i) begin
      if (checking && (Covers == 0 || Covers == 2)) begin
        ReferenceWritten : cover (ref_write != '0);
        RingWordRead : cover (read[0] && read_ring[0]);
        RingFrameCleared : cover (clear_q[0].valid);
        OtherEgressCleared : cover (clear_q[1].valid);
        RingFrameFreed : cover (desc_freed);
        RingSecondFrame : cover (alloc_q.valid && alloc_q.vpos != '0);
        RingWrapped : cover (alloc_q.valid && int'(alloc_q.vpos) >= RingWords);
      end
    end
  end

  // a continuation to the next segment needs two segments outside the ring
  if (DetourSegs > 1) begin : g_two_segs
    always_ff @(posedge clk_i) begin
      if (checking && (Covers == 0 || Covers == 3)) begin
        NextSegmentFollowed : cover (follow_next != '0);
        ReleaseBesideWrite : cover (release_beside_write);
      end
    end
  end

  // a claimed segment lent in one cycle and a ring decision in the next, and a descriptor
  // allocated in one cycle and a continuation decided in the next
  if (RingOn) begin : g_lend_reach
    always_ff @(posedge clk_i) begin
      if (checking && Covers == 1) begin
        LendThenMulticast : cover (lend_q && (ring_alloc.valid || ring_alloc.refused));
        AllocThenContinuation : cover (alloc_q.valid && pool_link_set);
      end
    end
  end

endmodule
