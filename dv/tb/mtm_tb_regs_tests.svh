  // register map of the interface tables
  // banks per pool segment in bits [31:24]
  localparam word_t MapPoolSegField = word_t'(PoolSegWords / BankWords) << 24;
`ifdef MTM_BUILD_SMALL
  localparam int MapPorts = 8;
  localparam word_t MapBuildValue = 32'h0002_0608 | MapPoolSegField;
`else
  localparam int MapPorts = 16;
  localparam word_t MapBuildValue = 32'h0002_0710 | MapPoolSegField;
`endif
  localparam word_t MapVersionValue = 32'h0000_0100;

  localparam word_t MapIdValue = 32'h4D54_4D01;
  localparam word_t MapPortMask = word_t'((64'd1 << MapPorts) - 1);
  localparam int unsigned MapId = 'h0000;
  localparam int unsigned MapBuild = 'h0004;
  localparam int unsigned MapIngressEn = 'h0008;
  localparam int unsigned MapEgressEn = 'h000C;
  localparam int unsigned MapPoolCfg = 'h0010;
  localparam int unsigned MapPoolStatus = 'h0014;
  localparam int unsigned MapPoolWatermark = 'h0018;
  localparam int unsigned MapRingCfg = 'h001C;
  localparam int unsigned MapRingStatus = 'h0020;
  localparam int unsigned MapRingWatermark = 'h0024;
  localparam int unsigned MapDescWatermark = 'h0028;
  localparam int unsigned MapVersion = 'h002C;
  localparam word_t MapRingCfgValue = 32'h0000_0002;
  localparam word_t MapRingStatusValue = 32'h0000_000E;
  localparam word_t MapRingIdle = 32'h0000_000C;
  localparam word_t MapPoolCfgValue = 32'h0001_02CD;
  localparam word_t MapPoolCfgFields = 32'h0001_03FF;
  localparam word_t MapSegmentFields = PoolCountMask;
  localparam word_t MapWordsFields = 32'h0001_FFFF;
  localparam int unsigned MapStream = 'h0100;
  localparam int unsigned MapQueueWatermark = 'h0200;
  localparam int MapQueues = 2 * MapPorts;
  localparam int MapStreams = 64;
  localparam int unsigned MapIngCounter = 'h1000;
  localparam int unsigned MapEgrCounter = 'h1040;
  localparam int unsigned MapCounterStride = 'h80;
  localparam int MapIngCounters = 14;
  localparam int MapEgrCounters = 6;
  localparam int unsigned MapGate = 'h8000;
  localparam int unsigned MapGateStride = 'h400;
  localparam int MapEntries = 64;
  localparam int unsigned MapGateBaseLo = 'h100;
  localparam int unsigned MapGateBaseHi = 'h104;
  localparam int unsigned MapGateCycle = 'h108;
  localparam int unsigned MapGateLength = 'h10C;
  localparam int unsigned MapGateControl = 'h110;
  localparam int unsigned MapGateStatus = 'h114;
  localparam int unsigned MapGateActBaseLo = 'h118;
  localparam int unsigned MapGateActBaseHi = 'h11C;
  localparam int unsigned MapGateActCycle = 'h120;
  localparam int unsigned MapGateActLength = 'h124;
  localparam int unsigned MapGateActWindow = 'h128;
  localparam int MapMinLength = 64;
  localparam int MapMaxLength = 1522;

  // access kinds
  localparam int KindRo = 0;
  localparam int KindRw = 1;
  localparam int KindStream = 2;
  localparam int KindCounter = 3;
  localparam int KindControl = 4;
  localparam int KindWatermark = 5;
  localparam int KindPoolCfg = 6;

  typedef struct {
    int unsigned addr;
    string name;
    int kind;
    word_t fields;
    bit strict;
    bit reset_known;
    word_t reset_value;
    word_t reset_mask;
  } map_reg_t;

  map_reg_t map_regs[$];
  int map_index[int unsigned];
  word_t map_expect[int unsigned];
  word_t map_mask[int unsigned];
  bit map_known[int unsigned];
  int map_fails[string];
  string map_open[string];
  longint map_accesses;

  // map construction
  function automatic void map_add(int unsigned addr, string name, int kind, word_t fields,
                                  bit strict, bit reset_known, word_t reset_value,
                                  word_t reset_mask);
    map_reg_t entry;
    entry.addr = addr;
    entry.name = name;
    entry.kind = kind;
    entry.fields = fields;
    entry.strict = strict;
    entry.reset_known = reset_known;
    entry.reset_value = reset_value;
    entry.reset_mask = reset_mask;
    if (map_index.exists(addr)) $fatal(1, "register map lists 0x%04x twice", addr);
    map_index[addr] = map_regs.size();
    map_regs.push_back(entry);
  endfunction

  function automatic int unsigned gate_addr(int port, int unsigned offset);
    return MapGate + MapGateStride * port + offset;
  endfunction

  function automatic int unsigned queue_mark_addr(int queue);
    return MapQueueWatermark + 4 * queue;
  endfunction

  function automatic int unsigned ing_addr(int port, int index);
    return MapIngCounter + MapCounterStride * port + 4 * index;
  endfunction

  function automatic int unsigned egr_addr(int port, int index);
    return MapEgrCounter + MapCounterStride * port + 4 * index;
  endfunction

  function automatic void map_build();
    string prefix;
    map_add(MapId, "ID", KindRo, '1, 1, 1, MapIdValue, '1);
    map_add(MapBuild, "BUILD", KindRo, '1, 1, 1, MapBuildValue, '1);
    map_add(MapVersion, "VERSION", KindRo, 32'h0000_FFFF, 1, 1, MapVersionValue, '1);
    map_add(MapIngressEn, "INGRESS_EN", KindRw, MapPortMask, 0, 1, MapPortMask, MapPortMask);
    map_add(MapEgressEn, "EGRESS_EN", KindRw, MapPortMask, 0, 1, MapPortMask, MapPortMask);
    map_add(MapPoolCfg, "POOL_CFG", KindPoolCfg, MapPoolCfgFields, 1, 1, MapPoolCfgValue, '1);
    map_add(MapPoolStatus, "POOL_STATUS", KindRo, MapSegmentFields, 1, 1, '0, '1);
    map_add(MapPoolWatermark, "POOL_WATERMARK", KindWatermark, MapSegmentFields, 1, 1, '0, '1);
    map_add(MapRingCfg, "RING_CFG", KindRw, 32'h0000_0003, 1, 1, MapRingCfgValue, '1);
    map_add(MapRingStatus, "RING_STATUS", KindRo, 32'h0000_000F, 1, 1, MapRingStatusValue, '1);
    map_add(MapRingWatermark, "RING_WATERMARK", KindWatermark, 32'h0000_3FFF, 1, 1, '0, '1);
    map_add(MapDescWatermark, "DESC_WATERMARK", KindWatermark, 32'h0000_03FF, 1, 1, '0, '1);
    for (int s = 0; s < MapStreams; s++)
    map_add(MapStream + 4 * s, $sformatf("STREAM[%0d]", s), KindStream, 32'h8000_07FF, 0, 1, '0,
            '1);
    for (int q = 0; q < MapQueues; q++)
    map_add(queue_mark_addr(q), $sformatf("QUEUE_WATERMARK[%0d]", q), KindWatermark,
            MapWordsFields, 1, 1, '0, '1);

    for (int p = 0; p < MapPorts; p++) begin
      for (int i = 0; i < MapIngCounters; i++)
      map_add(ing_addr(p, i), $sformatf("ingress %0d %0s", p, ing_counter_name(i)), KindCounter, '1,
              1, 1, '0, '1);
      for (int i = 0; i < MapEgrCounters; i++)
      map_add(egr_addr(p, i), $sformatf("egress %0d %0s", p, egr_counter_name(i)), KindCounter, '1,
              1, 1, '0, '1);
    end

    for (int p = 0; p < MapPorts; p++) begin
      prefix = $sformatf("gate %0d ", p);
      for (int i = 0; i < MapEntries; i++)
      map_add(gate_addr(p, 4 * i), {prefix, $sformatf("ENTRY[%0d]", i)}, KindRw, '1, 1, 0, '0, '0);
      map_add(gate_addr(p, MapGateBaseLo), {prefix, "BASE_LO"}, KindRw, '1, 1, 1, '0, '1);
      map_add(gate_addr(p, MapGateBaseHi), {prefix, "BASE_HI"}, KindRw, '1, 1, 1, '0, '1);
      map_add(gate_addr(p, MapGateCycle), {prefix, "CYCLE"}, KindRw, 32'h7FFF_FFFF, 1, 1, '0, '1);
      map_add(gate_addr(p, MapGateLength), {prefix, "LENGTH"}, KindRw, 32'h0000_007F, 1, 1, '0, '1);
      map_add(gate_addr(p, MapGateControl), {prefix, "CONTROL"}, KindControl, 32'h0000_0001, 1, 1,
              '0, '1);
      map_add(gate_addr(p, MapGateStatus), {prefix, "STATUS"}, KindRo, 32'h0000_01FF, 1, 1, '0, '1);
      map_add(gate_addr(p, MapGateActBaseLo), {prefix, "ACT_BASE_LO"}, KindRo, '1, 1, 1, '0, '1);
      map_add(gate_addr(p, MapGateActBaseHi), {prefix, "ACT_BASE_HI"}, KindRo, '1, 1, 1, '0, '1);
      map_add(gate_addr(p, MapGateActCycle), {prefix, "ACT_CYCLE"}, KindRo, 32'h7FFF_FFFF, 1, 1, '0,
              '1);
      map_add(gate_addr(p, MapGateActLength), {prefix, "ACT_LENGTH"}, KindRo, 32'h0000_007F, 1, 1,
              '0, '1);
      map_add(gate_addr(p, MapGateActWindow), {prefix, "ACT_WINDOW"}, KindRo, 32'h0000_FFFF, 1, 1,
              '0, '1);
    end
  endfunction

  function automatic string map_name(int unsigned addr);
    if (map_index.exists(addr)) return map_regs[map_index[addr]].name;
    return $sformatf("0x%04x", addr);
  endfunction

  // unmapped address classes
  function automatic string map_region(int unsigned addr);
    if (addr[1:0] != 0) return "unaligned";
    if (addr < MapStream) return "gap below STREAM";
    if (addr < MapIngCounter) return "gap between QUEUE_WATERMARK and counters";
    if (addr < MapIngCounter + MapCounterStride * MapPorts) return "counter word without counter";
    if (addr < MapGate) return "counters beyond the last port";
    if (addr >= MapGate + MapGateStride * MapPorts) return "gate window beyond the last port";
    return "gate offset past ACT_WINDOW";
  endfunction

  function automatic void map_reset_model();
    foreach (map_regs[k]) begin
      map_expect[map_regs[k].addr] = map_regs[k].reset_value;
      map_mask[map_regs[k].addr]   = map_regs[k].reset_mask;
      map_known[map_regs[k].addr]  = map_regs[k].reset_known;
    end
  endfunction

  // expected state after an accepted write
  function automatic void map_write(int unsigned addr, word_t wdata);
    map_reg_t entry = map_regs[map_index[addr]];
    case (entry.kind)
      KindCounter: map_expect[addr] = '0;
      // accepted only while no queue holds a word, so the restart value is 0
      KindWatermark: map_expect[addr] = '0;
      KindRo: return;
      default: map_expect[addr] = wdata & entry.fields;
    endcase
    // an idle ring takes every size, and its status follows
    if (addr == MapRingCfg) map_expect[MapRingStatus] = MapRingIdle | (wdata & entry.fields);
    map_mask[addr]  = entry.strict ? '1 : entry.fields;
    map_known[addr] = 1;
  endfunction

  // failures are grouped so that one systematic fault does not flood the log
  function automatic void map_fail(string group, string msg);
    if (!map_fails.exists(group)) map_fails[group] = 0;
    map_fails[group]++;
    if (map_fails[group] <= 3) mtm_log::error({group, ": ", msg});
  endfunction

  function automatic void map_note(string group, string msg);
    if (!map_open.exists(group)) map_open[group] = msg;
  endfunction

  // bus access
  task automatic map_access(input bit write, input int unsigned addr, input word_t wdata,
                            input keep_t strb, output word_t rdata, output bit slverr);
    mtm_apb_txn txn = new();
    txn.write = write;
    txn.addr  = addr;
    txn.wdata = wdata;
    txn.strb  = strb;
    txn.check = 0;
    env.apb.queue.push_back(txn);
    while (!txn.done) @(posedge clk);
    rdata  = txn.rdata;
    slverr = txn.slverr;
    map_accesses++;
    // only a RING_CFG write that can be taken waits for the reservation pipeline
    if (addr < MapGate && map_index.exists(addr) && txn.waits != 0 &&
        !(write && addr == MapRingCfg && strb == 4'hF && wdata[1:0] != 2'd3))
      map_fail("wait states", $sformatf(
               "%0s 0x%04x (%0s): expected no wait state, seen %0d",
               write ? "write" : "read",
               addr,
               map_name(
                   addr
               ),
               txn.waits
               ));
  endtask

  function automatic string describe_write(int unsigned addr, word_t wdata, keep_t strb);
    return $sformatf("write 0x%04x (%0s) data %08x strb %b", addr, map_name(addr), wdata, strb);
  endfunction

  task automatic map_check(string group, int unsigned addr);
    word_t rdata;
    bit slverr;
    map_access(1'b0, addr, '0, '0, rdata, slverr);
    if (slverr)
      map_fail(group, $sformatf(
               "read 0x%04x (%0s): expected OKAY, seen PSLVERR", addr, map_name(addr)));
    else if (map_known[addr] && ((rdata ^ map_expect[addr]) & map_mask[addr]) != 0)
      map_fail(group, $sformatf(
               "read 0x%04x (%0s): expected %08x (mask %08x), seen %08x",
               addr,
               map_name(
                   addr
               ),
               map_expect[addr],
               map_mask[addr],
               rdata
               ));
    else if (map_known[addr] && ((rdata ^ map_expect[addr]) & ~map_mask[addr]) != 0)
      map_note(map_regs[map_index[addr]].name, $sformatf(
               "read 0x%04x (%0s) returned %08x outside the fields, model %08x",
               addr,
               map_name(
                   addr
               ),
               rdata,
               map_expect[addr]
               ));
  endtask

  task automatic map_check_all(string group);
    foreach (map_regs[k]) map_check(group, map_regs[k].addr);
  endtask

  task automatic map_write_ok(string group, int unsigned addr, word_t wdata);
    word_t rdata;
    bit slverr;
    map_access(1'b1, addr, wdata, 4'hF, rdata, slverr);
    if (slverr)
      map_fail(group, {describe_write(addr, wdata, 4'hF), ": expected OKAY, seen PSLVERR"});
    else map_write(addr, wdata);
  endtask

  task automatic map_write_refused(string group, int unsigned addr, word_t wdata, keep_t strb);
    word_t rdata;
    bit slverr;
    map_access(1'b1, addr, wdata, strb, rdata, slverr);
    if (!slverr)
      map_fail(group, {describe_write(addr, wdata, strb), ": expected PSLVERR, seen OKAY"});
  endtask

  task automatic map_read_refused(string group, int unsigned addr);
    word_t rdata;
    bit slverr;
    map_access(1'b0, addr, '0, '0, rdata, slverr);
    if (!slverr) map_fail(group, $sformatf("read 0x%04x: expected PSLVERR, seen OKAY", addr));
  endtask

  // write, then read back at once
  task automatic map_write_read(string group, int unsigned addr, word_t wdata);
    map_write_ok(group, addr, wdata);
    map_check(group, addr);
  endtask

  task automatic map_refused_read(string group, int unsigned addr, word_t wdata, keep_t strb);
    map_write_refused(group, addr, wdata, strb);
    map_check(group, addr);
  endtask

  function automatic keep_t partial_strobe(int index);
    keep_t strobes[6] = '{4'b0000, 4'b0001, 4'b0111, 4'b1110, 4'b1000, 4'b1011};
    return strobes[index%6];
  endfunction

  function automatic word_t stream_value(bit enable, int length, word_t filler);
    return {enable, filler[30:11], 11'(length)};
  endfunction

  // every aligned address, and a set of unaligned ones
  task automatic map_sweep(string group);
    word_t rdata;
    bit slverr;
    int unsigned probes[$];
    int unsigned addr;

    for (int unsigned a = 0; a < 'h10000; a += 4) begin
      map_access(1'b0, a, '0, '0, rdata, slverr);
      if (map_index.exists(a)) begin
        if (slverr)
          map_fail({group, " read of a register"}, $sformatf(
                   "read 0x%04x (%0s): expected OKAY, seen PSLVERR", a, map_name(a)));
      end else if (!slverr) begin
        map_fail({group, " read of ", map_region(a)}, $sformatf(
                 "read 0x%04x: expected PSLVERR, seen OKAY data %08x", a, rdata));
      end
    end

    // the data leaves COMMIT and CANCEL clear in case a write lands on CONTROL
    for (int unsigned a = 0; a < 'h10000; a += 4) begin
      if (map_index.exists(a)) continue;
      map_access(1'b1, a, (32'h9E37_79B9 ^ a) & ~32'h6, 4'hF, rdata, slverr);
      if (!slverr)
        map_fail(
            {group, " write to ", map_region(a)}, {
            describe_write(a, (32'h9E37_79B9 ^ a) & ~32'h6, 4'hF), ": expected PSLVERR, seen OKAY"
            });
    end

    probes = '{
        MapId,
        MapBuild,
        MapIngressEn,
        MapEgressEn,
        MapPoolCfg,
        MapPoolStatus,
        MapPoolWatermark,
        MapRingCfg,
        MapRingStatus,
        MapRingWatermark,
        MapDescWatermark,
        MapVersion,
        MapStream,
        MapStream + 4 * (MapStreams - 1),
        queue_mark_addr(0),
        queue_mark_addr(MapQueues - 1),
        ing_addr(0, 0),
        ing_addr(MapPorts - 1, MapIngCounters - 1),
        egr_addr(0, 0),
        egr_addr(MapPorts - 1, MapEgrCounters - 1)
    };
    for (int p = 0; p < MapPorts; p += MapPorts - 1) begin
      for (int unsigned offset = MapGateBaseLo; offset <= MapGateActWindow; offset += 4)
      probes.push_back(gate_addr(p, offset));
      probes.push_back(gate_addr(p, 0));
      probes.push_back(gate_addr(p, 4 * (MapEntries - 1)));
    end
    foreach (probes[k]) begin
      for (int b = 1; b < 4; b++) begin
        addr = probes[k] + b;
        map_access(1'b0, addr, '0, '0, rdata, slverr);
        if (!slverr)
          map_fail({group, " unaligned read"}, $sformatf(
                   "read 0x%04x next to %0s: expected PSLVERR, seen OKAY", addr, map_name(probes[k])
                   ));
        map_access(1'b1, addr, 32'hFFFF_FFF9, 4'hF, rdata, slverr);
        if (!slverr)
          map_fail({group, " unaligned write"}, $sformatf(
                   "write 0x%04x next to %0s data fffffff9: expected PSLVERR, seen OKAY",
                   addr,
                   map_name(
                       probes[k]
                   )
                   ));
      end
    end
  endtask

  // gate window of one port
  task automatic map_gate_fields(int p);
    string group = "gate RW";
    int unsigned control = gate_addr(p, MapGateControl);
    int unsigned offsets[4] = '{MapGateBaseLo, MapGateBaseHi, MapGateCycle, MapGateLength};
    int unsigned read_only[6] = '{
        MapGateStatus,
        MapGateActBaseLo,
        MapGateActBaseHi,
        MapGateActCycle,
        MapGateActLength,
        MapGateActWindow
    };

    for (int i = 0; i < MapEntries; i++) map_write_read(group, gate_addr(p, 4 * i), $urandom);
    foreach (offsets[k]) begin
      map_write_read(group, gate_addr(p, offsets[k]), '1);
      map_write_read(group, gate_addr(p, offsets[k]), $urandom);
    end

    // control bits, a cancel without a pending list only writes ENABLE
    group = "gate CONTROL";
    map_write_read(group, control, 32'hFFFF_FFF9);
    map_write_read(group, control, 32'h0000_0004);
    map_write_read(group, control, 32'h0000_0005);
    map_refused_read(group, control, 32'h0000_0006, 4'hF);
    map_refused_read(group, control, 32'hFFFF_FFFF, 4'hF);
    map_refused_read(group, control, 32'h0000_0002, partial_strobe(p));
    map_refused_read(group, control, 32'h0000_0000, partial_strobe(p + 1));
    map_write_read(group, control, 32'h0000_0000);
    map_check(group, gate_addr(p, MapGateStatus));

    group = "gate RO";
    foreach (read_only[k]) begin
      map_refused_read(group, gate_addr(p, read_only[k]), '1, 4'hF);
      map_refused_read(group, gate_addr(p, read_only[k]), $urandom, 4'hF);
    end

    group = "gate strobes";
    foreach (offsets[k])
      map_refused_read(group, gate_addr(p, offsets[k]), $urandom, partial_strobe(p + k));
    map_refused_read(group, gate_addr(p, 0), $urandom, partial_strobe(p + 4));
    map_refused_read(group, gate_addr(p, 4 * (MapEntries - 1)), $urandom, partial_strobe(p + 5));
  endtask

  task automatic test_registers();
    word_t value;
    word_t entries[int unsigned];
    int kept;
    int lengths_bad[6] = '{0, 1, 63, 1523, 1524, 2047};
    int lengths_good[3] = '{64, 1522, 777};
    int unsigned addr;
    string group;

    if (MapPorts != NumPorts) $fatal(1, "map has %0d ports, the build %0d", MapPorts, NumPorts);
    map_build();
    map_accesses = 0;

    // power-on values, the dispatcher has sent one discarded frame per port
    map_reset_model();
    for (int p = 0; p < MapPorts; p++) map_expect[ing_addr(p, 0)] = 1;
    map_check_all("power-on value");

    // one best-effort frame per port
    for (int p = 0; p < MapPorts; p++)
      void'(send(p, port_bit((p + 1) % MapPorts), 1'b0, 0, 64 + 4 * p));
    drain();
    for (int p = 0; p < MapPorts; p++) begin
      map_expect[ing_addr(p, MapIngCounters-1)] = 1;
      map_expect[egr_addr((p+1)%MapPorts, CntFrameOut)] = 1;
      map_expect[queue_mark_addr((p+1)%MapPorts)] = word_t'((64 + 4 * p + 3) / 4 + 1);
    end
    map_check_all("after traffic");

    // refused writes keep a watermark
    for (int q = 0; q < MapQueues; q++)
      map_refused_read("watermark strobes", queue_mark_addr(q), $urandom, partial_strobe(q));
    map_refused_read("watermark strobes", MapPoolWatermark, '1, partial_strobe(1));
    map_refused_read("POOL_STATUS RO", MapPoolStatus, '0, 4'hF);

    // any write restarts a watermark of an idle queue at 0
    for (int q = 0; q < MapQueues; q++) map_write_read("watermark restart", queue_mark_addr(q),
                                                       $urandom);
    map_write_read("watermark restart", MapPoolWatermark, '1);

    // partial strobes leave counters, a full write clears one
    for (int p = 0; p < MapPorts; p++) begin
      map_write_refused("counter strobes", ing_addr(p, 0), 32'h0, partial_strobe(p));
      map_write_refused("counter strobes", ing_addr(p, MapIngCounters - 1), 32'h0, partial_strobe(
                        p + 1));
      map_write_refused("counter strobes", egr_addr(p, MapEgrCounters - 1), 32'h0, partial_strobe(
                        p + 2));
    end
    for (int p = 0; p < MapPorts; p += 2) begin
      for (int i = 0; i < MapIngCounters; i++)
      map_write_ok("counter clear", ing_addr(p, i), $urandom);
      for (int i = 0; i < MapEgrCounters; i++)
      map_write_ok("counter clear", egr_addr(p, i), $urandom);
    end
    map_check_all("counter clear");

    // values other than the reset values everywhere
    group = "written value";
    map_write_ok(group, MapIngressEn, 32'h3C5A_96E1);
    map_write_ok(group, MapEgressEn, 32'hC3A5_691E);
    map_write_ok(group, MapPoolCfg, 32'hFFFE_03FF & ~32'h0001_0155);
    map_write_ok(group, MapRingCfg, 32'hFFFF_FFFD);
    for (int s = 0; s < MapStreams; s++)
      map_write_ok(group, MapStream + 4 * s, (s % 2 != 0) ? stream_value(
                   1'b1, MapMinLength + (s * 23) % (MapMaxLength - MapMinLength + 1), $urandom
                   ) : stream_value(1'b0, $urandom_range(1, 2047), $urandom));
    for (int p = 0; p < MapPorts; p++) begin
      for (int i = 0; i < MapEntries; i++) map_write_ok(group, gate_addr(p, 4 * i), $urandom);
      map_write_ok(group, gate_addr(p, MapGateBaseLo), $urandom | 1);
      map_write_ok(group, gate_addr(p, MapGateBaseHi), $urandom | 1);
      map_write_ok(group, gate_addr(p, MapGateCycle), $urandom | 1);
      map_write_ok(group, gate_addr(p, MapGateLength), $urandom | 1);
      map_write_ok(group, gate_addr(p, MapGateControl), 32'hFFFF_FFF9);
    end
    map_check_all(group);

    // unmapped addresses change nothing
    map_sweep("unmapped");
    map_check_all("after unmapped accesses");

    // reset returns every register but the list entries
    foreach (map_regs[k])
      if (map_regs[k].kind == KindRw && !map_regs[k].reset_known)
        entries[map_regs[k].addr] = map_expect[map_regs[k].addr];
    reset_dut(10);
    map_reset_model();
    map_check_all("reset value");
    kept = 0;
    foreach (entries[a]) begin
      bit slverr;
      map_access(1'b0, a, '0, '0, value, slverr);
      if (!slverr && value == entries[a]) kept++;
    end
    $display("gate list entries holding their value across reset: %0d of %0d", kept,
             entries.size());

    // read-only registers
    group = "RO";
    for (int k = 0; k < 4; k++) begin
      addr = (k == 0) ? MapId : (k == 1) ? MapBuild : (k == 2) ? MapPoolStatus : MapRingStatus;
      map_refused_read(group, addr, '1, 4'hF);
      map_refused_read(group, addr, '0, 4'hF);
      map_refused_read(group, addr, $urandom, 4'hF);
    end

    // port enables
    group = "enable RW";
    for (int k = 0; k < 2; k++) begin
      addr = (k == 0) ? MapIngressEn : MapEgressEn;
      map_write_read(group, addr, '1);
      map_write_read(group, addr, '0);
      map_write_read(group, addr, 32'hA5A5_A5A5);
      map_write_read(group, addr, 32'h5A5A_5A5A);
      map_refused_read("enable strobes", addr, '1, partial_strobe(k));
      map_refused_read("enable strobes", addr, '1, partial_strobe(k + 2));
      map_write_read(group, addr, '1);
      map_refused_read("enable strobes", addr, '0, partial_strobe(k + 3));
    end

    // pool configuration, a threshold above 1023 is refused
    group = "POOL_CFG";
    map_write_read(group, MapPoolCfg, '0);
    map_write_read(group, MapPoolCfg, MapPoolCfgFields);
    map_write_read(group, MapPoolCfg, 32'hFFFE_03FF);
    map_write_read(group, MapPoolCfg, 32'h0001_0000);
    for (int b = 10; b < 16; b++) begin
      map_refused_read("POOL_CFG threshold", MapPoolCfg, word_t'(1) << b, 4'hF);
      map_refused_read("POOL_CFG threshold", MapPoolCfg, MapPoolCfgValue | (word_t'(1) << b), 4'hF);
      map_refused_read("POOL_CFG threshold", MapPoolCfg, $urandom | (word_t'(1) << b), 4'hF);
    end
    map_refused_read("POOL_CFG threshold", MapPoolCfg, 32'h0000_FC00, 4'hF);
    map_write_read(group, MapPoolCfg, 32'h0000_0155);
    for (int k = 0; k < 6; k++)
      map_refused_read("POOL_CFG strobes", MapPoolCfg, MapPoolCfgValue, partial_strobe(k));
    map_write_read(group, MapPoolCfg, MapPoolCfgValue);

    // ring size, every size is taken while the ring is idle and 3 is refused
    group = "RING_CFG";
    map_write_read(group, MapRingCfg, 32'h0000_0000);
    map_check(group, MapRingStatus);
    map_refused_read("RING_CFG size 3", MapRingCfg, 32'h0000_0003, 4'hF);
    map_refused_read("RING_CFG size 3", MapRingCfg, 32'hFFFF_FFFF, 4'hF);
    map_write_read(group, MapRingCfg, 32'h0000_0001);
    map_write_read(group, MapRingCfg, 32'h0000_0001);
    map_check(group, MapRingStatus);
    map_write_read(group, MapRingCfg, 32'hA5A5_A5A6);
    for (int k = 0; k < 6; k++)
      map_refused_read("RING_CFG strobes", MapRingCfg, 32'h0000_0001, partial_strobe(k));
    map_check(group, MapRingStatus);

    // watermarks of idle queues
    group = "watermark RW";
    for (int q = 0; q < MapQueues; q++) begin
      map_write_read(group, queue_mark_addr(q), '1);
      map_refused_read("watermark strobes", queue_mark_addr(q), '0, partial_strobe(q + 3));
    end
    map_write_read(group, MapPoolWatermark, $urandom);
    map_write_read(group, MapRingWatermark, $urandom);
    map_write_read(group, MapDescWatermark, $urandom);
    map_refused_read("watermark strobes", MapRingWatermark, '0, partial_strobe(2));
    map_refused_read("watermark strobes", MapDescWatermark, '0, partial_strobe(4));

    // stream table, the length range applies to enabled entries only
    group = "STREAM";
    for (int s = 0; s < MapStreams; s++)
      map_write_read(group, MapStream + 4 * s, stream_value(1'b0, $urandom_range(0, 2047), $urandom
                     ));
    for (int s = 0; s < MapStreams; s += 9) begin
      addr = MapStream + 4 * s;
      foreach (lengths_good[k])
      map_write_read(group, addr, stream_value(1'b1, lengths_good[k], '1));
      foreach (lengths_bad[k]) begin
        map_refused_read("STREAM length", addr, stream_value(1'b1, lengths_bad[k], '0), 4'hF);
        map_refused_read("STREAM length", addr, stream_value(1'b1, lengths_bad[k], $urandom), 4'hF);
      end
      foreach (lengths_bad[k]) map_write_read(group, addr, stream_value(1'b0, lengths_bad[k], '1));
      map_refused_read("STREAM strobes", addr, stream_value(1'b1, 100, '0), partial_strobe(s));
      map_write_read(group, addr, stream_value(1'b1, 1000, $urandom));
      map_refused_read("STREAM strobes", addr, stream_value(1'b0, 0, '0), partial_strobe(s + 1));
    end

    // counters clear on any write
    foreach (map_regs[k])
      if (map_regs[k].kind == KindCounter) map_write_read("counter RW", map_regs[k].addr, $urandom);

    for (int p = 0; p < MapPorts; p++) map_gate_fields(p);
    map_check_all("final");

    // summary
    foreach (map_fails[g])
      if (map_fails[g] > 3) mtm_log::error($sformatf("%0s: %0d failures in all", g, map_fails[g]));
    foreach (map_open[g]) $display("open (not checked): %0s", map_open[g]);
    $display("%0d register accesses", map_accesses);
  endtask

  `include "mtm_tb_regs_cases.svh"
