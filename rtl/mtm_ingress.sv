`include "mtm_assert.svh"

module mtm_ingress
  import mtm_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            s_tvalid_i,
    output logic                            s_tready_o,
    input  word_t                           s_tdata_i,
    input  keep_t                           s_tkeep_i,
    input  logic                            s_tlast_i,
    input  ing_user_t                       s_tuser_i,
    input  itime_t                          itime_i,
    input  logic                            enable_i,
    input  stream_cfg_t    [NumStreams-1:0] stream_cfg_i,
    output sched_rsv_req_t                  sched_rsv_req_o,
    input  sched_rsv_rsp_t                  sched_rsv_rsp_i,
    output be_rsv_req_t                     be_rsv_req_o,
    input  logic                            be_rsv_ack_i,
    input  be_rsv_rsp_t                     be_rsv_rsp_i,
    output wr_req_t                         wr_req_o,
    input  logic                            wr_gnt_i,
    output ing_evt_t                        evt_o
);

  localparam int unsigned CtFifoWords = 512;
  localparam int unsigned CtHeadWords = 3;
  localparam int unsigned DescDepth = 64;
  localparam int unsigned EvtW = $bits(ing_evt_t);
  localparam int unsigned EvtSources = 3;
  localparam int unsigned PendW = 2;
  localparam ing_evt_t ResponseEvents = '{
      frame_in: 1'b1,
      be_full: 1'b1,
      pool_full: 1'b1,
      ring_drop: 1'b1,
      default: 1'b0
  };

  typedef enum logic [2:0] {
    RxDiscard,
    RxIdle,
    RxSched,
    RxBest,
    RxDrop
  } rx_state_e;

  typedef enum logic [2:0] {
    SchedIdle,
    SchedReserve,
    SchedDecide,
    SchedHeader,
    SchedData,
    SchedRewrite
  } sched_state_e;

  typedef struct packed {
    logic     valid;
    logic     sched;
    logic     first;
    logic     last;
    logic     fcs_error;
    keep_t    keep;
    word_t    data;
    portmap_t dest;
    itime_t   itime;
  } beat_t;

  typedef struct packed {
    logic truncated;
    logic runt;
    logic bad_tkeep;
    logic fcs_error;
  } sched_cause_t;

  // scheduled beat in the receive stage
  typedef struct packed {
    logic  first;
    logic  last;
    logic  fcs_error;
    logic  bad_keep;
    len_t  bytes;
    word_t data;
  } rx_beat_t;

  // first-beat record of a scheduled frame
  typedef struct packed {
    port_t  dest;
    rsv_t   words;
    itime_t itime;
  } sched_first_t;

  // end record of a scheduled frame, filled at its final stored beat
  typedef struct packed {
    logic         closed;
    rsv_t         count;
    len_t         len;
    logic         errored;
    sched_cause_t cause;
  } sched_end_t;

  typedef logic [PendW-1:0] pend_t;

  // input stage
  rx_state_e rx_state_q;
  rx_state_e rx_state_d;
  beat_t in_q;
  beat_t in_d;
  logic beat;
  logic first;
  logic is_sched;
  logic no_dest;
  logic multi_dest;
  logic bad_dest;
  logic bad_stream;
  logic sched_busy;
  logic accept;
  logic accept_sched;
  stream_cfg_t stream_cfg;
  port_t dest_port;
  rsv_t sched_words;
  sched_first_t first_new;
  ing_evt_t rx_evt;

  // per-beat byte accounting
  logic keep_last_ok;
  logic beat_bad_keep;
  len_t beat_bytes;

  // scheduled reservation
  sched_rsv_req_t sched_rsv_req;
  logic sched_decide_q;
  logic sched_rsp_due_q;
  logic sched_cancel;
  logic sched_release;
  logic sched_start;
  logic sched_wait;
  logic sched_promote;

  // active and waiting frames
  sched_first_t active_first_q;
  sched_end_t active_end_q;
  sched_end_t active_end_d;
  logic wait_valid_q;
  logic [1:0] wait_stored_q;
  sched_first_t wait_first_q;
  sched_end_t wait_end_q;
  sched_end_t wait_end_d;

  // scheduled frame receive
  logic rx_valid_q;
  rx_beat_t rx_q;
  rx_beat_t rx_d;
  logic rx_wait_q;
  logic sched_beat;
  logic rx_open_q;
  rsv_t rx_count_q;
  logic rx_bad_keep_q;
  rsv_t in_limit_q;
  rsv_t rx_limit_q;
  logic rx_kill;
  logic rx_done;
  rsv_t sched_index;
  rsv_t sched_count;
  logic sched_final;
  logic sched_trunc;
  logic sched_bad_keep;
  logic sched_runt;
  logic sched_fcs;
  len_t sched_len;
  sched_cause_t sched_cause;
  sched_end_t rx_end;

  // scheduled write context
  sched_state_e sched_state_q;
  sched_state_e sched_state_d;
  wr_req_t sched_req_q;
  wr_req_t sched_req_d;
  rsv_t sched_sent_q;
  rsv_t sched_sent_d;
  rsv_t sched_next_index;
  logic sched_take;
  logic sched_free;
  logic load_last;
  header_t open_hdr;
  header_t final_hdr;
  ing_evt_t sched_evt;

  // cut-through fifo
  logic fifo_flush;
  logic fifo_keep;
  logic fifo_pop;
  logic fifo_almost_full;
  logic fifo_head_valid;
  logic fifo_head_bypass;
  word_t fifo_head_data;

  // best-effort staging
  wr_req_t be_req;
  logic be_take;
  // the registers count the reservation outcomes from the responses
  /* verilator lint_off UNUSEDSIGNAL */
  ing_evt_t be_evt;
  /* verilator lint_on UNUSEDSIGNAL */
  ing_evt_t be_frame_evt;

  // event merge
  logic [EvtSources-1:0][EvtW-1:0] evt_src;
  pend_t [EvtW-1:0] evt_pend_q;
  pend_t [EvtW-1:0] evt_pend_d;
  logic [EvtW-1:0] evt_d;
  logic evt_backlog_full;

  // assertion terms
  logic sched_hold;
  logic slot_hold;
  logic data_take;
  ing_evt_t evt_q;

  // handshake
  // tready follows the synchronized reset directly, so the first cycle out of reset accepts.
  // Every flop is held in reset while tready is low, so a beat needs no further qualifier.
  assign s_tready_o = rst_ni;
  assign beat = s_tvalid_i;
  assign first = beat && (rx_state_q == RxIdle);

  // first-beat checks
  assign is_sched = s_tuser_i.cls == ClassScheduled;
  assign no_dest = s_tuser_i.dest == '0;
  assign multi_dest = (s_tuser_i.dest & (s_tuser_i.dest - portmap_t'(1))) != '0;
  assign stream_cfg = stream_cfg_i[s_tuser_i.stream];
  assign bad_dest = no_dest || (is_sched && multi_dest);
  assign bad_stream = is_sched && !stream_cfg.enable;

  // The reserve holds one scheduled context per port, so a frame that finds the context busy
  // waits in the cut-through fifo. Only one frame can wait, a third one is refused.
  assign sched_busy = wait_valid_q && !sched_release;
  assign accept = first && enable_i && !bad_dest && !(is_sched && (bad_stream || sched_busy));
  assign accept_sched = accept && is_sched;
  assign sched_words = words_of(stream_cfg.max_len);
  assign first_new = '{dest: dest_port, words: sched_words, itime: itime_i};

  always_comb begin
    dest_port = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (s_tuser_i.dest[p]) begin
        dest_port = port_t'(p);
      end
    end
  end

  always_comb begin
    rx_state_d = rx_state_q;
    if (beat) begin
      if (s_tlast_i) begin
        rx_state_d = RxIdle;
      end else if (first && accept) begin
        rx_state_d = is_sched ? RxSched : RxBest;
      end else if (first) begin
        rx_state_d = RxDrop;
      end
    end
  end

  always_comb begin
    in_d = '0;
    if (beat) begin
      in_d = '{
          valid: accept || (rx_state_q == RxSched) || (rx_state_q == RxBest),
          sched: first ? is_sched : (rx_state_q == RxSched),
          first: first,
          last: s_tlast_i,
          fcs_error: s_tuser_i.fcs_error,
          keep: s_tkeep_i,
          data: s_tdata_i,
          dest: s_tuser_i.dest,
          itime: itime_i
      };
    end
  end

  always_comb begin
    rx_evt = '0;
    rx_evt.reset_discard = beat && s_tlast_i && (rx_state_q == RxDiscard);
    rx_evt.bad_dest = first && enable_i && bad_dest;
    rx_evt.bad_stream = first && enable_i && !bad_dest && bad_stream;
    rx_evt.sched_full = first && enable_i && is_sched && !bad_dest && !bad_stream && sched_busy;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q <= RxDiscard;
      in_q <= '0;
      in_limit_q <= '0;
    end else begin
      rx_state_q <= rx_state_d;
      in_q <= in_d;
      if (accept_sched) begin
        in_limit_q <= sched_words - rsv_t'(1);
      end
    end
  end

  // beat bytes and keep
  assign keep_last_ok = (in_q.keep == 4'b0001) || (in_q.keep == 4'b0011) ||
      (in_q.keep == 4'b0111) || (in_q.keep == 4'b1111);
  assign beat_bad_keep = in_q.last ? !keep_last_ok : (in_q.keep != 4'b1111);

  // A bad keep on the last beat still stores the whole word, so the length stays consistent
  // with the words written.
  always_comb begin
    beat_bytes = len_t'(WordBytes);
    if (in_q.last) begin
      unique case (in_q.keep)
        4'b0001: beat_bytes = len_t'(1);
        4'b0011: beat_bytes = len_t'(2);
        4'b0111: beat_bytes = len_t'(3);
        default: beat_bytes = len_t'(WordBytes);
      endcase
    end
  end

  // scheduled response and context handover
  assign sched_cancel = sched_rsp_due_q && sched_rsv_rsp_i.valid && !sched_rsv_rsp_i.ok;
  assign sched_release = sched_cancel || (sched_take && sched_req_q.rewrite);
  assign sched_start = accept_sched && !wait_valid_q &&
      ((sched_state_q == SchedIdle) || sched_release);
  assign sched_wait = accept_sched && !sched_start;
  assign sched_promote = wait_valid_q && sched_release;

  // the request is made in the one cycle the context spends in SchedReserve
  assign sched_rsv_req = '{
          valid: sched_state_q == SchedReserve,
          dest: active_first_q.dest,
          words: active_first_q.words
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_decide_q <= 1'b0;
      sched_rsp_due_q <= 1'b0;
      active_first_q <= '0;
      wait_valid_q <= 1'b0;
      wait_first_q <= '0;
    end else begin
      if (sched_start) begin
        active_first_q <= first_new;
      end else if (sched_promote) begin
        active_first_q <= wait_first_q;
      end
      sched_decide_q  <= sched_rsv_req.valid;
      sched_rsp_due_q <= sched_decide_q;

      if (sched_wait) begin
        wait_valid_q <= 1'b1;
        wait_first_q <= first_new;
      end else if (sched_promote) begin
        wait_valid_q <= 1'b0;
      end
    end
  end

  // scheduled receive stage
  // Scheduled beats pass one more register before the fifo, so each data word is written one
  // cycle later, in step with the response in R + 2. The egress start check counts the words
  // written since the context was created and relies on that.
  assign rx_d = '{
          first: in_q.first,
          last: in_q.last,
          fcs_error: in_q.fcs_error,
          bad_keep: beat_bad_keep,
          bytes: beat_bytes,
          data: in_q.data
      };

  // A beat in the stage was accepted two cycles before, and its frame was the newest one then.
  // It is the waiting frame if a frame waited in the cycle before and was not promoted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
      rx_wait_q  <= 1'b0;
    end else begin
      rx_valid_q <= in_q.valid && in_q.sched;
      rx_wait_q  <= wait_valid_q && !sched_promote;
    end
  end

  // The stage data and limit are left out of the reset to keep the reset net, which also drives
  // s_tready_o, as light as before. rx_valid_q qualifies them.
  always_ff @(posedge clk_i) begin
    rx_q <= rx_d;
    if (in_q.valid && in_q.sched && in_q.first) begin
      rx_limit_q <= in_limit_q;
    end
  end

  // scheduled receive
  // A refused frame stops storing its remaining beats. When another frame waits, the refused
  // frame has already ended and the beat in the stage belongs to the waiting frame.
  assign rx_kill = sched_cancel && !rx_wait_q;
  assign sched_beat = rx_valid_q && (rx_q.first || rx_open_q) && !rx_kill;
  assign sched_index = rx_q.first ? '0 : rx_count_q;
  assign sched_count = sched_index + rsv_t'(1);
  assign sched_trunc = !rx_q.last && ((sched_count == rx_limit_q) || fifo_almost_full);
  assign sched_final = rx_q.last || sched_trunc;
  assign sched_len = len_t'(sched_index) * len_t'(WordBytes) + rx_q.bytes;
  assign sched_bad_keep = (!rx_q.first && rx_bad_keep_q) || rx_q.bad_keep;
  assign sched_runt = !sched_trunc && (sched_len < len_t'(MinFrameBytes));
  assign sched_fcs = rx_q.last && rx_q.fcs_error;
  assign rx_done = sched_beat && sched_final;

  assign sched_cause = '{
          truncated: sched_trunc,
          runt: sched_runt,
          bad_tkeep: !sched_trunc && !sched_runt && sched_bad_keep,
          fcs_error: !sched_trunc && !sched_runt && !sched_bad_keep && sched_fcs
      };

  assign rx_end = '{
          closed: 1'b1,
          count: sched_count,
          len: sched_len,
          errored: sched_trunc || sched_runt || sched_bad_keep || sched_fcs,
          cause: sched_cause
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_open_q <= 1'b0;
      rx_count_q <= '0;
      rx_bad_keep_q <= 1'b0;
    end else if (sched_beat) begin
      rx_open_q <= !sched_final;
      rx_count_q <= sched_count;
      rx_bad_keep_q <= sched_bad_keep;
    end else if (rx_kill) begin
      rx_open_q <= 1'b0;
    end
  end

  // frame end records
  // The frame in the stage is the waiting one unless it is handed the context in this cycle.
  always_comb begin
    active_end_d = active_end_q;
    wait_end_d   = wait_end_q;
    if (sched_start) begin
      active_end_d = '0;
    end
    if (sched_promote) begin
      active_end_d = wait_end_q;
    end
    if (sched_wait) begin
      wait_end_d = '0;
    end
    if (rx_done && rx_wait_q && !sched_promote) begin
      wait_end_d = rx_end;
    end else if (rx_done) begin
      active_end_d = rx_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_end_q <= '0;
      wait_end_q   <= '0;
    end else begin
      active_end_q <= active_end_d;
      wait_end_q   <= wait_end_d;
    end
  end

  // cut-through fifo
  // A frame refused while the next one waits has ended, and the words behind it belong to the
  // waiting frame. When that frame arrived in the cycle the refused one was promoted, its first
  // word is stored before the response comes, so the flush keeps it (at most one, checked below).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_stored_q <= '0;
    end else if (sched_wait || sched_promote) begin
      wait_stored_q <= '0;
    end else if (sched_beat && rx_wait_q && (wait_stored_q != '1)) begin
      wait_stored_q <= wait_stored_q + 2'd1;
    end
  end

  assign fifo_keep = wait_valid_q && (wait_stored_q != '0);

  mtm_ingress_ctfifo #(
      .Depth    (CtFifoWords),
      .HeadDepth(CtHeadWords)
  ) u_ctfifo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (fifo_flush),
      .keep_i       (fifo_keep),
      .push_i       (sched_beat),
      .push_data_i  (rx_q.data),
      .almost_full_o(fifo_almost_full),
      .pop_i        (fifo_pop),
      .head_valid_o (fifo_head_valid),
      .head_bypass_o(fifo_head_bypass),
      .head_data_o  (fifo_head_data)
  );

  // scheduled write context
  assign sched_take = sched_req_q.valid && wr_gnt_i;
  assign sched_free = !sched_req_q.valid || sched_take;
  assign sched_next_index = (sched_state_q == SchedHeader) ? '0 : sched_sent_q;

  // A word taken straight from the input register is final exactly when the receive side says
  // so in the same cycle, otherwise the registered frame end decides.
  assign load_last = fifo_head_bypass ? sched_final :
      (active_end_q.closed && (sched_next_index + rsv_t'(1) == active_end_q.count));

  assign open_hdr = '{
          itime: active_first_q.itime,
          mcref: 1'b0,
          errored: 1'b0,
          open: 1'b1,
          rsv_words: active_first_q.words,
          len_bytes: '0
      };

  assign final_hdr = '{
          itime: active_first_q.itime,
          mcref: 1'b0,
          errored: active_end_q.errored,
          open: 1'b0,
          rsv_words: active_first_q.words,
          len_bytes: active_end_q.len
      };

  always_comb begin
    sched_state_d = sched_state_q;
    sched_req_d = sched_req_q;
    sched_sent_d = sched_sent_q;
    fifo_pop = 1'b0;
    fifo_flush = 1'b0;
    sched_evt = '0;
    if (sched_take) begin
      sched_req_d.valid = 1'b0;
    end

    unique case (sched_state_q)
      SchedIdle: ;

      SchedReserve: sched_state_d = SchedDecide;

      SchedDecide: begin
        sched_req_d = '{
            valid: 1'b1,
            cls: ClassScheduled,
            last: 1'b0,
            rewrite: 1'b0,
            data: open_hdr
        };
        sched_state_d = SchedHeader;
      end

      SchedHeader: begin
        if (sched_cancel) begin
          sched_req_d.valid = 1'b0;
          fifo_flush = 1'b1;
          sched_state_d = SchedIdle;
        end else if (sched_take) begin
          sched_state_d = SchedData;
          sched_sent_d  = '0;
          if (fifo_head_valid) begin
            fifo_pop = 1'b1;
            sched_req_d = '{
                valid: 1'b1,
                cls: ClassScheduled,
                last: load_last,
                rewrite: 1'b0,
                data: fifo_head_data
            };
            sched_sent_d = rsv_t'(1);
          end
        end
      end

      SchedData: begin
        if (sched_take && sched_req_q.last) begin
          sched_req_d = '{
              valid: 1'b1,
              cls: ClassScheduled,
              last: 1'b0,
              rewrite: 1'b1,
              data: final_hdr
          };
          sched_evt.truncated = active_end_q.cause.truncated;
          sched_evt.runt = active_end_q.cause.runt;
          sched_evt.bad_tkeep = active_end_q.cause.bad_tkeep;
          sched_evt.fcs_error = active_end_q.cause.fcs_error;
          sched_state_d = SchedRewrite;
        end else if (sched_free && fifo_head_valid) begin
          fifo_pop = 1'b1;
          sched_req_d = '{
              valid: 1'b1,
              cls: ClassScheduled,
              last: load_last,
              rewrite: 1'b0,
              data: fifo_head_data
          };
          sched_sent_d = sched_sent_q + rsv_t'(1);
        end
      end

      SchedRewrite: begin
        if (sched_take) begin
          sched_state_d = SchedIdle;
        end
      end

      default: sched_state_d = SchedIdle;
    endcase

    if (sched_start || sched_promote) begin
      sched_state_d = SchedReserve;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_state_q <= SchedIdle;
      sched_req_q   <= '0;
      sched_sent_q  <= '0;
    end else begin
      sched_state_q <= sched_state_d;
      sched_req_q   <= sched_req_d;
      sched_sent_q  <= sched_sent_d;
    end
  end

  // best-effort staging
  mtm_ingress_staging #(
      .DescDepth(DescDepth)
  ) u_staging (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .beat_valid_i    (in_q.valid && !in_q.sched),
      .beat_first_i    (in_q.first),
      .beat_last_i     (in_q.last),
      .beat_fcs_error_i(in_q.fcs_error),
      .beat_bad_keep_i (beat_bad_keep),
      .beat_bytes_i    (beat_bytes),
      .beat_data_i     (in_q.data),
      .beat_dest_i     (in_q.dest),
      .beat_itime_i    (in_q.itime),
      .be_rsv_req_o    (be_rsv_req_o),
      .be_rsv_ack_i    (be_rsv_ack_i),
      .be_rsv_rsp_i    (be_rsv_rsp_i),
      .wr_req_o        (be_req),
      .wr_take_i       (be_take),
      .evt_o           (be_evt)
  );

  // write slot
  // The scheduled context takes the slot whenever it has a word, even over a best-effort word
  // that is waiting for its grant. That word stays in the staging output and is offered again.
  assign wr_req_o = sched_req_q.valid ? sched_req_q : be_req;
  assign be_take = wr_gnt_i && !sched_req_q.valid && be_req.valid;

  // event merge
  // Two sources can report the same event in one cycle (runt from both contexts, for example),
  // so each bit keeps a small backlog instead of losing a count.
  assign be_frame_evt = be_evt & ~ResponseEvents;
  assign evt_src[0] = rx_evt;
  assign evt_src[1] = sched_evt;
  assign evt_src[2] = be_frame_evt;

  always_comb begin
    evt_backlog_full = 1'b0;
    for (int unsigned i = 0; i < EvtW; i++) begin
      pend_t total;
      total = evt_pend_q[i];
      for (int unsigned s = 0; s < EvtSources; s++) begin
        total = total + pend_t'(evt_src[s][i]);
      end
      evt_d[i] = total != '0;
      // no source reports a response event, so its backlog is tied off
      evt_pend_d[i] = ResponseEvents[i] ? '0 : total - pend_t'(evt_d[i]);
      evt_backlog_full = evt_backlog_full || (evt_pend_q[i] == '1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_pend_q <= '0;
      evt_q <= '0;
    end else begin
      evt_pend_q <= evt_pend_d;
      evt_q <= evt_d;
    end
  end

  assign evt_o = evt_q;
  assign sched_rsv_req_o = sched_rsv_req;

  // ingress handshake
  `MTM_ASSERT_KNOWN(InputValidKnown, s_tvalid_i)
  `MTM_ASSERT_KNOWN(InputBeatKnown, s_tvalid_i ? {s_tlast_i, s_tkeep_i, s_tuser_i} : '0)

  // scheduled reservation
  `MTM_ASSERT(SchedReqOneCycle, sched_rsv_req.valid |=> !sched_rsv_req.valid)
  `MTM_ASSERT(SchedReqAfterFirstBeat, sched_start |=> sched_rsv_req.valid)
  `MTM_ASSERT(SchedReqAfterRelease, sched_promote |=> sched_rsv_req.valid)
  `MTM_ASSERT(SchedWaitBehindContext, wait_valid_q |-> (sched_state_q != SchedIdle))
  `MTM_ASSERT(SchedWaitOnlyOne, sched_wait |-> (!wait_valid_q || sched_promote))
  `MTM_ASSERT(SchedStartAfterEnd, sched_start |-> !rx_done)
  `MTM_ASSERT(SchedKillOnlyActive, rx_kill |-> !(rx_valid_q && rx_q.first))
  `MTM_ASSERT(SchedDecideAfterReq, sched_rsv_req.valid |=> (sched_state_q == SchedDecide))
  `MTM_ASSERT(SchedDecideOneCycle,
              (sched_state_q == SchedDecide) |=> (sched_state_q == SchedHeader))
  `MTM_ASSERT(SchedDecidePending, sched_decide_q == (sched_state_q == SchedDecide))
  `MTM_ASSERT(SchedRspOnTime, sched_rsv_rsp_i.valid == sched_rsp_due_q)
  `MTM_ASSERT(SchedHeaderAtRsp, sched_rsp_due_q |-> (sched_state_q == SchedHeader))
  `MTM_ASSERT(SchedOpenAtRsp, sched_rsp_due_q |-> (sched_req_q.valid && !sched_req_q.rewrite))
  `MTM_ASSERT(SchedNoGrantRefused, sched_cancel |-> !wr_gnt_i)
  `MTM_ASSERT(SchedContextFree,
              (sched_state_q inside {SchedReserve, SchedDecide}) |-> !sched_req_q.valid)
  `MTM_ASSERT(SchedKeepWaiting, fifo_flush |-> (!wait_valid_q || (wait_stored_q <= 2'd1)))

  // write slot
  assign sched_hold = sched_req_q.valid && !wr_gnt_i && !sched_cancel;
  assign slot_hold  = wr_req_o.valid && !wr_gnt_i && !sched_cancel;
  assign data_take  = sched_take && !sched_req_q.rewrite && (sched_state_q == SchedData);

  `MTM_ASSERT(WriteGrantValid, wr_gnt_i |-> wr_req_o.valid)
  `MTM_ASSERT(SchedWriteStable, sched_hold |=> $stable(sched_req_q))
  `MTM_ASSERT(WriteStableOrPreempted, slot_hold |=> $stable(wr_req_o) || sched_req_q.valid)
  `MTM_ASSERT(SchedDataOrdered, fifo_pop |-> (sched_state_q inside {SchedHeader, SchedData}))
  `MTM_ASSERT(SchedLastWithinReservation, data_take |-> (sched_sent_q < active_first_q.words))

  // events
  `MTM_ASSERT(EventBacklogBound, !evt_backlog_full)
  `MTM_COVER(BestEffortPreempted, be_req.valid && sched_req_q.valid)
  `MTM_COVER(SchedTruncated, sched_beat && sched_trunc)
  `MTM_COVER(SchedBusyDrop, rx_evt.sched_full)
  `MTM_COVER(SchedWaiting, sched_wait)
  `MTM_COVER(SchedCancelKeepsNext, sched_cancel && wait_valid_q)
  `MTM_COVER(SchedCancelKeepsStored, sched_cancel && fifo_keep)
  `MTM_COVER(SchedWaitEndsWhileWaiting, rx_done && rx_wait_q && !sched_promote)

endmodule
