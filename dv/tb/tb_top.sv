`include "mtm_tb_assert.svh"

module tb_top;

  import mtm_pkg::*;
  import mtm_tb_pkg::*;

  logic clk;
  logic rst_ni;

  logic [NumPorts-1:0] s_axis_tvalid;
  logic [NumPorts-1:0] s_axis_tready;
  word_t [NumPorts-1:0] s_axis_tdata;
  keep_t [NumPorts-1:0] s_axis_tkeep;
  logic [NumPorts-1:0] s_axis_tlast;
  ing_user_t [NumPorts-1:0] s_axis_tuser;

  logic [NumPorts-1:0] m_axis_tvalid;
  logic [NumPorts-1:0] m_axis_tready;
  word_t [NumPorts-1:0] m_axis_tdata;
  keep_t [NumPorts-1:0] m_axis_tkeep;
  logic [NumPorts-1:0] m_axis_tlast;
  egr_user_t [NumPorts-1:0] m_axis_tuser;

  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  word_t pwdata;
  keep_t pstrb;
  logic [2:0] pprot;
  logic pready;
  word_t prdata;
  logic pslverr;

  logic [63:0] time_ns;
  logic [7:0] time_frac;

  mtm_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tkeep_i (s_axis_tkeep),
      .s_axis_tlast_i (s_axis_tlast),
      .s_axis_tuser_i (s_axis_tuser),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tkeep_o (m_axis_tkeep),
      .m_axis_tlast_o (m_axis_tlast),
      .m_axis_tuser_o (m_axis_tuser),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .time_ns_i      (time_ns),
      .time_frac_i    (time_frac)
  );

  mtm_env env;

  // clock, one unit of simulation time per 1/16 cycle
  initial clk = 1'b0;
  always #8 clk = ~clk;

  // every model runs once per rising edge on the values before the edge
  always @(posedge clk) begin
    env.tick(rst_ni, s_axis_tready, m_axis_tvalid, m_axis_tdata, m_axis_tkeep, m_axis_tlast,
             m_axis_tuser, pready, prdata, pslverr);
    s_axis_tvalid <= env.s_tvalid;
    s_axis_tdata  <= env.s_tdata;
    s_axis_tkeep  <= env.s_tkeep;
    s_axis_tlast  <= env.s_tlast;
    s_axis_tuser  <= env.s_tuser;
    m_axis_tready <= env.m_tready;
    psel          <= env.apb.psel;
    penable       <= env.apb.penable;
    pwrite        <= env.apb.pwrite;
    paddr         <= env.apb.paddr;
    pwdata        <= env.apb.pwdata;
    pstrb         <= env.apb.pstrb;
    pprot         <= env.apb.pprot;
    time_ns       <= env.time_ns;
    time_frac     <= env.time_frac;
  end

  // stream and bus protocol
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    `MTM_TB_ASSERT(egress_full_beats,
                   m_axis_tvalid[p] && !m_axis_tlast[p] |-> m_axis_tkeep[p] == 4'hF, clk, rst_ni)
    `MTM_TB_ASSERT(egress_tail_keep,
                   m_axis_tvalid[p] && m_axis_tlast[p] |-> keep_is_tail(m_axis_tkeep[p]), clk,
                   rst_ni)
  end
  // the gate windows from 0x8000 up and RING_CFG writes answer with wait states
  `MTM_TB_ASSERT(apb_ready_in_access,
                 psel && !penable && paddr < 16'h8000 && !(pwrite && paddr == RegRingCfg) |=> pready,
                 clk, rst_ni)

  `include "mtm_tb_tests.svh"

endmodule
