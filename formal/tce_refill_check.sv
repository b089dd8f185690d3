// Properties of the refill contract harness, read apart from the RTL
module tce_refill_check
  import tce_pkg::*;
  import tce_refill_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input cfg_t                  i_cfg,
    input tone_map_t             i_tone_map,
    input logic                  i_ls_job_valid,
    input job_t                  i_ls_job,
    input logic                  i_fft_job_valid,
    input job_t                  i_fft_job,
    input logic                  i_ls_valid,
    input ls_word_t              i_ls_value,
    input logic      [LANES-1:0] i_ls_known,
    input word_t                 i_slot_rd0_data,
    input word_t                 i_slot_rd1_data,
    input word_t                 i_slot_rd2_data,
    input logic      [     63:0] i_exc_rd_data,
    input logic                  i_watch_block,
    input logic                  i_watch_fft,
    input logic                  i_watch_excise
);

  logic inputs_ok;
  logic checking;
  logic accept_ls_ok;
  logic accept_fft_ok;
  logic feed_gap_ok;
  logic feed_order_ok;
  logic excise_gap_ok;
  logic excise_order_ok;
  logic lemma_ok;

  tce_refill_formal u_harness (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_tone_map       (i_tone_map),
      .i_ls_job_valid   (i_ls_job_valid),
      .i_ls_job         (i_ls_job),
      .i_fft_job_valid  (i_fft_job_valid),
      .i_fft_job        (i_fft_job),
      .i_ls_valid       (i_ls_valid),
      .i_ls_value       (i_ls_value),
      .i_ls_known       (i_ls_known),
      .i_slot_rd0_data  (i_slot_rd0_data),
      .i_slot_rd1_data  (i_slot_rd1_data),
      .i_slot_rd2_data  (i_slot_rd2_data),
      .i_exc_rd_data    (i_exc_rd_data),
      .i_watch_block    (i_watch_block),
      .i_watch_fft      (i_watch_fft),
      .i_watch_excise   (i_watch_excise),
      .o_inputs_ok      (inputs_ok),
      .o_checking       (checking),
      .o_accept_ls_ok   (accept_ls_ok),
      .o_accept_fft_ok  (accept_fft_ok),
      .o_feed_gap_ok    (feed_gap_ok),
      .o_feed_order_ok  (feed_order_ok),
      .o_excise_gap_ok  (excise_gap_ok),
      .o_excise_order_ok(excise_order_ok),
      .o_lemma_ok       (lemma_ok)
  );

  always_comb begin
    assume (inputs_ok);
    if (checking) begin
`ifdef CHECK_ACCEPT_LS
      assert (accept_ls_ok);
`endif
`ifdef CHECK_ACCEPT_FFT
      assert (accept_fft_ok);
`endif
`ifdef CHECK_FEED_GAP
      assert (feed_gap_ok);
`endif
`ifdef CHECK_FEED_ORDER
      assert (feed_order_ok);
`endif
`ifdef CHECK_EXCISE_GAP
      assert (excise_gap_ok);
`endif
`ifdef CHECK_EXCISE_ORDER
      assert (excise_order_ok);
`endif
`ifdef CHECK_LEMMA
      assert (lemma_ok);
`else
      assume (lemma_ok);
`endif
    end
  end

endmodule
