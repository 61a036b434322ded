`include "mtm_assert.svh"

module mtm_core_checker
  import mtm_pkg::*;
#(
    parameter int unsigned GrantBound = NumContexts * (MaxFrameWords + 1)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input wr_req_t   [ NumPorts-1:0] wr_req_i,
    input logic      [ NumPorts-1:0] wr_gnt_i,
    input bank_cmd_t [ NumPorts-1:0] wr_cmd_i,
    input bank_cmd_t [ NumPorts-1:0] rd_cmd_i,
    input word_t     [ NumPorts-1:0] rd_data_i,
    input vpos_t     [NumQueues-1:0] frontier_i,
    input vpos_t     [NumQueues-1:0] rsv_ptr_i,
    input vpos_t     [NumQueues-1:0] release_i
);

  localparam int unsigned WaitW = $clog2(GrantBound + 2);
  localparam int unsigned ReadLatency = 2;

  function automatic logic bank_of_class(bank_t bank, class_e cls);
    return (int'(bank) < NumFixedBanks) &&
        (class_e'((int'(bank) >> FixedShift) >= NumPorts) == cls);
  endfunction

  // Every bank word is held from its write until the release point passes its position, so a
  // write must find it free and a read must find it held.
  logic [NumBanks-1:0][BankWords-1:0] held_q;
  word_t [NumBanks-1:0][BankWords-1:0] shadow_q;
  vpos_t [NumQueues-1:0] release_q;
  word_t [NumPorts-1:0][ReadLatency-1:0] expect_q;
  logic [NumPorts-1:0][ReadLatency-1:0] expect_valid_q;
  logic [NumPorts-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        held_q[b] <= '0;
      end
      release_q <= '0;
      expect_valid_q <= '0;
      wait_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        for (vpos_t v = release_q[q]; v != release_i[q]; v++) begin
          held_q[fixed_bank(queue_t'(q), v)][fixed_row(v)] <= 1'b0;
        end
      end
      release_q <= release_i;

      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (wr_cmd_i[p].en) begin
          held_q[wr_cmd_i[p].bank][wr_cmd_i[p].row]   <= 1'b1;
          shadow_q[wr_cmd_i[p].bank][wr_cmd_i[p].row] <= wr_req_i[p].data;
        end
        expect_valid_q[p] <= {expect_valid_q[p][ReadLatency-2:0], rd_cmd_i[p].en};
        expect_q[p] <= {expect_q[p][ReadLatency-2:0], shadow_q[rd_cmd_i[p].bank][rd_cmd_i[p].row]};

        if (wr_req_i[p].valid && !wr_gnt_i[p]) begin
          if (wait_q[p] != '1) begin
            wait_q[p] <= wait_q[p] + 1'b1;
          end
        end else begin
          wait_q[p] <= '0;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    // words are neither lost nor duplicated
    `MTM_ASSERT(
        WriteOnFreeWord,
        wr_cmd_i[p].en && !wr_req_i[p].rewrite |-> !held_q[wr_cmd_i[p].bank][wr_cmd_i[p].row])
    `MTM_ASSERT(RewriteOnHeldHeader,
                wr_cmd_i[p].en && wr_req_i[p].rewrite |-> held_q[wr_cmd_i[p].bank][wr_cmd_i[p].row])
    `MTM_ASSERT(ReadHeldWord, rd_cmd_i[p].en |-> held_q[rd_cmd_i[p].bank][rd_cmd_i[p].row])
    `MTM_ASSERT(ReadValue,
                expect_valid_q[p][ReadLatency-1] |-> rd_data_i[p] == expect_q[p][ReadLatency-1])

    // bank use
    `MTM_ASSERT(WriteOnlyGranted, wr_cmd_i[p].en |-> wr_gnt_i[p] && wr_req_i[p].valid)
    `MTM_ASSERT(WriteOwnClassBank,
                wr_cmd_i[p].en |-> bank_of_class(wr_cmd_i[p].bank, wr_req_i[p].cls))
    for (genvar o = 0; o < NumPorts; o++) begin : g_pair
      `MTM_ASSERT(NoWriteOnReadBank,
                  wr_cmd_i[p].en && rd_cmd_i[o].en |-> wr_cmd_i[p].bank != rd_cmd_i[o].bank)
      if (o > p) begin : g_write
        `MTM_ASSERT(OneWritePerBank,
                    wr_cmd_i[p].en && wr_cmd_i[o].en |-> wr_cmd_i[p].bank != wr_cmd_i[o].bank)
      end
    end

    // a write waits a bounded time
    `MTM_ASSERT(GrantInBound, wait_q[p] < WaitW'(GrantBound))
  end

  // release, frontier and reservation pointer keep their order, so frames leave in the order
  // their positions were reserved
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    `MTM_ASSERT(RoomBound, vpos_t'(rsv_ptr_i[q] - release_i[q]) <= vpos_t'(SegWords))
    `MTM_ASSERT(FrontierBehindRsvPtr,
                vpos_t'(frontier_i[q] - release_i[q]) <= vpos_t'(rsv_ptr_i[q] - release_i[q]))
    `MTM_ASSERT(ReleaseForward, vpos_t'(release_i[q] - $past(release_i[q])) <= vpos_t'($past(
                frontier_i[q]) - $past(release_i[q])))
    `MTM_ASSERT(RsvPtrForward, vpos_t'(rsv_ptr_i[q] - $past(rsv_ptr_i[q])) <= vpos_t'(SegWords))
  end

endmodule
