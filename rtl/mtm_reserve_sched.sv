`include "mtm_assert.svh"

module mtm_reserve_sched
  import mtm_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  sched_rsv_req_t [NumPorts-1:0] sched_rsv_req_i,
    output sched_rsv_rsp_t [NumPorts-1:0] sched_rsv_rsp_o,
    input  logic           [NumPorts-1:0] ctx_free_i,
    input  vpos_t          [NumPorts-1:0] rsv_ptr_i,
    input  vpos_t          [NumPorts-1:0] release_i,
    output logic           [NumPorts-1:0] accept_o,
    output vpos_t          [NumPorts-1:0] base_o,
    output vpos_t          [NumPorts-1:0] end_o,
    output vpos_t          [NumPorts-1:0] rsv_ptr_o
);

  localparam int unsigned SumW = RsvW + PortW;
  localparam int unsigned LimW = ((SumW > VposW) ? SumW : VposW) + 2;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [LimW-1:0] spare_t;

  logic           [NumPorts-1:0]               eligible;
  logic           [NumPorts-1:0][NumPorts-1:0] same_dest;
  logic           [NumPorts-1:0][NumPorts-1:0] ahead;
  sum_t           [NumPorts-1:0][NumPorts-1:0] ahead_words;
  sum_t           [NumPorts-1:0]               prefix;
  vpos_t          [NumPorts-1:0]               used;
  vpos_t          [NumPorts-1:0]               queue_ptr;
  vpos_t          [NumPorts-1:0]               reach;
  spare_t         [NumPorts-1:0]               spare;
  logic           [NumPorts-1:0]               accept;
  logic           [NumPorts-1:0]               last_accept;
  logic           [NumPorts-1:0][NumPorts-1:0] closes;
  vpos_t          [NumPorts-1:0]               advanced;
  sched_rsv_rsp_t [NumPorts-1:0]               rsp_d;
  sched_rsv_rsp_t [NumPorts-1:0]               rsp_q;

  // earlier requests to the same queue
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      eligible[p] = sched_rsv_req_i[p].valid && ctx_free_i[p];
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned o = 0; o < NumPorts; o++) begin
        same_dest[p][o] = sched_rsv_req_i[o].dest == sched_rsv_req_i[p].dest;
        ahead[p][o] = o < p && eligible[o] && same_dest[p][o];
        ahead_words[p][o] = ahead[p][o] ? sum_t'(sched_rsv_req_i[o].words) : '0;
      end
    end
  end

  // words placed ahead of each request
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      prefix[p] = '0;
      for (int unsigned o = 0; o < NumPorts; o++) begin
        prefix[p] = prefix[p] + ahead_words[p][o];
      end
    end
  end

  // room check
  // spare is the room left after the request, summed from the terms rather than from prefix so
  // that synthesis builds one carry-save tree with a single carry-propagate adder per request
  always_comb begin
    for (int unsigned d = 0; d < NumPorts; d++) begin
      used[d] = rsv_ptr_i[d] - release_i[d];
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      spare[p] = spare_t'(SegWords) - spare_t'(used[sched_rsv_req_i[p].dest]) -
          spare_t'(sched_rsv_req_i[p].words);
      for (int unsigned o = 0; o < NumPorts; o++) begin
        spare[p] = spare[p] - spare_t'(ahead_words[p][o]);
      end
      accept[p] = eligible[p] && !spare[p][LimW-1];
    end
  end

  // placement
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      queue_ptr[p] = rsv_ptr_i[sched_rsv_req_i[p].dest];
      reach[p] = queue_ptr[p] + vpos_t'(sched_rsv_req_i[p].words);
      base_o[p] = queue_ptr[p] + vpos_t'(prefix[p]);
      end_o[p] = reach[p] + vpos_t'(prefix[p]);
    end
  end

  // the accepted requests of a queue are a prefix in port order, so the last one carries the end
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      last_accept[p] = accept[p];
      for (int unsigned o = p + 1; o < NumPorts; o++) begin
        if (accept[o] && same_dest[p][o]) begin
          last_accept[p] = 1'b0;
        end
      end
    end

    for (int unsigned d = 0; d < NumPorts; d++) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        closes[d][p] = last_accept[p] && sched_rsv_req_i[p].dest == port_t'(d);
      end
    end

    for (int unsigned d = 0; d < NumPorts; d++) begin
      advanced[d] = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        advanced[d] = advanced[d] | (closes[d][p] ? end_o[p] : '0);
      end
      rsv_ptr_o[d] = (closes[d] != '0) ? advanced[d] : rsv_ptr_i[d];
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
  for (genvar d = 0; d < NumPorts; d++) begin : gen_check_queue
    `MTM_ASSERT(OneClosePerQueue, $onehot0(closes[d]))
  end
  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_port
    `MTM_ASSERT(RequestOneCycle, sched_rsv_req_i[p].valid |=> !sched_rsv_req_i[p].valid)
    `MTM_ASSERT(RequestWords, sched_rsv_req_i[p].valid |-> sched_rsv_req_i[p].words != '0)
    `MTM_ASSERT(ResponseNextCycle, sched_rsv_rsp_o[p].valid == $past(sched_rsv_req_i[p].valid))
    `MTM_ASSERT(EndAfterBase,
                accept[p] |-> end_o[p] - base_o[p] == vpos_t'(sched_rsv_req_i[p].words))
    for (genvar o = 0; o < p; o++) begin : gen_check_order
      `MTM_ASSERT(AcceptInPortOrder,
                  accept[p] && eligible[o] && sched_rsv_req_i[o].dest == sched_rsv_req_i[p].dest
                  |-> accept[o])
    end
  end

endmodule
