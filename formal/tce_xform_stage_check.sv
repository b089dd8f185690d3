// Properties of the engine stage harness, read apart from the RTL
module tce_xform_stage_check
  import tce_pkg::*;
  import tce_xform_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_valid,
    input elem_tag_t i_tag,
    input xword_t    i_data
);

  logic lemma_ok;
  logic contract_ok;

  tce_xform_stage_formal u_harness (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_tag        (i_tag),
      .i_data       (i_data),
      .o_lemma_ok   (lemma_ok),
      .o_contract_ok(contract_ok)
  );

  // Reset in the first cycle, and no input rule
  logic started;

  tce_formal_start u_start (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_started(started)
  );

  always_comb begin
    if (started && i_rst_n) begin
      assert (lemma_ok);
      assert (contract_ok);
    end
  end

endmodule
