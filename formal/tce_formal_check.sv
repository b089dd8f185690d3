// Assumption and assertions of a harness read apart from the RTL
module tce_formal_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_inputs_ok,
    input logic i_lemma_ok,
    input logic i_contract_ok
);

  logic started;

  tce_formal_start u_start (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_started(started)
  );

  always_comb begin
    if (i_rst_n) assume (i_inputs_ok);
    if (started && i_rst_n) begin
      assert (i_lemma_ok);
      assert (i_contract_ok);
    end
  end

endmodule
