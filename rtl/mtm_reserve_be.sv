`include "mtm_assert.svh"

module mtm_reserve_be
  import mtm_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  be_rsv_req_t  [NumPorts-1:0]                 be_rsv_req_i,
    output logic         [NumPorts-1:0]                 be_rsv_ack_o,
    output be_rsv_rsp_t  [NumPorts-1:0]                 be_rsv_rsp_o,
    input  vpos_t        [NumPorts-1:0]                 rsv_ptr_i,
    input  vpos_t        [NumPorts-1:0]                 release_i,
    input  logic         [NumPorts-1:0]                 writer_i,
    input  pool_cfg_t                                   pool_cfg_i,
    input  be_read_evt_t [NumPorts-1:0]                 read_evt_i,
    input  logic         [NumPorts-1:0]                 idle_i,
    output detour_t      [NumPorts-1:0][MaxDetours-1:0] detour_o,
    output logic         [NumPorts-1:0]                 idle_return_o,
    input  logic                                        pool_free_valid_i,
    input  seg_t                                        pool_free_seg_i,
    input  seg_count_t   [NumPorts-1:0]                 pool_held_i,
    output logic                                        pool_grant_o,
    output port_t                                       pool_grant_port_o,
    output logic                                        pool_link_set_o,
    output seg_t                                        pool_link_seg_o,
    output link_t                                       pool_link_o,
    output logic         [NumPorts-1:0]                 pool_idle_free_o,
    output seg_t         [NumPorts-1:0]                 pool_idle_seg_o,
    input  portmap_t                                    egress_en_i,
    input  ring_size_e                                  ring_size_i,
    input  ring_vpos_t                                  ring_rsv_i,
    input  ring_vpos_t                                  ring_room_i,
    input  logic                                        desc_free_i,
    input  desc_t                                       desc_next_i,
    input  logic                                        rsv_hold_i,
    output logic                                        rsv_busy_o,
    input  portmap_t                                    ref_pending_i,
    output ring_alloc_t                                 ring_alloc_o,
    output portmap_t                                    ref_return_o,
    output seg_t         [NumPorts-1:0]                 ref_return_seg_o,
    output portmap_t                                    mc_drop_o,
    output logic                                        commit_o,
    output port_t                                       commit_port_o,
    output port_t                                       commit_dest_o,
    output vpos_t                                       commit_base_o,
    output vpos_t                                       commit_end_o,
    output run_t                                        commit_first_o,
    output rsv_t                                        commit_split_o,
    output run_t                                        commit_second_o,
    output logic                                        commit_ring_o,
    output portmap_t                                    ref_commit_o,
    output bank_cmd_t    [NumPorts-1:0]                 ref_place_o,
    output word_t                                       ref_word_o
);

  localparam int unsigned Latency = 3;
  localparam int unsigned OffsetW = PoolSegWordW + 1;
  localparam int unsigned FixedSegs = SegWords / PoolSegWords;
  localparam int unsigned LimitW = ThresholdW + SegCountW + 1;
  localparam int unsigned ScaleShift = ThresholdW - PoolSegWordW;
  localparam int unsigned CmpW = ((VposW + ScaleShift > LimitW) ? VposW + ScaleShift : LimitW) + 1;
  localparam int unsigned WordsW = (RsvW > FixCountW) ? RsvW : FixCountW;

  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [LimitW-1:0] limit_t;
  typedef logic [CmpW-1:0] cmp_t;
  typedef logic [MaxDetours-1:0] record_map_t;
  typedef logic [WordsW-1:0] words_t;

  // request taken in the arbitration cycle
  typedef struct packed {
    logic     valid;
    port_t    port;
    portmap_t dest;
    rsv_t     words;
  } take_t;

  // request with its destination decoded
  typedef struct packed {
    logic     valid;
    port_t    port;
    portmap_t dest;
    port_t    target;
    logic     unicast;
    logic     multicast;
    rsv_t     words;
  } check_t;

  // where the reservation position of a queue stands
  typedef struct packed {
    logic       in_pool;
    seg_t       seg;
    offset_t    offset;
    fix_count_t fix_count;
  } place_t;

  port_t                                      next_port_d;
  port_t                                      next_port_q;
  portmap_t                                   mc_inflight;
  logic        [NumPorts-1:0]                 eligible;
  logic        [NumPorts-1:0]                 ack;
  take_t                                      take_d;
  take_t                                      take_q;
  check_t                                     check_d;
  check_t                                     check_q;
  be_rsv_rsp_t [NumPorts-1:0]                 rsp_d;
  be_rsv_rsp_t [NumPorts-1:0]                 rsp_q;
  portmap_t                                   mc_drop_d;
  portmap_t                                   mc_drop_q;
  place_t      [NumPorts-1:0]                 place_d;
  place_t      [NumPorts-1:0]                 place_q;
  detour_t     [NumPorts-1:0][MaxDetours-1:0] detour_d;
  detour_t     [NumPorts-1:0][MaxDetours-1:0] detour_q;

  // queue figures, formed for every queue before the target is selected
  vpos_t       [NumPorts-1:0]                 used;
  limit_t      [NumPorts-1:0]                 limit;
  logic        [NumPorts-1:0]                 above;
  fix_count_t  [NumPorts-1:0]                 fixed_free;
  record_map_t [NumPorts-1:0]                 record_valid;
  record_map_t [NumPorts-1:0]                 record_slot;
  logic        [NumPorts-1:0]                 records_full;
  fix_count_t  [NumPorts-1:0]                 newest_return;
  logic        [NumPorts-1:0]                 later_records;
  logic        [NumPorts-1:0]                 idle_return;
  logic        [NumPorts-1:0]                 retire;

  // one-word reference placement, formed for every queue
  logic        [NumPorts-1:0]                 ref_fits;
  logic        [NumPorts-1:0]                 ref_to_return;
  logic        [NumPorts-1:0]                 ref_ok;
  place_t      [NumPorts-1:0]                 ref_next;
  bank_cmd_t   [NumPorts-1:0]                 ref_place;

  // decision
  place_t                                     place;
  vpos_t                                      rsv_ptr;
  logic                                       target_above;
  fix_count_t                                 target_free;
  logic                                       target_full;
  offset_t                                    seg_room;
  logic                                       fits_seg;
  words_t                                     first_words;
  words_t                                     need;
  logic                                       want_pool;
  logic                                       lend;
  logic                                       seg_free;
  logic                                       take_pool;
  logic                                       fits_fixed;
  logic                                       ok;
  rsv_status_e                                status;
  logic                                       detour;
  logic                                       continue_pool;
  logic                                       return_fixed;
  run_t                                       first_run;
  run_t                                       second_run;
  rsv_t                                       split;
  place_t                                     place_next;

  // multicast decision
  logic                                       ring_on;
  logic                                       ring_fits;
  portmap_t                                   accepted;
  logic                                       mc_ok;
  logic                                       mc_counted;

  // a multicast request waits while one of its queues holds a pending reference or is named by a
  // multicast request in the pipeline, and the round robin passes over it
  always_comb begin
    mc_inflight = '0;
    if (take_q.valid && take_q.dest != '0 &&
        (take_q.dest & (take_q.dest - portmap_t'(1))) != '0) begin
      mc_inflight |= take_q.dest;
    end
    if (check_q.valid && check_q.multicast) begin
      mc_inflight |= check_q.dest;
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      eligible[p] = be_rsv_req_i[p].valid && !rsv_hold_i;
      if ((be_rsv_req_i[p].dest & (be_rsv_req_i[p].dest - portmap_t'(1))) != '0 &&
          (be_rsv_req_i[p].dest & (ref_pending_i | mc_inflight)) != '0) begin
        eligible[p] = 1'b0;
      end
    end
  end

  // round-robin pick, starting at the port after the last one taken
  always_comb begin
    logic found;
    ack   = '0;
    found = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (!found && eligible[p] && port_t'(p) >= next_port_q) begin
        ack[p] = 1'b1;
        found  = 1'b1;
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (!found && eligible[p]) begin
        ack[p] = 1'b1;
        found  = 1'b1;
      end
    end

    take_d = '0;
    next_port_d = next_port_q;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (ack[p]) begin
        take_d.valid = 1'b1;
        take_d.port  = port_t'(p);
        take_d.dest  = be_rsv_req_i[p].dest;
        take_d.words = be_rsv_req_i[p].words;
        next_port_d  = port_t'((p + 1) % NumPorts);
      end
    end
  end

  // stage 1: decode the destination
  always_comb begin
    check_d = '0;
    check_d.valid = take_q.valid;
    check_d.port = take_q.port;
    check_d.dest = take_q.dest;
    check_d.unicast = take_q.dest != '0 && (take_q.dest & (take_q.dest - portmap_t'(1))) == '0;
    check_d.multicast = take_q.dest != '0 && !check_d.unicast;
    check_d.words = take_q.words;
    for (int unsigned d = 0; d < NumPorts; d++) begin
      if (take_q.dest[d]) begin
        check_d.target = port_t'(d);
      end
    end
  end

  // queue figures from the current state, so stage 2 needs no forwarding
  // the threshold product is formed per queue to keep the multiply off the target select
  // capacity is counted in pool segments, the fixed segment as FixedSegs of them
  always_comb begin
    for (int unsigned q = 0; q < NumPorts; q++) begin
      used[q] = rsv_ptr_i[q] - release_i[q];
      limit[q] = limit_t'(pool_cfg_i.threshold) * (limit_t'(pool_held_i[q]) + limit_t'(FixedSegs));
      above[q] = (cmp_t'(used[q]) << ScaleShift) > cmp_t'(limit[q]);
      fixed_free[q] = fix_count_t'(SegWords) - (place_q[q].fix_count - read_evt_i[q].fixed_release);
      newest_return[q] = '0;
      later_records[q] = 1'b0;
      for (int unsigned r = 0; r < MaxDetours; r++) begin
        record_valid[q][r] = detour_q[q][r].valid;
        if (detour_q[q][r].valid) begin
          newest_return[q] = detour_q[q][r].ret_count;
        end
        if (r > 0 && detour_q[q][r].valid) begin
          later_records[q] = 1'b1;
        end
      end

      // records fill from index 0, so the free one follows the last valid one after the shift
      if (read_evt_i[q].retire) begin
        record_valid[q] = record_valid[q] >> 1;
      end
      record_slot[q]  = ~record_valid[q] & {record_valid[q][MaxDetours-2:0], 1'b1};
      records_full[q] = record_valid[q][MaxDetours-1];
    end
  end

  // reference placement: a one-word frame that never takes a pool segment
  always_comb begin
    for (int unsigned q = 0; q < NumPorts; q++) begin
      run_t run;
      ref_next[q] = place_q[q];
      ref_to_return[q] = 1'b0;
      run = '0;
      if (!place_q[q].in_pool) begin
        ref_fits[q] = fixed_free[q] != '0;
        ref_next[q].fix_count = place_q[q].fix_count + fix_count_t'(1);
      end else if (place_q[q].offset != offset_t'(PoolSegWords)) begin
        ref_fits[q] = 1'b1;
        ref_next[q].offset = place_q[q].offset + offset_t'(1);
        run.pool = 1'b1;
        run.seg = place_q[q].seg;
      end else begin
        ref_fits[q] = fixed_free[q] != '0;
        ref_to_return[q] = 1'b1;
        ref_next[q].in_pool = 1'b0;
        ref_next[q].offset = '0;
        ref_next[q].fix_count = place_q[q].fix_count + fix_count_t'(1);
      end
      ref_place[q] = run_place(
        queue_of(
          ClassBestEffort, port_t'(q)
        ),
        run,
        run.pool ? vpos_t'(place_q[q].offset) : vpos_t'(place_q[q].fix_count)
      );
      ref_ok[q] = egress_en_i[q] && int'(used[q]) < RefLimit && ref_fits[q];
    end
  end

  // stage 2: place the frame
  always_comb begin
    place = place_q[check_q.target];
    rsv_ptr = rsv_ptr_i[check_q.target];
    target_above = above[check_q.target];
    target_free = fixed_free[check_q.target];
    target_full = records_full[check_q.target];

    seg_room = offset_t'(PoolSegWords) - place.offset;
    fits_seg = place.in_pool && offset_t'(check_q.words) <= seg_room;
    first_words = place.in_pool ? words_t'(seg_room) : '0;
    need = words_t'(check_q.words) - first_words;
    want_pool = pool_cfg_i.enable && (target_above || need > words_t'(target_free)) &&
        (place.in_pool || !target_full);
    // a segment of the empty ring goes only to a queue whose egress is enabled
    lend = ring_claims(ring_size_i, pool_free_seg_i);
    seg_free = pool_free_valid_i && (!lend || egress_en_i[check_q.target]);
    take_pool = want_pool && seg_free;
    fits_fixed = need <= words_t'(target_free);

    ok = check_q.valid && check_q.unicast && (fits_seg || take_pool || fits_fixed);
    detour = ok && !fits_seg && take_pool && !place.in_pool;
    continue_pool = ok && !fits_seg && take_pool && place.in_pool;
    return_fixed = ok && !fits_seg && !take_pool && place.in_pool;

    // multicast: the ring, then the destinations one by one
    ring_on = ring_size_i != RingOff;
    ring_fits = desc_free_i && int'(check_q.words) <= int'(ring_room_i);
    accepted = check_q.dest & ref_ok;
    mc_counted = check_q.valid && check_q.multicast && ring_on && ring_fits;
    mc_ok = mc_counted && accepted != '0;
    mc_drop_d = mc_counted ? check_q.dest & ~accepted : '0;

    if (check_q.multicast) begin
      if (!ring_on || !ring_fits) begin
        status = RsvRingDrop;
      end else if (accepted == '0) begin
        status = RsvDestDrop;
      end else begin
        status = RsvOk;
      end
    end else if (ok) begin
      status = RsvOk;
    end else if (want_pool) begin
      status = RsvPoolFull;
    end else begin
      status = RsvQueueFull;
    end

    // runs handed to the writer
    first_run = '0;
    second_run = '0;
    split = check_q.words;
    place_next = place;
    if (place.in_pool) begin
      first_run.pool = 1'b1;
      first_run.seg = place.seg;
      first_run.origin = rsv_ptr - vpos_t'(place.offset);
      first_run.ret_count = place.fix_count;
      if (fits_seg) begin
        place_next.offset = place.offset + offset_t'(check_q.words);
      end else begin
        split = rsv_t'(first_words);
        if (take_pool) begin
          second_run.pool = 1'b1;
          second_run.seg = pool_free_seg_i;
          second_run.origin = rsv_ptr + vpos_t'(first_words);
          second_run.ret_count = place.fix_count;
          place_next.seg = pool_free_seg_i;
          place_next.offset = offset_t'(need);
        end else begin
          second_run.origin = rsv_ptr + vpos_t'(first_words) - vpos_t'(place.fix_count);
          place_next.in_pool = 1'b0;
          place_next.offset = '0;
          place_next.fix_count = place.fix_count + fix_count_t'(need);
        end
      end
    end else if (take_pool) begin
      first_run.pool = 1'b1;
      first_run.seg = pool_free_seg_i;
      first_run.origin = rsv_ptr;
      first_run.ret_count = place.fix_count;
      place_next.in_pool = 1'b1;
      place_next.seg = pool_free_seg_i;
      place_next.offset = offset_t'(check_q.words);
    end else begin
      first_run.origin = rsv_ptr - vpos_t'(place.fix_count);
      place_next.fix_count = place.fix_count + fix_count_t'(check_q.words);
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      rsp_d[p] = '0;
      if (check_q.valid && check_q.port == port_t'(p)) begin
        rsp_d[p].valid = 1'b1;
        rsp_d[p].status = status;
        rsp_d[p].accepted = ok ? check_q.dest : (mc_ok ? accepted : '0);
      end
    end
  end

  // idle-queue return, held off while a request for the queue is in the pipeline
  always_comb begin
    for (int unsigned q = 0; q < NumPorts; q++) begin
      idle_return[q] = place_q[q].in_pool && idle_i[q] && !writer_i[q] &&
          release_i[q] == rsv_ptr_i[q] && !(take_q.valid && take_q.dest[q]) &&
          !(check_q.valid && check_q.dest[q]);
      retire[q] = read_evt_i[q].retire || idle_return[q];
    end
  end

  // queue state update
  always_comb begin
    place_d  = place_q;
    detour_d = detour_q;

    for (int unsigned q = 0; q < NumPorts; q++) begin
      if (retire[q]) begin
        for (int unsigned r = 0; r + 1 < MaxDetours; r++) begin
          detour_d[q][r] = detour_q[q][r+1];
        end
        detour_d[q][MaxDetours-1] = '0;
      end
      if (idle_return[q]) begin
        place_d[q].in_pool = 1'b0;
        place_d[q].offset  = '0;
      end
    end

    if (ok) begin
      place_d[check_q.target] = place_next;
    end
    for (int unsigned q = 0; q < NumPorts; q++) begin
      if (mc_ok && accepted[q]) begin
        place_d[q] = ref_next[q];
      end
    end
    for (int unsigned r = 0; r < MaxDetours; r++) begin
      if (detour && record_slot[check_q.target][r]) begin
        detour_d[check_q.target][r] = '{
            valid: 1'b1,
            leave: rsv_ptr,
            first: pool_free_seg_i,
            ret_count: place.fix_count
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_port_q <= '0;
      take_q <= '0;
      check_q <= '0;
      rsp_q <= '0;
      mc_drop_q <= '0;
      place_q <= '0;
      detour_q <= '0;
    end else begin
      next_port_q <= next_port_d;
      take_q <= take_d;
      check_q <= check_d;
      rsp_q <= rsp_d;
      mc_drop_q <= mc_drop_d;
      place_q <= place_d;
      detour_q <= detour_d;
    end
  end

  assign be_rsv_ack_o = ack;
  assign be_rsv_rsp_o = rsp_q;
  assign detour_o = detour_q;
  assign idle_return_o = idle_return;

  assign pool_grant_o = detour || continue_pool;
  assign pool_grant_port_o = check_q.target;
  assign pool_link_set_o = continue_pool || return_fixed;
  assign pool_link_seg_o = place.seg;
  assign pool_link_o = '{
          set: 1'b1,
          ret: return_fixed,
          next: continue_pool ? pool_free_seg_i : '0
      };
  for (genvar q = 0; q < NumPorts; q++) begin : gen_idle_free
    assign pool_idle_free_o[q] = idle_return[q];
    assign pool_idle_seg_o[q]  = place_q[q].seg;
  end

  assign commit_o = ok || mc_ok;
  assign commit_port_o = check_q.port;
  assign commit_dest_o = check_q.target;
  assign commit_base_o = mc_ok ? vpos_t'(ring_rsv_i) : rsv_ptr;
  assign commit_end_o = commit_base_o + vpos_t'(check_q.words);
  assign commit_first_o = first_run;
  assign commit_split_o = split;
  assign commit_second_o = second_run;
  assign commit_ring_o = mc_ok;
  assign ref_commit_o = mc_ok ? accepted : '0;
  assign ref_place_o = ref_place;
  assign ref_word_o = ref_word(desc_next_i, ring_rsv_i);

  assign rsv_busy_o = take_q.valid || check_q.valid;
  assign mc_drop_o = mc_drop_q;
  assign ring_alloc_o = '{
          valid: mc_ok,
          words: check_q.words,
          dests: accepted,
          refused: check_q.valid && check_q.multicast && ring_on && !ring_fits
      };
  for (genvar q = 0; q < NumPorts; q++) begin : gen_ref_return
    assign ref_return_o[q] = mc_ok && accepted[q] && ref_to_return[q];
    assign ref_return_seg_o[q] = place_q[q].seg;
  end

  // assertions
  `MTM_ASSERT(OneAckPerCycle, $onehot0(be_rsv_ack_o))
  `MTM_ASSERT(WordsFitSegment, !check_q.valid || words_t'(check_q.words) <= words_t'(PoolSegWords))
  `MTM_ASSERT(GrantOnlyFree, pool_grant_o |-> pool_free_valid_i)
  `MTM_ASSERT(LendOnlyEnabled, pool_grant_o && lend |-> egress_en_i[pool_grant_port_o])
  `MTM_ASSERT(NoAckWhileHeld, rsv_hold_i |-> be_rsv_ack_o == '0)
  `MTM_ASSERT(NoPendingAtDecision,
              check_q.valid && check_q.multicast |-> (check_q.dest & ref_pending_i) == '0)
  `MTM_ASSERT(RingAllocatedOnlyWithRoom, ring_alloc_o.valid |-> ring_on && desc_free_i)
  `MTM_ASSERT(MulticastTakesNoSegment, mc_ok |-> !pool_grant_o && !pool_link_set_o)
  `MTM_ASSERT(OneDecisionKind, !(ok && mc_counted))
  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_port
    `MTM_ASSERT(AckOnlyValid, be_rsv_ack_o[p] |-> be_rsv_req_i[p].valid)
    `MTM_ASSERT(AckOnlyEligible, be_rsv_ack_o[p] |-> eligible[p])
    `MTM_ASSERT(RequestHeld, be_rsv_req_i[p].valid && !be_rsv_ack_o[p] |=> $stable(be_rsv_req_i[p]))
    `MTM_ASSERT(RequestDest, be_rsv_req_i[p].valid |-> be_rsv_req_i[p].dest != '0)
    `MTM_ASSERT(RequestWords, be_rsv_req_i[p].valid |-> be_rsv_req_i[p].words != '0)
    `MTM_ASSERT(OneRequestInFlight,
                be_rsv_ack_o[p] |->
                !(take_q.valid && take_q.port == port_t'(p)) &&
                !(check_q.valid && check_q.port == port_t'(p)))
    `MTM_ASSERT(ResponseLatency, be_rsv_rsp_o[p].valid == $past(be_rsv_ack_o[p], Latency))
  end
  for (genvar q = 0; q < NumPorts; q++) begin : gen_check_queue
    for (genvar r = 1; r < MaxDetours; r++) begin : gen_check_record
      `MTM_ASSERT(RecordsInOrder, detour_q[q][r].valid |-> detour_q[q][r-1].valid)
    end
    for (genvar r = 1; r < MaxDetours; r++) begin : gen_check_leave
      for (genvar s = 0; s < r; s++) begin : gen_check_pair
        `MTM_ASSERT(LeavesDistinct,
                    detour_q[q][r].valid |-> detour_q[q][r].leave != detour_q[q][s].leave)
      end
    end
    `MTM_ASSERT(OneFreeRecord, $onehot(record_slot[q]) || records_full[q])
    `MTM_ASSERT(RecordWhileInPool, place_q[q].in_pool |-> detour_q[q][0].valid)
    `MTM_ASSERT(RetireOnlyRecord, read_evt_i[q].retire |-> detour_q[q][0].valid)
    `MTM_ASSERT(
        FixedCountBounded,
        fix_count_t'(place_q[q].fix_count - read_evt_i[q].fixed_release) <= fix_count_t'(SegWords))
    `MTM_ASSERT(OffsetInSegment, place_q[q].offset <= offset_t'(PoolSegWords))
    `MTM_ASSERT(PoolOffsetNeverZero, place_q[q].in_pool |-> place_q[q].offset != '0)
    `MTM_ASSERT(IdleReturnOneRecord,
                idle_return[q] |-> !later_records[q] && !read_evt_i[q].retire &&
                detour_q[q][0].ret_count == place_q[q].fix_count)
    `MTM_ASSERT(IdleReturnHeld, idle_return[q] |-> !(ok && check_q.target == port_t'(q)))
    `MTM_ASSERT(PoolFixedCountIsNewest,
                place_q[q].in_pool |-> newest_return[q] == place_q[q].fix_count)
  end

endmodule
