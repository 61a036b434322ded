`include "mtm_assert.svh"

module mtm_reserve_checker
  import mtm_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input be_read_evt_t [   NumPorts-1:0] be_read_evt_i,
    input logic         [   NumPorts-1:0] pool_idle_free_i,
    input seg_t         [   NumPorts-1:0] pool_idle_seg_i,
    input logic                           pool_grant_i,
    input port_t                          pool_grant_port_i,
    input seg_t                           pool_free_seg_i,
    input logic         [   NumPorts-1:0] wr_gnt_i,
    input bank_cmd_t    [   NumPorts-1:0] wr_cmd_i,
    input logic         [   NumPorts-1:0] wr_ring_i,
    input port_t        [NumContexts-1:0] dest_i,
    input portmap_t                       ref_grant_i,
    input bank_cmd_t    [   NumPorts-1:0] ref_cmd_i
);

  // pool segments held by each best-effort queue
  logic [NumPorts-1:0][NumPoolSegs-1:0] holds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holds_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumPorts; q++) begin
        if (be_read_evt_i[q].seg_free) begin
          holds_q[q][be_read_evt_i[q].seg] <= 1'b0;
        end
        if (pool_idle_free_i[q]) begin
          holds_q[q][pool_idle_seg_i[q]] <= 1'b0;
        end
      end
      if (pool_grant_i) begin
        holds_q[pool_grant_port_i][pool_free_seg_i] <= 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    localparam ctx_t BeCtx = ctx_of(ClassBestEffort, port_t'(p));

    seg_t write_seg;
    seg_t ref_seg;

    assign write_seg = seg_t'((wr_cmd_i[p].bank - bank_t'(NumFixedBanks)) >> PoolSegShift);
    assign ref_seg   = seg_t'((ref_cmd_i[p].bank - bank_t'(NumFixedBanks)) >> PoolSegShift);

    `MTM_ASSERT(WriteInHeldSegment,
                wr_gnt_i[p] && !wr_ring_i[p] && wr_cmd_i[p].bank >= bank_t'(NumFixedBanks) |->
                holds_q[dest_i[BeCtx]][write_seg])
    `MTM_ASSERT(
        ReferenceInHeldSegment,
        ref_grant_i[p] && ref_cmd_i[p].bank >= bank_t'(NumFixedBanks) |-> holds_q[p][ref_seg])
  end

endmodule

bind mtm_reserve mtm_reserve_checker u_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .be_read_evt_i    (be_read_evt_i),
    .pool_idle_free_i (pool_idle_free_o),
    .pool_idle_seg_i  (pool_idle_seg_o),
    .pool_grant_i     (pool_grant_o),
    .pool_grant_port_i(pool_grant_port_o),
    .pool_free_seg_i  (pool_free_seg_i),
    .wr_gnt_i         (wr_gnt_o),
    .wr_cmd_i         (wr_cmd_o),
    .wr_ring_i        (wr_ring),
    .dest_i           (dest_q),
    .ref_grant_i      (ref_grant),
    .ref_cmd_i        (ref_cmd_q)
);
