package mtm_pkg;

  // build selection
`ifdef MTM_BUILD_FORMAL
  localparam int unsigned NumPorts = 2;
  localparam int unsigned NumBanks = 6;
  localparam int unsigned BankWords = 8;
  localparam int unsigned FixedBanks = 1;
  localparam int unsigned PoolSegBanks = 1;
  localparam int unsigned MaxFrameBytes = 28;
  localparam int unsigned MinFrameBytes = 4;
  localparam int unsigned NumDescs = 8;
  localparam int unsigned MaxDetours = 4;
`elsif MTM_BUILD_SMALL
  localparam int unsigned NumPorts = 8;
  localparam int unsigned NumBanks = 64;
  localparam int unsigned BankWords = 512;
  localparam int unsigned FixedBanks = 2;
  localparam int unsigned PoolSegBanks = 1;
  localparam int unsigned MaxFrameBytes = 1522;
  localparam int unsigned MinFrameBytes = 64;
  localparam int unsigned NumDescs = 256;
  localparam int unsigned MaxDetours = 8;
`else
  localparam int unsigned NumPorts = 16;
  localparam int unsigned NumBanks = 128;
  localparam int unsigned BankWords = 512;
  localparam int unsigned FixedBanks = 2;
  localparam int unsigned PoolSegBanks = 1;
  localparam int unsigned MaxFrameBytes = 1522;
  localparam int unsigned MinFrameBytes = 64;
  localparam int unsigned NumDescs = 512;
  localparam int unsigned MaxDetours = 8;
`endif

  // word and frame geometry
  localparam int unsigned WordBits = 32;
  localparam int unsigned WordBytes = 4;
  localparam int unsigned MaxFrameWords = (MaxFrameBytes + WordBytes - 1) / WordBytes + 1;
  localparam int unsigned NumStreams = 64;
  localparam int unsigned StagingWords = 1024;

  // queues, contexts and banks
  localparam int unsigned NumQueues = 2 * NumPorts;
  localparam int unsigned NumContexts = 2 * NumPorts;
  localparam int unsigned NumAged = NumContexts + NumPorts;
  localparam int unsigned NumFixedBanks = NumQueues * FixedBanks;
  localparam int unsigned NumPoolBanks = NumBanks - NumFixedBanks;
  localparam int unsigned SegWords = FixedBanks * BankWords;
  localparam int unsigned PoolSegWords = PoolSegBanks * BankWords;
  localparam int unsigned MaxQueueWords = SegWords + NumPoolBanks * BankWords;

  // widths
  localparam int unsigned PortW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned QueueW = $clog2(NumQueues);
  localparam int unsigned CtxW = $clog2(NumContexts);
  localparam int unsigned AgedW = $clog2(NumAged);
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned RowW = $clog2(BankWords);
  localparam int unsigned SegW = $clog2(SegWords);
  localparam int unsigned PoolSegWordW = $clog2(PoolSegWords);
  localparam int unsigned VposW = $clog2(2 * MaxQueueWords);
  localparam int unsigned LenW = 11;
  localparam int unsigned RsvW = 9;
  localparam int unsigned StreamW = $clog2(NumStreams);
  localparam int unsigned ITimeW = 9;
  localparam int unsigned ITimeLsb = 6;
  localparam int unsigned AgeW = 10;
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbProtW = 3;

  // pool segments
  localparam int unsigned NumPoolSegs = NumPoolBanks / PoolSegBanks;
  localparam int unsigned PoolSegW = (NumPoolSegs > 1) ? $clog2(NumPoolSegs) : 1;
  localparam int unsigned SegCountW = $clog2(NumPoolSegs + 1);
  localparam int unsigned FixCountW = SegW + 1;
  localparam int unsigned ThresholdW = 10;
  localparam int unsigned ThresholdReset = 717;

  // multicast ring
  localparam int unsigned MaxRingBanks = NumPorts;
  localparam int unsigned MaxRingWords = MaxRingBanks * BankWords;
  localparam int unsigned RingVposW = $clog2(2 * MaxRingWords);
  localparam int unsigned RingShift = $clog2(MaxRingBanks);
  localparam int unsigned RingBankW = (MaxRingBanks > 1) ? RingShift : 1;
  localparam int unsigned DescW = $clog2(NumDescs);
  localparam int unsigned DescCountW = $clog2(NumDescs + 1);
  localparam int unsigned RefLimit = SegWords;
  localparam int unsigned RingLeadWords = 4;
  localparam int unsigned RingBufWords = 16;
  localparam int unsigned RefVposBits = 22;
  localparam int unsigned RefDescBits = 9;

  // cut-through timing, a scheduled context at age 0 in c0 + 3
  localparam int unsigned CtLatency = 12;
  localparam int unsigned CtStartAge = CtLatency - 3;

  typedef logic [PortW-1:0] port_t;
  typedef logic [NumPorts-1:0] portmap_t;
  typedef logic [QueueW-1:0] queue_t;
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [AgedW-1:0] aged_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [VposW-1:0] vpos_t;
  typedef logic [LenW-1:0] len_t;
  typedef logic [RsvW-1:0] rsv_t;
  typedef logic [StreamW-1:0] stream_t;
  typedef logic [ITimeW-1:0] itime_t;
  typedef logic [AgeW-1:0] age_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [WordBytes-1:0] keep_t;

  typedef logic [PoolSegW-1:0] seg_t;
  typedef logic [SegCountW-1:0] seg_count_t;
  typedef logic [FixCountW-1:0] fix_count_t;
  typedef logic [ThresholdW-1:0] threshold_t;

  typedef logic [RingVposW-1:0] ring_vpos_t;
  typedef logic [RingBankW-1:0] ring_bank_t;
  typedef logic [DescW-1:0] desc_t;
  typedef logic [DescCountW-1:0] desc_count_t;

  typedef enum logic [1:0] {
    RingOff  = 2'd0,
    RingHalf = 2'd1,
    RingFull = 2'd2
  } ring_size_e;

  typedef enum logic {
    ClassBestEffort = 1'b0,
    ClassScheduled  = 1'b1
  } class_e;

  // ingress tuser, sampled on the first beat except fcs_error on the last
  typedef struct packed {
    logic     fcs_error;
    stream_t  stream;
    class_e   cls;
    portmap_t dest;
  } ing_user_t;

  // egress tuser
  typedef struct packed {
    itime_t itime;
    logic   errored;
  } egr_user_t;

  localparam int unsigned IngUserW = $bits(ing_user_t);
  localparam int unsigned EgrUserW = $bits(egr_user_t);

  // frame header word
  typedef struct packed {
    itime_t itime;
    logic   mcref;
    logic   errored;
    logic   open;
    rsv_t   rsv_words;
    len_t   len_bytes;
  } header_t;

  // stream table entry
  typedef struct packed {
    logic enable;
    len_t max_len;
  } stream_cfg_t;

  // ingress to reserve
  typedef struct packed {
    logic  valid;
    port_t dest;
    rsv_t  words;
  } sched_rsv_req_t;

  typedef struct packed {
    logic valid;
    logic ok;
  } sched_rsv_rsp_t;

  typedef struct packed {
    logic     valid;
    portmap_t dest;
    rsv_t     words;
  } be_rsv_req_t;

  // RsvDestDrop drops a multicast frame that no destination accepted, counted at the egress ports
  typedef enum logic [2:0] {
    RsvOk        = 3'd0,
    RsvQueueFull = 3'd1,
    RsvPoolFull  = 3'd2,
    RsvRingDrop  = 3'd3,
    RsvDestDrop  = 3'd4
  } rsv_status_e;

  typedef struct packed {
    logic        valid;
    rsv_status_e status;
    portmap_t    accepted;
  } be_rsv_rsp_t;

  typedef struct packed {
    logic   valid;
    class_e cls;
    logic   last;
    logic   rewrite;
    word_t  data;
  } wr_req_t;

  // reserve to bank array and egress
  typedef struct packed {
    logic  en;
    bank_t bank;
    row_t  row;
  } bank_cmd_t;

  typedef struct packed {
    logic    valid;
    vpos_t   base;
    logic    done;
    header_t final_hdr;
    age_t    age;
  } head_status_t;

  // words of one segment from vpos origin on; a pool run also keeps the fixed count to return to
  typedef struct packed {
    logic       pool;
    seg_t       seg;
    vpos_t      origin;
    fix_count_t ret_count;
  } run_t;

  // detour of a best-effort queue, from its leave vpos to its return to the fixed segment
  typedef struct packed {
    logic       valid;
    vpos_t      leave;
    seg_t       first;
    fix_count_t ret_count;
  } detour_t;

  // continuation after the last word of a pool segment
  typedef struct packed {
    logic set;
    logic ret;
    seg_t next;
  } link_t;

  typedef struct packed {
    logic       enable;
    threshold_t threshold;
  } pool_cfg_t;

  // egress to reserve and pool, per best-effort queue
  typedef struct packed {
    logic       seg_free;
    seg_t       seg;
    logic       retire;
    fix_count_t fixed_release;
  } be_read_evt_t;

  typedef struct packed {seg_count_t in_use;} pool_status_t;

  // multicast reference word in a best-effort queue
  typedef struct packed {
    logic [RefDescBits-1:0] desc;
    logic                   mcref;
    logic [RefVposBits-1:0] vpos;
  } ref_word_t;

  // ring size change, register block to pool
  typedef struct packed {
    logic       valid;
    ring_size_e size;
  } ring_size_req_t;

  typedef struct packed {
    logic done;
    logic error;
  } ring_size_rsp_t;

  // ring frame allocated by a multicast decision, or refused for lack of room
  typedef struct packed {
    logic     valid;
    rsv_t     words;
    portmap_t dests;
    logic     refused;
  } ring_alloc_t;

  // egress finished a ring frame
  typedef struct packed {
    logic  valid;
    desc_t desc;
  } desc_clear_t;

  typedef struct packed {
    ring_size_e  size;
    logic        change;
    logic        empty;
    ring_vpos_t  words;
    desc_count_t descs;
    logic        lent;
  } ring_status_t;

  // ring bank offered to one egress in one cycle
  typedef struct packed {
    logic       valid;
    ring_bank_t bank;
  } ring_offer_t;

  // egress to gate
  typedef struct packed {
    logic valid;
    len_t len_bytes;
  } gate_query_t;

  typedef struct packed {
    logic sched_open;
    logic be_open;
    logic be_fits;
    logic be_never_fits;
  } gate_status_t;

  typedef struct packed {
    logic   valid;
    class_e cls;
    len_t   len_bytes;
    logic   trim;
    len_t   trim_bytes;
  } tx_start_t;

  // register window forwarded to the gate units
  typedef struct packed {
    logic                valid;
    logic                write;
    logic [ApbAddrW-1:0] addr;
    word_t               wdata;
  } reg_req_t;

  typedef struct packed {
    logic  ready;
    logic  error;
    word_t rdata;
  } reg_rsp_t;

  // event pulses for the counters
  typedef struct packed {
    logic frame_in;
    logic staging_full;
    logic fcs_error;
    logic runt;
    logic oversize;
    logic bad_tkeep;
    logic bad_dest;
    logic bad_stream;
    logic sched_full;
    logic be_full;
    logic pool_full;
    logic ring_drop;
    logic truncated;
    logic reset_discard;
  } ing_evt_t;

  typedef struct packed {
    logic frame_out;
    logic ct_errored;
    logic ct_skipped;
    logic underrun;
    logic too_long;
  } egr_evt_t;

  // queue and context numbering
  function automatic queue_t queue_of(class_e cls, port_t port);
    return queue_t'({cls, port});
  endfunction

  function automatic ctx_t ctx_of(class_e cls, port_t port);
    return ctx_t'({cls, port});
  endfunction

  // fixed and pool segment striping
  localparam int unsigned FixedShift = $clog2(FixedBanks);
  localparam int unsigned PoolSegShift = $clog2(PoolSegBanks);

  function automatic bank_t fixed_bank(queue_t q, vpos_t v);
    return bank_t'((int'(q) << FixedShift) | (int'(v) & (FixedBanks - 1)));
  endfunction

  function automatic row_t fixed_row(vpos_t v);
    return row_t'(int'(v) >> FixedShift);
  endfunction

  // word placement in a run, fixed or pool; the return count takes no part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_cmd_t run_place(queue_t q, run_t run, vpos_t v);
    vpos_t offset;
    bank_cmd_t cmd;
    offset = v - run.origin;
    cmd.en = 1'b1;
    if (run.pool) begin
      cmd.bank = bank_t'(NumFixedBanks + ((int'(run.seg) << PoolSegShift) |
                                          (int'(offset) & (PoolSegBanks - 1))));
      cmd.row = row_t'(int'(offset) >> PoolSegShift);
    end else begin
      cmd.bank = fixed_bank(q, offset);
      cmd.row  = fixed_row(offset);
    end
    return cmd;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ring geometry
  function automatic int unsigned ring_banks(ring_size_e size);
    unique case (size)
      RingHalf: return MaxRingBanks / 2;
      RingFull: return MaxRingBanks;
      default:  return 0;
    endcase
  endfunction

  function automatic int unsigned ring_words(ring_size_e size);
    return ring_banks(size) * BankWords;
  endfunction

  function automatic logic ring_claims(ring_size_e size, seg_t seg);
    return int'(seg) + (ring_banks(size) >> PoolSegShift) >= NumPoolSegs;
  endfunction

  function automatic bank_cmd_t ring_place(ring_size_e size, ring_vpos_t v);
    bank_cmd_t   cmd;
    int unsigned shift;
    shift = (size == RingHalf) ? RingShift - 1 : RingShift;
    cmd.en = 1'b1;
    cmd.bank = bank_t'(NumBanks - ring_banks(size) + (int'(v) & ((1 << shift) - 1)));
    cmd.row = row_t'(int'(v) >> shift);
    return cmd;
  endfunction

  // rotation phase counts cycles from the first cycle out of reset, modulo N. The port sum wraps
  // by itself because NumPorts is a power of two, which mtm_top and mtm_reserve check.
  function automatic ring_offer_t ring_offer(ring_size_e size, port_t phase, port_t egress);
    ring_offer_t offer;
    port_t sum;
    sum   = phase + egress;
    offer = '0;
    if (size == RingFull) begin
      offer.valid = 1'b1;
      offer.bank  = ring_bank_t'(sum);
    end else if (size == RingHalf) begin
      offer.valid = !sum[0];
      offer.bank  = ring_bank_t'({1'b0, sum} >> 1);
    end
    return offer;
  endfunction

  function automatic word_t ref_word(desc_t desc, ring_vpos_t v);
    ref_word_t word;
    word.desc  = RefDescBits'(desc);
    word.mcref = 1'b1;
    word.vpos  = RefVposBits'(v);
    return word_t'(word);
  endfunction

  // words reserved for a frame, header included
  function automatic rsv_t words_of(len_t len_bytes);
    return rsv_t'(((int'(len_bytes) + WordBytes - 1) >> 2) + 1);
  endfunction

endpackage
