// Tone source BFM for the AXI4-Stream input
/* verilator lint_off PROCASSINIT */
// Testbench state takes its declared start value before any process runs.
module tce_tb_source
  import tce_pkg::*;
  import tce_tb_pkg::*;
(
    input  logic                 i_clk,
    input  logic [         63:0] i_cycle,
    output logic                 o_tvalid,
    output logic [S_TDATA_W-1:0] o_tdata,
    output logic [S_TUSER_W-1:0] o_tuser,
    output logic                 o_tlast,
    input  logic                 i_tready
);

  /* verilator lint_off UNDRIVEN */
  // Lint reports the sampled copies of clocking inputs as undriven.
  clocking cb @(posedge i_clk);
    input i_tready;
    input i_cycle;
  endclocking
  /* verilator lint_on UNDRIVEN */

  /* verilator lint_off UNUSEDSIGNAL */
  // Used through the inout argument of next_random, which lint does not count.
  logic [31:0] rng_state = 32'h1234_5678;
  /* verilator lint_on UNUSEDSIGNAL */
  bit mark_armed = 1'b0;
  bit mark_taken = 1'b0;
  logic [63:0] mark_cycle = '0;
  int unsigned beats = 0;

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tuser  = '0;
    o_tlast  = 1'b0;
  end

  task automatic set_seed(input int unsigned seed);
    rng_state = seed_state(seed, 32'h5eed_0001);
  endtask

  // The next handshake edge becomes the latency start
  task automatic arm_mark();
    mark_armed = 1'b1;
    mark_taken = 1'b0;
  endtask

  // One beat, held until TREADY is seen at a rising edge
  task automatic send(input logic [S_TUSER_W-1:0] tuser, input logic tlast,
                      input logic [S_TDATA_W-1:0] tdata);
    o_tvalid <= 1'b1;
    o_tuser  <= tuser;
    o_tlast  <= tlast;
    o_tdata  <= tdata;
    do @(cb); while (!cb.i_tready);
    beats++;
    if (mark_armed) begin
      mark_armed = 1'b0;
      mark_taken = 1'b1;
      mark_cycle = cb.i_cycle;
    end
  endtask

  // Idle beats carry random data so that nothing can rely on it
  task automatic release_bus();
    logic [S_TDATA_W-1:0] junk;
    logic [  S_TUSER_W:0] word;
    for (int k = 0; k < S_TDATA_W / 32; k++) junk[32*k+:32] = next_random(rng_state);
    word = (S_TUSER_W + 1)'(next_random(rng_state));
    o_tvalid <= 1'b0;
    o_tdata  <= junk;
    o_tuser  <= word[S_TUSER_W-1:0];
    o_tlast  <= word[S_TUSER_W];
  endtask

endmodule
