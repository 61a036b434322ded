`include "mtm_assert.svh"

module mtm_gate_guard
  import mtm_pkg::*;
  import mtm_gate_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    // taps ahead of the guard point are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_tb_t           tb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gate_cur_t          cur_i,
    // the guard needs the gates, the stop and the close of a slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_slot_t         handover_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  list_info_t   [1:0] info_i,
    input  logic               enable_i,
    input  gate_query_t        query_i,
    // start of the previous cycle, both classes occupy the wire, so the class is not used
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
    logic  valid;
    logic  list;
    logic  be_open;
    logic  cur_distant;
    logic  handover_valid;
    logic  handover_distant;
    room_t cur_room;
    room_t handover_room;
    room_t handover_start_room;
  } close_stage_t;

  typedef struct packed {
    logic   valid;
    logic   list;
    logic   be_open;
    logic   blank;
    close_t slack;
  } slack_stage_t;

  localparam room_t RoomFar = '1;
  localparam line_t LineFar = '1;
  localparam line_t LineFloor = line_t'(LineFloorNs << LineFracW);
  localparam logic [LineW:0] LineLow = (LineW + 1)'(LineFloor) + (LineW + 1)'(LineDrain);
  localparam lag_t AdvanceLow = lag_t'(AdvanceMin >> FracW);
  localparam lag_t AdvanceHigh = lag_t'((AdvanceMax >> FracW) + 1);

  stage_t [GateLead-3:0] stage_q;
  close_stage_t close_q;
  slack_stage_t slack_q;
  gate_ns_t gate_ns_q;
  lag_t lag_q;
  line_t line_q;
  gate_status_t status_q;

  logic cur_distant;
  logic cur_close_late;
  logic use_handover;
  logic distant;
  room_t room;
  close_stage_t close_d;
  room_t room_cur;
  room_t room_handover;
  room_t room_handover_start;
  logic [RoomW:0] left;
  logic blank;
  lag_t advance;
  logic advance_ordinary;
  span_t tx_span;
  span_t trim_span;
  line_t line_trim;
  line_t line_base;
  logic [LineW:0] line_sum;
  logic [LineW:0] line_diff;
  line_t line_d;
  busy_t line_busy;
  busy_t reach;

  // the concatenations of span_len and line_add stand for these products
  if ((ByteNs != (1 << ByteShift)) ||
      (((1 << (SpanW + LineLowShift)) + (1 << LineLowShift)) !=
       (ByteNs * ((1 << RateShift) + 1) * (1 << (LineFracW - RateShift))))) begin : g_scale_check
    $error("line count scale does not match the shifts");
  end

  if ((LineDrain * 1000) != (15_625 * ((1 << RateShift) + 1) * (1 << (LineFracW - RateShift))))
  begin : g_drain_check
    $error("line count drain is not 15.625 ns");
  end

  // room from the gate time to a close, clamped at both ends
  function automatic room_t room_to(gate_ns_t stop, close_t gap, gate_ns_t now);
    logic [NsW+1:0] diff;
    diff = {2'b0, stop} + (NsW + 2)'(gap) - {2'b0, now};
    if (diff[NsW+1]) begin
      return '0;
    end
    if (|diff[NsW:RoomW]) begin
      return RoomFar;
    end
    return room_t'(diff);
  endfunction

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

  // Local copy of the gate time of the wire model. It keeps the wide room subtraction off the time
  // base bus, which is shared by every port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_ns_q <= '0;
    end else begin
      gate_ns_q <= tb_i.ns[TapGate-1];
    end
  end

  // next close, with a waiting list taking over at its handover
  assign cur_distant = !cur_i.valid || cur_i.close_far;

  // The room is counted from the gate time of the wire model, one cycle behind the busy time it
  // is compared with, so the slack stage only subtracts the larger of the lag and the busy time.
  assign room_cur = room_to(cur_i.stop, cur_i.close_gap, gate_ns_q);
  assign room_handover = room_to(handover_i.stop, handover_i.close_gap, gate_ns_q);
  assign room_handover_start = room_to(handover_i.start, '0, gate_ns_q);

  always_comb begin
    close_d.valid = cur_i.valid;
    close_d.list = cur_i.list;
    close_d.be_open = !cur_i.valid || cur_i.gates.be;
    close_d.cur_distant = cur_distant;
    close_d.handover_valid = handover_i.valid;
    close_d.handover_distant = handover_i.gates.be && handover_i.close_far;
    close_d.cur_room = room_cur;
    close_d.handover_room = handover_i.gates.be ? room_handover : room_handover_start;
    close_d.handover_start_room = room_handover_start;
  end

  // Lag from the previous gate time to the guard point. It is exact only between steps, which is
  // when the slack uses it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_q <= '0;
    end else begin
      lag_q <= lag_t'(tb_i.ns[TapGuard-1] - tb_i.ns[TapGate]);
    end
  end

  // Closes are ordered by their rooms. Both are exact while no step is near, and two saturated
  // rooms give the same slack whichever close is taken.
  assign cur_close_late = close_q.cur_room >= close_q.handover_start_room;
  assign use_handover = close_q.handover_valid && (close_q.cur_distant || cur_close_late);
  assign distant = use_handover ? close_q.handover_distant : close_q.cur_distant;
  assign room = use_handover ? close_q.handover_room : close_q.cur_room;

  // Room before the close, counted from the later of the gate time and the line-rate count. The
  // count is a cycle late, so its next value is the one with the previous cycle's start. The
  // nominal count F is held below the line-rate count, so it never decides and is not kept.
  assign line_busy = busy_t'(line_d >> LineFracW);
  assign reach = (line_busy > busy_t'(lag_q)) ? line_busy : busy_t'(lag_q);
  assign left = {1'b0, room} - (RoomW + 1)'(reach);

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
      if (distant || (!left[RoomW] && (left[RoomW-1:0] >= RoomW'(CloseFar)))) begin
        slack_q.slack <= CloseFar;
      end else if (left[RoomW]) begin
        slack_q.slack <= '0;
      end else begin
        slack_q.slack <= close_t'(left);
      end
    end
  end

  // frame and trimmed bytes, a cut-through frame hands back at its last beat what it did not send
  assign tx_span   = span_t'(tx_start_i.len_bytes) + span_t'(OverheadBytes);
  assign trim_span = tx_start_i.trim ? span_t'(tx_start_i.trim_bytes) : '0;

  // Line-rate count of the wire, drained by the block clock whatever the time input does. It
  // rests at LineFloor, 17 ns for one advance and the fraction of the time input, so that its
  // nanosecond part is a busy time after the previous gate time.
  assign line_trim = line_add(trim_span);
  assign line_base = (line_q > LineFloor + line_trim) ? line_q - line_trim : LineFloor;
  assign line_sum  = {1'b0, line_base} + (LineW + 1)'(tx_start_i.valid ? line_add(tx_span) : '0);
  assign line_diff = line_sum - (LineW + 1)'(LineDrain);

  always_comb begin
    if (line_sum < LineLow) begin
      line_d = LineFloor;
    end else if (line_diff[LineW]) begin
      line_d = LineFar;
    end else begin
      line_d = line_diff[LineW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= LineFloor;
    end else begin
      line_q <= line_d;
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
                                             (guard_ns(
          query_i.len_bytes
      ) <= slack_q.slack)));
      // the margin covers the largest advance of one cycle, so that a frame that is not refused
      // fits from the first cycle of the longest window
      status_q.be_never_fits <= query_i.valid && enable_i && slack_q.valid && (({1'b0, guard_ns(
          query_i.len_bytes
      )} + (CloseW + 1)'(FitMarginNs)) > {1'b0, info_i[slack_q.list].window});
    end
  end

  assign status_o = status_q;

  `MTM_ASSERT_KNOWN(StatusKnown, status_o)
  `MTM_ASSERT_KNOWN(QueryKnown, query_i.valid)
  `MTM_ASSERT_KNOWN(StartKnown, tx_start_i.valid)
  // the lag is only exact while the advance is ordinary
  assign advance = lag_t'(tb_i.ns[TapGate] - tb_i.ns[TapPrev]);
  assign advance_ordinary = (advance >= AdvanceLow) && (advance <= AdvanceHigh);

  `MTM_ASSERT(AdvanceOrdinary, tb_i.valid[TapPrev] && !tb_i.mark[TapGate] |-> advance_ordinary)
  `MTM_ASSERT(GateTimeCopy, gate_ns_q == tb_i.ns[TapGate])
  `MTM_ASSERT(LineBelowLimit, line_q != LineFar)
  `MTM_ASSERT(LineAboveFloor, line_q >= LineFloor)
  `MTM_COVER(LineAboveLag, line_busy > busy_t'(lag_q))
  `MTM_COVER(CloseFromHandover, use_handover)

endmodule
