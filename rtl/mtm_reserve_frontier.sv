`include "mtm_assert.svh"

module mtm_reserve_frontier
  import mtm_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic         [    NumAged-1:0][NumAged-1:0] older_i,
    input  logic         [NumContexts-1:0]              active_i,
    input  logic         [NumContexts-1:0]              done_i,
    input  port_t        [NumContexts-1:0]              dest_i,
    input  vpos_t        [NumContexts-1:0]              base_i,
    input  vpos_t        [NumContexts-1:0]              next_i,
    input  logic         [   NumPorts-1:0]              ring_i,
    input  header_t      [   NumPorts-1:0]              final_hdr_i,
    input  age_t         [   NumPorts-1:0]              age_i,
    input  portmap_t                                    ref_pending_i,
    input  vpos_t        [   NumPorts-1:0]              ref_vpos_i,
    input  vpos_t        [  NumQueues-1:0]              rsv_ptr_i,
    input  vpos_t        [  NumQueues-1:0]              release_i,
    input  ring_vpos_t                                  ring_rsv_i,
    output logic         [  NumQueues-1:0]              has_writer_o,
    output vpos_t        [  NumQueues-1:0]              frontier_o,
    output ring_vpos_t                                  ring_frontier_o,
    output head_status_t [   NumPorts-1:0]              head_status_o
);

  // entries of the age matrix
  logic   [  NumAged-1:0]               entry_valid;
  queue_t [  NumAged-1:0]               entry_queue;
  vpos_t  [  NumAged-1:0]               entry_next;
  vpos_t  [  NumAged-1:0]               entry_base;
  logic   [  NumAged-1:0]               oldest;
  logic   [NumQueues-1:0][ NumAged-1:0] oldest_of;
  vpos_t  [NumQueues-1:0]               writer_next;
  vpos_t  [NumQueues-1:0]               writer_base;

  // best-effort contexts on the ring, by ingress port
  logic   [ NumPorts-1:0]               ring_active;
  vpos_t  [ NumPorts-1:0]               ring_base;
  logic   [ NumPorts-1:0][NumPorts-1:0] ring_older;
  logic   [ NumPorts-1:0]               ring_oldest;
  logic                                 ring_writer;
  vpos_t                                ring_writer_base;

  // scheduled contexts, by ingress port
  logic   [ NumPorts-1:0][NumPorts-1:0] head_of;
  vpos_t  [ NumPorts-1:0]               sched_base;
  logic   [ NumPorts-1:0]               sched_done;

  // entry table, the contexts and then the pending reference of each best-effort queue
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    localparam int unsigned BeCtx = int'(ctx_of(ClassBestEffort, port_t'(p)));
    localparam int unsigned SchedCtx = int'(ctx_of(ClassScheduled, port_t'(p)));
    localparam int unsigned RefEntry = NumContexts + p;

    assign entry_valid[BeCtx] = active_i[BeCtx] && !ring_i[p];
    assign entry_queue[BeCtx] = queue_of(ClassBestEffort, dest_i[BeCtx]);
    assign entry_next[BeCtx] = next_i[BeCtx];
    assign entry_base[BeCtx] = base_i[BeCtx];

    assign entry_valid[SchedCtx] = active_i[SchedCtx];
    assign entry_queue[SchedCtx] = queue_of(ClassScheduled, dest_i[SchedCtx]);
    assign entry_next[SchedCtx] = next_i[SchedCtx];
    assign entry_base[SchedCtx] = base_i[SchedCtx];

    assign entry_valid[RefEntry] = ref_pending_i[p];
    assign entry_queue[RefEntry] = queue_of(ClassBestEffort, port_t'(p));
    assign entry_next[RefEntry] = ref_vpos_i[p];
    assign entry_base[RefEntry] = ref_vpos_i[p];

    assign ring_active[p] = active_i[BeCtx] && ring_i[p];
    assign ring_base[p] = base_i[BeCtx];
    assign sched_base[p] = base_i[SchedCtx];
    assign sched_done[p] = done_i[SchedCtx];
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_ring_row
    for (genvar p = 0; p < NumPorts; p++) begin : g_ring_column
      localparam int unsigned Older = int'(ctx_of(ClassBestEffort, port_t'(o)));
      localparam int unsigned Younger = int'(ctx_of(ClassBestEffort, port_t'(p)));

      assign ring_older[o][p] = older_i[Older][Younger];
    end
  end

  for (genvar d = 0; d < NumPorts; d++) begin : g_head_row
    for (genvar p = 0; p < NumPorts; p++) begin : g_head_column
      localparam int unsigned Queue = int'(queue_of(ClassScheduled, port_t'(d)));
      localparam int unsigned Ctx = int'(ctx_of(ClassScheduled, port_t'(p)));

      assign head_of[d][p] = oldest_of[Queue][Ctx];
    end
  end

  // oldest outstanding write of each queue, a context or a pending reference
  always_comb begin
    for (int unsigned e = 0; e < NumAged; e++) begin
      oldest[e] = entry_valid[e];
      for (int unsigned o = 0; o < NumAged; o++) begin
        if (o != e && entry_valid[o] && entry_queue[o] == entry_queue[e] && older_i[o][e]) begin
          oldest[e] = 1'b0;
        end
      end
    end

    // one AND-OR per queue, so that no entry waits on the entries before it
    has_writer_o = '0;
    writer_next  = '0;
    writer_base  = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned e = 0; e < NumAged; e++) begin
        oldest_of[q][e] = oldest[e] && (entry_queue[e] == queue_t'(q));
        has_writer_o[q] |= oldest_of[q][e];
        writer_next[q] |= {VposW{oldest_of[q][e]}} & entry_next[e];
        writer_base[q] |= {VposW{oldest_of[q][e]}} & entry_base[e];
      end
    end

    for (int unsigned q = 0; q < NumQueues; q++) begin
      frontier_o[q] = has_writer_o[q] ? writer_next[q] : rsv_ptr_i[q];
    end
  end

  // ring frontier: header of the oldest ring frame still being written
  always_comb begin
    ring_writer = 1'b0;
    ring_writer_base = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      ring_oldest[p] = ring_active[p];
      for (int unsigned o = 0; o < NumPorts; o++) begin
        if (o != p && ring_active[o] && ring_older[o][p]) begin
          ring_oldest[p] = 1'b0;
        end
      end
      if (ring_oldest[p]) begin
        ring_writer = 1'b1;
        ring_writer_base |= ring_base[p];
      end
    end
    ring_frontier_o = ring_writer ? ring_vpos_t'(ring_writer_base) : ring_rsv_i;
  end

  // head writer of each scheduled queue
  always_comb begin
    head_status_o = '0;
    for (int unsigned d = 0; d < NumPorts; d++) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (head_of[d][p]) begin
          head_status_o[d].valid = 1'b1;
          head_status_o[d].base |= sched_base[p];
          head_status_o[d].done |= sched_done[p];
          if (sched_done[p]) begin
            head_status_o[d].final_hdr |= final_hdr_i[p];
          end
          head_status_o[d].age |= age_i[p];
        end
      end
    end
  end

  // the AND-OR merges above take at most one selected entry
  for (genvar q = 0; q < NumQueues; q++) begin : g_check_queue
    `MTM_ASSERT(OneOldestPerQueue, $onehot0(oldest_of[q]))
    `MTM_ASSERT(ReleaseNotPastWriter,
                has_writer_o[q] |->
                vpos_t'(writer_base[q] - release_i[q]) <= vpos_t'(rsv_ptr_i[q] - release_i[q]))
  end

  `MTM_ASSERT(OneOldestRingFrame, $onehot0(ring_oldest))

  for (genvar d = 0; d < NumPorts; d++) begin : g_check_head
    `MTM_ASSERT(OneHeadWriter, $onehot0(head_of[d]))
  end

endmodule
