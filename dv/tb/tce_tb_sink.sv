// Detector sink BFM with random stalls
/* verilator lint_off PROCASSINIT */
// Testbench state takes its declared start value before any process runs.
module tce_tb_sink
  import tce_tb_pkg::*;
(
    input  logic i_clk,
    output logic o_tready
);

  clocking cb @(posedge i_clk);
  endclocking

  /* verilator lint_off UNUSEDSIGNAL */
  // Used through the inout argument of next_random, which lint does not count.
  logic [31:0] rng_state = 32'h8765_4321;
  /* verilator lint_on UNUSEDSIGNAL */
  int unsigned percent = 100;

  initial o_tready = 1'b1;

  task automatic set_seed(input int unsigned seed);
    rng_state = seed_state(seed, 32'h5eed_0002);
  endtask

  task automatic set_percent(input int unsigned value);
    percent = value > 100 ? 100 : value;
  endtask

  always @(cb) begin
    o_tready <= (next_random(rng_state) % 100) < percent;
  end

endmodule
