// Behavioural models of the IHP SG13G2 SRAM macros that rtl/mtm_sram_sp.sv and
// rtl/mtm_sram_2p.sv select, for simulating the synthesized netlist (make netlist-test).
// Written from the macros' port lists, not from the kit's models: a port with MEN high
// writes DIN under the bit mask BM when WEN is high and registers the addressed row on
// DOUT when REN is high; DOUT holds otherwise. The array starts unknown (X in Icarus), the
// BIST ports are not modelled and A_DLY is ignored. Plain Verilog-2005, for both
// simulators of make netlist-test.

module mtm_sram_model_port #(
    parameter Depth = 512,
    parameter Width = 32,
    parameter AddrW = 9
) (
    input                  clk,
    input                  men,
    input                  wen,
    input                  ren,
    input      [AddrW-1:0] addr,
    input      [Width-1:0] din,
    input      [Width-1:0] bm,
    output reg [Width-1:0] dout
);
  reg [Width-1:0] mem[0:Depth-1];

  always @(posedge clk) begin
    if (men && wen) mem[addr] <= (mem[addr] & ~bm) | (din & bm);
    if (men && ren) dout <= mem[addr];
  end
endmodule

module mtm_sram_model_2p #(
    parameter Depth = 512,
    parameter Width = 32,
    parameter AddrW = 9
) (
    input                  a_clk,
    input                  a_men,
    input                  a_wen,
    input                  a_ren,
    input      [AddrW-1:0] a_addr,
    input      [Width-1:0] a_din,
    input      [Width-1:0] a_bm,
    output reg [Width-1:0] a_dout,
    input                  b_clk,
    input                  b_men,
    input                  b_wen,
    input                  b_ren,
    input      [AddrW-1:0] b_addr,
    input      [Width-1:0] b_din,
    input      [Width-1:0] b_bm,
    output reg [Width-1:0] b_dout
);
  reg [Width-1:0] mem[0:Depth-1];

  always @(posedge a_clk) begin
    if (a_men && a_wen) mem[a_addr] <= (mem[a_addr] & ~a_bm) | (a_din & a_bm);
    if (a_men && a_ren) a_dout <= mem[a_addr];
  end
  always @(posedge b_clk) begin
    if (b_men && b_wen) mem[b_addr] <= (mem[b_addr] & ~b_bm) | (b_din & b_bm);
    if (b_men && b_ren) b_dout <= mem[b_addr];
  end
endmodule

module RM_IHPSG13_1P_512x32_c2_bm_bist (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [8:0]  A_ADDR,
    input  [31:0] A_DIN,
    input         A_DLY,
    output [31:0] A_DOUT,
    input  [31:0] A_BM,
    input         A_BIST_CLK,
    input         A_BIST_EN,
    input         A_BIST_MEN,
    input         A_BIST_WEN,
    input         A_BIST_REN,
    input  [8:0]  A_BIST_ADDR,
    input  [31:0] A_BIST_DIN,
    input  [31:0] A_BIST_BM
);
  mtm_sram_model_port #(.Depth(512), .Width(32), .AddrW(9)) u_port (
      .clk(A_CLK), .men(A_MEN), .wen(A_WEN), .ren(A_REN), .addr(A_ADDR), .din(A_DIN),
      .bm(A_BM), .dout(A_DOUT)
  );
endmodule

module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [5:0]  A_ADDR,
    input  [63:0] A_DIN,
    input         A_DLY,
    output [63:0] A_DOUT,
    input  [63:0] A_BM,
    input         A_BIST_CLK,
    input         A_BIST_EN,
    input         A_BIST_MEN,
    input         A_BIST_WEN,
    input         A_BIST_REN,
    input  [5:0]  A_BIST_ADDR,
    input  [63:0] A_BIST_DIN,
    input  [63:0] A_BIST_BM
);
  mtm_sram_model_port #(.Depth(64), .Width(64), .AddrW(6)) u_port (
      .clk(A_CLK), .men(A_MEN), .wen(A_WEN), .ren(A_REN), .addr(A_ADDR), .din(A_DIN),
      .bm(A_BM), .dout(A_DOUT)
  );
endmodule

