// Feed exponent bound of tce_refill per iteration, bound into its job queue
//
// In iteration i = iter + 1, e_F and e_X are at most 13 i - 15.
module tce_tb_refill_exp
  import tce_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_accept,
    input logic [1:0] i_iter,
    input exp_t       i_feed_exponent
);

  localparam int ITER_STEP = 13;

  a_feed_iteration :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accept |-> int'(i_feed_exponent) <= ITER_STEP * (int'(i_iter) + 1) - 15);

endmodule

`ifndef TCE_NETLIST
bind tce_refill_jobs tce_tb_refill_exp u_tb_refill_exp (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_accept       (i_accept),
    .i_iter         (i_job.iter),
    .i_feed_exponent(feed_exponent)
);
`endif
