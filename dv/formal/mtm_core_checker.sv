`include "mtm_assert.svh"

module mtm_core_checker
  import mtm_pkg::*;
  import mtm_check_pkg::*;
#(
    parameter int unsigned GrantBound = NumContexts * (MaxFrameWords + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input wr_req_t      [   NumPorts-1:0] wr_req_i,
    input logic         [   NumPorts-1:0] wr_gnt_i,
    input bank_cmd_t    [   NumPorts-1:0] wr_cmd_i,
    input bank_cmd_t    [   NumPorts-1:0] rd_cmd_i,
    input word_t        [   NumPorts-1:0] rd_data_i,
    input vpos_t        [  NumQueues-1:0] frontier_i,
    input vpos_t        [  NumQueues-1:0] rsv_ptr_i,
    input vpos_t        [  NumQueues-1:0] release_i,
    input be_rsv_rsp_t  [   NumPorts-1:0] be_rsv_rsp_i,
    input be_read_evt_t [   NumPorts-1:0] be_read_evt_i,
    input logic                           pool_grant_i,
    input port_t                          pool_grant_port_i,
    input seg_t                           pool_free_seg_i,
    input logic         [   NumPorts-1:0] pool_idle_free_i,
    input seg_t         [   NumPorts-1:0] pool_idle_seg_i,
    input egr_evt_t     [   NumPorts-1:0] egr_evt_i,
    input bank_cmd_t    [   NumPorts-1:0] ref_wr_cmd_i,
    input word_t        [   NumPorts-1:0] ref_wr_data_i,
    input ring_size_e                     ring_size_i,
    input ring_vpos_t                     ring_rsv_i,
    input ring_status_t                   ring_status_i
);

  localparam int unsigned WaitW = $clog2(GrantBound + 2);
  localparam int unsigned ReadLatency = 2;

  function automatic logic ring_bank(bank_t bank);
    return int'(bank) >= NumBanks - int'(ring_banks(ring_size_i));
  endfunction

  function automatic logic bank_of_class(bank_t bank, class_e cls);
    return !pool_bank(bank) && (class_e'((int'(bank) >> FixedShift) >= NumPorts) == cls);
  endfunction

  // A bank word is held from its write until the release point passes it. Scheduled queues and
  // the fixed segments of best-effort queues are released by position (vpos and fixed count), and
  // a pool segment is released whole.
  logic [NumBanks-1:0][BankWords-1:0] held_q;
  logic [NumBanks-1:0][BankWords-1:0] read_q;
  word_t [NumBanks-1:0][BankWords-1:0] shadow_q;
  vpos_t [NumQueues-1:0] release_q;
  fix_count_t [NumPorts-1:0] fixed_release_q;
  word_t [NumPorts-1:0][ReadLatency-1:0] expect_q;
  logic [NumPorts-1:0][ReadLatency-1:0] expect_valid_q;
  logic [NumPorts-1:0][WaitW-1:0] wait_q;

  // pool segment holders, and the destination of each best-effort write context
  logic [NumPoolSegs-1:0] seg_held_q;
  port_t [NumPoolSegs-1:0] seg_owner_q;
  logic [NumPoolSegs-1:0] seg_dropped_q;
  port_t [NumPorts-1:0] be_dest_q;
  logic [NumPorts-1:0] be_ring_q;
  ring_vpos_t ring_rsv_q;
  ring_vpos_t ring_release_q;
  ring_vpos_t ring_release;

  // ring words are held from their write until the ring release position passes them
  assign ring_release = ring_rsv_i - ring_status_i.words;

  logic [NumPoolSegs-1:0] seg_unread;
  int unsigned held_count[NumPorts];

  always_comb begin
    for (int unsigned s = 0; s < NumPoolSegs; s++) begin
      seg_unread[s] = 1'b0;
      for (int unsigned b = 0; b < PoolSegBanks; b++) begin
        seg_unread[s] |= |(held_q[NumFixedBanks+(s<<PoolSegShift)+b] &
                           ~read_q[NumFixedBanks+(s<<PoolSegShift)+b]);
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      held_count[p] = 0;
      for (int unsigned s = 0; s < NumPoolSegs; s++) begin
        if (seg_held_q[s] && seg_owner_q[s] == port_t'(p)) begin
          held_count[p]++;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        held_q[b] <= '0;
        read_q[b] <= '0;
      end
      release_q <= '0;
      fixed_release_q <= '0;
      expect_valid_q <= '0;
      wait_q <= '0;
      seg_held_q <= '0;
      seg_owner_q <= '0;
      seg_dropped_q <= '0;
      be_dest_q <= '0;
      be_ring_q <= '0;
      ring_rsv_q <= '0;
      ring_release_q <= '0;
    end else begin
      // release by position
      for (int unsigned q = NumPorts; q < NumQueues; q++) begin
        for (vpos_t v = release_q[q]; v != release_i[q]; v++) begin
          held_q[fixed_bank(queue_t'(q), v)][fixed_row(v)] <= 1'b0;
        end
      end
      release_q <= release_i;
      for (ring_vpos_t v = ring_release_q; v != ring_release; v++) begin
        held_q[ring_place(ring_size_i, v).bank][ring_place(ring_size_i, v).row] <= 1'b0;
      end
      ring_release_q <= ring_release;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        for (fix_count_t c = fixed_release_q[p]; c != be_read_evt_i[p].fixed_release; c++) begin
          held_q[fixed_bank(queue_of(ClassBestEffort, port_t'(p)), vpos_t'(c))][fixed_row(
              vpos_t'(c))] <= 1'b0;
        end
        fixed_release_q[p] <= be_read_evt_i[p].fixed_release;
      end

      // release of pool segments
      for (int unsigned p = 0; p < NumPorts; p++) begin
        for (int unsigned s = 0; s < NumPoolSegs; s++) begin
          if ((be_read_evt_i[p].seg_free && be_read_evt_i[p].seg == seg_t'(s)) ||
              (pool_idle_free_i[p] && pool_idle_seg_i[p] == seg_t'(s))) begin
            seg_held_q[s] <= 1'b0;
            for (int unsigned b = 0; b < PoolSegBanks; b++) begin
              held_q[NumFixedBanks+(s<<PoolSegShift)+b] <= '0;
            end
          end
          if (egr_evt_i[p].too_long && seg_held_q[s] && seg_owner_q[s] == port_t'(p)) begin
            seg_dropped_q[s] <= 1'b1;
          end
        end
      end
      if (pool_grant_i) begin
        seg_held_q[pool_free_seg_i] <= 1'b1;
        seg_owner_q[pool_free_seg_i] <= pool_grant_port_i;
        seg_dropped_q[pool_free_seg_i] <= 1'b0;
      end

      // A ring frame is answered in the cycle in which the ring reservation position moves, so
      // its writes belong to the ring and to none of its destinations.
      ring_rsv_q <= ring_rsv_i;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (be_rsv_rsp_i[p].valid && be_rsv_rsp_i[p].status == RsvOk) begin
          be_ring_q[p] <= ring_rsv_i != ring_rsv_q;
          for (int unsigned d = 0; d < NumPorts; d++) begin
            if (be_rsv_rsp_i[p].accepted[d]) begin
              be_dest_q[p] <= port_t'(d);
            end
          end
        end
      end

      // writes and reads
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (rd_cmd_i[p].en) begin
          read_q[rd_cmd_i[p].bank][rd_cmd_i[p].row] <= 1'b1;
        end
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (wr_cmd_i[p].en) begin
          held_q[wr_cmd_i[p].bank][wr_cmd_i[p].row]   <= 1'b1;
          read_q[wr_cmd_i[p].bank][wr_cmd_i[p].row]   <= 1'b0;
          shadow_q[wr_cmd_i[p].bank][wr_cmd_i[p].row] <= wr_req_i[p].data;
        end
        if (ref_wr_cmd_i[p].en) begin
          held_q[ref_wr_cmd_i[p].bank][ref_wr_cmd_i[p].row]   <= 1'b1;
          read_q[ref_wr_cmd_i[p].bank][ref_wr_cmd_i[p].row]   <= 1'b0;
          shadow_q[ref_wr_cmd_i[p].bank][ref_wr_cmd_i[p].row] <= ref_wr_data_i[p];
        end
        expect_valid_q[p] <= {expect_valid_q[p][ReadLatency-2:0], rd_cmd_i[p].en};
        expect_q[p] <= {expect_q[p][ReadLatency-2:0], shadow_q[rd_cmd_i[p].bank][rd_cmd_i[p].row]};

        if (wr_req_i[p].valid && !wr_gnt_i[p]) begin
          if (wait_q[p] != '1) begin
            wait_q[p] <= wait_q[p] + 1'b1;
          end
        end else begin
          wait_q[p] <= '0;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    // words are neither lost nor duplicated
    `MTM_ASSERT(WriteOnFreeWord,
                wr_cmd_i[p].en && !wr_req_i[p].rewrite |->
                !held_q[wr_cmd_i[p].bank][wr_cmd_i[p].row])
    `MTM_ASSERT(RewriteOnHeldHeader,
                wr_cmd_i[p].en && wr_req_i[p].rewrite |-> held_q[wr_cmd_i[p].bank][wr_cmd_i[p].row])
    `MTM_ASSERT(ReadHeldWord, rd_cmd_i[p].en |-> held_q[rd_cmd_i[p].bank][rd_cmd_i[p].row])
    `MTM_ASSERT(ReadValue,
                expect_valid_q[p][ReadLatency-1] |-> rd_data_i[p] == expect_q[p][ReadLatency-1])

    // bank use, a pool bank belonging to the best-effort queue that holds its segment
    `MTM_ASSERT(WriteOnlyGranted, wr_cmd_i[p].en |-> wr_gnt_i[p] && wr_req_i[p].valid)
    `MTM_ASSERT(WriteOwnClassBank,
                wr_cmd_i[p].en && !pool_bank(wr_cmd_i[p].bank) |->
                bank_of_class(wr_cmd_i[p].bank, wr_req_i[p].cls))
    // A held segment belongs to its holder, lent ring segments included, and ring frames go to
    // ring banks that no queue holds.
    `MTM_ASSERT(WriteOwnSegment,
                wr_cmd_i[p].en && pool_bank(wr_cmd_i[p].bank) |->
                wr_req_i[p].cls == ClassBestEffort && (be_ring_q[p] ?
                (ring_bank(wr_cmd_i[p].bank) && !seg_held_q[seg_of_bank(wr_cmd_i[p].bank)]) :
                (seg_held_q[seg_of_bank(wr_cmd_i[p].bank)] &&
                 seg_owner_q[seg_of_bank(wr_cmd_i[p].bank)] == be_dest_q[p])))
    `MTM_ASSERT(ReadOwnSegment,
                rd_cmd_i[p].en && pool_bank(rd_cmd_i[p].bank) &&
                (seg_held_q[seg_of_bank(rd_cmd_i[p].bank)] || !ring_bank(rd_cmd_i[p].bank)) |->
                seg_held_q[seg_of_bank(rd_cmd_i[p].bank)] &&
                seg_owner_q[seg_of_bank(rd_cmd_i[p].bank)] == port_t'(p))

    // multicast references, written by the reserve into the best-effort queue of port p
    `MTM_ASSERT(RefWriteOnFreeWord,
                ref_wr_cmd_i[p].en |-> !held_q[ref_wr_cmd_i[p].bank][ref_wr_cmd_i[p].row])
    `MTM_ASSERT(RefWriteOwnQueue,
                ref_wr_cmd_i[p].en |->
                (pool_bank(ref_wr_cmd_i[p].bank) &&
                 seg_held_q[seg_of_bank(ref_wr_cmd_i[p].bank)] &&
                 seg_owner_q[seg_of_bank(ref_wr_cmd_i[p].bank)] == port_t'(p)) ||
                (bank_of_class(ref_wr_cmd_i[p].bank, ClassBestEffort) &&
                 (int'(ref_wr_cmd_i[p].bank) >> FixedShift) == p))

    for (genvar o = 0; o < NumPorts; o++) begin : g_pair
      `MTM_ASSERT(NoWriteOnReadBank,
                  wr_cmd_i[p].en && rd_cmd_i[o].en |-> wr_cmd_i[p].bank != rd_cmd_i[o].bank)
      `MTM_ASSERT(RefNoWriteOnReadBank,
                  ref_wr_cmd_i[p].en && rd_cmd_i[o].en |->
                  ref_wr_cmd_i[p].bank != rd_cmd_i[o].bank)
      `MTM_ASSERT(RefOneWritePerBank,
                  ref_wr_cmd_i[p].en && wr_cmd_i[o].en |-> ref_wr_cmd_i[p].bank != wr_cmd_i[o].bank)
      if (o > p) begin : g_later
        `MTM_ASSERT(OneWritePerBank,
                    wr_cmd_i[p].en && wr_cmd_i[o].en |-> wr_cmd_i[p].bank != wr_cmd_i[o].bank)
        // two references meet on a bank only if one lies outside its queue
        `MTM_ASSERT(RefOneWritePerBank,
                    ref_wr_cmd_i[p].en && ref_wr_cmd_i[o].en |->
                    ref_wr_cmd_i[p].bank != ref_wr_cmd_i[o].bank)
      end
    end

    // A segment is released only by its holder and with every word read. A segment that held a
    // frame dropped as too long is exempt, because its data words are skipped unread.
    `MTM_ASSERT(SegFreedEmpty,
                be_read_evt_i[p].seg_free |->
                seg_held_q[be_read_evt_i[p].seg] && seg_owner_q[be_read_evt_i[p].seg] == port_t'(p) &&
                (!seg_unread[be_read_evt_i[p].seg] || seg_dropped_q[be_read_evt_i[p].seg]))
    `MTM_ASSERT(IdleSegFreedEmpty,
                pool_idle_free_i[p] |->
                seg_held_q[pool_idle_seg_i[p]] && seg_owner_q[pool_idle_seg_i[p]] == port_t'(p) &&
                (!seg_unread[pool_idle_seg_i[p]] || seg_dropped_q[pool_idle_seg_i[p]]))

    // a write waits a bounded time
    `MTM_ASSERT(GrantInBound, wait_q[p] < WaitW'(GrantBound))
  end

  // a segment is granted only while no queue holds it
  `MTM_ASSERT(GrantFreeSegment, pool_grant_i |-> !seg_held_q[pool_free_seg_i])

  // release, frontier and reservation pointer keep their order, so frames leave in the order
  // their positions were reserved
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    if (q < NumPorts) begin : g_best_effort
      `MTM_ASSERT(RoomBound, int'(vpos_t'(rsv_ptr_i[q] - release_i[q])) <=
                  int'(SegWords) + int'(PoolSegWords) * held_count[q])
    end else begin : g_scheduled
      `MTM_ASSERT(RoomBound, vpos_t'(rsv_ptr_i[q] - release_i[q]) <= vpos_t'(SegWords))
    end
    `MTM_ASSERT(FrontierBehindRsvPtr,
                vpos_t'(frontier_i[q] - release_i[q]) <= vpos_t'(rsv_ptr_i[q] - release_i[q]))
    `MTM_ASSERT(ReleaseForward, vpos_t'(release_i[q] - $past(release_i[q])) <= vpos_t'($past(
                frontier_i[q]) - $past(release_i[q])))
    `MTM_ASSERT(RsvPtrForward, vpos_t'(rsv_ptr_i[q] - $past(rsv_ptr_i[q])) <= vpos_t'(SegWords))
  end

endmodule
