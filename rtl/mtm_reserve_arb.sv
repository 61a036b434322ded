`include "mtm_assert.svh"

module mtm_reserve_arb
  import mtm_pkg::*;
#(
    parameter int unsigned Writers = NumPorts
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic  [ Writers-1:0]              live_i,
    input  bank_t [ Writers-1:0]              bank_i,
    input  logic  [ Writers-1:0][Writers-1:0] older_i,
    input  logic  [NumBanks-1:0]              rd_busy_i,
    output logic  [ Writers-1:0]              grant_o
);

  logic [Writers-1:0][Writers-1:0] same_bank;

  // older_i[o][p]: the request of writer o is from an older reservation than that of writer p
  always_comb begin
    for (int unsigned p = 0; p < Writers; p++) begin
      for (int unsigned o = 0; o < Writers; o++) begin
        same_bank[p][o] = live_i[o] && bank_i[o] == bank_i[p];
      end
    end

    for (int unsigned p = 0; p < Writers; p++) begin
      grant_o[p] = live_i[p] && !rd_busy_i[bank_i[p]];
      for (int unsigned o = 0; o < Writers; o++) begin
        if (o != p && same_bank[p][o] && older_i[o][p]) begin
          grant_o[p] = 1'b0;
        end
      end
    end
  end

  // assertions
  for (genvar p = 0; p < Writers; p++) begin : gen_check_port
    `MTM_ASSERT(GrantOnlyLive, grant_o[p] |-> live_i[p])
    `MTM_ASSERT(NoWriteOnReadBank, grant_o[p] |-> !rd_busy_i[bank_i[p]])
    `MTM_ASSERT(FreeBankServed,
                live_i[p] && !rd_busy_i[bank_i[p]] |-> (grant_o & same_bank[p]) != '0)
    for (genvar o = p + 1; o < Writers; o++) begin : gen_check_pair
      `MTM_ASSERT(OneWritePerBank, !(grant_o[p] && grant_o[o] && bank_i[p] == bank_i[o]))
    end
  end

endmodule
