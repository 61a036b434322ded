`include "mtm_assert.svh"

module mtm_regs_counter #(
    parameter int unsigned Width = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             inc_i,
    input  logic             clear_i,
    output logic [Width-1:0] count_o
);

  logic [Width-1:0] count_d;
  logic [Width-1:0] count_q;

  // A clear wins over an increment in the same cycle, so that event is not counted.
  always_comb begin
    count_d = count_q;
    if (clear_i) begin
      count_d = '0;
    end else if (inc_i && (count_q != '1)) begin
      count_d = count_q + Width'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  `MTM_ASSERT_KNOWN(ControlKnown, {inc_i, clear_i})
  `MTM_ASSERT(Saturates, (count_q == '1) && !clear_i |=> count_q == '1)
  `MTM_ASSERT(ClearWins, clear_i |=> count_q == '0)
  `MTM_COVER(Saturated, count_q == '1)

endmodule
