`include "mtm_assert.svh"

module mtm_egress_out
  import mtm_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      load_i,
    input  logic      first_i,
    input  logic      last_i,
    input  word_t     data_i,
    input  class_e    cls_i,
    input  len_t      len_bytes_i,
    input  itime_t    itime_i,
    input  logic      errored_i,
    input  logic      too_long_i,
    input  logic      ct_skipped_i,
    output logic      free_o,
    output logic      underrun_o,
    output tx_start_t tx_start_o,
    output logic      m_tvalid_o,
    input  logic      m_tready_i,
    output word_t     m_tdata_o,
    output keep_t     m_tkeep_o,
    output logic      m_tlast_o,
    output egr_user_t m_tuser_o,
    output egr_evt_t  evt_o
);

  localparam int unsigned PaceStep = 125;
  localparam int unsigned PhaseW = 8;
  localparam int unsigned RestartHold = 2;
  localparam int unsigned HoldW = $clog2(RestartHold + 1);

  function automatic keep_t last_keep(logic [1:0] tail_bytes);
    unique case (tail_bytes)
      2'd1: return 4'b0001;
      2'd2: return 4'b0011;
      2'd3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  logic out_underrun_q, out_underrun_d;
  logic wire_q, wire_d;
  rsv_t wire_taken_q, wire_taken_d;
  rsv_t wire_due_q, wire_due_d;
  logic [PhaseW-1:0] wire_phase_q, wire_phase_d;
  logic m_tvalid_q, m_tvalid_d;
  logic [HoldW-1:0] m_hold_q, m_hold_d;
  word_t m_tdata_q, m_tdata_d;
  keep_t m_tkeep_q, m_tkeep_d;
  logic m_tlast_q, m_tlast_d;
  egr_user_t m_tuser_q, m_tuser_d;
  logic m_first_q, m_first_d;
  class_e m_cls_q, m_cls_d;
  len_t m_len_q, m_len_d;
  len_t start_len_q;
  egr_evt_t evt_q, evt_d;

  logic out_free;
  logic tx_start_now;
  logic tx_trim_now;
  logic m_held;
  logic wire_restart;
  logic underrun_now;
  rsv_t step_due;
  logic [PhaseW-1:0] step_phase;
  rsv_t take_count;
  logic restart_keep;

  assign out_free = !m_tvalid_q || m_tready_i;
  assign tx_start_now = m_tvalid_q && m_tready_i && m_first_q;

  // A cut-through frame starts with its reserved length on the wire model, so its last beat hands
  // back the bytes it did not use.
  assign tx_trim_now = m_tvalid_q && m_tready_i && m_tlast_q && !m_first_q && (start_len_q > m_len_q);

  // Beat k is due by t + ceil(2.048 (k - j)) after the take of beat j in cycle t, where j is the
  // first beat or a beat the MAC held in both cycles before. A one-cycle hold leaves the due count
  // running, because a MAC that holds beats one cycle at a time would otherwise hide an egress that
  // falls behind line rate.
  assign m_held = m_tvalid_q && !m_tready_i;
  assign m_hold_d = !m_held ? '0 : (m_hold_q == HoldW'(RestartHold)) ? m_hold_q : m_hold_q + 1'b1;
  assign wire_restart = m_tvalid_q && m_tready_i && (m_first_q || (m_hold_q == HoldW'(RestartHold)));
  assign underrun_now = wire_q && !m_tvalid_q && (wire_taken_q < wire_due_q);
  assign out_underrun_d = !first_i && (out_underrun_q || underrun_now);

  // due count after this cycle's step
  always_comb begin
    logic [PhaseW:0] phase_sum;
    step_due   = wire_due_q;
    step_phase = wire_phase_q;
    phase_sum  = {1'b0, wire_phase_q} + (PhaseW + 1)'(PaceStep);
    if (wire_q) begin
      step_phase = phase_sum[PhaseW-1:0];
      if (phase_sum[PhaseW] && (wire_due_q != '1)) begin
        step_due = wire_due_q + 1'b1;
      end
    end
  end

  // A MAC ahead of the due count would move every later due cycle earlier by restarting it, so a
  // restart after the first beat keeps the running count when that one is behind. Both counts
  // advance by PaceStep a cycle, so the smaller stays the smaller.
  assign take_count   = m_first_q ? rsv_t'(1) : wire_taken_q + 1'b1;
  assign restart_keep = !m_first_q && ({step_due, step_phase} < {take_count, PhaseW'(PaceStep)});

  // beats due on the wire
  always_comb begin
    wire_d = wire_q;
    wire_taken_d = wire_taken_q;
    wire_due_d = step_due;
    wire_phase_d = step_phase;
    if (m_tvalid_q && m_tready_i) begin
      wire_taken_d = take_count;
      if (m_tlast_q) begin
        wire_d = 1'b0;
      end
    end
    if (wire_restart && !restart_keep) begin
      wire_due_d   = take_count;
      wire_phase_d = PhaseW'(PaceStep);
    end
    if (tx_start_now) begin
      wire_d = !m_tlast_q;
    end
  end

  // output register
  always_comb begin
    m_tvalid_d = m_tvalid_q;
    m_tdata_d = m_tdata_q;
    m_tkeep_d = m_tkeep_q;
    m_tlast_d = m_tlast_q;
    m_tuser_d = m_tuser_q;
    m_first_d = m_first_q;
    m_cls_d = m_cls_q;
    m_len_d = m_len_q;
    if (out_free) begin
      m_tvalid_d = load_i;
      if (load_i) begin
        m_tdata_d = data_i;
        m_tlast_d = last_i;
        m_tkeep_d = last_i ? last_keep(len_bytes_i[1:0]) : '1;
        m_tuser_d.itime = itime_i;
        m_tuser_d.errored = last_i && (errored_i || (!first_i && (out_underrun_q || underrun_now)));
        m_first_d = first_i;
        m_cls_d = cls_i;
        m_len_d = len_bytes_i;
      end
    end
  end

  // events
  always_comb begin
    evt_d = '0;
    evt_d.too_long = too_long_i;
    evt_d.ct_skipped = ct_skipped_i;
    evt_d.underrun = underrun_now && !out_underrun_q;
    evt_d.ct_errored = load_i && last_i && errored_i;
    evt_d.frame_out = load_i && last_i;
  end

  // registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_underrun_q <= 1'b0;
      wire_q <= 1'b0;
      wire_taken_q <= '0;
      wire_due_q <= '0;
      wire_phase_q <= '0;
      m_tvalid_q <= 1'b0;
      m_hold_q <= '0;
      m_tdata_q <= '0;
      m_tkeep_q <= '0;
      m_tlast_q <= 1'b0;
      m_tuser_q <= '0;
      m_first_q <= 1'b0;
      m_cls_q <= ClassBestEffort;
      m_len_q <= '0;
      start_len_q <= '0;
      evt_q <= '0;
    end else begin
      out_underrun_q <= out_underrun_d;
      wire_q <= wire_d;
      wire_taken_q <= wire_taken_d;
      wire_due_q <= wire_due_d;
      wire_phase_q <= wire_phase_d;
      m_tvalid_q <= m_tvalid_d;
      m_hold_q <= m_hold_d;
      m_tdata_q <= m_tdata_d;
      m_tkeep_q <= m_tkeep_d;
      m_tlast_q <= m_tlast_d;
      m_tuser_q <= m_tuser_d;
      m_first_q <= m_first_d;
      m_cls_q <= m_cls_d;
      m_len_q <= m_len_d;
      if (tx_start_now) begin
        start_len_q <= m_len_q;
      end
      evt_q <= evt_d;
    end
  end

  // outputs
  assign free_o = out_free;
  assign underrun_o = underrun_now;
  assign tx_start_o = '{
          valid: tx_start_now,
          cls: m_cls_q,
          len_bytes: m_len_q,
          trim: tx_trim_now,
          trim_bytes: start_len_q - m_len_q
      };
  assign m_tvalid_o = m_tvalid_q;
  assign m_tdata_o = m_tdata_q;
  assign m_tkeep_o = m_tkeep_q;
  assign m_tlast_o = m_tlast_q;
  assign m_tuser_o = m_tuser_q;
  assign evt_o = evt_q;

  // loads only into a free register
  `MTM_ASSERT(a_load_free, load_i |-> out_free)
  `MTM_ASSERT(a_first_loads, first_i |-> load_i)
  `MTM_ASSERT_KNOWN(a_load_known, {load_i, first_i})

  // axi stability
  `MTM_ASSERT(a_axi_hold, m_tvalid_o && !m_tready_i |=> m_tvalid_o && $stable(m_tdata_o) && $stable
                          (m_tkeep_o) && $stable(m_tlast_o) && $stable(m_tuser_o))
  `MTM_ASSERT_KNOWN(a_axi_valid_known, m_tvalid_o)
  `MTM_ASSERT_KNOWN(a_axi_data_known,
                    m_tvalid_o ? {m_tdata_o, m_tkeep_o, m_tlast_o, m_tuser_o} : '0)
  `MTM_ASSERT(a_tx_start_first, tx_start_o.valid |-> m_tvalid_o && m_tready_i)
  `MTM_ASSERT(a_tx_trim_last, tx_start_o.trim |-> m_tlast_o && !tx_start_o.valid)

  // restart at the take of a beat held in both cycles before, and at no other take after the first
  `MTM_ASSERT(a_restart_two_holds, m_tvalid_o && m_tready_i && !m_first_q |-> wire_restart == ($past
                                   (m_held) && $past(m_held, 2)))

  // nothing is due just after a restart, and a restart after the first beat never makes a beat
  // due earlier
  `MTM_ASSERT(a_restart_not_due, wire_restart |=> !underrun_o ##1 !underrun_o)
  `MTM_ASSERT(a_restart_not_earlier,
              wire_restart && !m_first_q |-> {wire_due_d, wire_phase_d} <= {step_due, step_phase})

endmodule
