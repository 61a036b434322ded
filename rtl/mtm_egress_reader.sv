`include "mtm_assert.svh"

module mtm_egress_reader
  import mtm_pkg::*;
  import mtm_egress_pkg::*;
#(
    parameter  int unsigned Port       = 0,
    parameter  int unsigned FifoDepth  = 8,
    localparam int unsigned FifoCountW = $clog2(FifoDepth + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  vpos_t                          be_frontier_i,
    input  vpos_t                          sched_frontier_i,
    input  vpos_t                          be_rsv_ptr_i,
    input  vpos_t                          sched_rsv_ptr_i,
    input  head_status_t                   head_status_i,
    input  detour_t      [ MaxDetours-1:0] be_detour_i,
    input  link_t        [NumPoolSegs-1:0] link_i,
    input  logic                           be_idle_return_i,
    output logic                           be_idle_o,
    input  ring_size_e                     ring_size_i,
    input  ring_vpos_t                     ring_frontier_i,
    output desc_clear_t                    desc_clear_o,
    output be_read_evt_t                   be_read_evt_o,
    input  logic                           sched_open_i,
    input  logic         [ FifoCountW-1:0] fifo_count_i,
    input  logic                           flush_i,
    input  logic                           drop_i,
    input  logic                           start_i,
    input  logic                           refuse_i,
    input  logic                           pass_i,
    input  logic                           pop_i,
    output vpos_t                          be_release_o,
    output vpos_t                          sched_release_o,
    output bank_cmd_t                      rd_cmd_o,
    input  word_t                          rd_data_i,
    output logic                           word_valid_o,
    output logic                           skip_o,
    output frame_desc_t                    head_o,
    output logic         [            1:0] desc_count_o,
    output logic                           be_reading_o,
    output logic                           be_complete_o,
    output logic                           sched_queued_o,
    output vpos_t                          frame_base_o,
    output rsv_t                           frame_issued_o
);

  localparam int unsigned ReadLatency = 3;
  localparam int unsigned DescDepth = 2;

  typedef enum logic [2:0] {
    RdIdle,
    RdHeader,
    RdData,
    RdRing
  } rd_state_e;

  typedef struct packed {
    logic valid;
    logic header;
    logic peek;
  } rd_tag_t;

  // queue view
  vpos_t [1:0] frontier;

  assign frontier[ClassBestEffort] = be_frontier_i;
  assign frontier[ClassScheduled]  = sched_frontier_i;

  // reader state
  rd_state_e rd_state_q, rd_state_d;
  class_e rd_cls_q, rd_cls_d;
  vpos_t rd_base_q, rd_base_d;
  vpos_t rd_next_q, rd_next_d;
  rsv_t rd_issued_q, rd_issued_d;
  rsv_t rd_rsv_q, rd_rsv_d;
  rsv_t rd_words_q, rd_words_d;
  logic rd_known_q, rd_known_d;
  logic be_idle_q, be_idle_d;
  vpos_t [1:0] read_ptr_q, read_ptr_d;
  vpos_t [1:0] release_q, release_d;
  rd_tag_t [ReadLatency-1:0] tag_q;
  rd_tag_t tag_d;
  bank_cmd_t rd_cmd_q, rd_cmd_d;

  // descriptor queue
  frame_desc_t [DescDepth-1:0] desc_q, desc_d;
  logic desc_wr_q, desc_wr_d;
  logic desc_rd_q, desc_rd_d;
  logic [1:0] desc_count_q, desc_count_d;

  // reader to descriptor queue
  logic desc_push;
  frame_desc_t desc_push_val;
  logic tail_update;
  logic tail_skip;
  logic tail_errored;
  rsv_t tail_words;
  len_t tail_len;
  logic reader_skip_evt;
  logic tail_start_now;

  // returned words
  header_t rd_hdr;
  frame_desc_t be_desc;
  logic final_errored;
  len_t final_len;
  logic closed_errored;
  len_t closed_len;
  logic hdr_back;
  logic data_back;
  logic [1:0] inflight;
  logic fifo_room;
  logic head_match;
  logic sched_avail;
  logic sched_waiting;
  logic be_avail;
  logic desc_room;
  logic desc_settled;
  logic desc_tail;
  vpos_t flush_ptr;

  // best-effort runs
  run_t be_ptr_run;
  run_t be_data_run;
  logic be_ptr_ready;
  logic be_data_ready;
  logic be_frame;
  logic be_ptr_load;
  logic be_hdr_issue;
  logic run_ready;
  logic next_written;

  // ring frame behind a reference
  logic ring_enter;
  logic ring_hdr_back;
  logic ring_started;
  logic ring_issue;
  logic ring_issue_hdr;
  bank_cmd_t ring_cmd;
  logic ring_active;
  logic ring_done;
  logic ring_ready;
  logic ring_peek;
  logic ring_peek_ok;
  logic ring_chain;
  logic peek_back;

  assign rd_hdr = header_t'(rd_data_i);

  // best-effort and ring frames alike, from their returned header
  assign be_desc = '{
          cls: ClassBestEffort,
          known: 1'b1,
          skip: 1'b0,
          started: 1'b0,
          refused: 1'b0,
          passed: 1'b0,
          errored: 1'b0,
          words: data_words(rd_hdr.len_bytes),
          len_bytes: rd_hdr.len_bytes,
          itime: rd_hdr.itime,
          age: AgeMax
      };
  assign final_errored = head_status_i.final_hdr.errored;
  assign final_len = head_status_i.final_hdr.len_bytes;
  assign closed_errored = rd_hdr.open ? final_errored : rd_hdr.errored;
  assign closed_len = rd_hdr.open ? final_len : rd_hdr.len_bytes;
  assign hdr_back = tag_q[ReadLatency-1].valid && tag_q[ReadLatency-1].header;
  assign data_back = tag_q[ReadLatency-1].valid && !tag_q[ReadLatency-1].header &&
      !tag_q[ReadLatency-1].peek;
  assign peek_back = tag_q[ReadLatency-1].valid && tag_q[ReadLatency-1].peek;

  always_comb begin
    inflight = '0;
    for (int unsigned i = 0; i < ReadLatency; i++) begin
      inflight += {1'b0, tag_q[i].valid && !tag_q[i].header && !tag_q[i].peek};
    end
  end

  assign fifo_room = (FifoCountW'(fifo_count_i) + FifoCountW'(inflight)) < FifoCountW'(FifoDepth);
  assign head_match = head_status_i.valid && (head_status_i.base == rd_base_q) &&
      (rd_cls_q == ClassScheduled) && (rd_state_q != RdIdle);
  assign sched_avail = vpos_ahead(sched_frontier_i, read_ptr_q[ClassScheduled]);

  // A reserved scheduled frame with its gate open would put a new best-effort frame back at
  // once, also in the cycle before the late frontier shows its header.
  assign sched_waiting = sched_open_i && vpos_ahead(sched_rsv_ptr_i, read_ptr_q[ClassScheduled]);
  assign be_avail = vpos_ahead(be_frontier_i, read_ptr_q[ClassBestEffort]) && be_ptr_ready;
  assign be_frame = (rd_state_q != RdIdle) && (rd_cls_q == ClassBestEffort);
  assign run_ready = (rd_cls_q == ClassScheduled) || be_data_ready;
  assign next_written = vpos_ahead(frontier[rd_cls_q], rd_next_q);
  assign desc_room = (desc_count_q < 2'(DescDepth));
  assign desc_tail = desc_wr_q - 1'b1;
  assign tail_start_now = start_i && (desc_count_q == 2'd1);
  assign flush_ptr = drop_i ? rd_base_q + VposW'(rd_rsv_q) : rd_base_q;

  // A new frame is read only behind frames that have started, so that a put-back only ever
  // concerns the last descriptor and the fifo holds nothing but its words.
  assign desc_settled = (desc_count_q == '0) || desc_q[desc_tail].started || desc_q[desc_tail].skip;

  // reader
  logic   hdr_issue;
  logic   data_issue;
  logic   skip_now;
  logic   read_frame;
  logic   read_limit_ok;
  logic   reader_free;
  vpos_t  issue_vpos;
  class_e issue_cls;

  assign reader_free = flush_i || ((rd_state_q == RdIdle) && desc_room && desc_settled);

  always_comb begin
    rd_state_d = rd_state_q;
    rd_cls_d = rd_cls_q;
    rd_base_d = rd_base_q;
    rd_next_d = rd_next_q;
    rd_issued_d = rd_issued_q;
    rd_rsv_d = rd_rsv_q;
    rd_words_d = rd_words_q;
    rd_known_d = rd_known_q;
    read_ptr_d = read_ptr_q;
    hdr_issue = 1'b0;
    data_issue = 1'b0;
    skip_now = 1'b0;
    issue_vpos = rd_base_q;
    issue_cls = rd_cls_q;
    desc_push = 1'b0;
    desc_push_val = '0;
    tail_update = 1'b0;
    tail_skip = 1'b0;
    tail_errored = 1'b0;
    tail_words = '0;
    tail_len = '0;
    reader_skip_evt = 1'b0;
    ring_enter = 1'b0;
    read_frame = 1'b0;
    read_limit_ok = 1'b0;
    release_d = release_q;
    be_ptr_load = 1'b0;

    unique case (rd_state_q)
      RdIdle: ;

      // header parse
      RdHeader: begin
        if (hdr_back) begin
          rd_rsv_d = rd_hdr.rsv_words;
          if ((rd_cls_q == ClassBestEffort) && rd_hdr.mcref) begin
            // a reference takes one word of the queue and sends the reader to the ring
            rd_rsv_d   = rsv_t'(1);
            ring_enter = !flush_i;
            rd_state_d = RdRing;
          end else if (rd_cls_q == ClassBestEffort) begin
            rd_known_d = 1'b1;
            rd_words_d = be_desc.words;
            desc_push = 1'b1;
            desc_push_val = be_desc;
            rd_state_d = RdData;
          end else if (!rd_hdr.open || (head_match && head_status_i.done)) begin
            rd_known_d = 1'b1;
            rd_words_d = data_words(closed_len);
            desc_push = 1'b1;
            desc_push_val = '{
                cls: ClassScheduled,
                known: 1'b1,
                skip: 1'b0,
                started: 1'b0,
                refused: 1'b0,
                passed: 1'b0,
                errored: closed_errored,
                words: data_words(closed_len),
                len_bytes: closed_len,
                itime: rd_hdr.itime,
                age: head_match ? age_inc(head_status_i.age) : AgeMax
            };
            if (closed_errored || (closed_len == '0)) begin
              skip_now = 1'b1;
              desc_push_val.skip = 1'b1;
              desc_push_val.words = rd_issued_q;
              reader_skip_evt = 1'b1;
            end else begin
              rd_state_d = RdData;
            end
          end else begin
            desc_push = 1'b1;
            desc_push_val = '{
                cls: ClassScheduled,
                known: 1'b0,
                skip: 1'b0,
                started: 1'b0,
                refused: 1'b0,
                passed: 1'b0,
                errored: 1'b0,
                words: rd_hdr.rsv_words - 1'b1,
                len_bytes: bound_bytes(rd_hdr.rsv_words),
                itime: rd_hdr.itime,
                age: age_inc(head_status_i.age)
            };
            rd_state_d = RdData;
          end
        end
      end

      // final status of a cut-through frame
      RdData: begin
        if (!rd_known_q && head_match && head_status_i.done) begin
          rd_known_d = 1'b1;
          rd_words_d = data_words(final_len);
          tail_update = 1'b1;
          tail_errored = final_errored;
          tail_words = data_words(final_len);
          tail_len = final_len;
          if ((final_errored || (final_len == '0)) && !tail_start_now &&
              !desc_q[desc_tail].started) begin
            skip_now = 1'b1;
            tail_skip = 1'b1;
            tail_words = rd_issued_q;
            reader_skip_evt = 1'b1;
          end
        end
      end

      // ring frame, its header parsed here and its words read by the ring reader
      RdRing: begin
        if (ring_hdr_back) begin
          rd_known_d = 1'b1;
          rd_words_d = be_desc.words;
          desc_push = 1'b1;
          desc_push_val = be_desc;
        end
        if (ring_done) begin
          read_ptr_d[ClassBestEffort] = rd_base_q + 1'b1;
          be_ptr_load = 1'b1;
          rd_state_d = RdIdle;
        end
        if (ring_chain) begin
          rd_base_d = rd_base_q + 1'b1;
          rd_next_d = rd_base_q + VposW'(2);
          rd_issued_d = '0;
          rd_rsv_d = rsv_t'(1);
          rd_known_d = 1'b0;
          rd_state_d = RdRing;
        end
      end

      default: begin
        rd_state_d = RdIdle;
      end
    endcase

    // data reads, speculative behind the head writer before the header is back
    read_frame = (rd_state_d == RdData) || ((rd_state_d == RdHeader) && (rd_state_q == RdHeader) &&
                                            (rd_cls_q == ClassScheduled));
    if (rd_known_d) begin
      read_limit_ok = rd_issued_q < rd_words_d;
    end else begin
      read_limit_ok = head_match && ((rd_rsv_d == '0) || (rd_issued_q < rd_rsv_d - 1'b1));
    end
    if (!flush_i && !skip_now && read_frame && read_limit_ok && fifo_room && run_ready &&
        next_written) begin
      data_issue  = 1'b1;
      issue_vpos  = rd_next_q;
      rd_next_d   = rd_next_q + 1'b1;
      rd_issued_d = rd_issued_q + 1'b1;
    end

    // frame boundary
    if (skip_now || ((rd_state_d == RdData) && rd_known_d && (rd_issued_d == rd_words_d))) begin
      read_ptr_d[rd_cls_q] = rd_base_q + VposW'(rd_rsv_d);
      be_ptr_load = (rd_cls_q == ClassBestEffort);
      rd_state_d = RdIdle;
    end

    // put back or drop the head frame
    if (flush_i) begin
      desc_push = 1'b0;
      tail_update = 1'b0;
      reader_skip_evt = 1'b0;
      read_ptr_d[rd_cls_q] = flush_ptr;
      be_ptr_load = (rd_cls_q == ClassBestEffort);
      rd_state_d = RdIdle;
    end

    // next frame, scheduled first while its gate is open
    if (reader_free) begin
      if (sched_avail && sched_open_i) begin
        hdr_issue = 1'b1;
        issue_cls = ClassScheduled;
      end else if (be_avail && !flush_i && !sched_waiting) begin
        hdr_issue = 1'b1;
        issue_cls = ClassBestEffort;
      end
      if (hdr_issue) begin
        issue_vpos = read_ptr_q[issue_cls];
        rd_cls_d = issue_cls;
        rd_base_d = issue_vpos;
        rd_next_d = issue_vpos + 1'b1;
        rd_issued_d = '0;
        rd_rsv_d = '0;
        rd_known_d = 1'b0;
        rd_state_d = RdHeader;
      end
    end

    // release holds the header of every frame that has not started, and passes a reference
    // together with the clear of its descriptor bit
    for (int unsigned c = 0; c < 2; c++) begin
      if ((class_e'(c) == ClassBestEffort) && (ring_done || (flush_i && drop_i && ring_active))) begin
        release_d[c] = rd_base_q + 1'b1;
      end else if (((rd_state_q != RdIdle) || !desc_settled) && (rd_cls_q == class_e'(c))) begin
        release_d[c] = rd_base_q;
      end else if (vpos_not_behind(frontier[c], read_ptr_q[c])) begin
        release_d[c] = read_ptr_q[c];
      end else begin
        release_d[c] = release_q[c];
      end
    end
  end

  // read command, best effort through its run
  assign be_hdr_issue = hdr_issue && (issue_cls == ClassBestEffort);

  always_comb begin
    rd_cmd_d = '0;
    if (ring_issue) begin
      rd_cmd_d = ring_cmd;
    end else if (ring_peek) begin
      rd_cmd_d = run_place(queue_of(ClassBestEffort, port_t'(Port)), be_data_run, rd_next_q);
    end else if (hdr_issue || data_issue) begin
      if (issue_cls == ClassScheduled) begin
        rd_cmd_d.en   = 1'b1;
        rd_cmd_d.bank = fixed_bank(queue_of(ClassScheduled, port_t'(Port)), issue_vpos);
        rd_cmd_d.row  = fixed_row(issue_vpos);
      end else begin
        rd_cmd_d = run_place(queue_of(ClassBestEffort, port_t'(Port)),
                             hdr_issue ? be_ptr_run : be_data_run, issue_vpos);
      end
    end
    tag_d = '{
        valid: hdr_issue || data_issue || ring_issue || ring_peek,
        header: hdr_issue || ring_issue_hdr,
        peek: ring_peek
    };
  end

  // ring reader
  assign ring_hdr_back = hdr_back && (rd_state_q == RdRing);
  assign ring_started = (desc_count_q != '0) && desc_q[desc_tail].started;
  assign ring_peek_ok = (rd_state_q == RdRing) && vpos_ahead(
      be_frontier_i, rd_next_q
  ) && be_data_ready;

  mtm_egress_ring #(
      .Port(Port)
  ) u_ring (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_size_i    (ring_size_i),
      .ring_frontier_i(ring_frontier_i),
      .enter_i        (ring_enter),
      .ref_i          (rd_data_i),
      .hdr_back_i     (ring_hdr_back),
      .hdr_i          (rd_data_i),
      .fifo_room_i    (fifo_room),
      .flush_i        (flush_i),
      .drop_i         (drop_i),
      .started_i      (ring_started),
      .peek_ok_i      (ring_peek_ok),
      .peek_back_i    (peek_back),
      .hold_i         (sched_avail && sched_open_i),
      .issue_o        (ring_issue),
      .issue_hdr_o    (ring_issue_hdr),
      .cmd_o          (ring_cmd),
      .active_o       (ring_active),
      .done_o         (ring_done),
      .peek_o         (ring_peek),
      .chain_o        (ring_chain),
      .ready_o        (ring_ready),
      .desc_clear_o   (desc_clear_o)
  );

  mtm_egress_runs u_runs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .detour_i     (be_detour_i),
      .link_i       (link_i),
      .idle_return_i(be_idle_return_i),
      .ptr_i        (read_ptr_q[ClassBestEffort]),
      .ptr_load_i   (be_ptr_load),
      .hdr_issue_i  (be_hdr_issue),
      .frame_i      (be_frame),
      .base_i       (rd_base_q),
      .next_i       (rd_next_q),
      .data_issue_i (data_issue),
      .chain_i      (ring_chain),
      .release_i    (release_q[ClassBestEffort]),
      .release_new_i(release_d[ClassBestEffort]),
      .ptr_run_o    (be_ptr_run),
      .ptr_ready_o  (be_ptr_ready),
      .data_run_o   (be_data_run),
      .data_ready_o (be_data_ready),
      .read_evt_o   (be_read_evt_o)
  );

  // descriptor queue
  always_comb begin
    desc_d = desc_q;
    desc_wr_d = desc_wr_q;
    desc_rd_d = desc_rd_q;
    desc_count_d = desc_count_q;

    for (int unsigned i = 0; i < DescDepth; i++) begin
      desc_d[i].age = age_inc(desc_q[i].age);
    end
    if (refuse_i) begin
      desc_d[desc_rd_q].refused = 1'b1;
    end
    if (pass_i) begin
      desc_d[desc_rd_q].passed = 1'b1;
    end
    if (start_i) begin
      desc_d[desc_rd_q].started = 1'b1;
    end
    if (tail_update) begin
      desc_d[desc_tail].known = 1'b1;
      desc_d[desc_tail].words = tail_words;
      desc_d[desc_tail].len_bytes = tail_len;
      desc_d[desc_tail].errored = tail_errored;
      desc_d[desc_tail].skip = tail_skip;
    end
    if (desc_push) begin
      desc_d[desc_wr_q] = desc_push_val;
      desc_wr_d = desc_wr_q + 1'b1;
    end
    if (pop_i) begin
      desc_rd_d = desc_rd_q + 1'b1;
    end
    desc_count_d = desc_count_q + 2'(desc_push) - 2'(pop_i);
    if (flush_i) begin
      desc_rd_d = desc_wr_q;
      desc_count_d = '0;
    end
  end

  // idle best-effort queue, nothing read, queued or held
  always_comb begin
    logic queued;
    queued = 1'b0;
    for (int unsigned i = 0; i < DescDepth; i++) begin
      if ((2'(i) < desc_count_d) && (desc_d[desc_rd_d+1'(i)].cls == ClassBestEffort)) begin
        queued = 1'b1;
      end
    end
    be_idle_d = !queued && !((rd_state_d != RdIdle) && (rd_cls_d == ClassBestEffort)) &&
        (read_ptr_d[ClassBestEffort] == release_d[ClassBestEffort]);
  end

  // registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RdIdle;
      rd_cls_q <= ClassBestEffort;
      rd_base_q <= '0;
      rd_next_q <= '0;
      rd_issued_q <= '0;
      rd_rsv_q <= '0;
      rd_words_q <= '0;
      rd_known_q <= 1'b0;
      be_idle_q <= 1'b0;
      read_ptr_q <= '0;
      release_q <= '0;
      tag_q <= '0;
      rd_cmd_q <= '0;
      desc_q <= '0;
      desc_wr_q <= 1'b0;
      desc_rd_q <= 1'b0;
      desc_count_q <= '0;
    end else begin
      rd_state_q <= rd_state_d;
      rd_cls_q <= rd_cls_d;
      rd_base_q <= rd_base_d;
      rd_next_q <= rd_next_d;
      rd_issued_q <= rd_issued_d;
      rd_rsv_q <= rd_rsv_d;
      rd_words_q <= rd_words_d;
      rd_known_q <= rd_known_d;
      be_idle_q <= be_idle_d;
      read_ptr_q <= read_ptr_d;
      release_q <= release_d;
      if (flush_i) begin
        tag_q <= {{(ReadLatency - 1) {rd_tag_t'('0)}}, tag_d};
      end else begin
        tag_q <= {tag_q[ReadLatency-2:0], tag_d};
      end
      rd_cmd_q <= rd_cmd_d;
      desc_q <= desc_d;
      desc_wr_q <= desc_wr_d;
      desc_rd_q <= desc_rd_d;
      desc_count_q <= desc_count_d;
    end
  end

  // outputs
  always_comb begin
    vpos_t filled;
    filled = be_frontier_i - rd_base_q;
    if (rd_state_q == RdRing) begin
      be_complete_o = ring_ready;
    end else begin
      be_complete_o = !filled[VposW-1] && (filled >= VposW'(rd_rsv_q));
    end
  end

  assign rd_cmd_o = rd_cmd_q;
  assign be_release_o = release_q[ClassBestEffort];
  assign sched_release_o = release_q[ClassScheduled];
  assign word_valid_o = data_back;
  assign skip_o = reader_skip_evt;
  assign head_o = desc_q[desc_rd_q];
  assign desc_count_o = desc_count_q;
  assign be_reading_o = be_frame;
  assign be_idle_o = be_idle_q;
  assign sched_queued_o = vpos_ahead(sched_rsv_ptr_i, read_ptr_q[ClassScheduled]);
  assign frame_base_o = rd_base_q;
  assign frame_issued_o = rd_issued_q;

  // reads stay behind the frontier
  `MTM_ASSERT(a_read_behind_frontier, hdr_issue || data_issue |-> vpos_ahead(frontier[issue_cls],
                                                                             issue_vpos))
  `MTM_ASSERT(a_one_read, $onehot0({hdr_issue, data_issue, ring_issue, ring_peek}))
  `MTM_ASSERT(a_peek_behind_frontier, ring_peek |-> vpos_ahead(be_frontier_i, rd_next_q))
  `MTM_ASSERT(a_ring_in_ring_state, ring_issue || ring_done |-> rd_state_q == RdRing)
  `MTM_ASSERT(a_ring_state_active, (rd_state_q == RdRing) |-> ring_active)
  `MTM_ASSERT(a_sched_read_open, hdr_issue && (issue_cls == ClassScheduled) |-> sched_open_i)
  `MTM_ASSERT_KNOWN(a_header_known, hdr_back ? rd_data_i : '0)
  `MTM_ASSERT(a_sched_header, hdr_back && (rd_cls_q == ClassScheduled) |-> !rd_hdr.mcref)
  // The frontier and the head writer arrive equally late, so an open header read behind the
  // frontier comes back while its frame is still the head writer.
  `MTM_ASSERT(
      a_open_header_head,
      hdr_back && (rd_state_q == RdHeader) && (rd_cls_q == ClassScheduled) && rd_hdr.open |-> head_match)
  `MTM_ASSERT(a_be_data_in_run, data_issue && (rd_cls_q == ClassBestEffort) |-> be_data_ready)
  `MTM_ASSERT(a_be_idle_return, be_idle_return_i |-> be_idle_o && !be_frame)

  // fifo and descriptor bounds
  `MTM_ASSERT(a_fifo_reserved,
              FifoCountW'(fifo_count_i) + FifoCountW'(inflight) <= FifoCountW'(FifoDepth))
  `MTM_ASSERT(a_desc_no_overflow, desc_push |-> desc_count_q < 2'(DescDepth))
  `MTM_ASSERT(a_desc_no_underflow, pop_i |-> desc_count_q != '0)

  // put-back and release
  `MTM_ASSERT(
      a_flush_one_frame,
      flush_i && (desc_count_q != '0) |-> (desc_count_q == 2'd1) && !head_o.started && !head_o.skip && (head_o.cls == rd_cls_q))
  `MTM_ASSERT(a_be_release_frontier, vpos_not_behind(be_frontier_i, be_release_o))
  `MTM_ASSERT(a_sched_release_frontier, vpos_not_behind(sched_frontier_i, sched_release_o))
  `MTM_ASSERT(a_be_release_rsv, vpos_not_behind(be_rsv_ptr_i, be_release_o))
  `MTM_ASSERT(a_sched_release_rsv, vpos_not_behind(sched_rsv_ptr_i, sched_release_o))
  `MTM_ASSERT(a_final_not_short, tail_update && !tail_skip |-> rd_issued_q <= tail_words)

endmodule
