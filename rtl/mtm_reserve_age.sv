`include "mtm_assert.svh"

module mtm_reserve_age
  import mtm_pkg::*;
#(
    parameter int unsigned Entries = NumContexts
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [Entries-1:0]              new_i,
    output logic [Entries-1:0][Entries-1:0] older_o
);

  logic [Entries-1:0][Entries-1:0] older_d;
  logic [Entries-1:0][Entries-1:0] older_q;

  // same-cycle order: scheduled contexts first, then best-effort contexts and references by index
  function automatic int unsigned rank(int unsigned index);
    if (index >= NumContexts) begin
      return index;
    end
    return (index >= NumPorts) ? index - NumPorts : index + NumPorts;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        if (i == j) begin
          older_d[i][j] = 1'b0;
        end else if (new_i[i] && new_i[j]) begin
          older_d[i][j] = rank(i) < rank(j);
        end else if (new_i[i]) begin
          older_d[i][j] = 1'b0;
        end else if (new_i[j]) begin
          older_d[i][j] = 1'b1;
        end else begin
          older_d[i][j] = older_q[i][j];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Entries; i++) begin
        for (int unsigned j = 0; j < Entries; j++) begin
          older_q[i][j] <= rank(i) < rank(j);
        end
      end
    end else begin
      older_q <= older_d;
    end
  end

  assign older_o = older_q;

  // assertions
  for (genvar i = 0; i < Entries; i++) begin : gen_check_row
    `MTM_ASSERT(NotOlderThanItself, !older_q[i][i])
    for (genvar j = i + 1; j < Entries; j++) begin : gen_check_pair
      `MTM_ASSERT(AgeAntisymmetric, older_q[i][j] != older_q[j][i])
    end
  end

endmodule
