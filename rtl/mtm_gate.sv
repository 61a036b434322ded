`include "mtm_assert.svh"

module mtm_gate
  import mtm_pkg::*;
  import mtm_gate_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  gate_tb_t     tb_i,
    input  reg_req_t     cfg_req_i,
    output reg_rsp_t     cfg_rsp_o,
    input  gate_query_t  query_i,
    output gate_status_t status_o,
    input  tx_start_t    tx_start_i
);

  typedef enum logic [1:0] {
    RegIdle,
    RegFetch,
    RegCheck,
    RegCommit
  } reg_state_e;

  localparam int unsigned PortFieldW = ApbAddrW - 1 - RegWindowW;
  localparam int unsigned CtlEnable = 0;
  localparam int unsigned CtlCommit = 1;
  localparam int unsigned CtlCancel = 2;

  typedef struct packed {
    logic valid;
    logic list;
  } owner_t;

  // list state
  list_cfg_t [1:0] cfg_q;
  list_info_t [1:0] info_q;
  logic enable_q;
  logic pend_q;
  logic pend_list_q;
  logic pend_due_q;
  gate_ns_t handover_stop_q;
  logic refused_q;
  refuse_t refuse_q;
  owner_t [GateLead-2:0] owner_q;
  tx_start_t tx_start_q;

  // register window
  reg_state_e reg_state_q;
  logic served_q;
  reg_rsp_t rsp_q;

  logic [PortFieldW-1:0] req_port;
  logic [RegWindowW-1:0] req_offset;
  logic mine;
  logic take_req;
  logic entry_access;
  logic pending;
  logic due;
  logic commit_req;
  logic cancel_req;
  logic shadow;
  logic active_valid;
  logic active_list;
  gate_slot_t handover;

  gate_cur_t exec_cur;
  gate_cur_t resolve_cur;
  gate_slot_t resolve_next;
  logic resolve_hold;
  list_rd_t resolve_rd;
  list_rd_t resolve_close_rd;
  list_rd_t exec_rd;
  list_rd_t exec_close_rd;
  list_rd_t check_rd;
  list_rd_t reg_rd;
  gate_entry_t [1:0] entry;
  close_t close_word;

  logic entry_wr_en;
  logic check_start;
  logic close_wr_en;
  pair_t close_wr_pair;
  logic [CloseRamW-1:0] close_wr_data;
  logic check_done;
  refuse_t check_refuse;
  list_info_t check_info;
  refuse_t commit_refuse;
  logic [NsW:0] base_reach;
  logic cancel_taken;
  gate_ns_t commit_stop;

  // decode
  assign req_port = cfg_req_i.addr[ApbAddrW-2:RegWindowW];
  assign req_offset = {cfg_req_i.addr[RegWindowW-1:2], 2'b00};
  assign mine = cfg_req_i.addr[ApbAddrW-1] && (req_port == PortFieldW'(Port));
  assign entry_access = take_req && (req_offset < RegWindowW'(RegBaseLo));
  assign take_req = cfg_req_i.valid && mine && !served_q && (reg_state_q == RegIdle);

  // the list in force at the gate time and the list waiting for it
  assign active_valid = owner_q[0].valid;
  assign active_list = owner_q[0].list;
  assign pending = pend_q && !(active_valid && (active_list == pend_list_q));
  assign shadow = !active_list;

  // once the time input has reached the handover time, the resolver or the executor may have
  // taken the pending list, so it can no longer be cancelled
  assign due = pend_due_q || (tb_i.in_ns >= cfg_q[pend_list_q].base);
  assign commit_req = cfg_req_i.wdata[CtlCommit];
  assign cancel_req = cfg_req_i.wdata[CtlCancel];

  always_comb begin
    handover = '0;
    handover.valid = pend_q && !(exec_cur.valid && (exec_cur.list == pend_list_q));
    handover.handover = 1'b1;
    handover.list = pend_list_q;
    handover.gates = info_q[pend_list_q].first_gates;
    handover.cycle_start = cfg_q[pend_list_q].base;
    handover.start = cfg_q[pend_list_q].base;
    handover.stop = handover_stop_q;
    handover.close_far = info_q[pend_list_q].first_close == CloseFar;
    handover.close_gap = info_q[pend_list_q].first_close;
  end

  // owner of the gate on its way from the executor to the gate time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else begin
      owner_q[GateLead-2] <= '{valid: exec_cur.valid, list: exec_cur.list};
      for (int k = 0; k < GateLead - 2; k++) begin
        owner_q[k] <= owner_q[k+1];
      end
    end
  end

  // The start is registered at the input to keep the egress's output path out of the guard's
  // count adders. The guard counts it a cycle late and judges with the updated counts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_start_q <= '0;
    end else begin
      tx_start_q <= tx_start_i;
    end
  end

  // commit outcome
  // the margin is taken off the base, which is stable, so the time input only meets a compare
  assign base_reach  = {1'b0, cfg_q[shadow].base} - (NsW + 1)'(BaseMarginNs);
  assign commit_stop = cfg_q[shadow].base + NsW'(check_info.first_span);

  always_comb begin
    commit_refuse = check_refuse;
    commit_refuse.base = base_reach[NsW] || (base_reach[NsW-1:0] < tb_i.recent_ns);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      info_q <= '0;
      enable_q <= 1'b0;
      pend_q <= 1'b0;
      pend_list_q <= 1'b0;
      pend_due_q <= 1'b0;
      handover_stop_q <= '0;
      refused_q <= 1'b0;
      refuse_q <= '0;
      reg_state_q <= RegIdle;
      served_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (!cfg_req_i.valid) begin
        served_q <= 1'b0;
      end
      if (!pending) begin
        pend_q <= 1'b0;
        pend_due_q <= 1'b0;
      end else if (due) begin
        pend_due_q <= 1'b1;
      end

      unique case (reg_state_q)
        RegIdle: begin
          if (take_req) begin
            served_q <= 1'b1;
            rsp_q.ready <= 1'b1;
            if (cfg_req_i.write) begin
              if (req_offset < RegWindowW'(RegBaseLo)) begin
                rsp_q.error <= pending;
              end else begin
                unique case (int'(req_offset))
                  RegBaseLo: begin
                    rsp_q.error <= pending;
                    if (!pending) begin
                      cfg_q[shadow].base[31:0] <= cfg_req_i.wdata;
                    end
                  end
                  RegBaseHi: begin
                    rsp_q.error <= pending;
                    if (!pending) begin
                      cfg_q[shadow].base[NsW-1:32] <= cfg_req_i.wdata;
                    end
                  end
                  RegCycle: begin
                    rsp_q.error <= pending;
                    if (!pending) begin
                      cfg_q[shadow].cycle <= cycle_t'(cfg_req_i.wdata);
                    end
                  end
                  RegLength: begin
                    rsp_q.error <= pending;
                    if (!pending) begin
                      cfg_q[shadow].length <= length_t'(cfg_req_i.wdata);
                    end
                  end
                  RegControl: begin
                    if (commit_req && (cancel_req || pending)) begin
                      rsp_q.error <= 1'b1;
                    end else if (cancel_req && pending && due) begin
                      rsp_q.error <= 1'b1;
                    end else if (commit_req) begin
                      // the response waits for the list check and the commit
                      rsp_q.ready <= 1'b0;
                      served_q <= 1'b0;
                      reg_state_q <= RegCheck;
                    end else begin
                      enable_q <= cfg_req_i.wdata[CtlEnable];
                      if (cancel_req) begin
                        pend_q <= 1'b0;
                        pend_due_q <= 1'b0;
                      end
                    end
                  end
                  default: rsp_q.error <= 1'b1;
                endcase
              end
            end else begin
              if (req_offset < RegWindowW'(RegBaseLo)) begin
                // entry read back through the list check port
                rsp_q.ready <= !pending ? 1'b0 : 1'b1;
                rsp_q.error <= pending;
                served_q <= pending;
                if (!pending) begin
                  reg_state_q <= RegFetch;
                end
              end else begin
                unique case (int'(req_offset))
                  RegBaseLo: rsp_q.rdata <= cfg_q[shadow].base[31:0];
                  RegBaseHi: rsp_q.rdata <= cfg_q[shadow].base[NsW-1:32];
                  RegCycle: rsp_q.rdata <= word_t'(cfg_q[shadow].cycle);
                  RegLength: rsp_q.rdata <= word_t'(cfg_q[shadow].length);
                  RegControl: rsp_q.rdata <= word_t'(enable_q);
                  RegStatus: begin
                    rsp_q.rdata <= word_t'({
                      refuse_q, refused_q, pending, active_list, active_valid
                    });
                  end
                  RegActBaseLo: rsp_q.rdata <= cfg_q[active_list].base[31:0];
                  RegActBaseHi: rsp_q.rdata <= cfg_q[active_list].base[NsW-1:32];
                  RegActCycle: rsp_q.rdata <= word_t'(cfg_q[active_list].cycle);
                  RegActLength: rsp_q.rdata <= word_t'(cfg_q[active_list].length);
                  RegActWindow: rsp_q.rdata <= word_t'(info_q[active_list].window);
                  default: rsp_q.error <= 1'b1;
                endcase
              end
            end
          end
        end

        RegFetch: begin
          served_q <= 1'b1;
          rsp_q.ready <= 1'b1;
          rsp_q.rdata <= entry[shadow];
          reg_state_q <= RegIdle;
        end

        RegCheck: begin
          if (check_done) begin
            reg_state_q <= RegCommit;
          end
        end

        // A step still on its way to the gate was resolved without this list, which is safe
        // because the base is later than every input the step can carry.
        default: begin
          served_q <= 1'b1;
          rsp_q.ready <= 1'b1;
          enable_q <= cfg_req_i.wdata[CtlEnable];
          refuse_q <= commit_refuse;
          refused_q <= |commit_refuse;
          if (!(|commit_refuse)) begin
            pend_q <= 1'b1;
            pend_list_q <= shadow;
            pend_due_q <= 1'b0;
            info_q[shadow] <= check_info;
            handover_stop_q <= commit_stop;
          end
          reg_state_q <= RegIdle;
        end
      endcase
    end
  end

  assign cfg_rsp_o = rsp_q;

  // RAM access
  assign entry_wr_en = entry_access && cfg_req_i.write && !pending;
  assign reg_rd.en = entry_access && !cfg_req_i.write && !pending;
  assign reg_rd.list = shadow;
  assign reg_rd.index = index_t'(req_offset >> 2);
  assign cancel_taken = take_req && cfg_req_i.write && (int'(req_offset) == RegControl) &&
                        cancel_req && !commit_req && pending && !due;
  assign check_start = take_req && cfg_req_i.write && (int'(req_offset) == RegControl) &&
                       commit_req && !cancel_req && !pending;

  list_rd_t check_port;
  assign check_rd = check_port.en ? check_port : reg_rd;

  mtm_gate_store u_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .entry_wr_en_i     (entry_wr_en),
      .entry_wr_list_i   (shadow),
      .entry_wr_index_i  (index_t'(req_offset >> 2)),
      .entry_wr_data_i   (gate_entry_t'(cfg_req_i.wdata)),
      .close_wr_en_i     (close_wr_en),
      .close_wr_list_i   (shadow),
      .close_wr_pair_i   (close_wr_pair),
      .close_wr_data_i   (close_wr_data),
      .resolve_rd_i      (resolve_rd),
      .resolve_close_rd_i(resolve_close_rd),
      .exec_rd_i         (exec_rd),
      .exec_close_rd_i   (exec_close_rd),
      .check_rd_i        (check_rd),
      .entry_o           (entry),
      .close_o           (close_word)
  );

  mtm_gate_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (check_start),
      .list_i         (shadow),
      .cycle_i        (cfg_q[shadow].cycle),
      .length_i       (cfg_q[shadow].length),
      .rd_o           (check_port),
      .entry_i        (entry[shadow]),
      .close_wr_en_o  (close_wr_en),
      .close_wr_pair_o(close_wr_pair),
      .close_wr_data_o(close_wr_data),
      .done_o         (check_done),
      .refuse_o       (check_refuse),
      .info_o         (check_info)
  );

  mtm_gate_resolve u_resolve (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tb_i          (tb_i),
      .cfg_i         (cfg_q),
      .handover_i    (handover),
      .active_valid_i(exec_cur.valid),
      .active_list_i (exec_cur.list),
      .rd_o          (resolve_rd),
      .close_rd_o    (resolve_close_rd),
      .entry_i       (entry),
      .close_i       (close_word),
      .hold_o        (resolve_hold),
      .cur_o         (resolve_cur),
      .next_o        (resolve_next)
  );

  mtm_gate_exec u_exec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tb_i          (tb_i),
      .cfg_i         (cfg_q),
      .handover_i    (handover),
      .hold_i        (resolve_hold),
      .resolve_cur_i (resolve_cur),
      .resolve_next_i(resolve_next),
      .rd_o          (exec_rd),
      .close_rd_o    (exec_close_rd),
      .entry_i       (entry),
      .close_i       (close_word),
      .cur_o         (exec_cur)
  );

  mtm_gate_guard u_guard (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .tb_i      (tb_i),
      .cur_i     (exec_cur),
      .handover_i(handover),
      .info_i    (info_q),
      .enable_i  (enable_q),
      .query_i   (query_i),
      .tx_start_i(tx_start_q),
      .status_o  (status_o)
  );

  // register handshake
  `MTM_ASSERT(ReadyPulse, cfg_rsp_o.ready |=> !cfg_rsp_o.ready)
  `MTM_ASSERT(ReadyOnRequest, cfg_rsp_o.ready |-> cfg_req_i.valid)
  `MTM_ASSERT(RequestHeld,
              cfg_req_i.valid && mine && !served_q && !cfg_rsp_o.ready |=> cfg_req_i.valid)
  // lists
  `MTM_ASSERT(CommitNotPending, check_start |-> !pend_q)
  `MTM_ASSERT(PendingListIsShadow,
              pend_q |-> pend_list_q != active_list || !active_valid || !pending)
  `MTM_ASSERT_KNOWN(ResponseKnown, cfg_rsp_o.ready)
  `MTM_ASSERT(DueOnlyPending, pend_due_q |-> pend_q)
  `MTM_COVER(CommitAccepted, (reg_state_q == RegCommit) && !(|commit_refuse))
  `MTM_COVER(CommitRefused, (reg_state_q == RegCommit) && (|commit_refuse))
  `MTM_COVER(CommitStepInFlight, (reg_state_q == RegCommit) && tb_i.step)
  `MTM_COVER(CancelTaken, cancel_taken)

endmodule
