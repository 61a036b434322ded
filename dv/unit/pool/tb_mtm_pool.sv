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
      .status_o    (status)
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

  function automatic void fail(string what);
    $fatal(1, "cycle %0d: %s", cycle, what);
  endfunction

  function automatic int lowest_free();
    for (int s = 0; s < S; s++) if (owner_m[s] < 0) return s;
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

  task automatic run_cycle(int grant_pct, int release_pct);
    logic [S-1:0] taken = '0;
    int lowest = lowest_free();
    int port = $urandom_range(N - 1);
    int released = 0;

    // outputs from the state before this cycle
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
    begin
      int in_use = 0;
      for (int s = 0; s < S; s++) if (owner_m[s] >= 0) in_use++;
      if (status.in_use !== seg_count_t'(in_use)) fail("in_use");
      if (in_use == S) n_full++;
    end

    // one decision: a grant, a link, or a grant with the link that leads to it
    grant = 1'b0;
    grant_port = port_t'(port);
    link_set = 1'b0;
    link_seg = '0;
    link_value = '0;
    if ($urandom_range(99) < grant_pct) begin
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

    @(posedge clk);
    #1;
    cycle++;

    // model update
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
    end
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
    cycle = 0;
    for (int s = 0; s < S; s++) begin
      owner_m[s] = -1;
      link_m[s]  = '0;
    end
    for (int p = 0; p < N; p++) held_m[p] = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // phases that fill, hold and drain the pool
    for (int phase = 0; phase < Cycles / 1000; phase++) begin
      case (phase % 4)
        1: repeat (1000) run_cycle(100, 0);
        3: repeat (1000) run_cycle(50, 40);
        default: repeat (1000) run_cycle(50, 10);
      endcase
    end

    $display("cycles %0d grants %0d links %0d next %0d return", cycle, n_grant, n_link_next,
             n_link_return);
    $display("releases %0d read %0d idle, %0d cycles with several, %0d cycles full", n_seg_free,
             n_idle_free, n_multi_release, n_full);
    if (!(n_grant > 10000 && n_link_next > 1000 && n_link_return > 1000 && n_idle_free > 1000 &&
          n_multi_release > 1000 && n_full > 1000))
      fail("coverage");
    $display("PASS");
    $finish;
  end

endmodule
