// Properties of the block exponent harness, read apart from the RTL
module tce_xform_exp_check
  import tce_pkg::*;
  import tce_xform_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic       [1:0] i_n_log,
    input logic             i_valid,
    input xword_t           i_data,
    input xform_tag_t       i_block_tag
);

  logic inputs_ok;
  logic lemma_ok;
  logic formula_ok;
  logic inverse_ok;
  logic forward_ok;

  tce_xform_exp_formal u_harness (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_n_log     (i_n_log),
      .i_valid     (i_valid),
      .i_data      (i_data),
      .i_block_tag (i_block_tag),
      .o_inputs_ok (inputs_ok),
      .o_lemma_ok  (lemma_ok),
      .o_formula_ok(formula_ok),
      .o_inverse_ok(inverse_ok),
      .o_forward_ok(forward_ok)
  );

  always_comb begin
    assume (inputs_ok);
    assert (lemma_ok);
    assert (formula_ok);
    assert (inverse_ok);
    assert (forward_ok);
  end

endmodule
