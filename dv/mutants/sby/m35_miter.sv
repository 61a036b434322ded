module mtm_m35_miter
  import mtm_pkg::*;
  import mtm_egress_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input ring_size_e ring_size_i,
    input ring_vpos_t ring_frontier_i,
    input logic       enter_i,
    input word_t      ref_i,
    input logic       hdr_back_i,
    input word_t      hdr_i,
    input logic       fifo_room_i,
    input logic       flush_i,
    input logic       drop_i,
    input logic       started_i,
    input logic       peek_ok_i,
    input logic       peek_back_i,
    input logic       hold_i
);

  logic issue_gold;
  logic issue_gate;
  logic issue_hdr_gold;
  logic issue_hdr_gate;
  bank_cmd_t cmd_gold;
  bank_cmd_t cmd_gate;
  logic active_gold;
  logic active_gate;
  logic done_gold;
  logic done_gate;
  logic peek_gold;
  logic peek_gate;
  logic chain_gold;
  logic chain_gate;
  logic ready_gold;
  logic ready_gate;
  desc_clear_t desc_clear_gold;
  desc_clear_t desc_clear_gate;

  // without its condition, in the loose task, the miter must fail
`ifdef MTM_MITER_LOOSE
  localparam bit Loose = 1'b1;
`else
  localparam bit Loose = 1'b0;
`endif

  // reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  mtm_egress_ring u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_size_i    (ring_size_i),
      .ring_frontier_i(ring_frontier_i),
      .enter_i        (enter_i),
      .ref_i          (ref_i),
      .hdr_back_i     (hdr_back_i),
      .hdr_i          (hdr_i),
      .fifo_room_i    (fifo_room_i),
      .flush_i        (flush_i),
      .drop_i         (drop_i),
      .started_i      (started_i),
      .peek_ok_i      (peek_ok_i),
      .peek_back_i    (peek_back_i),
      .hold_i         (hold_i),
      .issue_o        (issue_gold),
      .issue_hdr_o    (issue_hdr_gold),
      .cmd_o          (cmd_gold),
      .active_o       (active_gold),
      .done_o         (done_gold),
      .peek_o         (peek_gold),
      .chain_o        (chain_gold),
      .ready_o        (ready_gold),
      .desc_clear_o   (desc_clear_gold)
  );

  mtm_egress_ring_mutant u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_size_i    (ring_size_i),
      .ring_frontier_i(ring_frontier_i),
      .enter_i        (enter_i),
      .ref_i          (ref_i),
      .hdr_back_i     (hdr_back_i),
      .hdr_i          (hdr_i),
      .fifo_room_i    (fifo_room_i),
      .flush_i        (flush_i),
      .drop_i         (drop_i),
      .started_i      (started_i),
      .peek_ok_i      (peek_ok_i),
      .peek_back_i    (peek_back_i),
      .hold_i         (hold_i),
      .issue_o        (issue_gate),
      .issue_hdr_o    (issue_hdr_gate),
      .cmd_o          (cmd_gate),
      .active_o       (active_gate),
      .done_o         (done_gate),
      .peek_o         (peek_gate),
      .chain_o        (chain_gate),
      .ready_o        (ready_gate),
      .desc_clear_o   (desc_clear_gate)
  );

  // Every output and every register is the same in both, except next_valid_q while the frame
  // is idle. Only chain_o reads it, and only while a frame is active, and the entry of a frame
  // clears it in both.
  always_comb begin
    if (past_valid_q) begin
      assert (issue_gold == issue_gate);
      assert (issue_hdr_gold == issue_hdr_gate);
      assert (cmd_gold == cmd_gate);
      assert (active_gold == active_gate);
      assert (done_gold == done_gate);
      assert (peek_gold == peek_gate);
      assert (chain_gold == chain_gate);
      assert (ready_gold == ready_gate);
      assert (desc_clear_gold == desc_clear_gate);
      assert (u_gold.phase_q == u_gate.phase_q);
      assert (u_gold.active_q == u_gate.active_q);
      assert (u_gold.base_q == u_gate.base_q);
      assert (u_gold.next_q == u_gate.next_q);
      assert (u_gold.desc_q == u_gate.desc_q);
      assert (u_gold.hdr_issued_q == u_gate.hdr_issued_q);
      assert (u_gold.known_q == u_gate.known_q);
      assert (u_gold.words_q == u_gate.words_q);
      assert (u_gold.issued_q == u_gate.issued_q);
      assert (u_gold.desc_clear_q == u_gate.desc_clear_q);
      assert (u_gold.peek_sent_q == u_gate.peek_sent_q);
      assert (u_gold.peek_wait_q == u_gate.peek_wait_q);
      if (u_gold.active_q || Loose) begin
        assert (u_gold.next_valid_q == u_gate.next_valid_q);
      end
      assert (u_gold.next_ref_q == u_gate.next_ref_q);
    end
  end

endmodule
