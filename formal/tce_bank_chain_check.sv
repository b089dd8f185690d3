// Properties of the bank chain harness, read apart from the RTL
module tce_bank_chain_check
  import tce_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_claim,
    input bank_t i_claim_bank,
    input logic  i_abort,
    input bank_t i_abort_bank,
    input logic  i_queue,
    input bank_t i_queue_bank,
    input logic  i_process_start,
    input logic  i_process_done,
    input logic  i_drain_start,
    input logic  i_release,
    input logic  i_end,
    input bank_t i_end_bank
);

  logic inputs_ok;
  logic lemmas_ok;
  logic progress_ok;

  tce_bank_chain_formal u_harness (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_claim        (i_claim),
      .i_claim_bank   (i_claim_bank),
      .i_abort        (i_abort),
      .i_abort_bank   (i_abort_bank),
      .i_queue        (i_queue),
      .i_queue_bank   (i_queue_bank),
      .i_process_start(i_process_start),
      .i_process_done (i_process_done),
      .i_drain_start  (i_drain_start),
      .i_release      (i_release),
      .i_end          (i_end),
      .i_end_bank     (i_end_bank),
      .o_inputs_ok    (inputs_ok),
      .o_lemmas_ok    (lemmas_ok),
      .o_progress_ok  (progress_ok)
  );

  always_comb begin
    assume (inputs_ok);
    assert (lemmas_ok);
    assert (progress_ok);
  end

endmodule
