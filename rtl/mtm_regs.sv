`include "mtm_assert.svh"

module mtm_regs
  import mtm_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            psel_i,
    input  logic                            penable_i,
    input  logic                            pwrite_i,
    input  logic           [  ApbAddrW-1:0] paddr_i,
    input  word_t                           pwdata_i,
    input  keep_t                           pstrb_i,
    // protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [           2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            pready_o,
    output word_t                           prdata_o,
    output logic                            pslverr_o,
    output stream_cfg_t    [NumStreams-1:0] stream_cfg_o,
    output portmap_t                        ingress_en_o,
    output portmap_t                        egress_en_o,
    // reservation outcomes are counted from the responses, not from the ingress events
    /* verilator lint_off UNUSEDSIGNAL */
    input  ing_evt_t       [  NumPorts-1:0] ing_evt_i,
    input  be_rsv_rsp_t    [  NumPorts-1:0] be_rsv_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sched_rsv_rsp_t [  NumPorts-1:0] sched_rsv_rsp_i,
    input  egr_evt_t       [  NumPorts-1:0] egr_evt_i,
    output reg_req_t                        gate_req_o,
    input  reg_rsp_t       [  NumPorts-1:0] gate_rsp_i,
    output pool_cfg_t                       pool_cfg_o,
    input  pool_status_t                    pool_status_i,
    input  vpos_t          [ NumQueues-1:0] rsv_ptr_i,
    input  vpos_t          [ NumQueues-1:0] release_i,
    output ring_size_req_t                  ring_size_req_o,
    input  ring_size_rsp_t                  ring_size_rsp_i,
    input  ring_status_t                    ring_status_i,
    input  portmap_t                        mc_drop_i
);

  // register map
  localparam word_t IdValue = 32'h4D54_4D01;
  localparam logic [ApbAddrW-1:0] AddrId = 16'h0000;
  localparam logic [ApbAddrW-1:0] AddrBuild = 16'h0004;
  localparam logic [ApbAddrW-1:0] AddrIngressEn = 16'h0008;
  localparam logic [ApbAddrW-1:0] AddrEgressEn = 16'h000C;
  localparam logic [ApbAddrW-1:0] AddrPoolCfg = 16'h0010;
  localparam logic [ApbAddrW-1:0] AddrPoolStatus = 16'h0014;
  localparam logic [ApbAddrW-1:0] AddrPoolWatermark = 16'h0018;
  localparam logic [ApbAddrW-1:0] AddrRingCfg = 16'h001C;
  localparam logic [ApbAddrW-1:0] AddrRingStatus = 16'h0020;
  localparam logic [ApbAddrW-1:0] AddrRingWatermark = 16'h0024;
  localparam logic [ApbAddrW-1:0] AddrDescWatermark = 16'h0028;
  localparam logic [ApbAddrW-1:0] AddrVersion = 16'h002C;
  localparam int unsigned ByteOffsetW = 2;
  localparam int unsigned WordAddrW = ApbAddrW - ByteOffsetW;
  localparam int unsigned StreamRegionW = WordAddrW - StreamW;
  localparam logic [StreamRegionW-1:0] StreamRegion = StreamRegionW'(1);
  localparam int unsigned QueueFieldW = 5;
  localparam int unsigned QueueRegionW = WordAddrW - QueueFieldW;
  localparam logic [QueueRegionW-1:0] QueueRegion = QueueRegionW'(4);
  localparam int unsigned CountRegionW = 4;
  localparam int unsigned CountPortFieldW = 5;
  localparam int unsigned CountIndexW = 4;
  localparam logic [CountRegionW-1:0] CountRegion = CountRegionW'(1);
  localparam int unsigned GatePortFieldW = 5;
  localparam int unsigned GateOffsetW = 8;
  localparam int unsigned IngCounters = $bits(ing_evt_t);
  localparam int unsigned EgrCounters = $bits(egr_evt_t) + 1;
  localparam int unsigned IngIndexW = $clog2(IngCounters);
  localparam int unsigned EgrIndexW = $clog2(EgrCounters);
  localparam int unsigned BuildFieldW = 8;
  localparam int unsigned BacklogW = 2;
  localparam int unsigned PoolEnableBit = 16;

  typedef logic [BacklogW-1:0] event_backlog_t;
  typedef logic [BacklogW:0] event_total_t;

  typedef struct packed {
    logic [StreamRegionW-1:0] region;
    stream_t                  index;
  } stream_addr_t;

  typedef struct packed {
    logic [QueueRegionW-1:0] region;
    logic [QueueFieldW-1:0]  index;
  } queue_addr_t;

  typedef struct packed {
    logic [CountRegionW-1:0]    region;
    logic [CountPortFieldW-1:0] port;
    logic                       egress;
    logic [CountIndexW-1:0]     index;
  } count_addr_t;

  typedef struct packed {
    logic                      window;
    logic [GatePortFieldW-1:0] port;
    logic [GateOffsetW-1:0]    offset;
  } gate_addr_t;

  typedef struct packed {
    logic                     enable;
    logic [WordBits-LenW-2:0] reserved;
    len_t                     max_len;
  } stream_word_t;

  typedef struct packed {
    logic [WordBits-PoolEnableBit-2:0]   reserved_high;
    logic                                enable;
    logic [PoolEnableBit-ThresholdW-1:0] reserved_low;
    threshold_t                          threshold;
  } pool_cfg_word_t;

  typedef struct packed {
    logic [WordBits-6:0] reserved;
    logic                lent;
    logic                empty;
    logic                change;
    ring_size_e          size;
  } ring_status_word_t;

  typedef struct packed {
    logic [BuildFieldW-1:0] pool_seg_banks;
    logic [BuildFieldW-1:0] fixed_banks;
    logic [BuildFieldW-1:0] log2_banks;
    logic [BuildFieldW-1:0] ports;
  } build_word_t;

  localparam build_word_t BuildValue = '{
      pool_seg_banks: BuildFieldW'(PoolSegBanks),
      fixed_banks: BuildFieldW'(FixedBanks),
      log2_banks: BuildFieldW'(BankW),
      ports: BuildFieldW'(NumPorts)
  };

  typedef struct packed {
    logic [WordBits-2*BuildFieldW-1:0] reserved;
    logic [BuildFieldW-1:0]            major;
    logic [BuildFieldW-1:0]            minor;
  } version_word_t;

  // block version 1.0
  localparam version_word_t VersionValue = '{reserved: '0, major: BuildFieldW'(1), minor: '0};

  typedef enum logic [4:0] {
    TargetNone,
    TargetId,
    TargetBuild,
    TargetVersion,
    TargetIngressEn,
    TargetEgressEn,
    TargetPoolCfg,
    TargetPoolStatus,
    TargetPoolWatermark,
    TargetRingCfg,
    TargetRingStatus,
    TargetRingWatermark,
    TargetDescWatermark,
    TargetStream,
    TargetQueueWatermark,
    TargetIngCount,
    TargetEgrCount,
    TargetGate
  } target_e;

  // address decode
  stream_addr_t stream_addr;
  queue_addr_t  queue_addr;
  count_addr_t  count_addr;
  // the offset inside a gate window is decoded by the gate
  /* verilator lint_off UNUSEDSIGNAL */
  gate_addr_t   gate_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  target_e      target;

  assign stream_addr = stream_addr_t'(paddr_i[ApbAddrW-1:ByteOffsetW]);
  assign queue_addr  = queue_addr_t'(paddr_i[ApbAddrW-1:ByteOffsetW]);
  assign count_addr  = count_addr_t'(paddr_i[ApbAddrW-1:ByteOffsetW]);
  assign gate_addr   = gate_addr_t'(paddr_i[ApbAddrW-1:ByteOffsetW]);

  always_comb begin
    target = TargetNone;
    if (paddr_i[ByteOffsetW-1:0] != '0) begin
      target = TargetNone;
    end else if (paddr_i == AddrId) begin
      target = TargetId;
    end else if (paddr_i == AddrBuild) begin
      target = TargetBuild;
    end else if (paddr_i == AddrVersion) begin
      target = TargetVersion;
    end else if (paddr_i == AddrIngressEn) begin
      target = TargetIngressEn;
    end else if (paddr_i == AddrEgressEn) begin
      target = TargetEgressEn;
    end else if (paddr_i == AddrPoolCfg) begin
      target = TargetPoolCfg;
    end else if (paddr_i == AddrPoolStatus) begin
      target = TargetPoolStatus;
    end else if (paddr_i == AddrPoolWatermark) begin
      target = TargetPoolWatermark;
    end else if (paddr_i == AddrRingCfg) begin
      target = TargetRingCfg;
    end else if (paddr_i == AddrRingStatus) begin
      target = TargetRingStatus;
    end else if (paddr_i == AddrRingWatermark) begin
      target = TargetRingWatermark;
    end else if (paddr_i == AddrDescWatermark) begin
      target = TargetDescWatermark;
    end else if (stream_addr.region == StreamRegion) begin
      target = TargetStream;
    end else if ((queue_addr.region == QueueRegion) && (int'(queue_addr.index) < NumQueues)) begin
      target = TargetQueueWatermark;
    end else if ((count_addr.region == CountRegion) && (int'(count_addr.port) < NumPorts)) begin
      if (!count_addr.egress && (int'(count_addr.index) < IngCounters)) begin
        target = TargetIngCount;
      end else if (count_addr.egress && (int'(count_addr.index) < EgrCounters)) begin
        target = TargetEgrCount;
      end
    end else if (gate_addr.window && (int'(gate_addr.port) < NumPorts)) begin
      target = TargetGate;
    end
  end

  // access checks
  // bits 30:11 of a stream entry and bits 31:17 of POOL_CFG are ignored on write
  /* verilator lint_off UNUSEDSIGNAL */
  stream_word_t   stream_wdata;
  pool_cfg_word_t pool_cfg_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           len_in_range;
  logic           len_invalid;
  logic           threshold_invalid;
  logic           size_invalid;
  ring_size_e     size_wdata;
  logic           access_error;

  assign stream_wdata = stream_word_t'(pwdata_i);
  assign len_in_range = (int'(stream_wdata.max_len) >= MinFrameBytes) &&
      (int'(stream_wdata.max_len) <= MaxFrameBytes);
  assign len_invalid = stream_wdata.enable && !len_in_range;

  // a threshold above 1023 would otherwise wrap to a small one
  assign pool_cfg_wdata = pool_cfg_word_t'(pwdata_i);
  assign threshold_invalid = pool_cfg_wdata.reserved_low != '0;

  // SIZE 3 names no ring and is refused without asking the pool
  assign size_wdata = ring_size_e'(pwdata_i[1:0]);
  assign size_invalid = pwdata_i[1:0] == 2'd3;

  always_comb begin
    access_error = 1'b0;
    if (target == TargetNone) begin
      access_error = 1'b1;
    end else if (pwrite_i) begin
      access_error = (pstrb_i != '1) || (target == TargetId) || (target == TargetBuild) ||
          (target == TargetVersion) || (target == TargetPoolStatus) ||
          (target == TargetRingStatus) ||
          ((target == TargetStream) && len_invalid) ||
          ((target == TargetPoolCfg) && threshold_invalid) ||
          ((target == TargetRingCfg) && size_invalid);
    end
  end

  // configuration and counter state
  portmap_t ingress_en_d;
  portmap_t ingress_en_q;
  portmap_t egress_en_d;
  portmap_t egress_en_q;
  stream_cfg_t [NumStreams-1:0] stream_cfg_d;
  stream_cfg_t [NumStreams-1:0] stream_cfg_q;
  pool_cfg_t pool_cfg_d;
  pool_cfg_t pool_cfg_q;
  word_t ing_count[NumPorts][IngCounters];
  word_t egr_count[NumPorts][EgrCounters];
  logic [NumPorts-1:0][IngCounters-1:0] ing_clear;
  logic [NumPorts-1:0][EgrCounters-1:0] egr_clear;

  // APB response and gate window state
  logic pready_d;
  logic pready_q;
  logic pslverr_d;
  logic pslverr_q;
  word_t prdata_d;
  word_t prdata_q;
  reg_req_t gate_req_d;
  reg_req_t gate_req_q;
  port_t gate_port_d;
  port_t gate_port_q;
  ring_size_req_t ring_req_d;
  ring_size_req_t ring_req_q;
  ring_status_word_t ring_status_d;
  ring_status_word_t ring_status_q;
  reg_rsp_t gate_response;
  logic setup;
  logic commit;
  word_t read_data;

  // Writes take effect in the last access cycle, from the address and data the master holds
  // stable through the transfer.
  assign setup  = psel_i && !penable_i;
  assign commit = psel_i && penable_i && pwrite_i && pready_q && !pslverr_q;

  // register writes
  always_comb begin
    ingress_en_d = ingress_en_q;
    egress_en_d  = egress_en_q;
    stream_cfg_d = stream_cfg_q;
    pool_cfg_d   = pool_cfg_q;
    if (commit) begin
      unique case (target)
        TargetIngressEn: ingress_en_d = pwdata_i[NumPorts-1:0];
        TargetEgressEn: egress_en_d = pwdata_i[NumPorts-1:0];
        TargetPoolCfg: begin
          pool_cfg_d.enable    = pool_cfg_wdata.enable;
          pool_cfg_d.threshold = pool_cfg_wdata.threshold;
        end
        TargetStream: begin
          stream_cfg_d[stream_addr.index].enable  = stream_wdata.enable;
          stream_cfg_d[stream_addr.index].max_len = stream_wdata.max_len;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingress_en_q <= '1;
      egress_en_q  <= '1;
      stream_cfg_q <= '0;
      pool_cfg_q   <= '{enable: 1'b1, threshold: ThresholdW'(ThresholdReset)};
    end else begin
      ingress_en_q <= ingress_en_d;
      egress_en_q  <= egress_en_d;
      stream_cfg_q <= stream_cfg_d;
      pool_cfg_q   <= pool_cfg_d;
    end
  end

  assign ingress_en_o = ingress_en_q;
  assign egress_en_o  = egress_en_q;
  assign stream_cfg_o = stream_cfg_q;
  assign pool_cfg_o   = pool_cfg_q;

  // watermarks
  vpos_t      queue_mark   [NumQueues];
  seg_count_t pool_in_use;
  seg_count_t pool_mark;
  logic       pool_restart;

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_mark
    vpos_t occupancy;
    logic  restart;

    assign occupancy = rsv_ptr_i[q] - release_i[q];
    assign restart = commit && (target == TargetQueueWatermark) &&
        (queue_addr.index == QueueFieldW'(q));

    // the sample is unused here, a read sees only the mark
    /* verilator lint_off PINCONNECTEMPTY */
    mtm_regs_watermark #(
        .Width(VposW)
    ) u_watermark (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .value_i  (occupancy),
        .restart_i(restart),
        .sample_o (),
        .mark_o   (queue_mark[q])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    `MTM_ASSERT(OccupancyInRange, int'(occupancy) <= MaxQueueWords)
  end

  assign pool_restart = commit && (target == TargetPoolWatermark);

  mtm_regs_watermark #(
      .Width(SegCountW)
  ) u_pool_watermark (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .value_i  (pool_status_i.in_use),
      .restart_i(pool_restart),
      .sample_o (pool_in_use),
      .mark_o   (pool_mark)
  );

  // ring watermarks
  ring_vpos_t  ring_mark;
  desc_count_t desc_mark;
  logic        ring_restart;
  logic        desc_restart;

  assign ring_restart = commit && (target == TargetRingWatermark);
  assign desc_restart = commit && (target == TargetDescWatermark);

  /* verilator lint_off PINCONNECTEMPTY */
  mtm_regs_watermark #(
      .Width(RingVposW)
  ) u_ring_watermark (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .value_i  (ring_status_i.words),
      .restart_i(ring_restart),
      .sample_o (),
      .mark_o   (ring_mark)
  );

  mtm_regs_watermark #(
      .Width(DescCountW)
  ) u_desc_watermark (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .value_i  (ring_status_i.descs),
      .restart_i(desc_restart),
      .sample_o (),
      .mark_o   (desc_mark)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // event counters
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    ing_evt_t       ing_inc;
    rsv_status_e    be_status;
    logic           be_answered;
    logic           sched_answered;
    event_backlog_t frame_in_backlog_d;
    event_backlog_t frame_in_backlog_q;
    event_backlog_t sched_full_backlog_d;
    event_backlog_t sched_full_backlog_q;
    event_total_t   frame_in_total;
    event_total_t   sched_full_total;

    // reservation outcomes
    // The response registers of the reserve drive these counts directly, so an outcome is
    // counted in the cycle after its decision. Both contexts of a port report frame_in, and
    // sched_full also comes from the ingress, so these two keep a backlog.
    assign be_answered = be_rsv_rsp_i[p].valid;
    assign be_status = be_rsv_rsp_i[p].status;
    assign sched_answered = sched_rsv_rsp_i[p].valid;

    always_comb begin
      frame_in_total = event_total_t'(frame_in_backlog_q) +
          event_total_t'(be_answered && (be_status == RsvOk)) +
          event_total_t'(sched_answered && sched_rsv_rsp_i[p].ok);
      sched_full_total = event_total_t'(sched_full_backlog_q) +
          event_total_t'(ing_evt_i[p].sched_full) +
          event_total_t'(sched_answered && !sched_rsv_rsp_i[p].ok);

      ing_inc = ing_evt_i[p];
      ing_inc.frame_in = frame_in_total != '0;
      ing_inc.sched_full = sched_full_total != '0;
      ing_inc.be_full = be_answered && (be_status == RsvQueueFull);
      ing_inc.pool_full = be_answered && (be_status == RsvPoolFull);
      ing_inc.ring_drop = be_answered && (be_status == RsvRingDrop);

      frame_in_backlog_d = event_backlog_t'(frame_in_total - event_total_t'(ing_inc.frame_in));
      sched_full_backlog_d =
          event_backlog_t'(sched_full_total - event_total_t'(ing_inc.sched_full));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        frame_in_backlog_q   <= '0;
        sched_full_backlog_q <= '0;
      end else begin
        frame_in_backlog_q   <= frame_in_backlog_d;
        sched_full_backlog_q <= sched_full_backlog_d;
      end
    end

    `MTM_ASSERT(FrameInBacklogBound, frame_in_backlog_q != '1)
    `MTM_ASSERT(SchedFullBacklogBound, sched_full_backlog_q != '1)

    for (genvar i = 0; i < IngCounters; i++) begin : g_ing
      assign ing_clear[p][i] = commit && (target == TargetIngCount) &&
          (count_addr.port == CountPortFieldW'(p)) && (count_addr.index == CountIndexW'(i));

      mtm_regs_counter #(
          .Width(WordBits)
      ) u_counter (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .inc_i  (ing_inc[i]),
          .clear_i(ing_clear[p][i]),
          .count_o(ing_count[p][i])
      );
    end

    logic [EgrCounters-1:0] egr_inc;

    assign egr_inc = {mc_drop_i[p], egr_evt_i[p]};

    for (genvar i = 0; i < EgrCounters; i++) begin : g_egr
      assign egr_clear[p][i] = commit && (target == TargetEgrCount) &&
          (count_addr.port == CountPortFieldW'(p)) && (count_addr.index == CountIndexW'(i));

      mtm_regs_counter #(
          .Width(WordBits)
      ) u_counter (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .inc_i  (egr_inc[i]),
          .clear_i(egr_clear[p][i]),
          .count_o(egr_count[p][i])
      );
    end
  end

  // read data
  stream_word_t stream_rdata;

  assign stream_rdata = '{
          enable: stream_cfg_q[stream_addr.index].enable,
          reserved: '0,
          max_len: stream_cfg_q[stream_addr.index].max_len
      };

  pool_cfg_word_t pool_cfg_rdata;

  assign pool_cfg_rdata = '{
          reserved_high: '0,
          enable: pool_cfg_q.enable,
          reserved_low: '0,
          threshold: pool_cfg_q.threshold
      };

  always_comb begin
    read_data = '0;
    unique case (target)
      TargetId: read_data = IdValue;
      TargetBuild: read_data = BuildValue;
      TargetVersion: read_data = VersionValue;
      TargetIngressEn: read_data = WordBits'(ingress_en_q);
      TargetEgressEn: read_data = WordBits'(egress_en_q);
      TargetPoolCfg: read_data = pool_cfg_rdata;
      TargetPoolStatus: read_data = WordBits'(pool_in_use);
      TargetPoolWatermark: read_data = WordBits'(pool_mark);
      TargetRingCfg: read_data = WordBits'(ring_status_q.size);
      TargetRingStatus: read_data = ring_status_q;
      TargetRingWatermark: read_data = WordBits'(ring_mark);
      TargetDescWatermark: read_data = WordBits'(desc_mark);
      TargetStream: read_data = stream_rdata;
      TargetQueueWatermark: read_data = WordBits'(queue_mark[QueueW'(queue_addr.index)]);
      TargetIngCount: read_data = ing_count[port_t'(count_addr.port)][IngIndexW'(count_addr.index)];
      TargetEgrCount: read_data = egr_count[port_t'(count_addr.port)][EgrIndexW'(count_addr.index)];
      default: read_data = '0;
    endcase
  end

  // APB response and gate window
  assign gate_response = gate_rsp_i[gate_port_q];

  always_comb begin
    pready_d    = 1'b0;
    pslverr_d   = 1'b0;
    prdata_d    = prdata_q;
    gate_req_d  = gate_req_q;
    gate_port_d = gate_port_q;
    ring_req_d  = ring_req_q;

    if (setup) begin
      if ((target == TargetGate) && !access_error) begin
        gate_req_d  = '{valid: 1'b1, write: pwrite_i, addr: paddr_i, wdata: pwdata_i};
        gate_port_d = port_t'(gate_addr.port);
      end else if ((target == TargetRingCfg) && pwrite_i && !access_error) begin
        ring_req_d = '{valid: 1'b1, size: size_wdata};
      end else begin
        pready_d  = 1'b1;
        pslverr_d = access_error;
        prdata_d  = (pwrite_i || access_error) ? '0 : read_data;
      end
    end

    if (gate_req_q.valid && gate_response.ready) begin
      gate_req_d.valid = 1'b0;
      pready_d         = 1'b1;
      pslverr_d        = gate_response.error;
      prdata_d         = (gate_req_q.write || gate_response.error) ? '0 : gate_response.rdata;
    end

    if (ring_req_q.valid && ring_size_rsp_i.done) begin
      ring_req_d = '0;
      pready_d   = 1'b1;
      pslverr_d  = ring_size_rsp_i.error;
      prdata_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= '0;
      gate_req_q  <= '0;
      gate_port_q <= '0;
      ring_req_q  <= '0;
      ring_status_q <= '{reserved: '0, lent: 1'b0, empty: 1'b1, change: 1'b1, size: RingFull};
    end else begin
      pready_q    <= pready_d;
      pslverr_q   <= pslverr_d;
      prdata_q    <= prdata_d;
      gate_req_q  <= gate_req_d;
      gate_port_q <= gate_port_d;
      ring_req_q  <= ring_req_d;
      ring_status_q <= ring_status_d;
    end
  end

  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o = prdata_q;
  assign gate_req_o = gate_req_q;
  assign ring_size_req_o = ring_req_q;

  // ring status as seen by a read in the next setup phase
  assign ring_status_d = '{
          reserved: '0,
          lent: ring_status_i.lent,
          empty: ring_status_i.empty,
          change: ring_status_i.change,
          size: ring_status_i.size
      };

  // APB handshake
  `MTM_ASSERT_KNOWN(SelectKnown, psel_i)
  `MTM_ASSERT(ControlKnown, psel_i |-> !$isunknown({penable_i, pwrite_i, paddr_i, pstrb_i}))
  `MTM_ASSERT(EnableNeedsSelect, penable_i |-> psel_i)
  `MTM_ASSERT(AccessFollowsSetup, setup |=> psel_i && penable_i)
  `MTM_ASSERT(HeldUntilReady, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                              ({pwrite_i, paddr_i, pwdata_i, pstrb_i}))
  `MTM_ASSERT(ReadyOnlyInAccess, pready_o |-> psel_i && penable_i)
  `MTM_ASSERT(ErrorOnlyWithReady, pslverr_o |-> pready_o)

  // pool inputs
  `MTM_ASSERT_KNOWN(PoolStatusKnown, pool_status_i)
  `MTM_ASSERT(PoolInUseInRange, int'(pool_status_i.in_use) <= NumPoolSegs)

  // gate window handshake
  logic [NumPorts-1:0] gate_ready;

  for (genvar p = 0; p < NumPorts; p++) begin : g_gate_ready
    assign gate_ready[p] = gate_rsp_i[p].ready;
  end

  `MTM_ASSERT(GateHeldUntilReady,
              gate_req_o.valid && !gate_response.ready |=> gate_req_o.valid && $stable(gate_req_o))
  `MTM_ASSERT(GateReadyOnlyAddressed,
              |gate_ready |-> gate_req_o.valid && (gate_ready == (NumPorts'(1) << gate_port_q)))
  `MTM_ASSERT(NoSetupWhileGateBusy, !(setup && gate_req_q.valid))
  `MTM_COVER(GateWaitState, gate_req_o.valid && psel_i && penable_i && !pready_o)
  `MTM_COVER(SlaveError, pslverr_o)

  // ring size handshake
  `MTM_ASSERT_KNOWN(RingResponseKnown, ring_size_rsp_i.done)
  `MTM_ASSERT(RingResponseOnlyRequested, ring_size_rsp_i.done |-> ring_size_req_o.valid)
  `MTM_ASSERT(RingHeldUntilDone,
              ring_size_req_o.valid && !ring_size_rsp_i.done |=> ring_size_req_o.valid && $stable
              (ring_size_req_o))
  `MTM_ASSERT(RingRequestLegal,
              ring_size_req_o.valid |-> ring_size_req_o.size != ring_size_e'(2'd3))
  `MTM_ASSERT(NoSetupWhileRingBusy, !(setup && ring_req_q.valid))
  `MTM_ASSERT(RingDecidedSoon, ring_size_req_o.valid |-> ##[0:2] ring_size_rsp_i.done)
  `MTM_COVER(RingWaitState, ring_size_req_o.valid && !ring_size_rsp_i.done)

endmodule
