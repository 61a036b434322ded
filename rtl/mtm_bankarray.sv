`include "mtm_assert.svh"

module mtm_bankarray
  import mtm_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  bank_cmd_t [NumPorts-1:0] wr_cmd_i,
    input  word_t     [NumPorts-1:0] wr_data_i,
    input  bank_cmd_t [NumPorts-1:0] ref_wr_cmd_i,
    input  word_t     [NumPorts-1:0] ref_wr_data_i,
    input  bank_cmd_t [NumPorts-1:0] rd_cmd_i,
    output logic      [NumBanks-1:0] rd_busy_o,
    output word_t     [NumPorts-1:0] rd_data_o
);

  // ingress writers first, then the reference writers of the best-effort queues
  localparam int unsigned Writers = 2 * NumPorts;

  bank_cmd_t [Writers-1:0] write_cmd;
  word_t     [Writers-1:0] write_word;

  assign write_cmd  = {ref_wr_cmd_i, wr_cmd_i};
  assign write_word = {ref_wr_data_i, wr_data_i};

  // command decode
  logic [NumBanks-1:0][ Writers-1:0] wr_hit;
  logic [NumBanks-1:0][NumPorts-1:0] rd_hit;

  // reads decoded apart from writes, because the write grants depend on the read decode
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        rd_hit[b][p] = rd_cmd_i[p].en && (rd_cmd_i[p].bank == bank_t'(b));
      end
    end
  end

  // banks with write crossbar
  word_t [NumBanks-1:0] bank_rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic  bank_read;
    logic  bank_write;
    row_t  read_row;
    row_t  write_row;
    word_t write_data;

    assign bank_read  = |rd_hit[b];
    assign bank_write = |wr_hit[b];

    // write decode per bank, to keep each loop short for elaboration
    always_comb begin
      for (int unsigned w = 0; w < Writers; w++) begin
        wr_hit[b][w] = write_cmd[w].en && (write_cmd[w].bank == bank_t'(b));
      end
    end

    always_comb begin
      read_row   = '0;
      write_row  = '0;
      write_data = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        read_row |= {RowW{rd_hit[b][p]}} & rd_cmd_i[p].row;
      end
      for (int unsigned w = 0; w < Writers; w++) begin
        write_row |= {RowW{wr_hit[b][w]}} & write_cmd[w].row;
        write_data |= {WordBits{wr_hit[b][w]}} & write_word[w];
      end
    end

    // A read wins the bank if the arbiter ever lets a write through beside it.
    mtm_sram_sp #(
        .Depth(BankWords),
        .Width(WordBits)
    ) u_sram (
        .clk_i  (clk_i),
        .req_i  (bank_read || bank_write),
        .we_i   (!bank_read),
        .addr_i (bank_read ? read_row : write_row),
        .wdata_i(write_data),
        .rdata_o(bank_rdata[b])
    );

    assign rd_busy_o[b] = bank_read;

    `MTM_ASSERT(OneReadPerBank, $onehot0(rd_hit[b]))
    `MTM_ASSERT(OneWritePerBank, $onehot0(wr_hit[b]))
    `MTM_ASSERT(NoWriteOnReadBank, !(bank_read && bank_write))
  end

  // read crossbar
  logic  [NumPorts-1:0] rd_en_q;
  bank_t [NumPorts-1:0] rd_bank_q;
  word_t [NumPorts-1:0] rd_return;
  word_t [NumPorts-1:0] rd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q   <= '0;
      rd_bank_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        rd_en_q[p]   <= rd_cmd_i[p].en;
        rd_bank_q[p] <= rd_cmd_i[p].bank;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rd_return[p] = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        rd_return[p] |= {WordBits{rd_bank_q[p] == bank_t'(b)}} & bank_rdata[b];
      end
    end
  end

  // SRAM clock-to-data leaves little of the cycle, so the selected word is registered here.
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (rd_en_q[p]) begin
        rd_data_q[p] <= rd_return[p];
      end
    end
  end

  assign rd_data_o = rd_data_q;

  // command checks
  for (genvar w = 0; w < Writers; w++) begin : g_write_checks
    `MTM_ASSERT_KNOWN(WriteEnKnown, write_cmd[w].en)
    `MTM_ASSERT(WriteCmdKnown, write_cmd[w].en |-> !$isunknown({write_cmd[w], write_word[w]}))
    `MTM_ASSERT(WriteBankInRange, !write_cmd[w].en || (int'(write_cmd[w].bank) < NumBanks))
  end
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_checks
    `MTM_ASSERT_KNOWN(ReadEnKnown, rd_cmd_i[p].en)
    `MTM_ASSERT(ReadCmdKnown, rd_cmd_i[p].en |-> !$isunknown(rd_cmd_i[p]))
    `MTM_ASSERT(ReadBankInRange, !rd_cmd_i[p].en || (int'(rd_cmd_i[p].bank) < NumBanks))
  end

  `MTM_COVER(AllPortsRead, &rd_en_q)
  `MTM_COVER(ReadBesideWrite, |(rd_busy_o) && |(wr_hit))
  logic [Writers-1:0] write_en;
  always_comb begin
    for (int unsigned w = 0; w < Writers; w++) begin
      write_en[w] = write_cmd[w].en;
    end
  end
  `MTM_COVER(ReferenceBesideIngress, |write_en[Writers-1:NumPorts] && |write_en[NumPorts-1:0])

endmodule
