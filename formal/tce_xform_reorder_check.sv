// Properties of the reorder buffer harness, read apart from the RTL
module tce_xform_reorder_check
  import tce_pkg::*;
  import tce_xform_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic       [       1:0] i_n_log,
    input logic                    i_valid,
    input logic       [WORD_W-1:0] i_pos,
    input xword_t                  i_data,
    input xform_tag_t              i_block_tag
);

  logic inputs_ok;
  logic lemma_ok;
  logic contract_ok;

  tce_xform_reorder_formal u_harness (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_n_log      (i_n_log),
      .i_valid      (i_valid),
      .i_pos        (i_pos),
      .i_data       (i_data),
      .i_block_tag  (i_block_tag),
      .o_inputs_ok  (inputs_ok),
      .o_lemma_ok   (lemma_ok),
      .o_contract_ok(contract_ok)
  );

  tce_formal_check u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_inputs_ok  (inputs_ok),
      .i_lemma_ok   (lemma_ok),
      .i_contract_ok(contract_ok)
  );

endmodule
