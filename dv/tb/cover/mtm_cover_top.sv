`include "mtm_assert.svh"

module mtm_cover_top
  import mtm_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic           [NumPorts-1:0] in_valid_i,
    input logic           [NumPorts-1:0] out_valid_i,
    input ing_evt_t       [NumPorts-1:0] ing_evt_i,
    input be_rsv_rsp_t    [NumPorts-1:0] be_rsp_i,
    input sched_rsv_rsp_t [NumPorts-1:0] sched_rsp_i,
    input egr_evt_t       [NumPorts-1:0] egr_evt_i,
    input portmap_t                      mc_drop_i,
    input be_read_evt_t   [NumPorts-1:0] read_evt_i,
    input bank_cmd_t      [NumPorts-1:0] wr_cmd_i,
    input pool_status_t                  pool_status_i,
    input ring_status_t                  ring_status_i
);

  localparam int unsigned SegBanks = NumPoolBanks / NumPoolSegs;

  ing_evt_t ing_any;
  egr_evt_t egr_any;
  logic release_next_write;

  // the registers count the reservation outcomes from the responses
  always_comb begin
    ing_any = '0;
    egr_any = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      ing_any = ing_any | ing_evt_i[p];
      egr_any = egr_any | egr_evt_i[p];
      if (be_rsp_i[p].valid) begin
        ing_any.frame_in |= be_rsp_i[p].status == RsvOk;
        ing_any.be_full |= be_rsp_i[p].status == RsvQueueFull;
        ing_any.pool_full |= be_rsp_i[p].status == RsvPoolFull;
        ing_any.ring_drop |= be_rsp_i[p].status == RsvRingDrop;
      end
      if (sched_rsp_i[p].valid) begin
        ing_any.frame_in |= sched_rsp_i[p].ok;
        ing_any.sched_full |= !sched_rsp_i[p].ok;
      end
    end
  end

  // a pool segment released while a port writes the bank after its last one
  always_comb begin
    release_next_write = 1'b0;
    for (int unsigned r = 0; r < NumPorts; r++) begin
      for (int unsigned w = 0; w < NumPorts; w++) begin
        if (read_evt_i[r].seg_free && wr_cmd_i[w].en &&
            int'(wr_cmd_i[w].bank) ==
            int'(NumFixedBanks) + (int'(read_evt_i[r].seg) + 1) * int'(SegBanks)) begin
          release_next_write = 1'b1;
        end
      end
    end
  end

  // counter increments
  `MTM_COVER(count_frame_in, ing_any.frame_in)
  `MTM_COVER(count_staging_full, ing_any.staging_full)
  `MTM_COVER(count_fcs_error, ing_any.fcs_error)
  `MTM_COVER(count_runt, ing_any.runt)
  `MTM_COVER(count_oversize, ing_any.oversize)
  `MTM_COVER(count_bad_tkeep, ing_any.bad_tkeep)
  `MTM_COVER(count_bad_dest, ing_any.bad_dest)
  `MTM_COVER(count_bad_stream, ing_any.bad_stream)
  `MTM_COVER(count_sched_full, ing_any.sched_full)
  `MTM_COVER(count_be_full, ing_any.be_full)
  `MTM_COVER(count_pool_full, ing_any.pool_full)
  `MTM_COVER(count_ring_drop, ing_any.ring_drop)
  `MTM_COVER(count_truncated, ing_any.truncated)
  `MTM_COVER(count_reset_discard, ing_any.reset_discard)
  `MTM_COVER(count_frame_out, egr_any.frame_out)
  `MTM_COVER(count_ct_errored, egr_any.ct_errored)
  `MTM_COVER(count_ct_skipped, egr_any.ct_skipped)
  `MTM_COVER(count_underrun, egr_any.underrun)
  `MTM_COVER(count_too_long, egr_any.too_long)
  `MTM_COVER(count_mc_drop, |mc_drop_i)

  // pool segment release
  `MTM_COVER(release_beside_next_write, release_next_write)

  // reset entered under traffic, so these points are not disabled by reset
  `MTM_COVER(reset_under_traffic, !rst_ni && $past(rst_ni) && $past(|in_valid_i) &&
             $past(|out_valid_i), clk_i, 1'b1)
  `MTM_COVER(reset_pool_held, !rst_ni && $past(rst_ni) && $past(pool_status_i.in_use != '0),
             clk_i, 1'b1)
  `MTM_COVER(reset_ring_frames, !rst_ni && $past(rst_ni) && $past(ring_status_i.descs != '0),
             clk_i, 1'b1)

endmodule

bind mtm_top mtm_cover_top u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (s_axis_tvalid_i),
    .out_valid_i  (m_axis_tvalid_o),
    .ing_evt_i    (ing_evt),
    .be_rsp_i     (be_rsv_rsp),
    .sched_rsp_i  (sched_rsv_rsp),
    .egr_evt_i    (egr_evt),
    .mc_drop_i    (mc_drop),
    .read_evt_i   (be_read_evt),
    .wr_cmd_i     (wr_cmd),
    .pool_status_i(pool_status),
    .ring_status_i(ring_status)
);
