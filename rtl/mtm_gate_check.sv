`include "mtm_assert.svh"

module mtm_gate_check
  import mtm_pkg::*;
  import mtm_gate_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic                        list_i,
    input  cycle_t                      cycle_i,
    input  length_t                     length_i,
    output list_rd_t                    rd_o,
    input  gate_entry_t                 entry_i,
    output logic                        close_wr_en_o,
    output pair_t                       close_wr_pair_o,
    output logic        [CloseRamW-1:0] close_wr_data_o,
    output logic                        done_o,
    output refuse_t                     refuse_o,
    output list_info_t                  info_o
);

  typedef enum logic [1:0] {
    ChkIdle,
    ChkScan,
    ChkDone
  } chk_state_e;

  localparam logic [CycleW:0] MinSpan = (CycleW + 1)'(MinEntryNs);

  chk_state_e state_q;
  logic list_q;
  logic second_q;
  cycle_t cycle_q;
  index_t last_q;
  logic issue_q;
  index_t issue_index_q;
  logic take_q;
  index_t take_index_q;

  cycle_t next_off_q;
  cycle_t next_dur_q;
  logic next_be_q;
  close_t rel_next_q;
  close_t first_run_q;
  close_t high_q;
  refuse_t refuse_q;
  list_info_t info_q;

  logic [CycleW:0] span;
  cycle_t dur;
  close_t rel;
  close_t run;
  logic [CycleW:0] rel_end;
  logic [CycleW+1:0] run_sum;
  logic bad_length;
  logic bad_cycle;

  assign bad_length = (length_i == '0) || (length_i > length_t'(ListDepth));
  assign bad_cycle = (cycle_i < cycle_t'(MinEntryNs)) || (cycle_i > cycle_t'(MaxCycleNs));

  // entry under check
  assign span = {1'b0, next_off_q} - (CycleW + 1)'(entry_i.offset);
  assign dur = span[CycleW-1:0];
  assign rel = (take_index_q == last_q) ? (second_q ? first_run_q : CloseFar) :
               (next_be_q ? close_add(
      next_dur_q, rel_next_q
  ) : '0);

  // The run is taken from the end of the next run, formed before the entry arrives, so that the
  // RAM output meets a single subtraction. It differs from span plus rel only for a list that is
  // refused for its order.
  assign rel_end = {1'b0, next_off_q} + (CycleW + 1)'(rel);
  assign run_sum = {1'b0, rel_end} - (CycleW + 2)'(entry_i.offset);

  always_comb begin
    if (!entry_i.gates.be) begin
      run = '0;
    end else if ((rel == CloseFar) || (run_sum >= (CycleW + 2)'(CloseFar))) begin
      run = CloseFar;
    end else begin
      run = close_t'(run_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ChkIdle;
      list_q <= 1'b0;
      second_q <= 1'b0;
      cycle_q <= '0;
      last_q <= '0;
      issue_q <= 1'b0;
      issue_index_q <= '0;
      take_q <= 1'b0;
      take_index_q <= '0;
      next_off_q <= '0;
      next_dur_q <= '0;
      next_be_q <= 1'b0;
      rel_next_q <= '0;
      first_run_q <= '0;
      high_q <= '0;
      refuse_q <= '0;
      info_q <= '0;
    end else begin
      unique case (state_q)
        ChkIdle: begin
          if (start_i) begin
            list_q <= list_i;
            cycle_q <= cycle_i;
            last_q <= index_t'(length_i - 1'b1);
            issue_index_q <= index_t'(length_i - 1'b1);
            next_off_q <= cycle_i;
            second_q <= 1'b0;
            high_q <= '0;
            info_q <= '0;
            refuse_q <= '0;
            refuse_q.length <= bad_length;
            refuse_q.cycle <= bad_cycle;
            if (bad_length || bad_cycle) begin
              state_q <= ChkDone;
            end else begin
              issue_q <= 1'b1;
              state_q <= ChkScan;
            end
          end
        end

        ChkScan: begin
          // read side, last entry first
          take_q <= issue_q;
          take_index_q <= issue_index_q;
          if (issue_q) begin
            if (issue_index_q == '0) begin
              issue_q <= 1'b0;
            end else begin
              issue_index_q <= issue_index_q - 1'b1;
            end
          end

          // check side
          if (take_q) begin
            next_off_q <= cycle_t'(entry_i.offset);
            next_dur_q <= dur;
            next_be_q  <= entry_i.gates.be;
            rel_next_q <= rel;
            if (!second_q) begin
              if (span[CycleW] || (span == '0)) begin
                refuse_q.order <= 1'b1;
              end else if (span < MinSpan) begin
                refuse_q.short_entry <= 1'b1;
              end
              if ((take_index_q == '0) && (entry_i.offset != '0)) begin
                refuse_q.order <= 1'b1;
              end
            end else begin
              if (take_index_q[0]) begin
                high_q <= rel;
              end
              if (entry_i.gates.be && (run > info_q.window)) begin
                info_q.window <= run;
              end
            end
            if (take_index_q == '0) begin
              if (!second_q) begin
                first_run_q <= run;
                second_q <= 1'b1;
                next_off_q <= cycle_q;
                issue_q <= 1'b1;
                issue_index_q <= last_q;
              end else begin
                info_q.first_gates <= entry_i.gates;
                info_q.first_span <= dur;
                info_q.first_close <= rel;
                state_q <= ChkDone;
              end
            end
          end
        end

        default: begin
          take_q  <= 1'b0;
          issue_q <= 1'b0;
          state_q <= ChkIdle;
        end
      endcase
    end
  end

  assign rd_o = '{en: (state_q == ChkScan) && issue_q, list: list_q, index: issue_index_q};

  // close distances of the second pass, written a pair at a time
  assign close_wr_en_o = (state_q == ChkScan) && take_q && second_q && !take_index_q[0];
  assign close_wr_pair_o = take_index_q[IndexW-1:1];
  assign close_wr_data_o = {high_q, rel};

  assign done_o = (state_q == ChkDone);
  assign refuse_o = refuse_q;
  assign info_o = info_q;

  `MTM_ASSERT(StartWhenIdle, start_i |-> state_q == ChkIdle)
  `MTM_ASSERT_KNOWN(EntryKnown, take_q ? entry_i : '0)

endmodule
