// X check of the synthesized mtm_top netlist in Icarus (make netlist-xcheck).
// Every flop and RAM row starts at X. The bench holds rst_ni low with every input at a known
// idle value, releases it, and checks in every cycle from the release on that each control
// output is known: s_axis_tready, m_axis_tvalid, pready, pslverr and the gate states that
// each mtm_gate hands to its egress (gate_status in mtm_top). After the first CHECK_CYCLES it
// makes one APB read of the ID register and checks pready, pslverr and prdata as well.
// Port widths come from the netlist (xcheck_ports.vh, written by dv/netlist/ports.py).
`timescale 1ns / 1ps
`include "xcheck_ports.vh"

module tb_xcheck;

  localparam integer ResetCycles = 16;
  localparam integer CheckCycles = 200;

  reg clk = 1'b0;
  reg rst_ni = 1'b0;
  always #7.8125 clk = ~clk;

  reg  [`W_s_axis_tvalid_i-1:0] s_axis_tvalid = 0;
  wire [`W_s_axis_tready_o-1:0] s_axis_tready;
  reg  [ `W_s_axis_tdata_i-1:0] s_axis_tdata = 0;
  reg  [ `W_s_axis_tkeep_i-1:0] s_axis_tkeep = 0;
  reg  [ `W_s_axis_tlast_i-1:0] s_axis_tlast = 0;
  reg  [ `W_s_axis_tuser_i-1:0] s_axis_tuser = 0;
  wire [`W_m_axis_tvalid_o-1:0] m_axis_tvalid;
  reg  [`W_m_axis_tready_i-1:0] m_axis_tready = {`W_m_axis_tready_i{1'b1}};
  wire [ `W_m_axis_tdata_o-1:0] m_axis_tdata;
  wire [ `W_m_axis_tkeep_o-1:0] m_axis_tkeep;
  wire [ `W_m_axis_tlast_o-1:0] m_axis_tlast;
  wire [ `W_m_axis_tuser_o-1:0] m_axis_tuser;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [`W_paddr_i-1:0] paddr = 0;
  reg [`W_pwdata_i-1:0] pwdata = 0;
  reg [`W_pstrb_i-1:0] pstrb = 0;
  reg [`W_pprot_i-1:0] pprot = 0;
  wire pready;
  wire [`W_prdata_o-1:0] prdata;
  wire pslverr;
  reg [63:0] time_ns = 64'd0;
  reg [7:0] time_frac = 8'd0;

  mtm_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tkeep_i (s_axis_tkeep),
      .s_axis_tlast_i (s_axis_tlast),
      .s_axis_tuser_i (s_axis_tuser),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tkeep_o (m_axis_tkeep),
      .m_axis_tlast_o (m_axis_tlast),
      .m_axis_tuser_o (m_axis_tuser),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .time_ns_i      (time_ns),
      .time_frac_i    (time_frac)
  );

  // the time input advances 15.625 ns a cycle, as the testbench's time base does
  always @(posedge clk) begin
    {time_ns, time_frac} <= {time_ns, time_frac} + {64'd15, 8'd160};
  end

  integer errors = 0;
  integer cycle = 0;

  task check_known;
    input [8*16-1:0] name;
    input integer bits;
    input [1023:0] value;
    integer i;
    begin
      for (i = 0; i < bits; i = i + 1) begin
        if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
          if (errors < 50)
            $display("ERROR cycle %0d: %0s[%0d] is %b", cycle, name, i, value[i]);
          errors = errors + 1;
        end
      end
    end
  endtask

  task check_controls;
    begin
      check_known("s_axis_tready", `W_s_axis_tready_o, s_axis_tready);
      check_known("m_axis_tvalid", `W_m_axis_tvalid_o, m_axis_tvalid);
      check_known("pready", 1, pready);
      check_known("pslverr", 1, pslverr);
      check_known("gate_status", $bits(u_dut.gate_status), u_dut.gate_status);
    end
  endtask

  initial begin
    $display("X check: %0d ports, gate_status %0d bits", `W_s_axis_tvalid_i,
             $bits(u_dut.gate_status));
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_ni = 1'b1;
    // every cycle from the release on, sampled before the next edge
    repeat (CheckCycles) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_controls;
    end
    // one APB read of the ID register (address 0)
    @(negedge clk);
    psel = 1'b1;
    paddr = 0;
    @(negedge clk);
    penable = 1'b1;
    while (pready !== 1'b1 && cycle < CheckCycles + 50) begin
      check_controls;
      @(negedge clk);
      cycle = cycle + 1;
    end
    check_controls;
    check_known("prdata", `W_prdata_o, prdata);
    if (pready !== 1'b1) begin
      $display("ERROR cycle %0d: no pready in the APB read", cycle);
      errors = errors + 1;
    end else begin
      $display("APB read of address 0: prdata 0x%h pslverr %b", prdata, pslverr);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (4) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_controls;
    end
    if (errors == 0)
      $display("PASS every control output known in %0d cycles after reset", cycle);
    else $display("FAIL %0d unknown control output bits", errors);
    $finish;
  end

endmodule
