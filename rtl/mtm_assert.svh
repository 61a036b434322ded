`ifndef MTM_ASSERT_SVH
`define MTM_ASSERT_SVH

`ifndef SYNTHESIS

`define MTM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assertion %s failed in %m", `"name`");

`define MTM_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!rst_n) (prop));

`define MTM_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));

`define MTM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `MTM_ASSERT(name, !$isunknown(sig), clk, rst_n)

`else

`define MTM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define MTM_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define MTM_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define MTM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)

`endif

`endif
