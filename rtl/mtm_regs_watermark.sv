`include "mtm_assert.svh"

module mtm_regs_watermark #(
    parameter int unsigned Width = 17
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] value_i,
    input  logic             restart_i,
    output logic [Width-1:0] sample_o,
    output logic [Width-1:0] mark_o
);

  logic [Width-1:0] sample_q;
  logic [Width-1:0] mark_d;
  logic [Width-1:0] mark_q;

  // A restart loads the sample instead of clearing to 0, so the mark never falls below a value
  // that is still present when the write completes.
  always_comb begin
    mark_d = mark_q;
    if (restart_i || (sample_q > mark_q)) begin
      mark_d = sample_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      mark_q   <= '0;
    end else begin
      sample_q <= value_i;
      mark_q   <= mark_d;
    end
  end

  assign sample_o = sample_q;
  assign mark_o   = mark_q;

  `MTM_ASSERT_KNOWN(ValueKnown, value_i)
  `MTM_ASSERT_KNOWN(RestartKnown, restart_i)
  `MTM_ASSERT(CoversSample, 1'b1 |=> mark_q >= $past(sample_q))
  `MTM_ASSERT(NeverFallsUnlessRestarted, !restart_i |=> mark_q >= $past(mark_q))
  `MTM_ASSERT(RestartTakesSample, restart_i |=> mark_q == $past(sample_q))
  `MTM_COVER(RestartBelowMark, restart_i && (sample_q < mark_q))
  `MTM_COVER(NewPeak, !restart_i && (sample_q > mark_q))

endmodule
