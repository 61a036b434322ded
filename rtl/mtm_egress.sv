`include "mtm_assert.svh"

module mtm_egress
  import mtm_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         enable_i,
    input  vpos_t        be_frontier_i,
    input  vpos_t        sched_frontier_i,
    input  vpos_t        be_rsv_ptr_i,
    input  vpos_t        sched_rsv_ptr_i,
    input  head_status_t head_status_i,
    output vpos_t        be_release_o,
    output vpos_t        sched_release_o,
    output bank_cmd_t    rd_cmd_o,
    input  word_t        rd_data_i,
    output gate_query_t  gate_query_o,
    // be_fits already judges the best-effort gate at the first-beat cycle, so be_open is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_status_t gate_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output tx_start_t    tx_start_o,
    output logic         m_tvalid_o,
    input  logic         m_tready_i,
    output word_t        m_tdata_o,
    output keep_t        m_tkeep_o,
    output logic         m_tlast_o,
    output egr_user_t    m_tuser_o,
    output egr_evt_t     evt_o
);

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned ReadLatency = 3;
  localparam int unsigned DescDepth = 2;
  localparam int unsigned PaceLag = 1;
  localparam int unsigned PaceW = AgeW + 8;
  localparam int unsigned PaceStep = 125;
  localparam int unsigned PaceOffset = 2 + PaceLag;
  localparam age_t AgeMax = '1;
  localparam age_t DecideAge = age_t'(CtStartAge - 1);
  localparam int unsigned ReopenLatency = 8;
  localparam int unsigned OpenAgeW = $clog2(ReopenLatency);
  localparam logic [OpenAgeW-1:0] OpenDecide = OpenAgeW'(ReopenLatency - 1);

  typedef enum logic [1:0] {
    RdIdle,
    RdHeader,
    RdReread,
    RdData
  } rd_state_e;

  typedef struct packed {
    logic valid;
    logic header;
  } rd_tag_t;

  typedef struct packed {
    class_e cls;
    logic   known;
    logic   skip;
    logic   started;
    logic   refused;
    logic   passed;
    logic   errored;
    rsv_t   words;
    len_t   len_bytes;
    itime_t itime;
    age_t   age;
  } frame_desc_t;

  // helpers
  function automatic logic vpos_ahead(vpos_t a, vpos_t b);
    vpos_t diff;
    diff = a - b;
    return (diff != '0) && !diff[VposW-1];
  endfunction

  function automatic logic vpos_not_behind(vpos_t a, vpos_t b);
    vpos_t diff;
    diff = a - b;
    return !diff[VposW-1];
  endfunction

  function automatic rsv_t data_words(len_t len_bytes);
    return rsv_t'(len_bytes[LenW-1:2]) + rsv_t'(len_bytes[1:0] != 2'd0);
  endfunction

  function automatic age_t age_inc(age_t age);
    return (age == AgeMax) ? age : age + 1'b1;
  endfunction

  function automatic len_t bound_bytes(rsv_t rsv_words);
    return {rsv_words - 1'b1, 2'b00};
  endfunction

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
  itime_t rd_itime_q, rd_itime_d;
  vpos_t [1:0] read_ptr_q, read_ptr_d;
  vpos_t [1:0] release_q, release_d;
  rd_tag_t [ReadLatency-1:0] tag_q;
  rd_tag_t tag_d;
  bank_cmd_t rd_cmd_q, rd_cmd_d;
  gate_query_t query_q, query_d;

  // descriptor queue and output
  frame_desc_t [DescDepth-1:0] desc_q, desc_d;
  logic desc_wr_q, desc_wr_d;
  logic desc_rd_q, desc_rd_d;
  logic [1:0] desc_count_q, desc_count_d;
  rsv_t out_beat_q, out_beat_d;
  logic tx_start_q;
  logic asked_q;
  logic [OpenAgeW-1:0] open_age_q, open_age_d;

  // egress fifo
  logic fifo_flush;
  logic fifo_push;
  logic fifo_pop;
  logic fifo_valid;
  word_t fifo_data;
  logic [FifoCountW-1:0] fifo_count;

  // reader to descriptor queue
  logic desc_push;
  frame_desc_t desc_push_val;
  logic tail_update;
  logic tail_skip;
  logic tail_errored;
  rsv_t tail_words;
  len_t tail_len;
  logic reader_skip_evt;

  // output to descriptor queue
  logic out_start;
  logic out_refuse;
  logic out_pass;
  logic desc_pop;
  logic tail_start_now;

  // returned words
  header_t rd_hdr;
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
  logic be_complete;
  logic desc_tail;

  assign rd_hdr = header_t'(rd_data_i);
  assign final_errored = head_status_i.final_hdr.errored;
  assign final_len = head_status_i.final_hdr.len_bytes;
  assign closed_errored = rd_hdr.open ? final_errored : rd_hdr.errored;
  assign closed_len = rd_hdr.open ? final_len : rd_hdr.len_bytes;
  assign hdr_back = tag_q[ReadLatency-1].valid && tag_q[ReadLatency-1].header;
  assign data_back = tag_q[ReadLatency-1].valid && !tag_q[ReadLatency-1].header;

  always_comb begin
    inflight = '0;
    for (int unsigned i = 0; i < ReadLatency; i++) begin
      inflight += {1'b0, tag_q[i].valid && !tag_q[i].header};
    end
  end

  assign fifo_room = (FifoCountW'(fifo_count) + FifoCountW'(inflight)) < FifoCountW'(FifoDepth);
  assign head_match = head_status_i.valid && (head_status_i.base == rd_base_q) &&
      (rd_cls_q == ClassScheduled) && (rd_state_q != RdIdle);
  assign sched_avail = vpos_ahead(sched_frontier_i, read_ptr_q[ClassScheduled]);
  assign sched_waiting = gate_status_i.sched_open && vpos_ahead(
      sched_rsv_ptr_i, read_ptr_q[ClassScheduled]
  );
  assign be_avail = vpos_ahead(be_frontier_i, read_ptr_q[ClassBestEffort]);
  assign desc_room = (desc_count_q < 2'(DescDepth));
  assign desc_tail = desc_wr_q - 1'b1;

  // A new frame is read only behind frames that have started, so that a put-back only ever
  // concerns the last descriptor and the fifo holds nothing but its words.
  assign desc_settled = (desc_count_q == '0) || desc_q[desc_tail].started || desc_q[desc_tail].skip;

  always_comb begin
    vpos_t filled;
    filled = be_frontier_i - rd_base_q;
    be_complete = !filled[VposW-1] && (filled >= VposW'(rd_rsv_q));
  end

  // head frame decisions
  frame_desc_t head;
  logic head_valid;
  logic head_alone;
  logic out_free;
  logic underrun_now;
  logic be_pending;
  logic be_asked;
  logic be_start;
  logic be_drop;
  logic preempt;
  logic put_back;
  logic flush;
  vpos_t flush_ptr;

  assign head = desc_q[desc_rd_q];
  assign head_valid = (desc_count_q != '0);
  assign head_alone = (desc_count_q == 2'd1) && !head.started && !head.skip;

  assign be_pending = (head_alone && (head.cls == ClassBestEffort)) ||
      ((desc_count_q == '0) && (rd_state_q != RdIdle) && (rd_cls_q == ClassBestEffort));
  assign be_asked = asked_q && head_alone && (head.cls == ClassBestEffort);
  assign be_start = be_asked && gate_status_i.be_fits && !gate_status_i.be_never_fits && enable_i;
  assign be_drop = be_asked && gate_status_i.be_never_fits;
  assign preempt = be_pending && sched_waiting && !be_start && !be_drop;
  assign put_back = head_alone && (head.cls == ClassScheduled) && (head.age >= DecideAge) &&
      !gate_status_i.sched_open;
  assign flush = preempt || put_back || be_drop;
  assign flush_ptr = be_drop ? rd_base_q + VposW'(rd_rsv_q) : rd_base_q;

  // reader
  logic   hdr_issue;
  logic   data_issue;
  logic   skip_now;
  logic   read_frame;
  logic   read_limit_ok;
  logic   reader_free;
  vpos_t  issue_vpos;
  class_e issue_cls;

  assign reader_free = flush || ((rd_state_q == RdIdle) && desc_room && desc_settled);

  always_comb begin
    rd_state_d = rd_state_q;
    rd_cls_d = rd_cls_q;
    rd_base_d = rd_base_q;
    rd_next_d = rd_next_q;
    rd_issued_d = rd_issued_q;
    rd_rsv_d = rd_rsv_q;
    rd_words_d = rd_words_q;
    rd_known_d = rd_known_q;
    rd_itime_d = rd_itime_q;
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
    read_frame = 1'b0;
    read_limit_ok = 1'b0;
    release_d = release_q;

    unique case (rd_state_q)
      RdIdle: ;

      RdReread: begin
        hdr_issue  = 1'b1;
        rd_state_d = RdHeader;
      end

      // header parse
      RdHeader: begin
        if (hdr_back) begin
          rd_rsv_d   = rd_hdr.rsv_words;
          rd_itime_d = rd_hdr.itime;
          if (rd_cls_q == ClassBestEffort) begin
            rd_known_d = 1'b1;
            rd_words_d = data_words(rd_hdr.len_bytes);
            desc_push = 1'b1;
            desc_push_val = '{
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
          end else if (head_match) begin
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
          end else begin
            // The rewrite landed while the open header was in flight, so fetch it again.
            rd_state_d = RdReread;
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
    if (!flush && !skip_now && read_frame && read_limit_ok && fifo_room && vpos_ahead(
            frontier[rd_cls_q], rd_next_q
        )) begin
      data_issue  = 1'b1;
      issue_vpos  = rd_next_q;
      rd_next_d   = rd_next_q + 1'b1;
      rd_issued_d = rd_issued_q + 1'b1;
    end

    // frame boundary
    if (skip_now || ((rd_state_d == RdData) && rd_known_d && (rd_issued_d == rd_words_d))) begin
      read_ptr_d[rd_cls_q] = rd_base_q + VposW'(rd_rsv_d);
      rd_state_d = RdIdle;
    end

    // put back or drop the head frame
    if (flush) begin
      desc_push = 1'b0;
      tail_update = 1'b0;
      reader_skip_evt = 1'b0;
      read_ptr_d[rd_cls_q] = flush_ptr;
      rd_state_d = RdIdle;
    end

    // next frame, scheduled first while its gate is open
    if (reader_free) begin
      if (sched_avail && gate_status_i.sched_open) begin
        hdr_issue = 1'b1;
        issue_cls = ClassScheduled;
      end else if (be_avail && !flush) begin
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

    // release holds the header of every frame that has not started
    for (int unsigned c = 0; c < 2; c++) begin
      if (((rd_state_q != RdIdle) || !desc_settled) && (rd_cls_q == class_e'(c))) begin
        release_d[c] = rd_base_q;
      end else if (vpos_not_behind(frontier[c], read_ptr_q[c])) begin
        release_d[c] = read_ptr_q[c];
      end else begin
        release_d[c] = release_q[c];
      end
    end
  end

  // read command
  always_comb begin
    rd_cmd_d = '0;
    if (hdr_issue || data_issue) begin
      rd_cmd_d.en   = 1'b1;
      rd_cmd_d.bank = fixed_bank(queue_of(issue_cls, port_t'(Port)), issue_vpos);
      rd_cmd_d.row  = fixed_row(issue_vpos);
    end
    tag_d = '{valid: hdr_issue || data_issue, header: hdr_issue};
  end

  // egress fifo
  assign fifo_flush = flush;
  assign fifo_push  = data_back && !flush;

  mtm_egress_fifo #(
      .Depth(FifoDepth),
      .Width(WordBits)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(fifo_flush),
      .push_i (fifo_push),
      .data_i (rd_data_i),
      .pop_i  (fifo_pop),
      .valid_o(fifo_valid),
      .data_o (fifo_data),
      .count_o(fifo_count)
  );

  // best-effort query
  always_comb begin
    query_d = '{valid: 1'b0, len_bytes: head.len_bytes};
    if (head_alone && (head.cls == ClassBestEffort) && be_complete && fifo_valid && !m_tvalid_o &&
        enable_i && !tx_start_o.valid && !tx_start_q && !flush && !be_start) begin
      query_d.valid = 1'b1;
    end
  end

  // start check
  logic beat_ok;
  logic beat_last;
  logic pace_ok;
  logic start_window;
  logic pace_first;
  logic out_load;
  logic [OpenAgeW-1:0] open_age;
  rsv_t beat_next;
  logic [PaceW-1:0] pace_words;
  logic [PaceW-1:0] written_words;

  assign beat_next = out_beat_q + 1'b1;
  assign beat_ok = fifo_valid && (head.known || (rd_issued_q > beat_next));
  assign beat_last = head.known && (beat_next == head.words);
  assign open_age = gate_status_i.sched_open ? open_age_q : '0;
  assign open_age_d = !gate_status_i.sched_open ? '0 :
      (open_age_q == OpenDecide) ? open_age_q : open_age_q + 1'b1;

  // A line-rate writer with the late second word has 1 + floor(125 * (age - 2) / 256) data words
  // behind the frontier, and the check allows it PaceLag cycles of write retries.
  always_comb begin
    logic [PaceW-1:0] elapsed;
    logic [PaceW-1:0] scaled;
    vpos_t filled;
    elapsed = PaceW'(head.age) - PaceW'(PaceOffset);
    scaled  = elapsed * PaceW'(PaceStep);
    if (head.age < age_t'(PaceOffset)) begin
      pace_words = '0;
    end else begin
      pace_words = (scaled >> 8) + 1'b1;
    end
    filled = sched_frontier_i - rd_base_q;
    if (filled[VposW-1] || (filled == '0)) begin
      written_words = '0;
    end else begin
      written_words = PaceW'(filled - 1'b1);
    end
  end

  // A frame whose gate opened while it waited starts ReopenLatency cycles after the opening, the
  // time a header and first word read take when nothing was fetched before.
  assign pace_ok = (written_words >= pace_words);
  assign start_window = head_valid && (head.cls == ClassScheduled) && !head.started &&
      !head.skip && out_free && enable_i && gate_status_i.sched_open &&
      (head.age >= DecideAge) && (open_age == OpenDecide);
  assign pace_first = start_window && !head.known && !head.passed && !head.refused;

  always_comb begin
    out_start  = 1'b0;
    out_refuse = 1'b0;
    out_pass   = 1'b0;
    out_load   = 1'b0;
    fifo_pop   = 1'b0;
    desc_pop   = 1'b0;
    out_beat_d = out_beat_q;

    if (head_valid && !flush) begin
      if (head.skip) begin
        // drain a skipped frame, words still in flight included
        if (out_beat_q == head.words) begin
          desc_pop   = 1'b1;
          out_beat_d = '0;
        end else if (fifo_valid) begin
          fifo_pop   = 1'b1;
          out_beat_d = beat_next;
        end
      end else if (head.started) begin
        out_load = out_free && beat_ok;
      end else if (head.cls == ClassBestEffort) begin
        out_start = be_start;
      end else if (start_window) begin
        out_start  = beat_ok && (head.known || head.passed || (pace_first && pace_ok));
        out_pass   = pace_first && pace_ok;
        out_refuse = pace_first && !pace_ok;
      end
    end

    if (out_start) begin
      out_load = 1'b1;
    end
    if (out_load) begin
      fifo_pop   = 1'b1;
      out_beat_d = beat_next;
      if (beat_last) begin
        desc_pop   = 1'b1;
        out_beat_d = '0;
      end
    end
    if (flush) begin
      out_beat_d = '0;
    end
  end

  assign tail_start_now = out_start && (desc_count_q == 2'd1);

  mtm_egress_out u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (out_load),
      .first_i     (out_start),
      .last_i      (beat_last),
      .data_i      (fifo_data),
      .cls_i       (head.cls),
      .len_bytes_i (head.len_bytes),
      .itime_i     (head.itime),
      .errored_i   (head.errored),
      .too_long_i  (be_drop),
      .ct_skipped_i(reader_skip_evt),
      .free_o      (out_free),
      .underrun_o  (underrun_now),
      .tx_start_o  (tx_start_o),
      .m_tvalid_o  (m_tvalid_o),
      .m_tready_i  (m_tready_i),
      .m_tdata_o   (m_tdata_o),
      .m_tkeep_o   (m_tkeep_o),
      .m_tlast_o   (m_tlast_o),
      .m_tuser_o   (m_tuser_o),
      .evt_o       (evt_o)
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
    if (out_refuse) begin
      desc_d[desc_rd_q].refused = 1'b1;
    end
    if (out_pass) begin
      desc_d[desc_rd_q].passed = 1'b1;
    end
    if (out_start) begin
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
    if (desc_pop) begin
      desc_rd_d = desc_rd_q + 1'b1;
    end
    desc_count_d = desc_count_q + 2'(desc_push) - 2'(desc_pop);
    if (flush) begin
      desc_rd_d = desc_wr_q;
      desc_count_d = '0;
    end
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
      rd_itime_q <= '0;
      read_ptr_q <= '0;
      release_q <= '0;
      tag_q <= '0;
      rd_cmd_q <= '0;
      query_q <= '0;
      desc_q <= '0;
      desc_wr_q <= 1'b0;
      desc_rd_q <= 1'b0;
      desc_count_q <= '0;
      out_beat_q <= '0;
      tx_start_q <= 1'b0;
      asked_q <= 1'b0;
      open_age_q <= '0;
    end else begin
      rd_state_q <= rd_state_d;
      rd_cls_q <= rd_cls_d;
      rd_base_q <= rd_base_d;
      rd_next_q <= rd_next_d;
      rd_issued_q <= rd_issued_d;
      rd_rsv_q <= rd_rsv_d;
      rd_words_q <= rd_words_d;
      rd_known_q <= rd_known_d;
      rd_itime_q <= rd_itime_d;
      read_ptr_q <= read_ptr_d;
      release_q <= release_d;
      if (flush) begin
        tag_q <= {{(ReadLatency - 1) {rd_tag_t'('0)}}, tag_d};
      end else begin
        tag_q <= {tag_q[ReadLatency-2:0], tag_d};
      end
      rd_cmd_q <= rd_cmd_d;
      query_q <= query_d;
      desc_q <= desc_d;
      desc_wr_q <= desc_wr_d;
      desc_rd_q <= desc_rd_d;
      desc_count_q <= desc_count_d;
      out_beat_q <= out_beat_d;
      tx_start_q <= tx_start_o.valid;
      asked_q <= query_q.valid && !flush;
      open_age_q <= open_age_d;
    end
  end

  // outputs
  assign rd_cmd_o = rd_cmd_q;
  assign be_release_o = release_q[ClassBestEffort];
  assign sched_release_o = release_q[ClassScheduled];
  assign gate_query_o = query_q;

  // reads stay behind the frontier
  `MTM_ASSERT(a_read_behind_frontier, hdr_issue || data_issue |-> vpos_ahead(frontier[issue_cls],
                                                                             issue_vpos))
  `MTM_ASSERT(a_one_read, !(hdr_issue && data_issue))
  `MTM_ASSERT(a_sched_read_open,
              hdr_issue && (issue_cls == ClassScheduled) |-> gate_status_i.sched_open)
  `MTM_ASSERT_KNOWN(a_header_known, hdr_back ? rd_data_i : '0)
  `MTM_ASSERT(a_unicast_header, hdr_back |-> !rd_hdr.mcref)

  // fifo and descriptor bounds
  `MTM_ASSERT(a_fifo_reserved,
              FifoCountW'(fifo_count) + FifoCountW'(inflight) <= FifoCountW'(FifoDepth))
  `MTM_ASSERT(a_desc_no_overflow, desc_push |-> desc_count_q < 2'(DescDepth))
  `MTM_ASSERT(a_desc_no_underflow, desc_pop |-> head_valid)
  `MTM_ASSERT(a_fifo_frame_only, fifo_pop |-> head_valid)

  // best-effort query and start
  `MTM_ASSERT(a_query_blank, tx_start_o.valid |=> !gate_query_o.valid ##1 !gate_query_o.valid)
  `MTM_ASSERT(a_query_idle, gate_query_o.valid |-> !m_tvalid_o && fifo_valid && head_alone)
  `MTM_ASSERT(a_be_start_ready,
              be_start |-> out_free && beat_ok && head_alone && (head.cls == ClassBestEffort))
  `MTM_ASSERT(a_be_start_presented, be_start |=> m_tvalid_o)

  // put-back and release
  `MTM_ASSERT(a_flush_one_frame, flush && head_valid |-> head_alone && (head.cls == rd_cls_q))
  `MTM_ASSERT(a_put_back_held, put_back |-> (release_q[ClassScheduled] == rd_base_q))
  `MTM_ASSERT(a_be_release_frontier, vpos_not_behind(be_frontier_i, be_release_o))
  `MTM_ASSERT(a_sched_release_frontier, vpos_not_behind(sched_frontier_i, sched_release_o))
  `MTM_ASSERT(a_be_release_rsv, vpos_not_behind(be_rsv_ptr_i, be_release_o))
  `MTM_ASSERT(a_sched_release_rsv, vpos_not_behind(sched_rsv_ptr_i, sched_release_o))
  `MTM_ASSERT(a_final_not_short, tail_update && !tail_skip |-> rd_issued_q <= tail_words)

  // start only at or after the cut-through start age
  `MTM_ASSERT(a_sched_start_age,
              out_start && (head.cls == ClassScheduled) |-> head.age >= DecideAge)
  `MTM_ASSERT(a_sched_start_open,
              out_start && (head.cls == ClassScheduled) |-> gate_status_i.sched_open)
  `MTM_ASSERT(a_underrun_in_frame, underrun_now |-> head_valid && head.started)

endmodule
