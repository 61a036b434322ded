`include "mtm_assert.svh"

module mtm_reserve_arb
  import mtm_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic  [NumPorts-1:0]               live_i,
    input  bank_t [NumPorts-1:0]               bank_i,
    input  logic  [NumPorts-1:0][NumPorts-1:0] older_i,
    input  logic  [NumBanks-1:0]               rd_busy_i,
    output logic  [NumPorts-1:0]               grant_o
);

  logic [NumPorts-1:0][NumPorts-1:0] same_bank;

  // older_i[o][p]: the request of port o is from an older reservation than that of port p
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned o = 0; o < NumPorts; o++) begin
        same_bank[p][o] = live_i[o] && bank_i[o] == bank_i[p];
      end
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      grant_o[p] = live_i[p] && !rd_busy_i[bank_i[p]];
      for (int unsigned o = 0; o < NumPorts; o++) begin
        if (o != p && same_bank[p][o] && older_i[o][p]) begin
          grant_o[p] = 1'b0;
        end
      end
    end
  end

  // assertions
  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_port
    `MTM_ASSERT(GrantOnlyLive, grant_o[p] |-> live_i[p])
    `MTM_ASSERT(NoWriteOnReadBank, grant_o[p] |-> !rd_busy_i[bank_i[p]])
    `MTM_ASSERT(FreeBankServed,
                live_i[p] && !rd_busy_i[bank_i[p]] |-> (grant_o & same_bank[p]) != '0)
    for (genvar o = p + 1; o < NumPorts; o++) begin : gen_check_pair
      `MTM_ASSERT(OneWritePerBank, !(grant_o[p] && grant_o[o] && bank_i[p] == bank_i[o]))
    end
  end

endmodule
