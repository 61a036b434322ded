module mtm_formal_ingress
  import mtm_pkg::*;
  import mtm_check_pkg::*;
#(
    parameter int unsigned SeqW = 3
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // free choices
    input  logic                                sched_go_i,
    input  port_t                               sched_dest_i,
    input  rsv_t                                sched_words_i,
    input  logic                                be_go_i,
    input  portmap_t                            be_dest_i,
    input  rsv_t                                be_words_i,
    input  logic                                sched_ready_i,
    input  logic                                be_ready_i,
    input  logic                                last_i,
    input  word_t                               data_i,
    // reservation and write ports
    output sched_rsv_req_t                      sched_rsv_req_o,
    input  sched_rsv_rsp_t                      sched_rsv_rsp_i,
    output be_rsv_req_t                         be_rsv_req_o,
    input  logic                                be_rsv_ack_i,
    input  be_rsv_rsp_t                         be_rsv_rsp_i,
    output wr_req_t                             wr_req_o,
    input  logic                                wr_gnt_i,
    // the word on the write port
    output logic                                wr_real_o,
    output port_t                               wr_dest_o,
    output logic           [SeqW-1:0]           wr_seq_o,
    output rsv_t                                wr_index_o,
    // frames accepted and closed, indexed by class
    output logic           [     1:0]           new_o,
    output port_t          [     1:0]           new_dest_o,
    output rsv_t           [     1:0]           new_words_o,
    output logic           [     1:0]           new_multicast_o,
    output logic           [     1:0][SeqW-1:0] new_seq_o,
    output logic                                close_o,
    output logic           [SeqW-1:0]           close_seq_o,
    output rsv_t                                close_used_o
);

  localparam rsv_t MinWords = rsv_t'(2);
  localparam rsv_t MaxWords = rsv_t'(MaxFrameWords);

  function automatic rsv_t clamp_words(rsv_t words);
    if (words < MinWords) begin
      return MinWords;
    end
    if (words > MaxWords) begin
      return MaxWords;
    end
    return words;
  endfunction

  // scheduled context
  model_sched_e sched_state_d, sched_state_q;
  port_t sched_dest_d, sched_dest_q;
  rsv_t sched_rsv_d, sched_rsv_q;
  rsv_t sched_count_d, sched_count_q;
  logic [SeqW-1:0] sched_seq_d, sched_seq_q;

  // best-effort context
  model_be_e be_state_d, be_state_q;
  portmap_t be_map_d, be_map_q;
  port_t be_dest_d, be_dest_q;
  rsv_t be_rsv_d, be_rsv_q;
  rsv_t be_count_d, be_count_q;
  logic [SeqW-1:0] be_seq_d, be_seq_q;

  // write slot, held until granted
  logic held_d, held_q;
  wr_req_t held_req_d, held_req_q;
  logic held_real_d, held_real_q;
  port_t held_dest_d, held_dest_q;
  logic [SeqW-1:0] held_seq_d, held_seq_q;
  rsv_t held_index_d, held_index_q;

  logic sched_ok;
  logic sched_spec;
  logic sched_has;
  logic be_ok;
  logic be_has;
  wr_req_t fresh_req;
  logic fresh_real;
  port_t fresh_dest;
  logic [SeqW-1:0] fresh_seq;
  rsv_t fresh_index;
  port_t be_target;

  always_comb begin
    be_target = '0;
    for (int unsigned d = 0; d < NumPorts; d++) begin
      if (be_rsv_req_o.dest[d]) begin
        be_target = port_t'(d);
      end
    end
  end

  // reservation requests
  assign sched_rsv_req_o = '{
          valid: sched_go_i && (sched_state_q == SchedIdle),
          dest: sched_dest_i,
          words: clamp_words(sched_words_i)
      };
  assign be_rsv_req_o = '{valid: be_state_q == BeRequest, dest: be_map_q, words: be_rsv_q};

  assign sched_ok = (sched_state_q == SchedWait) && sched_rsv_rsp_i.valid && sched_rsv_rsp_i.ok;
  assign be_ok = (be_state_q == BeWait) && be_rsv_rsp_i.valid && (be_rsv_rsp_i.status == RsvOk);

  // The header may go out in the response cycle before the answer is known.
  assign sched_spec = (sched_state_q == SchedWait);
  assign sched_has = sched_spec || (sched_state_q == SchedHeader) ||
      (sched_state_q == SchedData) || (sched_state_q == SchedRewrite);
  assign be_has = be_ok || (be_state_q == BeWrite);

  // next word, the scheduled context first
  always_comb begin
    fresh_req   = '0;
    fresh_real  = 1'b0;
    fresh_dest  = '0;
    fresh_seq   = '0;
    fresh_index = '0;
    if (sched_ready_i && sched_has) begin
      fresh_req.valid = 1'b1;
      fresh_req.cls = ClassScheduled;
      fresh_req.data = data_i;
      fresh_real = !sched_spec || sched_ok;
      fresh_dest = sched_dest_q;
      fresh_seq = sched_spec ? sched_seq_q + 1'b1 : sched_seq_q;
      if (sched_state_q == SchedData) begin
        fresh_index = sched_count_q + rsv_t'(1);
        fresh_req.last = last_i || (fresh_index == sched_rsv_q - rsv_t'(1));
      end else if (sched_state_q == SchedRewrite) begin
        fresh_req.rewrite = 1'b1;
      end
    end else if (be_ready_i && be_has) begin
      fresh_req.valid = 1'b1;
      fresh_req.cls = ClassBestEffort;
      fresh_req.data = data_i;
      fresh_real = 1'b1;
      fresh_dest = be_dest_q;
      fresh_seq = be_ok ? be_seq_q + 1'b1 : be_seq_q;
      fresh_index = be_count_q;
      fresh_req.last = (be_count_q == be_rsv_q - rsv_t'(1));
    end
  end

  always_comb begin
    if (held_q) begin
      wr_req_o   = held_req_q;
      wr_real_o  = held_real_q;
      wr_dest_o  = held_dest_q;
      wr_seq_o   = held_seq_q;
      wr_index_o = held_index_q;
    end else begin
      wr_req_o   = fresh_req;
      wr_real_o  = fresh_real;
      wr_dest_o  = fresh_dest;
      wr_seq_o   = fresh_seq;
      wr_index_o = fresh_index;
    end
  end

  // a speculative header is withdrawn when the reservation fails
  always_comb begin
    held_d = wr_req_o.valid && !wr_gnt_i;
    if (sched_spec && (wr_req_o.cls == ClassScheduled) && !sched_ok) begin
      held_d = 1'b0;
    end
    held_req_d   = wr_req_o;
    held_real_d  = wr_real_o;
    held_dest_d  = wr_dest_o;
    held_seq_d   = wr_seq_o;
    held_index_d = wr_index_o;
  end

  // scheduled context
  always_comb begin
    sched_state_d = sched_state_q;
    sched_dest_d  = sched_dest_q;
    sched_rsv_d   = sched_rsv_q;
    sched_count_d = sched_count_q;
    sched_seq_d   = sched_seq_q;

    unique case (sched_state_q)
      SchedIdle: begin
        if (sched_rsv_req_o.valid) begin
          sched_state_d = SchedDecide;
          sched_dest_d  = sched_rsv_req_o.dest;
          sched_rsv_d   = sched_rsv_req_o.words;
          sched_count_d = '0;
        end
      end
      // the reserve decides in the cycle after the request and answers in the one after that
      SchedDecide: sched_state_d = SchedWait;
      SchedWait: begin
        if (sched_ok) begin
          sched_state_d = SchedHeader;
          sched_seq_d   = sched_seq_q + 1'b1;
        end else begin
          sched_state_d = SchedIdle;
        end
      end
      default: ;
    endcase

    if (wr_gnt_i && (wr_req_o.cls == ClassScheduled)) begin
      if (wr_req_o.rewrite) begin
        sched_state_d = SchedIdle;
      end else if (wr_index_o == '0) begin
        sched_state_d = SchedData;
      end else begin
        sched_count_d = wr_index_o;
        if (wr_req_o.last) begin
          sched_state_d = SchedRewrite;
        end
      end
    end
  end

  // best-effort context
  always_comb begin
    be_state_d = be_state_q;
    be_map_d   = be_map_q;
    be_dest_d  = be_dest_q;
    be_rsv_d   = be_rsv_q;
    be_count_d = be_count_q;
    be_seq_d   = be_seq_q;

    unique case (be_state_q)
      BeIdle: begin
        if (be_go_i && (be_dest_i != '0)) begin
          be_state_d = BeRequest;
          be_map_d   = be_dest_i;
          be_rsv_d   = clamp_words(be_words_i);
        end
      end
      BeRequest: begin
        if (be_rsv_ack_i) begin
          be_state_d = BeWait;
          be_dest_d  = be_target;
          be_count_d = '0;
        end
      end
      BeWait: begin
        if (be_rsv_rsp_i.valid) begin
          be_state_d = be_ok ? BeWrite : BeIdle;
        end
        if (be_ok) begin
          be_seq_d = be_seq_q + 1'b1;
        end
      end
      default: ;
    endcase

    if (wr_gnt_i && (wr_req_o.cls == ClassBestEffort)) begin
      be_count_d = wr_index_o + rsv_t'(1);
      if (wr_req_o.last) begin
        be_state_d = BeIdle;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_state_q <= SchedIdle;
      sched_dest_q <= '0;
      sched_rsv_q <= '0;
      sched_count_q <= '0;
      sched_seq_q <= '0;
      be_state_q <= BeIdle;
      be_map_q <= '0;
      be_dest_q <= '0;
      be_rsv_q <= '0;
      be_count_q <= '0;
      be_seq_q <= '0;
      held_q <= 1'b0;
      held_req_q <= '0;
      held_real_q <= 1'b0;
      held_dest_q <= '0;
      held_seq_q <= '0;
      held_index_q <= '0;
    end else begin
      sched_state_q <= sched_state_d;
      sched_dest_q <= sched_dest_d;
      sched_rsv_q <= sched_rsv_d;
      sched_count_q <= sched_count_d;
      sched_seq_q <= sched_seq_d;
      be_state_q <= be_state_d;
      be_map_q <= be_map_d;
      be_dest_q <= be_dest_d;
      be_rsv_q <= be_rsv_d;
      be_count_q <= be_count_d;
      be_seq_q <= be_seq_d;
      held_q <= held_d;
      held_req_q <= held_req_d;
      held_real_q <= held_real_d;
      held_dest_q <= held_dest_d;
      held_seq_q <= held_seq_d;
      held_index_q <= held_index_d;
    end
  end

  // frame events
  always_comb begin
    new_o = '0;
    new_dest_o = '0;
    new_words_o = '0;
    new_multicast_o = '0;
    new_seq_o = '0;
    new_o[ClassScheduled] = sched_ok;
    new_dest_o[ClassScheduled] = sched_dest_q;
    new_words_o[ClassScheduled] = sched_rsv_q;
    new_seq_o[ClassScheduled] = sched_seq_q + 1'b1;
    new_o[ClassBestEffort] = be_ok;
    new_dest_o[ClassBestEffort] = be_dest_q;
    new_words_o[ClassBestEffort] = be_rsv_q;
    new_multicast_o[ClassBestEffort] = (be_map_q & (be_map_q - portmap_t'(1))) != '0;
    new_seq_o[ClassBestEffort] = be_seq_q + 1'b1;
  end

  assign close_o = wr_gnt_i && (wr_req_o.cls == ClassScheduled) && wr_req_o.rewrite;
  assign close_seq_o = sched_seq_q;
  assign close_used_o = sched_count_q;

endmodule
