`include "mtm_assert.svh"

module mtm_reserve_sched
  import mtm_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  sched_rsv_req_t [NumPorts-1:0] sched_rsv_req_i,
    output sched_rsv_rsp_t [NumPorts-1:0] sched_rsv_rsp_o,
    input  logic           [NumPorts-1:0] ctx_free_i,
    input  vpos_t          [NumPorts-1:0] rsv_ptr_i,
    input  vpos_t          [NumPorts-1:0] release_i,
    output logic           [NumPorts-1:0] accept_o,
    output vpos_t          [NumPorts-1:0] base_o,
    output vpos_t          [NumPorts-1:0] end_o,
    output vpos_t          [NumPorts-1:0] rsv_ptr_o
);

  // A request fits in the room its queue has left after the accepted requests of lower ports.
  // The ports are taken in groups, and each port carries the reservation position of its queue
  // from one group to the next. A port compares that position with a limit for every pattern of
  // accepted group members ahead of it, and the fits of the members ahead pick the one pattern
  // that holds, so only the fits and a position selection run from group to group. Each queue
  // carries its own position the same way, as if it were a port after the last one.
  localparam int unsigned MaxGroupPorts = 6;
  localparam int unsigned NumGroups = (NumPorts + MaxGroupPorts - 1) / MaxGroupPorts;
  localparam int unsigned GroupPorts = NumPorts - NumPorts * (NumGroups - 1) / NumGroups;
  localparam int unsigned Patterns = 1 << (GroupPorts - 1);
  localparam int unsigned SumW = RsvW + $clog2(GroupPorts);
  localparam int unsigned DiffW = SegW + 2;
  localparam int unsigned HighW = VposW - DiffW;
  localparam int unsigned Terms = GroupPorts + 3;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [DiffW-1:0] diff_t;
  typedef logic [DiffW:0] wide_t;
  typedef logic [HighW-1:0] high_t;

  typedef struct packed {
    wide_t sum;
    wide_t carry;
  } carry_save_t;

  // The room of a queue is at most SegWords, and a request of at most SegWords words after
  // accepted ones that fit leaves a difference within SegWords either side, which the low DiffW
  // bits of the positions decide. A cycle places less than 2^DiffW words in a queue, so the high
  // bits of a position step at most once, which a wrap bit carries above the low bits.
  if (DiffW >= VposW) begin : g_width_check
    $error("the room compare needs more than SegW + 2 position bits");
  end

  logic           [NumPorts-1:0]               eligible;
  logic           [NumPorts-1:0]               usable;
  logic           [NumPorts-1:0][NumPorts-1:0] same_dest;
  logic           [NumPorts-1:0][NumPorts-1:0] ahead;
  diff_t          [NumPorts-1:0]               start_pos;
  diff_t          [NumPorts-1:0]               start_release;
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

  // Carry-save sum of all terms, three into two at a time, the first terms first.
  function automatic carry_save_t add_terms(wide_t [Terms-1:0] operands);
    wide_t [3*Terms-5:0] queue;
    queue = '0;
    queue[Terms-1:0] = operands;
    for (int unsigned i = 0; i + 2 < Terms; i++) begin
      queue[Terms+2*i] = queue[3*i] ^ queue[3*i+1] ^ queue[3*i+2];
      queue[Terms+2*i+1] = wide_t'(((queue[3*i] & queue[3*i+1]) | (queue[3*i] & queue[3*i+2]) |
                                    (queue[3*i+1] & queue[3*i+2])) << 1);
    end
    add_terms.sum   = queue[3*Terms-6];
    add_terms.carry = queue[3*Terms-5];
  endfunction

  // a position at most the limit, within the window of the low bits
  function automatic logic below_limit(diff_t limit, diff_t position);
    return (limit[DiffW-1] ^ position[DiffW-1]) ^ (limit[DiffW-2:0] >= position[DiffW-2:0]);
  endfunction

  // earlier requests to the same queue
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      eligible[p] = sched_rsv_req_i[p].valid && ctx_free_i[p];
      usable[p]   = eligible[p] && int'(sched_rsv_req_i[p].words) <= int'(SegWords);
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned o = 0; o < NumPorts; o++) begin
        same_dest[p][o] = sched_rsv_req_i[o].dest == sched_rsv_req_i[p].dest;
        ahead[p][o] = o < p && eligible[o] && same_dest[p][o];
      end
    end
  end

  // positions of each request's queue, and the high bits of each queue
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      start_pos[p] = diff_t'(rsv_ptr_i[sched_rsv_req_i[p].dest]);
      start_release[p] = diff_t'(release_i[sched_rsv_req_i[p].dest]);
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
    wide_t [   Later-1:0]               entry;
    wide_t [NumPorts-1:0]               queue_entry;
    logic  [ Members-1:0][Patterns-1:0] fits;
    wide_t [ Members-1:0][Patterns-1:0] reach;
    logic  [ Members-1:0]               member_accept;
    wide_t [ Members-1:0]               member_end;
    wide_t [   Later-1:0]               next;
    wide_t [NumPorts-1:0]               queue_next;
    logic                               chosen;

    if (g == 0) begin : g_start
      for (genvar q = 0; q < Later; q++) begin : g_entry
        assign entry[q] = wide_t'(start_pos[q]);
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

      if (g == 0) begin : g_room
        diff_t       [Patterns-1:0] left;
        wide_t       [   Terms-1:0] terms;
        carry_save_t                saved;

        // The first group adds the words to the room of the queue in carry-save form, so that
        // one carry chain decides each pattern, and to the position for the end.
        always_comb begin
          left = '0;
          reach[m] = '0;
          for (int unsigned s = 0; s < (1 << m); s++) begin
            terms = '0;
            for (int unsigned k = 0; k < GroupPorts; k++) begin
              if (s[k]) begin
                terms[k] = same_dest[Port][k] ? ~wide_t'(sched_rsv_req_i[k].words) : '1;
              end
            end
            terms[GroupPorts-1] = ~wide_t'(sched_rsv_req_i[Port].words);
            terms[GroupPorts] = wide_t'(SegWords + 2 + $countones(s));
            terms[GroupPorts+1] = ~wide_t'(start_pos[Port]);
            terms[GroupPorts+2] = wide_t'(start_release[Port]);
            saved = add_terms(terms);
            left[s] = diff_t'(saved.sum + saved.carry);

            terms = '0;
            for (int unsigned k = 0; k < GroupPorts; k++) begin
              if (s[k] && same_dest[Port][k]) begin
                terms[k] = wide_t'(sched_rsv_req_i[k].words);
              end
            end
            terms[GroupPorts-1] = wide_t'(sched_rsv_req_i[Port].words);
            terms[GroupPorts+1] = wide_t'(start_pos[Port]);
            saved = add_terms(terms);
            reach[m][s] = saved.sum + saved.carry;
          end
        end

        always_comb begin
          fits[m] = '0;
          for (int unsigned s = 0; s < (1 << m); s++) begin
            fits[m][s] = !left[s][DiffW-1];
          end
        end
      end else begin : g_limit
        sum_t  [Patterns-1:0] need;
        diff_t [Patterns-1:0] limit;

        // Words of the request and of every pattern of accepted members ahead, and the limit of
        // the position for each. A pattern bit is only ever taken for an accepted member, so
        // the sums leave eligibility out.
        always_comb begin
          need  = '0;
          limit = '0;
          for (int unsigned s = 0; s < (1 << m); s++) begin
            need[s] = sum_t'(sched_rsv_req_i[Port].words);
            for (int unsigned k = 0; k < GroupPorts; k++) begin
              if (s[k] && same_dest[Port][First+k]) begin
                need[s] = need[s] + sum_t'(sched_rsv_req_i[First+k].words);
              end
            end
            limit[s] = start_release[Port] + diff_t'(SegWords) - diff_t'(need[s]);
          end
        end

        always_comb begin
          fits[m]  = '0;
          reach[m] = '0;
          for (int unsigned s = 0; s < (1 << m); s++) begin
            fits[m][s]  = below_limit(limit[s], diff_t'(entry[m]));
            reach[m][s] = wide_t'(diff_t'(entry[m])) + wide_t'(diff_t'(need[s]));
          end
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
            if ((fits[k][s%(1<<k)] && usable[First+k]) != s[k]) begin
              chosen = 1'b0;
            end
          end
          member_accept[m] = member_accept[m] | (chosen && fits[m][s] && usable[First+m]);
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
          if (ahead[First+q][First+o] && member_accept[o]) begin
            next[q] = member_end[o];
          end
        end
        for (int unsigned d = 0; d < NumPorts; d++) begin
          if (member_accept[o] && sched_rsv_req_i[First+o].dest == port_t'(d)) begin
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
      `MTM_ASSERT(EntryOfQueue, entry[q] == queue_entry[sched_rsv_req_i[First+q].dest])
    end
  end

  assign queue_wide = g_group[NumGroups-1].queue_next;

  // whole positions, the high bits one step on after a wrap of the low bits
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      base_o[p] = {
        base_wide[p][DiffW] ? high_next[sched_rsv_req_i[p].dest] : high[sched_rsv_req_i[p].dest],
        base_wide[p][DiffW-1:0]
      };
      end_o[p] = {
        end_wide[p][DiffW] ? high_next[sched_rsv_req_i[p].dest] : high[sched_rsv_req_i[p].dest],
        end_wide[p][DiffW-1:0]
      };
    end
    for (int unsigned d = 0; d < NumPorts; d++) begin
      rsv_ptr_o[d] = {queue_wide[d][DiffW] ? high_next[d] : high[d], queue_wide[d][DiffW-1:0]};
    end
  end

  // response
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rsp_d[p].valid = sched_rsv_req_i[p].valid;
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
  assign sched_rsv_rsp_o = rsp_q;

  // assertions
  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_port
    `MTM_ASSERT(RequestOneCycle, sched_rsv_req_i[p].valid |=> !sched_rsv_req_i[p].valid)
    `MTM_ASSERT(RequestWords, sched_rsv_req_i[p].valid |-> sched_rsv_req_i[p].words != '0)
    `MTM_ASSERT(ResponseNextCycle, sched_rsv_rsp_o[p].valid == $past(sched_rsv_req_i[p].valid))
    `MTM_ASSERT(EndAfterBase,
                accept[p] |-> end_o[p] - base_o[p] == vpos_t'(sched_rsv_req_i[p].words))
    `MTM_ASSERT(AcceptOnlyEligible, accept[p] |-> eligible[p])
  end

`ifndef SYNTHESIS
  // the rule restated as a sum over the accepted requests
  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_fit
    int placed;
    int free;
    always_comb begin
      placed = 0;
      for (int unsigned o = 0; o < NumPorts; o++) begin
        if (ahead[p][o] && accept[o]) begin
          placed = placed + int'(sched_rsv_req_i[o].words);
        end
      end
      free = int'(SegWords) - int'(vpos_t'(rsv_ptr_i[sched_rsv_req_i[p].dest] -
                                           release_i[sched_rsv_req_i[p].dest]));
    end
    `MTM_ASSERT(FitAfterAccepted,
                eligible[p] |-> accept[p] == (placed + int'(sched_rsv_req_i[p].words) <= free))
    `MTM_ASSERT(BaseAfterAccepted,
                accept[p] |-> base_o[p] == rsv_ptr_i[sched_rsv_req_i[p].dest] + vpos_t'(placed))
  end
  for (genvar d = 0; d < NumPorts; d++) begin : gen_check_pointer
    int placed;
    logic found;
    vpos_t last_end;
    always_comb begin
      placed = 0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (accept[p] && sched_rsv_req_i[p].dest == port_t'(d)) begin
          placed = placed + int'(sched_rsv_req_i[p].words);
        end
      end

      // the end of the last accepted request of the queue
      found = 1'b0;
      last_end = rsv_ptr_i[d];
      for (int p = NumPorts - 1; p >= 0; p--) begin
        if (!found && accept[p] && sched_rsv_req_i[p].dest == port_t'(d)) begin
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
