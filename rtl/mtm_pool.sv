`include "mtm_assert.svh"

module mtm_pool
  import mtm_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    output logic                             free_valid_o,
    output seg_t                             free_seg_o,
    input  logic                             grant_i,
    input  port_t                            grant_port_i,
    input  logic                             link_set_i,
    input  seg_t                             link_seg_i,
    input  link_t                            link_i,
    input  be_read_evt_t   [   NumPorts-1:0] read_evt_i,
    input  logic           [   NumPorts-1:0] idle_free_i,
    input  seg_t           [   NumPorts-1:0] idle_seg_i,
    output link_t          [NumPoolSegs-1:0] link_o,
    output seg_count_t     [   NumPorts-1:0] held_o,
    output pool_status_t                     status_o,
    input  ring_size_req_t                   ring_size_req_i,
    output ring_size_rsp_t                   ring_size_rsp_o,
    output logic                             rsv_hold_o,
    input  logic                             rsv_busy_i,
    output ring_size_e                       ring_size_o,
    output ring_vpos_t                       ring_rsv_o,
    output ring_vpos_t                       ring_room_o,
    output logic                             desc_free_o,
    output desc_t                            desc_next_o,
    input  ring_alloc_t                      ring_alloc_i,
    input  portmap_t                         ref_return_i,
    input  seg_t           [   NumPorts-1:0] ref_return_seg_i,
    input  desc_clear_t    [   NumPorts-1:0] desc_clear_i,
    output ring_status_t                     ring_status_o
);

  logic        [NumPoolSegs-1:0] owned_d;
  logic        [NumPoolSegs-1:0] owned_q;
  port_t       [NumPoolSegs-1:0] owner_d;
  port_t       [NumPoolSegs-1:0] owner_q;
  link_t       [NumPoolSegs-1:0] link_d;
  link_t       [NumPoolSegs-1:0] link_q;
  seg_count_t  [   NumPorts-1:0] held_d;
  seg_count_t  [   NumPorts-1:0] held_q;
  seg_count_t                    in_use_d;
  seg_count_t                    in_use_q;

  logic        [NumPoolSegs-1:0] released;
  logic        [NumPoolSegs-1:0] claimed;
  logic        [NumPoolSegs-1:0] full_claim;
  logic                          free_found;
  seg_t                          free_seg;

  // ring state
  ring_size_e                    size_d;
  ring_size_e                    size_q;
  ring_vpos_t                    ring_rsv_d;
  ring_vpos_t                    ring_rsv_q;
  ring_vpos_t                    ring_release_d;
  ring_vpos_t                    ring_release_q;
  desc_t                         alloc_d;
  desc_t                         alloc_q;
  desc_t                         oldest_d;
  desc_t                         oldest_q;
  desc_count_t                   descs_d;
  desc_count_t                   descs_q;
  logic        [   NumDescs-1:0] bits_d         [NumPorts];
  logic        [   NumDescs-1:0] bits_q         [NumPorts];
  logic                          fresh_q;

  ring_vpos_t                    occupancy;
  ring_vpos_t                    room;
  logic                          oldest_empty;
  logic                          ring_free;
  word_t                         frame_words;
  logic                          words_read;
  logic                          size_decide;
  logic                          size_ok;
  logic                          claim_free;
  logic                          ring_holds;
  logic                          lent;
  logic                          lend_stop_d;
  logic                          lend_stop_q;

  // segments the ring holds now, and those a ring of N banks would hold
  always_comb begin
    for (int unsigned s = 0; s < NumPoolSegs; s++) begin
      claimed[s]    = ring_claims(size_q, seg_t'(s));
      full_claim[s] = ring_claims(RingFull, seg_t'(s));
    end
  end

  // An empty ring lends its segments to the queues. They have the highest numbers, so they are
  // granted only once every other segment is held. A multicast frame refused while one is lent
  // stops the lending until the ring takes its next frame, so multicast waits only for the
  // segments already lent.
  assign ring_holds = descs_q != '0;
  assign lent = (owned_q & claimed) != '0;

  always_comb begin
    lend_stop_d = lend_stop_q;
    if (ring_alloc_i.refused && lent) begin
      lend_stop_d = 1'b1;
    end
    if (ring_alloc_i.valid) begin
      lend_stop_d = 1'b0;
    end
  end

  // lowest free segment
  always_comb begin
    free_found = 1'b0;
    free_seg   = '0;
    for (int unsigned s = 0; s < NumPoolSegs; s++) begin
      if (!free_found && !owned_q[s] && !(claimed[s] && (ring_holds || lend_stop_q))) begin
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

    // a reference that meets an open segment end returns to the fixed segment
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (ref_return_i[p]) begin
        link_d[ref_return_seg_i[p]] = '{set: 1'b1, ret: 1'b1, next: '0};
      end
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
      owned_q     <= '0;
      owner_q     <= '0;
      link_q      <= '0;
      held_q      <= '0;
      in_use_q    <= '0;
      lend_stop_q <= 1'b0;
    end else begin
      owned_q     <= owned_d;
      owner_q     <= owner_d;
      link_q      <= link_d;
      held_q      <= held_d;
      in_use_q    <= in_use_d;
      lend_stop_q <= lend_stop_d;
    end
  end

  assign free_valid_o = free_found;
  assign free_seg_o = free_seg;
  assign link_o = link_q;
  assign held_o = held_q;
  assign status_o.in_use = in_use_q;

  // ring room, none while a queue holds a lent segment
  assign occupancy = ring_rsv_q - ring_release_q;
  assign room = lent ? '0 : ring_vpos_t'(ring_words(size_q)) - occupancy;

  // oldest frame, freed once no destination is left in its bitmap
  always_comb begin
    oldest_empty = 1'b1;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (bits_q[p][oldest_q]) begin
        oldest_empty = 1'b0;
      end
    end
  end

  assign ring_free  = ring_holds && oldest_empty && fresh_q;

  // The words table is read at the next oldest index every cycle. A read of the row being
  // allocated is skipped, because the macro has no collision logic, and read again a cycle later.
  assign words_read = !(ring_alloc_i.valid && alloc_q == oldest_d);

  mtm_sram_2p #(
      .Depth(NumDescs),
      .Width(WordBits)
  ) u_words (
      .clk_i    (clk_i),
      .wr_en_i  (ring_alloc_i.valid),
      .wr_addr_i(alloc_q),
      .wr_data_i(WordBits'(ring_alloc_i.words)),
      .rd_en_i  (words_read),
      .rd_addr_i(oldest_d),
      .rd_data_o(frame_words)
  );

  // descriptor bitmaps, one column per destination
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      bits_d[p] = bits_q[p];
      if (desc_clear_i[p].valid) begin
        bits_d[p][desc_clear_i[p].desc] = 1'b0;
      end
      if (ring_alloc_i.valid) begin
        bits_d[p][alloc_q] = ring_alloc_i.dests[p];
      end
    end
  end

  // size change, decided when the reservation pipeline is empty. A lent segment that the new
  // size still claims does not block it, because the ring room keeps frames out until release.
  always_comb begin
    claim_free = 1'b1;
    for (int unsigned s = 0; s < NumPoolSegs; s++) begin
      if (ring_claims(ring_size_req_i.size, seg_t'(s)) && !claimed[s] && owned_q[s]) begin
        claim_free = 1'b0;
      end
    end
  end

  assign size_decide = ring_size_req_i.valid && !rsv_busy_i;
  assign size_ok = (ring_size_req_i.size == size_q) || (!ring_holds && claim_free);

  // ring positions and descriptors
  always_comb begin
    size_d = size_q;
    ring_rsv_d = ring_rsv_q;
    ring_release_d = ring_release_q;
    alloc_d = alloc_q;
    oldest_d = oldest_q;
    descs_d = descs_q;

    if (size_decide && size_ok) begin
      size_d = ring_size_req_i.size;
    end

    if (ring_alloc_i.valid) begin
      ring_rsv_d = ring_rsv_q + ring_vpos_t'(ring_alloc_i.words);
      alloc_d = desc_t'(alloc_q + desc_t'(1));
      descs_d = descs_d + desc_count_t'(1);
    end

    if (ring_free) begin
      ring_release_d = ring_release_q + ring_vpos_t'(frame_words);
      oldest_d = desc_t'(oldest_q + desc_t'(1));
      descs_d = descs_d - desc_count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q <= RingFull;
      ring_rsv_q <= '0;
      ring_release_q <= '0;
      alloc_q <= '0;
      oldest_q <= '0;
      descs_q <= '0;
      fresh_q <= 1'b0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        bits_q[p] <= '0;
      end
    end else begin
      size_q <= size_d;
      ring_rsv_q <= ring_rsv_d;
      ring_release_q <= ring_release_d;
      alloc_q <= alloc_d;
      oldest_q <= oldest_d;
      descs_q <= descs_d;
      fresh_q <= words_read;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        bits_q[p] <= bits_d[p];
      end
    end
  end

  assign ring_size_rsp_o = '{done: size_decide, error: size_decide && !size_ok};
  assign rsv_hold_o = ring_size_req_i.valid;
  assign ring_size_o = size_q;
  assign ring_rsv_o = ring_rsv_q;
  assign ring_room_o = room;
  assign desc_free_o = descs_q < desc_count_t'(NumDescs);
  assign desc_next_o = alloc_q;

  always_comb begin
    ring_status_o.size   = size_q;
    ring_status_o.empty  = !ring_holds;
    ring_status_o.change = !ring_holds && ((owned_q & full_claim & ~claimed) == '0);
    ring_status_o.words  = occupancy;
    ring_status_o.descs  = descs_q;
    ring_status_o.lent   = lent;
  end

  // assertions
  `MTM_ASSERT_KNOWN(FreeKnown, {free_valid_o, free_seg_o})
  `MTM_ASSERT_KNOWN(GrantKnown, grant_i)
  `MTM_ASSERT(GrantFree, grant_i |-> free_valid_o && !owned_q[free_seg_o])
  `MTM_ASSERT(GrantOutsideRing, grant_i && claimed[free_seg_o] |-> !ring_holds && !lend_stop_q)
  `MTM_ASSERT(GrantNotReleased, grant_i |-> !released[free_seg_o])
  `MTM_ASSERT(LinkOwned, link_set_i |-> owned_q[link_seg_i] && owner_q[link_seg_i] == grant_port_i)
  `MTM_ASSERT(LinkOnce, link_set_i |-> !link_q[link_seg_i].set && link_i.set)
  `MTM_ASSERT(LinkNotReleased, link_set_i |-> !released[link_seg_i])
  `MTM_ASSERT(ReturnNotGranted, link_set_i && !link_i.ret |-> grant_i && link_i.next == free_seg_o)
  `MTM_ASSERT(InUseMatches, status_o.in_use == seg_count_t'($countones(owned_q)))
  `MTM_ASSERT(RingSegmentsUnowned, ring_holds |-> !lent)
  `MTM_ASSERT(AllocNotLent, ring_alloc_i.valid |-> !lent && !grant_i && !ring_alloc_i.refused)

  // ring checks
  `MTM_ASSERT_KNOWN(RingAllocKnown, ring_alloc_i.valid)
  `MTM_ASSERT_KNOWN(SizeRequestKnown, ring_size_req_i.valid)
  `MTM_ASSERT(SizeRequestLegal,
              ring_size_req_i.valid |-> ring_size_req_i.size != ring_size_e'(2'd3))
  `MTM_ASSERT(SizeRequestHeld,
              ring_size_req_i.valid && !ring_size_rsp_o.done |=> ring_size_req_i.valid && $stable
              (ring_size_req_i.size))
  `MTM_ASSERT(SizeDecidedEmpty, ring_size_rsp_o.done |-> !ring_alloc_i.valid && !grant_i)
  `MTM_ASSERT(
      AllocFits,
      ring_alloc_i.valid |-> size_q != RingOff && desc_free_o && ring_alloc_i.words != '0 && ring_vpos_t'(ring_alloc_i.words) <= room && ring_alloc_i.dests != '0)
  `MTM_ASSERT(OccupancyInRing, int'(occupancy) <= int'(ring_words(size_q)))
  `MTM_ASSERT(DescsInRange, int'(descs_q) <= NumDescs)
  `MTM_ASSERT(DescsMatchPointers, desc_t'(alloc_q - oldest_q) == desc_t'(descs_q))
  `MTM_ASSERT(EmptyRingAtRelease, !ring_holds |-> occupancy == '0)
  `MTM_ASSERT(FreeNeverWaitsForWords, ring_holds && oldest_empty |-> fresh_q)
  `MTM_ASSERT(FreedWordsInRing,
              ring_free |-> frame_words != '0 && frame_words <= word_t'(occupancy))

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
    `MTM_ASSERT(RefReturnOwned,
                ref_return_i[p] |->
                owned_q[ref_return_seg_i[p]] && owner_q[ref_return_seg_i[p]] == port_t'(p) &&
                !link_q[ref_return_seg_i[p]].set && !released[ref_return_seg_i[p]])
    `MTM_ASSERT(RefReturnAlone,
                ref_return_i[p] |-> !(link_set_i && link_seg_i == ref_return_seg_i[p]))
    `MTM_ASSERT(ClearOfSetBit, desc_clear_i[p].valid |-> bits_q[p][desc_clear_i[p].desc])
    `MTM_ASSERT(ClearNotAllocated,
                desc_clear_i[p].valid && ring_alloc_i.valid |-> desc_clear_i[p].desc != alloc_q)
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

  `MTM_COVER(RingFrameFreed, ring_free)
  `MTM_COVER(SizeRefused, ring_size_rsp_o.error)
  `MTM_COVER(ReferenceReturn, |ref_return_i)
  `MTM_COVER(SegmentLent, grant_i && claimed[free_seg_o])
  `MTM_COVER(LendingStopped, ring_alloc_i.refused && lent)

endmodule
