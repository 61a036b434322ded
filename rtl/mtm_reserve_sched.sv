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
  // The ports are taken in groups. Each port compares the room on entry to its group with the
  // words of every pattern of accepted group members ahead of it, so that only a selection runs
  // from one group to the next.
  localparam int unsigned GroupPorts = (NumPorts < 4) ? NumPorts : 4;
  localparam int unsigned NumGroups = (NumPorts + GroupPorts - 1) / GroupPorts;
  localparam int unsigned Patterns = 1 << (GroupPorts - 1);
  localparam int unsigned RoomW = SegW + 1;
  localparam int unsigned SumW = RsvW + $clog2(GroupPorts);
  localparam int unsigned DiffW = ((SumW > RoomW) ? SumW : RoomW) + 1;

  typedef logic [RoomW-1:0] room_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic [DiffW-1:0] diff_t;

  logic           [NumPorts-1:0]                eligible;
  logic           [NumPorts-1:0][ NumPorts-1:0] same_dest;
  logic           [NumPorts-1:0][ NumPorts-1:0] ahead;
  room_t          [NumPorts-1:0]                room;
  sum_t           [NumPorts-1:0][ Patterns-1:0] need;
  room_t          [NumPorts-1:0][NumGroups-1:0] entry_room;
  vpos_t          [NumPorts-1:0][NumGroups-1:0] entry_pos;
  diff_t          [NumPorts-1:0][ Patterns-1:0] left;
  vpos_t          [NumPorts-1:0][ Patterns-1:0] reach;
  logic           [NumPorts-1:0][ Patterns-1:0] fits;
  logic           [NumPorts-1:0][ Patterns-1:0] pattern;
  room_t          [NumPorts-1:0]                room_left;
  logic           [NumPorts-1:0][ NumPorts-1:0] accepted_ahead;
  logic           [NumPorts-1:0][ NumPorts-1:0] last_accepted;
  logic           [NumPorts-1:0]                none_accepted;
  logic           [NumPorts-1:0]                accept;
  logic           [NumPorts-1:0][ NumPorts-1:0] closes;
  sched_rsv_rsp_t [NumPorts-1:0]                rsp_d;
  sched_rsv_rsp_t [NumPorts-1:0]                rsp_q;

  function automatic int unsigned group_of(int unsigned p);
    return p / GroupPorts;
  endfunction

  // earlier requests to the same queue
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      eligible[p] = sched_rsv_req_i[p].valid && ctx_free_i[p];
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned o = 0; o < NumPorts; o++) begin
        same_dest[p][o] = sched_rsv_req_i[o].dest == sched_rsv_req_i[p].dest;
        ahead[p][o] = o < p && eligible[o] && same_dest[p][o];
      end
    end
  end

  // room of each queue
  always_comb begin
    for (int unsigned d = 0; d < NumPorts; d++) begin
      room[d] = room_t'(release_i[d] + vpos_t'(SegWords) - rsv_ptr_i[d]);
    end
  end

  // words of the request and of every pattern of group members ahead of it
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned s = 0; s < Patterns; s++) begin
        need[p][s] = sum_t'(sched_rsv_req_i[p].words);
        for (int unsigned k = 0; k < p % GroupPorts; k++) begin
          if (s[k] && ahead[p][group_of(p)*GroupPorts+k]) begin
            need[p][s] = need[p][s] + sum_t'(sched_rsv_req_i[group_of(p)*GroupPorts+k].words);
          end
        end
      end
    end
  end

  // greedy fit, one group after the other
  always_comb begin
    entry_room = '0;
    entry_pos  = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      entry_room[p][0] = room[sched_rsv_req_i[p].dest];
      entry_pos[p][0]  = rsv_ptr_i[sched_rsv_req_i[p].dest];
    end

    left = '0;
    reach = '0;
    fits = '0;
    pattern = '0;
    accepted_ahead = '0;
    last_accepted = '0;
    none_accepted = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      for (int unsigned p = g * GroupPorts; p < (g + 1) * GroupPorts && p < NumPorts; p++) begin
        for (int unsigned s = 0; s < (1 << (p % GroupPorts)); s++) begin
          left[p][s]  = diff_t'(entry_room[p][g]) - diff_t'(need[p][s]);
          reach[p][s] = entry_pos[p][g] + vpos_t'(need[p][s]);
          fits[p][s]  = !left[p][s][DiffW-1];
        end
      end

      // the accept pattern of the group members ahead, one-hot
      for (int unsigned p = g * GroupPorts; p < (g + 1) * GroupPorts && p < NumPorts; p++) begin
        for (int unsigned s = 0; s < (1 << (p % GroupPorts)); s++) begin
          pattern[p][s] = 1'b1;
          for (int unsigned k = 0; k < p % GroupPorts; k++) begin
            if (fits[g*GroupPorts+k][s%(1<<k)] != s[k]) begin
              pattern[p][s] = 1'b0;
            end
          end
        end
      end

      for (int unsigned p = g * GroupPorts; p < (g + 1) * GroupPorts && p < NumPorts; p++) begin
        accept[p] = 1'b0;
        room_left[p] = '0;
        end_o[p] = '0;
        for (int unsigned s = 0; s < (1 << (p % GroupPorts)); s++) begin
          accept[p] = accept[p] | (pattern[p][s] && fits[p][s]);
          room_left[p] = room_left[p] | (pattern[p][s] ? room_t'(left[p][s]) : '0);
          end_o[p] = end_o[p] | (pattern[p][s] ? reach[p][s] : '0);
        end
        accept[p] = accept[p] && eligible[p];
      end

      // the last accepted request of the group ahead of each later port
      for (int unsigned p = g * GroupPorts; p < NumPorts; p++) begin
        none_accepted[p] = 1'b1;
        for (int unsigned o = g * GroupPorts; o < (g + 1) * GroupPorts && o < p; o++) begin
          accepted_ahead[p][o] = ahead[p][o] && accept[o];
          none_accepted[p] = none_accepted[p] && !accepted_ahead[p][o];
        end
        for (int unsigned o = g * GroupPorts; o < (g + 1) * GroupPorts && o < p; o++) begin
          last_accepted[p][o] = accepted_ahead[p][o];
          for (int unsigned later = o + 1; later < (g + 1) * GroupPorts && later < p; later++) begin
            if (accepted_ahead[p][later]) begin
              last_accepted[p][o] = 1'b0;
            end
          end
        end
      end

      // a port is placed after the last accepted request ahead in its group
      for (int unsigned p = g * GroupPorts; p < (g + 1) * GroupPorts && p < NumPorts; p++) begin
        base_o[p] = none_accepted[p] ? entry_pos[p][g] : '0;
        for (int unsigned o = g * GroupPorts; o < p; o++) begin
          base_o[p] = base_o[p] | (last_accepted[p][o] ? end_o[o] : '0);
        end
      end

      // room and position on entry to the next group
      if (g + 1 < NumGroups) begin
        for (int unsigned p = (g + 1) * GroupPorts; p < NumPorts; p++) begin
          if (none_accepted[p]) begin
            entry_room[p][g+1] = entry_room[p][g];
            entry_pos[p][g+1]  = entry_pos[p][g];
          end
          for (int unsigned o = g * GroupPorts; o < (g + 1) * GroupPorts; o++) begin
            entry_room[p][g+1] = entry_room[p][g+1] | (last_accepted[p][o] ? room_left[o] : '0);
            entry_pos[p][g+1]  = entry_pos[p][g+1] | (last_accepted[p][o] ? end_o[o] : '0);
          end
        end
      end
    end
  end

  // the last accepted request of each queue carries its end
  always_comb begin
    for (int unsigned d = 0; d < NumPorts; d++) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        closes[d][p] = accept[p] && sched_rsv_req_i[p].dest == port_t'(d);
        for (int unsigned later = p + 1; later < NumPorts; later++) begin
          if (accept[later] && sched_rsv_req_i[later].dest == port_t'(d)) begin
            closes[d][p] = 1'b0;
          end
        end
      end
    end

    for (int unsigned d = 0; d < NumPorts; d++) begin
      rsv_ptr_o[d] = (closes[d] == '0) ? rsv_ptr_i[d] : '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        rsv_ptr_o[d] = rsv_ptr_o[d] | (closes[d][p] ? end_o[p] : '0);
      end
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
  for (genvar d = 0; d < NumPorts; d++) begin : gen_check_queue
    `MTM_ASSERT(OneClosePerQueue, $onehot0(closes[d]))
  end
  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_port
    `MTM_ASSERT(RequestOneCycle, sched_rsv_req_i[p].valid |=> !sched_rsv_req_i[p].valid)
    `MTM_ASSERT(RequestWords, sched_rsv_req_i[p].valid |-> sched_rsv_req_i[p].words != '0)
    `MTM_ASSERT(ResponseNextCycle, sched_rsv_rsp_o[p].valid == $past(sched_rsv_req_i[p].valid))
    `MTM_ASSERT(EndAfterBase,
                accept[p] |-> end_o[p] - base_o[p] == vpos_t'(sched_rsv_req_i[p].words))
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
    always_comb begin
      placed = 0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (accept[p] && sched_rsv_req_i[p].dest == port_t'(d)) begin
          placed = placed + int'(sched_rsv_req_i[p].words);
        end
      end
    end
    `MTM_ASSERT(PointerAfterAccepted, rsv_ptr_o[d] == rsv_ptr_i[d] + vpos_t'(placed))
  end
`endif

endmodule
