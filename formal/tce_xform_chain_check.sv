// Properties of the chained engine harness, read apart from the RTL
module tce_xform_chain_check
  import tce_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_valid,
    input logic       i_first,
    input word_t      i_data,
    input xform_tag_t i_tag
);

  logic inputs_ok;
  logic lemma_ok;
  logic contract_ok;

  tce_xform_chain_formal u_harness (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_first      (i_first),
      .i_data       (i_data),
      .i_tag        (i_tag),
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
