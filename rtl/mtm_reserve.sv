`include "mtm_assert.svh"

module mtm_reserve
  import mtm_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  sched_rsv_req_t [ NumPorts-1:0]                 sched_rsv_req_i,
    output sched_rsv_rsp_t [ NumPorts-1:0]                 sched_rsv_rsp_o,
    input  be_rsv_req_t    [ NumPorts-1:0]                 be_rsv_req_i,
    output logic           [ NumPorts-1:0]                 be_rsv_ack_o,
    output be_rsv_rsp_t    [ NumPorts-1:0]                 be_rsv_rsp_o,
    input  wr_req_t        [ NumPorts-1:0]                 wr_req_i,
    output logic           [ NumPorts-1:0]                 wr_gnt_o,
    output bank_cmd_t      [ NumPorts-1:0]                 wr_cmd_o,
    input  logic           [ NumBanks-1:0]                 rd_busy_i,
    output vpos_t          [NumQueues-1:0]                 frontier_o,
    output vpos_t          [NumQueues-1:0]                 rsv_ptr_o,
    output head_status_t   [ NumPorts-1:0]                 head_status_o,
    input  vpos_t          [NumQueues-1:0]                 release_i,
    input  pool_cfg_t                                      pool_cfg_i,
    input  be_read_evt_t   [ NumPorts-1:0]                 be_read_evt_i,
    input  logic           [ NumPorts-1:0]                 be_idle_i,
    output detour_t        [ NumPorts-1:0][MaxDetours-1:0] be_detour_o,
    output logic           [ NumPorts-1:0]                 be_idle_return_o,
    input  logic                                           pool_free_valid_i,
    input  seg_t                                           pool_free_seg_i,
    input  seg_count_t     [ NumPorts-1:0]                 pool_held_i,
    output logic                                           pool_grant_o,
    output port_t                                          pool_grant_port_o,
    output logic                                           pool_link_set_o,
    output seg_t                                           pool_link_seg_o,
    output link_t                                          pool_link_o,
    output logic           [ NumPorts-1:0]                 pool_idle_free_o,
    output seg_t           [ NumPorts-1:0]                 pool_idle_seg_o,
    input  portmap_t                                       egress_en_i,
    input  ring_size_e                                     ring_size_i,
    input  ring_vpos_t                                     ring_rsv_i,
    input  ring_vpos_t                                     ring_room_i,
    input  logic                                           desc_free_i,
    input  desc_t                                          desc_next_i,
    input  logic                                           rsv_hold_i,
    output logic                                           rsv_busy_o,
    output ring_alloc_t                                    ring_alloc_o,
    output portmap_t                                       ref_return_o,
    output seg_t           [ NumPorts-1:0]                 ref_return_seg_o,
    output portmap_t                                       mc_drop_o,
    output ring_vpos_t                                     ring_frontier_o,
    output bank_cmd_t      [ NumPorts-1:0]                 ref_wr_cmd_o,
    output word_t          [ NumPorts-1:0]                 ref_wr_data_o
);

  localparam age_t AgeMax = '1;
  localparam int unsigned Writers = 2 * NumPorts;

  // the ring port sum, the segment shift and the direct indexing by port need these layouts
  if ((NumPorts & (NumPorts - 1)) != 0) begin : g_ports_check
    $error("NumPorts must be a power of two");
  end

  if (PoolSegBanks != (1 << PoolSegShift)) begin : g_seg_check
    $error("PoolSegBanks must be a power of two");
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_layout_check
    localparam ctx_t BeCtx = ctx_of(ClassBestEffort, port_t'(p));
    localparam queue_t BeQueue = queue_of(ClassBestEffort, port_t'(p));
    localparam ctx_t SchedCtx = ctx_of(ClassScheduled, port_t'(p));
    localparam queue_t SchedQueue = queue_of(ClassScheduled, port_t'(p));

    if (BeCtx != ctx_t'(p) || BeQueue != queue_t'(p) || SchedCtx != ctx_t'(NumPorts + p) ||
        SchedQueue != queue_t'(NumPorts + p))
    begin : g_index
      $error("best-effort contexts and queues must come first, in port order");
    end
  end

  // context state, indexed by ctx_of()
  logic      [NumContexts-1:0]              active_d;
  logic      [NumContexts-1:0]              active_q;
  logic      [NumContexts-1:0]              done_d;
  logic      [NumContexts-1:0]              done_q;
  port_t     [NumContexts-1:0]              dest_d;
  port_t     [NumContexts-1:0]              dest_q;
  vpos_t     [NumContexts-1:0]              base_d;
  vpos_t     [NumContexts-1:0]              base_q;
  vpos_t     [NumContexts-1:0]              next_d;
  vpos_t     [NumContexts-1:0]              next_q;
  vpos_t     [NumContexts-1:0]              end_d;
  vpos_t     [NumContexts-1:0]              end_q;

  // scheduled contexts only, indexed by ingress port
  header_t   [   NumPorts-1:0]              final_hdr_d;
  header_t   [   NumPorts-1:0]              final_hdr_q;
  age_t      [   NumPorts-1:0]              age_d;
  age_t      [   NumPorts-1:0]              age_q;

  // best-effort contexts only, indexed by ingress port
  run_t      [   NumPorts-1:0]              first_run_d;
  run_t      [   NumPorts-1:0]              first_run_q;
  rsv_t      [   NumPorts-1:0]              split_d;
  rsv_t      [   NumPorts-1:0]              split_q;
  run_t      [   NumPorts-1:0]              second_run_d;
  run_t      [   NumPorts-1:0]              second_run_q;
  bank_cmd_t [   NumPorts-1:0]              be_word_d;
  bank_cmd_t [   NumPorts-1:0]              be_word_q;
  bank_cmd_t [   NumPorts-1:0]              be_following;
  logic      [   NumPorts-1:0]              ring_d;
  logic      [   NumPorts-1:0]              ring_q;

  // pending reference of each best-effort queue
  portmap_t                                 ref_pending_d;
  portmap_t                                 ref_pending_q;
  vpos_t     [   NumPorts-1:0]              ref_vpos_d;
  vpos_t     [   NumPorts-1:0]              ref_vpos_q;
  bank_cmd_t [   NumPorts-1:0]              ref_cmd_d;
  bank_cmd_t [   NumPorts-1:0]              ref_cmd_q;
  word_t     [   NumPorts-1:0]              ref_data_d;
  word_t     [   NumPorts-1:0]              ref_data_q;

  vpos_t     [  NumQueues-1:0]              rsv_ptr_d;
  vpos_t     [  NumQueues-1:0]              rsv_ptr_q;

  logic      [    NumAged-1:0][NumAged-1:0] older;
  logic      [    NumAged-1:0]              aged_new;
  logic      [NumContexts-1:0]              created;
  port_t     [NumContexts-1:0]              created_dest;
  vpos_t     [NumContexts-1:0]              created_base;
  vpos_t     [NumContexts-1:0]              created_end;

  // scheduled reservation
  logic      [   NumPorts-1:0]              sched_free;
  vpos_t     [   NumPorts-1:0]              sched_rsv_ptr;
  vpos_t     [   NumPorts-1:0]              sched_release;
  logic      [   NumPorts-1:0]              sched_accept;
  port_t     [   NumPorts-1:0]              sched_dest;
  vpos_t     [   NumPorts-1:0]              sched_base;
  vpos_t     [   NumPorts-1:0]              sched_end;
  vpos_t     [   NumPorts-1:0]              sched_rsv_ptr_next;

  // best-effort reservation
  vpos_t     [   NumPorts-1:0]              be_rsv_ptr;
  vpos_t     [   NumPorts-1:0]              be_release;
  logic                                     be_commit;
  port_t                                    be_commit_port;
  port_t                                    be_commit_dest;
  vpos_t                                    be_commit_base;
  vpos_t                                    be_commit_end;
  run_t                                     be_commit_first;
  rsv_t                                     be_commit_split;
  run_t                                     be_commit_second;
  logic                                     be_commit_ring;
  portmap_t                                 ref_commit;
  bank_cmd_t [   NumPorts-1:0]              ref_place;
  word_t                                    ref_word_new;
  logic      [   NumPorts-1:0]              be_writer;

  // writes
  ctx_t      [   NumPorts-1:0]              wr_ctx;
  queue_t    [   NumPorts-1:0]              wr_queue;
  vpos_t     [   NumPorts-1:0]              wr_vpos;
  bank_cmd_t [   NumPorts-1:0]              wr_place;
  logic      [   NumPorts-1:0]              wr_live;
  logic      [   NumPorts-1:0]              wr_ring;
  logic      [    Writers-1:0]              writer_live;
  bank_t     [    Writers-1:0]              writer_bank;
  aged_t     [    Writers-1:0]              writer_entry;
  logic      [    Writers-1:0][Writers-1:0] writer_older;
  logic      [    Writers-1:0]              writer_grant;
  logic      [   NumPorts-1:0]              wr_grant;
  portmap_t                                 ref_grant;
  logic      [NumContexts-1:0]              ctx_grant;

  // frontier
  logic      [  NumQueues-1:0]              has_writer;

  function automatic class_e class_of(int unsigned ctx);
    return (ctx >= NumPorts) ? ClassScheduled : ClassBestEffort;
  endfunction

  function automatic port_t port_of(int unsigned ctx);
    return port_t'(ctx % NumPorts);
  endfunction

  // ring banks sit at the top of the array
  function automatic logic in_ring(ring_size_e size, bank_t bank);
    return int'(bank) >= NumBanks - int'(ring_banks(size));
  endfunction

  // best-effort room, the fixed segment and the pool segments held
  function automatic int room_limit(seg_count_t held);
    return SegWords + PoolSegWords * int'(held);
  endfunction

  // word placement in the two runs of a best-effort frame
  function automatic bank_cmd_t frame_place(port_t dest, run_t first, rsv_t split, run_t second,
                                            vpos_t base, vpos_t vpos);
    vpos_t offset;
    run_t  run;
    offset = vpos - base;
    run = int'(offset) < int'(split) ? first : second;
    return run_place(queue_of(ClassBestEffort, dest), run, vpos);
  endfunction

  // reservation paths
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      sched_free[p] = !active_q[ctx_of(ClassScheduled, port_t'(p))] ||
          done_q[ctx_of(ClassScheduled, port_t'(p))];
      sched_rsv_ptr[p] = rsv_ptr_q[queue_of(ClassScheduled, port_t'(p))];
      sched_release[p] = release_i[queue_of(ClassScheduled, port_t'(p))];
      be_rsv_ptr[p] = rsv_ptr_q[queue_of(ClassBestEffort, port_t'(p))];
      be_release[p] = release_i[queue_of(ClassBestEffort, port_t'(p))];
      be_writer[p] = has_writer[queue_of(ClassBestEffort, port_t'(p))];
    end
  end

  mtm_reserve_sched u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sched_rsv_req_i(sched_rsv_req_i),
      .sched_rsv_rsp_o(sched_rsv_rsp_o),
      .ctx_free_i     (sched_free),
      .release_i      (sched_release),
      .rsv_ptr_i      (sched_rsv_ptr),
      .accept_o       (sched_accept),
      .dest_o         (sched_dest),
      .base_o         (sched_base),
      .end_o          (sched_end),
      .rsv_ptr_o      (sched_rsv_ptr_next)
  );

  mtm_reserve_be u_be (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .be_rsv_req_i     (be_rsv_req_i),
      .be_rsv_ack_o     (be_rsv_ack_o),
      .be_rsv_rsp_o     (be_rsv_rsp_o),
      .rsv_ptr_i        (be_rsv_ptr),
      .release_i        (be_release),
      .writer_i         (be_writer),
      .pool_cfg_i       (pool_cfg_i),
      .read_evt_i       (be_read_evt_i),
      .idle_i           (be_idle_i),
      .detour_o         (be_detour_o),
      .idle_return_o    (be_idle_return_o),
      .pool_free_valid_i(pool_free_valid_i),
      .pool_free_seg_i  (pool_free_seg_i),
      .pool_held_i      (pool_held_i),
      .pool_grant_o     (pool_grant_o),
      .pool_grant_port_o(pool_grant_port_o),
      .pool_link_set_o  (pool_link_set_o),
      .pool_link_seg_o  (pool_link_seg_o),
      .pool_link_o      (pool_link_o),
      .pool_idle_free_o (pool_idle_free_o),
      .pool_idle_seg_o  (pool_idle_seg_o),
      .egress_en_i      (egress_en_i),
      .ring_size_i      (ring_size_i),
      .ring_rsv_i       (ring_rsv_i),
      .ring_room_i      (ring_room_i),
      .desc_free_i      (desc_free_i),
      .desc_next_i      (desc_next_i),
      .rsv_hold_i       (rsv_hold_i),
      .rsv_busy_o       (rsv_busy_o),
      .ref_pending_i    (ref_pending_q),
      .ring_alloc_o     (ring_alloc_o),
      .ref_return_o     (ref_return_o),
      .ref_return_seg_o (ref_return_seg_o),
      .mc_drop_o        (mc_drop_o),
      .commit_o         (be_commit),
      .commit_port_o    (be_commit_port),
      .commit_dest_o    (be_commit_dest),
      .commit_base_o    (be_commit_base),
      .commit_end_o     (be_commit_end),
      .commit_first_o   (be_commit_first),
      .commit_split_o   (be_commit_split),
      .commit_second_o  (be_commit_second),
      .commit_ring_o    (be_commit_ring),
      .ref_commit_o     (ref_commit),
      .ref_place_o      (ref_place),
      .ref_word_o       (ref_word_new)
  );

  // new contexts and pointers
  always_comb begin
    created = '0;
    created_dest = '0;
    created_base = '0;
    created_end = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      created[ctx_of(ClassScheduled, port_t'(p))] = sched_accept[p];
      created_dest[ctx_of(ClassScheduled, port_t'(p))] = sched_dest[p];
      created_base[ctx_of(ClassScheduled, port_t'(p))] = sched_base[p];
      created_end[ctx_of(ClassScheduled, port_t'(p))] = sched_end[p];
      created[ctx_of(ClassBestEffort, port_t'(p))] = be_commit && be_commit_port == port_t'(p);
      created_dest[ctx_of(ClassBestEffort, port_t'(p))] = be_commit_dest;
      created_base[ctx_of(ClassBestEffort, port_t'(p))] = be_commit_base;
      created_end[ctx_of(ClassBestEffort, port_t'(p))] = be_commit_end;
    end

    for (int unsigned d = 0; d < NumPorts; d++) begin
      rsv_ptr_d[queue_of(ClassScheduled, port_t'(d))] = sched_rsv_ptr_next[d];
      if (be_commit && !be_commit_ring && be_commit_dest == port_t'(d)) begin
        rsv_ptr_d[queue_of(ClassBestEffort, port_t'(d))] = be_commit_end;
      end else if (ref_commit[d]) begin
        rsv_ptr_d[queue_of(ClassBestEffort, port_t'(d))] =
            rsv_ptr_q[queue_of(ClassBestEffort, port_t'(d))] + vpos_t'(1);
      end else begin
        rsv_ptr_d[queue_of(ClassBestEffort, port_t'(d))] =
            rsv_ptr_q[queue_of(ClassBestEffort, port_t'(d))];
      end
    end
  end

  assign aged_new = {ref_commit, created};

  mtm_reserve_age #(
      .Entries(NumAged)
  ) u_age (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .new_i  (aged_new),
      .older_o(older)
  );

  // write requests
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      wr_ctx[p] = ctx_of(wr_req_i[p].cls, port_t'(p));
      wr_queue[p] = queue_of(wr_req_i[p].cls, dest_q[wr_ctx[p]]);
      wr_vpos[p] = wr_req_i[p].rewrite ? base_q[wr_ctx[p]] : next_q[wr_ctx[p]];
      wr_live[p] = wr_req_i[p].valid && active_q[wr_ctx[p]] && !done_q[wr_ctx[p]] &&
          (wr_req_i[p].rewrite || next_q[wr_ctx[p]] != end_q[wr_ctx[p]]);
      wr_ring[p] = wr_req_i[p].cls == ClassBestEffort && ring_q[p];
      if (wr_req_i[p].cls == ClassBestEffort) begin
        wr_place[p] = be_word_q[p];
      end else begin
        wr_place[p] = run_place(wr_queue[p], '0, wr_vpos[p]);
      end
    end

    // ingress writers, then the reference writers
    for (int unsigned p = 0; p < NumPorts; p++) begin
      writer_live[p] = wr_live[p];
      writer_bank[p] = wr_place[p].bank;
      writer_entry[p] = aged_t'(wr_ctx[p]);
      writer_live[NumPorts+p] = ref_pending_q[p];
      writer_bank[NumPorts+p] = ref_cmd_q[p].bank;
      writer_entry[NumPorts+p] = aged_t'(NumContexts + p);
    end
    for (int unsigned w = 0; w < Writers; w++) begin
      for (int unsigned o = 0; o < Writers; o++) begin
        writer_older[o][w] = older[writer_entry[o]][writer_entry[w]];
      end
    end
  end

  mtm_reserve_arb #(
      .Writers(Writers)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .live_i   (writer_live),
      .bank_i   (writer_bank),
      .older_i  (writer_older),
      .rd_busy_i(rd_busy_i),
      .grant_o  (writer_grant)
  );

  assign wr_grant  = writer_grant[NumPorts-1:0];
  assign ref_grant = writer_grant[Writers-1:NumPorts];

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      wr_cmd_o[p] = wr_grant[p] ? wr_place[p] : '0;
      ref_wr_cmd_o[p] = ref_grant[p] ? ref_cmd_q[p] : '0;
      ref_wr_data_o[p] = ref_data_q[p];
    end
    for (int unsigned c = 0; c < NumContexts; c++) begin
      ctx_grant[c] = wr_grant[port_of(c)] && wr_req_i[port_of(c)].cls == class_of(c);
    end
  end

  assign wr_gnt_o = wr_grant;

  // context update
  always_comb begin
    active_d = active_q;
    done_d = done_q;
    dest_d = dest_q;
    base_d = base_q;
    next_d = next_q;
    end_d = end_q;
    final_hdr_d = final_hdr_q;
    age_d = age_q;
    first_run_d = first_run_q;
    split_d = split_q;
    second_run_d = second_run_q;
    be_word_d = be_word_q;
    ring_d = ring_q;
    ref_pending_d = ref_pending_q & ~ref_grant;
    ref_vpos_d = ref_vpos_q;
    ref_cmd_d = ref_cmd_q;
    ref_data_d = ref_data_q;

    for (int unsigned c = 0; c < NumContexts; c++) begin
      if (done_q[c]) begin
        active_d[c] = 1'b0;
        done_d[c]   = 1'b0;
      end

      if (ctx_grant[c]) begin
        // the done cycle shows the whole reservation as written, so an egress that finishes the
        // frame in that cycle never releases past the frontier
        if (wr_req_i[port_of(c)].rewrite) begin
          done_d[c] = 1'b1;
          next_d[c] = end_q[c];
        end else begin
          next_d[c] = next_q[c] + vpos_t'(1);
          if (class_of(c) == ClassBestEffort && wr_req_i[port_of(c)].last) begin
            active_d[c] = 1'b0;
          end
        end
      end

      if (created[c]) begin
        active_d[c] = 1'b1;
        done_d[c] = 1'b0;
        dest_d[c] = created_dest[c];
        base_d[c] = created_base[c];
        next_d[c] = created_base[c];
        end_d[c] = created_end[c];
      end
    end

    // a best-effort write finds its bank and row in a register, placed when the word before it
    // was granted, to keep the run select off the path to the bank arbitration
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (ring_q[p]) begin
        be_following[p] = ring_place(ring_size_i, ring_vpos_t'(next_q[p] + vpos_t'(1)));
      end else begin
        be_following[p] = frame_place(dest_q[p], first_run_q[p], split_q[p], second_run_q[p],
                                      base_q[p], next_q[p] + vpos_t'(1));
      end
      if (ctx_grant[ctx_of(ClassBestEffort, port_t'(p))]) begin
        be_word_d[p] = be_following[p];
      end
      if (created[ctx_of(ClassBestEffort, port_t'(p))]) begin
        first_run_d[p] = be_commit_first;
        split_d[p] = be_commit_split;
        second_run_d[p] = be_commit_second;
        ring_d[p] = be_commit_ring;
        if (be_commit_ring) begin
          be_word_d[p] = ring_place(ring_size_i, ring_vpos_t'(be_commit_base));
        end else begin
          be_word_d[p] = frame_place(
            be_commit_dest,
            be_commit_first,
            be_commit_split,
            be_commit_second,
            be_commit_base,
            be_commit_base
          );
        end
      end

      // a reference is placed at its queue's reservation position in the decision cycle
      if (ref_commit[p]) begin
        ref_pending_d[p] = 1'b1;
        ref_vpos_d[p] = rsv_ptr_q[queue_of(ClassBestEffort, port_t'(p))];
        ref_cmd_d[p] = ref_place[p];
        ref_data_d[p] = ref_word_new;
      end
      if (ctx_grant[ctx_of(ClassScheduled, port_t'(p))] && wr_req_i[p].rewrite) begin
        final_hdr_d[p] = header_t'(wr_req_i[p].data);
      end
      if (created[ctx_of(ClassScheduled, port_t'(p))]) begin
        age_d[p] = '0;
      end else if (active_q[ctx_of(ClassScheduled, port_t'(p))] && age_q[p] != AgeMax) begin
        age_d[p] = age_q[p] + age_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      done_q <= '0;
      dest_q <= '0;
      base_q <= '0;
      next_q <= '0;
      end_q <= '0;
      final_hdr_q <= '0;
      age_q <= '0;
      first_run_q <= '0;
      split_q <= '0;
      second_run_q <= '0;
      be_word_q <= '0;
      ring_q <= '0;
      ref_pending_q <= '0;
      ref_vpos_q <= '0;
      ref_cmd_q <= '0;
      ref_data_q <= '0;
      rsv_ptr_q <= '0;
    end else begin
      active_q <= active_d;
      done_q <= done_d;
      dest_q <= dest_d;
      base_q <= base_d;
      next_q <= next_d;
      end_q <= end_d;
      final_hdr_q <= final_hdr_d;
      age_q <= age_d;
      first_run_q <= first_run_d;
      split_q <= split_d;
      second_run_q <= second_run_d;
      be_word_q <= be_word_d;
      ring_q <= ring_d;
      ref_pending_q <= ref_pending_d;
      ref_vpos_q <= ref_vpos_d;
      ref_cmd_q <= ref_cmd_d;
      ref_data_q <= ref_data_d;
      rsv_ptr_q <= rsv_ptr_d;
    end
  end

  mtm_reserve_frontier u_frontier (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .older_i        (older),
      .active_i       (active_q),
      .done_i         (done_q),
      .dest_i         (dest_q),
      .created_dest_i (created_dest),
      .base_i         (base_q),
      .next_i         (next_q),
      .ring_i         (ring_q),
      .final_hdr_i    (final_hdr_q),
      .age_i          (age_q),
      .ref_pending_i  (ref_pending_q),
      .ref_vpos_i     (ref_vpos_q),
      .rsv_ptr_i      (rsv_ptr_q),
      .release_i      (release_i),
      .ring_rsv_i     (ring_rsv_i),
      .has_writer_o   (has_writer),
      .frontier_o     (frontier_o),
      .ring_frontier_o(ring_frontier_o),
      .head_status_o  (head_status_o)
  );

  assign rsv_ptr_o = rsv_ptr_q;

  // assertions
  `MTM_ASSERT_KNOWN(GrantKnown, wr_gnt_o)
  `MTM_ASSERT_KNOWN(AckKnown, be_rsv_ack_o)
  `MTM_ASSERT_KNOWN(FrontierKnown, frontier_o)
  `MTM_ASSERT(NewBestEffortContextFree, be_commit |-> !active_q[ctx_of(ClassBestEffort,
                                                                       be_commit_port)])

  for (genvar c = 0; c < NumContexts; c++) begin : gen_check_context
    `MTM_ASSERT(DoneEndsContext, done_q[c] && !created[c] |=> !active_q[c])
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_port
    `MTM_ASSERT(NewScheduledContextFree,
                sched_accept[p] |-> !active_q[ctx_of(ClassScheduled, port_t'(p))])
    `MTM_ASSERT(GrantOnlyActive,
                wr_gnt_o[p] |-> wr_req_i[p].valid && active_q[wr_ctx[p]] && !done_q[wr_ctx[p]])
    `MTM_ASSERT(WriteInsideReservation,
                wr_req_i[p].valid && active_q[wr_ctx[p]] && !done_q[wr_ctx[p]] &&
                !wr_req_i[p].rewrite |-> next_q[wr_ctx[p]] != end_q[wr_ctx[p]])
    `MTM_ASSERT(NoBestEffortRewrite,
                wr_req_i[p].valid && wr_req_i[p].cls == ClassBestEffort |-> !wr_req_i[p].rewrite)
    `MTM_ASSERT(PoolBankOnlyBestEffort,
                wr_gnt_o[p] && wr_cmd_o[p].bank >= bank_t'(NumFixedBanks) |->
                wr_req_i[p].cls == ClassBestEffort)
    `MTM_ASSERT(WriteFromReleaseOn,
                wr_gnt_o[p] && !wr_ring[p] |->
                vpos_t'(wr_vpos[p] - release_i[wr_queue[p]]) <
                vpos_t'(rsv_ptr_q[wr_queue[p]] - release_i[wr_queue[p]]))
    `MTM_ASSERT(RingWriteInRing,
                wr_gnt_o[p] && wr_ring[p] |-> in_ring(ring_size_i, wr_cmd_o[p].bank))
    `MTM_ASSERT(
        RingWriteBeforeRsvPtr,
        wr_gnt_o[p] && wr_ring[p] |-> ring_vpos_t'(ring_rsv_i - ring_vpos_t'(wr_vpos[p])) != '0)
    `MTM_ASSERT(OnePendingReference, ref_commit[p] |-> !ref_pending_q[p])
    `MTM_ASSERT(ReferenceFromReleaseOn,
                ref_pending_q[p] |->
                vpos_t'(ref_vpos_q[p] - release_i[p]) < vpos_t'(rsv_ptr_q[p] - release_i[p]))
    `MTM_ASSERT(ReferenceInOwnBanks,
                ref_pending_q[p] && ref_cmd_q[p].bank < bank_t'(NumFixedBanks) |->
                ref_cmd_q[p].bank >> FixedShift == bank_t'(p))
    `MTM_ASSERT(ReferenceWordKnown, ref_pending_q[p] |-> !$isunknown({ref_cmd_q[p], ref_data_q[p]}))
  end

  logic ring_writing;
  assign ring_writing = |(ring_q & active_q[NumPorts-1:0]);
  `MTM_ASSERT(RingSizeSteadyWhileWriting, ring_writing |=> $stable(ring_size_i))

  for (genvar q = 0; q < NumQueues; q++) begin : gen_check_queue
    if (q < NumPorts) begin : gen_best_effort
      `MTM_ASSERT(RoomNeverNegative, int'(vpos_t'(rsv_ptr_q[q] - release_i[q])) <= room_limit(
                  pool_held_i[q]))
    end else begin : gen_scheduled
      `MTM_ASSERT(RoomNeverNegative, vpos_t'(rsv_ptr_q[q] - release_i[q]) <= vpos_t'(SegWords))
    end
    `MTM_ASSERT(FrontierNotPastRsvPtr,
                vpos_t'(rsv_ptr_q[q] - frontier_o[q]) <= vpos_t'(rsv_ptr_q[q] - release_i[q]))
    `MTM_ASSERT(ReleaseNotPastFrontier,
                vpos_t'(frontier_o[q] - release_i[q]) <= vpos_t'(rsv_ptr_q[q] - release_i[q]))
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_place
    bank_cmd_t frame_word;
    bank_cmd_t ring_word;

    assign frame_word = frame_place(
        dest_q[p], first_run_q[p], split_q[p], second_run_q[p], base_q[p], wr_vpos[p]
    );
    assign ring_word = ring_place(ring_size_i, ring_vpos_t'(wr_vpos[p]));

    `MTM_ASSERT(BestEffortWordPlaced,
                wr_live[p] && wr_req_i[p].cls == ClassBestEffort && !ring_q[p] |->
                be_word_q[p] == frame_word)
    `MTM_ASSERT(RingWordPlaced, wr_live[p] && wr_ring[p] |-> be_word_q[p] == ring_word)
  end

endmodule
