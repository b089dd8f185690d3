module tce_seq
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2,
    parameter int EXCISION_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Banks
    input  logic                          i_queued_valid,
    input  bank_t                         i_queued_bank,
    input  bank_t                         i_process_bank,
    input  bank_state_e  [NUM_BANKS-1:0] i_bank_state,
    output logic                          o_process_start,
    output logic                          o_process_done,
    input  cfg_t         [NUM_BANKS-1:0] i_bank_cfg,
    input  ingest_meta_t [NUM_BANKS-1:0] i_meta,
    input  logic                          i_xform_idle,

    // Jobs to the feeds
    output logic           o_ls_job_valid,
    output job_t           o_ls_job,
    input  logic           i_ls_job_ready,
    output logic           o_fft_job_valid,
    output job_t           o_fft_job,
    input  logic           i_fft_job_ready,
    input  logic           i_excise_done,
    input  excise_result_t i_excise_result,

    // Engine output
    input logic       i_xform_valid,
    input logic       i_xform_first,
    input logic       i_xform_last,
    input xform_tag_t i_xform_tag,
    input exp_t       i_xform_exp,

    // Tap decisions and noise
    input  logic                       i_decision_valid,
    input  decision_t                  i_decision,
    input  logic                       i_noise_valid,
    input  noise_t                     i_noise,
    output logic                       o_antenna_start,
    output float_t      [  LINKS-1:0] o_link_sigma2,
    output logic        [  LINKS-1:0] o_link_no_tones,
    input  logic                       i_antenna_valid,
    input  float_t      [NRX_MAX-1:0] i_antenna_noise,

    // Results per bank, read by the output
    output link_result_t [NUM_BANKS-1:0][  LINKS-1:0] o_link_result,
    output float_t       [NUM_BANKS-1:0][NRX_MAX-1:0] o_antenna_noise
);
endmodule
