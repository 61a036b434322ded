module tb_mtm_egress;
  import mtm_pkg::*;

  localparam int unsigned Port = 0;
  localparam int VposMask = (1 << VposW) - 1;
  localparam int AgeLimit = (1 << AgeW) - 1;
  localparam int MaxCycles = 900000;
  localparam int ReopenLatency = 8;
  localparam int ReserveLatency = 11;
  localparam int RandomFrames = 120;
  localparam int PoolWords = PoolSegBanks * BankWords;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  // dut ports
  logic enable;
  vpos_t be_frontier;
  vpos_t sched_frontier;
  vpos_t be_rsv_ptr;
  vpos_t sched_rsv_ptr;
  head_status_t head_status;
  vpos_t be_release;
  vpos_t sched_release;
  bank_cmd_t rd_cmd;
  word_t rd_data;
  gate_query_t gate_query;
  gate_status_t gate_status;
  tx_start_t tx_start;
  logic m_tvalid;
  logic m_tready;
  word_t m_tdata;
  keep_t m_tkeep;
  logic m_tlast;
  egr_user_t m_tuser;
  egr_evt_t evt;
  detour_t [MaxDetours-1:0] be_detour;
  link_t [NumPoolSegs-1:0] link;
  logic be_idle_return;
  logic be_idle;
  be_read_evt_t be_read_evt;
  ring_size_e ring_size;
  ring_vpos_t ring_frontier;
  desc_clear_t desc_clear;

  mtm_egress #(
      .Port(Port)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable),
      .be_frontier_i   (be_frontier),
      .sched_frontier_i(sched_frontier),
      .be_rsv_ptr_i    (be_rsv_ptr),
      .sched_rsv_ptr_i (sched_rsv_ptr),
      .head_status_i   (head_status),
      .be_detour_i     (be_detour),
      .link_i          (link),
      .be_idle_return_i(be_idle_return),
      .be_idle_o       (be_idle),
      .ring_size_i     (ring_size),
      .ring_frontier_i (ring_frontier),
      .desc_clear_o    (desc_clear),
      .be_read_evt_o   (be_read_evt),
      .be_release_o    (be_release),
      .sched_release_o (sched_release),
      .rd_cmd_o        (rd_cmd),
      .rd_data_i       (rd_data),
      .gate_query_o    (gate_query),
      .gate_status_i   (gate_status),
      .tx_start_o      (tx_start),
      .m_tvalid_o      (m_tvalid),
      .m_tready_i      (m_tready),
      .m_tdata_o       (m_tdata),
      .m_tkeep_o       (m_tkeep),
      .m_tlast_o       (m_tlast),
      .m_tuser_o       (m_tuser),
      .evt_o           (evt)
  );

  // frame plan
  class frame_c;
    int id;
    bit sched;
    int base;
    int rsv;
    int len;
    bit errored;
    int itime;
    byte unsigned bytes[$];
    int created;
    int hdr_write;
    int data_write[$];
    int rewrite;
    int last_write;
    int c0;
    int reserved;
    bit outputs;
    bit expect_errored;
    int start_mode;
    int start_at;
    int first_valid;
    int header_reads;
    bit port_underrun;
    // a reference in the best-effort queue and its ring frame
    bit ring;
    int ring_base;
    int desc;
    int ring_done;
    int ref_reads;
    int ring_header_reads;
    int last_read;
    int start_allowed;
    int first_beat;
    int last_beat;
  endclass

  localparam int StartAny = 0;
  localparam int StartExact = 1;
  localparam int StartAfterPrevious = 2;
  localparam int StartNotBefore = 3;

  frame_c frames[2][$];
  frame_c expected[$];
  int next_base[2];
  int rsv_end_q[2];
  int frame_count;

  // queue memory as banks
  word_t mem[NumBanks][BankWords];
  word_t sram_out;

  int cycle;
  int mac_acc;
  bit mac_credit;
  bit in_frame;
  int frame_first_valid;
  int beat_index;
  int last_handshake;
  bit be_never_fits;
  bit sched_gate_open;
  bit mac_fast;
  bit mac_hold;
  int mac_held_cycles;

  // patterned mac, ready on even cycles, two cycles in three, or at line rate from the first take
  typedef enum int {
    MacFree,
    MacEven,
    MacThird,
    MacPaced
  } mac_pattern_e;
  mac_pattern_e mac_pattern;

  // scripted mac, holds beat stall_beat[i] of stall_frame for stall_len[i] cycles
  frame_c stall_frame;
  int stall_beat[2];
  int stall_len[2];
  int stall_from[2];

  // random mac, ready in ready_percent of the cycles and now and then held for up to 70 cycles
  bit mac_random;
  int mac_ready_percent;
  int mac_hold_left;
  bit fits_random;
  bit fits_now;
  bit never_fits_now;
  int be_open_from;

  // port-terms underrun model and query history
  bit wire_busy;
  int wire_start;
  int wire_base;
  int wire_taken;
  bit wire_underrun;
  int model_underrun;
  int last_tx_start;
  int restarts_kept;
  bit query_prev;
  bit query_prev2;
  bit fits_prev;
  bit be_first_prev;
  int query_count;
  int first_fit_query;
  int race_fits[3];
  bit race_armed;
  int race_g;
  frame_c race_be;
  frame_c race_sched;

  int count_too_long;
  int count_underrun;
  int count_ct_skipped;
  int count_ct_errored;
  int count_frame_out;
  int count_tx_start;
  int watch_bank;
  int watch_row;
  int watch_reads;
  int watch2_bank;
  int watch2_row;
  int watch2_reads;

  function automatic int vmask(int v);
    return v & VposMask;
  endfunction

  function automatic int queue_index(bit sched);
    return int'(queue_of(sched ? ClassScheduled : ClassBestEffort, port_t'(Port)));
  endfunction

  function automatic word_t header_word(int itime, bit errored, bit open, int rsv, int len);
    header_t h;
    h = '0;
    h.itime = itime_t'(itime);
    h.errored = errored;
    h.open = open;
    h.rsv_words = rsv_t'(rsv);
    h.len_bytes = len_t'(len);
    return word_t'(h);
  endfunction

  function automatic word_t data_word(frame_c f, int k);
    word_t w;
    w = '0;
    for (int b = 0; b < 4; b++) begin
      int i;
      i = 4 * (k - 1) + b;
      if (i < f.len) w[8*b+:8] = f.bytes[i];
    end
    return w;
  endfunction

  // best-effort placement by the reserve, with its detour records and pool links
  class record_c;
    int leave;
    int first;
    int ret_count;
    int from;
  endclass

  class held_c;
    int seg;
    int origin;
  endclass

  int place_bank[int];
  int place_row[int];
  int fixed_at[int];
  bit model_in_pool;
  int model_seg;
  int model_offset;
  int model_fixed;
  bit be_pool_choice;
  bit seg_held[NumPoolSegs];
  bit link_set[NumPoolSegs];
  bit link_ret[NumPoolSegs];
  int link_next[NumPoolSegs];
  int link_from[NumPoolSegs];
  record_c records[$];
  held_c held[$];
  int max_records;
  bit idle_return_on;
  int count_seg_free;
  int count_retire;
  int count_idle_return;
  int too_long_from;

  function automatic bit vpos_not_behind_tb(int a, int b);
    return vmask(a - b) < (VposMask + 1) / 2;
  endfunction

  // word k of the fixed segment or of pool segment s
  function automatic void place_word(int v, bit pool, int s, int k);
    int bank;
    int row;
    if (pool) begin
      bank = 2 * NumPorts * FixedBanks + s * PoolSegBanks + k % PoolSegBanks;
      row  = k / PoolSegBanks;
    end else begin
      bank = queue_index(1'b0) * FixedBanks + (k % SegWords) % FixedBanks;
      row  = ((k % SegWords) / FixedBanks) % BankWords;
    end
    place_bank[vmask(v)] = bank;
    place_row[vmask(v)]  = row;
  endfunction

  function automatic int grant_seg();
    for (int s = 0; s < NumPoolSegs - int'(ring_banks(ring_size)) / PoolSegBanks; s++) begin
      if (!seg_held[s]) begin
        seg_held[s] = 1'b1;
        link_set[s] = 1'b0;
        return s;
      end
    end
    $fatal(1, "test plan: no free pool segment");
    return -1;
  endfunction

  function automatic void hold_seg(int s, int origin);
    held_c h;
    h = new();
    h.seg = s;
    h.origin = vmask(origin);
    held.push_back(h);
  endfunction

  function automatic void set_link(int s, bit ret, int next, int from);
    link_set[s]  = 1'b1;
    link_ret[s]  = ret;
    link_next[s] = next;
    link_from[s] = from;
  endfunction

  // fixed words the frame places must fit the fixed free words at the current release
  function automatic void check_fixed_room(int words);
    int used;
    if (!fixed_at.exists(int'(be_release)))
      $fatal(1, "release %0d not at a frame edge", be_release);
    used = (model_fixed - fixed_at[int'(be_release)]) & (2 * SegWords - 1);
    if (used + words > SegWords) $fatal(1, "test plan overflows the fixed segment");
  endfunction

  // placement of a frame of w words at vpos v, decided at its reservation in cycle from
  function automatic void place_be(int v, int w, bit pool, int from);
    fixed_at[vmask(v)] = model_fixed;
    if (!model_in_pool) begin
      if (pool) begin
        record_c r;
        if (records.size() >= 2) $fatal(1, "test plan: third detour record");
        model_seg = grant_seg();
        hold_seg(model_seg, v);
        r = new();
        r.leave = vmask(v);
        r.first = model_seg;
        r.ret_count = model_fixed;
        r.from = from;
        records.push_back(r);
        if (records.size() > max_records) max_records = records.size();
        for (int k = 0; k < w; k++) place_word(v + k, 1'b1, model_seg, k);
        model_in_pool = 1'b1;
        model_offset  = w;
      end else begin
        check_fixed_room(w);
        for (int k = 0; k < w; k++) place_word(v + k, 1'b0, 0, model_fixed + k);
        model_fixed = (model_fixed + w) % (2 * SegWords);
      end
    end else if (model_offset + w <= PoolWords) begin
      for (int k = 0; k < w; k++) place_word(v + k, 1'b1, model_seg, model_offset + k);
      model_offset += w;
    end else begin
      int head;
      head = PoolWords - model_offset;
      for (int k = 0; k < head; k++) place_word(v + k, 1'b1, model_seg, model_offset + k);
      if (pool) begin
        int next;
        next = grant_seg();
        set_link(model_seg, 1'b0, next, from);
        hold_seg(next, v + head);
        for (int k = head; k < w; k++) place_word(v + k, 1'b1, next, k - head);
        model_seg = next;
        model_offset = w - head;
      end else begin
        check_fixed_room(w - head);
        set_link(model_seg, 1'b1, 0, from);
        for (int k = head; k < w; k++) place_word(v + k, 1'b0, 0, model_fixed + k - head);
        model_fixed   = (model_fixed + w - head) % (2 * SegWords);
        model_in_pool = 1'b0;
      end
    end
    fixed_at[vmask(v+w)] = model_fixed;
  endfunction

  // reserve side of the pool as the egress sees it in cycle c
  function automatic void drive_pool(int c);
    int n;
    be_detour = '0;
    n = 0;
    foreach (records[i]) begin
      if (records[i].from <= c && n < MaxDetours) begin
        be_detour[n] = '{
            valid: 1'b1,
            leave: vpos_t'(records[i].leave),
            first: seg_t'(records[i].first),
            ret_count: fix_count_t'(records[i].ret_count)
        };
        n++;
      end
    end
    link = '0;
    for (int s = 0; s < NumPoolSegs; s++) begin
      if (link_set[s] && link_from[s] <= c) begin
        link[s] = '{set: 1'b1, ret: link_ret[s], next: seg_t'(link_next[s])};
      end
    end
  endfunction

  function automatic void mem_write(bit sched, int v, word_t w);
    int q;
    q = queue_index(sched);
    if (sched) begin
      mem[fixed_bank(queue_t'(q), vpos_t'(v))][fixed_row(vpos_t'(v))] = w;
    end else begin
      if (!place_bank.exists(vmask(v))) $fatal(1, "best-effort word %0d written unplaced", v);
      mem[place_bank[vmask(v)]][place_row[vmask(v)]] = w;
    end
  endfunction

  function automatic frame_c new_frame(bit sched, int len, int rsv);
    frame_c f;
    int qi;
    f = new();
    qi = sched ? 1 : 0;
    f.id = frame_count++;
    f.sched = sched;
    f.len = len;
    f.rsv = rsv;
    f.base = next_base[qi];
    next_base[qi] = vmask(next_base[qi] + rsv);
    f.itime = $urandom_range(511);
    for (int i = 0; i < len; i++) f.bytes.push_back(8'($urandom));
    f.outputs = 1'b1;
    f.start_mode = StartAny;
    f.first_valid = -1;
    f.last_read = -1;
    f.start_allowed = -1;
    f.first_beat = -1;
    frames[qi].push_back(f);
    return f;
  endfunction

  // cut-through writer: line rate from an accumulator phase, or one word every period cycles
  // The frame is reserved in the cycle after its first ingress beat c0 and placed at the end of
  // the cycle after that, and its header is written in the cycle of the response. The first data
  // word follows the header, and every later word is written 3 cycles after its beat, or one
  // cycle after the word before it.
  function automatic frame_c plan_sched(int c0, int len, int max_len, int phase, int period,
                                        bit errored, int gap_after, int gap_len);
    frame_c f;
    int words;
    int acc;
    int n;
    int arrive[$];
    f = new_frame(1'b1, len, (max_len + 3) / 4 + 1);
    words = (len + 3) / 4;
    f.c0 = c0;
    f.reserved = c0 + 1;
    f.errored = errored;
    f.created = f.reserved + 2;
    f.hdr_write = f.reserved + 2;
    arrive.push_back(c0);
    acc = phase;
    n   = 0;
    while (arrive.size() < words) begin
      n++;
      if (period > 0) begin
        if (n % period == 0) arrive.push_back(c0 + n);
      end else begin
        acc += 125;
        if (acc >= 256) begin
          acc -= 256;
          arrive.push_back(c0 + n);
        end
      end
    end
    for (int k = 0; k < words; k++) begin
      int at;
      at = (k == 0) ? f.hdr_write + 1 : arrive[k] + 3;
      if (k > 0 && at < f.data_write[k-1] + 1) at = f.data_write[k-1] + 1;
      f.data_write.push_back(at + ((gap_len > 0 && k >= gap_after) ? gap_len : 0));
    end
    f.last_write = f.data_write[words-1];
    f.rewrite = f.last_write + 1;
    f.expect_errored = errored;
    return f;
  endfunction

  // first beat of a scheduled frame whose gate is open and whose egress is idle
  function automatic int ct_start(frame_c f);
    return f.reserved + ReserveLatency;
  endfunction

  // best-effort writer: header and data one word a cycle
  function automatic frame_c plan_be(int s, int len);
    frame_c f;
    int words;
    f = new_frame(1'b0, len, (len + 3) / 4 + 1);
    words = (len + 3) / 4;
    f.created = s;
    f.hdr_write = s;
    for (int k = 1; k <= words; k++) f.data_write.push_back(s + k);
    f.last_write = s + words;
    f.rewrite = -1;
    place_be(f.base, f.rsv, be_pool_choice, s);
    return f;
  endfunction

  // multicast ring: frames in ring order until their descriptor bit is cleared
  localparam int RingVposMask = (1 << RingVposW) - 1;

  frame_c ring_list[$];
  frame_c ring_cur;
  int ring_rsv;
  int ring_desc_next;
  int ring_next;
  int ring_pass[$];
  int ring_hdr_at;
  int count_ring_exact;
  int count_ring_dropped;
  int count_ring_slots;
  int reset_cycle;
  int release_prev;
  int count_ring_frames;
  int count_ring_clear;
  int count_ring_reads;
  int count_ring_chained;

  function automatic int rmask(int v);
    return v & RingVposMask;
  endfunction

  function automatic int ring_r();
    return int'(ring_banks(ring_size));
  endfunction

  // ring bank offered to this egress in cycle c, or -1
  function automatic int offer_of(int c);
    int k;
    int sum;
    if (ring_r() == 0) return -1;
    k   = NumPorts / ring_r();
    sum = (c - reset_cycle) % NumPorts + Port;
    if (sum % k != 0) return -1;
    return (sum / k) % ring_r();
  endfunction

  function automatic int ring_bank_of(int v);
    return NumBanks - ring_r() + v % ring_r();
  endfunction

  function automatic int ring_row_of(int v);
    return (v / ring_r()) % BankWords;
  endfunction

  function automatic int ring_used();
    if (ring_list.size() == 0) return 0;
    return rmask(ring_rsv - ring_list[0].ring_base);
  endfunction

  function automatic void ring_write(frame_c f);
    int words;
    words = (f.len + 3) / 4;
    mem[ring_bank_of(f.ring_base)][ring_row_of(f.ring_base)] =
        header_word(f.itime, 1'b0, 1'b0, words + 1, f.len);
    for (int k = 1; k <= words; k++) begin
      mem[ring_bank_of(rmask(f.ring_base+k))][ring_row_of(rmask(f.ring_base+k))] = data_word(f, k);
    end
  endfunction

  // ring frontier: header of the oldest frame not completely written, else the ring reservation
  function automatic void drive_ring(int c);
    int front;
    front = ring_rsv;
    foreach (ring_list[i]) begin
      if (ring_list[i].ring_done == c) ring_write(ring_list[i]);
    end
    foreach (ring_list[i]) begin
      if (ring_list[i].created > c || ring_list[i].ring_done > c) begin
        front = ring_list[i].ring_base;
        break;
      end
    end
    ring_frontier = ring_vpos_t'(front);
  endfunction

  // reference reserved in cycle s, its ring frame completely written in cycle s + delay
  function automatic frame_c plan_ring(int s, int len, int delay, bit pool);
    frame_c f;
    int words;
    words = (len + 3) / 4 + 1;
    if (ring_used() + words > int'(ring_words(ring_size)))
      $fatal(1, "test plan overfills the ring");
    if (delay < 1) $fatal(1, "test plan: ring frame written before its reference");
    f = new_frame(1'b0, len, 1);
    f.ring = 1'b1;
    f.ring_base = ring_rsv;
    f.desc = ring_desc_next;
    f.ring_done = s + delay;
    f.created = s;
    f.hdr_write = s;
    f.last_write = s;
    f.rewrite = -1;
    ring_desc_next = (ring_desc_next + 1) % NumDescs;
    ring_rsv = rmask(ring_rsv + words);
    ring_list.push_back(f);
    count_ring_frames++;
    place_be(f.base, 1, pool, s);
    return f;
  endfunction

  // every ring read on an offered bank, in frame order and behind the ring frontier
  task automatic check_ring_read();
    int j;
    int k;
    int words;
    j = int'(rd_cmd.bank) - (NumBanks - ring_r());
    if (offer_of(cycle) != j) begin
      $fatal(1, "cycle %0d: ring bank %0d read, offered %0d", cycle, j, offer_of(cycle));
    end
    // a frame whose reference was read ahead follows the cleared one from its header
    if (ring_cur == null && ring_list.size() != 0 && ring_list[0].ref_reads != 0 &&
        j == ring_list[0].ring_base % ring_r() &&
        int'(rd_cmd.row) == ring_row_of(
            ring_list[0].ring_base
        )) begin
      ring_cur  = ring_list[0];
      ring_next = ring_cur.ring_base;
      ring_pass.delete();
      ring_hdr_at = -1;
      ring_cur.start_allowed = -1;
      count_ring_chained++;
    end
    if (ring_cur == null) $fatal(1, "cycle %0d: ring read without a reference", cycle);
    if (j != ring_next % ring_r() || int'(rd_cmd.row) != ring_row_of(ring_next)) begin
      $fatal(1, "cycle %0d: ring read bank %0d row %0d, want word %0d", cycle, j, rd_cmd.row,
             ring_next);
    end
    if (cycle - 1 < ring_cur.ring_done) begin
      $fatal(1, "cycle %0d: ring frame %0d read before it was written", cycle, ring_cur.id);
    end
    words = (ring_cur.len + 3) / 4;
    k = rmask(ring_next - ring_cur.ring_base);
    if (k == 0) begin
      ring_cur.ring_header_reads++;
      ring_hdr_at = cycle;
    end else begin
      if (k > words) $fatal(1, "cycle %0d: ring frame %0d read past its end", cycle, ring_cur.id);
      ring_pass.push_back(cycle);
      if (k == words) ring_cur.last_read = cycle;
    end
    ring_next = rmask(ring_next + 1);
    count_ring_reads++;
  endtask

  // the clear comes after the last read and the first beat, or with a too_long drop, and the
  // release passes the reference in the same cycle
  task automatic check_ring_clear();
    frame_c f;
    int want;
    if (ring_list.size() == 0) $fatal(1, "cycle %0d: descriptor clear without a frame", cycle);
    f = ring_list[0];
    if (int'(desc_clear.desc) != f.desc) begin
      $fatal(1, "cycle %0d: clear of descriptor %0d, want %0d", cycle, desc_clear.desc, f.desc);
    end
    if (f.outputs) begin
      if (f.last_read < 0 || f.first_beat < 0) begin
        $fatal(1, "cycle %0d: ring frame %0d cleared before read and start", cycle, f.id);
      end
      want = (f.last_read > f.first_beat + 1) ? f.last_read : f.first_beat + 1;
    end else begin
      if (!evt.too_long) $fatal(1, "cycle %0d: dropped ring frame cleared alone", cycle);
      want = cycle;
      count_ring_dropped++;
    end
    if (cycle != want) begin
      $fatal(1, "ring frame %0d: cleared in cycle %0d, want %0d", f.id, cycle, want);
    end
    if (int'(be_release) != vmask(f.base + 1) || !vpos_not_behind_tb(f.base, release_prev)) begin
      $fatal(1, "cycle %0d: release %0d (before %0d) with the clear of reference %0d", cycle,
             be_release, release_prev, f.base);
    end
    void'(ring_list.pop_front());
    if (ring_cur == f) ring_cur = null;
    count_ring_clear++;
  endtask

  task automatic check_ring();
    bit ring_bank;
    ring_bank = rd_cmd.en && ring_r() > 0 && int'(rd_cmd.bank) >= NumBanks - ring_r();
    if (ring_bank) begin
      check_ring_read();
    end else if (rd_cmd.en) begin
      // reference read, a new pass over its ring frame, or the next reference read ahead
      for (int i = 0; i < 2 && i < ring_list.size(); i++) begin
        if (ring_list[i].created <= cycle && int'(rd_cmd.bank) == place_bank[ring_list[i].base] &&
            int'(rd_cmd.row) == place_row[ring_list[i].base]) begin
          ring_list[i].ref_reads++;
          if (i == 0) begin
            ring_cur  = ring_list[0];
            ring_next = ring_cur.ring_base;
            ring_pass.delete();
            ring_hdr_at = -1;
            ring_cur.start_allowed = -1;
          end
        end
      end
    end
    if (desc_clear.valid) check_ring_clear();
    release_prev = int'(be_release);
  endtask

  // decided in the cycle three before the first beat with the lead words read, and aligned unless
  // the buffer covers a whole rotation
  task automatic check_ring_start(frame_c f);
    int words;
    int lead;
    int n;
    int at;
    words = (f.len + 3) / 4;
    lead = (words < int'(RingLeadWords)) ? words : int'(RingLeadWords);
    n = 0;
    foreach (ring_pass[i]) if (ring_pass[i] <= cycle - 3) n++;
    if (f != ring_cur) $fatal(1, "ring frame %0d starts outside its pass", f.id);
    if (n < lead) $fatal(1, "ring frame %0d started with %0d words read", f.id, n);
    if (n < words && n < int'(RingBufWords - RingLeadWords)) begin
      at = (offer_of(cycle - 2) >= 0) ? cycle - 2 : cycle - 1;
      if (offer_of(at) != rmask(f.ring_base + 1 + n) % ring_r()) begin
        $fatal(1, "ring frame %0d started unaligned", f.id);
      end
    end
    if (!fits_random && too_long_from == 0) begin
      count_ring_exact++;
      if (f.start_allowed < 0) begin
        $fatal(1, "cycle %0d: ring frame %0d, %0d ring banks, first beat before the rotation allows a start (%0d words read)",
               cycle, f.id, ring_r(), n);
      end
      if (cycle != f.start_allowed + 3) begin
        $fatal(1, "ring frame %0d, %0d ring banks: first beat in cycle %0d, want %0d, three after the first allowed decision in cycle %0d (phase %0d, %0d words read)",
               f.id, ring_r(), cycle, f.start_allowed + 3, f.start_allowed,
               (f.start_allowed - reset_cycle) % NumPorts, ring_read_by(f.start_allowed));
      end
    end
  endtask

  // bank of the first offer after cycle c
  function automatic int next_offer(int c);
    for (int t = c + 1; t <= c + int'(NumPorts); t++) begin
      if (offer_of(t) >= 0) return offer_of(t);
    end
    return -1;
  endfunction

  // data words of the current pass read up to cycle c
  function automatic int ring_read_by(int c);
    int n;
    n = 0;
    foreach (ring_pass[i]) if (ring_pass[i] <= c) n++;
    return n;
  endfunction

  // First cycle in which the head ring frame of an idle egress may be decided: the lead words
  // read, and the next offer names the bank of the next word unless the words read cover a
  // whole rotation. The gate must fit at the first beat, three cycles after the decision.
  task automatic model_ring_start();
    frame_c f;
    int words;
    int lead;
    int n;
    bit aligned;
    if (expected.size() == 0 || in_frame || ring_r() == 0) return;
    f = expected[0];
    if (!f.ring || !f.outputs || f != ring_cur || f.start_allowed >= 0) return;
    if (!enable || be_never_fits || fits_random || too_long_from > 0) return;
    if (cycle + 3 < be_open_from) return;
    words = (f.len + 3) / 4;
    lead = (words < int'(RingLeadWords)) ? words : int'(RingLeadWords);
    n = ring_read_by(cycle);
    aligned = (n == words) || (next_offer(cycle) == rmask(f.ring_base + 1 + n) % ring_r());
    if (n >= lead && (aligned || n >= int'(RingBufWords - RingLeadWords))) f.start_allowed = cycle;
  endtask

  // Once its header is read, a ring frame whose words alone fill the buffer takes every offer of
  // the bank of its next word while fewer than 16 of its words are read. The frame before must
  // have left the buffer by the decision cycle, the one before the read.
  task automatic check_ring_slot();
    frame_c f;
    int words;
    int n;
    f = ring_cur;
    if (f == null || expected.size() == 0 || expected[0] != f) return;
    if (ring_hdr_at < 0 || ring_hdr_at >= cycle) return;
    if (!in_frame && last_handshake >= cycle - 1) return;
    words = (f.len + 3) / 4;
    n = ring_read_by(cycle - 1);
    if (n >= words || n >= int'(RingBufWords)) return;
    if (offer_of(cycle) != rmask(f.ring_base + 1 + n) % ring_r()) return;
    if (ring_read_by(cycle) != n + 1) begin
      $fatal(1, "cycle %0d: ring frame %0d, %0d ring banks, word %0d not read in its slot (bank %0d offered, %0d words read)",
             cycle, f.id, ring_r(), n + 1, offer_of(cycle), n);
    end
    count_ring_slots++;
  endtask

  function automatic int retire_cycle(frame_c f);
    return f.sched ? f.rewrite + 1 : f.last_write;
  endfunction

  function automatic int next_vpos(frame_c f, int c);
    int n;
    n = (f.hdr_write < c) ? 1 : 0;
    foreach (f.data_write[k]) if (f.data_write[k] < c) n++;
    return vmask(f.base + n);
  endfunction

  // a best-effort frame not yet reserved or not yet written
  function automatic bit be_outstanding(int c);
    foreach (frames[0][i]) begin
      if (frames[0][i].created > c || c <= retire_cycle(frames[0][i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // true when d is floor(2.048 k) for some beat k
  function automatic bit paced_slot(int d);
    int k;
    k = (125 * d + 255) / 256;
    return (256 * k) / 125 == d;
  endfunction

  // writes landed at the end of the previous cycle, then the reserve view of this cycle
  task automatic tick();
    int c;
    c = cycle;
    for (int qi = 0; qi < 2; qi++) begin
      foreach (frames[qi][i]) begin
        frame_c f;
        f = frames[qi][i];
        if (f.hdr_write == c - 1 && f.ring) begin
          mem_write(1'b0, f.base, ref_word(desc_t'(f.desc), ring_vpos_t'(f.ring_base)));
        end else if (f.hdr_write == c - 1) begin
          mem_write(f.sched, f.base, header_word(f.itime, 1'b0, f.sched, f.rsv, f.sched ? 0 : f.len
                    ));
        end
        foreach (f.data_write[k]) begin
          if (f.data_write[k] == c - 1) mem_write(f.sched, f.base + k + 1, data_word(f, k + 1));
        end
        if (f.sched && f.rewrite == c - 1) begin
          mem_write(f.sched, f.base, header_word(f.itime, f.errored, 1'b0, f.rsv, f.len));
        end
      end
    end

    for (int qi = 0; qi < 2; qi++) begin
      int rsv_end;
      int front;
      bit found;
      rsv_end = rsv_end_q[qi];
      found   = 1'b0;
      front   = 0;
      foreach (frames[qi][i]) begin
        frame_c f;
        f = frames[qi][i];
        if (f.created <= c) begin
          rsv_end = vmask(f.base + f.rsv);
          if (!found && c <= retire_cycle(f)) begin
            found = 1'b1;
            front = next_vpos(f, c);
          end
        end
      end
      rsv_end_q[qi] = rsv_end;
      if (!found) front = rsv_end;
      if (qi == 0) begin
        be_frontier = vpos_t'(front);
        be_rsv_ptr  = vpos_t'(rsv_end);
      end else begin
        sched_frontier = vpos_t'(front);
        sched_rsv_ptr  = vpos_t'(rsv_end);
      end
    end

    drive_pool(c);
    drive_ring(c);
    be_idle_return = idle_return_on && model_in_pool && be_idle && (be_release == be_rsv_ptr) &&
        !be_outstanding(c);

    head_status = '0;
    foreach (frames[1][i]) begin
      frame_c f;
      f = frames[1][i];
      if (f.created <= c && c <= f.rewrite + 1) begin
        head_status.valid = 1'b1;
        head_status.base = vpos_t'(f.base);
        head_status.done = (c == f.rewrite + 1);
        head_status.final_hdr = header_t'(header_word(f.itime, f.errored, 1'b0, f.rsv, f.len));
        head_status.age = age_t'((c - f.created > AgeLimit) ? AgeLimit : c - f.created);
        break;
      end
    end

    // line-rate mac
    mac_acc += 125;
    if (mac_acc >= 256) begin
      mac_acc -= 256;
      mac_credit = 1'b1;
    end
    m_tready = !mac_hold && (mac_fast || mac_credit);
    if (mac_random) begin
      if (mac_hold_left == 0 && $urandom_range(63) == 0) mac_hold_left = $urandom_range(70, 1);
      m_tready = (mac_hold_left == 0) && ($urandom_range(99) < mac_ready_percent);
      if (mac_hold_left > 0) mac_hold_left--;
    end
    case (mac_pattern)
      MacEven: m_tready = (c % 2 == 0);
      MacThird: m_tready = (c % 3 != 0);
      MacPaced: m_tready = !in_frame || (beat_index == 0) || paced_slot(c - last_tx_start);
      default: ;
    endcase
    if (stall_frame != null && m_tvalid && expected.size() != 0 && expected[0] == stall_frame) begin
      int k;
      k = in_frame ? beat_index : 0;
      for (int i = 0; i < 2; i++) begin
        if (k == stall_beat[i]) begin
          if (stall_from[i] < 0) stall_from[i] = c;
          if (c - stall_from[i] < stall_len[i]) m_tready = 1'b0;
        end
      end
    end
    // be_fits of cycle c judges the best-effort gate of the first-beat cycle c + 1
    // the query register still holds the length of the frame asked in the previous cycle
    never_fits_now = be_never_fits ||
        ((too_long_from > 0) && (int'(gate_query.len_bytes) > too_long_from));
    fits_now = !never_fits_now && (c + 1 >= be_open_from) &&
        (!fits_random || ($urandom_range(3) == 0));
    gate_status = '{
        sched_open: sched_gate_open,
        be_open: c >= be_open_from,
        be_fits: fits_now,
        be_never_fits: never_fits_now
    };
  endtask

  // bank array model, read sampled before the writes of the same edge
  always @(posedge clk_i) begin
    rd_data <= sram_out;
    if (rd_cmd.en) sram_out <= mem[rd_cmd.bank][rd_cmd.row];
  end

  initial begin
    cycle = 0;
    mac_acc = 0;
    mac_credit = 1'b0;
    m_tready = 1'b0;
    mac_pattern = MacFree;
    enable = 1'b1;
    sched_gate_open = 1'b1;
    be_never_fits = 1'b0;
    be_frontier = '0;
    sched_frontier = '0;
    be_rsv_ptr = '0;
    sched_rsv_ptr = '0;
    head_status = '0;
    gate_status = '0;
    forever begin
      @(posedge clk_i);
      #1;
      cycle++;
      if (rst_ni) tick();
      if (cycle > MaxCycles) $fatal(1, "timeout at cycle %0d", cycle);
    end
  end

  // monitor
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      if (m_tvalid || rd_cmd.en || gate_query.valid || tx_start.valid || evt != '0) begin
        $fatal(1, "output high in reset");
      end
    end else begin
      count_too_long += int'(evt.too_long);
      count_underrun += int'(evt.underrun);
      count_ct_skipped += int'(evt.ct_skipped);
      count_ct_errored += int'(evt.ct_errored);
      count_frame_out += int'(evt.frame_out);
      count_tx_start += int'(tx_start.valid);
      if (rd_cmd.en && int'(rd_cmd.bank) == watch_bank && int'(rd_cmd.row) == watch_row) begin
        watch_reads++;
      end
      if (rd_cmd.en && int'(rd_cmd.bank) == watch2_bank && int'(rd_cmd.row) == watch2_row) begin
        watch2_reads++;
      end
      if (m_tvalid && !in_frame) begin
        if (race_armed && expected.size() == 0) race_order();
        in_frame = 1'b1;
        frame_first_valid = cycle;
        beat_index = 0;
        check_be_start();
        if (expected.size() != 0) begin
          expected[0].first_beat = cycle;
          if (expected[0].ring) check_ring_start(expected[0]);
        end
      end
      check_ring();
      model_ring_start();
      check_ring_slot();
      check_query();
      check_pool();
      if (race_armed && first_fit_query < 0 && query_prev && gate_status.be_fits &&
          !gate_status.be_never_fits && enable) begin
        first_fit_query = cycle - 1;
      end
      // sampled before check_beat, which closes a one-beat frame in this same cycle
      be_first_prev = in_frame_first();
      if (wire_busy && !m_tvalid &&
          wire_taken < wire_base + (125 * (cycle - wire_start)) / 256 + 1) begin
        wire_underrun = 1'b1;
      end
      // idle only once the last beat of a best-effort frame is loaded
      if (be_idle && in_frame && !expected[0].sched &&
          beat_index < (expected[0].len + 3) / 4 - 1) begin
        $fatal(1, "cycle %0d: best effort idle while frame %0d is on the port", cycle,
               expected[0].id);
      end
      if (m_tvalid && m_tready) check_beat();
      mac_held_cycles = (m_tvalid && !m_tready) ? mac_held_cycles + 1 : 0;
      query_prev2 = query_prev;
      query_prev  = gate_query.valid;
      fits_prev   = gate_status.be_fits && !gate_status.be_never_fits && enable;
    end
  end

  // fixed count at the release, segment release exactly when the release passes a segment
  // end whose link the egress saw set in the previous cycle, retire with a return link
  task automatic check_pool();
    bit expect_free;
    int s;
    if (!fixed_at.exists(int'(be_release))) begin
      $fatal(1, "cycle %0d: release %0d not at a frame edge", cycle, be_release);
    end
    if (int'(be_read_evt.fixed_release) != fixed_at[int'(be_release)] % (2 * SegWords)) begin
      $fatal(1, "cycle %0d: fixed_release %0d, want %0d at release %0d", cycle,
             be_read_evt.fixed_release, fixed_at[int'(be_release)], be_release);
    end
    expect_free = 1'b0;
    s = -1;
    if (held.size() != 0) begin
      s = held[0].seg;
      expect_free = vpos_not_behind_tb(int'(be_release), held[0].origin + PoolWords) &&
          link_set[s] && (link_from[s] <= cycle - 1);
    end
    if (be_read_evt.seg_free != expect_free) begin
      $fatal(1, "cycle %0d: seg_free %0b, want %0b (release %0d)", cycle, be_read_evt.seg_free,
             expect_free, be_release);
    end
    if (be_read_evt.retire && !be_read_evt.seg_free) $fatal(1, "cycle %0d: lone retire", cycle);
    if (expect_free) begin
      if (int'(be_read_evt.seg) != s)
        $fatal(1, "cycle %0d: seg_free %0d, want %0d", cycle, be_read_evt.seg, s);
      if (be_read_evt.retire != link_ret[s]) begin
        $fatal(1, "cycle %0d: retire %0b with link ret %0b", cycle, be_read_evt.retire,
               link_ret[s]);
      end
      count_seg_free++;
      void'(held.pop_front());
      seg_held[s] = 1'b0;
      link_set[s] = 1'b0;
      if (link_ret[s]) begin
        void'(records.pop_front());
        count_retire++;
      end
    end

    // idle return, the reserve releases the segment and retires the record
    if (be_idle_return) begin
      if (held.size() != 1 || held[0].seg != model_seg || records.size() != 1 ||
          records[0].ret_count != model_fixed) begin
        $fatal(1, "cycle %0d: idle return with %0d segments and %0d records held", cycle,
               held.size(), records.size());
      end
      void'(held.pop_front());
      void'(records.pop_front());
      seg_held[model_seg] = 1'b0;
      link_set[model_seg] = 1'b0;
      model_in_pool = 1'b0;
      count_idle_return++;
    end
  endtask

  // no query in the two cycles after a tx_start, and a fitting answer starts the frame
  task automatic check_query();
    if (gate_query.valid) begin
      query_count++;
      if (cycle - last_tx_start <= 2) begin
        $fatal(1, "cycle %0d: query %0d cycles after tx_start", cycle, cycle - last_tx_start);
      end
      if (m_tvalid) $fatal(1, "cycle %0d: query while a beat is on the port", cycle);
    end
    // the query that follows a fitting one is void, its frame has already started, and so is a
    // query presented in the cycle the scheduled gate opens, its frame is put back in that cycle
    if (query_prev2 && fits_prev && !be_first_prev && !in_frame_first() &&
        !(race_armed && cycle - 2 == race_g)) begin
      $fatal(1, "cycle %0d: fitting answer in the previous cycle, no best-effort start", cycle);
    end
  endtask

  function automatic bit in_frame_first();
    return in_frame && frame_first_valid == cycle && expected.size() != 0 && !expected[0].sched;
  endfunction

  // best-effort first beat exactly two cycles after a query answered with be_fits, whatever be_open
  task automatic check_be_start();
    if (expected.size() == 0 || expected[0].sched) return;
    if (!query_prev2 || !fits_prev) begin
      $fatal(1, "cycle %0d: best-effort frame %0d starts without a fitting query", cycle,
             expected[0].id);
    end
  endtask

  task automatic check_beat();
    frame_c f;
    int words;
    bit last;
    word_t want;
    keep_t keep;
    if (expected.size() == 0) $fatal(1, "cycle %0d: beat with no frame expected", cycle);
    f = expected[0];
    words = (f.len + 3) / 4;
    beat_index++;
    last = (beat_index == words);
    want = data_word(f, beat_index);
    keep = 4'b1111;
    if (last && (f.len % 4) != 0) keep = 4'((1 << (f.len % 4)) - 1);
    if (beat_index == 1) begin
      if (!tx_start.valid || tx_start.cls != (f.sched ? ClassScheduled : ClassBestEffort)) begin
        $fatal(1, "frame %0d: tx_start missing or wrong class", f.id);
      end
    end else if (tx_start.valid) begin
      $fatal(1, "frame %0d: tx_start on beat %0d", f.id, beat_index);
    end
    if (m_tdata != want) begin
      $fatal(1, "frame %0d beat %0d: data %h, want %h", f.id, beat_index, m_tdata, want);
    end
    if (m_tlast != last) $fatal(1, "frame %0d beat %0d: tlast %0b", f.id, beat_index, m_tlast);
    if (m_tkeep != keep) $fatal(1, "frame %0d beat %0d: tkeep %b", f.id, beat_index, m_tkeep);
    if (int'(m_tuser.itime) != f.itime) $fatal(1, "frame %0d: itime %0d", f.id, m_tuser.itime);
    // beat k is due by s + ceil(2.048 k) from the take of the first beat in cycle s; the take in
    // cycle t of a beat j held in both cycles before makes it due by t + ceil(2.048 (k - j))
    // when that is later
    if (beat_index == 1) begin
      wire_start = cycle;
      wire_base = 0;
      wire_taken = 0;
      wire_underrun = 1'b0;
      wire_busy = 1'b1;
      last_tx_start = cycle;
    end else if (mac_held_cycles >= 2) begin
      int held_count;
      int running_count;
      held_count = 256 * (beat_index - 1);
      running_count = 256 * wire_base + 125 * (cycle - wire_start);
      if (held_count < running_count) begin
        wire_start = cycle;
        wire_base  = beat_index - 1;
      end else if (held_count > running_count) begin
        restarts_kept++;
      end
    end
    wire_taken++;
    if (last) begin
      wire_busy = 1'b0;
      model_underrun += int'(wire_underrun);
      f.port_underrun = wire_underrun;
    end
    if (m_tuser.errored != (last && (f.expect_errored || wire_underrun))) begin
      $fatal(1, "frame %0d beat %0d: errored %0b", f.id, beat_index, m_tuser.errored);
    end
    if (last) begin
      case (f.start_mode)
        StartExact:
        if (frame_first_valid != f.start_at) begin
          $fatal(1, "frame %0d: first tvalid in cycle %0d, want %0d", f.id, frame_first_valid,
                 f.start_at);
        end
        StartAfterPrevious:
        if (frame_first_valid != last_handshake + 1) begin
          $fatal(1, "frame %0d: first tvalid in cycle %0d, previous ended %0d", f.id,
                 frame_first_valid, last_handshake);
        end
        StartNotBefore:
        if (frame_first_valid < f.start_at) begin
          $fatal(1, "frame %0d: first tvalid in cycle %0d, before %0d", f.id, frame_first_valid,
                 f.start_at);
        end
        default: ;
      endcase
      f.first_valid = frame_first_valid;
      f.last_beat = cycle;
      last_handshake = cycle;
      in_frame = 1'b0;
      void'(expected.pop_front());
    end
    if (m_tready) mac_credit = 1'b0;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
    #2;
  endtask

  // wait until every expected frame has left and every context has retired
  task automatic drain();
    int limit;
    limit = cycle + 20000;
    forever begin
      bit busy;
      busy = (expected.size() != 0) || m_tvalid || (ring_list.size() != 0);
      for (int qi = 0; qi < 2; qi++) begin
        foreach (frames[qi][i]) if (cycle <= retire_cycle(frames[qi][i]) + 2) busy = 1'b1;
      end
      if (!busy) break;
      if (cycle > limit)
        $fatal(1, "drain stuck at cycle %0d, %0d frames left", cycle, expected.size());
      wait_cycles(1);
    end
    wait_cycles(20);
    for (int qi = 0; qi < 2; qi++) frames[qi].delete();
  endtask

  task automatic expect_frame(frame_c f, int mode, int at);
    f.start_mode = mode;
    f.start_at   = at;
    expected.push_back(f);
  endtask

  // tests
  int phase1;
  int phase2;

  task automatic test_cut_through_phases();
    int phases[$];
    phases = '{0, 1, 5, 6, 7, 124, 64};
    for (int i = 0; i < 40; i++) phases.push_back((i * 37 + 11) % 125);
    foreach (phases[i]) begin
      frame_c f;
      int c0;
      int len;
      c0  = cycle + 3 + int'($urandom_range(3));
      len = 64 + int'($urandom_range(200));
      f   = plan_sched(c0, len, 1522, phases[i], 0, 1'b0, 0, 0);
      if (f.data_write[1] - f.data_write[0] == 1) phase1++;
      if (f.data_write[1] - f.data_write[0] == 2) phase2++;
      expect_frame(f, StartExact, ct_start(f));
      drain();
    end
    if (phase1 == 0 || phase2 == 0) $fatal(1, "phase sweep missed a second-word case");
    $display("cut-through phases: %0d with a 1-cycle and %0d with a 2-cycle second word", phase1,
             phase2);
  endtask

  task automatic test_best_effort();
    for (int i = 0; i < 8; i++) begin
      frame_c f;
      f = plan_be(cycle + 2, 61 + i * 7);
      expect_frame(f, StartNotBefore, f.last_write + 1);
    end
    drain();
  endtask

  task automatic test_too_long();
    frame_c f;
    int start_count;
    start_count = count_too_long;
    be_never_fits = 1'b1;
    f = plan_be(cycle + 2, 200);
    f.outputs = 1'b0;
    drain();
    be_never_fits = 1'b0;
    if (count_too_long != start_count + 1) $fatal(1, "too_long not counted");
    f = plan_be(cycle + 2, 90);
    expect_frame(f, StartAny, 0);
    drain();
  endtask

  // A writer at one word every 4 cycles is two words behind line rate at the start check, so it
  // is refused with the gate open and the frame leaves complete.
  task automatic test_slow_writer();
    int underruns;
    underruns = count_underrun;
    if (!sched_gate_open) $fatal(1, "slow writer case needs the scheduled gate open");
    for (int i = 0; i < 4; i++) begin
      frame_c f;
      int c0;
      c0 = cycle + 3 + i;
      f  = plan_sched(c0, 100 + 24 * i, 1522, 0, 4, 1'b0, 0, 0);
      if (f.data_write[1] != c0 + 7 || f.data_write[2] != c0 + 11) begin
        $fatal(1, "slow writer planned at c0 + %0d and c0 + %0d", f.data_write[1] - c0,
               f.data_write[2] - c0);
      end
      expect_frame(f, StartNotBefore, f.rewrite + 1);
      drain();
      if (f.first_valid <= f.rewrite) begin
        $fatal(1, "slow writer was not refused: first beat in R + %0d", f.first_valid - f.reserved);
      end
    end
    if (count_underrun != underruns) $fatal(1, "refused frame underran");
  endtask

  task automatic test_errored();
    frame_c f;
    int c0;
    int errored_before;
    int skipped_before;
    errored_before = count_ct_errored;
    skipped_before = count_ct_skipped;
    c0 = cycle + 3;
    f = plan_sched(c0, 150, 1522, 40, 0, 1'b1, 0, 0);
    expect_frame(f, StartExact, ct_start(f));
    drain();
    if (count_ct_errored != errored_before + 1) $fatal(1, "ct_errored not counted");

    // refused and then errored, so it never starts
    c0 = cycle + 3;
    f = plan_sched(c0, 80, 1522, 0, 5, 1'b1, 0, 0);
    f.outputs = 1'b0;
    drain();
    if (count_ct_skipped != skipped_before + 1) $fatal(1, "ct_skipped not counted");
    c0 = cycle + 3;
    f  = plan_sched(c0, 70, 1522, 100, 0, 1'b0, 0, 0);
    expect_frame(f, StartExact, ct_start(f));
    drain();
  endtask

  task automatic test_underrun();
    frame_c f;
    int c0;
    int start_count;
    start_count = count_underrun;
    c0 = cycle + 3;
    f = plan_sched(c0, 120, 1522, 20, 0, 1'b0, 8, 30);
    f.expect_errored = 1'b1;
    expect_frame(f, StartExact, ct_start(f));
    drain();
    if (count_underrun != start_count + 1)
      $fatal(1, "underrun counted %0d times", count_underrun - start_count);
  endtask

  // The second writer ends just after the first. The egress sees the frontier and the head writer
  // equally late, so the open header comes back while its frame is the head writer and is read once.
  task automatic test_reread();
    frame_c first;
    frame_c second;
    int c0;
    int retire_first;
    c0 = cycle + 3;
    first = plan_sched(c0, 64, 1522, 30, 0, 1'b0, 0, 0);
    second = plan_sched(c0 + 1, 44, 120, 30, 0, 1'b0, 0, 0);
    retire_first = first.rewrite + 2;
    second.rewrite = retire_first + 1;
    watch_bank = int'(fixed_bank(queue_t'(queue_index(1'b1)), vpos_t'(second.base)));
    watch_row = int'(fixed_row(vpos_t'(second.base)));
    watch_reads = 0;
    expect_frame(first, StartExact, ct_start(first));
    expect_frame(second, StartAny, 0);
    drain();
    if (watch_reads != 1) $fatal(1, "second header read %0d times, want 1", watch_reads);
    watch_bank = -1;
  endtask

  // a scheduled frame due while a long best-effort frame is on the wire follows it directly
  task automatic test_busy();
    frame_c be;
    frame_c f;
    int c0;
    be = plan_be(cycle + 2, 1000);
    expect_frame(be, StartAny, 0);
    c0 = be.last_write + 40;
    f  = plan_sched(c0, 200, 1522, 3, 0, 1'b0, 0, 0);
    expect_frame(f, StartAfterPrevious, 0);
    drain();
    if (f.first_valid <= ct_start(f)) $fatal(1, "busy case started early");
  endtask

  // first beat after the scheduled gate opens in cycle g on an idle egress
  function automatic int reopen_start(frame_c f, int g);
    return (g + ReopenLatency > ct_start(f)) ? g + ReopenLatency : ct_start(f);
  endfunction

  // the assignment lands in the next tick, so the gate status changes in cycle + 1
  task automatic set_sched_gate(bit open, output int changed);
    sched_gate_open = open;
    changed = cycle + 1;
  endtask

  // gate closed from before the reservation, the frame is read only once the gate opens
  task automatic test_gate_closed();
    frame_c f;
    int c0;
    int g;
    c0 = cycle + 3;
    set_sched_gate(1'b0, g);
    f = plan_sched(c0, 300, 1522, 50, 0, 1'b0, 0, 0);
    wait_cycles(ct_start(f) + 4 - cycle);
    set_sched_gate(1'b1, g);
    expect_frame(f, StartExact, reopen_start(f, g));
    drain();

    // opened before the cut-through start, so the later of the two bounds counts
    c0 = cycle + 3;
    set_sched_gate(1'b0, g);
    f = plan_sched(c0, 120, 1522, 90, 0, 1'b0, 0, 0);
    wait_cycles(f.created + 1 - cycle);
    set_sched_gate(1'b1, g);
    expect_frame(f, StartExact, reopen_start(f, g));
    drain();
    if (f.first_valid != ct_start(f) + 1) $fatal(1, "early opening case not exercised");
  endtask

  // the best-effort gate opens in cycle g, the first-beat cycle of a query answered in g - 1
  task automatic test_be_opening();
    for (int i = 0; i < 3; i++) begin
      frame_c f;
      int g;
      f = plan_be(cycle + 2, 64 + 37 * i);
      g = f.last_write + 10 + 7 * i;
      be_open_from = g;
      expect_frame(f, StartExact, g);
      drain();
      if (f.first_valid != g) $fatal(1, "frame %0d: not started as its gate opened", f.id);
    end
    be_open_from = 0;
  endtask

  // pre-read frame put back when its gate is closed at the decision, best effort runs meanwhile
  task automatic test_put_back();
    frame_c f;
    frame_c be[3];
    int c0;
    int g;
    c0 = cycle + 3;
    f = plan_sched(c0, 200, 1522, 17, 0, 1'b0, 0, 0);
    watch_bank = int'(fixed_bank(queue_t'(queue_index(1'b1)), vpos_t'(f.base)));
    watch_row = int'(fixed_row(vpos_t'(f.base)));
    watch_reads = 0;
    wait_cycles(f.created + 3 - cycle);
    set_sched_gate(1'b0, g);
    for (int i = 0; i < 3; i++) begin
      be[i] = plan_be(f.created + 18 + 40 * i, 100 + 4 * i);
      expect_frame(be[i], StartAny, 0);
    end
    wait_cycles(c0 + 500 - cycle);
    foreach (be[i]) if (be[i].first_valid < 0) $fatal(1, "best effort held back by a closed gate");
    if (watch_reads != 1)
      $fatal(1, "scheduled header read %0d times before the put-back", watch_reads);
    set_sched_gate(1'b1, g);
    expect_frame(f, StartExact, reopen_start(f, g));
    drain();
    if (watch_reads != 2) $fatal(1, "scheduled header read %0d times, want 2", watch_reads);
    watch_bank = -1;
  endtask

  // a mac that pulls every cycle sees gaps but no underrun from a line-rate writer
  task automatic test_fast_mac();
    int underruns;
    underruns = count_underrun;
    mac_fast  = 1'b1;
    for (int i = 0; i < 12; i++) begin
      frame_c f;
      int c0;
      c0 = cycle + 3;
      f  = plan_sched(c0, 64 + 97 * i, 1522, (i * 53 + 7) % 125, 0, 1'b0, 0, 0);
      expect_frame(f, StartExact, ct_start(f));
      drain();
    end
    mac_fast = 1'b0;
    if (count_underrun != underruns)
      $fatal(1, "fast mac counted %0d underruns", count_underrun - underruns);
  endtask

  // writer passes the start check, then drops to one word in four cycles
  task automatic test_slow_underrun();
    int underruns;
    underruns = count_underrun;
    for (int m = 0; m < 2; m++) begin
      frame_c f;
      int c0;
      mac_fast = (m == 1);
      c0 = cycle + 3;
      f = plan_sched(c0, 240, 1522, 60, 0, 1'b0, 0, 0);
      for (int k = 12; k < f.data_write.size(); k++) f.data_write[k] = f.data_write[k-1] + 4;
      f.last_write = f.data_write[f.data_write.size()-1];
      f.rewrite = f.last_write + 1;
      expect_frame(f, StartExact, ct_start(f));
      drain();
      if (!f.port_underrun) $fatal(1, "slow writer did not miss a due beat");
    end
    mac_fast = 1'b0;
    if (count_underrun != underruns + 2)
      $fatal(1, "slow writers counted %0d underruns", count_underrun - underruns);
  endtask

  // A fast MAC holds beat first of frame f for first_len cycles and, when second is not negative,
  // beat second for second_len cycles. The take of a beat held two cycles or more restarts the due
  // count, so the frame must leave clean, and the port-terms model checks the errored mark against
  // the take cycles.
  localparam int StallBeat = 21;
  localparam int StallFirst = 30;

  task automatic stall_case(frame_c f, int mode, int at, int first, int first_len, int second,
                            int second_len);
    int underruns;
    underruns = count_underrun;
    stall_frame = f;
    stall_beat = '{first, second};
    stall_len = '{first_len, second_len};
    stall_from = '{-1, -1};
    mac_fast = 1'b1;
    expect_frame(f, mode, at);
    drain();
    mac_fast = 1'b0;
    stall_frame = null;
    if (stall_from[0] < 0 || (second >= 0 && stall_from[1] < 0)) begin
      $fatal(1, "frame %0d: beat %0d or %0d never held", f.id, first, second);
    end
    if (f.port_underrun || count_underrun != underruns) begin
      $fatal(1, "frame %0d: underrun after beat %0d held %0d cycles and beat %0d %0d cycles",
             f.id, first, first_len, second, second_len);
    end
  endtask

  // stored unicast and cut-through scheduled frames, beat 21 held over two rotations of lengths
  task automatic test_stall();
    for (int len = StallFirst; len < StallFirst + 2 * int'(NumPorts); len++) begin
      frame_c f;
      int c0;
      f = plan_be(cycle + 2, 1200);
      stall_case(f, StartNotBefore, f.last_write + 1, StallBeat, len, -1, 0);
      c0 = cycle + 3;
      f  = plan_sched(c0, 1200, 1522, (len * 37) % 125, 0, 1'b0, 0, 0);
      stall_case(f, StartExact, ct_start(f), StallBeat, len, -1, 0);
    end
    $display("MAC stall: %0d unicast and %0d scheduled frames held %0d to %0d cycles", 2 * NumPorts,
             2 * NumPorts, StallFirst, StallFirst + 2 * NumPorts - 1);
  endtask

  // A scheduled writer passes the start check, then slows to one word every 3 or every 2.2 cycles.
  // The MAC takes on even cycles only, drops tready one cycle in three, or paces at line rate. None
  // of them holds a beat two cycles, so the due count never restarts after the first take and
  // every frame must leave errored with one underrun counted.
  task automatic test_slow_patterned_mac();
    int frames;
    frames = 0;
    for (int slow = 0; slow < 2; slow++) begin
      for (int pattern = int'(MacEven); pattern <= int'(MacPaced); pattern++) begin
        for (int parity = 0; parity < 2; parity++) begin
          frame_c f;
          int c0;
          int underruns;
          underruns = count_underrun;
          c0 = cycle + 3 + parity;
          f = plan_sched(c0, 1500, 1522, 60, 0, 1'b0, 0, 0);
          for (int k = 12; k < f.data_write.size(); k++) begin
            f.data_write[k] = f.data_write[11] +
                ((slow == 0) ? 3 * (k - 11) : (22 * (k - 11) + 9) / 10);
          end
          f.last_write = f.data_write[f.data_write.size()-1];
          f.rewrite = f.last_write + 1;
          mac_pattern = mac_pattern_e'(pattern);
          expect_frame(f, StartExact, ct_start(f));
          drain();
          mac_pattern = MacFree;
          if (!f.port_underrun || count_underrun != underruns + 1) begin
            $fatal(1, "frame %0d: writer %0s, MAC pattern %0d, %0d underruns", f.id,
                   (slow == 0) ? "3" : "2.2", pattern, count_underrun - underruns);
          end
          frames++;
        end
      end
    end
    $display("slow writer behind a patterned MAC: %0d frames errored", frames);
  endtask

  // A line-rate scheduled writer and a fast MAC that holds one beat exactly two cycles, which
  // restarts the due count at its take.
  task automatic test_two_cycle_hold();
    int frames;
    frames = 0;
    for (int j = 2; j < 40; j += 3) begin
      frame_c f;
      int c0;
      c0 = cycle + 3;
      f  = plan_sched(c0, 600, 1522, (j * 41) % 125, 0, 1'b0, 0, 0);
      stall_case(f, StartExact, ct_start(f), j, 2, -1, 0);
      frames++;
    end
    $display("two-cycle hold behind a line-rate writer: %0d scheduled frames", frames);
  endtask

  // Ingress word k of the frame is written at c0 + off(k) + 4, with off(0) = 0 and
  // off(k) = max(off(k - 1) + 1, ceil(2.048 k) + delay[k] - 4), so a delay of 4 is line rate from
  // the first word and a smaller one runs ahead of it.
  function automatic void deliver_ahead(frame_c f, int delay[$]);
    int off;
    off = -1;
    foreach (f.data_write[k]) begin
      int at;
      at = (256 * k + 124) / 125 + delay[k] - 4;
      if (at < off + 1) at = off + 1;
      off = at;
      f.data_write[k] = f.c0 + off + 4;
    end
    f.last_write = f.data_write[f.data_write.size()-1];
    f.rewrite = f.last_write + 1;
  endfunction

  // A writer ahead of line rate and a MAC that takes every beat at once, except beat 100 held
  // two cycles. The MAC is then ahead of the due count of the first beat, and its restart must
  // not make the later beats due any earlier.
  task automatic test_hold_ahead();
    frame_c f;
    int c0;
    int delay[$];
    int kept;
    kept = restarts_kept;
    c0 = cycle + 3;
    f  = plan_sched(c0, 800, 1522, 0, 0, 1'b0, 0, 0);
    for (int k = 0; k < 200; k++) begin
      if (k < 20) delay.push_back(4);
      else if (k < 60) delay.push_back(4 - (k - 20) / 10);
      else if (k <= 100) delay.push_back(0);
      else delay.push_back(((k - 96) / 5 < 4) ? (k - 96) / 5 : 4);
    end
    deliver_ahead(f, delay);
    stall_case(f, StartExact, ct_start(f), 100, 2, -1, 0);
    if (restarts_kept != kept + 1) $fatal(1, "frame %0d: the MAC was not ahead at its restart", f.id);
    $display("writer ahead of line rate: first beat in cycle c0 + %0d, beat 100 taken in c0 + %0d",
             f.first_valid - c0, stall_from[0] + 2 - c0);
  endtask

  // random lengths, a delivery delay that wanders between 0 and 4 cycles by at most one a word,
  // and one beat held two cycles behind an otherwise fast MAC
  task automatic test_hold_ahead_random(int frames);
    int kept;
    kept = restarts_kept;
    for (int i = 0; i < frames; i++) begin
      frame_c f;
      int c0;
      int len;
      int words;
      int delay[$];
      int d;
      len = 200 + int'($urandom_range(1300));
      words = (len + 3) / 4;
      c0 = cycle + 3;
      f = plan_sched(c0, len, 1522, 0, 0, 1'b0, 0, 0);
      d = int'($urandom_range(4));
      for (int k = 0; k < words; k++) begin
        d += int'($urandom_range(2)) - 1;
        if (d < 0) d = 0;
        if (d > 4) d = 4;
        delay.push_back(d);
      end
      deliver_ahead(f, delay);
      stall_case(f, StartExact, ct_start(f), 20 + int'($urandom_range(words - 40)), 2, -1,
                 0);
    end
    $display("writer ahead of line rate, one beat held two cycles: %0d scheduled frames, %0d of them ahead of the due count at the restart",
             frames, restarts_kept - kept);
    if (restarts_kept == kept) $fatal(1, "no MAC ahead of the due count at its restart");
  endtask

  // A ring frame stored whole has beat 21 held over two rotations of lengths. A shorter frame then
  // also has one beat around the last buffered one held for one or two cycles more, while the
  // reader waits for its bank to come round.
  task automatic test_ring_stall();
    for (int len = StallFirst; len < StallFirst + 2 * int'(NumPorts); len++) begin
      frame_c f;
      f = plan_ring(cycle + 2, 1200, 5, 1'b0);
      stall_case(f, StartAny, 0, StallBeat, len, -1, 0);
      for (int m = int'(RingBufWords) - 1; m <= int'(RingBufWords) + 1; m++) begin
        for (int hold = 1; hold <= 2; hold++) begin
          f = plan_ring(cycle + 2, 300, 5, 1'b0);
          stall_case(f, StartAny, 0, StallBeat, len, StallBeat + m, hold);
        end
      end
    end
    $display("MAC stall, %0d ring banks: %0d ring frames held %0d to %0d cycles", ring_r(),
             14 * NumPorts, StallFirst, StallFirst + 2 * NumPorts - 1);
  endtask

  // ring and unicast frames stored whole, and cut-through scheduled frames from a line-rate
  // writer, behind a MAC that takes and holds beats at random
  task automatic test_ring_random_mac(int frames);
    int underruns;
    underruns = count_underrun;
    mac_random = 1'b1;
    for (int i = 0; i < frames; i++) begin
      frame_c f;
      int len;
      int c0;
      len = 64 + int'($urandom_range(MaxFrameBytes - 64));
      mac_ready_percent = 20 * int'($urandom_range(5, 1));
      case ($urandom_range(3))
        0: begin
          f = plan_be(cycle + 2, len);
          expect_frame(f, StartAny, 0);
        end
        1: begin
          c0 = cycle + 3;
          f  = plan_sched(c0, len, 1522, int'($urandom_range(124)), 0, 1'b0, 0, 0);
          expect_frame(f, StartExact, ct_start(f));
        end
        default: begin
          f = plan_ring(cycle + 2, len, 5, 1'b0);
          expect_frame(f, StartAny, 0);
        end
      endcase
      drain();
    end
    mac_random = 1'b0;
    mac_hold_left = 0;
    if (count_underrun != underruns) begin
      $fatal(1, "random MAC: %0d underruns", count_underrun - underruns);
    end
    $display("random MAC, %0d ring banks: %0d frames", ring_r(), frames);
  endtask

  // A ring frame fills the buffer behind a closed gate, which opens at every phase of the
  // rotation, and a fast MAC holds one beat around the last buffered one for one or two cycles.
  task automatic test_ring_start_stall();
    for (int i = 0; i < 2 * int'(NumPorts); i++) begin
      for (int b = int'(RingBufWords) - 2; b <= int'(RingBufWords); b++) begin
        for (int hold = 1; hold <= 2; hold++) begin
          frame_c f;
          int read;
          f = plan_ring(cycle + 2, 300, 5, 1'b0);
          be_open_from = cycle + 80 + i;
          stall_case(f, StartAny, 0, b, hold, -1, 0);
          read = ring_read_by(f.first_valid - 3);
          if (f.first_valid < be_open_from || read < int'(RingBufWords)) begin
            $fatal(1, "frame %0d: started in cycle %0d with %0d words read", f.id, f.first_valid,
                   read);
          end
        end
      end
    end
    be_open_from = 0;
    $display("MAC stall, %0d ring banks: %0d ring frames started from a full buffer", ring_r(),
             12 * NumPorts);
  endtask

  // best effort goes first only when its first fitting query came before the scheduled gate opened
  task automatic race_order();
    if (first_fit_query >= 0 && first_fit_query <= race_g - 1) begin
      expect_frame(race_be, StartExact, first_fit_query + 2);
      expect_frame(race_sched, StartNotBefore, reopen_start(race_sched, race_g));
    end else begin
      expect_frame(race_sched, StartExact, reopen_start(race_sched, race_g));
      expect_frame(race_be, StartAny, 0);
    end
  endtask

  // scheduled gate opens in cycle g with a scheduled frame waiting and a best-effort frame queried
  // around g, either from a gate that turns fitting or from a frame that becomes complete
  task automatic race_case(int sched_len, int be_lead, int fit_offset, bit fit_never);
    int c0;
    int g;
    int unused;
    c0 = cycle + 3;
    set_sched_gate(1'b0, unused);
    race_sched = plan_sched(c0, sched_len, 1522, 77, 0, 1'b0, 0, 0);
    g = race_sched.created + 198;
    race_g = g;
    first_fit_query = -1;
    be_open_from = fit_never ? g + 100000 : g + fit_offset + 2;
    race_be = plan_be(g - be_lead, 200);
    race_armed = 1'b1;
    wait_cycles(g - 1 - cycle);
    set_sched_gate(1'b1, unused);
    if (unused != g) $fatal(1, "gate opened in %0d, want %0d", unused, g);
    wait_cycles(40);
    be_open_from = 0;
    drain();
    race_armed   = 1'b0;
    be_open_from = 0;
    if (first_fit_query - g >= -2 && first_fit_query - g <= 0) race_fits[first_fit_query-g+2]++;
  endtask

  task automatic test_reopen_race();
    int lens[2];
    lens = '{120, 1500};
    foreach (lens[i]) begin
      for (int d = -3; d <= 2; d++) race_case(lens[i], 120, d, 1'b0);
      race_case(lens[i], 120, 0, 1'b1);
      for (int k = 45; k <= 70; k++) race_case(lens[i], k, -100, 1'b0);
      for (int k = 45; k <= 70; k++) race_case(lens[i], k, 0, 1'b1);
    end
    foreach (race_fits[i]) begin
      if (race_fits[i] == 0) $fatal(1, "no first fitting query in cycle g%0d", i - 2);
    end
    $display("gate opening races: first fitting query in g-2, g-1, g %0d, %0d, %0d times",
             race_fits[0], race_fits[1], race_fits[2]);
  endtask

  // short best-effort frames back to back, with random answers from the gate
  task automatic test_query();
    int queries;
    queries = query_count;
    mac_fast = 1'b1;
    fits_random = 1'b1;
    for (int i = 0; i < 10; i++) begin
      frame_c f;
      f = plan_be(cycle + 2 + i, 4 + 4 * (i % 3));
      expect_frame(f, StartAny, 0);
    end
    drain();
    fits_random = 1'b0;
    mac_fast = 1'b0;
    if (query_count - queries < 10) $fatal(1, "only %0d queries", query_count - queries);
  endtask


  // best-effort frame of w words, in the pool when the placement rules allow it
  function automatic frame_c plan_be_words(int s, int w, bit pool);
    frame_c f;
    be_pool_choice = pool;
    f = plan_be(s, 4 * (w - 1) - int'($urandom_range(3)));
    be_pool_choice = 1'b0;
    return f;
  endfunction

  // frames that stay in the current pool segment until it is filled to the given offset
  task automatic fill_pool(int target);
    if (!model_in_pool || model_offset > target) $fatal(1, "test plan: cannot fill to %0d", target);
    while (model_offset < target) begin
      frame_c f;
      int w;
      w = target - model_offset;
      if (w > MaxFrameWords) w = (w - MaxFrameWords >= 2) ? MaxFrameWords : w - 2;
      f = plan_be_words(cycle + 2, w, 1'b1);
      expect_frame(f, StartAny, 0);
    end
  endtask

  task automatic expect_pool(int frees, int retires, bit in_pool, string what);
    if (count_seg_free != frees || count_retire != retires || model_in_pool != in_pool) begin
      $fatal(1, "%s: %0d segments released, %0d records retired, in pool %0b", what,
             count_seg_free, count_retire, model_in_pool);
    end
  endtask

  // detour, crossing into a new segment and crossing back to the fixed segment
  task automatic test_pool_follow();
    frame_c f;
    int frees;
    int retires;
    frees = count_seg_free;
    retires = count_retire;
    f = plan_be_words(cycle + 2, 120, 1'b1);
    expect_frame(f, StartAny, 0);
    drain();
    expect_pool(frees, retires, 1'b1, "frame in a pool segment");

    fill_pool(PoolWords - 40);
    f = plan_be_words(cycle + 2, 200, 1'b1);
    expect_frame(f, StartAny, 0);
    drain();
    expect_pool(frees + 1, retires, 1'b1, "frame into a new segment");

    fill_pool(PoolWords - 10);
    f = plan_be_words(cycle + 2, 300, 1'b0);
    expect_frame(f, StartAny, 0);
    f = plan_be_words(cycle + 2, 100, 1'b0);
    expect_frame(f, StartAny, 0);
    drain();
    expect_pool(frees + 2, retires + 1, 1'b0, "frame back to the fixed segment");
  endtask

  // a second detour reserved before the release has left the first one
  task automatic test_two_detours();
    frame_c f;
    int frees;
    int retires;
    frees = count_seg_free;
    retires = count_retire;
    be_open_from = cycle + 100000;
    f = plan_be_words(cycle + 2, 300, 1'b1);
    expect_frame(f, StartAny, 0);
    fill_pool(PoolWords - 20);
    f = plan_be_words(cycle + 2, 100, 1'b0);
    expect_frame(f, StartAny, 0);
    f = plan_be_words(cycle + 2, 50, 1'b0);
    expect_frame(f, StartAny, 0);
    f = plan_be_words(cycle + 2, 200, 1'b1);
    expect_frame(f, StartAny, 0);
    fill_pool(PoolWords - 5);
    f = plan_be_words(cycle + 2, 30, 1'b0);
    expect_frame(f, StartAny, 0);
    wait_cycles(100);
    if (!be_detour[0].valid || !be_detour[1].valid) $fatal(1, "two detour records not held");
    be_open_from = cycle + 5;
    drain();
    be_open_from = 0;
    expect_pool(frees + 2, retires + 2, 1'b0, "two detours");
  endtask

  // a frame read into its second segment, put back for a scheduled frame and read again
  task automatic test_pool_put_back();
    frame_c f;
    frame_c sched;
    int frees;
    int retires;
    int c0;
    frees = count_seg_free;
    retires = count_retire;
    f = plan_be_words(cycle + 2, 100, 1'b1);
    expect_frame(f, StartAny, 0);
    fill_pool(PoolWords - 3);
    drain();

    be_open_from = cycle + 100000;
    f = plan_be_words(cycle + 2, 60, 1'b1);
    watch_bank = place_bank[f.base];
    watch_row = place_row[f.base];
    watch_reads = 0;
    watch2_bank = place_bank[vmask(f.base+6)];
    watch2_row = place_row[vmask(f.base+6)];
    watch2_reads = 0;
    wait_cycles(80);
    if (watch2_reads != 1)
      $fatal(1, "second segment read %0d times before the put-back", watch2_reads);
    c0 = cycle + 3;
    sched = plan_sched(c0, 100, 1522, 10, 0, 1'b0, 0, 0);
    expect_frame(sched, StartAny, 0);
    expect_frame(f, StartAny, 0);
    wait_cycles(200);
    be_open_from = cycle + 10;
    drain();
    be_open_from = 0;
    if (watch_reads != 2 || watch2_reads != 2) begin
      $fatal(1, "put-back read the header %0d and the second segment %0d times", watch_reads,
             watch2_reads);
    end
    watch_bank  = -1;
    watch2_bank = -1;
    expect_pool(frees + 1, retires, 1'b1, "put-back across a segment end");

    fill_pool(PoolWords - 7);
    f = plan_be_words(cycle + 2, 20, 1'b0);
    expect_frame(f, StartAny, 0);
    drain();
    expect_pool(frees + 2, retires + 1, 1'b0, "return after the put-back");
  endtask

  // a frame that never fits is dropped from its first segment to its end in the next one
  task automatic test_pool_too_long();
    frame_c f;
    int frees;
    int retires;
    int drops;
    frees = count_seg_free;
    retires = count_retire;
    drops = count_too_long;
    f = plan_be_words(cycle + 2, 40, 1'b1);
    expect_frame(f, StartAny, 0);
    fill_pool(PoolWords - 2);
    drain();

    be_never_fits = 1'b1;
    f = plan_be_words(cycle + 2, 300, 1'b1);
    f.outputs = 1'b0;
    drain();
    be_never_fits = 1'b0;
    if (count_too_long != drops + 1) $fatal(1, "spanning frame not dropped");
    expect_pool(frees + 1, retires, 1'b1, "drop across a segment end");

    f = plan_be_words(cycle + 2, 80, 1'b1);
    expect_frame(f, StartAny, 0);
    fill_pool(PoolWords - 30);
    f = plan_be_words(cycle + 2, 90, 1'b0);
    expect_frame(f, StartAny, 0);
    drain();
    expect_pool(frees + 2, retires + 1, 1'b0, "return after the drop");
  endtask

  // a segment that ends with a frame stays held until the next frame sets its link
  task automatic test_held_segment();
    frame_c f;
    int frees;
    int retires;
    frees   = count_seg_free;
    retires = count_retire;
    for (int i = 0; i < 2; i++) begin
      if (!model_in_pool) begin
        f = plan_be_words(cycle + 2, 64, 1'b1);
        expect_frame(f, StartAny, 0);
      end
      fill_pool(PoolWords);
      drain();
      wait_cycles(200);
      expect_pool(frees + i, retires, 1'b1, "segment ending with a frame");
      if (be_release != be_rsv_ptr) $fatal(1, "release not at the segment end");
      f = plan_be_words(cycle + 2, 90, (i == 0));
      expect_frame(f, StartAny, 0);
      drain();
    end
    expect_pool(frees + 2, retires + 1, 1'b0, "held segments");
  endtask

  // idle queue in the pool, returned by the reserve, in a segment and at a segment end
  task automatic test_idle_return();
    frame_c f;
    int frees;
    int retires;
    int returns;
    frees   = count_seg_free;
    retires = count_retire;
    returns = count_idle_return;
    for (int i = 0; i < 2; i++) begin
      f = plan_be_words(cycle + 2, 150, 1'b1);
      expect_frame(f, StartAny, 0);
      if (i == 1) fill_pool(PoolWords);
      drain();
      idle_return_on = 1'b1;
      wait_cycles(10);
      idle_return_on = 1'b0;
      wait_cycles(20);
      if (count_idle_return != returns + i + 1) $fatal(1, "no idle return");
      f = plan_be_words(cycle + 2, 100, 1'b0);
      expect_frame(f, StartAny, 0);
      drain();
    end
    expect_pool(frees, retires, 1'b0, "idle return");
  endtask

  function automatic bit seg_free_exists();
    foreach (seg_held[s]) if (!seg_held[s]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit fixed_room(int words);
    int used;
    used = (model_fixed - fixed_at[int'(be_release)]) & (2 * SegWords - 1);
    return used + words <= SegWords;
  endfunction

  // a placement the rules allow for w words, 0 fixed, 1 pool, -1 none yet
  function automatic int choose_place(int w, bit want_pool);
    bit pool_ok;
    int fixed_words;
    if (model_in_pool && model_offset + w <= PoolWords) return 0;
    pool_ok = seg_free_exists() && (model_in_pool || records.size() < 2);
    fixed_words = model_in_pool ? w - (PoolWords - model_offset) : w;
    if (want_pool && pool_ok) return 1;
    if (fixed_room(fixed_words)) return 0;
    return pool_ok ? 1 : -1;
  endfunction

  // random lengths and placements, random gate answers and mac pace, drops and idle returns
  task automatic test_pool_random();
    int drops;
    int returns;
    int sent;
    int start;
    drops = count_too_long;
    returns = count_idle_return;
    sent = 0;
    fits_random = 1'b1;
    too_long_from = 1400;
    start = cycle;
    for (int i = 0; i < RandomFrames; i++) begin
      frame_c f;
      int w;
      int place;
      w = 2 + int'($urandom_range(MaxFrameWords - 2));
      if (model_in_pool && PoolWords - model_offset >= 2 &&
          PoolWords - model_offset <= MaxFrameWords && $urandom_range(
              3
          ) == 0) begin
        w = PoolWords - model_offset;
      end
      place = choose_place(w, $urandom_range(2) == 0);
      while (place < 0 || vmask(
          next_base[0] - int'(be_release)
      ) > 3 * SegWords) begin
        wait_cycles(50);
        place = choose_place(w, $urandom_range(2) == 0);
      end
      f = plan_be_words(cycle + 2, w, place == 1);
      if (f.len > too_long_from) begin
        f.outputs = 1'b0;
      end else begin
        expect_frame(f, StartAny, 0);
        sent++;
      end
      mac_fast = ($urandom_range(1) == 0);
      wait_cycles(int'($urandom_range(3 * w)));
      if (i % 25 == 24) begin
        drain();
        idle_return_on = 1'b1;
        wait_cycles(10);
        idle_return_on = 1'b0;
      end
    end
    drain();
    if (model_in_pool) begin
      idle_return_on = 1'b1;
      wait_cycles(10);
      idle_return_on = 1'b0;
    end
    fits_random = 1'b0;
    mac_fast = 1'b0;
    too_long_from = 0;
    $display("random pool traffic: %0d frames sent, %0d dropped, %0d idle returns in %0d cycles",
             sent, count_too_long - drops, count_idle_return - returns, cycle - start);
    if (count_too_long - drops + sent != RandomFrames) $fatal(1, "random pool traffic lost frames");
  endtask

  task automatic set_ring(ring_size_e size);
    drain();
    ring_size = size;
    wait_cycles(4);
  endtask

  // unicast frames and references in one queue leave in reservation order, with ring frames
  // written before and long after their references
  task automatic test_ring_order();
    frame_c f;
    int clears;
    clears = count_ring_clear;
    for (int i = 0; i < 6; i++) begin
      f = plan_be(cycle + 2, 64 + 40 * i);
      expect_frame(f, StartAny, 0);
      f = plan_ring(cycle + 3, 64 + 97 * i, 5 + 60 * i, 1'b0);
      expect_frame(f, StartAny, 0);
      wait_cycles(i * 30);
    end
    f = plan_ring(cycle + 2, 300, 50, 1'b0);
    expect_frame(f, StartAny, 0);
    f = plan_ring(cycle + 3, 70, 2, 1'b0);
    expect_frame(f, StartAny, 0);
    f = plan_be(cycle + 4, 100);
    expect_frame(f, StartAny, 0);
    drain();
    if (count_ring_clear != clears + 8)
      $fatal(1, "ring order: %0d clears", count_ring_clear - clears);
  endtask

  // a ring frame waiting at a closed best-effort gate is put back for a scheduled frame and read
  // again from its header, and clears its bit only once it is sent
  task automatic test_ring_put_back();
    frame_c f;
    frame_c sched;
    be_open_from = cycle + 100000;
    f = plan_ring(cycle + 2, 400, 10, 1'b0);
    wait_cycles(150);
    if (ring_cur != f || ring_pass.size() == 0)
      $fatal(1, "ring frame not read before the put-back");
    sched = plan_sched(cycle + 3, 100, 1522, 10, 0, 1'b0, 0, 0);
    expect_frame(sched, StartAny, 0);
    expect_frame(f, StartAny, 0);
    wait_cycles(300);
    if (ring_list.size() == 0) $fatal(1, "put-back ring frame cleared before it was sent");
    be_open_from = cycle + 10;
    drain();
    be_open_from = 0;
    if (f.ring_header_reads != 2 || f.ref_reads != 2) begin
      $fatal(1, "put-back ring frame: %0d header and %0d reference reads", f.ring_header_reads,
             f.ref_reads);
    end
  endtask

  // a ring frame that can never fit is dropped and clears its bit with the too_long count
  task automatic test_ring_too_long();
    frame_c f;
    int drops;
    int clears;
    drops = count_too_long;
    clears = count_ring_clear;
    be_never_fits = 1'b1;
    f = plan_ring(cycle + 2, 500, 30, 1'b0);
    f.outputs = 1'b0;
    drain();
    be_never_fits = 1'b0;
    if (count_too_long != drops + 1 || count_ring_clear != clears + 1) begin
      $fatal(1, "ring too_long: %0d drops, %0d clears", count_too_long - drops,
             count_ring_clear - clears);
    end
    f = plan_ring(cycle + 2, 90, 10, 1'b0);
    expect_frame(f, StartAny, 0);
    drain();
  endtask

  // a minimum frame is read whole while its gate is closed and cleared only after its start
  task automatic test_ring_gate_wait();
    frame_c f;
    be_open_from = cycle + 400;
    f = plan_ring(cycle + 2, 64, 5, 1'b0);
    expect_frame(f, StartAny, 0);
    drain();
    be_open_from = 0;
    if (f.last_read < 0 || f.last_read >= f.first_beat) begin
      $fatal(1, "minimum ring frame not read whole before its start");
    end
  endtask

  // references in a pool segment, as its last word, and as the return to the fixed segment
  task automatic test_ring_pool();
    frame_c f;
    int frees;
    int retires;
    frees = count_seg_free;
    retires = count_retire;
    f = plan_be_words(cycle + 2, 100, 1'b1);
    expect_frame(f, StartAny, 0);
    f = plan_ring(cycle + 3, 200, 40, 1'b1);
    expect_frame(f, StartAny, 0);
    fill_pool(PoolWords - 1);
    f = plan_ring(cycle + 2, 64, 20, 1'b1);
    expect_frame(f, StartAny, 0);
    f = plan_be_words(cycle + 3, 50, 1'b0);
    expect_frame(f, StartAny, 0);
    drain();
    expect_pool(frees + 1, retires + 1, 1'b0, "reference as the last segment word");

    f = plan_be_words(cycle + 2, 100, 1'b1);
    expect_frame(f, StartAny, 0);
    fill_pool(PoolWords);
    f = plan_ring(cycle + 2, 150, 30, 1'b0);
    expect_frame(f, StartAny, 0);
    drain();
    expect_pool(frees + 2, retires + 2, 1'b0, "reference at the return point");
  endtask

  // random unicast and ring frames, ring frames written at ingress pace
  task automatic test_ring_random(int frames);
    int underruns;
    int ring_sent;
    underruns = count_underrun;
    ring_sent = 0;
    for (int i = 0; i < frames; i++) begin
      frame_c f;
      int len;
      len = ($urandom_range(3) == 0) ? 64 : 64 + int'($urandom_range(MaxFrameBytes - 64));
      while (ring_used() + len / 4 + 2 > int'(ring_words(
          ring_size
      )) || vmask(
          next_base[0] - int'(be_release)
      ) > 600) begin
        wait_cycles(20);
      end
      if ($urandom_range(2) != 0) begin
        f = plan_ring(cycle + 2, len, 1 + len / 2 + int'($urandom_range(30)), 1'b0);
        ring_sent++;
      end else begin
        f = plan_be(cycle + 2, len);
      end
      expect_frame(f, StartAny, 0);
      mac_fast = ($urandom_range(3) == 0);
      wait_cycles(int'($urandom_range(len / 2)));
    end
    drain();
    mac_fast = 1'b0;
    if (count_underrun != underruns) begin
      $fatal(1, "random ring traffic: %0d underruns", count_underrun - underruns);
    end
    $display("random ring traffic, %0d ring banks: %0d of %0d frames through the ring", ring_r(),
             ring_sent, frames);
  endtask

  // ring frames only, each written at line rate from its reservation on and the next one
  // reserved after an interframe gap, to a line-rate mac; a frame written well before the previous
  // one ends must follow it within the 20 bytes (10.24 cycles) of preamble and gap on the wire
  task automatic test_ring_stream(int frames);
    localparam int WireGap = 10;
    localparam int EarlyCycles = 100;
    int underruns;
    int s;
    int gaps;
    int gap_sum;
    int gap_max;
    frame_c stream[$];
    frame_c f;
    underruns = count_underrun;
    s = cycle + 2;
    for (int i = 0; i < frames; i++) begin
      int len;
      int words;
      len   = (i % 4 == 0) ? 64 : 64 + int'($urandom_range(MaxFrameBytes - 64));
      words = (len + 3) / 4;
      while (cycle + 2 < s || ring_used() + words + 1 > int'(ring_words(
          ring_size
      ))) begin
        wait_cycles(1);
      end
      f = plan_ring(cycle + 2, len, (words * 256 + 124) / 125, 1'b0);
      expect_frame(f, StartAny, 0);
      stream.push_back(f);
      s = f.ring_done + 10;
    end
    drain();
    if (count_underrun != underruns) begin
      $fatal(1, "ring stream: %0d underruns", count_underrun - underruns);
    end
    gaps = 0;
    gap_sum = 0;
    gap_max = 0;
    for (int i = 1; i < stream.size(); i++) begin
      int gap;
      if (stream[i].ring_done + EarlyCycles <= stream[i-1].last_beat) begin
        gap = stream[i].first_valid - stream[i-1].last_beat;
        gaps++;
        gap_sum += gap;
        if (gap > gap_max) gap_max = gap;
      end
    end
    $display(
        "ring stream, %0d ring banks: %0d frames, %0d of them written before the previous one ended, %0d cycles from its last beat to their first beat on average, %0d at most",
        ring_r(), frames, gaps, (gaps == 0) ? 0 : gap_sum / gaps, gap_max);
    if (gaps < frames / 4) $fatal(1, "ring stream: too few frames queued behind another");
    if (gap_max > WireGap) $fatal(1, "ring stream: a written frame waited %0d cycles", gap_max);
  endtask

  // The reader misses offers before a start. Frames are completed around the slot of their header
  // on an idle egress, then a frame's reads stall behind a held MAC and resume at every phase of
  // the rotation, so it is decided from fewer words than cover a rotation.
  task automatic test_ring_missed_offer();
    frame_c f;
    frame_c first;
    int exact;
    int short_reads;
    exact = count_ring_exact;
    for (int i = 0; i < int'(NumPorts); i++) begin
      f = plan_ring(cycle + 2, 64 + 4 * i, 2 + i, 1'b0);
      expect_frame(f, StartAny, 0);
      drain();
    end

    short_reads = 0;
    for (int i = 0; i < int'(NumPorts); i++) begin
      first = plan_ring(cycle + 2, 160, 4, 1'b0);
      expect_frame(first, StartAny, 0);
      f = plan_ring(cycle + 3, 256, 5, 1'b0);
      expect_frame(f, StartAny, 0);
      while (!(in_frame && expected[0] == first && beat_index >= 31)) wait_cycles(1);
      mac_hold = 1'b1;
      wait_cycles(40 + i);
      if (ring_cur == f && ring_pass.size() >= int'(RingLeadWords) &&
          ring_pass.size() < int'(RingBufWords - RingLeadWords)) begin
        short_reads++;
      end
      mac_hold = 1'b0;
      mac_fast = 1'b1;
      while (expected.size() != 0 && expected[0] == first) wait_cycles(1);
      mac_fast = 1'b0;
      drain();
    end
    $display("missed offers, %0d ring banks: %0d of %0d held frames stalled between %0d and %0d words",
             ring_r(), short_reads, NumPorts, RingLeadWords, RingBufWords - RingLeadWords - 1);
    if (short_reads == 0) $fatal(1, "missed offers: no read stalled between lead and rotation");
    if (count_ring_exact != exact + 3 * int'(NumPorts)) begin
      $fatal(1, "missed offers: %0d starts checked", count_ring_exact - exact);
    end
  endtask

  initial begin
    watch_bank = -1;
    watch2_bank = -1;
    ring_hdr_at = -1;
    be_open_from = 0;
    last_tx_start = -100;
    next_base[0] = 0;
    next_base[1] = 0;
    rsv_end_q[0] = 0;
    rsv_end_q[1] = 0;
    fixed_at[0] = 0;
    be_detour = '0;
    link = '0;
    be_idle_return = 1'b0;
    ring_size = RingOff;
    ring_frontier = '0;
    repeat (5) @(posedge clk_i);
    #2;
    rst_ni = 1'b1;
    reset_cycle = cycle;
    wait_cycles(5);

    test_best_effort();
    test_cut_through_phases();
    test_slow_writer();
    test_errored();
    test_underrun();
    test_reread();
    test_busy();
    test_gate_closed();
    test_too_long();
    test_be_opening();
    test_put_back();
    test_fast_mac();
    test_slow_underrun();
    test_stall();
    test_slow_patterned_mac();
    test_two_cycle_hold();
    test_hold_ahead();
    test_hold_ahead_random(40);
    test_query();
    test_reopen_race();
    test_pool_follow();
    test_two_detours();
    test_pool_put_back();
    test_pool_too_long();
    test_held_segment();
    test_idle_return();
    test_pool_random();

    for (int r = 0; r < 2; r++) begin
      set_ring((r == 0) ? RingFull : RingHalf);
      test_ring_order();
      test_ring_put_back();
      test_ring_too_long();
      test_ring_gate_wait();
      test_ring_missed_offer();
      test_ring_pool();
      test_ring_random(120);
      test_ring_stream(150);
      test_ring_stall();
      test_ring_start_stall();
      test_ring_random_mac(60);
    end
    if (count_ring_clear != count_ring_frames || ring_list.size() != 0) begin
      $fatal(1, "%0d ring frames, %0d cleared", count_ring_frames, count_ring_clear);
    end
    $display("ring: %0d frames, %0d of them followed without a reference read, %0d ring reads",
             count_ring_frames, count_ring_chained, count_ring_reads);
    $display("ring: %0d starts in the first cycle the rotation allows, %0d reads checked in their slot",
             count_ring_exact, count_ring_slots);
    if (count_ring_exact != count_ring_frames - count_ring_dropped || count_ring_slots == 0) begin
      $fatal(1, "ring: %0d of %0d starts and %0d slots checked", count_ring_exact,
             count_ring_frames, count_ring_slots);
    end

    if (count_underrun != model_underrun) begin
      $fatal(1, "underrun counted %0d, port-terms model %0d", count_underrun, model_underrun);
    end
    if (count_frame_out != count_tx_start)
      $fatal(1, "frame_out %0d, tx_start %0d", count_frame_out, count_tx_start);
    if (be_release != be_rsv_ptr || sched_release != sched_rsv_ptr) begin
      $fatal(1, "release %0d/%0d behind rsv_ptr %0d/%0d at the end", be_release, sched_release,
             be_rsv_ptr, sched_rsv_ptr);
    end
    if (held.size() != 0 || records.size() != 0) begin
      $fatal(1, "%0d segments and %0d records held at the end", held.size(), records.size());
    end
    $display("pool: %0d segments released, %0d records retired, %0d idle returns, %0d records",
             count_seg_free, count_retire, count_idle_return, max_records);
    $display("%0d cycles", cycle);
    $display("frames out %0d, underrun %0d, ct_skipped %0d, ct_errored %0d, too_long %0d",
             count_frame_out, count_underrun, count_ct_skipped, count_ct_errored, count_too_long);
    $display("PASS");
    $finish;
  end

endmodule
