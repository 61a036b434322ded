`include "mtm_assert.svh"

module mtm_pool
  import mtm_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    output logic                           free_valid_o,
    output seg_t                           free_seg_o,
    input  logic                           grant_i,
    input  port_t                          grant_port_i,
    input  logic                           link_set_i,
    input  seg_t                           link_seg_i,
    input  link_t                          link_i,
    input  be_read_evt_t [   NumPorts-1:0] read_evt_i,
    input  logic         [   NumPorts-1:0] idle_free_i,
    input  seg_t         [   NumPorts-1:0] idle_seg_i,
    output link_t        [NumPoolSegs-1:0] link_o,
    output seg_count_t   [   NumPorts-1:0] held_o,
    output pool_status_t                   status_o
);

  logic       [NumPoolSegs-1:0] owned_d;
  logic       [NumPoolSegs-1:0] owned_q;
  port_t      [NumPoolSegs-1:0] owner_d;
  port_t      [NumPoolSegs-1:0] owner_q;
  link_t      [NumPoolSegs-1:0] link_d;
  link_t      [NumPoolSegs-1:0] link_q;
  seg_count_t [   NumPorts-1:0] held_d;
  seg_count_t [   NumPorts-1:0] held_q;
  seg_count_t                   in_use_d;
  seg_count_t                   in_use_q;

  logic       [NumPoolSegs-1:0] released;
  logic                         free_found;
  seg_t                         free_seg;

  // lowest free segment
  always_comb begin
    free_found = 1'b0;
    free_seg   = '0;
    for (int unsigned s = 0; s < NumPoolSegs; s++) begin
      if (!free_found && !owned_q[s]) begin
        free_found = 1'b1;
        free_seg   = seg_t'(s);
      end
    end
  end

  // segments released this cycle
  always_comb begin
    released = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (read_evt_i[p].seg_free) begin
        released[read_evt_i[p].seg] = 1'b1;
      end
      if (idle_free_i[p]) begin
        released[idle_seg_i[p]] = 1'b1;
      end
    end
  end

  // table update
  always_comb begin
    owned_d = owned_q & ~released;
    owner_d = owner_q;
    link_d  = link_q;

    for (int unsigned s = 0; s < NumPoolSegs; s++) begin
      if (released[s]) begin
        link_d[s] = '0;
      end
    end

    if (link_set_i) begin
      link_d[link_seg_i] = link_i;
    end

    if (grant_i) begin
      owned_d[free_seg] = 1'b1;
      owner_d[free_seg] = grant_port_i;
      link_d[free_seg]  = '0;
    end
  end

  // held counts
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      held_d[p] = held_q[p];
      if (grant_i && grant_port_i == port_t'(p)) begin
        held_d[p] = held_d[p] + seg_count_t'(1);
      end
      if (read_evt_i[p].seg_free) begin
        held_d[p] = held_d[p] - seg_count_t'(1);
      end
      if (idle_free_i[p]) begin
        held_d[p] = held_d[p] - seg_count_t'(1);
      end
    end

    in_use_d = in_use_q + seg_count_t'(grant_i);
    for (int unsigned s = 0; s < NumPoolSegs; s++) begin
      in_use_d = in_use_d - seg_count_t'(released[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q  <= '0;
      owner_q  <= '0;
      link_q   <= '0;
      held_q   <= '0;
      in_use_q <= '0;
    end else begin
      owned_q  <= owned_d;
      owner_q  <= owner_d;
      link_q   <= link_d;
      held_q   <= held_d;
      in_use_q <= in_use_d;
    end
  end

  assign free_valid_o = free_found;
  assign free_seg_o = free_seg;
  assign link_o = link_q;
  assign held_o = held_q;
  assign status_o.in_use = in_use_q;

  // assertions
  `MTM_ASSERT_KNOWN(FreeKnown, {free_valid_o, free_seg_o})
  `MTM_ASSERT_KNOWN(GrantKnown, grant_i)
  `MTM_ASSERT(GrantFree, grant_i |-> free_valid_o && !owned_q[free_seg_o])
  `MTM_ASSERT(GrantNotReleased, grant_i |-> !released[free_seg_o])
  `MTM_ASSERT(LinkOwned, link_set_i |-> owned_q[link_seg_i] && owner_q[link_seg_i] == grant_port_i)
  `MTM_ASSERT(LinkOnce, link_set_i |-> !link_q[link_seg_i].set && link_i.set)
  `MTM_ASSERT(LinkNotReleased, link_set_i |-> !released[link_seg_i])
  `MTM_ASSERT(ReturnNotGranted, link_set_i && !link_i.ret |-> grant_i && link_i.next == free_seg_o)
  `MTM_ASSERT(InUseMatches, status_o.in_use == seg_count_t'($countones(owned_q)))

  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_port
    `MTM_ASSERT(ReadFreeOwned,
                read_evt_i[p].seg_free |->
                owned_q[read_evt_i[p].seg] && owner_q[read_evt_i[p].seg] == port_t'(p))
    `MTM_ASSERT(ReadFreeLinked, read_evt_i[p].seg_free |-> link_q[read_evt_i[p].seg].set)
    `MTM_ASSERT(RetireOnReturn,
                read_evt_i[p].retire |-> read_evt_i[p].seg_free && link_q[read_evt_i[p].seg].ret)
    `MTM_ASSERT(IdleFreeOwned,
                idle_free_i[p] |-> owned_q[idle_seg_i[p]] && owner_q[idle_seg_i[p]] == port_t'(p))
    `MTM_ASSERT(IdleFreeOpen, idle_free_i[p] |-> !link_q[idle_seg_i[p]].set)
    `MTM_ASSERT(HeldNeverNegative,
                held_q[p] >= seg_count_t'(read_evt_i[p].seg_free) + seg_count_t'(idle_free_i[p]))
    for (genvar o = 0; o < p; o++) begin : gen_check_pair
      `MTM_ASSERT(OneReleasePerSeg,
                  !(read_evt_i[p].seg_free && read_evt_i[o].seg_free &&
                    read_evt_i[p].seg == read_evt_i[o].seg) &&
                  !(idle_free_i[p] && idle_free_i[o] && idle_seg_i[p] == idle_seg_i[o]))
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_held
    seg_count_t count;
    always_comb begin
      count = '0;
      for (int unsigned s = 0; s < NumPoolSegs; s++) begin
        count = count + seg_count_t'(owned_q[s] && owner_q[s] == port_t'(p));
      end
    end
    `MTM_ASSERT(HeldMatchesTable, held_q[p] == count)
  end
`endif

endmodule
