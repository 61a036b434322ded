`include "mtm_assert.svh"

module mtm_egress_fifo #(
    parameter  int unsigned Depth  = 8,
    parameter  int unsigned Width  = 32,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              push_i,
    input  logic [ Width-1:0] data_i,
    input  logic              pop_i,
    output logic              valid_o,
    output logic [ Width-1:0] data_o,
    output logic [CountW-1:0] count_o
);

  logic [Depth-1:0][Width-1:0] store_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;

  function automatic logic [PtrW-1:0] ptr_inc(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // storage is data only, so it needs no reset
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      store_q[wr_ptr_q] <= data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= ptr_inc(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q <= ptr_inc(rd_ptr_q);
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (!push_i && pop_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign valid_o = (count_q != '0);
  assign data_o  = store_q[rd_ptr_q];
  assign count_o = count_q;

  // bounds
  `MTM_ASSERT(a_fifo_no_overflow, push_i |-> (count_q < CountW'(Depth)) || pop_i)
  `MTM_ASSERT(a_fifo_no_underflow, pop_i |-> valid_o)
  `MTM_ASSERT(a_fifo_count_range, count_q <= CountW'(Depth))
  `MTM_ASSERT(a_fifo_flush_alone, flush_i |-> !push_i && !pop_i)
  `MTM_ASSERT_KNOWN(a_fifo_ctrl_known, {flush_i, push_i, pop_i})

endmodule
