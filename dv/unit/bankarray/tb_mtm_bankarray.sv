module tb_mtm_bankarray;
  import mtm_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned HotRows = 4;
  localparam int unsigned Seed = 32'h5eed_0001;
  localparam int unsigned Writers = 2 * NumPorts;

  logic                     clk;
  logic                     rst_n;
  bank_cmd_t [NumPorts-1:0] wr_cmd;
  word_t     [NumPorts-1:0] wr_data;
  bank_cmd_t [NumPorts-1:0] ref_wr_cmd;
  word_t     [NumPorts-1:0] ref_wr_data;
  bank_cmd_t [ Writers-1:0] write_cmd;
  word_t     [ Writers-1:0] write_data;
  bank_cmd_t [NumPorts-1:0] rd_cmd;
  logic      [NumBanks-1:0] rd_busy;
  word_t     [NumPorts-1:0] rd_data;

  mtm_bankarray dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .wr_cmd_i     (wr_cmd),
      .wr_data_i    (wr_data),
      .ref_wr_cmd_i (ref_wr_cmd),
      .ref_wr_data_i(ref_wr_data),
      .rd_cmd_i     (rd_cmd),
      .rd_busy_o    (rd_busy),
      .rd_data_o    (rd_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reference storage
  word_t model[NumBanks][BankWords];
  bit written[NumBanks][BankWords];
  bank_t written_bank[$];
  row_t written_row[$];

  // expected read returns, index 0 is the oldest cycle
  bit exp_valid[ReadLatency][NumPorts];
  word_t exp_data[ReadLatency][NumPorts];

  int unsigned reads_checked;
  int unsigned writes_done;
  int unsigned read_after_write;
  int unsigned reference_writes;
  int unsigned both_kinds;

  function automatic row_t pick_row();
    if ($urandom_range(3) != 0) return row_t'($urandom_range(HotRows - 1));
    return row_t'($urandom_range(BankWords - 1));
  endfunction

  initial begin
    logic [NumBanks-1:0] bank_read;
    logic [NumBanks-1:0] bank_written;
    logic [NumBanks-1:0] wrote_last;

    void'($urandom(Seed));
    rst_n = 1'b0;
    wr_cmd = '0;
    wr_data = '0;
    ref_wr_cmd = '0;
    ref_wr_data = '0;
    rd_cmd = '0;
    wrote_last = '0;
    foreach (exp_valid[i, p]) exp_valid[i][p] = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles + ReadLatency; cycle++) begin
      @(negedge clk);

      // returns of the reads issued two cycles ago
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (exp_valid[0][p]) begin
          if (rd_data[p] !== exp_data[0][p]) begin
            $fatal(1, "cycle %0d port %0d: read data %h, expected %h", cycle, p, rd_data[p],
                   exp_data[0][p]);
          end
          reads_checked++;
        end
      end
      for (int unsigned i = 0; i + 1 < ReadLatency; i++) begin
        exp_valid[i] = exp_valid[i+1];
        exp_data[i]  = exp_data[i+1];
      end

      // new reads, one per bank
      bank_read = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        rd_cmd[p] = '0;
        exp_valid[ReadLatency-1][p] = 1'b0;
        if (cycle < Cycles && written_bank.size() > 0 && $urandom_range(9) < 6) begin
          int unsigned k;
          k = $urandom_range(written_bank.size() - 1);
          if (!bank_read[written_bank[k]]) begin
            bank_read[written_bank[k]] = 1'b1;
            rd_cmd[p] = '{en: 1'b1, bank: written_bank[k], row: written_row[k]};
            exp_valid[ReadLatency-1][p] = 1'b1;
            exp_data[ReadLatency-1][p] = model[written_bank[k]][written_row[k]];
            if (wrote_last[written_bank[k]]) read_after_write++;
          end
        end
      end

      // new writes from ingress and reference writers, one per bank and never on a read bank
      bank_written = '0;
      for (int unsigned w = 0; w < Writers; w++) begin
        bank_t bank;
        write_cmd[w] = '0;
        write_data[w] = $urandom();
        bank = bank_t'($urandom_range(NumBanks - 1));
        if (cycle < Cycles && $urandom_range(
                9
            ) < 4 && !bank_read[bank] && !bank_written[bank]) begin
          row_t row;
          row = pick_row();
          bank_written[bank] = 1'b1;
          write_cmd[w] = '{en: 1'b1, bank: bank, row: row};
          model[bank][row] = write_data[w];
          if (!written[bank][row]) begin
            written[bank][row] = 1'b1;
            written_bank.push_back(bank);
            written_row.push_back(row);
          end
          writes_done++;
          if (w >= NumPorts) reference_writes++;
        end
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        wr_cmd[p] = write_cmd[p];
        wr_data[p] = write_data[p];
        ref_wr_cmd[p] = write_cmd[NumPorts+p];
        ref_wr_data[p] = write_data[NumPorts+p];
      end
      if (write_cmd[NumPorts-1:0] != '0 && write_cmd[Writers-1:NumPorts] != '0) both_kinds++;
      wrote_last = bank_written;

      // busy flags follow the reads of this cycle
      #1;
      if (rd_busy !== bank_read) begin
        $fatal(1, "cycle %0d: rd_busy %h, expected %h", cycle, rd_busy, bank_read);
      end
    end

    if (reads_checked < Cycles || read_after_write == 0 || reference_writes < Cycles ||
        both_kinds < Cycles / 2) begin
      $fatal(1, "too little traffic: %0d reads, %0d reads after writes, %0d reference writes",
             reads_checked, read_after_write, reference_writes);
    end
    $display(
        "%0d writes (%0d by reference writers), %0d reads, %0d reads after a write to the bank",
        writes_done, reference_writes, reads_checked, read_after_write);
    $display("PASS");
    $finish;
  end

endmodule
