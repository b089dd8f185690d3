// Two-port register file wrapper over the ASAP7 fakeregfile macros
//
// One write and one read per cycle. A read returns its word one cycle later.
// A read of the word being written in the same cycle returns undefined data,
// so callers never rely on it.
module tce_rf_2p #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef SYNTHESIS

  if (DEPTH <= 32 && WIDTH <= 46) begin : g_32x46
    logic [45:0] macro_rdata;
    fakeregfile_32x46 u_macro (
        .wclk(i_clk),
        .rclk(i_clk),
        .wen_in(i_we),
        .waddr_in(5'(i_waddr)),
        .wdata_in(46'(i_wdata)),
        .wmask_in({46{1'b1}}),
        .ren_in(i_re),
        .raddr_in(5'(i_raddr)),
        .rdata_out(macro_rdata)
    );
    assign o_rdata = macro_rdata[WIDTH-1:0];
  end else if (DEPTH <= 64 && WIDTH <= 64) begin : g_64x64
    logic [63:0] macro_rdata;
    fakeregfile_64x64 u_macro (
        .wclk(i_clk),
        .rclk(i_clk),
        .wen_in(i_we),
        .waddr_in(6'(i_waddr)),
        .wdata_in(64'(i_wdata)),
        .wmask_in({64{1'b1}}),
        .ren_in(i_re),
        .raddr_in(6'(i_raddr)),
        .rdata_out(macro_rdata)
    );
    assign o_rdata = macro_rdata[WIDTH-1:0];
  end else if (DEPTH <= 128 && WIDTH <= 64) begin : g_128x64
    logic [63:0] macro_rdata;
    fakeregfile_128x64 u_macro (
        .wclk(i_clk),
        .rclk(i_clk),
        .wen_in(i_we),
        .waddr_in(7'(i_waddr)),
        .wdata_in(64'(i_wdata)),
        .wmask_in({64{1'b1}}),
        .ren_in(i_re),
        .raddr_in(7'(i_raddr)),
        .rdata_out(macro_rdata)
    );
    assign o_rdata = macro_rdata[WIDTH-1:0];
  end else begin : g_none
    $error("tce_rf_2p: no macro for this size");
  end

`else

  // Simulation model
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      o_rdata <= (i_we && i_waddr == i_raddr) ? 'x : mem[i_raddr];
    end else begin
      o_rdata <= 'x;
    end
  end

`endif

endmodule
