`include "mtm_assert.svh"

module mtm_egress_ring
  import mtm_pkg::*;
  import mtm_egress_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  ring_size_e  ring_size_i,
    input  ring_vpos_t  ring_frontier_i,
    input  logic        enter_i,
    input  word_t       ref_i,
    input  logic        hdr_back_i,
    input  word_t       hdr_i,
    input  logic        fifo_room_i,
    input  logic        flush_i,
    input  logic        drop_i,
    input  logic        started_i,
    input  logic        peek_ok_i,
    input  logic        peek_back_i,
    input  logic        hold_i,
    output logic        issue_o,
    output logic        issue_hdr_o,
    output bank_cmd_t   cmd_o,
    output logic        active_o,
    output logic        done_o,
    output logic        peek_o,
    output logic        chain_o,
    output logic        ready_o,
    output desc_clear_t desc_clear_o
);

  localparam int unsigned MinDataWords = (MinFrameBytes + WordBytes - 1) / WordBytes;
  localparam int unsigned RingRangeW = RingVposW + 1;
  localparam int unsigned HeldWords = RingBufWords - RingLeadWords;

  localparam port_t PhaseNext = port_t'(1);
  localparam port_t PhaseAfter = port_t'(2);

  typedef logic [RingRangeW-1:0] ring_range_t;

  // rotation phase, cycles since reset modulo N
  port_t phase_q;
  ring_offer_t offer_next;
  ring_offer_t offer_after;
  ring_bank_t bank_mask;
  ring_bank_t word_bank;

  // ring frame being read
  logic active_q, active_d;
  ring_vpos_t base_q, base_d;
  ring_vpos_t next_q, next_d;
  desc_t desc_q, desc_d;
  logic hdr_issued_q, hdr_issued_d;
  logic known_q, known_d;
  rsv_t words_q, words_d;
  rsv_t issued_q, issued_d;
  desc_clear_t desc_clear_q, desc_clear_d;

  // next queue word, fetched while the frame is read
  logic peek_sent_q, peek_sent_d;
  logic peek_wait_q, peek_wait_d;
  logic next_valid_q, next_valid_d;
  ref_word_t next_ref_q, next_ref_d;

  ref_word_t reference;
  ref_word_t entry;
  logic enter;
  logic peek;
  logic chain;
  header_t hdr;
  rsv_t words_now;
  rsv_t lead;
  logic complete;
  logic want_hdr;
  logic want_data;
  logic take;
  logic all_issued;
  logic aligned;
  logic done;

  assign reference = ref_word_t'(ref_i);
  assign hdr = header_t'(hdr_i);

  // the reader checks the flag, and a ring header carries no error
  logic unused_fields;
  assign unused_fields = ^{entry.mcref, hdr.itime, hdr.errored};

  // offers of the next two cycles, as the read command leaves a cycle after its decision
  assign offer_next = ring_offer(ring_size_i, phase_q + PhaseNext, port_t'(Port));
  assign offer_after = ring_offer(ring_size_i, phase_q + PhaseAfter, port_t'(Port));
  assign bank_mask = ring_bank_t'(ring_banks(ring_size_i) - 1);
  assign word_bank = ring_bank_t'(next_q) & bank_mask;

  // The frame is read only once it is completely written, so every word is read behind the
  // ring frontier.
  always_comb begin
    ring_range_t filled;
    filled   = ring_range_t'(ring_vpos_t'(ring_frontier_i - base_q));
    complete = (filled != '0) && (int'(filled) <= int'(ring_words(ring_size_i)));
  end

  assign words_now = hdr_back_i ? data_words(hdr.len_bytes) : words_q;

  // data reads run ahead of the header only within the shortest frame
  assign want_hdr = active_q && !hdr_issued_q && complete;
  assign want_data = active_q && hdr_issued_q && fifo_room_i &&
      ((known_q || hdr_back_i) ? (issued_q < words_now) : (issued_q < rsv_t'(MinDataWords)));
  assign take = !flush_i && offer_next.valid && (offer_next.bank == word_bank) &&
      (want_hdr || want_data);

  // An egress that declines an offer waits a whole rotation for its bank to come round, so the
  // start waits for the cycles in which the next offer names the bank of the next word, unless
  // the buffer already holds enough words to cover that rotation.
  assign all_issued = known_q && (issued_q == words_q);
  assign aligned = all_issued || (offer_next.valid ? (offer_next.bank == word_bank) :
                                                     (offer_after.bank == word_bank));
  assign lead = (words_q < rsv_t'(RingLeadWords)) ? words_q : rsv_t'(RingLeadWords);

  // The bit is cleared once the last read is issued and the first beat is out, so a frame that
  // can still be put back is never cleared.
  assign done = active_q && started_i && !flush_i &&
      (all_issued || (take && known_q && (issued_q + 1'b1 == words_q)));

  // Once the frame has started, the word after its reference is read in a cycle without a ring
  // read. A reference found there is entered in the cycle the frame is done, so a run of ring
  // frames is read without a gap unless a scheduled frame waits for the reader.
  assign peek = active_q && started_i && !peek_sent_q && !take && !flush_i && peek_ok_i;
  assign chain = done && next_valid_q && !hold_i;
  assign enter = enter_i || chain;
  assign entry = chain ? next_ref_q : reference;

  always_comb begin
    active_d = active_q;
    base_d = base_q;
    next_d = next_q;
    desc_d = desc_q;
    hdr_issued_d = hdr_issued_q;
    known_d = known_q;
    words_d = words_q;
    issued_d = issued_q;
    desc_clear_d = '{valid: 1'b0, desc: desc_q};
    peek_sent_d = peek_sent_q || peek;
    peek_wait_d = (peek_wait_q && !peek_back_i) || peek;
    next_valid_d = next_valid_q;
    next_ref_d = next_ref_q;

    if (peek_back_i && peek_wait_q) begin
      next_valid_d = reference.mcref;
      next_ref_d   = reference;
    end

    if (hdr_back_i) begin
      known_d = 1'b1;
      words_d = words_now;
    end
    if (take) begin
      next_d = next_q + 1'b1;
      hdr_issued_d = 1'b1;
      issued_d = hdr_issued_q ? issued_q + 1'b1 : issued_q;
    end
    if (done) begin
      active_d = 1'b0;
      desc_clear_d.valid = 1'b1;
    end
    if (flush_i) begin
      active_d = 1'b0;
      desc_clear_d.valid = active_q && drop_i;
    end
    if (done || flush_i) begin
      peek_wait_d  = 1'b0;
      next_valid_d = 1'b0;
    end

    // reference reached in the best-effort queue, or fetched ahead
    if (enter) begin
      active_d = 1'b1;
      base_d = ring_vpos_t'(entry.vpos);
      next_d = ring_vpos_t'(entry.vpos);
      desc_d = desc_t'(entry.desc);
      hdr_issued_d = 1'b0;
      known_d = 1'b0;
      words_d = '0;
      issued_d = '0;
      peek_sent_d = 1'b0;
      peek_wait_d = 1'b0;
      next_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      active_q <= 1'b0;
      base_q <= '0;
      next_q <= '0;
      desc_q <= '0;
      hdr_issued_q <= 1'b0;
      known_q <= 1'b0;
      words_q <= '0;
      issued_q <= '0;
      desc_clear_q <= '0;
      peek_sent_q <= 1'b0;
      peek_wait_q <= 1'b0;
      next_valid_q <= 1'b0;
      next_ref_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
      active_q <= active_d;
      base_q <= base_d;
      next_q <= next_d;
      desc_q <= desc_d;
      hdr_issued_q <= hdr_issued_d;
      known_q <= known_d;
      words_q <= words_d;
      issued_q <= issued_d;
      desc_clear_q <= desc_clear_d;
      peek_sent_q <= peek_sent_d;
      peek_wait_q <= peek_wait_d;
      next_valid_q <= next_valid_d;
      next_ref_q <= next_ref_d;
    end
  end

  assign issue_o = take;
  assign issue_hdr_o = take && !hdr_issued_q;
  assign cmd_o = ring_place(ring_size_i, next_q);
  assign active_o = active_q;
  assign done_o = done;
  assign peek_o = peek;
  assign chain_o = chain;
  assign ready_o = known_q && (issued_q >= lead) && (aligned || (issued_q >= rsv_t'(HeldWords)));
  assign desc_clear_o = desc_clear_q;

  // rotation
  `MTM_ASSERT(a_ring_read_offered, issue_o |-> offer_next.valid && (offer_next.bank == word_bank))
  `MTM_ASSERT(a_ring_read_complete, issue_o |-> complete)
  `MTM_ASSERT(a_ring_read_on, issue_o |-> ring_size_i != RingOff)
  `MTM_ASSERT(a_ring_offers_step,
              offer_next.valid && ring_size_i == RingHalf |-> !offer_after.valid)

  // frame bounds
  `MTM_ASSERT(a_ring_enter_idle, enter_i |-> !active_q && !flush_i)
  `MTM_ASSERT(a_ring_peek_alone, peek_o |-> !issue_o)
  `MTM_ASSERT(a_ring_chain_on_ref, chain_o |-> next_ref_q.mcref && (ring_size_i != RingOff))
  `MTM_ASSERT(a_ring_enter_on, enter_i |-> ring_size_i != RingOff)
  `MTM_ASSERT(a_ring_header_once, hdr_back_i |-> active_q && !known_q)
  `MTM_ASSERT(a_ring_header_plain,
              hdr_back_i |-> !hdr.mcref && !hdr.open && (hdr.rsv_words == words_of(hdr.len_bytes)))
  `MTM_ASSERT(a_ring_within_frame, known_q |-> issued_q <= words_q)
  `MTM_ASSERT(a_ring_done_once, done_o && !chain_o |=> !active_o)
  `MTM_ASSERT(a_ring_chain_fresh, chain_o |=> active_o && !known_q && !hdr_issued_q)
  `MTM_ASSERT(a_ring_started_kept, active_q && started_i |-> !flush_i)
  `MTM_ASSERT(a_ring_clear_active, desc_clear_d.valid |-> active_q)
  `MTM_ASSERT_KNOWN(a_ring_clear_known, desc_clear_o.valid)

endmodule
