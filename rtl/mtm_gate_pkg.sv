package mtm_gate_pkg;

  import mtm_pkg::*;

  // gate pipeline
  // The executor runs GateLead cycles ahead of the gate, so that the guard band has the next
  // close of the cycle in which a queried frame would start.
  localparam int unsigned GateDelay = 64;
  localparam int unsigned GateLead = 5;
  localparam int unsigned GateTaps = GateLead + 2;
  localparam int unsigned TapLead = 0;
  localparam int unsigned TapGuard = GateLead - 3;
  localparam int unsigned TapGate = GateLead;
  localparam int unsigned TapPrev = GateLead + 1;

  // time base, advance in 1/256 ns
  localparam int unsigned NsW = 64;
  localparam int unsigned FracW = 8;
  localparam int unsigned TimeW = NsW + FracW;
  localparam int unsigned AdvanceW = 13;
  localparam int unsigned AdvanceMin = 3584;
  localparam int unsigned AdvanceMax = 4416;
  localparam int unsigned DelayDepth = 64;
  localparam int unsigned DelayPtrW = $clog2(DelayDepth);
  localparam int unsigned DelayW = AdvanceW + 1;
  localparam int unsigned DelayRead = GateDelay - GateLead - 1;
  localparam int unsigned RecentCycles = GateDelay + 1;

  // gate lists
  localparam int unsigned ListDepth = 64;
  localparam int unsigned IndexW = $clog2(ListDepth);
  localparam int unsigned LengthW = IndexW + 1;
  localparam int unsigned OffsetW = 30;
  localparam int unsigned CycleW = OffsetW + 1;
  localparam int unsigned MinEntryNs = 1000;
  localparam int unsigned MaxCycleNs = 1 << OffsetW;
  localparam int unsigned EntryW = OffsetW + 2;
  localparam int unsigned RemBits = 2;
  localparam int unsigned BaseMarginNs = 25_000;
  localparam int unsigned FitMarginNs = 18;
  localparam int unsigned RemCycles = NsW / RemBits;

  // time to the next best-effort close, all ones means out of reach
  localparam int unsigned CloseW = 16;
  localparam int unsigned CloseRamW = 2 * CloseW;
  localparam int unsigned PairW = IndexW - 1;

  // wire model
  localparam int unsigned ByteNs = 8;
  localparam int unsigned OverheadBytes = 20;
  localparam int unsigned BusyW = 32;
  localparam int unsigned RoomW = BusyW + 1;
  localparam int unsigned LagW = 8;

  // Line-rate count of the wire in 1/32768 ns, every term scaled by 4097/4096 so that it reads
  // as gate time at the fastest rate covered. The drain is 15.625 ns a cycle.
  localparam int unsigned RateShift = 12;
  localparam int unsigned LineFracW = 15;
  localparam int unsigned LineW = 32;
  localparam int unsigned LineDrain = 512_125;
  localparam int unsigned LineFloorNs = 17;
  localparam int unsigned GuardBytes = OverheadBytes + 4;
  localparam int unsigned SpanW = LenW + 1;
  localparam int unsigned ByteShift = 3;
  localparam int unsigned LineLowShift = 6;

  // register window of one port, word offsets
  localparam int unsigned RegWindowW = 10;
  localparam int unsigned RegBaseLo = 'h100;
  localparam int unsigned RegBaseHi = 'h104;
  localparam int unsigned RegCycle = 'h108;
  localparam int unsigned RegLength = 'h10C;
  localparam int unsigned RegControl = 'h110;
  localparam int unsigned RegStatus = 'h114;
  localparam int unsigned RegActBaseLo = 'h118;
  localparam int unsigned RegActBaseHi = 'h11C;
  localparam int unsigned RegActCycle = 'h120;
  localparam int unsigned RegActLength = 'h124;
  localparam int unsigned RegActWindow = 'h128;

  typedef logic [NsW-1:0] gate_ns_t;
  typedef logic [TimeW-1:0] gate_time_t;
  typedef logic [AdvanceW-1:0] advance_t;
  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [CycleW-1:0] cycle_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [LengthW-1:0] length_t;
  typedef logic [CloseW-1:0] close_t;
  typedef logic [PairW-1:0] pair_t;
  typedef logic [BusyW-1:0] busy_t;
  typedef logic [RoomW-1:0] room_t;
  typedef logic [LagW-1:0] lag_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [SpanW-1:0] span_t;

  localparam close_t CloseFar = '1;

  typedef struct packed {
    logic be;
    logic sched;
  } gates_t;

  // list RAM word
  typedef struct packed {
    gates_t  gates;
    offset_t offset;
  } gate_entry_t;

  // shared time base bus, tap k carries the gate time of cycle c + GateLead - k
  typedef struct packed {
    logic                    step;
    gate_ns_t                in_ns;
    gate_ns_t                prev_ns;
    gate_ns_t                recent_ns;
    logic [GateTaps-1:0]     valid;
    logic [GateTaps-1:0]     mark;
    gate_ns_t [GateTaps-1:0] ns;
  } gate_tb_t;

  typedef struct packed {
    gate_ns_t base;
    cycle_t   cycle;
    length_t  length;
  } list_cfg_t;

  // facts gathered by the list check
  typedef struct packed {
    gates_t first_gates;
    cycle_t first_span;
    close_t first_close;
    close_t window;
  } list_info_t;

  typedef struct packed {
    logic length;
    logic cycle;
    logic order;
    logic short_entry;
    logic base;
  } refuse_t;

  // one entry placed in time
  typedef struct packed {
    logic     valid;
    logic     handover;
    logic     list;
    index_t   index;
    gates_t   gates;
    gate_ns_t cycle_start;
    gate_ns_t start;
    gate_ns_t stop;
    logic     close_far;
    close_t   close_gap;
  } gate_slot_t;

  // the entry in force, with what the guard and the executor still need of it
  typedef struct packed {
    logic     valid;
    logic     list;
    gates_t   gates;
    gate_ns_t stop;
    logic     close_far;
    close_t   close_gap;
  } gate_cur_t;

  typedef struct packed {
    logic   en;
    logic   list;
    index_t index;
  } list_rd_t;

  // saturating sum used for close distances
  function automatic close_t close_add(cycle_t span, close_t rest);
    logic [CycleW:0] sum;
    sum = {1'b0, span} + (CycleW + 1)'(rest);
    if ((rest == CloseFar) || (sum >= (CycleW + 1)'(CloseFar))) begin
      return CloseFar;
    end
    return close_t'(sum);
  endfunction

  // Guarded wire time, W(L) + 32 ns. The 32 ns cover the 2^-12 share of any W(L) (at most 4.1 ns),
  // the fraction of the time input and one cycle of the MAC.
  function automatic close_t guard_ns(len_t len_bytes);
    return close_t'((int'(len_bytes) + GuardBytes) * ByteNs);
  endfunction

  // wire time on the line count from the span L + 20, 262208 (L + 20) = (L + 20) (2^18 + 2^6)
  function automatic line_t line_add(span_t span);
    return line_t'({span, span, LineLowShift'(0)});
  endfunction

endpackage
