module tb_mtm_regs;
  import mtm_pkg::*;

  localparam int unsigned GateDelay = 3;
  localparam int unsigned Seed = 32'h5eed_0002;
  localparam word_t ExpectedId = 32'h4D54_4D01;
  // banks per pool segment in bits [31:24]
  localparam word_t PoolSegField = word_t'(PoolSegWords / BankWords) << 24;
`ifdef MTM_BUILD_SMALL
  localparam word_t ExpectedBuild = 32'h0002_0608 | PoolSegField;
`else
  localparam word_t ExpectedBuild = 32'h0002_0710 | PoolSegField;
`endif
  localparam logic [15:0] AddrVersion = 16'h002C;
  localparam word_t ExpectedVersion = 32'h0000_0100;
  localparam word_t PortMask = word_t'((64'd1 << NumPorts) - 1);
  localparam logic [15:0] AddrIngressEn = 16'h0008;
  localparam logic [15:0] AddrEgressEn = 16'h000C;
  localparam word_t StreamEnable = 32'h8000_0000;
  localparam logic [15:0] AddrPoolCfg = 16'h0010;
  localparam logic [15:0] AddrPoolStatus = 16'h0014;
  localparam logic [15:0] AddrPoolWatermark = 16'h0018;
  localparam word_t PoolCfgReset = 32'h0001_02CD;
  localparam int unsigned PoolKey = NumQueues;
  localparam logic [15:0] AddrRingCfg = 16'h001C;
  localparam logic [15:0] AddrRingStatus = 16'h0020;
  localparam logic [15:0] AddrRingWatermark = 16'h0024;
  localparam logic [15:0] AddrDescWatermark = 16'h0028;
  localparam int unsigned RingKey = NumQueues + 1;
  localparam int unsigned DescKey = NumQueues + 2;
  localparam int unsigned NumMarks = NumQueues + 3;
  localparam int unsigned EgrCounters = $bits(egr_evt_t) + 1;
  localparam int unsigned McDropIndex = $bits(egr_evt_t);

  logic                          clk;
  logic                          rst_raw_n;
  logic                          rst_n;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic         [  ApbAddrW-1:0] paddr;
  word_t                         pwdata;
  keep_t                         pstrb;
  logic                          pready;
  word_t                         prdata;
  logic                          pslverr;
  stream_cfg_t  [NumStreams-1:0] stream_cfg;
  portmap_t                      ingress_en;
  portmap_t                      egress_en;
  ing_evt_t     [  NumPorts-1:0] ing_evt;
  be_rsv_rsp_t  [  NumPorts-1:0] be_rsp;
  sched_rsv_rsp_t [NumPorts-1:0] sched_rsp;
  egr_evt_t     [  NumPorts-1:0] egr_evt;
  reg_req_t                      gate_req;
  reg_rsp_t     [  NumPorts-1:0] gate_rsp;
  pool_cfg_t                     pool_cfg;
  pool_status_t                  pool_status;
  vpos_t        [ NumQueues-1:0] rsv_ptr;
  vpos_t        [ NumQueues-1:0] release_pos;
  ring_size_req_t                ring_req;
  ring_size_rsp_t                ring_rsp;
  ring_status_t                  ring_status;
  portmap_t                      mc_drop;

  mtm_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_raw_n),
      .rst_no(rst_n)
  );

  mtm_regs dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (3'b000),
      .pready_o     (pready),
      .prdata_o     (prdata),
      .pslverr_o    (pslverr),
      .stream_cfg_o (stream_cfg),
      .ingress_en_o (ingress_en),
      .egress_en_o  (egress_en),
      .ing_evt_i    (ing_evt),
      .be_rsv_rsp_i (be_rsp),
      .sched_rsv_rsp_i(sched_rsp),
      .egr_evt_i    (egr_evt),
      .gate_req_o   (gate_req),
      .gate_rsp_i   (gate_rsp),
      .pool_cfg_o   (pool_cfg),
      .pool_status_i(pool_status),
      .rsv_ptr_i    (rsv_ptr),
      .release_i    (release_pos),
      .ring_size_req_o(ring_req),
      .ring_size_rsp_i(ring_rsp),
      .ring_status_i  (ring_status),
      .mc_drop_i      (mc_drop)
  );

  // narrow counter for the saturation check
  localparam int unsigned SmallWidth = 4;
  logic                  small_inc;
  logic                  small_clear;
  logic [SmallWidth-1:0] small_count;

  mtm_regs_counter #(
      .Width(SmallWidth)
  ) u_small_counter (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .inc_i  (small_inc),
      .clear_i(small_clear),
      .count_o(small_count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // gate model, answers GateDelay cycles after the request appears
  int unsigned gate_wait;
  bit          gate_answered;
  int unsigned gate_requests;
  reg_req_t    gate_seen;

  function automatic int unsigned gate_port_of(logic [ApbAddrW-1:0] addr);
    return (int'(addr) - 32'h8000) >> 10;
  endfunction

  function automatic word_t gate_data_of(logic [ApbAddrW-1:0] addr);
    return {16'h6a7e, addr};
  endfunction

  always @(negedge clk) begin
    gate_rsp = '0;
    if (!gate_req.valid) begin
      gate_wait     = 0;
      gate_answered = 1'b0;
    end else if (!gate_answered) begin
      if (gate_wait == 0) begin
        gate_requests++;
        gate_seen = gate_req;
      end
      if (gate_wait == GateDelay) begin
        gate_rsp[gate_port_of(gate_req.addr)] = '{ready: 1'b1, error: gate_req.addr[9:0] == 10'h3fc,
                                                  rdata: gate_data_of(gate_req.addr)};
        gate_answered = 1'b1;
      end
      gate_wait++;
    end
  end

  // pool model for ring size writes, answers ring_delay cycles after the request appears
  int unsigned    ring_delay;
  bit             ring_refuse;
  int unsigned    ring_wait;
  bit             ring_answered;
  int unsigned    ring_requests;
  ring_size_req_t ring_seen;

  always @(negedge clk) begin
    ring_rsp = '0;
    if (!ring_req.valid) begin
      ring_wait     = 0;
      ring_answered = 1'b0;
    end else if (!ring_answered) begin
      if (ring_wait == 0) begin
        ring_requests++;
        ring_seen = ring_req;
      end
      if (ring_wait == ring_delay) begin
        ring_rsp = '{done: 1'b1, error: ring_refuse};
        ring_answered = 1'b1;
      end
      ring_wait++;
    end
  end

  task automatic ring_write(input word_t wdata, input int unsigned delay, input bit refuse,
                            input ring_size_e expected_size);
    word_t rdata;
    bit err;
    int unsigned waits;
    int unsigned requests_before;
    ring_delay = delay;
    ring_refuse = refuse;
    requests_before = ring_requests;
    apb(1'b1, AddrRingCfg, wdata, 4'b1111, rdata, err, waits);
    if (err != refuse || waits != delay + 1 || ring_requests != requests_before + 1 ||
        ring_seen.size !== expected_size)
      $fatal(1, "RING_CFG write %h: err %0d waits %0d requests %0d size %0d", wdata, err, waits,
             ring_requests - requests_before, ring_seen.size);
  endtask

  // APB master
  task automatic apb(input bit write, input logic [ApbAddrW-1:0] addr, input word_t wdata,
                     input keep_t strb, output word_t rdata, output bit err,
                     output int unsigned waits);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : '0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      if (waits > 100) $fatal(1, "no PREADY for address %h", addr);
      @(negedge clk);
      waits++;
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_read(input logic [ApbAddrW-1:0] addr, input word_t expected);
    word_t rdata;
    bit err;
    int unsigned waits;
    apb(1'b0, addr, '0, '0, rdata, err, waits);
    if (err || rdata !== expected || waits != 0) begin
      $fatal(1, "read %h: data %h err %0d waits %0d, expected %h", addr, rdata, err, waits,
             expected);
    end
  endtask

  task automatic expect_write(input logic [ApbAddrW-1:0] addr, input word_t wdata,
                              input keep_t strb, input bit expected_err);
    word_t rdata;
    bit err;
    int unsigned waits;
    apb(1'b1, addr, wdata, strb, rdata, err, waits);
    if (err != expected_err || waits != 0) begin
      $fatal(1, "write %h = %h strb %b: err %0d waits %0d, expected err %0d", addr, wdata, strb,
             err, waits, expected_err);
    end
  endtask

  task automatic expect_read_error(input logic [ApbAddrW-1:0] addr);
    word_t rdata;
    bit err;
    int unsigned waits;
    apb(1'b0, addr, '0, '0, rdata, err, waits);
    if (!err || rdata !== '0 || waits != 0) begin
      $fatal(1, "read %h: err %0d data %h waits %0d, expected PSLVERR", addr, err, rdata, waits);
    end
  endtask

  function automatic logic [ApbAddrW-1:0] ing_count_addr(int unsigned port, int unsigned index);
    return ApbAddrW'(32'h1000 + 32'h80 * port + 4 * index);
  endfunction

  function automatic logic [ApbAddrW-1:0] egr_count_addr(int unsigned port, int unsigned index);
    return ApbAddrW'(32'h1040 + 32'h80 * port + 4 * index);
  endfunction

  function automatic logic [ApbAddrW-1:0] stream_addr(int unsigned stream);
    return ApbAddrW'(32'h0100 + 4 * stream);
  endfunction

  function automatic logic [ApbAddrW-1:0] gate_addr(int unsigned port, int unsigned offset);
    return ApbAddrW'(32'h8000 + 32'h400 * port + offset);
  endfunction

  // counter index table of the specification, by event name
  function automatic ing_evt_t ing_event_at(int unsigned index);
    ing_evt_t event_bits = '0;
    case (index)
      0: event_bits.reset_discard = 1'b1;
      1: event_bits.truncated = 1'b1;
      2: event_bits.ring_drop = 1'b1;
      3: event_bits.pool_full = 1'b1;
      4: event_bits.be_full = 1'b1;
      5: event_bits.sched_full = 1'b1;
      6: event_bits.bad_stream = 1'b1;
      7: event_bits.bad_dest = 1'b1;
      8: event_bits.bad_tkeep = 1'b1;
      9: event_bits.oversize = 1'b1;
      10: event_bits.runt = 1'b1;
      11: event_bits.fcs_error = 1'b1;
      12: event_bits.staging_full = 1'b1;
      13: event_bits.frame_in = 1'b1;
      default: $fatal(1, "no ingress counter at index %0d", index);
    endcase
    return event_bits;
  endfunction

  function automatic egr_evt_t egr_event_at(int unsigned index);
    egr_evt_t event_bits = '0;
    case (index)
      0: event_bits.too_long = 1'b1;
      1: event_bits.underrun = 1'b1;
      2: event_bits.ct_skipped = 1'b1;
      3: event_bits.ct_errored = 1'b1;
      4: event_bits.frame_out = 1'b1;
      default: $fatal(1, "no egress counter at index %0d", index);
    endcase
    return event_bits;
  endfunction

  // The reservation outcomes come from the best-effort response, the other events from the
  // ingress.
  function automatic void drive_ing(int unsigned port, int unsigned index, bit on);
    rsv_status_e status;
    case (index)
      2: status = RsvRingDrop;
      3: status = RsvPoolFull;
      4: status = RsvQueueFull;
      13: status = RsvOk;
      default: begin
        ing_evt[port] = on ? ing_event_at(index) : '0;
        return;
      end
    endcase
    be_rsp[port] = on ? '{valid: 1'b1, status: status, accepted: '0} : '0;
  endfunction

  task automatic pulse_ing(input int unsigned port, input int unsigned index,
                           input int unsigned count);
    repeat (count) begin
      @(negedge clk);
      drive_ing(port, index, 1'b1);
      @(negedge clk);
      drive_ing(port, index, 1'b0);
    end
  endtask

  // occupancy and pool drive, the model keeps what was driven
  int unsigned occupancy    [NumMarks];
  bit          random_drive;

  function automatic logic [ApbAddrW-1:0] queue_mark_addr(int unsigned queue);
    return ApbAddrW'(32'h0200 + 4 * queue);
  endfunction

  function automatic void set_occupancy(int unsigned queue, int unsigned value);
    vpos_t base;
    base = vpos_t'($urandom);
    if ($urandom_range(3) == 0) base = '1 - vpos_t'($urandom_range(7));
    occupancy[queue] = value;
    release_pos[queue] = base;
    rsv_ptr[queue] = base + vpos_t'(value);
  endfunction

  function automatic void set_in_use(int unsigned value);
    occupancy[PoolKey] = value;
    pool_status.in_use = seg_count_t'(value);
  endfunction

  function automatic void set_ring(int unsigned words, int unsigned descs);
    occupancy[RingKey] = words;
    occupancy[DescKey] = descs;
    ring_status.words = ring_vpos_t'(words);
    ring_status.descs = desc_count_t'(descs);
  endfunction

  function automatic void set_ring_flags(ring_size_e size, bit change, bit empty);
    ring_status.size = size;
    ring_status.change = change;
    ring_status.empty = empty;
  endfunction

  function automatic word_t ring_status_word();
    return {28'd0, ring_status.empty, ring_status.change, ring_status.size};
  endfunction

  function automatic word_t distinct_occupancy(int unsigned queue);
    return word_t'(3 * queue + 1 + ((queue % 2) << 14));
  endfunction

  function automatic int unsigned random_occupancy();
    int unsigned kind = $urandom_range(3);
    case (kind)
      0: return $urandom_range(MaxQueueWords);
      1: return MaxQueueWords - $urandom_range(3);
      2: return $urandom_range(SegWords);
      default: return $urandom_range(40);
    endcase
  endfunction

  always @(negedge clk) begin
    if (random_drive) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if ($urandom_range(5) == 0) set_occupancy(q, random_occupancy());
      end
      if ($urandom_range(5) == 0) set_in_use($urandom_range(NumPoolSegs));
      if ($urandom_range(5) == 0) set_ring($urandom_range(MaxRingWords), $urandom_range(NumDescs));
      if ($urandom_range(5) == 0)
        set_ring_flags(ring_size_e'($urandom_range(2)), 1'($urandom_range(1)), 1'($urandom_range(1)));
    end
  end

  // Reference model of the register rules: a watermark read with setup in cycle s returns the
  // highest value of cycles start to s - 2, a restart completed in cycle w moves start to w - 1,
  // and reset moves start to the first cycle out of reset.
  longint      cycle;
  int unsigned history       [longint];
  word_t       status_history[longint];
  longint      mark_start    [NumMarks];
  pool_cfg_t   cfg_model;
  bit          read_pending;
  bit          read_modelled;
  word_t       read_expected;
  int unsigned reads_checked;
  int unsigned restarts_seen;

  function automatic longint history_key(longint when, int unsigned key);
    return when * NumMarks + longint'(key);
  endfunction

  function automatic int unsigned model_mark(int unsigned key, longint setup);
    int unsigned highest = 0;
    for (longint t = mark_start[key]; t <= setup - 2; t++) begin
      if (history[history_key(t, key)] > highest) highest = history[history_key(t, key)];
    end
    return highest;
  endfunction

  // mark index of a watermark address, -1 for any other
  function automatic int mark_of(logic [ApbAddrW-1:0] addr);
    if (addr == AddrPoolWatermark) return PoolKey;
    if (addr == AddrRingWatermark) return RingKey;
    if (addr == AddrDescWatermark) return DescKey;
    if (int'(addr) >= 32'h0200 && int'(addr) < 32'h0200 + 4 * NumQueues && addr[1:0] == 2'b00) begin
      return (int'(addr) - 32'h0200) >> 2;
    end
    return -1;
  endfunction

  initial begin
    cycle = 0;
    foreach (mark_start[k]) mark_start[k] = 1;
    cfg_model = '{enable: 1'b1, threshold: ThresholdW'(ThresholdReset)};
    read_pending = 1'b0;
    reads_checked = 0;
    restarts_seen = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (mark_start[k]) mark_start[k] = cycle + 1;
      cfg_model = '{enable: 1'b1, threshold: ThresholdW'(ThresholdReset)};
      read_pending = 1'b0;
      // A synchronizer that powers up low gives no reset edge, so the first clock edge resets.
      if (cycle > 0 && pool_cfg !== cfg_model) begin
        $fatal(1, "cycle %0d: pool_cfg_o %p in reset", cycle, pool_cfg);
      end
    end else begin
      for (int unsigned k = 0; k < NumMarks; k++) history[history_key(cycle, k)] = occupancy[k];
      status_history[cycle] = ring_status_word();
      if (pool_cfg !== cfg_model) begin
        $fatal(1, "cycle %0d: pool_cfg_o %p, expected %p", cycle, pool_cfg, cfg_model);
      end

      // setup phase
      if (psel && !penable && !pwrite) begin
        read_pending  = 1'b1;
        read_modelled = 1'b1;
        if (mark_of(paddr) >= 0) begin
          read_expected = word_t'(model_mark(mark_of(paddr), cycle));
        end else if (paddr == AddrPoolStatus) begin
          read_expected = (cycle - 1 >= mark_start[PoolKey]) ?
              word_t'(history[history_key(cycle-1, PoolKey)]) : '0;
        end else if (paddr == AddrPoolCfg) begin
          read_expected = {15'd0, cfg_model.enable, 6'd0, cfg_model.threshold};
        end else if (paddr == AddrRingStatus && status_history.exists(cycle - 1)) begin
          read_expected = status_history[cycle-1];
        end else if (paddr == AddrRingCfg && status_history.exists(cycle - 1)) begin
          read_expected = status_history[cycle-1] & 32'h3;
        end else begin
          read_modelled = 1'b0;
        end
      end

      // completion
      if (psel && penable && pready) begin
        if (!pwrite && read_pending && read_modelled) begin
          if (pslverr || prdata !== read_expected) begin
            $fatal(1, "cycle %0d: read %h gave %h err %0d, model %h", cycle, paddr, prdata,
                   pslverr, read_expected);
          end
          reads_checked++;
        end
        if (pwrite && !pslverr && mark_of(paddr) >= 0) begin
          mark_start[mark_of(paddr)] = cycle - 1;
          restarts_seen++;
        end
        if (pwrite && !pslverr && paddr == AddrPoolCfg) begin
          cfg_model = '{enable: pwdata[16], threshold: pwdata[ThresholdW-1:0]};
        end
        read_pending = 1'b0;
      end
    end
    cycle++;
  end

  initial begin
    word_t rdata;
    bit err;
    int unsigned waits;
    int unsigned release_edges;

    void'($urandom(Seed));
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    ing_evt      = '0;
    be_rsp       = '0;
    sched_rsp    = '0;
    egr_evt      = '0;
    small_inc    = 1'b0;
    small_clear  = 1'b0;
    rsv_ptr      = '0;
    release_pos  = '0;
    pool_status  = '0;
    random_drive = 1'b0;
    mc_drop      = '0;
    ring_status  = '0;
    set_ring_flags(RingFull, 1'b1, 1'b1);
    ring_delay   = 0;
    ring_refuse  = 1'b0;
    ring_requests = 0;

    // reset, with the bus trying to access
    rst_raw_n    = 1'b0;
    #1;
    if (rst_n !== 1'b0) $fatal(1, "synchronized reset not asserted asynchronously");
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (pready !== 1'b0 || pslverr !== 1'b0 || gate_req.valid !== 1'b0 ||
          ring_req.valid !== 1'b0) begin
        $fatal(1, "PREADY, PSLVERR or gate request high in reset");
      end
    end
    rst_raw_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    release_edges = 0;
    while (rst_n !== 1'b1) begin
      @(posedge clk);
      #1;
      release_edges++;
    end
    if (release_edges != 2) $fatal(1, "reset released after %0d edges", release_edges);

    // reset values
    expect_read(16'h0000, ExpectedId);
    expect_read(16'h0004, ExpectedBuild);
    expect_read(AddrVersion, ExpectedVersion);
    expect_read(AddrIngressEn, PortMask);
    expect_read(AddrEgressEn, PortMask);
    if (ingress_en !== '1 || egress_en !== '1) $fatal(1, "enable outputs not all ones");
    if (stream_cfg !== '0) $fatal(1, "stream table not cleared");
    for (int unsigned s = 0; s < NumStreams; s += 21) expect_read(stream_addr(s), '0);
    expect_read(stream_addr(NumStreams - 1), '0);
    expect_read(ing_count_addr(0, 0), '0);
    expect_read(ing_count_addr(NumPorts - 1, $bits(ing_evt_t) - 1), '0);
    expect_read(egr_count_addr(NumPorts - 1, EgrCounters - 1), '0);
    expect_read(AddrRingCfg, 32'h2);
    expect_read(AddrRingStatus, 32'hE);
    expect_read(AddrRingWatermark, '0);
    expect_read(AddrDescWatermark, '0);

    // enables
    expect_write(AddrIngressEn, 32'hffff_a5a5, 4'b1111, 1'b0);
    expect_read(AddrIngressEn, 32'hffff_a5a5 & PortMask);
    if (ingress_en !== portmap_t'(32'hffff_a5a5)) $fatal(1, "ingress_en_o %h", ingress_en);
    expect_write(AddrEgressEn, 32'h0000_5a5a, 4'b1111, 1'b0);
    expect_read(AddrEgressEn, 32'h0000_5a5a & PortMask);
    if (egress_en !== portmap_t'(32'h0000_5a5a)) $fatal(1, "egress_en_o %h", egress_en);
    expect_write(AddrEgressEn, 32'h0, 4'b0111, 1'b1);
    expect_write(AddrEgressEn, 32'h0, 4'b0000, 1'b1);
    expect_read(AddrEgressEn, 32'h0000_5a5a & PortMask);

    // stream table
    expect_write(stream_addr(5), StreamEnable | 32'd1522, 4'b1111, 1'b0);
    expect_read(stream_addr(5), StreamEnable | 32'd1522);
    if (stream_cfg[5] !== '{enable: 1'b1, max_len: 11'd1522}) $fatal(1, "stream_cfg_o[5]");
    expect_write(stream_addr(5), StreamEnable | 32'd63, 4'b1111, 1'b1);
    expect_write(stream_addr(5), StreamEnable | 32'd1523, 4'b1111, 1'b1);
    expect_write(stream_addr(5), StreamEnable | 32'd2047, 4'b1111, 1'b1);
    expect_write(stream_addr(5), StreamEnable | 32'd100, 4'b1110, 1'b1);
    expect_read(stream_addr(5), StreamEnable | 32'd1522);
    expect_write(stream_addr(63), StreamEnable | 32'h7fff_f840, 4'b1111, 1'b0);
    expect_read(stream_addr(63), StreamEnable | 32'd64);
    expect_write(stream_addr(0), 32'd10, 4'b1111, 1'b0);
    expect_read(stream_addr(0), 32'd10);
    if (stream_cfg[0] !== '{enable: 1'b0, max_len: 11'd10}) $fatal(1, "stream_cfg_o[0]");
    if (stream_cfg[4] !== '0 || stream_cfg[6] !== '0) $fatal(1, "neighbouring streams written");

    // read-only and unmapped addresses
    expect_write(16'h0000, 32'h1234_5678, 4'b1111, 1'b1);
    expect_write(16'h0004, 32'h1234_5678, 4'b1111, 1'b1);
    expect_write(AddrVersion, 32'h1234_5678, 4'b1111, 1'b1);
    expect_read(16'h0000, ExpectedId);
    expect_read(16'h0004, ExpectedBuild);
    expect_read(AddrVersion, ExpectedVersion);
    expect_read_error(16'h0002);
    expect_read_error(16'h0009);
    expect_read_error(16'h0030);
    expect_read_error(16'h00fc);
    expect_read_error(queue_mark_addr(NumQueues));
    expect_read_error(16'h0280);
    expect_read_error(16'h02fc);
    expect_read_error(ing_count_addr(0, $bits(ing_evt_t)));
    expect_read_error(16'h103c);
    expect_read_error(egr_count_addr(0, EgrCounters));
    expect_read_error(16'h107c);
    expect_read_error(ing_count_addr(NumPorts, 0));
    expect_read_error(16'h4000);
    expect_read_error(gate_addr(NumPorts, 0));
    expect_read_error(16'hfffc);
    expect_write(16'h0030, 32'h1, 4'b1111, 1'b1);
    expect_write(queue_mark_addr(NumQueues), 32'h1, 4'b1111, 1'b1);
    expect_read(AddrIngressEn, 32'hffff_a5a5 & PortMask);

    // counters
    pulse_ing(3, 4, 5);
    expect_read(ing_count_addr(3, 4), 32'd5);
    expect_read(ing_count_addr(3, 5), 32'd0);
    expect_read(ing_count_addr(2, 4), 32'd0);
    @(negedge clk);
    egr_evt[NumPorts-1] = '1;
    mc_drop[NumPorts-1] = 1'b1;
    ing_evt[0] = '1;
    sched_rsp[0] = '{valid: 1'b1, ok: 1'b1};
    @(negedge clk);
    egr_evt = '0;
    mc_drop = '0;
    ing_evt = '0;
    sched_rsp = '0;
    for (int unsigned i = 0; i < EgrCounters; i++) begin
      expect_read(egr_count_addr(NumPorts - 1, i), 32'd1);
    end
    // be_full, pool_full and ring_drop of the ingress events are not counted
    for (int unsigned i = 0; i < $bits(ing_evt_t); i++) begin
      expect_read(ing_count_addr(0, i), (i inside {2, 3, 4}) ? 32'd0 : 32'd1);
    end
    expect_write(ing_count_addr(3, 4), 32'h0, 4'b0011, 1'b1);
    expect_read(ing_count_addr(3, 4), 32'd5);
    expect_write(ing_count_addr(3, 4), 32'hdead_beef, 4'b1111, 1'b0);
    expect_read(ing_count_addr(3, 4), 32'd0);
    expect_write(egr_count_addr(NumPorts - 1, 2), 32'h0, 4'b1111, 1'b0);
    expect_read(egr_count_addr(NumPorts - 1, 2), 32'd0);
    expect_read(egr_count_addr(NumPorts - 1, 1), 32'd1);

    // clear and increment in the same cycle, the event is lost
    pulse_ing(1, 13, 2);
    fork
      expect_write(ing_count_addr(1, 13), 32'h0, 4'b1111, 1'b0);
      begin
        @(negedge clk);
        @(negedge clk);
        be_rsp[1] = '{valid: 1'b1, status: RsvOk, accepted: portmap_t'(2)};
        @(negedge clk);
        be_rsp[1] = '0;
      end
    join
    expect_read(ing_count_addr(1, 13), 32'd0);
    pulse_ing(1, 13, 1);
    expect_read(ing_count_addr(1, 13), 32'd1);

    // every event counts at its index of the table
    for (int unsigned i = 0; i < $bits(ing_evt_t); i++) pulse_ing(5, i, i + 1);
    for (int unsigned i = 0; i < $bits(egr_evt_t); i++) begin
      repeat (i + 1) begin
        @(negedge clk);
        egr_evt[5] = egr_event_at(i);
        @(negedge clk);
        egr_evt[5] = '0;
      end
    end
    repeat (McDropIndex + 1) begin
      @(negedge clk);
      mc_drop[5] = 1'b1;
      @(negedge clk);
      mc_drop[5] = 1'b0;
    end
    for (int unsigned i = 0; i < $bits(ing_evt_t); i++) expect_read(ing_count_addr(5, i), i + 1);
    for (int unsigned i = 0; i < EgrCounters; i++) expect_read(egr_count_addr(5, i), i + 1);
    expect_read(egr_count_addr(4, McDropIndex), '0);
    expect_read(egr_count_addr(6, McDropIndex), '0);
    expect_write(egr_count_addr(5, McDropIndex), 32'h0, 4'b1111, 1'b0);
    expect_read(egr_count_addr(5, McDropIndex), '0);
    expect_read(ing_count_addr(4, 0), '0);
    expect_read(ing_count_addr(6, 13), '0);

    // A response present in cycle c is counted in c, so a read set up in c misses it and a read
    // set up in c + 1 includes it.
    fork
      expect_read(ing_count_addr(2, 13), 32'd0);
      begin
        @(negedge clk);
        be_rsp[2] = '{valid: 1'b1, status: RsvOk, accepted: portmap_t'(4)};
        @(negedge clk);
        be_rsp[2] = '0;
      end
    join
    fork
      begin
        @(negedge clk);
        expect_read(ing_count_addr(2, 13), 32'd2);
      end
      begin
        @(negedge clk);
        sched_rsp[2] = '{valid: 1'b1, ok: 1'b1};
        @(negedge clk);
        sched_rsp[2] = '0;
      end
    join

    // both contexts accepted in one cycle c, the second frame_in counts in c + 1
    fork
      begin
        @(negedge clk);
        expect_read(ing_count_addr(3, 13), 32'd1);
      end
      begin
        @(negedge clk);
        be_rsp[3] = '{valid: 1'b1, status: RsvOk, accepted: portmap_t'(8)};
        sched_rsp[3] = '{valid: 1'b1, ok: 1'b1};
        @(negedge clk);
        be_rsp[3] = '0;
        sched_rsp[3] = '0;
      end
    join
    expect_read(ing_count_addr(3, 13), 32'd2);

    // a refused reservation and a busy first beat in one cycle c, both sched_full by c + 1
    fork
      begin
        @(negedge clk);
        @(negedge clk);
        expect_read(ing_count_addr(3, 5), 32'd2);
      end
      begin
        @(negedge clk);
        sched_rsp[3] = '{valid: 1'b1, ok: 1'b0};
        ing_evt[3].sched_full = 1'b1;
        @(negedge clk);
        sched_rsp[3] = '0;
        ing_evt[3] = '0;
      end
    join
    expect_read(ing_count_addr(3, 13), 32'd2);

    // a multicast frame that no destination took is counted at the egresses alone
    @(negedge clk);
    be_rsp[4] = '{valid: 1'b1, status: RsvDestDrop, accepted: '0};
    @(negedge clk);
    be_rsp[4] = '0;
    for (int unsigned i = 0; i < $bits(ing_evt_t); i++) expect_read(ing_count_addr(4, i), '0);

    // saturation on the narrow counter
    repeat ((1 << SmallWidth) + 3) begin
      @(negedge clk);
      small_inc = 1'b1;
    end
    @(negedge clk);
    small_inc = 1'b0;
    if (small_count !== '1) $fatal(1, "counter did not saturate: %0d", small_count);
    small_inc   = 1'b1;
    small_clear = 1'b1;
    @(negedge clk);
    small_inc   = 1'b0;
    small_clear = 1'b0;
    if (small_count !== '0) $fatal(1, "clear lost to increment: %0d", small_count);

    // gate window
    apb(1'b0, gate_addr(NumPorts - 1, 32'h10), '0, '0, rdata, err, waits);
    if (err || rdata !== gate_data_of(gate_addr(NumPorts - 1, 32'h10)) || waits != GateDelay + 1)
      $fatal(1, "gate read: data %h err %0d waits %0d", rdata, err, waits);
    if (gate_seen.write || gate_seen.addr !== gate_addr(NumPorts - 1, 32'h10))
      $fatal(1, "gate read request %p", gate_seen);
    apb(1'b1, gate_addr(1, 32'h24), 32'hcafe_f00d, 4'b1111, rdata, err, waits);
    if (err || waits != GateDelay + 1) $fatal(1, "gate write: err %0d waits %0d", err, waits);
    if (!gate_seen.write || gate_seen.addr !== gate_addr(
            1, 32'h24
        ) || gate_seen.wdata !== 32'hcafe_f00d)
      $fatal(1, "gate write request %p", gate_seen);
    apb(1'b1, gate_addr(0, 32'h3fc), 32'h1, 4'b1111, rdata, err, waits);
    if (!err || waits != GateDelay + 1) $fatal(1, "gate error: err %0d waits %0d", err, waits);
    if (gate_requests != 3) $fatal(1, "%0d gate requests, expected 3", gate_requests);
    expect_write(gate_addr(0, 32'h24), 32'h1, 4'b0111, 1'b1);
    if (gate_requests != 3) $fatal(1, "partial write forwarded to the gate");

    // ring size writes wait for the pool, refused values and read-only status
    ring_write(32'h0000_0001, 0, 1'b0, RingHalf);
    ring_write(32'h0000_0000, 1, 1'b0, RingOff);
    ring_write(32'h0000_0002, 2, 1'b1, RingFull);
    ring_write(32'hffff_fff1, 2, 1'b0, RingHalf);
    ring_write(32'h0000_0002, 0, 1'b1, RingFull);
    begin
      int unsigned requests_before;
      requests_before = ring_requests;
      expect_write(AddrRingCfg, 32'h3, 4'b1111, 1'b1);
      expect_write(AddrRingCfg, 32'hffff_ffff, 4'b1111, 1'b1);
      expect_write(AddrRingCfg, 32'h1, 4'b0111, 1'b1);
      expect_write(AddrRingStatus, 32'h1, 4'b1111, 1'b1);
      if (ring_requests != requests_before) $fatal(1, "refused RING_CFG write reached the pool");
    end
    @(negedge clk);
    set_ring_flags(RingHalf, 1'b0, 1'b1);
    @(negedge clk);
    expect_read(AddrRingCfg, 32'h1);
    expect_read(AddrRingStatus, 32'h9);
    @(negedge clk);
    set_ring_flags(RingOff, 1'b1, 1'b0);
    @(negedge clk);
    expect_read(AddrRingStatus, 32'h4);
    expect_read(AddrRingCfg, 32'h0);
    @(negedge clk);
    set_ring_flags(RingFull, 1'b1, 1'b1);
    set_ring(MaxRingWords, NumDescs);
    @(negedge clk);
    set_ring(3, 1);
    expect_read(AddrRingWatermark, word_t'(MaxRingWords));
    expect_read(AddrDescWatermark, word_t'(NumDescs));
    expect_write(AddrRingWatermark, '0, '1, 1'b0);
    expect_read(AddrRingWatermark, 32'd3);
    expect_read(AddrDescWatermark, word_t'(NumDescs));
    expect_write(AddrDescWatermark, '0, '1, 1'b0);
    expect_read(AddrDescWatermark, 32'd1);

    // pool configuration
    expect_read(AddrPoolCfg, PoolCfgReset);
    expect_write(AddrPoolCfg, 32'hfffe_03ff, 4'b1111, 1'b0);
    expect_read(AddrPoolCfg, 32'h0000_03ff);
    if (pool_cfg !== '{enable: 1'b0, threshold: 10'd1023}) $fatal(1, "pool_cfg_o %p", pool_cfg);
    expect_write(AddrPoolCfg, 32'h0001_0000, 4'b1111, 1'b0);
    expect_read(AddrPoolCfg, 32'h0001_0000);
    expect_write(AddrPoolCfg, 32'h0001_0400, 4'b1111, 1'b1);
    expect_write(AddrPoolCfg, 32'h0000_8123, 4'b1111, 1'b1);
    expect_write(AddrPoolCfg, 32'h0001_0123, 4'b1011, 1'b1);
    expect_read(AddrPoolCfg, 32'h0001_0000);
    expect_write(AddrPoolCfg, 32'h0001_0155, 4'b1111, 1'b0);
    if (pool_cfg !== '{enable: 1'b1, threshold: 10'h155}) $fatal(1, "pool_cfg_o %p", pool_cfg);

    // pool status and watermarks after reset, access types
    expect_read(AddrPoolStatus, '0);
    expect_read(AddrPoolWatermark, '0);
    for (int unsigned q = 0; q < NumQueues; q++) expect_read(queue_mark_addr(q), '0);
    @(negedge clk);
    set_in_use(5);
    repeat (2) @(negedge clk);
    expect_read(AddrPoolStatus, 32'd5);
    expect_write(AddrPoolStatus, 32'h0, 4'b1111, 1'b1);
    expect_read(AddrPoolStatus, 32'd5);
    expect_read(AddrPoolWatermark, 32'd5);
    expect_write(AddrPoolWatermark, 32'h0, 4'b0001, 1'b1);
    expect_read(AddrPoolWatermark, 32'd5);

    // every queue keeps its own mark
    @(negedge clk);
    for (int unsigned q = 0; q < NumQueues; q++) set_occupancy(q, distinct_occupancy(q));
    @(negedge clk);
    for (int unsigned q = 0; q < NumQueues; q++) set_occupancy(q, 0);
    for (int unsigned q = 0; q < NumQueues; q++)
    expect_read(queue_mark_addr(q), distinct_occupancy(q));
    expect_write(queue_mark_addr(3), 32'hffff_ffff, 4'b1111, 1'b0);
    expect_read(queue_mark_addr(3), '0);
    expect_read(queue_mark_addr(2), distinct_occupancy(2));
    expect_read(queue_mark_addr(4), distinct_occupancy(4));
    for (int unsigned q = 0; q < NumQueues; q++) expect_write(queue_mark_addr(q), '0, '1, 1'b0);

    // largest occupancy, positions across the vpos wrap
    @(negedge clk);
    set_occupancy(NumQueues - 1, MaxQueueWords);
    release_pos[0] = '1 - vpos_t'(2);
    rsv_ptr[0] = vpos_t'(5);
    occupancy[0] = 8;
    @(negedge clk);
    expect_read(queue_mark_addr(NumQueues - 1), word_t'(MaxQueueWords));
    expect_read(queue_mark_addr(0), 32'd8);

    // a one-cycle peak is in a read set up two cycles later, not one
    @(negedge clk);
    set_occupancy(1, 100);
    expect_write(queue_mark_addr(1), '0, '1, 1'b0);
    @(negedge clk);
    set_occupancy(1, 900);
    fork
      expect_read(queue_mark_addr(1), 32'd100);
      begin
        @(negedge clk);
        set_occupancy(1, 100);
      end
    join
    @(negedge clk);
    set_occupancy(1, 901);
    @(negedge clk);
    set_occupancy(1, 100);
    expect_read(queue_mark_addr(1), 32'd901);
    @(negedge clk);
    set_in_use(NumPoolSegs);
    @(negedge clk);
    set_in_use(1);
    expect_read(AddrPoolWatermark, word_t'(NumPoolSegs));
    expect_read(AddrPoolStatus, 32'd1);

    // restart and update in one cycle, the value of cycle w - 1 is kept, older ones are not
    @(negedge clk);
    set_occupancy(2, 500);
    @(negedge clk);
    set_occupancy(2, 50);
    fork
      expect_write(queue_mark_addr(2), '0, '1, 1'b0);
      begin
        @(negedge clk);
        set_occupancy(2, 800);
        @(negedge clk);
        set_occupancy(2, 50);
      end
    join
    expect_read(queue_mark_addr(2), 32'd800);
    @(negedge clk);
    set_occupancy(2, 700);
    fork
      expect_write(queue_mark_addr(2), '0, '1, 1'b0);
      begin
        @(negedge clk);
        set_occupancy(2, 60);
      end
    join
    expect_read(queue_mark_addr(2), 32'd60);
    @(negedge clk);
    set_in_use(9);
    fork
      expect_write(AddrPoolWatermark, '0, '1, 1'b0);
      begin
        @(negedge clk);
        set_in_use(2);
        @(negedge clk);
        set_in_use(3);
        @(negedge clk);
        set_in_use(0);
      end
    join
    expect_read(AddrPoolWatermark, 32'd3);

    // random occupancies against random reads and restarts
    random_drive = 1'b1;
    repeat (600) begin
      int unsigned pick;
      logic [ApbAddrW-1:0] addr;
      pick = $urandom_range(NumQueues + 5);
      case (pick - NumQueues)
        0: addr = AddrPoolWatermark;
        1: addr = AddrPoolStatus;
        2: addr = AddrRingWatermark;
        3: addr = AddrDescWatermark;
        4: addr = AddrRingStatus;
        5: addr = AddrRingCfg;
        default: addr = queue_mark_addr(pick);
      endcase
      if (addr == AddrRingCfg) begin
        apb(1'b0, addr, '0, '0, rdata, err, waits);
      end else if ($urandom_range(3) == 0) begin
        apb(1'b1, addr, $urandom, '1, rdata, err, waits);
        if (err != (addr == AddrPoolStatus || addr == AddrRingStatus))
          $fatal(1, "write %h: err %0d", addr, err);
      end else begin
        apb(1'b0, addr, '0, '0, rdata, err, waits);
      end
      if ($urandom_range(7) == 0) repeat ($urandom_range(4)) @(negedge clk);
    end

    // reset in the middle of updates, away from a clock edge
    expect_write(AddrPoolCfg, 32'h0000_0011, 4'b1111, 1'b0);
    @(posedge clk);
    #3;
    rst_raw_n = 1'b0;
    #1;
    if (rst_n !== 1'b0) $fatal(1, "synchronized reset not asserted asynchronously");
    repeat (4) @(negedge clk);
    if (pool_cfg !== '{enable: 1'b1, threshold: 10'(ThresholdReset)}) begin
      $fatal(1, "pool_cfg_o %p in reset", pool_cfg);
    end
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (dut.queue_mark[q] !== '0) $fatal(1, "queue %0d mark not cleared by reset", q);
    end
    rst_raw_n = 1'b1;
    while (rst_n !== 1'b1) @(negedge clk);
    expect_read(AddrPoolCfg, PoolCfgReset);
    repeat (200) begin
      int unsigned pick;
      pick = $urandom_range(NumQueues);
      apb(1'b0, (pick < NumQueues) ? queue_mark_addr(pick) : AddrPoolWatermark, '0, '0, rdata, err,
          waits);
    end
    random_drive = 1'b0;

    // restart with every value at 0
    @(negedge clk);
    set_occupancy(5, 0);
    set_in_use(0);
    @(negedge clk);
    expect_write(queue_mark_addr(5), '0, '1, 1'b0);
    expect_write(AddrPoolWatermark, '0, '1, 1'b0);
    expect_read(queue_mark_addr(5), '0);
    expect_read(AddrPoolWatermark, '0);

    if (reads_checked < 500 || restarts_seen < 100) begin
      $fatal(1, "model checked %0d reads and %0d restarts only", reads_checked, restarts_seen);
    end
    $display("model checked %0d reads and %0d restarts", reads_checked, restarts_seen);

    $display("PASS tb_mtm_regs");
    $finish;
  end

endmodule
