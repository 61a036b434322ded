`include "mtm_assert.svh"

module mtm_egress
  import mtm_pkg::*;
  import mtm_egress_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           enable_i,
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
    output vpos_t                          be_release_o,
    output vpos_t                          sched_release_o,
    output bank_cmd_t                      rd_cmd_o,
    input  word_t                          rd_data_i,
    output gate_query_t                    gate_query_o,
    // be_fits already judges the best-effort gate at the first-beat cycle, so be_open is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_status_t                   gate_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output tx_start_t                      tx_start_o,
    output logic                           m_tvalid_o,
    input  logic                           m_tready_i,
    output word_t                          m_tdata_o,
    output keep_t                          m_tkeep_o,
    output logic                           m_tlast_o,
    output egr_user_t                      m_tuser_o,
    output egr_evt_t                       evt_o
);

  localparam int unsigned FifoDepth = RingBufWords;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned PaceLag = 1;
  localparam int unsigned PaceW = AgeW + 8;
  localparam int unsigned PaceStep = 125;
  localparam int unsigned PaceOffset = 2 + PaceLag;
  localparam int unsigned ReopenLatency = 8;
  localparam int unsigned OpenAgeW = $clog2(ReopenLatency);
  localparam logic [OpenAgeW-1:0] OpenDecide = OpenAgeW'(ReopenLatency - 1);
  localparam age_t DecideAge = age_t'(CtStartAge - 1);

  // output side state
  gate_query_t query_q, query_d;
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

  // reader
  logic word_valid;
  logic reader_skip_evt;
  frame_desc_t head;
  logic [1:0] desc_count;
  logic be_reading;
  logic be_complete;
  logic sched_queued;
  vpos_t frame_base;
  rsv_t frame_issued;

  // output to descriptor queue
  logic out_start;
  logic out_refuse;
  logic out_pass;
  logic desc_pop;

  // head frame decisions
  logic head_valid;
  logic head_alone;
  logic sched_waiting;
  logic out_free;
  logic underrun_now;
  logic be_pending;
  logic be_asked;
  logic be_start;
  logic be_drop;
  logic preempt;
  logic put_back;
  logic flush;

  // The reader takes the frontiers and the head writer a cycle late, which keeps the reserve's
  // search for the oldest write off its read paths. A late frontier only holds reads back. The
  // head writer's age is advanced to the cycle it is used in. The start check below uses the
  // frontier of its own cycle.
  vpos_t be_frontier_q;
  vpos_t sched_frontier_q;
  ring_vpos_t ring_frontier_q;
  head_status_t head_status_aged;
  head_status_t head_status_q;

  always_comb begin
    head_status_aged = head_status_i;
    head_status_aged.age = age_inc(head_status_i.age);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      be_frontier_q <= '0;
      sched_frontier_q <= '0;
      ring_frontier_q <= '0;
      head_status_q <= '0;
    end else begin
      be_frontier_q <= be_frontier_i;
      sched_frontier_q <= sched_frontier_i;
      ring_frontier_q <= ring_frontier_i;
      head_status_q <= head_status_aged;
    end
  end

  assign head_valid = (desc_count != '0);
  assign head_alone = (desc_count == 2'd1) && !head.started && !head.skip;
  assign sched_waiting = gate_status_i.sched_open && sched_queued;

  assign be_pending = (head_alone && (head.cls == ClassBestEffort)) ||
      ((desc_count == '0) && be_reading);
  assign be_asked = asked_q && head_alone && (head.cls == ClassBestEffort);
  assign be_start = be_asked && gate_status_i.be_fits && !gate_status_i.be_never_fits && enable_i;
  assign be_drop = be_asked && gate_status_i.be_never_fits;
  assign preempt = be_pending && sched_waiting && !be_start && !be_drop;
  assign put_back = head_alone && (head.cls == ClassScheduled) && (head.age >= DecideAge) &&
      !gate_status_i.sched_open;
  assign flush = preempt || put_back || be_drop;

  mtm_egress_reader #(
      .Port     (Port),
      .FifoDepth(FifoDepth)
  ) u_reader (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .be_frontier_i   (be_frontier_q),
      .sched_frontier_i(sched_frontier_q),
      .be_rsv_ptr_i    (be_rsv_ptr_i),
      .sched_rsv_ptr_i (sched_rsv_ptr_i),
      .head_status_i   (head_status_q),
      .be_detour_i     (be_detour_i),
      .link_i          (link_i),
      .be_idle_return_i(be_idle_return_i),
      .be_idle_o       (be_idle_o),
      .ring_size_i     (ring_size_i),
      .ring_frontier_i (ring_frontier_q),
      .desc_clear_o    (desc_clear_o),
      .be_read_evt_o   (be_read_evt_o),
      .sched_open_i    (gate_status_i.sched_open),
      .fifo_count_i    (fifo_count),
      .flush_i         (flush),
      .drop_i          (be_drop),
      .start_i         (out_start),
      .refuse_i        (out_refuse),
      .pass_i          (out_pass),
      .pop_i           (desc_pop),
      .be_release_o    (be_release_o),
      .sched_release_o (sched_release_o),
      .rd_cmd_o        (rd_cmd_o),
      .rd_data_i       (rd_data_i),
      .word_valid_o    (word_valid),
      .skip_o          (reader_skip_evt),
      .head_o          (head),
      .desc_count_o    (desc_count),
      .be_reading_o    (be_reading),
      .be_complete_o   (be_complete),
      .sched_queued_o  (sched_queued),
      .frame_base_o    (frame_base),
      .frame_issued_o  (frame_issued)
  );

  // egress fifo
  assign fifo_flush = flush;
  assign fifo_push  = word_valid && !flush;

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
  assign beat_ok = fifo_valid && (head.known || (frame_issued > beat_next));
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
    filled = sched_frontier_i - frame_base;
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

  // registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q <= '0;
      out_beat_q <= '0;
      tx_start_q <= 1'b0;
      asked_q <= 1'b0;
      open_age_q <= '0;
    end else begin
      query_q <= query_d;
      out_beat_q <= out_beat_d;
      tx_start_q <= tx_start_o.valid;
      asked_q <= query_q.valid && !flush;
      open_age_q <= open_age_d;
    end
  end

  assign gate_query_o = query_q;

  `MTM_ASSERT(a_fifo_frame_only, fifo_pop |-> head_valid)

  // best-effort query and start
  `MTM_ASSERT(a_query_blank, tx_start_o.valid |=> !gate_query_o.valid ##1 !gate_query_o.valid)
  `MTM_ASSERT(a_query_idle, gate_query_o.valid |-> !m_tvalid_o && fifo_valid && head_alone)
  `MTM_ASSERT(a_be_start_ready,
              be_start |-> out_free && beat_ok && head_alone && (head.cls == ClassBestEffort))
  `MTM_ASSERT(a_be_start_presented, be_start |=> m_tvalid_o)

  // put-back holds the header
  `MTM_ASSERT(a_put_back_held, put_back |-> (sched_release_o == frame_base))

  // start only at or after the cut-through start age
  `MTM_ASSERT(a_sched_start_age,
              out_start && (head.cls == ClassScheduled) |-> head.age >= DecideAge)
  `MTM_ASSERT(a_sched_start_open,
              out_start && (head.cls == ClassScheduled) |-> gate_status_i.sched_open)
  `MTM_ASSERT(a_underrun_in_frame, underrun_now |-> head_valid && head.started)

endmodule
