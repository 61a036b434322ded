`include "mtm_assert.svh"

module mtm_cover_ingress
  import mtm_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     tvalid_i,
    input ing_evt_t evt_i
);

  `MTM_COVER(ingress_reset_discard, evt_i.reset_discard)

  // a beat offered in the first cycle out of reset
  `MTM_COVER(ingress_beat_after_reset, $rose(rst_ni) && tvalid_i, clk_i, 1'b1)

endmodule

bind mtm_ingress mtm_cover_ingress u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .tvalid_i(s_tvalid_i),
    .evt_i   (evt_o)
);
