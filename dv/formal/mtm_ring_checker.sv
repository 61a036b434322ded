`include "mtm_assert.svh"

module mtm_ring_checker
  import mtm_pkg::*;
#(
    parameter int unsigned RefBound = NumContexts * (MaxFrameWords + 1)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input wr_req_t     [   NumPorts-1:0] wr_req_i,
    input bank_cmd_t   [   NumPorts-1:0] wr_cmd_i,
    input bank_cmd_t   [   NumPorts-1:0] rd_cmd_i,
    input be_rsv_rsp_t [   NumPorts-1:0] be_rsv_rsp_i,
    input logic                          pool_grant_i,
    input seg_t                          pool_free_seg_i,
    input egr_evt_t    [   NumPorts-1:0] egr_evt_i,
    input bank_cmd_t   [   NumPorts-1:0] ref_wr_cmd_i,
    input word_t       [   NumPorts-1:0] ref_wr_data_i,
    input ring_size_e                    ring_size_i,
    input ring_vpos_t                    ring_rsv_i,
    input ring_status_t                  ring_status_i,
    input ring_alloc_t                   ring_alloc_i,
    input desc_t                         desc_next_i,
    input desc_clear_t [   NumPorts-1:0] desc_clear_i
);

  localparam int unsigned WaitW = $clog2(RefBound + 2);

  typedef struct packed {
    logic       used;
    rsv_t       words;
    ring_vpos_t vpos;
    portmap_t   bits;
  } desc_entry_t;

  typedef struct packed {
    logic       valid;
    ring_vpos_t vpos;
    desc_t      desc;
  } ref_expect_t;

  function automatic logic ring_bank(bank_t bank);
    return int'(bank) >= NumBanks - int'(ring_banks(ring_size_i));
  endfunction

  // descriptors as the specification allocates, clears and frees them
  desc_entry_t [NumDescs-1:0] desc_q;
  desc_t desc_alloc_q;
  desc_t desc_oldest_q;
  ring_vpos_t ring_rsv_q;
  ring_vpos_t ring_release_q;
  logic desc_freed;

  // writers of ring frames, references awaited, and ring words read by each egress
  logic ring_alloc_q;
  logic [NumPorts-1:0] ring_writer_q;
  ref_expect_t [NumPorts-1:0] ref_expect_q;
  logic [NumPorts-1:0][WaitW-1:0] ref_wait_q;
  portmap_t [NumBanks-1:0][BankWords-1:0] read_by_q;
  port_t phase_q;
  logic [NumPorts-1:0] dropped_q;

  assign desc_freed = desc_q[desc_oldest_q].used && (desc_q[desc_oldest_q].bits == '0);

  // the ring holds a frame
  logic ring_used;

  always_comb begin
    ring_used = 1'b0;
    for (int unsigned i = 0; i < NumDescs; i++) begin
      ring_used |= desc_q[i].used;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumDescs; i++) begin
        desc_q[i] <= '0;
      end
      desc_alloc_q <= '0;
      desc_oldest_q <= '0;
      ring_rsv_q <= '0;
      ring_release_q <= '0;
      ring_alloc_q <= 1'b0;
      ring_writer_q <= '0;
      ref_expect_q <= '0;
      ref_wait_q <= '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        read_by_q[b] <= '0;
      end
      phase_q <= '0;
      dropped_q <= '0;
    end else begin
      phase_q <= port_t'((int'(phase_q) + 1) % NumPorts);

      // free, clear, allocate
      if (desc_freed) begin
        desc_q[desc_oldest_q].used <= 1'b0;
        desc_oldest_q <= desc_oldest_q + desc_t'(1);
        ring_release_q <= ring_release_q + ring_vpos_t'(desc_q[desc_oldest_q].words);
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (desc_clear_i[p].valid) begin
          desc_q[desc_clear_i[p].desc].bits[p] <= 1'b0;
        end
      end
      if (ring_alloc_i.valid) begin
        desc_q[desc_alloc_q] <= '{
            used: 1'b1,
            words: ring_alloc_i.words,
            vpos: ring_rsv_i,
            bits: ring_alloc_i.dests
        };
        desc_alloc_q <= desc_alloc_q + desc_t'(1);
        ring_rsv_q <= ring_rsv_q + ring_vpos_t'(ring_alloc_i.words);
      end

      // the answer in the cycle after an allocation goes to the ring frame's writer
      ring_alloc_q <= ring_alloc_i.valid;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (be_rsv_rsp_i[p].valid && be_rsv_rsp_i[p].status == RsvOk) begin
          ring_writer_q[p] <= ring_alloc_q;
        end
      end

      for (int unsigned d = 0; d < NumPorts; d++) begin
        if (ring_alloc_i.valid && ring_alloc_i.dests[d]) begin
          ref_expect_q[d] <= '{valid: 1'b1, vpos: ring_rsv_i, desc: desc_next_i};
        end else if (ref_wr_cmd_i[d].en) begin
          ref_expect_q[d].valid <= 1'b0;
        end
        if (ref_expect_q[d].valid && !ref_wr_cmd_i[d].en) begin
          if (ref_wait_q[d] != '1) begin
            ref_wait_q[d] <= ref_wait_q[d] + 1'b1;
          end
        end else begin
          ref_wait_q[d] <= '0;
        end
      end

      // a frame dropped as too long is cleared in the cycle after the drop, unread
      for (int unsigned p = 0; p < NumPorts; p++) begin
        dropped_q[p] <= egr_evt_i[p].too_long;
      end

      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (rd_cmd_i[p].en && ring_bank(rd_cmd_i[p].bank)) begin
          read_by_q[rd_cmd_i[p].bank][rd_cmd_i[p].row][p] <= 1'b1;
        end
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (wr_cmd_i[p].en && ring_bank(wr_cmd_i[p].bank)) begin
          read_by_q[wr_cmd_i[p].bank][wr_cmd_i[p].row] <= '0;
        end
      end
    end
  end

  // every word of the cleared frame was read by the egress that clears it
  logic [NumPorts-1:0] frame_read;

  // the read of the last word reaches its bank in the cycle of the clear
  function automatic logic read_whole(desc_entry_t entry, port_t egress);
    bank_cmd_t at;
    logic now;
    for (int unsigned w = 0; w < MaxFrameWords; w++) begin
      at = ring_place(ring_size_i, entry.vpos + ring_vpos_t'(w));
      now = rd_cmd_i[egress].en && (rd_cmd_i[egress].bank == at.bank) &&
          (rd_cmd_i[egress].row == at.row);
      if (w < int'(entry.words) && !read_by_q[at.bank][at.row][egress] && !now) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      frame_read[p] = !desc_clear_i[p].valid ||
          read_whole(desc_q[desc_clear_i[p].desc], port_t'(p));
    end
  end

  // oldest descriptor in use that still waits for each destination
  desc_t [NumPorts-1:0] clear_next;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      logic found;
      found = 1'b0;
      clear_next[p] = desc_oldest_q;
      for (int unsigned i = 0; i < NumDescs; i++) begin
        desc_t at;
        at = desc_oldest_q + desc_t'(i);
        if (!found && desc_q[at].used && desc_q[at].bits[p]) begin
          found = 1'b1;
          clear_next[p] = at;
        end
      end
    end
  end

  // descriptors and ring positions
  `MTM_ASSERT(RingRsvExact, ring_rsv_i == ring_rsv_q)
  `MTM_ASSERT(RingReleaseExact, ring_vpos_t'(ring_rsv_i - ring_status_i.words) == ring_release_q)
  `MTM_ASSERT(DescInOrder,
              ring_alloc_i.valid |-> desc_next_i == desc_alloc_q && !desc_q[desc_alloc_q].used)
  // the ring lends its segments only while it holds no frame
  `MTM_ASSERT(GrantOutsideRing,
              pool_grant_i && ring_claims(ring_size_i, pool_free_seg_i) |->
              !ring_used && !ring_alloc_i.valid)

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    // references name their frame and are written within a bound
    `MTM_ASSERT(RefWordRight,
                ref_wr_cmd_i[p].en |->
                ref_expect_q[p].valid &&
                ref_wr_data_i[p] == ref_word(ref_expect_q[p].desc, ref_expect_q[p].vpos))
    `MTM_ASSERT(RefInBound, ref_wait_q[p] < WaitW'(RefBound))

    // ring banks take exactly the words of multicast frames
    `MTM_ASSERT(RingWriteInRing,
                wr_cmd_i[p].en && wr_req_i[p].cls == ClassBestEffort && ring_writer_q[p] |->
                ring_bank(wr_cmd_i[p].bank))
    `MTM_ASSERT(RingBankOnlyRing,
                wr_cmd_i[p].en && ring_bank(wr_cmd_i[p].bank) |->
                ((wr_req_i[p].cls == ClassBestEffort && ring_writer_q[p]) ? ring_used : !ring_used))

    // each destination finishes its ring frames in decision order, having read every word
    `MTM_ASSERT(ClearOfSetBit,
                desc_clear_i[p].valid |->
                desc_q[desc_clear_i[p].desc].used && desc_q[desc_clear_i[p].desc].bits[p])
    `MTM_ASSERT(ClearInOrder, desc_clear_i[p].valid |-> desc_clear_i[p].desc == clear_next[p])
    `MTM_ASSERT(RingReadBeforeClear, desc_clear_i[p].valid && !dropped_q[p] |-> frame_read[p])

    // Ring reads take the bank offered in the rotation, so they never meet. A ring bank read
    // while the ring holds no frame belongs to a lent segment, which is read like any other.
    `MTM_ASSERT(RingReadOffered,
                rd_cmd_i[p].en && ring_bank(rd_cmd_i[p].bank) && ring_used |->
                ring_offer(ring_size_i, phase_q, port_t'(p)).valid &&
                int'(rd_cmd_i[p].bank) == NumBanks - int'(ring_banks(ring_size_i)) +
                int'(ring_offer(ring_size_i, phase_q, port_t'(p)).bank))
    for (genvar o = p + 1; o < NumPorts; o++) begin : g_pair
      `MTM_ASSERT(ReadsApart,
                  rd_cmd_i[p].en && rd_cmd_i[o].en |-> rd_cmd_i[p].bank != rd_cmd_i[o].bank)
    end
  end

endmodule
