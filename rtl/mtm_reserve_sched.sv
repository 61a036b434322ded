`include "mtm_assert.svh"

module mtm_reserve_sched
  import mtm_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  sched_rsv_req_t [NumPorts-1:0] sched_rsv_req_i,
    output sched_rsv_rsp_t [NumPorts-1:0] sched_rsv_rsp_o,
    input  logic           [NumPorts-1:0] ctx_free_i,
    input  vpos_t          [NumPorts-1:0] release_i,
    input  vpos_t          [NumPorts-1:0] rsv_ptr_i,
    output logic           [NumPorts-1:0] accept_o,
    output port_t          [NumPorts-1:0] dest_o,
    output vpos_t          [NumPorts-1:0] base_o,
    output vpos_t          [NumPorts-1:0] end_o,
    output vpos_t          [NumPorts-1:0] rsv_ptr_o
);

  // The requests of a cycle are registered with everything that follows from them and from the
  // release positions of that cycle, and are decided in the next cycle against the reservation
  // positions of that cycle, which the decisions before them have already moved.
  //
  // A request fits in the room its queue has left after the accepted requests of lower ports.
  // The ports are taken in groups, and each port carries the reservation position of its queue
  // from one group to the next. A port compares that position with a registered limit for every
  // pattern of accepted group members ahead of it, and the fits of the members ahead pick the one
  // pattern that holds, so only the fits and a position selection run from group to group. Each
  // queue carries its own position the same way, as if it were a port after the last one.
  localparam int unsigned MaxGroupPorts = 6;
  localparam int unsigned NumGroups = (NumPorts + MaxGroupPorts - 1) / MaxGroupPorts;
  localparam int unsigned GroupPorts = NumPorts - NumPorts * (NumGroups - 1) / NumGroups;
  localparam int unsigned SumW = RsvW + $clog2(GroupPorts);
  localparam int unsigned DiffW = SegW + 2;
  localparam int unsigned HighW = VposW - DiffW;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [DiffW-1:0] diff_t;
  typedef logic [DiffW:0] wide_t;
  typedef logic [HighW-1:0] high_t;

  // The room of a queue is at most SegWords, and a request of at most SegWords words after
  // accepted ones that fit leaves a difference within SegWords either side, which the low DiffW
  // bits of the positions decide. A cycle places less than 2^DiffW words in a queue, so the high
  // bits of a position step at most once, which a wrap bit carries above the low bits.
  if (DiffW >= VposW) begin : g_width_check
    $error("the room compare needs more than SegW + 2 position bits");
  end

  // request stage
  logic           [NumPorts-1:0]               eligible;
  logic           [NumPorts-1:0]               usable;
  logic           [NumPorts-1:0][NumPorts-1:0] same_dest;
  logic           [NumPorts-1:0][NumPorts-1:0] ahead;
  logic           [NumPorts-1:0][NumPorts-1:0] select;
  diff_t          [NumPorts-1:0]               start_release;

  logic           [NumPorts-1:0]               valid_q;
  logic           [NumPorts-1:0]               eligible_q;
  logic           [NumPorts-1:0]               usable_q;
  port_t          [NumPorts-1:0]               dest_q;
  rsv_t           [NumPorts-1:0]               words_q;
  logic           [NumPorts-1:0][NumPorts-1:0] ahead_q;
  logic           [NumPorts-1:0][NumPorts-1:0] select_q;
  vpos_t          [NumPorts-1:0]               release_q;

  // decision stage
  vpos_t          [NumPorts-1:0]               start_ptr;
  high_t          [NumPorts-1:0]               start_high;
  high_t          [NumPorts-1:0]               start_high_next;
  high_t          [NumPorts-1:0]               high;
  high_t          [NumPorts-1:0]               high_next;
  logic           [NumPorts-1:0]               accept;
  wide_t          [NumPorts-1:0]               base_wide;
  wide_t          [NumPorts-1:0]               end_wide;
  wide_t          [NumPorts-1:0]               queue_wide;
  sched_rsv_rsp_t [NumPorts-1:0]               rsp_d;
  sched_rsv_rsp_t [NumPorts-1:0]               rsp_q;

  // the later groups are the larger ones
  function automatic int unsigned group_start(int unsigned g);
    return g * NumPorts / NumGroups;
  endfunction

  // a position at most the limit, within the window of the low bits
  function automatic logic below_limit(diff_t limit, diff_t position);
    return (limit[DiffW-1] ^ position[DiffW-1]) ^ (limit[DiffW-2:0] >= position[DiffW-2:0]);
  endfunction

  // earlier requests to the same queue
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      eligible[p] = sched_rsv_req_i[p].valid && ctx_free_i[p];
      usable[p] = eligible[p] && int'(sched_rsv_req_i[p].words) <= int'(SegWords);
      start_release[p] = diff_t'(release_i[sched_rsv_req_i[p].dest]);
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned o = 0; o < NumPorts; o++) begin
        same_dest[p][o] = sched_rsv_req_i[o].dest == sched_rsv_req_i[p].dest;
        ahead[p][o] = o < p && eligible[o] && same_dest[p][o];
        select[p][o] = sched_rsv_req_i[p].dest == port_t'(o);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      eligible_q <= '0;
      usable_q <= '0;
      dest_q <= '0;
      words_q <= '0;
      ahead_q <= '0;
      release_q <= '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        select_q[p] <= NumPorts'(1);
      end
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        valid_q[p] <= sched_rsv_req_i[p].valid;
        dest_q[p]  <= sched_rsv_req_i[p].dest;
        words_q[p] <= sched_rsv_req_i[p].words;
      end
      eligible_q <= eligible;
      usable_q <= usable;
      ahead_q <= ahead;
      select_q <= select;
      release_q <= release_i;
    end
  end

  // position of each request's queue, and the high bits of each queue
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      start_ptr[p] = '0;
      for (int unsigned d = 0; d < NumPorts; d++) begin
        start_ptr[p] = start_ptr[p] | (select_q[p][d] ? rsv_ptr_i[d] : '0);
      end
      start_high[p] = start_ptr[p][VposW-1:DiffW];
      start_high_next[p] = start_high[p] + high_t'(1);
      high[p] = rsv_ptr_i[p][VposW-1:DiffW];
      high_next[p] = high[p] + high_t'(1);
    end
  end

  // greedy fit, one group after the other
  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    localparam int unsigned First = group_start(g);
    localparam int unsigned Members = group_start(g + 1) - First;
    localparam int unsigned Later = NumPorts - First;

    // positions of the queue of each port from the group on, and of each queue, on entry
    wide_t [   Later-1:0]                       entry;
    wide_t [NumPorts-1:0]                       queue_entry;
    logic  [ Members-1:0][(1<<(Members-1))-1:0] fits;
    wide_t [ Members-1:0][(1<<(Members-1))-1:0] reach;
    logic  [ Members-1:0]                       member_accept;
    wide_t [ Members-1:0]                       member_end;
    wide_t [   Later-1:0]                       next;
    wide_t [NumPorts-1:0]                       queue_next;
    logic                                       chosen;

    if (g == 0) begin : g_start
      for (genvar q = 0; q < Later; q++) begin : g_entry
        assign entry[q] = wide_t'(diff_t'(start_ptr[q]));
      end
      for (genvar d = 0; d < NumPorts; d++) begin : g_queue_entry
        assign queue_entry[d] = wide_t'(diff_t'(rsv_ptr_i[d]));
      end
    end else begin : g_chain
      assign entry = g_group[g-1].next[NumPorts-group_start(g-1)-1:group_start(g)-group_start(g-1)];
      assign queue_entry = g_group[g-1].queue_next;
    end

    for (genvar m = 0; m < Members; m++) begin : g_member
      localparam int unsigned Port = First + m;
      localparam int unsigned Patterns = 1 << m;

      sum_t  [Patterns-1:0] need;
      diff_t [Patterns-1:0] need_d;
      diff_t [Patterns-1:0] need_q;
      diff_t [Patterns-1:0] limit_d;
      diff_t [Patterns-1:0] limit_q;

      // Words of the request and of every pattern of accepted members ahead, and the limit of
      // the position for each. A pattern bit is only ever taken for an accepted member, so
      // the sums leave eligibility out.
      always_comb begin
        for (int unsigned s = 0; s < Patterns; s++) begin
          need[s] = sum_t'(sched_rsv_req_i[Port].words);
          for (int unsigned k = 0; k < Members; k++) begin
            if (s[k] && same_dest[Port][First+k]) begin
              need[s] = need[s] + sum_t'(sched_rsv_req_i[First+k].words);
            end
          end
          need_d[s]  = diff_t'(need[s]);
          limit_d[s] = start_release[Port] + diff_t'(SegWords) - diff_t'(need[s]);
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          need_q  <= '0;
          limit_q <= '0;
        end else begin
          need_q  <= need_d;
          limit_q <= limit_d;
        end
      end

      always_comb begin
        fits[m]  = '0;
        reach[m] = '0;
        for (int unsigned s = 0; s < Patterns; s++) begin
          fits[m][s]  = below_limit(limit_q[s], diff_t'(entry[m]));
          reach[m][s] = wide_t'(diff_t'(entry[m])) + wide_t'(need_q[s]);
        end
      end
    end

    // the fits of the members ahead pick the one pattern that holds
    always_comb begin
      member_accept = '0;
      member_end = '0;
      for (int unsigned m = 0; m < Members; m++) begin
        for (int unsigned s = 0; s < (1 << m); s++) begin
          chosen = 1'b1;
          for (int unsigned k = 0; k < m; k++) begin
            if ((fits[k][s%(1<<k)] && usable_q[First+k]) != s[k]) begin
              chosen = 1'b0;
            end
          end
          member_accept[m] = member_accept[m] | (chosen && fits[m][s] && usable_q[First+m]);
          member_end[m] = member_end[m] | (chosen ? reach[m][s] : '0);
        end
        member_end[m][DiffW] = member_end[m][DiffW] || entry[m][DiffW];
      end
    end

    // A port is placed after the last accepted request ahead in its group, and so is the
    // position of its queue on entry to the next group.
    always_comb begin
      next = entry;
      queue_next = queue_entry;
      for (int unsigned o = 0; o < Members; o++) begin
        for (int unsigned q = o + 1; q < Later; q++) begin
          if (ahead_q[First+q][First+o] && member_accept[o]) begin
            next[q] = member_end[o];
          end
        end
        for (int unsigned d = 0; d < NumPorts; d++) begin
          if (member_accept[o] && select_q[First+o][d]) begin
            queue_next[d] = member_end[o];
          end
        end
      end
    end

    for (genvar m = 0; m < Members; m++) begin : g_result
      assign accept[First+m] = member_accept[m];
      assign base_wide[First+m] = next[m];
      assign end_wide[First+m] = member_end[m];
    end

    for (genvar q = 0; q < Later; q++) begin : gen_check_entry
      `MTM_ASSERT(EntryOfQueue, entry[q] == queue_entry[dest_q[First+q]])
    end
  end

  assign queue_wide = g_group[NumGroups-1].queue_next;

  // whole positions, the high bits one step on after a wrap of the low bits
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      base_o[p] = {
        base_wide[p][DiffW] ? start_high_next[p] : start_high[p], base_wide[p][DiffW-1:0]
      };
      end_o[p] = {end_wide[p][DiffW] ? start_high_next[p] : start_high[p], end_wide[p][DiffW-1:0]};
    end
    for (int unsigned d = 0; d < NumPorts; d++) begin
      rsv_ptr_o[d] = {queue_wide[d][DiffW] ? high_next[d] : high[d], queue_wide[d][DiffW-1:0]};
    end
  end

  // response
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rsp_d[p].valid = valid_q[p];
      rsp_d[p].ok = accept[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign accept_o = accept;
  assign dest_o = dest_q;
  assign sched_rsv_rsp_o = rsp_q;

  // assertions
  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_port
    `MTM_ASSERT(RequestOneCycle, sched_rsv_req_i[p].valid |=> !sched_rsv_req_i[p].valid)
    `MTM_ASSERT(RequestWords, valid_q[p] |-> words_q[p] != '0)
    `MTM_ASSERT(ResponseTwoCyclesLater, sched_rsv_rsp_o[p].valid == $past(
                sched_rsv_req_i[p].valid, 2))
    `MTM_ASSERT(EndAfterBase, accept[p] |-> end_o[p] - base_o[p] == vpos_t'(words_q[p]))
    `MTM_ASSERT(AcceptOnlyEligible, accept[p] |-> eligible_q[p])
  end

`ifndef SYNTHESIS
  // the rule restated as a sum over the accepted requests
  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_fit
    int placed;
    int free;
    always_comb begin
      placed = 0;
      for (int unsigned o = 0; o < NumPorts; o++) begin
        if (int'(o) < p && eligible_q[o] && dest_q[o] == dest_q[p] && accept[o]) begin
          placed = placed + int'(words_q[o]);
        end
      end
      free = int'(SegWords) - int'(vpos_t'(rsv_ptr_i[dest_q[p]] - release_q[dest_q[p]]));
    end
    `MTM_ASSERT(FitAfterAccepted,
                eligible_q[p] |-> accept[p] == (placed + int'(words_q[p]) <= free))
    `MTM_ASSERT(BaseAfterAccepted,
                accept[p] |-> base_o[p] == rsv_ptr_i[dest_q[p]] + vpos_t'(placed))
  end
  for (genvar d = 0; d < NumPorts; d++) begin : gen_check_pointer
    int placed;
    logic found;
    vpos_t last_end;
    always_comb begin
      placed = 0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (accept[p] && dest_q[p] == port_t'(d)) begin
          placed = placed + int'(words_q[p]);
        end
      end

      // the end of the last accepted request of the queue
      found = 1'b0;
      last_end = rsv_ptr_i[d];
      for (int p = NumPorts - 1; p >= 0; p--) begin
        if (!found && accept[p] && dest_q[p] == port_t'(d)) begin
          found = 1'b1;
          last_end = end_o[p];
        end
      end
    end
    `MTM_ASSERT(PointerAfterAccepted, rsv_ptr_o[d] == rsv_ptr_i[d] + vpos_t'(placed))
    `MTM_ASSERT(PointerAtLastEnd, rsv_ptr_o[d] == last_end)
  end
`endif

endmodule
