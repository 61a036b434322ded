`include "mtm_assert.svh"

module mtm_gate_timebase
  import mtm_pkg::*;
  import mtm_gate_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic     [  NsW-1:0] time_ns_i,
    input  logic     [FracW-1:0] time_frac_i,
    output gate_tb_t             tb_o
);

  localparam int unsigned SinceW = $clog2(GateDelay + 2);
  localparam logic [SinceW-1:0] SinceMax = SinceW'(GateDelay + 1);
  localparam logic [DelayPtrW-1:0] ReadAhead = DelayPtrW'(DelayDepth - (DelayRead - 2));
  localparam logic [DelayPtrW:0] FillDone = (DelayPtrW + 1)'(DelayRead);
  localparam int unsigned PeakAgeW = $clog2(RecentCycles + 1);
  localparam logic [PeakAgeW-1:0] PeakAgeMax = PeakAgeW'(RecentCycles);

  localparam int unsigned HighW = TimeW - AdvanceW;

  gate_time_t time_in;
  gate_time_t in_q;
  logic [HighW-1:0] in_high_next_q;
  gate_ns_t prev_ns_q;
  logic in_valid_q;
  logic [AdvanceW:0] advance;
  logic high_same;
  logic high_next;
  logic is_step;
  logic step_q;
  advance_t advance_q;
  gate_time_t step_time_q;
  logic [SinceW-1:0] since_q;
  gate_ns_t peak_q;
  logic [PeakAgeW-1:0] peak_age_q;
  logic peak_live;

  logic [DelayPtrW-1:0] wr_ptr_q;
  logic [DelayW-1:0] line_out;
  logic [DelayPtrW:0] fill_q;
  logic filled;

  gate_time_t acc_q;
  logic acc_valid_q;
  logic acc_mark_q;
  gate_ns_t [GateTaps-1:1] tap_ns_q;
  logic [GateTaps-1:1] tap_valid_q;
  logic [GateTaps-1:1] tap_mark_q;

  // Step detection. The advance is formed on its low AdvanceW bits only, and the high bits of the
  // input must equal those of the previous input, or those plus one after a borrow. This keeps
  // the wide subtraction off the path from the time input.
  assign time_in = {time_ns_i, time_frac_i};
  assign advance = {1'b0, time_in[AdvanceW-1:0]} - {1'b0, in_q[AdvanceW-1:0]};
  assign high_same = time_in[TimeW-1:AdvanceW] == in_q[TimeW-1:AdvanceW];
  assign high_next = time_in[TimeW-1:AdvanceW] == in_high_next_q;
  assign is_step = !in_valid_q || !(advance[AdvanceW] ? high_next : high_same) ||
                   (advance[AdvanceW-1:0] < advance_t'(AdvanceMin)) ||
                   (advance[AdvanceW-1:0] > advance_t'(AdvanceMax));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
      in_high_next_q <= '0;
      prev_ns_q <= '0;
      in_valid_q <= 1'b0;
      step_q <= 1'b0;
      advance_q <= '0;
      step_time_q <= '0;
      since_q <= SinceMax;
      peak_q <= '0;
      peak_age_q <= PeakAgeMax;
    end else begin
      in_q <= time_in;
      in_high_next_q <= time_in[TimeW-1:AdvanceW] + 1'b1;
      prev_ns_q <= in_q[TimeW-1:FracW];
      in_valid_q <= 1'b1;
      step_q <= is_step;
      advance_q <= advance_t'(advance);
      if (is_step) begin
        step_time_q <= time_in;
        peak_q <= in_q[TimeW-1:FracW];
        peak_age_q <= '0;
      end else if (peak_age_q != PeakAgeMax) begin
        peak_age_q <= peak_age_q + 1'b1;
      end
      if (step_q) begin
        since_q <= '0;
      end else if (since_q != SinceMax) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // Time input just before the latest step, while it is among the last RecentCycles inputs. Steps
  // are at least GateDelay cycles apart and ordinary advances are positive, so it and the newest
  // input bound every input of that span.
  assign peak_live = peak_age_q < PeakAgeW'(RecentCycles - 1);

  // delay line of advances and step marks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      fill_q   <= '0;
    end else begin
      if (in_valid_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (!filled) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  assign filled = (fill_q == FillDone);

  mtm_sram_2p #(
      .Depth(DelayDepth),
      .Width(DelayW)
  ) u_line (
      .clk_i    (clk_i),
      .wr_en_i  (in_valid_q),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i({step_q, advance_q}),
      .rd_en_i  (in_valid_q),
      .rd_addr_i(wr_ptr_q + ReadAhead),
      .rd_data_o(line_out)
  );

  // gate time accumulator, GateLead cycles ahead of the gate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      acc_valid_q <= 1'b0;
      acc_mark_q <= 1'b0;
    end else if (filled) begin
      acc_valid_q <= 1'b1;
      acc_mark_q  <= line_out[DelayW-1];
      if (line_out[DelayW-1]) begin
        acc_q <= step_time_q;
      end else begin
        acc_q <= acc_q + TimeW'(line_out[AdvanceW-1:0]);
      end
    end
  end

  // taps down to the gate and one cycle past it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_ns_q <= '0;
      tap_valid_q <= '0;
      tap_mark_q <= '0;
    end else begin
      tap_ns_q[1] <= acc_q[TimeW-1:FracW];
      tap_valid_q[1] <= acc_valid_q;
      tap_mark_q[1] <= acc_mark_q;
      for (int k = 2; k < GateTaps; k++) begin
        tap_ns_q[k] <= tap_ns_q[k-1];
        tap_valid_q[k] <= tap_valid_q[k-1];
        tap_mark_q[k] <= tap_mark_q[k-1];
      end
    end
  end

  always_comb begin
    tb_o.step = step_q;
    tb_o.in_ns = in_q[TimeW-1:FracW];
    tb_o.prev_ns = prev_ns_q;
    tb_o.recent_ns = (peak_live && (peak_q > in_q[TimeW-1:FracW])) ? peak_q : in_q[TimeW-1:FracW];
    tb_o.valid = {tap_valid_q, acc_valid_q};
    tb_o.mark = {tap_mark_q, acc_mark_q};
    tb_o.ns = {tap_ns_q, acc_q[TimeW-1:FracW]};
  end

  // steps closer than the gate delay would overrun the resolvers
  `MTM_ASSERT(StepSpacing, step_q && (since_q != SinceMax) |-> since_q >= SinceW'(GateDelay - 1))
  `MTM_ASSERT_KNOWN(LineKnown, filled ? line_out : '0)
  `MTM_ASSERT_KNOWN(TapsKnown, tb_o.valid)
  `MTM_COVER(StepSeen, step_q && acc_valid_q)

endmodule