module RM_IHPSG13_2P_1024x32_c2_bm_bist (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [9:0]  A_ADDR,
    input  [31:0] A_DIN,
    input         A_DLY,
    output [31:0] A_DOUT,
    input  [31:0] A_BM,
    input         A_BIST_CLK,
    input         A_BIST_EN,
    input         A_BIST_MEN,
    input         A_BIST_WEN,
    input         A_BIST_REN,
    input  [9:0]  A_BIST_ADDR,
    input  [31:0] A_BIST_DIN,
    input  [31:0] A_BIST_BM,
    input         B_CLK,
    input         B_MEN,
    input         B_WEN,
    input         B_REN,
    input  [9:0]  B_ADDR,
    input  [31:0] B_DIN,
    input         B_DLY,
    output [31:0] B_DOUT,
    input  [31:0] B_BM,
    input         B_BIST_CLK,
    input         B_BIST_EN,
    input         B_BIST_MEN,
    input         B_BIST_WEN,
    input         B_BIST_REN,
    input  [9:0]  B_BIST_ADDR,
    input  [31:0] B_BIST_DIN,
    input  [31:0] B_BIST_BM
);
  mtm_sram_model_2p #(.Depth(1024), .Width(32), .AddrW(10)) u_ports (
      .a_clk(A_CLK), .a_men(A_MEN), .a_wen(A_WEN), .a_ren(A_REN), .a_addr(A_ADDR),
      .a_din(A_DIN), .a_bm(A_BM), .a_dout(A_DOUT),
      .b_clk(B_CLK), .b_men(B_MEN), .b_wen(B_WEN), .b_ren(B_REN), .b_addr(B_ADDR),
      .b_din(B_DIN), .b_bm(B_BM), .b_dout(B_DOUT)
  );
endmodule

module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [8:0]  A_ADDR,
    input  [31:0] A_DIN,
    input         A_DLY,
    output [31:0] A_DOUT,
    input  [31:0] A_BM,
    input         A_BIST_CLK,
    input         A_BIST_EN,
    input         A_BIST_MEN,
    input         A_BIST_WEN,
    input         A_BIST_REN,
    input  [8:0]  A_BIST_ADDR,
    input  [31:0] A_BIST_DIN,
    input  [31:0] A_BIST_BM,
    input         B_CLK,
    input         B_MEN,
    input         B_WEN,
    input         B_REN,
    input  [8:0]  B_ADDR,
    input  [31:0] B_DIN,
    input         B_DLY,
    output [31:0] B_DOUT,
    input  [31:0] B_BM,
    input         B_BIST_CLK,
    input         B_BIST_EN,
    input         B_BIST_MEN,
    input         B_BIST_WEN,
    input         B_BIST_REN,
    input  [8:0]  B_BIST_ADDR,
    input  [31:0] B_BIST_DIN,
    input  [31:0] B_BIST_BM
);
  mtm_sram_model_2p #(.Depth(512), .Width(32), .AddrW(9)) u_ports (
      .a_clk(A_CLK), .a_men(A_MEN), .a_wen(A_WEN), .a_ren(A_REN), .a_addr(A_ADDR),
      .a_din(A_DIN), .a_bm(A_BM), .a_dout(A_DOUT),
      .b_clk(B_CLK), .b_men(B_MEN), .b_wen(B_WEN), .b_ren(B_REN), .b_addr(B_ADDR),
      .b_din(B_DIN), .b_bm(B_BM), .b_dout(B_DOUT)
  );
endmodule

module RM_IHPSG13_2P_64x32_c2 (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [5:0]  A_ADDR,
    input  [31:0] A_DIN,
    input         A_DLY,
    output [31:0] A_DOUT,
    input         B_CLK,
    input         B_MEN,
    input         B_WEN,
    input         B_REN,
    input  [5:0]  B_ADDR,
    input  [31:0] B_DIN,
    input         B_DLY,
    output [31:0] B_DOUT
);
  mtm_sram_model_2p #(.Depth(64), .Width(32), .AddrW(6)) u_ports (
      .a_clk(A_CLK), .a_men(A_MEN), .a_wen(A_WEN), .a_ren(A_REN), .a_addr(A_ADDR),
      .a_din(A_DIN), .a_bm({32{1'b1}}), .a_dout(A_DOUT),
      .b_clk(B_CLK), .b_men(B_MEN), .b_wen(B_WEN), .b_ren(B_REN), .b_addr(B_ADDR),
      .b_din(B_DIN), .b_bm({32{1'b1}}), .b_dout(B_DOUT)
  );
endmodule
