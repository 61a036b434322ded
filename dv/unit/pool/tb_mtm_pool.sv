module tb_mtm_pool;
  import mtm_pkg::*;

  localparam int unsigned Seed = 32'h5eed_0007;
  localparam int Cycles = 200000;
  localparam int N = NumPorts;
  localparam int S = NumPoolSegs;

  logic                 clk;
  logic                 rst_n;
  logic                 free_valid;
  seg_t                 free_seg;
  logic                 grant;
  port_t                grant_port;
  logic                 link_set;
  seg_t                 link_seg;
  link_t                link_value;
  be_read_evt_t [N-1:0] read_evt;
  logic         [N-1:0] idle_free;
  seg_t         [N-1:0] idle_seg;
  link_t        [S-1:0] link;
  seg_count_t   [N-1:0] held;
  pool_status_t         status;

  ring_size_req_t       size_req;
  ring_size_rsp_t       size_rsp;
  logic                 hold;
  logic                 busy;
  ring_size_e           ring_size;
  ring_vpos_t           ring_rsv;
  ring_vpos_t           ring_room;
  logic                 desc_free;
  desc_t                desc_next;
  ring_alloc_t          ring_alloc;
  portmap_t             ref_return;
  seg_t         [N-1:0] ref_return_seg;
  desc_clear_t  [N-1:0] desc_clear;
  ring_status_t         ring_status;

  mtm_pool dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .free_valid_o(free_valid),
      .free_seg_o  (free_seg),
      .grant_i     (grant),
      .grant_port_i(grant_port),
      .link_set_i  (link_set),
      .link_seg_i  (link_seg),
      .link_i      (link_value),
      .read_evt_i  (read_evt),
      .idle_free_i (idle_free),
      .idle_seg_i  (idle_seg),
      .link_o      (link),
      .held_o      (held),
      .status_o    (status),
      .ring_size_req_i (size_req),
      .ring_size_rsp_o (size_rsp),
      .rsv_hold_o      (hold),
      .rsv_busy_i      (busy),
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reference model
  int     owner_m         [S];
  link_t  link_m          [S];
  int     held_m          [N];

  longint cycle;
  int     n_grant;
  int     n_link_next;
  int     n_link_return;
  int     n_seg_free;
  int     n_idle_free;
  int     n_multi_release;
  int     n_full;

  // ring model, from the Multicast ring and Ring size sections of the specification
  localparam int D = NumDescs;
  localparam int VposRange = 1 << RingVposW;
  ring_size_e size_m;
  int         rsv_m;
  int         release_m;
  int         alloc_m;
  int         oldest_m;
  int         live_m;
  int         desc_words_m [D];
  portmap_t   desc_bits_m  [D];
  bit         take_m;
  bit         check_m;
  int         ack_pct;
  int         alloc_pct;
  int         clear_pct;
  int         size_pct;
  int         max_words;

  int n_alloc;
  int n_clear;
  int n_free;
  int n_ref_return;
  int n_size_ok;
  int n_size_refused;
  int n_size_change;
  int n_ring_full;
  int n_desc_full;
  int n_claim_grant;
  int n_lent;
  int n_lent_refused;
  int n_lent_resize;
  bit lend_stop_m;
  int n_last_bit;

  function automatic int banks_of(ring_size_e size);
    case (size)
      RingHalf: return N / 2;
      RingFull: return N;
      default:  return 0;
    endcase
  endfunction

  function automatic bit claims(ring_size_e size, int seg);
    return seg >= S - banks_of(size) / PoolSegBanks;
  endfunction

  function automatic int occupancy_m();
    return (rsv_m - release_m + VposRange) % VposRange;
  endfunction

  // a claimed segment held by a queue, lent while the ring was empty
  function automatic bit lent_m();
    for (int s = 0; s < S; s++) if (claims(size_m, s) && owner_m[s] >= 0) return 1;
    return 0;
  endfunction

  function automatic int room_m();
    if (lent_m()) return 0;
    return banks_of(size_m) * BankWords - occupancy_m();
  endfunction

  // a segment in the ring in force does not refuse a size, even while it is lent
  function automatic bit change_m();
    if (live_m != 0) return 0;
    for (int s = 0; s < S; s++)
    if (claims(RingFull, s) && !claims(size_m, s) && owner_m[s] >= 0) return 0;
    return 1;
  endfunction

  function automatic bit size_taken(ring_size_e size);
    if (size == size_m) return 1;
    if (live_m != 0) return 0;
    for (int s = 0; s < S; s++) if (claims(size, s) && !claims(size_m, s) && owner_m[s] >= 0) return 0;
    return 1;
  endfunction

  function automatic void fail(string what);
    $fatal(1, "cycle %0d: %s", cycle, what);
  endfunction

  function automatic int lowest_free();
    for (int s = 0; s < S; s++)
    if (owner_m[s] < 0 && !(claims(size_m, s) && (live_m != 0 || lend_stop_m))) return s;
    return -1;
  endfunction

  // a random owned segment of the port, with or without its link set, -1 if none
  function automatic int pick_owned(int p, bit linked, logic [S-1:0] taken);
    int found = -1;
    int seen = 0;
    for (int s = 0; s < S; s++) begin
      if (owner_m[s] == p && link_m[s].set == linked && !taken[s]) begin
        seen++;
        if ($urandom_range(seen - 1) == 0) found = s;
      end
    end
    return found;
  endfunction

  task automatic check_outputs(int lowest);
    int in_use = 0;
    if (free_valid !== (lowest >= 0)) fail("free_valid");
    if (lowest >= 0 && free_seg !== seg_t'(lowest))
      fail($sformatf("free_seg %0d, model %0d", free_seg, lowest));
    for (int s = 0; s < S; s++) begin
      if (link[s] !== link_m[s]) fail($sformatf("link[%0d] %h, model %h", s, link[s], link_m[s]));
    end
    for (int p = 0; p < N; p++) begin
      if (held[p] !== seg_count_t'(held_m[p]))
        fail($sformatf("held[%0d] %0d, model %0d", p, held[p], held_m[p]));
    end
    for (int s = 0; s < S; s++) if (owner_m[s] >= 0) in_use++;
    if (status.in_use !== seg_count_t'(in_use)) fail("in_use");
    if (lowest < 0) n_full++;

    if (ring_size !== size_m) fail($sformatf("ring_size %0d, model %0d", ring_size, size_m));
    if (ring_rsv !== ring_vpos_t'(rsv_m)) fail("ring_rsv");
    if (ring_room !== ring_vpos_t'(room_m()))
      fail($sformatf("ring_room %0d, model %0d", ring_room, room_m()));
    if (desc_free !== (live_m < D)) fail("desc_free");
    if (desc_next !== desc_t'(alloc_m)) fail("desc_next");
    if (ring_status.size !== size_m || ring_status.empty !== (live_m == 0) ||
        ring_status.change !== change_m() || ring_status.words !== ring_vpos_t'(occupancy_m()) ||
        ring_status.descs !== desc_count_t'(live_m) || ring_status.lent !== lent_m())
      fail($sformatf("ring_status %p, model live %0d words %0d change %0d", ring_status, live_m,
                     occupancy_m(), change_m()));
  endtask

  // a live descriptor that still holds bit p, oldest first with some probability, -1 if none
  function automatic int pick_desc(int p);
    int found = -1;
    int seen = 0;
    for (int k = 0; k < live_m; k++) begin
      int d = (oldest_m + k) % D;
      if (desc_bits_m[d][p]) begin
        if (found < 0 && $urandom_range(3) == 0) return d;
        seen++;
        if ($urandom_range(seen - 1) == 0) found = d;
      end
    end
    return found;
  endfunction

  task automatic run_cycle(int grant_pct, int release_pct);
    logic [S-1:0] taken = '0;
    int lowest = lowest_free();
    int port = $urandom_range(N - 1);
    int released = 0;
    bit decide;
    bit ring_decision;
    bit size_decide;
    bit size_ok;
    bit free_now;
    bit ack;
    bit lent_now;

    // a new size request now and then, held until its response
    if (!size_req.valid && $urandom_range(999) < size_pct) begin
      size_req.valid = 1'b1;
      size_req.size  = ring_size_e'($urandom_range(2));
    end
    #1;

    check_outputs(lowest);

    // reservation pipeline: a decision only for a request in its last stage
    busy = take_m || check_m;
    decide = check_m;
    ack = !size_req.valid && $urandom_range(99) < ack_pct;
    if (hold !== size_req.valid) fail("hold");

    // size change decided in a cycle with an empty pipeline
    size_decide = size_req.valid && !busy;
    size_ok = size_taken(size_req.size);

    // one decision: unicast grant and link, or a multicast allocation with reference returns
    grant = 1'b0;
    grant_port = port_t'(port);
    link_set = 1'b0;
    link_seg = '0;
    link_value = '0;
    ring_alloc = '0;
    ref_return = '0;
    ref_return_seg = '0;
    ring_decision = decide && $urandom_range(99) < alloc_pct;
    lent_now = lent_m();
    if (ring_decision) begin
      int words = $urandom_range(1, max_words);
      if (room_m() < words) n_ring_full++;
      if (lent_now) n_lent_refused++;
      if (live_m == D) n_desc_full++;
      if (size_m != RingOff && live_m < D && words <= room_m()) begin
        ring_alloc.valid = 1'b1;
        ring_alloc.words = rsv_t'(words);
        ring_alloc.dests = portmap_t'($urandom);
        if (ring_alloc.dests == '0) ring_alloc.dests[port] = 1'b1;
      end else if (size_m != RingOff) begin
        ring_alloc.refused = 1'b1;
      end
      for (int p = 0; p < N; p++) begin
        if ($urandom_range(99) < 10) begin
          int from = pick_owned(p, 0, taken);
          if (from >= 0) begin
            ref_return[p] = 1'b1;
            ref_return_seg[p] = seg_t'(from);
            taken[from] = 1'b1;
          end
        end
      end
    end else if (decide && $urandom_range(99) < grant_pct) begin
      int from = pick_owned(port, 0, taken);
      bit with_link = from >= 0 && $urandom_range(1) == 0;
      bit to_fixed = from >= 0 && $urandom_range(2) == 0;
      if (to_fixed) begin
        link_set = 1'b1;
        link_seg = seg_t'(from);
        link_value = '{set: 1'b1, ret: 1'b1, next: '0};
        taken[from] = 1'b1;
      end else if (lowest >= 0) begin
        grant = 1'b1;
        if (with_link) begin
          link_set = 1'b1;
          link_seg = seg_t'(from);
          link_value = '{set: 1'b1, ret: 1'b0, next: seg_t'(lowest)};
          taken[from] = 1'b1;
        end
      end
    end

    // releases from any number of egress ports
    read_evt  = '0;
    idle_free = '0;
    idle_seg  = '0;
    for (int p = 0; p < N; p++) begin
      if ($urandom_range(99) < release_pct) begin
        int seg = pick_owned(p, 1, taken);
        if (seg >= 0) begin
          read_evt[p].seg_free = 1'b1;
          read_evt[p].seg = seg_t'(seg);
          read_evt[p].retire = link_m[seg].ret;
          taken[seg] = 1'b1;
        end
      end
      if ($urandom_range(99) < release_pct / 4) begin
        int seg = pick_owned(p, 0, taken);
        if (seg >= 0) begin
          idle_free[p] = 1'b1;
          idle_seg[p]  = seg_t'(seg);
          taken[seg]   = 1'b1;
        end
      end
      read_evt[p].fixed_release = fix_count_t'($urandom);
    end

    // descriptor bits cleared by the egress ports
    desc_clear = '0;
    for (int p = 0; p < N; p++) begin
      if ($urandom_range(99) < clear_pct) begin
        int d = pick_desc(p);
        if (d >= 0) begin
          desc_clear[p].valid = 1'b1;
          desc_clear[p].desc  = desc_t'(d);
        end
      end
    end

    #1;
    if (size_rsp.done !== size_decide) fail("size response timing");
    if (size_decide && size_rsp.error !== !size_ok)
      fail($sformatf("size %0d from %0d: error %0d, model %0d", size_req.size, size_m,
                     size_rsp.error, !size_ok));

    @(posedge clk);
    #1;
    cycle++;

    // model update, in the order of the specification: the oldest frame is freed from the
    // bitmaps before this cycle's clears and allocation
    free_now = live_m > 0 && desc_bits_m[oldest_m] == '0;
    if (live_m > 0 && desc_bits_m[oldest_m] == portmap_t'(1 << (N - 1))) n_last_bit++;
    if (free_now) begin
      release_m = (release_m + desc_words_m[oldest_m]) % VposRange;
      oldest_m = (oldest_m + 1) % D;
      live_m--;
      n_free++;
    end
    for (int p = 0; p < N; p++) begin
      if (desc_clear[p].valid) begin
        desc_bits_m[desc_clear[p].desc][p] = 1'b0;
        n_clear++;
      end
    end
    if (ring_alloc.valid) begin
      desc_words_m[alloc_m] = ring_alloc.words;
      desc_bits_m[alloc_m] = ring_alloc.dests;
      alloc_m = (alloc_m + 1) % D;
      rsv_m = (rsv_m + ring_alloc.words) % VposRange;
      live_m++;
      n_alloc++;
    end
    if (ring_alloc.refused && lent_now) lend_stop_m = 1;
    if (ring_alloc.valid) lend_stop_m = 0;
    if (size_decide) begin
      if (size_ok) begin
        if (size_req.size != size_m) n_size_change++;
        if (size_req.size != size_m && lent_now) n_lent_resize++;
        size_m = size_req.size;
        n_size_ok++;
      end else begin
        n_size_refused++;
      end
      size_req = '0;
    end

    for (int p = 0; p < N; p++) begin
      if (read_evt[p].seg_free) begin
        owner_m[read_evt[p].seg] = -1;
        link_m[read_evt[p].seg]  = '0;
        held_m[p]--;
        n_seg_free++;
        released++;
      end
      if (idle_free[p]) begin
        owner_m[idle_seg[p]] = -1;
        link_m[idle_seg[p]]  = '0;
        held_m[p]--;
        n_idle_free++;
        released++;
      end
      if (ref_return[p]) begin
        link_m[ref_return_seg[p]] = '{set: 1'b1, ret: 1'b1, next: '0};
        n_ref_return++;
      end
    end
    if (released > 1) n_multi_release++;
    if (link_set) begin
      link_m[link_seg] = link_value;
      if (link_value.ret) n_link_return++;
      else n_link_next++;
    end
    if (grant) begin
      owner_m[lowest] = port;
      link_m[lowest]  = '0;
      held_m[port]++;
      n_grant++;
      if (claims(RingFull, lowest)) n_claim_grant++;
      if (claims(size_m, lowest)) n_lent++;
    end

    check_m = take_m;
    take_m  = ack;
  endtask

  task automatic phase_cycles(int count, int grant_pct, int release_pct, int ack, int alloc,
                              int clear, int size);
    ack_pct = ack;
    alloc_pct = alloc;
    clear_pct = clear;
    size_pct = size;
    max_words = (alloc > 80) ? 8 : MaxFrameWords;
    repeat (count) run_cycle(grant_pct, release_pct);
  endtask

  initial begin
    void'($urandom(Seed));
    rst_n = 1'b0;
    grant = 1'b0;
    grant_port = '0;
    link_set = 1'b0;
    link_seg = '0;
    link_value = '0;
    read_evt = '0;
    idle_free = '0;
    idle_seg = '0;
    size_req = '0;
    busy = 1'b0;
    ring_alloc = '0;
    ref_return = '0;
    ref_return_seg = '0;
    desc_clear = '0;
    cycle = 0;
    for (int s = 0; s < S; s++) begin
      owner_m[s] = -1;
      link_m[s]  = '0;
    end
    for (int p = 0; p < N; p++) held_m[p] = 0;
    size_m = RingFull;
    lend_stop_m = 0;
    rsv_m = 0;
    release_m = 0;
    alloc_m = 0;
    oldest_m = 0;
    live_m = 0;
    take_m = 0;
    check_m = 0;
    for (int d = 0; d < D; d++) desc_bits_m[d] = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // phases that fill, hold and drain the pool and the ring, and change the ring size
    for (int phase = 0; phase < Cycles / 1000; phase++) begin
      case (phase % 8)
        0: phase_cycles(1000, 100, 0, 90, 3, 60, 0);
        1: phase_cycles(1000, 100, 0, 90, 30, 5, 0);
        2: phase_cycles(1000, 20, 5, 80, 0, 60, 20);
        3: phase_cycles(1000, 50, 40, 90, 20, 40, 0);
        5: phase_cycles(1000, 0, 60, 50, 0, 60, 20);
        6: phase_cycles(1000, 30, 30, 70, 60, 2, 5);
        4: phase_cycles(1000, 30, 10, 95, 90, 1, 0);
        7: phase_cycles(1000, 10, 40, 60, 0, 50, 50);
        default: phase_cycles(1000, 50, 10, 80, 20, 15, 2);
      endcase
    end

    $display("cycles %0d grants %0d links %0d next %0d return", cycle, n_grant, n_link_next,
             n_link_return);
    $display("releases %0d read %0d idle, %0d cycles with several, %0d cycles full", n_seg_free,
             n_idle_free, n_multi_release, n_full);
    $display("ring frames %0d freed %0d bit clears %0d reference returns %0d", n_alloc, n_free,
             n_clear, n_ref_return);
    $display("size writes %0d taken (%0d changes) %0d refused, ring full %0d, descriptors full %0d",
             n_size_ok, n_size_change, n_size_refused, n_ring_full, n_desc_full);
    $display("grants of segments a full ring claims %0d, oldest frame held by port %0d alone %0d",
             n_claim_grant, N - 1, n_last_bit);
    $display("grants of segments the ring lends %0d, ring frames refused while lent %0d", n_lent,
             n_lent_refused);
    $display("size changes taken while a segment was lent %0d", n_lent_resize);
    if (!(n_grant > 10000 && n_link_next > 1000 && n_link_return > 1000 && n_idle_free > 1000 &&
          n_multi_release > 1000 && n_full > 1000))
      fail("coverage");
    if (!(n_alloc > 10000 && n_free > 10000 && n_ref_return > 1000 && n_size_change > 20 &&
          n_size_refused > 20 && n_ring_full > 100 && n_desc_full > 100 && n_claim_grant > 10 &&
          n_last_bit > 100))
      fail("ring coverage");
    if (!(n_lent > 50 && n_lent_refused > 100 && n_lent_resize > 5)) fail("lending coverage");
    $display("PASS");
    $finish;
  end

endmodule
