// Reset from an unknown state on the synthesized netlist
`timescale 1ns / 1ps
module tb_netlist_reset;
  parameter int RESET_CYCLES = 4;
  parameter int RUN_CYCLES = 400;
  parameter int WATCHDOG = 1000;

  localparam logic [11:0] ID_ADDR = 12'h000;
  localparam logic [31:0] ID_VALUE = 32'h5443_4531;

  reg clk;
  reg rst_n;
  reg s_tvalid;
  reg [191:0] s_tdata;
  reg [17:0] s_tuser;
  reg s_tlast;
  reg m_tready;
  reg psel;
  reg penable;
  reg pwrite;
  reg [11:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire s_tready;
  wire m_tvalid;
  wire [127:0] m_tdata;
  wire [15:0] m_tuser;
  wire m_tlast;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  tce_top u_dut (
      `include "tce_tb_dut_ports.svh"
  );

  integer passed;
  integer failed;
  integer cycle;
  integer released;
  reg rst_sampled;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_sampled <= rst_n;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle >= WATCHDOG) begin
      failed = failed + 1;
      $display("FAIL watchdog fired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

  task automatic check;
    input [8*16-1:0] name;
    input [31:0] actual;
    input [31:0] expected;
    begin
      if (actual === expected) begin
        passed = passed + 1;
      end else begin
        failed = failed + 1;
        if (failed <= 20)
          $display(
              "FAIL cycle %0d (%0d after release): %0s is %0h, expected %0h",
              cycle,
              released,
              name,
              actual,
              expected
          );
      end
    end
  endtask

  // Control outputs in the middle of each cycle. Ready rises at the first edge
  // that samples the reset high.
  always @(negedge clk) begin
    if (cycle >= 1) begin
      check("s_axis_tready", s_tready, rst_sampled);
      check("m_axis_tvalid", m_tvalid, 1'b0);
      check("m_axis_tlast", m_tlast, 1'b0);
      check("apb_pready", pready, rst_sampled);
      check("apb_pslverr", pslverr, psel && penable && pwrite);
      check("irq", irq, 1'b0);
      if (psel && penable && !pwrite) check("apb_prdata", prdata, ID_VALUE);
      if (rst_sampled) released = released + 1;
    end
  end

  // APB setup and access phases, changed just after each edge
  task automatic apb_access;
    input write;
    input [11:0] address;
    begin
      psel   = 1'b1;
      pwrite = write;
      paddr  = address;
      pwdata = 32'h0;
      @(posedge clk) #1;
      penable = 1'b1;
      @(posedge clk) #1;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'bx;
      paddr = 12'hxxx;
      pwdata = 32'hxxxx_xxxx;
    end
  endtask

  // Every flop and RAM starts unknown, and the data inputs stay unknown
  // whenever their valid or select is low.
  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    released = 0;
    rst_n = 1'b0;
    s_tvalid = 1'b0;
    s_tdata = {192{1'bx}};
    s_tuser = {18{1'bx}};
    s_tlast = 1'bx;
    m_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'bx;
    paddr = 12'hxxx;
    pwdata = 32'hxxxx_xxxx;
    pstrb = 4'hf;
    pprot = 3'b000;

    // The check means nothing if the simulator has already given the flops a value
    #1;
    if (^{s_tready, m_tvalid, m_tlast, pready, pslverr, irq} === 1'bx) begin
      passed = passed + 1;
    end else begin
      failed = failed + 1;
      $display("FAIL the control outputs are known before the first edge");
    end

    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;

    // A read of ID in the first cycle after reset, then a write to it that must fail
    apb_access(1'b0, ID_ADDR);
    apb_access(1'b1, ID_ADDR);

    repeat (RUN_CYCLES) @(posedge clk);
    #1;
    $display("netlist reset: %0d cycles in reset, %0d after release", RESET_CYCLES, released);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
