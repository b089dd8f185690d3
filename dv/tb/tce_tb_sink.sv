// Detector sink BFM with random stalls
/* verilator lint_off PROCASSINIT */
// Testbench state takes its declared start value before any process runs.
module tce_tb_sink
  import tce_tb_pkg::*;
(
    input  logic i_clk,
    input  logic i_tvalid,
    input  logic i_tlast,
    output logic o_tready
);

  clocking cb @(posedge i_clk);
  endclocking

  /* verilator lint_off UNUSEDSIGNAL */
  // Used through the inout argument of next_random, which lint does not count.
  logic [31:0] rng_state = 32'h8765_4321;
  /* verilator lint_on UNUSEDSIGNAL */
  int unsigned percent = 100;
  logic ready_r = 1'b1;

  // While set, a TLAST beat is held back whatever the random draw gives, so
  // that the script can release it at the edge of its choice.
  bit hold_last = 1'b0;

  task automatic set_seed(input int unsigned seed);
    rng_state = seed_state(seed, 32'h5eed_0002);
  endtask

  task automatic set_percent(input int unsigned value);
    percent = value > 100 ? 100 : value;
  endtask

  always @(cb) begin
    ready_r <= (next_random(rng_state) % 100) < percent;
  end

  assign o_tready = ready_r && !(hold_last && i_tvalid && i_tlast);

endmodule
