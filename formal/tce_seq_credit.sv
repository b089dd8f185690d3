// Formal harness for the sequencer's noise credit
//
// Every input of tce_seq is free, so the run covers every size, link count,
// iteration count and bank sequence at once. The harness keeps the inverse
// blocks of the engine output as tapdet counts them and assumes only what the
// neighbours guarantee: each inverse block belongs to an inverse job that was
// accepted and has no block yet, blocks are framed by their first and last
// words, and a noise result comes only while an inverse block waits for one.
module tce_seq_credit
  import tce_pkg::*;
#(
    parameter int NUM_BANKS   = 2,
    parameter int EXCISION_EN = 1,
    parameter int PENDING_MAX = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    // Banks and configuration
    input logic                         i_queued_valid,
    input bank_t                        i_queued_bank,
    input bank_t                        i_process_bank,
    input bank_state_e  [NUM_BANKS-1:0] i_bank_state,
    input cfg_t         [NUM_BANKS-1:0] i_bank_cfg,
    input ingest_meta_t [NUM_BANKS-1:0] i_meta,
    input logic                         i_xform_idle,

    // Feeds
    input logic           i_ls_job_ready,
    input logic           i_fft_job_ready,
    input logic           i_excise_done,
    input excise_result_t i_excise_result,

    // Engine output
    input logic       i_xform_valid,
    input logic       i_xform_first,
    input logic       i_xform_last,
    input xform_tag_t i_xform_tag,
    input exp_t       i_xform_exp,

    // Tapdet and detector
    input logic                         i_decision_valid,
    input decision_t                    i_decision,
    input logic                         i_noise_valid,
    input noise_t                       i_noise,
    input logic                         i_antenna_valid,
    input float_t         [NRX_MAX-1:0] i_antenna_noise,
    input logic                         i_detect_done,
    input detect_result_t               i_detect
);

  localparam int COUNT_W = 6;

  logic                                      ls_job_valid;
  job_t                                      ls_job;
  logic                                      fft_job_valid;
  job_t                                      fft_job;
  logic                                      process_start;
  logic                                      process_done;
  logic                                      antenna_start;
  logic                                      detect_start;
  float_t       [    LINKS-1:0]              link_sigma2;
  logic         [    LINKS-1:0]              link_no_tones;
  link_result_t [NUM_BANKS-1:0][  LINKS-1:0] link_result;
  float_t       [NUM_BANKS-1:0][NRX_MAX-1:0] antenna_noise;
  flag_count_t  [NUM_BANKS-1:0]              flag_count;

  tce_seq #(
      .NUM_BANKS  (NUM_BANKS),
      .EXCISION_EN(EXCISION_EN)
  ) u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_queued_valid  (i_queued_valid),
      .i_queued_bank   (i_queued_bank),
      .i_process_bank  (i_process_bank),
      .i_bank_state    (i_bank_state),
      .o_process_start (process_start),
      .o_process_done  (process_done),
      .i_bank_cfg      (i_bank_cfg),
      .i_meta          (i_meta),
      .i_xform_idle    (i_xform_idle),
      .o_ls_job_valid  (ls_job_valid),
      .o_ls_job        (ls_job),
      .i_ls_job_ready  (i_ls_job_ready),
      .o_fft_job_valid (fft_job_valid),
      .o_fft_job       (fft_job),
      .i_fft_job_ready (i_fft_job_ready),
      .i_excise_done   (i_excise_done),
      .i_excise_result (i_excise_result),
      .i_xform_valid   (i_xform_valid),
      .i_xform_first   (i_xform_first),
      .i_xform_last    (i_xform_last),
      .i_xform_tag     (i_xform_tag),
      .i_xform_exp     (i_xform_exp),
      .i_decision_valid(i_decision_valid),
      .i_decision      (i_decision),
      .i_noise_valid   (i_noise_valid),
      .i_noise         (i_noise),
      .o_antenna_start (antenna_start),
      .o_link_sigma2   (link_sigma2),
      .o_link_no_tones (link_no_tones),
      .i_antenna_valid (i_antenna_valid),
      .i_antenna_noise (i_antenna_noise),
      .o_detect_start  (detect_start),
      .i_detect_done   (i_detect_done),
      .i_detect        (i_detect),
      .o_link_result   (link_result),
      .o_antenna_noise (antenna_noise),
      .o_flag_count    (flag_count)
  );

  // Reset in the first cycle
  logic started;

  tce_formal_start u_start (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_started(started)
  );

  // Engine framing, decoded as tapdet decodes it
  logic open_r;
  logic open_inverse_r;
  logic inverse_start;
  logic inverse_end;

  assign inverse_start = i_xform_valid && i_xform_first && i_xform_tag.inverse;
  assign inverse_end = i_xform_valid && i_xform_last &&
      (i_xform_first ? i_xform_tag.inverse : open_inverse_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      open_inverse_r <= 1'b0;
    end else if (i_xform_valid) begin
      if (i_xform_first) open_inverse_r <= i_xform_tag.inverse;
      open_r <= !i_xform_last;
    end
  end

  // Inverse jobs from acceptance to their noise result
  logic               ls_inverse;
  logic [COUNT_W-1:0] offered;
  logic [COUNT_W-1:0] accepted_r;
  logic [COUNT_W-1:0] waiting_r;
  logic [COUNT_W-1:0] waiting_after;

  assign ls_inverse = ls_job_valid && i_ls_job_ready && ls_job.kind == JOB_IFFT;
  assign offered = COUNT_W'(ls_job_valid && ls_job.kind == JOB_IFFT);
  assign waiting_after = waiting_r + COUNT_W'(inverse_end) - COUNT_W'(i_noise_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      waiting_r  <= '0;
    end else begin
      accepted_r <= accepted_r + COUNT_W'(ls_inverse) - COUNT_W'(inverse_start);
      waiting_r  <= waiting_after;
    end
  end

  // Neighbour rules
  always_comb begin
    if (i_rst_n) begin
      if (i_xform_valid) assume (i_xform_first ? !open_r : open_r);
      if (inverse_start) assume (accepted_r != '0);
      if (i_noise_valid) assume (waiting_r != '0 || inverse_end);
    end
  end

  // Every owed result is an offered job, an accepted job, an open block or a
  // waiting block, so the count that the tapdet noise proof assumes stays
  // within PENDING_MAX
  always_comb begin
    if (started && i_rst_n) begin
      assert (COUNT_W'(u_seq.noise_owed_r) ==
              offered + accepted_r + COUNT_W'(open_r && open_inverse_r) + waiting_r);
      assert (u_seq.noise_owed_r <= 4'(PENDING_MAX));
      assert (accepted_r <= COUNT_W'(PENDING_MAX) && waiting_r <= COUNT_W'(PENDING_MAX));
      assert (waiting_after <= COUNT_W'(PENDING_MAX));
    end
  end

endmodule
