// Properties of the refill exponent harness, read apart from the RTL
module tce_refill_exp_check
  import tce_pkg::*;
  import tce_refill_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_excising,
    input logic            i_accept,
    input job_t            i_job,
    input logic            i_launch,
    input logic            i_slip,
    input logic [ID_W-1:0] i_launch_id,
    input logic            i_block_done,
    input logic [ID_W-1:0] i_block_done_id,
    input logic            i_excise_done,
    input logic [ID_W-1:0] i_excise_done_id
);

  logic inputs_ok;
  logic ls_ok;
  logic feed_ok;
  logic derive_ok;

  tce_refill_exp_formal u_harness (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_excising      (i_excising),
      .i_accept        (i_accept),
      .i_job           (i_job),
      .i_launch        (i_launch),
      .i_slip          (i_slip),
      .i_launch_id     (i_launch_id),
      .i_block_done    (i_block_done),
      .i_block_done_id (i_block_done_id),
      .i_excise_done   (i_excise_done),
      .i_excise_done_id(i_excise_done_id),
      .o_inputs_ok     (inputs_ok),
      .o_ls_ok         (ls_ok),
      .o_feed_ok       (feed_ok),
      .o_derive_ok     (derive_ok)
  );

  always_comb begin
    assume (inputs_ok);
    assert (ls_ok);
    assert (feed_ok);
    assert (derive_ok);
  end

endmodule
