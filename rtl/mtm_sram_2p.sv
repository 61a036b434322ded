`include "mtm_assert.svh"

module mtm_sram_2p #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  // macro selection
`ifdef MTM_BUILD_FORMAL
  localparam bit UseKitBist = 1'b0;
  localparam bit UseKit64x32 = 1'b0;
`elsif SYNTHESIS
  localparam bit UseKitBist = ((Depth == 1024) || (Depth == 512)) && (Width == 32);
  localparam bit UseKit64x32 = (Depth == 64) && (Width == 32);
`else
  localparam bit UseKitBist = 1'b0;
  localparam bit UseKit64x32 = 1'b0;
`endif

  // Port A writes and port B reads. The kit macros have no collision logic, so users must
  // never read the row written in the same cycle.
  if (UseKitBist) begin : g_kit_bist
`ifdef SYNTHESIS
    localparam int unsigned KitWidth = 32;

    if (Depth == 1024) begin : g_1024
      RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (wr_en_i),
          .A_WEN      (wr_en_i),
          .A_REN      (1'b0),
          .A_ADDR     (wr_addr_i),
          .A_DIN      (wr_data_i),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({KitWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({AddrW{1'b0}}),
          .A_BIST_DIN ({KitWidth{1'b0}}),
          .A_BIST_BM  ({KitWidth{1'b0}}),
          .B_CLK      (clk_i),
          .B_MEN      (rd_en_i),
          .B_WEN      (1'b0),
          .B_REN      (rd_en_i),
          .B_ADDR     (rd_addr_i),
          .B_DIN      ({KitWidth{1'b0}}),
          .B_DLY      (1'b1),
          .B_DOUT     (rd_data_o),
          .B_BM       ({KitWidth{1'b0}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({AddrW{1'b0}}),
          .B_BIST_DIN ({KitWidth{1'b0}}),
          .B_BIST_BM  ({KitWidth{1'b0}})
      );
    end else begin : g_512
      RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (wr_en_i),
          .A_WEN      (wr_en_i),
          .A_REN      (1'b0),
          .A_ADDR     (wr_addr_i),
          .A_DIN      (wr_data_i),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({KitWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({AddrW{1'b0}}),
          .A_BIST_DIN ({KitWidth{1'b0}}),
          .A_BIST_BM  ({KitWidth{1'b0}}),
          .B_CLK      (clk_i),
          .B_MEN      (rd_en_i),
          .B_WEN      (1'b0),
          .B_REN      (rd_en_i),
          .B_ADDR     (rd_addr_i),
          .B_DIN      ({KitWidth{1'b0}}),
          .B_DLY      (1'b1),
          .B_DOUT     (rd_data_o),
          .B_BM       ({KitWidth{1'b0}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({AddrW{1'b0}}),
          .B_BIST_DIN ({KitWidth{1'b0}}),
          .B_BIST_BM  ({KitWidth{1'b0}})
      );
    end
`endif
  end else if (UseKit64x32) begin : g_kit_64x32
`ifdef SYNTHESIS
    localparam int unsigned KitWidth = 32;

    RM_IHPSG13_2P_64x32_c2 u_macro (
        .A_CLK (clk_i),
        .A_MEN (wr_en_i),
        .A_WEN (wr_en_i),
        .A_REN (1'b0),
        .A_ADDR(wr_addr_i),
        .A_DIN (wr_data_i),
        .A_DLY (1'b1),
        .A_DOUT(),
        .B_CLK (clk_i),
        .B_MEN (rd_en_i),
        .B_WEN (1'b0),
        .B_REN (rd_en_i),
        .B_ADDR(rd_addr_i),
        .B_DIN ({KitWidth{1'b0}}),
        .B_DLY (1'b1),
        .B_DOUT(rd_data_o)
    );
`endif
  end else begin : g_array
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

  // request checks
  // The wrapper has no reset, so the checks qualify on the enables instead. They start at the
  // second clock edge, because a simulation from random state can reach the first edge before
  // the users' asynchronous reset has had an edge to act on.
`ifndef SYNTHESIS
  logic checks_armed;

  initial checks_armed = 1'b0;

  always @(posedge clk_i) begin
    checks_armed <= 1'b1;
  end
`endif

  `MTM_ASSERT(WriteKnown, wr_en_i |-> !$isunknown(wr_addr_i), clk_i, checks_armed)
  `MTM_ASSERT(ReadKnown, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, checks_armed)
  `MTM_ASSERT(WriteInRange, wr_en_i |-> (int'(wr_addr_i) < Depth), clk_i, checks_armed)
  `MTM_ASSERT(ReadInRange, rd_en_i |-> (int'(rd_addr_i) < Depth), clk_i, checks_armed)
  `MTM_ASSERT(NoReadOfWrittenRow, !(wr_en_i && rd_en_i && (wr_addr_i == rd_addr_i)), clk_i,
              checks_armed)

endmodule
