`include "mtm_assert.svh"

module mtm_cover_pool
  import mtm_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input ring_size_e                   size_i,
    input desc_count_t                  descs_i,
    input desc_t                        oldest_i,
    input logic                         ring_free_i,
    input logic                         desc_free_i,
    input logic                         size_decide_i,
    input logic                         size_ok_i,
    input ring_size_req_t               size_req_i,
    input ring_alloc_t                  alloc_i,
    input desc_clear_t   [NumPorts-1:0] desc_clear_i,
    input logic                         lend_grant_i,
    input logic                         lent_i,
    input logic                         lend_stop_i
);

  logic size_taken;
  logic clear_ahead;

  assign size_taken = size_decide_i && size_ok_i && size_req_i.size != size_i;

  // a newer frame finished ahead of the oldest one
  always_comb begin
    clear_ahead = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (desc_clear_i[p].valid && desc_clear_i[p].desc != oldest_i) begin
        clear_ahead = 1'b1;
      end
    end
  end

  // ring sizes with frames in flight
  `MTM_COVER(ring_half_frames, size_i == RingHalf && descs_i != '0)
  `MTM_COVER(ring_full_frames, size_i == RingFull && descs_i != '0)
  `MTM_COVER(ring_half_refused, size_i == RingHalf && alloc_i.refused)
  `MTM_COVER(ring_full_refused, size_i == RingFull && alloc_i.refused)
  `MTM_COVER(ring_size_to_off, size_taken && size_req_i.size == RingOff)
  `MTM_COVER(ring_size_to_half, size_taken && size_req_i.size == RingHalf)
  `MTM_COVER(ring_size_to_full, size_taken && size_req_i.size == RingFull)
  `MTM_COVER(ring_size_refused, size_decide_i && !size_ok_i)

  // lending and its stop
  `MTM_COVER(ring_lend_grant, lend_grant_i)
  `MTM_COVER(ring_lend_stop, alloc_i.refused && lent_i)
  `MTM_COVER(ring_lend_resume, lend_stop_i && alloc_i.valid)

  // descriptors
  `MTM_COVER(desc_free_behind_newer, ring_free_i && descs_i > desc_count_t'(1))
  `MTM_COVER(desc_clear_ahead_of_oldest, clear_ahead)
  `MTM_COVER(desc_table_full, !desc_free_i)

endmodule

bind mtm_pool mtm_cover_pool u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .size_i       (size_q),
    .descs_i      (descs_q),
    .oldest_i     (oldest_q),
    .ring_free_i  (ring_free),
    .desc_free_i  (desc_free_o),
    .size_decide_i(size_decide),
    .size_ok_i    (size_ok),
    .size_req_i   (ring_size_req_i),
    .alloc_i      (ring_alloc_i),
    .desc_clear_i (desc_clear_i),
    .lend_grant_i (grant_i && claimed[free_seg_o]),
    .lent_i       (lent),
    .lend_stop_i  (lend_stop_q)
);
