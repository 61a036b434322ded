`include "mtm_assert.svh"

module mtm_cover_reserve_be
  import mtm_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  valid_i,
    input logic                                  unicast_i,
    input logic                                  multicast_i,
    input logic                                  in_pool_i,
    input logic                                  ok_i,
    input logic                                  fits_seg_i,
    input logic                                  take_pool_i,
    input logic                                  want_pool_i,
    input logic                                  detour_i,
    input logic                                  continue_pool_i,
    input logic                                  return_fixed_i,
    input logic                                  target_full_i,
    input logic                                  target_above_i,
    input int unsigned                           need_i,
    input int unsigned                           target_free_i,
    input logic                                  pool_enable_i,
    input logic          [NumPorts-1:0]          idle_return_i,
    input detour_t       [NumPorts-1:0][MaxDetours-1:0] records_i,
    input ring_size_e                            ring_size_i
);

  logic decided;
  logic [NumPorts-1:0] records_full;

  assign decided = valid_i && unicast_i;

  for (genvar q = 0; q < NumPorts; q++) begin : gen_queue
    assign records_full[q] = records_i[q][MaxDetours-1].valid;
  end

  // placement outcomes
  `MTM_COVER(pool_place_fixed, decided && ok_i && !in_pool_i && !take_pool_i)
  `MTM_COVER(pool_place_detour, detour_i)
  `MTM_COVER(pool_place_segment, decided && ok_i && fits_seg_i)
  `MTM_COVER(pool_place_continue, continue_pool_i)
  `MTM_COVER(pool_place_return, return_fixed_i)
  `MTM_COVER(pool_drop_pool_full, decided && !ok_i && want_pool_i)
  `MTM_COVER(pool_drop_be_full, decided && !ok_i && !want_pool_i)
  `MTM_COVER(pool_idle_return, |idle_return_i)

  // detour records
  `MTM_COVER(pool_records_all_used, |records_full)
  `MTM_COVER(pool_records_full_stay_fixed,
             decided && !in_pool_i && target_full_i && pool_enable_i &&
             (target_above_i || need_i > target_free_i))

  // multicast frame while the ring is off
  `MTM_COVER(ring_off_multicast, valid_i && multicast_i && ring_size_i == RingOff)

endmodule

bind mtm_reserve_be mtm_cover_reserve_be u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_i        (check_q.valid),
    .unicast_i      (check_q.unicast),
    .multicast_i    (check_q.multicast),
    .in_pool_i      (place.in_pool),
    .ok_i           (ok),
    .fits_seg_i     (fits_seg),
    .take_pool_i    (take_pool),
    .want_pool_i    (want_pool),
    .detour_i       (detour),
    .continue_pool_i(continue_pool),
    .return_fixed_i (return_fixed),
    .target_full_i  (target_full),
    .target_above_i (target_above),
    .need_i         (int'(need)),
    .target_free_i  (int'(target_free)),
    .pool_enable_i  (pool_cfg_i.enable),
    .idle_return_i  (idle_return),
    .records_i      (detour_q),
    .ring_size_i    (ring_size_i)
);
