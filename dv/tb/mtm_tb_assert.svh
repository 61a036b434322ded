`ifndef MTM_TB_ASSERT_SVH
`define MTM_TB_ASSERT_SVH

`define MTM_TB_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
  else mtm_tb_pkg::mtm_log::error(`"assertion name failed`");

`endif
