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
    input  logic         [NumContexts-1:0]              created_i,
    input  port_t        [NumContexts-1:0]              created_dest_i,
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

  // destination compares, held in registers
  portmap_t [NumContexts-1:0]                  dest_map_d;
  portmap_t [NumContexts-1:0]                  dest_map_q;
  logic     [NumContexts-1:0][NumContexts-1:0] same_dest;

  // entries of the age matrix
  logic     [    NumAged-1:0]                  entry_valid;
  logic     [    NumAged-1:0][    NumAged-1:0] same_queue;
  logic     [    NumAged-1:0][  NumQueues-1:0] member;
  vpos_t    [    NumAged-1:0]                  entry_next;
  vpos_t    [    NumAged-1:0]                  entry_base;
  logic     [    NumAged-1:0]                  oldest;
  logic     [  NumQueues-1:0][    NumAged-1:0] oldest_of;
  vpos_t    [  NumQueues-1:0]                  writer_next;
  vpos_t    [  NumQueues-1:0]                  writer_base;

  // best-effort contexts on the ring, by ingress port
  logic     [   NumPorts-1:0]                  ring_active;
  vpos_t    [   NumPorts-1:0]                  ring_base;
  logic     [   NumPorts-1:0][   NumPorts-1:0] ring_older;
  logic     [   NumPorts-1:0]                  ring_oldest;
  logic                                        ring_writer;
  vpos_t                                       ring_writer_base;

  // scheduled contexts, by ingress port
  logic     [   NumPorts-1:0][   NumPorts-1:0] head_of;
  vpos_t    [   NumPorts-1:0]                  sched_base;
  logic     [   NumPorts-1:0]                  sched_done;

  // The destination compares of the oldest-write search are kept in registers, set from the
  // created contexts, so that the search starts from flops instead of comparing dest_i. A context
  // changes its destination only when it is created.
  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      dest_map_d[c] = created_i[c] ? portmap_t'(1) << created_dest_i[c] : dest_map_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dest_map_q <= {NumContexts{portmap_t'(1)}};
    end else begin
      dest_map_q <= dest_map_d;
    end
  end

  for (genvar c = 0; c < NumContexts; c++) begin : g_dest_row
    assign same_dest[c][c] = 1'b1;

    for (genvar o = c + 1; o < NumContexts; o++) begin : g_dest_column
      // only contexts of one class share a queue
      if ((c < NumPorts) == (o < NumPorts)) begin : g_same_class
        logic same_d;
        logic same_q;

        // the created select comes last, to keep the compares off the reservation paths
        always_comb begin
          if (created_i[c] && created_i[o]) begin
            same_d = created_dest_i[c] == created_dest_i[o];
          end else if (created_i[c]) begin
            same_d = created_dest_i[c] == dest_i[o];
          end else if (created_i[o]) begin
            same_d = dest_i[c] == created_dest_i[o];
          end else begin
            same_d = same_q;
          end
        end

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            same_q <= 1'b1;
          end else begin
            same_q <= same_d;
          end
        end

        assign same_dest[c][o] = same_q;
        assign same_dest[o][c] = same_q;

        `MTM_ASSERT(SameDestRegistered, same_q == (dest_i[c] == dest_i[o]))
      end else begin : g_other_class
        assign same_dest[c][o] = 1'b0;
        assign same_dest[o][c] = 1'b0;
      end
    end

    `MTM_ASSERT(DestMapRegistered, dest_map_q[c] == portmap_t'(1) << dest_i[c])
  end

  // entry table, the contexts and then the pending reference of each best-effort queue
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    localparam int unsigned BeCtx = int'(ctx_of(ClassBestEffort, port_t'(p)));
    localparam int unsigned SchedCtx = int'(ctx_of(ClassScheduled, port_t'(p)));
    localparam int unsigned RefEntry = NumContexts + p;

    assign entry_valid[BeCtx] = active_i[BeCtx] && !ring_i[p];
    assign entry_next[BeCtx] = next_i[BeCtx];
    assign entry_base[BeCtx] = base_i[BeCtx];

    assign entry_valid[SchedCtx] = active_i[SchedCtx];
    assign entry_next[SchedCtx] = next_i[SchedCtx];
    assign entry_base[SchedCtx] = base_i[SchedCtx];

    assign entry_valid[RefEntry] = ref_pending_i[p];
    assign entry_next[RefEntry] = ref_vpos_i[p];
    assign entry_base[RefEntry] = ref_vpos_i[p];

    assign ring_active[p] = active_i[BeCtx] && ring_i[p];
    assign ring_base[p] = base_i[BeCtx];
    assign sched_base[p] = base_i[SchedCtx];
    assign sched_done[p] = done_i[SchedCtx];
  end

  // queue of every entry and the same-queue pairs, from the registered compares
  always_comb begin
    member = '0;
    same_queue = '0;
    for (int unsigned e = 0; e < NumContexts; e++) begin
      for (int unsigned o = 0; o < NumContexts; o++) begin
        same_queue[o][e] = same_dest[o][e];
      end
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      int unsigned be_ctx;
      int unsigned sched_ctx;
      int unsigned ref_entry;
      be_ctx = int'(ctx_of(ClassBestEffort, port_t'(p)));
      sched_ctx = int'(ctx_of(ClassScheduled, port_t'(p)));
      ref_entry = NumContexts + p;
      for (int unsigned d = 0; d < NumPorts; d++) begin
        int unsigned writer;
        writer = int'(ctx_of(ClassBestEffort, port_t'(d)));
        member[be_ctx][queue_of(ClassBestEffort, port_t'(d))] = dest_map_q[be_ctx][d];
        member[sched_ctx][queue_of(ClassScheduled, port_t'(d))] = dest_map_q[sched_ctx][d];
        same_queue[ref_entry][writer] = dest_map_q[writer][p];
        same_queue[writer][ref_entry] = dest_map_q[writer][p];
      end
      member[ref_entry][queue_of(ClassBestEffort, port_t'(p))] = 1'b1;
      same_queue[ref_entry][ref_entry] = 1'b1;
    end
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
        if (o != e && entry_valid[o] && same_queue[o][e] && older_i[o][e]) begin
          oldest[e] = 1'b0;
        end
      end
    end

    // One AND-OR per queue, so that no entry waits on the entries before it. A queue with any
    // outstanding write has exactly one oldest, because the age order is total, so its writer
    // flag skips the search.
    has_writer_o = '0;
    writer_next  = '0;
    writer_base  = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned e = 0; e < NumAged; e++) begin
        oldest_of[q][e] = oldest[e] && member[e][q];
        has_writer_o[q] |= entry_valid[e] && member[e][q];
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
    `MTM_ASSERT(WriterHasOldest, has_writer_o[q] == (|oldest_of[q]))
    `MTM_ASSERT(ReleaseNotPastWriter,
                has_writer_o[q] |->
                vpos_t'(writer_base[q] - release_i[q]) <= vpos_t'(rsv_ptr_i[q] - release_i[q]))
  end

  `MTM_ASSERT(OneOldestRingFrame, $onehot0(ring_oldest))

  for (genvar d = 0; d < NumPorts; d++) begin : g_check_head
    `MTM_ASSERT(OneHeadWriter, $onehot0(head_of[d]))
  end

endmodule
