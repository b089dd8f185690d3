// Simulation models of the ASAP7 RAM macros for netlist runs
//
// The platform's own views are black boxes, so these models stand in for
// them with the behaviour that tce_ram_sp and tce_rf_2p state. A read returns
// its word one cycle later. A write, an idle cycle, or a read of the word
// written in the same cycle leaves the read output undefined.

// Single port, one access per cycle
module tce_nl_ram_sp (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  parameter int DEPTH = 256;
  parameter int WIDTH = 256;

  input clk;
  input ce_in;
  input we_in;
  input [$clog2(DEPTH)-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[DEPTH];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else rd_out <= {WIDTH{1'bx}};
  end
endmodule

// One write port and one read port on one clock, write mask per bit
module tce_nl_rf_2p (
    clk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in,
    ren_in,
    raddr_in,
    rdata_out
);
  parameter int DEPTH = 128;
  parameter int WIDTH = 64;

  input clk;
  input wen_in;
  input [$clog2(DEPTH)-1:0] waddr_in;
  input [WIDTH-1:0] wdata_in;
  input [WIDTH-1:0] wmask_in;
  input ren_in;
  input [$clog2(DEPTH)-1:0] raddr_in;
  output reg [WIDTH-1:0] rdata_out;

  reg [WIDTH-1:0] mem[DEPTH];

  always @(posedge clk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    if (ren_in && !(wen_in && waddr_in == raddr_in)) rdata_out <= mem[raddr_in];
    else rdata_out <= {WIDTH{1'bx}};
  end
endmodule

// Macros by name, which differ only in size
`define TCE_NL_RAM_SP_MACRO(NAME, WORDS, BITS) \
  module NAME ( \
      input clk, \
      input ce_in, \
      input we_in, \
      input [$clog2(WORDS)-1:0] addr_in, \
      input [BITS-1:0] wd_in, \
      output [BITS-1:0] rd_out \
  ); \
    tce_nl_ram_sp #( \
        .DEPTH(WORDS), \
        .WIDTH(BITS) \
    ) u_model ( \
        .clk    (clk), \
        .ce_in  (ce_in), \
        .we_in  (we_in), \
        .addr_in(addr_in), \
        .wd_in  (wd_in), \
        .rd_out (rd_out) \
    ); \
  endmodule

// The register files have separate read and write clocks, and the design ties
// both to its one clock, so the models run on the write clock alone.
`define TCE_NL_RF_2P_MACRO(NAME, WORDS, BITS) \
  module NAME ( \
      input wclk, \
      input rclk, \
      input wen_in, \
      input [$clog2(WORDS)-1:0] waddr_in, \
      input [BITS-1:0] wdata_in, \
      input [BITS-1:0] wmask_in, \
      input ren_in, \
      input [$clog2(WORDS)-1:0] raddr_in, \
      output [BITS-1:0] rdata_out \
  ); \
    tce_nl_rf_2p #( \
        .DEPTH(WORDS), \
        .WIDTH(BITS) \
    ) u_model ( \
        .clk      (wclk), \
        .wen_in   (wen_in), \
        .waddr_in (waddr_in), \
        .wdata_in (wdata_in), \
        .wmask_in (wmask_in), \
        .ren_in   (ren_in), \
        .raddr_in (raddr_in), \
        .rdata_out(rdata_out) \
    ); \
  endmodule

`TCE_NL_RAM_SP_MACRO(fakeram7_256x256, 256, 256)
`TCE_NL_RAM_SP_MACRO(fakeram7_64x256, 64, 256)
`TCE_NL_RF_2P_MACRO(fakeregfile_128x64, 128, 64)
`TCE_NL_RF_2P_MACRO(fakeregfile_64x64, 64, 64)
`TCE_NL_RF_2P_MACRO(fakeregfile_32x46, 32, 46)
