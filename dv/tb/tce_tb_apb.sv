// APB4 master BFM
/* verilator lint_off PROCASSINIT */
// Testbench state takes its declared start value before any process runs.
module tce_tb_apb
  import tce_pkg::*;
  import tce_tb_pkg::*;
(
    input  logic                  i_clk,
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [APB_DATA_W-1:0] o_pwdata,
    output logic [           3:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic [APB_DATA_W-1:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr
);

  /* verilator lint_off UNDRIVEN */
  // Lint reports the sampled copies of clocking inputs as undriven.
  clocking cb @(posedge i_clk);
    input i_prdata;
    input i_pready;
    input i_pslverr;
  endclocking
  /* verilator lint_on UNDRIVEN */

  /* verilator lint_off UNUSEDSIGNAL */
  // Used through the inout argument of next_random, which lint does not count.
  logic [31:0] rng_state = 32'h0bad_cafe;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  task automatic set_seed(input int unsigned seed);
    rng_state = seed_state(seed, 32'h5eed_0003);
  endtask

  // Setup phase, then access phase until PREADY. PPROT is random because the block ignores it.
  // The bus stays selected afterwards, so that accesses can follow back to back. Verilator
  // does not keep the order of two nonblocking writes to one signal made in one time step
  // by different tasks, so the caller releases the bus only before other commands.
  task automatic access (input logic write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                         output logic [APB_DATA_W-1:0] rdata, output logic error);
    logic [31:0] junk;
    junk = next_random(rng_state);
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= write ? wdata : junk;
    o_pstrb   <= write ? strb : 4'b0000;
    o_pprot   <= junk[2:0];
    @(cb);
    o_penable <= 1'b1;
    do @(cb); while (!cb.i_pready);
    rdata = cb.i_prdata;
    error = cb.i_pslverr;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input logic [3:0] strb, output logic error);
    /* verilator lint_off UNUSEDSIGNAL */
    // A write returns no data.
    logic [APB_DATA_W-1:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    access (1'b1, addr, data, strb, rdata, error);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output logic error);
    access (1'b0, addr, '0, 4'b0000, data, error);
  endtask

  task automatic release_bus();
    logic [APB_ADDR_W+7:0] junk;
    junk = (APB_ADDR_W + 8)'(next_random(rng_state));
    o_psel    <= 1'b0;
    o_penable <= 1'b0;
    o_paddr   <= junk[APB_ADDR_W-1:0];
    o_pstrb   <= junk[APB_ADDR_W+:4];
    o_pprot   <= junk[APB_ADDR_W+4+:3];
    o_pwrite  <= junk[APB_ADDR_W+7];
    o_pwdata  <= next_random(rng_state);
  endtask

endmodule
