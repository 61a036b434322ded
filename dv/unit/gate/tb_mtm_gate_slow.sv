// Best effort after a long run of back-to-back frames with the time input at its slowest ordinary
// advance. The guard band runs on its own behind a time base of its own, so that millions of
// frames take little time, and the entry in force is given to it as the executor would.
module tb_mtm_gate_slow (
    input  logic start_i,
    output logic done_o
);

  import mtm_pkg::*;
  import mtm_gate_pkg::gate_tb_t;
  import mtm_gate_pkg::gate_cur_t;
  import mtm_gate_pkg::list_info_t;

  // figures of the gate specification, typed in independently of the RTL package
  localparam int Delay = 64;
  localparam int SlowAdvance = 3584;
  localparam int FrameBytes = 64;
  localparam longint unsigned Cycle = 100_000;
  localparam longint unsigned ClosedNs = 20_000;
  localparam int Openings = 4;
  localparam int HistDepth = 256;
  localparam longint unsigned NoClose = 65_535;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;

  initial begin
    done_o = 1'b0;
    wait (start_i);
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  // dut
  logic [63:0] time_ns;
  logic [7:0] time_frac;
  gate_tb_t tb_bus;
  gate_cur_t cur;
  list_info_t [1:0] info;
  logic enable = 1'b0;
  gate_query_t query = '0;
  gate_status_t status;
  tx_start_t tx = '0;
  tx_start_t tx_late;
  longint unsigned list_base = 0;

  mtm_gate_timebase u_timebase (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .time_ns_i  (time_ns),
      .time_frac_i(time_frac),
      .tb_o       (tb_bus)
  );

  // the gate registers the start at its input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_late <= '0;
    end else begin
      tx_late <= tx;
    end
  end

  mtm_gate_guard u_guard (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .tb_i      (tb_bus),
      .cur_i     (cur),
      .handover_i('0),
      .info_i    (info),
      .enable_i  (enable),
      .query_i   (query),
      .tx_start_i(tx_late),
      .status_o  (status)
  );

  // Entry in force, in list 0, at the gate time four cycles ahead of the gate (tap 1), as the
  // executor presents it. Entry 0 closes best effort for ClosedNs, and entry 1 keeps it open to
  // the end of the cycle, where the next close is. The close after entry 0 lies 80 us past its end
  // and counts as none.
  function automatic gate_cur_t slot_at(longint unsigned t, bit valid);
    gate_cur_t slot;
    longint unsigned cycle_start;
    slot = '0;
    if (!valid || t < list_base) return slot;
    cycle_start = t - (t - list_base) % Cycle;
    slot.valid = 1'b1;
    if (t - cycle_start < ClosedNs) begin
      slot.gates = '{be: 1'b0, sched: 1'b1};
      slot.stop = cycle_start + ClosedNs;
      slot.close_far = Cycle - ClosedNs >= NoClose;
      slot.close_gap = slot.close_far ? '1 : 16'(Cycle - ClosedNs);
    end else begin
      slot.gates = '{be: 1'b1, sched: 1'b1};
      slot.stop = cycle_start + Cycle;
      slot.close_far = 1'b0;
      slot.close_gap = '0;
    end
    return slot;
  endfunction

  assign cur = slot_at(tb_bus.ns[1], tb_bus.valid[1]);

  // the longest best-effort window saturates
  always_comb begin
    info = '0;
    info[0].window = 16'(NoClose);
    info[1].window = 16'(NoClose);
  end

  // time input, hist[c % HistDepth] is the input during cycle c
  logic [71:0] hist[HistDepth];
  logic [71:0] time_in = {64'd3_000_000_000_000, 8'd77};

  initial begin
    hist[0]   = time_in;
    time_ns   = time_in[71:8];
    time_frac = time_in[7:0];
  end

  always @(posedge clk) begin
    time_in = time_in + 72'(SlowAdvance);
    hist[(cyc+1)%HistDepth] = time_in;
    time_ns   <= time_in[71:8];
    time_frac <= time_in[7:0];
  end

  function automatic longint unsigned gate_ns(longint c);
    return hist[(c-Delay)%HistDepth][71:8];
  endfunction

  function automatic longint unsigned wire_of(int len);
    return (longint'(len) + 64'd20) * 8;
  endfunction

  // Line-rate count of the wire in 1/8 ns, R of the specification. The frames are started so
  // that the wire is never idle: a frame goes in the cycle in which the one before it leaves.
  longint unsigned line8 = 0;
  bit gated = 1'b0;
  bit sending = 1'b0;
  bit judged = 1'b0;
  bit void_answer = 1'b0;
  longint frames = 0;
  longint wire_free8 = 0;
  gate_query_t query_prev = '0;

  // best-effort frames on the wire, checked against the close once their end is known
  typedef struct {
    longint stop8;
    longint unsigned close;
  } on_wire_t;
  on_wire_t on_wire[$];
  longint checked = 0;

  function automatic longint unsigned close_after(longint unsigned t);
    return list_base + ((t - list_base) / Cycle + 1) * Cycle;
  endfunction

  always @(posedge clk) begin
    bit start;

    // wire counts after the frame of this cycle
    if (tx.valid) begin
      longint from8;
      from8 = (wire_free8 > cyc * 125) ? wire_free8 : cyc * 125;
      wire_free8 = from8 + 8 * longint'(wire_of(int'(tx.len_bytes)));
      if (judged) on_wire.push_back('{stop8: wire_free8, close: close_after(gate_ns(cyc))});
    end
    line8 = line8 + (tx.valid ? 8 * wire_of(int'(tx.len_bytes)) : 0);
    line8 = (line8 > 125) ? line8 - 125 : 0;

    // end of a frame in gate time, the input advancing SlowAdvance/256 ns a cycle
    while (on_wire.size() > 0 && on_wire[0].stop8 / 125 - Delay + 1 <= cyc) begin
      on_wire_t frame;
      longint last;
      logic [71:0] at_end;
      frame  = on_wire.pop_front();
      last   = frame.stop8 / 125;
      at_end = hist[(last-Delay)%HistDepth] + 72'((frame.stop8 % 125) * SlowAdvance / 125);
      if (at_end > {frame.close, 8'h0}) begin
        $fatal(1, "slow run: frame ending at gate time %0d overlaps the close at %0d",
               at_end[71:8], frame.close);
      end
      checked++;
    end

    // Without gating a frame goes in the cycle in which the one before it leaves the wire. With
    // gating the query comes while that frame is about to leave, so a frame that fits starts two
    // cycles later as it ends.
    start = 1'b0;
    if (sending && !gated) begin
      start = line8 <= 125;
    end else if (sending && gated && !void_answer && status.be_fits && query_prev.valid) begin
      start = 1'b1;
    end
    // the query of this cycle is answered after the start and is void
    void_answer = start;
    tx <= '0;
    if (start) begin
      tx <= '{
          valid: 1'b1,
          cls: ClassBestEffort,
          len_bytes: 11'(FrameBytes),
          trim: 1'b0,
          trim_bytes: '0
      };
      frames++;
    end
    query_prev = query;
    query <= '0;
    if (sending && gated && !start && line8 <= 3 * 125) begin
      query <= '{valid: 1'b1, len_bytes: 11'(FrameBytes)};
    end
  end

  // scenario
  initial begin
    longint run_frames;
    longint unsigned now;
    longint unsigned opening;
    longint unsigned bound;
    longint unsigned worst;

    run_frames = 2_000_000;
    void'($value$plusargs("slow_frames=%d", run_frames));
    wait (start_i);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Delay + 20) @(posedge clk);
    if (!tb_bus.valid[1]) $fatal(1, "slow run: no gate time");

    // best effort closed for 20 us in every 100 us, with gating disabled
    now = hist[cyc%HistDepth][71:8];
    list_base = now - Cycle / 2;

    // back-to-back frames with gating disabled
    sending = 1'b1;
    wait (frames >= run_frames);
    @(posedge clk);

    // Gating on. From the first opening on the wire is idle, with the frame before the close
    // gone, and the guard band must let the frame of the first query after it go. One frame time
    // is allowed for the query.
    gated = 1'b1;
    @(posedge clk);
    enable <= 1'b1;
    repeat (2) @(posedge clk);
    judged = 1'b1;
    worst  = 0;
    for (int i = 0; i < Openings; i++) begin
      bit resumed;
      longint unsigned start;
      opening = list_base + ((gate_ns(cyc) - list_base) / Cycle + 1) * Cycle + ClosedNs;
      bound   = opening + wire_of(FrameBytes);
      while (gate_ns(cyc) < opening) @(posedge clk);
      resumed = 1'b0;
      while (!resumed) begin
        // first beat of a frame that fits is presented in this cycle
        if (tx.valid) begin
          resumed = 1'b1;
          start   = gate_ns(cyc);
        end else if (gate_ns(cyc) > bound) begin
          $fatal(1, "slow run: no best-effort frame by gate time %0d, opening at %0d", bound,
                 opening);
        end else begin
          @(posedge clk);
        end
      end
      if (start < opening) $fatal(1, "slow run: frame started at %0d before the opening", start);
      if (start - opening > worst) worst = start - opening;
      $display("slow run: opening at gate time %0d, best effort resumed %0d ns after it", opening,
               start - opening);
    end
    sending = 1'b0;
    repeat (2000) @(posedge clk);
    if (checked < Openings * 100)
      $fatal(1, "slow run: only %0d gated frames judged on the wire", checked);
    $display(
        "slow run: %0d frames at %0d/256 ns a cycle over %0d cycles, latest resume %0d ns after an opening (bound %0d ns), %0d gated frames before their close on the wire",
        frames, SlowAdvance, cyc, worst, wire_of(FrameBytes), checked);
    done_o = 1'b1;
  end

endmodule
