`include "mtm_assert.svh"

module mtm_sram_sp #(
    parameter  int unsigned Depth = 512,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // macro selection
`ifdef MTM_BUILD_FORMAL
  localparam bit UseKit512x32 = 1'b0;
  localparam bit UseKit64x64 = 1'b0;
`elsif SYNTHESIS
  localparam bit UseKit512x32 = (Depth == 512) && (Width == 32);
  localparam bit UseKit64x64 = (Depth == 64) && (Width == 64);
`else
  localparam bit UseKit512x32 = 1'b0;
  localparam bit UseKit64x64 = 1'b0;
`endif

  if (UseKit512x32) begin : g_kit
`ifdef SYNTHESIS
    localparam int unsigned KitAddrW = 9;
    localparam int unsigned KitWidth = 32;

    // A_DLY must be tied high, and the BIST port is parked with its enable low.
    RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i && we_i),
        .A_REN      (req_i && !we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({KitWidth{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({KitAddrW{1'b0}}),
        .A_BIST_DIN ({KitWidth{1'b0}}),
        .A_BIST_BM  ({KitWidth{1'b0}})
    );
`endif
  end else if (UseKit64x64) begin : g_kit_64x64
`ifdef SYNTHESIS
    localparam int unsigned KitAddrW = 6;
    localparam int unsigned KitWidth = 64;

    RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i && we_i),
        .A_REN      (req_i && !we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({KitWidth{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({KitAddrW{1'b0}}),
        .A_BIST_DIN ({KitWidth{1'b0}}),
        .A_BIST_BM  ({KitWidth{1'b0}})
    );
`endif
  end else begin : g_array
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // request checks
  // The wrapper has no reset, so the checks stay armed and qualify on req_i instead.
  `MTM_ASSERT(CmdKnown, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `MTM_ASSERT(AddrInRange, req_i |-> (int'(addr_i) < Depth), clk_i, 1'b1)

endmodule
