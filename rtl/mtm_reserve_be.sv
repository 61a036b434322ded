`include "mtm_assert.svh"

module mtm_reserve_be
  import mtm_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  be_rsv_req_t [NumPorts-1:0] be_rsv_req_i,
    output logic        [NumPorts-1:0] be_rsv_ack_o,
    output be_rsv_rsp_t [NumPorts-1:0] be_rsv_rsp_o,
    input  vpos_t       [NumPorts-1:0] rsv_ptr_i,
    input  vpos_t       [NumPorts-1:0] release_i,
    output logic                       commit_o,
    output port_t                      commit_port_o,
    output port_t                      commit_dest_o,
    output vpos_t                      commit_base_o,
    output vpos_t                      commit_end_o
);

  localparam int unsigned Latency = 3;
  localparam int unsigned CmpW = VposW + 1;

  typedef logic [CmpW-1:0] cmp_t;

  // request taken in the arbitration cycle
  typedef struct packed {
    logic     valid;
    port_t    port;
    portmap_t dest;
    rsv_t     words;
  } take_t;

  // request with its queue state read
  typedef struct packed {
    logic     valid;
    port_t    port;
    portmap_t dest;
    port_t    target;
    logic     unicast;
    rsv_t     words;
    vpos_t    rsv_ptr;
  } check_t;

  // last pointer written back, for forwarding
  typedef struct packed {
    logic  valid;
    port_t target;
    vpos_t rsv_ptr;
  } forward_t;

  port_t                      next_port_d;
  port_t                      next_port_q;
  logic        [NumPorts-1:0] ack;
  take_t                      take_d;
  take_t                      take_q;
  check_t                     check_d;
  check_t                     check_q;
  forward_t                   forward_d;
  forward_t                   forward_q;
  be_rsv_rsp_t [NumPorts-1:0] rsp_d;
  be_rsv_rsp_t [NumPorts-1:0] rsp_q;

  vpos_t                      rsv_ptr;
  vpos_t                      used;
  logic                       fits;
  logic                       ok;
  rsv_status_e                status;

  // round-robin pick, starting at the port after the last one taken
  always_comb begin
    logic found;
    ack   = '0;
    found = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (!found && be_rsv_req_i[p].valid && port_t'(p) >= next_port_q) begin
        ack[p] = 1'b1;
        found  = 1'b1;
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (!found && be_rsv_req_i[p].valid) begin
        ack[p] = 1'b1;
        found  = 1'b1;
      end
    end

    take_d = '0;
    next_port_d = next_port_q;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (ack[p]) begin
        take_d.valid = 1'b1;
        take_d.port  = port_t'(p);
        take_d.dest  = be_rsv_req_i[p].dest;
        take_d.words = be_rsv_req_i[p].words;
        next_port_d  = port_t'((p + 1) % NumPorts);
      end
    end
  end

  // stage 1: decode the destination and read its pointer
  always_comb begin
    check_d = '0;
    check_d.valid = take_q.valid;
    check_d.port = take_q.port;
    check_d.dest = take_q.dest;
    check_d.unicast = take_q.dest != '0 && (take_q.dest & (take_q.dest - portmap_t'(1))) == '0;
    check_d.words = take_q.words;
    for (int unsigned d = 0; d < NumPorts; d++) begin
      if (take_q.dest[d]) begin
        check_d.target = port_t'(d);
      end
    end
    check_d.rsv_ptr = rsv_ptr_i[check_d.target];
  end

  // stage 2: room check against the forwarded pointer, then write back
  always_comb begin
    if (forward_q.valid && forward_q.target == check_q.target) begin
      rsv_ptr = forward_q.rsv_ptr;
    end else begin
      rsv_ptr = check_q.rsv_ptr;
    end
    used = rsv_ptr - release_i[check_q.target];
    fits = cmp_t'(check_q.words) + cmp_t'(used) <= cmp_t'(SegWords);
    ok   = check_q.valid && check_q.unicast && fits;

    if (!check_q.unicast) begin
      status = RsvRingDrop;
    end else if (!fits) begin
      status = RsvQueueFull;
    end else begin
      status = RsvOk;
    end

    forward_d.valid   = ok;
    forward_d.target  = check_q.target;
    forward_d.rsv_ptr = rsv_ptr + vpos_t'(check_q.words);

    for (int unsigned p = 0; p < NumPorts; p++) begin
      rsp_d[p] = '0;
      if (check_q.valid && check_q.port == port_t'(p)) begin
        rsp_d[p].valid = 1'b1;
        rsp_d[p].status = status;
        rsp_d[p].accepted = ok ? check_q.dest : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_port_q <= '0;
      take_q <= '0;
      check_q <= '0;
      forward_q <= '0;
      rsp_q <= '0;
    end else begin
      next_port_q <= next_port_d;
      take_q <= take_d;
      check_q <= check_d;
      forward_q <= forward_d;
      rsp_q <= rsp_d;
    end
  end

  assign be_rsv_ack_o = ack;
  assign be_rsv_rsp_o = rsp_q;
  assign commit_o = ok;
  assign commit_port_o = check_q.port;
  assign commit_dest_o = check_q.target;
  assign commit_base_o = rsv_ptr;
  assign commit_end_o = forward_d.rsv_ptr;

  // assertions
  `MTM_ASSERT(OneAckPerCycle, $onehot0(be_rsv_ack_o))
  `MTM_ASSERT(RoomNeverNegative, !check_q.valid || !check_q.unicast || used <= vpos_t'(SegWords))
  for (genvar p = 0; p < NumPorts; p++) begin : gen_check_port
    `MTM_ASSERT(AckOnlyValid, be_rsv_ack_o[p] |-> be_rsv_req_i[p].valid)
    `MTM_ASSERT(RequestHeld, be_rsv_req_i[p].valid && !be_rsv_ack_o[p] |=> $stable(be_rsv_req_i[p]))
    `MTM_ASSERT(RequestDest, be_rsv_req_i[p].valid |-> be_rsv_req_i[p].dest != '0)
    `MTM_ASSERT(RequestWords, be_rsv_req_i[p].valid |-> be_rsv_req_i[p].words != '0)
    `MTM_ASSERT(OneRequestInFlight,
                be_rsv_ack_o[p] |->
                !(take_q.valid && take_q.port == port_t'(p)) &&
                !(check_q.valid && check_q.port == port_t'(p)))
    `MTM_ASSERT(ResponseLatency, be_rsv_rsp_o[p].valid == $past(be_rsv_ack_o[p], Latency))
  end

endmodule
