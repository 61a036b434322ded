`include "mtm_assert.svh"

module mtm_cover_gate_exec
  import mtm_pkg::*;
  import mtm_gate_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input gate_tb_t   tb_i,
    input logic       load_i,
    input logic       event_due_i,
    input logic       take_handover_i,
    input gate_slot_t upcoming_i,
    input logic       cur_valid_i,
    input gate_slot_t next_i,
    input gate_slot_t handover_i,
    input gate_slot_t resolve_next_i
);

  logic forward;
  logic backward;
  logic lead_valid;
  gate_ns_t lead_ns;
  logic entry_pending;
  logic wrap_pending;
  logic handover_pending;
  logic later_cycle;
  logic earlier_cycle;

  // step direction at the time input, with a list in force
  assign forward = tb_i.step && cur_valid_i && (tb_i.in_ns > tb_i.prev_ns);
  assign backward = tb_i.step && cur_valid_i && (tb_i.in_ns < tb_i.prev_ns);

  // An event is inside the delay window when the time input has passed it and the executor,
  // which runs GateLead cycles ahead of the gate, has not reached it yet.
  assign lead_valid = tb_i.valid[TapLead];
  assign lead_ns = tb_i.ns[TapLead];
  assign entry_pending = lead_valid && !take_handover_i && next_i.valid &&
      (next_i.start > lead_ns) && (next_i.start <= tb_i.prev_ns) && (next_i.index != '0);
  assign wrap_pending = lead_valid && !take_handover_i && next_i.valid &&
      (next_i.start > lead_ns) && (next_i.start <= tb_i.prev_ns) && (next_i.index == '0);
  assign handover_pending = lead_valid && take_handover_i && (handover_i.start > lead_ns) &&
      (handover_i.start <= tb_i.prev_ns);

  // A resolved step lands in another cycle of the list, told by the cycle of the successor it
  // replaces.
  assign later_cycle = load_i && next_i.valid && resolve_next_i.valid &&
      (resolve_next_i.list == next_i.list) && (resolve_next_i.cycle_start > next_i.cycle_start);
  assign earlier_cycle = load_i && next_i.valid && resolve_next_i.valid &&
      (resolve_next_i.list == next_i.list) && (resolve_next_i.cycle_start < next_i.cycle_start);

  // events
  `MTM_COVER(gate_event_entry, event_due_i && !take_handover_i && upcoming_i.index != '0)
  `MTM_COVER(gate_event_wrap, event_due_i && !take_handover_i && upcoming_i.index == '0)
  `MTM_COVER(gate_event_handover, event_due_i && take_handover_i)

  // steps
  `MTM_COVER(gate_step_forward, forward)
  `MTM_COVER(gate_step_backward, backward)
  `MTM_COVER(gate_step_forward_cycle, later_cycle)
  `MTM_COVER(gate_step_backward_cycle, earlier_cycle)
  `MTM_COVER(gate_step_forward_window_entry, forward && entry_pending)
  `MTM_COVER(gate_step_forward_window_wrap, forward && wrap_pending)
  `MTM_COVER(gate_step_forward_window_handover, forward && handover_pending)
  `MTM_COVER(gate_step_backward_window_entry, backward && entry_pending)
  `MTM_COVER(gate_step_backward_window_wrap, backward && wrap_pending)
  `MTM_COVER(gate_step_backward_window_handover, backward && handover_pending)

endmodule

bind mtm_gate_exec mtm_cover_gate_exec u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tb_i           (tb_i),
    .load_i         (load),
    .event_due_i    (event_due),
    .take_handover_i(take_handover),
    .upcoming_i     (upcoming),
    .cur_valid_i    (cur_q.valid),
    .next_i         (next_q),
    .handover_i     (handover_i),
    .resolve_next_i (resolve_next_i)
);
