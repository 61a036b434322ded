`include "mtm_assert.svh"

module mtm_top
  import mtm_pkg::*;
  import mtm_gate_pkg::NsW;
  import mtm_gate_pkg::FracW;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic      [NumPorts-1:0] s_axis_tvalid_i,
    output logic      [NumPorts-1:0] s_axis_tready_o,
    input  word_t     [NumPorts-1:0] s_axis_tdata_i,
    input  keep_t     [NumPorts-1:0] s_axis_tkeep_i,
    input  logic      [NumPorts-1:0] s_axis_tlast_i,
    input  ing_user_t [NumPorts-1:0] s_axis_tuser_i,
    output logic      [NumPorts-1:0] m_axis_tvalid_o,
    input  logic      [NumPorts-1:0] m_axis_tready_i,
    output word_t     [NumPorts-1:0] m_axis_tdata_o,
    output keep_t     [NumPorts-1:0] m_axis_tkeep_o,
    output logic      [NumPorts-1:0] m_axis_tlast_o,
    output egr_user_t [NumPorts-1:0] m_axis_tuser_o,
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic      [ApbAddrW-1:0] paddr_i,
    input  word_t                    pwdata_i,
    input  keep_t                    pstrb_i,
    input  logic      [ApbProtW-1:0] pprot_i,
    output logic                     pready_o,
    output word_t                    prdata_o,
    output logic                     pslverr_o,
    input  logic      [     NsW-1:0] time_ns_i,
    input  logic      [   FracW-1:0] time_frac_i
);

  logic rst_n;

  // the ring port sum wraps by itself
  if ((NumPorts & (NumPorts - 1)) != 0) begin : g_ports_check
    $error("NumPorts must be a power of two");
  end

  // configuration
  stream_cfg_t [NumStreams-1:0] stream_cfg;
  portmap_t ingress_en;
  portmap_t egress_en;
  ing_evt_t [NumPorts-1:0] ing_evt;
  egr_evt_t [NumPorts-1:0] egr_evt;
  reg_req_t gate_req;
  reg_rsp_t [NumPorts-1:0] gate_rsp;
  pool_cfg_t pool_cfg;
  pool_status_t pool_status;

  // ingress to reserve
  sched_rsv_req_t [NumPorts-1:0] sched_rsv_req;
  sched_rsv_rsp_t [NumPorts-1:0] sched_rsv_rsp;
  be_rsv_req_t [NumPorts-1:0] be_rsv_req;
  logic [NumPorts-1:0] be_rsv_ack;
  be_rsv_rsp_t [NumPorts-1:0] be_rsv_rsp;
  wr_req_t [NumPorts-1:0] wr_req;
  logic [NumPorts-1:0] wr_gnt;
  word_t [NumPorts-1:0] wr_data;

  // bank array
  bank_cmd_t [NumPorts-1:0] wr_cmd;
  bank_cmd_t [NumPorts-1:0] rd_cmd;
  logic [NumBanks-1:0] rd_busy;
  word_t [NumPorts-1:0] rd_data;

  // reserve to egress
  vpos_t [NumQueues-1:0] frontier;
  vpos_t [NumQueues-1:0] rsv_ptr;
  vpos_t [NumQueues-1:0] release_vpos;
  head_status_t [NumPorts-1:0] head_status;

  // detours between reserve, pool and egress
  detour_t [NumPorts-1:0][MaxDetours-1:0] be_detour;
  link_t [NumPoolSegs-1:0] pool_link;
  logic [NumPorts-1:0] be_idle;
  logic [NumPorts-1:0] be_idle_return;
  be_read_evt_t [NumPorts-1:0] be_read_evt;

  // reserve to pool
  logic pool_free_valid;
  seg_t pool_free_seg;
  logic pool_grant;
  port_t pool_grant_port;
  logic pool_link_set;
  seg_t pool_link_seg;
  link_t pool_link_value;
  logic [NumPorts-1:0] pool_idle_free;
  seg_t [NumPorts-1:0] pool_idle_seg;
  seg_count_t [NumPorts-1:0] pool_held;

  // multicast ring
  ring_size_req_t ring_size_req;
  ring_size_rsp_t ring_size_rsp;
  ring_status_t ring_status;
  ring_size_e ring_size;
  ring_vpos_t ring_rsv;
  ring_vpos_t ring_room;
  ring_vpos_t ring_frontier;
  logic desc_free;
  desc_t desc_next;
  logic rsv_hold;
  logic rsv_busy;
  ring_alloc_t ring_alloc;
  portmap_t ref_return;
  seg_t [NumPorts-1:0] ref_return_seg;
  desc_clear_t [NumPorts-1:0] desc_clear;
  portmap_t mc_drop;
  bank_cmd_t [NumPorts-1:0] ref_wr_cmd;
  word_t [NumPorts-1:0] ref_wr_data;

  // egress to gate
  gate_query_t [NumPorts-1:0] gate_query;
  gate_status_t [NumPorts-1:0] gate_status;
  tx_start_t [NumPorts-1:0] tx_start;

  mtm_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  mtm_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .stream_cfg_o   (stream_cfg),
      .ingress_en_o   (ingress_en),
      .egress_en_o    (egress_en),
      .ing_evt_i      (ing_evt),
      .be_rsv_rsp_i   (be_rsv_rsp),
      .sched_rsv_rsp_i(sched_rsv_rsp),
      .egr_evt_i      (egr_evt),
      .gate_req_o     (gate_req),
      .gate_rsp_i     (gate_rsp),
      .pool_cfg_o     (pool_cfg),
      .pool_status_i  (pool_status),
      .rsv_ptr_i      (rsv_ptr),
      .release_i      (release_vpos),
      .ring_size_req_o(ring_size_req),
      .ring_size_rsp_i(ring_size_rsp),
      .ring_status_i  (ring_status),
      .mc_drop_i      (mc_drop)
  );

  // ingress ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_ingress
    mtm_ingress u_ingress (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .s_tvalid_i     (s_axis_tvalid_i[p]),
        .s_tready_o     (s_axis_tready_o[p]),
        .s_tdata_i      (s_axis_tdata_i[p]),
        .s_tkeep_i      (s_axis_tkeep_i[p]),
        .s_tlast_i      (s_axis_tlast_i[p]),
        .s_tuser_i      (s_axis_tuser_i[p]),
        .itime_i        (time_ns_i[ITimeLsb+:ITimeW]),
        .enable_i       (ingress_en[p]),
        .stream_cfg_i   (stream_cfg),
        .sched_rsv_req_o(sched_rsv_req[p]),
        .sched_rsv_rsp_i(sched_rsv_rsp[p]),
        .be_rsv_req_o   (be_rsv_req[p]),
        .be_rsv_ack_i   (be_rsv_ack[p]),
        .be_rsv_rsp_i   (be_rsv_rsp[p]),
        .wr_req_o       (wr_req[p]),
        .wr_gnt_i       (wr_gnt[p]),
        .evt_o          (ing_evt[p])
    );

    assign wr_data[p] = wr_req[p].data;
  end

  mtm_reserve u_reserve (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .sched_rsv_req_i  (sched_rsv_req),
      .sched_rsv_rsp_o  (sched_rsv_rsp),
      .be_rsv_req_i     (be_rsv_req),
      .be_rsv_ack_o     (be_rsv_ack),
      .be_rsv_rsp_o     (be_rsv_rsp),
      .wr_req_i         (wr_req),
      .wr_gnt_o         (wr_gnt),
      .wr_cmd_o         (wr_cmd),
      .rd_busy_i        (rd_busy),
      .frontier_o       (frontier),
      .rsv_ptr_o        (rsv_ptr),
      .head_status_o    (head_status),
      .release_i        (release_vpos),
      .pool_cfg_i       (pool_cfg),
      .be_read_evt_i    (be_read_evt),
      .be_idle_i        (be_idle),
      .be_detour_o      (be_detour),
      .be_idle_return_o (be_idle_return),
      .pool_free_valid_i(pool_free_valid),
      .pool_free_seg_i  (pool_free_seg),
      .pool_held_i      (pool_held),
      .pool_grant_o     (pool_grant),
      .pool_grant_port_o(pool_grant_port),
      .pool_link_set_o  (pool_link_set),
      .pool_link_seg_o  (pool_link_seg),
      .pool_link_o      (pool_link_value),
      .pool_idle_free_o (pool_idle_free),
      .pool_idle_seg_o  (pool_idle_seg),
      .egress_en_i      (egress_en),
      .ring_size_i      (ring_size),
      .ring_rsv_i       (ring_rsv),
      .ring_room_i      (ring_room),
      .desc_free_i      (desc_free),
      .desc_next_i      (desc_next),
      .rsv_hold_i       (rsv_hold),
      .rsv_busy_o       (rsv_busy),
      .ring_alloc_o     (ring_alloc),
      .ref_return_o     (ref_return),
      .ref_return_seg_o (ref_return_seg),
      .mc_drop_o        (mc_drop),
      .ring_frontier_o  (ring_frontier),
      .ref_wr_cmd_o     (ref_wr_cmd),
      .ref_wr_data_o    (ref_wr_data)
  );

  mtm_pool u_pool (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .free_valid_o    (pool_free_valid),
      .free_seg_o      (pool_free_seg),
      .grant_i         (pool_grant),
      .grant_port_i    (pool_grant_port),
      .link_set_i      (pool_link_set),
      .link_seg_i      (pool_link_seg),
      .link_i          (pool_link_value),
      .read_evt_i      (be_read_evt),
      .idle_free_i     (pool_idle_free),
      .idle_seg_i      (pool_idle_seg),
      .link_o          (pool_link),
      .held_o          (pool_held),
      .status_o        (pool_status),
      .ring_size_req_i (ring_size_req),
      .ring_size_rsp_o (ring_size_rsp),
      .rsv_hold_o      (rsv_hold),
      .rsv_busy_i      (rsv_busy),
      .ring_size_o     (ring_size),
      .ring_rsv_o      (ring_rsv),
      .ring_room_o     (ring_room),
      .desc_free_o     (desc_free),
      .desc_next_o     (desc_next),
      .ring_alloc_i    (ring_alloc),
      .ref_return_i    (ref_return),
      .ref_return_seg_i(ref_return_seg),
      .desc_clear_i    (desc_clear),
      .ring_status_o   (ring_status)
  );

  mtm_bankarray u_bankarray (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .wr_cmd_i     (wr_cmd),
      .wr_data_i    (wr_data),
      .ref_wr_cmd_i (ref_wr_cmd),
      .ref_wr_data_i(ref_wr_data),
      .rd_cmd_i     (rd_cmd),
      .rd_busy_o    (rd_busy),
      .rd_data_o    (rd_data)
  );

  // egress ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_egress
    localparam int unsigned BeQueue = p;
    localparam int unsigned SchedQueue = NumPorts + p;

    mtm_egress #(
        .Port(p)
    ) u_egress (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .enable_i        (egress_en[p]),
        .be_frontier_i   (frontier[BeQueue]),
        .sched_frontier_i(frontier[SchedQueue]),
        .be_rsv_ptr_i    (rsv_ptr[BeQueue]),
        .sched_rsv_ptr_i (rsv_ptr[SchedQueue]),
        .head_status_i   (head_status[p]),
        .be_detour_i     (be_detour[p]),
        .link_i          (pool_link),
        .be_idle_return_i(be_idle_return[p]),
        .be_idle_o       (be_idle[p]),
        .ring_size_i     (ring_size),
        .ring_frontier_i (ring_frontier),
        .desc_clear_o    (desc_clear[p]),
        .be_read_evt_o   (be_read_evt[p]),
        .be_release_o    (release_vpos[BeQueue]),
        .sched_release_o (release_vpos[SchedQueue]),
        .rd_cmd_o        (rd_cmd[p]),
        .rd_data_i       (rd_data[p]),
        .gate_query_o    (gate_query[p]),
        .gate_status_i   (gate_status[p]),
        .tx_start_o      (tx_start[p]),
        .m_tvalid_o      (m_axis_tvalid_o[p]),
        .m_tready_i      (m_axis_tready_i[p]),
        .m_tdata_o       (m_axis_tdata_o[p]),
        .m_tkeep_o       (m_axis_tkeep_o[p]),
        .m_tlast_o       (m_axis_tlast_o[p]),
        .m_tuser_o       (m_axis_tuser_o[p]),
        .evt_o           (egr_evt[p])
    );
  end

  // gates
  mtm_gate_pkg::gate_tb_t gate_tb;

  mtm_gate_timebase u_gate_timebase (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .time_ns_i  (time_ns_i),
      .time_frac_i(time_frac_i),
      .tb_o       (gate_tb)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_gate
    mtm_gate #(
        .Port(p)
    ) u_gate (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .tb_i      (gate_tb),
        .cfg_req_i (gate_req),
        .cfg_rsp_o (gate_rsp[p]),
        .query_i   (gate_query[p]),
        .status_o  (gate_status[p]),
        .tx_start_i(tx_start[p])
    );
  end

  // input pins
  `MTM_ASSERT_KNOWN(ResetKnown, rst_ni, clk_i, 1'b1)
  `MTM_ASSERT_KNOWN(IngressValidKnown, s_axis_tvalid_i, clk_i, rst_n)
  `MTM_ASSERT_KNOWN(EgressReadyKnown, m_axis_tready_i, clk_i, rst_n)
  `MTM_ASSERT_KNOWN(SelectKnown, psel_i, clk_i, rst_n)

  for (genvar p = 0; p < NumPorts; p++) begin : g_check_ingress
    `MTM_ASSERT(IngressBeatKnown,
                s_axis_tvalid_i[p] |-> !$isunknown(
                    {s_axis_tdata_i[p], s_axis_tkeep_i[p], s_axis_tlast_i[p], s_axis_tuser_i[p]}
                ),
                clk_i, rst_n)
  end

  // APB4 requester
  logic [ApbAddrW+WordBits+WordBytes+ApbProtW:0] apb_request;
  assign apb_request = {pwrite_i, paddr_i, pwdata_i, pstrb_i, pprot_i};

  `MTM_ASSERT(ApbEnableInSelect, penable_i |-> psel_i, clk_i, rst_n)
  `MTM_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_n)
  `MTM_ASSERT(ApbAccessUntilReady, psel_i && penable_i && !pready_o |=> psel_i && penable_i, clk_i,
              rst_n)
  `MTM_ASSERT(ApbRequestSteady, psel_i && !(penable_i && pready_o) |=> $stable(apb_request), clk_i,
              rst_n)
  `MTM_ASSERT(ApbRequestKnown, psel_i |-> !$isunknown({penable_i, pwrite_i, paddr_i, pprot_i}),
              clk_i, rst_n)
  `MTM_ASSERT(ApbWriteKnown, psel_i && pwrite_i |-> !$isunknown({pwdata_i, pstrb_i}), clk_i, rst_n)

endmodule
