`include "mtm_assert.svh"

module mtm_gate_exec
  import mtm_pkg::*;
  import mtm_gate_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    // only the lead tap of the time base is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_tb_t          tb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  list_cfg_t   [1:0] cfg_i,
    input  gate_slot_t        handover_i,
    input  logic              hold_i,
    input  gate_cur_t         resolve_cur_i,
    input  gate_slot_t        resolve_next_i,
    output list_rd_t          rd_o,
    output list_rd_t          close_rd_o,
    input  gate_entry_t [1:0] entry_i,
    input  close_t            close_i,
    output gate_cur_t         cur_o
);

  typedef enum logic [2:0] {
    FetIdle,
    FetIssueEntry,
    FetTakeEntry,
    FetIssueNext,
    FetTakeNext,
    FetSum,
    FetClose
  } fetch_state_e;

  gate_cur_t cur_q;
  gate_slot_t next_q;

  fetch_state_e fetch_q;
  logic fetch_list_q;
  index_t fetch_index_q;
  index_t fetch_succ_q;
  logic fetch_wrap_q;
  gate_ns_t fetch_cycle_start_q;
  gate_entry_t fetch_entry_q;
  close_t fetch_close_q;
  offset_t fetch_succ_offset_q;

  gate_ns_t lead_ns;
  logic load;
  logic take_handover;
  // an entry that comes into force keeps only the fields of gate_cur_t
  /* verilator lint_off UNUSEDSIGNAL */
  gate_slot_t upcoming;
  /* verilator lint_on UNUSEDSIGNAL */
  logic next_due;
  logic handover_due;
  logic event_due;
  gate_slot_t [1:0] candidate;
  logic [1:0] candidate_wrap;
  index_t [1:0] candidate_succ;
  gate_ns_t [1:0] candidate_cycle_start;
  cycle_t fetch_cycle;
  length_t fetch_length;
  gate_slot_t fetched;

  assign lead_ns = tb_i.ns[TapLead];
  assign load = tb_i.valid[TapLead] && tb_i.mark[TapLead];

  // A pending handover replaces the successor when it comes no later than the successor or when
  // it is due. A successor due in the same cycle but earlier than the handover is skipped, because
  // the new list is already in force in that cycle. The successor itself is kept, so that a
  // cancelled handover leaves the list running. The successor starts where the entry in force
  // stops, and the compares read that stop.
  assign next_due = next_q.valid && (lead_ns >= cur_q.stop);
  assign handover_due = handover_i.valid && (lead_ns >= handover_i.start);
  assign take_handover = handover_i.valid &&
                         (handover_due || !next_q.valid || (handover_i.start <= cur_q.stop));
  assign upcoming = take_handover ? handover_i : next_q;
  assign event_due = tb_i.valid[TapLead] && !tb_i.mark[TapLead] &&
                     (take_handover ? handover_due : next_due);
  assign fetch_cycle = cfg_i[fetch_list_q].cycle;
  assign fetch_length = cfg_i[fetch_list_q].length;

  // Successor of the successor and of the handover, both formed before the choice between them
  // so that the cycle start sum does not wait for the start compare.
  assign candidate = {handover_i, next_q};

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      candidate_wrap[k] = (length_t'(candidate[k].index) + 1'b1) == cfg_i[candidate[k].list].length;
      candidate_succ[k] = candidate_wrap[k] ? '0 : candidate[k].index + 1'b1;
      candidate_cycle_start[k] = candidate[k].cycle_start +
                                 (candidate_wrap[k] ? NsW'(cfg_i[candidate[k].list].cycle) : '0);
    end
  end

  always_comb begin
    fetched = '0;
    fetched.valid = 1'b0;
    fetched.list = fetch_list_q;
    fetched.index = fetch_index_q;
    fetched.gates = fetch_entry_q.gates;
    fetched.cycle_start = fetch_cycle_start_q;
    fetched.start = cur_q.stop;
    fetched.stop = fetch_cycle_start_q + NsW'(fetch_wrap_q ? fetch_cycle :
                                                         cycle_t'(fetch_succ_offset_q));
    fetched.close_far = fetch_close_q == CloseFar;
    fetched.close_gap = fetch_close_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
      next_q <= '0;
      fetch_q <= FetIdle;
      fetch_list_q <= 1'b0;
      fetch_index_q <= '0;
      fetch_succ_q <= '0;
      fetch_wrap_q <= 1'b0;
      fetch_cycle_start_q <= '0;
      fetch_entry_q <= '0;
      fetch_close_q <= '0;
      fetch_succ_offset_q <= '0;
    end else if (load) begin
      // step reaches the executor
      cur_q   <= resolve_cur_i;
      next_q  <= resolve_next_i;
      fetch_q <= FetIdle;
    end else if (event_due) begin
      // next entry comes into force, fetch the one after it
      cur_q <= '{
          valid: upcoming.valid,
          list: upcoming.list,
          gates: upcoming.gates,
          stop: upcoming.stop,
          close_far: upcoming.close_far,
          close_gap: upcoming.close_gap
      };
      next_q.valid <= 1'b0;
      fetch_list_q <= upcoming.list;
      fetch_index_q <= candidate_succ[take_handover];
      fetch_cycle_start_q <= candidate_cycle_start[take_handover];
      fetch_q <= FetIssueEntry;
    end else begin
      unique case (fetch_q)
        FetIssueEntry: begin
          if (!hold_i) begin
            fetch_q <= FetTakeEntry;
          end
        end
        FetTakeEntry: begin
          fetch_entry_q <= entry_i[fetch_list_q];
          fetch_close_q <= close_i;
          fetch_wrap_q <= (length_t'(fetch_index_q) + 1'b1) == fetch_length;
          fetch_succ_q <= ((length_t'(fetch_index_q) + 1'b1) == fetch_length) ? '0 :
                          fetch_index_q + 1'b1;
          fetch_q <= FetIssueNext;
        end
        FetIssueNext: begin
          if (!hold_i) begin
            fetch_q <= FetTakeNext;
          end
        end
        FetTakeNext: begin
          fetch_succ_offset_q <= entry_i[fetch_list_q].offset;
          fetch_q <= FetSum;
        end
        // the successor is written while still invalid and made valid a cycle later
        FetSum: begin
          next_q  <= fetched;
          fetch_q <= FetClose;
        end
        FetClose: begin
          next_q.valid <= 1'b1;
          fetch_q <= FetIdle;
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    rd_o = '{en: 1'b0, list: fetch_list_q, index: fetch_index_q};
    close_rd_o = '{en: 1'b0, list: fetch_list_q, index: fetch_index_q};
    if (!load && !event_due && !hold_i) begin
      if (fetch_q == FetIssueEntry) begin
        rd_o.en = 1'b1;
        close_rd_o.en = 1'b1;
      end
      if (fetch_q == FetIssueNext) begin
        rd_o.en = 1'b1;
        rd_o.index = fetch_succ_q;
      end
    end
  end

  assign cur_o = cur_q;

  // entries are long enough that every fetch ends before its entry is due
  `MTM_ASSERT(FetchInTime,
              (fetch_q == FetClose) && tb_i.valid[TapLead] && !load |-> lead_ns < next_q.start)
  `MTM_ASSERT(EventNotDuringFetch, event_due && !take_handover |-> fetch_q == FetIdle)
  `MTM_ASSERT(SuccessorOwnList, next_q.valid |-> !next_q.handover)
  `MTM_ASSERT(SuccessorStartsAtStop, next_q.valid |-> next_q.start == cur_q.stop)
  `MTM_ASSERT(
      SuccessorAtStop,
      (fetch_q == FetSum) |-> cur_q.stop == fetch_cycle_start_q + NsW'(fetch_entry_q.offset))
  `MTM_COVER(HandoverEvent, event_due && take_handover)
  `MTM_COVER(HandoverDuringFetch, event_due && take_handover && (fetch_q != FetIdle))
  `MTM_COVER(HandoverOverEvent,
             event_due && take_handover && next_due && (next_q.start < handover_i.start))

endmodule
