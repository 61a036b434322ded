`include "mtm_assert.svh"

module mtm_gate_resolve
  import mtm_pkg::*;
  import mtm_gate_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    // the resolver uses the step fields and the lead mark
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_tb_t          tb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  list_cfg_t   [1:0] cfg_i,
    // only the list and the start of the handover decide a step
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_slot_t        handover_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              active_valid_i,
    input  logic              active_list_i,
    output list_rd_t          rd_o,
    output list_rd_t          close_rd_o,
    input  gate_entry_t [1:0] entry_i,
    input  close_t            close_i,
    output logic              hold_o,
    output gate_cur_t         cur_o,
    output gate_slot_t        next_o
);

  typedef enum logic [2:0] {
    ResIdle,
    ResSetup,
    ResDivide,
    ResSearch,
    ResRead,
    ResBuild,
    ResDone
  } res_state_e;

  localparam int unsigned RemW = CycleW + 1;
  localparam int unsigned TrialW = RemW + RemBits + 1;
  localparam int unsigned CountW = $clog2(RemCycles + 1);

  res_state_e state_q;
  logic done;
  logic [CountW-1:0] count_q;
  gate_ns_t step_ns_q;
  logic has_q;
  logic list_q;
  logic before_q;
  gate_ns_t diff_q;
  logic [RemW-1:0] rem_q;
  gate_ns_t cycle_start_q;
  logic [TrialW-1:0] cycle_triple_q;

  index_t found_q;
  index_t probe_q;
  logic probe_wait_q;
  logic [IndexW-1:0] probe_bit_q;

  logic [2:0] read_q;
  index_t next_index_q;
  index_t after_index_q;
  logic wrap_next_q;
  logic wrap_after_q;
  gates_t this_gates_q;
  gate_entry_t next_entry_q;
  offset_t after_offset_q;
  close_t this_close_q;
  close_t next_close_q;
  logic [1:0] build_q;

  gate_cur_t cur_q;
  gate_slot_t next_q;

  list_cfg_t cfg;
  gate_entry_t entry;
  logic [TrialW-1:0] rem_four;
  logic [TrialW-1:0] trial_one;
  logic [TrialW-1:0] trial_two;
  logic [TrialW-1:0] trial_three;
  logic [RemW-1:0] rem_two;
  logic take_new;
  index_t probe;
  gate_ns_t subtrahend;
  logic [NsW:0] step_less;
  cycle_t addend;
  gate_ns_t placed;

  assign cfg = cfg_i[list_q];
  assign entry = entry_i[list_q];

  // the pending list is in force at the step if the gate meets its handover before or at the step
  assign take_new = handover_i.valid && ((tb_i.in_ns >= handover_i.start) ||
                                         (tb_i.prev_ns >= handover_i.start));

  // Two remainder bits a cycle. The three trial subtractions run side by side, so that the
  // digit costs one carry chain instead of two.
  assign rem_four = {1'b0, rem_q, diff_q[NsW-1:NsW-RemBits]};
  assign trial_one = rem_four - TrialW'(cfg.cycle);
  assign trial_two = rem_four - TrialW'({cfg.cycle, 1'b0});
  assign trial_three = rem_four - cycle_triple_q;

  always_comb begin
    if (!trial_three[TrialW-1]) begin
      rem_two = RemW'(trial_three);
    end else if (!trial_two[TrialW-1]) begin
      rem_two = RemW'(trial_two);
    end else if (!trial_one[TrialW-1]) begin
      rem_two = RemW'(trial_one);
    end else begin
      rem_two = RemW'(rem_four);
    end
  end

  assign probe = found_q | probe_bit_q;

  // One subtraction from the step time, the base at setup and the remainder at the cycle start.
  // Its borrow tells a step before the base.
  assign subtrahend = (state_q == ResSetup) ? cfg.base : NsW'(rem_q);
  assign step_less = {1'b0, step_ns_q} - {1'b0, subtrahend};

  // one adder places the entries in time, a sum a cycle from the last read on
  always_comb begin
    if (state_q == ResRead) begin
      addend = wrap_next_q ? cfg.cycle : cycle_t'(next_entry_q.offset);
    end else if (build_q == 2'd0) begin
      addend = wrap_next_q ? cfg.cycle : '0;
    end else begin
      addend = wrap_after_q ? cfg.cycle : cycle_t'(after_offset_q);
    end
  end

  assign placed = cycle_start_q + NsW'(addend);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ResIdle;
      count_q <= '0;
      step_ns_q <= '0;
      has_q <= 1'b0;
      list_q <= 1'b0;
      before_q <= 1'b0;
      diff_q <= '0;
      rem_q <= '0;
      cycle_start_q <= '0;
      cycle_triple_q <= '0;
      found_q <= '0;
      probe_q <= '0;
      probe_wait_q <= 1'b0;
      probe_bit_q <= '0;
      read_q <= '0;
      next_index_q <= '0;
      after_index_q <= '0;
      wrap_next_q <= 1'b0;
      wrap_after_q <= 1'b0;
      this_gates_q <= '0;
      next_entry_q <= '0;
      after_offset_q <= '0;
      this_close_q <= '0;
      next_close_q <= '0;
      build_q <= '0;
      cur_q <= '0;
      next_q <= '0;
    end else begin
      if (tb_i.step) begin
        // list choice
        step_ns_q <= tb_i.in_ns;
        has_q <= take_new || active_valid_i;
        list_q <= take_new ? handover_i.list : active_list_i;
        state_q <= ResSetup;
      end else begin
        unique case (state_q)
          ResSetup: begin
            before_q <= step_less[NsW];
            diff_q <= step_less[NsW-1:0];
            rem_q <= '0;
            cycle_triple_q <= TrialW'(cfg.cycle) + TrialW'({cfg.cycle, 1'b0});
            count_q <= '0;
            found_q <= '0;
            probe_bit_q <= IndexW'(1) << (IndexW - 1);
            probe_wait_q <= 1'b0;
            read_q <= '0;
            if (!has_q) begin
              cur_q   <= '0;
              next_q  <= '0;
              state_q <= ResDone;
            end else begin
              state_q <= ResDivide;
            end
          end

          ResDivide: begin
            rem_q   <= rem_two;
            diff_q  <= diff_q << RemBits;
            count_q <= count_q + 1'b1;
            if (before_q) begin
              rem_q <= '0;
              cycle_start_q <= cfg.base;
              state_q <= ResRead;
            end else if (count_q == CountW'(RemCycles - 1)) begin
              state_q <= ResSearch;
            end
          end

          // six probes, a read and a compare each
          ResSearch: begin
            if (count_q == CountW'(RemCycles)) begin
              cycle_start_q <= step_less[NsW-1:0];
              count_q <= '0;
            end
            if (!probe_wait_q) begin
              probe_q <= probe;
              probe_wait_q <= 1'b1;
            end else begin
              probe_wait_q <= 1'b0;
              if ((length_t'(probe_q) < cfg.length) && (RemW'(entry.offset) <= rem_q)) begin
                found_q <= probe_q;
              end
              probe_bit_q <= probe_bit_q >> 1;
              if (probe_bit_q == IndexW'(1)) begin
                state_q <= ResRead;
                read_q  <= '0;
              end
            end
          end

          // entry in force, its successor and the one after
          ResRead: begin
            read_q <= read_q + 1'b1;
            unique case (read_q)
              3'd0: begin
                wrap_next_q  <= (length_t'(found_q) + 1'b1) == cfg.length;
                next_index_q <= ((length_t'(found_q) + 1'b1) == cfg.length) ? '0 : found_q + 1'b1;
              end
              3'd1: begin
                this_gates_q <= entry.gates;
                this_close_q <= close_i;
                wrap_after_q <= (length_t'(next_index_q) + 1'b1) == cfg.length;
                after_index_q <= ((length_t'(next_index_q) + 1'b1) == cfg.length) ? '0 :
                                 next_index_q + 1'b1;
              end
              3'd2: begin
                next_entry_q <= entry;
              end
              3'd3: begin
                after_offset_q <= entry.offset;
                cur_q.stop <= placed;
                next_close_q <= close_i;
                build_q <= '0;
                state_q <= ResBuild;
              end
              default: ;
            endcase
          end

          ResBuild: begin
            build_q <= build_q + 1'b1;
            unique case (build_q)
              2'd0: begin
                cur_q.valid <= 1'b1;
                cur_q.list <= list_q;
                cur_q.gates <= this_gates_q;
                next_q.valid <= 1'b1;
                next_q.handover <= 1'b0;
                next_q.list <= list_q;
                next_q.index <= next_index_q;
                next_q.gates <= next_entry_q.gates;
                next_q.cycle_start <= placed;
                cycle_start_q <= placed;
              end
              2'd1: begin
                cur_q.close_far <= this_close_q == CloseFar;
                cur_q.close_gap <= this_close_q;
                next_q.start <= cur_q.stop;
                next_q.stop <= placed;
              end
              default: begin
                next_q.close_far <= next_close_q == CloseFar;
                next_q.close_gap <= next_close_q;
                state_q <= ResDone;
              end
            endcase
          end

          default: ;
        endcase
      end
    end
  end

  // RAM reads
  always_comb begin
    rd_o = '{en: 1'b0, list: list_q, index: probe};
    close_rd_o = '{en: 1'b0, list: list_q, index: found_q};
    if ((state_q == ResSearch) && !probe_wait_q && (length_t'(probe) < cfg.length)) begin
      rd_o.en = 1'b1;
    end
    if (state_q == ResRead) begin
      unique case (read_q)
        3'd0: begin
          rd_o.en = 1'b1;
          rd_o.index = found_q;
          close_rd_o.en = 1'b1;
        end
        3'd1: begin
          rd_o.en = 1'b1;
          rd_o.index = next_index_q;
        end
        3'd2: begin
          rd_o.en = 1'b1;
          rd_o.index = after_index_q;
          close_rd_o.en = 1'b1;
          close_rd_o.index = next_index_q;
        end
        default: ;
      endcase
    end
  end

  assign hold_o = (state_q == ResSearch) || (state_q == ResRead);
  assign done   = (state_q == ResDone);
  assign cur_o  = cur_q;
  assign next_o = next_q;

  // the executor takes the result GateLead cycles before the step reaches the gate
  `MTM_ASSERT(DoneInTime, tb_i.valid[TapLead] && tb_i.mark[TapLead] |-> done)
  `MTM_ASSERT(NoStepWhileBusy, tb_i.step |-> (state_q == ResIdle) || (state_q == ResDone))
  `MTM_COVER(StepIntoPending, tb_i.step && take_new)

endmodule
