`include "mtm_assert.svh"

module mtm_gate_guard
  import mtm_pkg::*;
  import mtm_gate_pkg::*;
(
    input  logic               clk_i,
    // the assertions sample rst_ni in their disable condition, the flops use it asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // taps ahead of the guard point are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_tb_t           tb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // the guard needs the gates and the close of a slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_slot_t         cur_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // the guard needs the gates and the close of a slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_slot_t         handover_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  list_info_t   [1:0] info_i,
    input  logic               enable_i,
    input  gate_query_t        query_i,
    // both classes occupy the wire, so the class is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_start_t          tx_start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output gate_status_t       status_o
);

  typedef struct packed {
    logic   valid;
    logic   list;
    gates_t gates;
  } stage_t;

  typedef struct packed {
    logic     valid;
    logic     list;
    logic     be_open;
    logic     distant;
    gate_ns_t close;
  } close_stage_t;

  typedef struct packed {
    logic   valid;
    logic   list;
    logic   be_open;
    logic   blank;
    close_t slack;
  } slack_stage_t;

  stage_t [GateLead-3:0] stage_q;
  close_stage_t close_q;
  slack_stage_t slack_q;
  gate_ns_t wire_free_q;
  gate_status_t status_q;

  logic cur_distant;
  logic use_handover;
  close_stage_t close_d;
  logic [NsW:0] to_time;
  logic [NsW:0] to_wire;
  close_t slack_time;
  close_t slack_wire;
  logic blank;
  gate_ns_t gate_ns;
  logic [NsW:0] busy;
  gate_ns_t wire_step;
  gate_ns_t wire_start;
  close_t wire_len;

  // gate state on its way to the gate time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[GateLead-3] <= '{valid: cur_i.valid, list: cur_i.list, gates: cur_i.gates};
      for (int k = 0; k < GateLead - 3; k++) begin
        stage_q[k] <= stage_q[k+1];
      end
    end
  end

  // next close, with a waiting list taking over at its handover
  assign cur_distant  = !cur_i.valid || cur_i.close_far;
  assign use_handover = handover_i.valid && (cur_distant || (cur_i.close >= handover_i.start));

  always_comb begin
    close_d.valid = cur_i.valid;
    close_d.list = cur_i.list;
    close_d.be_open = !cur_i.valid || cur_i.gates.be;
    if (use_handover) begin
      close_d.distant = handover_i.gates.be && handover_i.close_far;
      close_d.close   = handover_i.gates.be ? handover_i.close : handover_i.start;
    end else begin
      close_d.distant = cur_distant;
      close_d.close   = cur_i.close;
    end
  end

  // room before the close, counted from now or from the end of the wire busy time
  assign to_time = {1'b0, close_q.close} - {1'b0, tb_i.ns[TapGuard]};
  assign to_wire = {1'b0, close_q.close} - {1'b0, wire_free_q};
  assign slack_time = to_time[NsW] ? '0 : ((to_time[NsW-1:0] >= NsW'(CloseFar)) ? CloseFar :
                                             close_t'(to_time));
  assign slack_wire = to_wire[NsW] ? '0 : ((to_wire[NsW-1:0] >= NsW'(CloseFar)) ? CloseFar :
                                             close_t'(to_wire));
  // hold be_fits low while the gate time and the wire busy time straddle a step
  assign blank = |(tb_i.mark[TapPrev-1:TapGuard] & tb_i.valid[TapPrev-1:TapGuard]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= '0;
      slack_q <= '0;
    end else begin
      close_q <= close_d;
      slack_q.valid <= close_q.valid;
      slack_q.list <= close_q.list;
      slack_q.be_open <= close_q.be_open;
      slack_q.blank <= blank;
      if (close_q.distant) begin
        slack_q.slack <= CloseFar;
      end else begin
        slack_q.slack <= (slack_time < slack_wire) ? slack_time : slack_wire;
      end
    end
  end

  // wire model, a step keeps the busy time left at the previous gate time
  assign gate_ns = tb_i.ns[TapGate];
  assign busy = {1'b0, wire_free_q} - {1'b0, tb_i.ns[TapPrev]};
  assign wire_len = tx_start_i.valid ? wire_ns(tx_start_i.len_bytes) : '0;
  assign wire_start = (wire_free_q > gate_ns) ? wire_free_q : gate_ns;
  assign wire_step = gate_ns + (busy[NsW] ? '0 : busy[NsW-1:0]) + NsW'(wire_len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wire_free_q <= '0;
    end else if (tb_i.valid[TapGate]) begin
      if (tb_i.mark[TapGate] && tb_i.valid[TapPrev]) begin
        wire_free_q <= wire_step;
      end else if (tx_start_i.valid) begin
        wire_free_q <= wire_start + NsW'(wire_len);
      end
    end
  end

  // status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '{sched_open: 1'b1, be_open: 1'b1, be_fits: 1'b0, be_never_fits: 1'b0};
    end else begin
      status_q.sched_open <= !enable_i || !stage_q[0].valid || stage_q[0].gates.sched;
      status_q.be_open <= !enable_i || !stage_q[0].valid || stage_q[0].gates.be;
      status_q.be_fits <= query_i.valid && (!enable_i || (slack_q.be_open && !slack_q.blank &&
                                             (wire_ns(
          query_i.len_bytes
      ) <= slack_q.slack)));
      // the margin covers the largest advance of one cycle, so that a frame that is not refused
      // fits from the first cycle of the longest window
      status_q.be_never_fits <= query_i.valid && enable_i && slack_q.valid && (({1'b0, wire_ns(
          query_i.len_bytes
      )} + (CloseW + 1)'(FitMarginNs)) > {1'b0, info_i[slack_q.list].window});
    end
  end

  assign status_o = status_q;

  `MTM_ASSERT_KNOWN(StatusKnown, status_o)
  `MTM_ASSERT_KNOWN(QueryKnown, query_i.valid)
  `MTM_ASSERT_KNOWN(StartKnown, tx_start_i.valid)
  `MTM_COVER(CloseAtHandover, use_handover && !handover_i.gates.be)

endmodule
