`include "mtm_assert.svh"

module mtm_ingress_ctfifo
  import mtm_pkg::*;
#(
    parameter int unsigned Depth = 512,
    parameter int unsigned HeadDepth = 3
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  flush_i,
    input  logic  keep_i,
    input  logic  push_i,
    input  word_t push_data_i,
    output logic  almost_full_o,
    input  logic  pop_i,
    output logic  head_valid_o,
    output logic  head_bypass_o,
    output word_t head_data_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned HeadW = $clog2(HeadDepth + 1);

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [HeadW-1:0] head_count_t;

  addr_t wr_addr_q;
  addr_t rd_addr_q;
  count_t ram_count_q;
  logic inflight_q;
  word_t ram_rd_data;
  word_t [HeadDepth-1:0] head_q;
  word_t [HeadDepth-1:0] head_d;
  head_count_t head_count_q;
  head_count_t head_count_d;

  logic stored_empty;
  logic bypass;
  logic push_head;
  logic ram_wr;
  logic ram_rd;
  logic pop_head;
  logic append;
  word_t append_data;
  head_count_t kept;
  word_t recent_q;
  count_t stored;

  // routing
  // Words only enter the flop head while the RAM and the read in flight are empty, so the head
  // always holds the oldest words.
  assign stored_empty = (head_count_q == '0) && (ram_count_q == '0) && !inflight_q;
  assign bypass = push_i && pop_i && stored_empty;
  assign push_head = push_i && !bypass && (ram_count_q == '0) && !inflight_q &&
      (head_count_q < head_count_t'(HeadDepth));
  assign ram_wr = push_i && !bypass && !push_head && !flush_i;
  assign ram_rd = (ram_count_q != '0) && !flush_i &&
      ((head_count_q + head_count_t'(inflight_q)) < head_count_t'(HeadDepth));

  assign head_valid_o = (head_count_q != '0) || (push_i && stored_empty);
  assign head_bypass_o = head_count_q == '0;
  assign head_data_o = (head_count_q != '0) ? head_q[0] : push_data_i;
  assign almost_full_o = ram_count_q >= count_t'(Depth - 1);

  // head update
  assign pop_head = pop_i && (head_count_q != '0);
  assign append = inflight_q || push_head;
  assign append_data = inflight_q ? ram_rd_data : push_data_i;
  assign kept = head_count_q - head_count_t'(pop_head);

  always_comb begin
    for (int unsigned i = 0; i < HeadDepth; i++) begin
      if (pop_head && (i + 1 < HeadDepth)) begin
        head_d[i] = head_q[i+1];
      end else begin
        head_d[i] = head_q[i];
      end
    end
    if (append) begin
      head_d[kept] = append_data;
    end
    head_count_d = kept + head_count_t'(append);

    // The youngest stored word when keep_i is set and a word pushed with the flush belong to
    // the next frame, so they are kept.
    if (flush_i) begin
      if (keep_i) begin
        head_d[0] = recent_q;
        head_d[1] = push_data_i;
      end else begin
        head_d[0] = push_data_i;
      end
      head_count_d = head_count_t'(keep_i) + head_count_t'(push_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
      rd_addr_q <= '0;
      ram_count_q <= '0;
      inflight_q <= 1'b0;
      head_count_q <= '0;
    end else if (flush_i) begin
      wr_addr_q <= '0;
      rd_addr_q <= '0;
      ram_count_q <= '0;
      inflight_q <= 1'b0;
      head_count_q <= head_count_d;
    end else begin
      wr_addr_q <= wr_addr_q + addr_t'(ram_wr);
      rd_addr_q <= rd_addr_q + addr_t'(ram_rd);
      ram_count_q <= ram_count_q + count_t'(ram_wr) - count_t'(ram_rd);
      inflight_q <= ram_rd;
      head_count_q <= head_count_d;
    end
  end

  // head data needs no reset, head_count_q qualifies it
  always_ff @(posedge clk_i) begin
    head_q <= head_d;
    if (push_i) begin
      recent_q <= push_data_i;
    end
  end

  mtm_sram_2p #(
      .Depth(Depth),
      .Width(WordBits)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ram_wr),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(push_data_i),
      .rd_en_i  (ram_rd),
      .rd_addr_i(rd_addr_q),
      .rd_data_o(ram_rd_data)
  );

  // fifo checks
  assign stored = ram_count_q + count_t'(head_count_q) + count_t'(inflight_q);

  `MTM_ASSERT(CtFifoNoOverflow, ram_wr |-> (ram_count_q < count_t'(Depth)))
  `MTM_ASSERT(CtFifoNoUnderflow, pop_i |-> head_valid_o)
  `MTM_ASSERT(CtFifoNoPopAtFlush, flush_i |-> !pop_i)
  `MTM_ASSERT(CtFifoKeepStored, (flush_i && keep_i) |-> (stored != '0))
  `MTM_ASSERT(CtFifoHeadRoom, inflight_q |-> (kept < head_count_t'(HeadDepth)))
  `MTM_ASSERT_KNOWN(CtFifoHeadKnown, head_valid_o ? head_data_o : '0)
  `MTM_COVER(CtFifoBypass, bypass)
  `MTM_COVER(CtFifoRamUsed, ram_wr)
  `MTM_COVER(CtFifoFlushKeepsPush, flush_i && push_i)
  `MTM_COVER(CtFifoFlushKeepsStored, flush_i && keep_i)

endmodule
