`include "mtm_assert.svh"

module mtm_gate_store
  import mtm_pkg::*;
  import mtm_gate_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        entry_wr_en_i,
    input  logic                        entry_wr_list_i,
    input  index_t                      entry_wr_index_i,
    input  gate_entry_t                 entry_wr_data_i,
    input  logic                        close_wr_en_i,
    input  logic                        close_wr_list_i,
    input  pair_t                       close_wr_pair_i,
    input  logic        [CloseRamW-1:0] close_wr_data_i,
    input  list_rd_t                    resolve_rd_i,
    input  list_rd_t                    resolve_close_rd_i,
    input  list_rd_t                    exec_rd_i,
    input  list_rd_t                    exec_close_rd_i,
    input  list_rd_t                    check_rd_i,
    output gate_entry_t [          1:0] entry_o,
    output close_t                      close_o
);

  list_rd_t [1:0] list_rd;
  list_rd_t close_rd;
  logic [CloseRamW-1:0] close_word;
  logic close_half_q;

  // list RAMs, resolver first, then executor, then the list check
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      if (resolve_rd_i.en && (resolve_rd_i.list == l[0])) begin
        list_rd[l] = resolve_rd_i;
      end else if (exec_rd_i.en && (exec_rd_i.list == l[0])) begin
        list_rd[l] = exec_rd_i;
      end else if (check_rd_i.en && (check_rd_i.list == l[0])) begin
        list_rd[l] = check_rd_i;
      end else begin
        list_rd[l] = '0;
      end
    end
  end

  for (genvar l = 0; l < 2; l++) begin : g_list
    mtm_sram_2p #(
        .Depth(ListDepth),
        .Width(EntryW)
    ) u_list (
        .clk_i    (clk_i),
        .wr_en_i  (entry_wr_en_i && (entry_wr_list_i == l[0])),
        .wr_addr_i(entry_wr_index_i),
        .wr_data_i(entry_wr_data_i),
        .rd_en_i  (list_rd[l].en),
        .rd_addr_i(list_rd[l].index),
        .rd_data_o(entry_o[l])
    );
  end

  // close distances, two entries a word, list in the top address bit
  assign close_rd = resolve_close_rd_i.en ? resolve_close_rd_i : exec_close_rd_i;

  mtm_sram_2p #(
      .Depth(ListDepth),
      .Width(CloseRamW)
  ) u_close (
      .clk_i    (clk_i),
      .wr_en_i  (close_wr_en_i),
      .wr_addr_i({close_wr_list_i, close_wr_pair_i}),
      .wr_data_i(close_wr_data_i),
      .rd_en_i  (close_rd.en),
      .rd_addr_i({close_rd.list, close_rd.index[IndexW-1:1]}),
      .rd_data_o(close_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_half_q <= 1'b0;
    end else if (close_rd.en) begin
      close_half_q <= close_rd.index[0];
    end
  end

  assign close_o = close_half_q ? close_word[CloseRamW-1:CloseW] : close_word[CloseW-1:0];

  // the executor yields to the resolver, and the list check never shares a list with either
  `MTM_ASSERT(ExecYields, !(exec_rd_i.en && resolve_rd_i.en))
  `MTM_ASSERT(ExecCloseYields, !(exec_close_rd_i.en && resolve_close_rd_i.en))
  `MTM_ASSERT(CheckNotExec,
              check_rd_i.en |-> !(exec_rd_i.en && (exec_rd_i.list == check_rd_i.list)))
  `MTM_ASSERT(CheckNotResolve,
              check_rd_i.en |-> !(resolve_rd_i.en && resolve_rd_i.list == check_rd_i.list))

endmodule
