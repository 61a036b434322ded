`include "mtm_assert.svh"

module mtm_reserve_sched
  import mtm_pkg::*;
(
    input  logic                          clk_i,
    // the assertions sample rst_ni in their disable condition, the flops use it asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sched_rsv_req_t [NumPorts-1:0] sched_rsv_req_i,
    output sched_rsv_rsp_t [NumPorts-1:0] sched_rsv_rsp_o,
    input  logic           [NumPorts-1:0] ctx_free_i,
    input  vpos_t          [NumPorts-1:0] rsv_ptr_i,
    input  vpos_t          [NumPorts-1:0] release_i,
    output logic           [NumPorts-1:0] accept_o,
    output vpos_t          [NumPorts-1:0] base_o,
    output vpos_t          [NumPorts-1:0] rsv_ptr_o
);

  localparam int unsigned SumW = RsvW + PortW;
  localparam int unsigned CmpW = ((SumW > VposW) ? SumW : VposW) + 1;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [CmpW-1:0] cmp_t;

  logic           [NumPorts-1:0] eligible;
  sum_t           [NumPorts-1:0] prefix;
  sum_t           [NumPorts-1:0] total;
  vpos_t          [NumPorts-1:0] used;
  logic           [NumPorts-1:0] accept;
  logic           [NumPorts-1:0] last_accept;
  vpos_t          [NumPorts-1:0] advance;
  sched_rsv_rsp_t [NumPorts-1:0] rsp_d;
  sched_rsv_rsp_t [NumPorts-1:0] rsp_q;

  // words already placed ahead of each request
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      eligible[p] = sched_rsv_req_i[p].valid && ctx_free_i[p];
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      prefix[p] = '0;
      for (int unsigned o = 0; o < p; o++) begin
        if (eligible[o] && sched_rsv_req_i[o].dest == sched_rsv_req_i[p].dest) begin
          prefix[p] = prefix[p] + sum_t'(sched_rsv_req_i[o].words);
        end
      end
      total[p] = prefix[p] + sum_t'(sched_rsv_req_i[p].words);
    end
  end

  // room check
  always_comb begin
    for (int unsigned d = 0; d < NumPorts; d++) begin
      used[d] = rsv_ptr_i[d] - release_i[d];
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      accept[p] = eligible[p] &&
          (cmp_t'(total[p]) + cmp_t'(used[sched_rsv_req_i[p].dest]) <= cmp_t'(SegWords));
      base_o[p] = rsv_ptr_i[sched_rsv_req_i[p].dest] + vpos_t'(prefix[p]);
    end
  end

  // the accepted requests of a queue are a prefix in port order, so the last one carries the sum
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      last_accept[p] = accept[p];
      for (int unsigned o = p + 1; o < NumPorts; o++) begin
        if (accept[o] && sched_rsv_req_i[o].dest == sched_rsv_req_i[p].dest) begin
          last_accept[p] = 1'b0;
        end
      end
    end

    for (int unsigned d = 0; d < NumPorts; d++) begin
      advance[d] = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (last_accept[p] && sched_rsv_req_i[p].dest == port_t'(d)) begin
          advance[d] = advance[d] | vpos_t'(total[p]);
        end
      end
      rsv_ptr_o[d] = rsv_ptr_i[d] + advance[d];
    end
  end

  // response
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rsp_d[p].valid = sched_rsv_req_i[p].valid;
      rsp_d[p].ok = accept[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign accept_o = accept;
  assign sched_rsv_rsp_o = rsp_q;

  // assertions
  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_port
    `MTM_ASSERT(RequestOneCycle, sched_rsv_req_i[p].valid |=> !sched_rsv_req_i[p].valid)
    `MTM_ASSERT(RequestWords, sched_rsv_req_i[p].valid |-> sched_rsv_req_i[p].words != '0)
    `MTM_ASSERT(ResponseNextCycle, sched_rsv_rsp_o[p].valid == $past(sched_rsv_req_i[p].valid))
    for (genvar o = 0; o < p; o++) begin : gen_check_order
      `MTM_ASSERT(AcceptInPortOrder,
                  accept[p] && eligible[o] && sched_rsv_req_i[o].dest == sched_rsv_req_i[p].dest
                  |-> accept[o])
    end
  end

endmodule
