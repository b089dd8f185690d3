// Reset in the first cycle of a formal run. The design starts from an
// arbitrary state, and reset may come back at any later cycle.
module tce_formal_start (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_started
);

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  assign o_started = started_r;

endmodule
