`include "mtm_assert.svh"

module mtm_cover_egress
  import mtm_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     refuse_i,
    input logic     pass_i,
    input egr_evt_t evt_i
);

  // cut-through start, refusal and underrun
  `MTM_COVER(egress_ct_paced_start, pass_i)
  `MTM_COVER(egress_ct_refused, refuse_i)
  `MTM_COVER(egress_underrun, evt_i.underrun)
  `MTM_COVER(egress_ct_skipped, evt_i.ct_skipped)

endmodule

bind mtm_egress mtm_cover_egress u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .refuse_i(out_refuse),
    .pass_i  (out_pass),
    .evt_i   (evt_o)
);
