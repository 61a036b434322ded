module mtm_m31_miter
  import mtm_pkg::*;
  import mtm_gate_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input gate_tb_t          tb_i,
    input gate_slot_t        cur_i,
    input gate_slot_t        handover_i,
    input list_info_t  [1:0] info_i,
    input logic              enable_i,
    input gate_query_t       query_i,
    input tx_start_t         tx_start_i
);

  gate_status_t status_gold;
  gate_status_t status_gate;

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

  // The product guard asserts LineBelowLimit, so its line count never holds LineFar (all ones).
  // The proof takes that assertion as an assumption on the product copy alone.
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && !Loose) begin
      assume (u_gold.line_q != '1);
    end
  end

  mtm_gate_guard u_gold (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .tb_i      (tb_i),
      .cur_i     (cur_i),
      .handover_i(handover_i),
      .info_i    (info_i),
      .enable_i  (enable_i),
      .query_i   (query_i),
      .tx_start_i(tx_start_i),
      .status_o  (status_gold)
  );

  mtm_gate_guard_mutant u_gate (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .tb_i      (tb_i),
      .cur_i     (cur_i),
      .handover_i(handover_i),
      .info_i    (info_i),
      .enable_i  (enable_i),
      .query_i   (query_i),
      .tx_start_i(tx_start_i),
      .status_o  (status_gate)
  );

  // same status and same state in every cycle, which makes the induction step one cycle deep
  always_comb begin
    if (past_valid_q) begin
      assert (status_gold == status_gate);
      assert (u_gold.stage_q == u_gate.stage_q);
      assert (u_gold.close_q == u_gate.close_q);
      assert (u_gold.slack_q == u_gate.slack_q);
      assert (u_gold.gate_ns_q == u_gate.gate_ns_q);
      assert (u_gold.lag_q == u_gate.lag_q);
      assert (u_gold.line_q == u_gate.line_q);
      assert (u_gold.status_q == u_gate.status_q);
    end
  end

endmodule
