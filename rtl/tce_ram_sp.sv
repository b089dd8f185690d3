// Single-port RAM wrapper over the ASAP7 fakeram7 macros
//
// One access per cycle. A read returns its word one cycle later. A write
// leaves the read output undefined, and so does an idle cycle, so callers
// take read data only in the cycle after a read.
module tce_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef SYNTHESIS

  localparam int MACRO_W = 256;

  logic [MACRO_W-1:0] macro_wdata;
  logic [MACRO_W-1:0] macro_rdata;

  assign macro_wdata = MACRO_W'(i_wdata);
  assign o_rdata = macro_rdata[WIDTH-1:0];

  if (DEPTH <= 64 && WIDTH <= 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk(i_clk),
        .ce_in(i_ce),
        .we_in(i_we),
        .addr_in(6'(i_addr)),
        .wd_in(macro_wdata),
        .rd_out(macro_rdata)
    );
  end else if (DEPTH <= 256 && WIDTH <= 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk(i_clk),
        .ce_in(i_ce),
        .we_in(i_we),
        .addr_in(8'(i_addr)),
        .wd_in(macro_wdata),
        .rd_out(macro_rdata)
    );
  end else begin : g_none
    $error("tce_ram_sp: no macro for this size");
  end

`else

  // Simulation model
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem[i_addr] <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ce && !i_we) begin
      o_rdata <= mem[i_addr];
    end else begin
      o_rdata <= 'x;
    end
  end

`endif

endmodule
