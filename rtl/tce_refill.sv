module tce_refill
  import tce_pkg::*;
#(
    parameter int EXCISION_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration of the PROCESS bank
    input cfg_t      i_cfg,
    input tone_map_t i_tone_map,

    // Jobs using the LS port: JOB_EXCISE or JOB_IFFT
    input  logic i_ls_job_valid,
    input  job_t i_ls_job,
    output logic o_ls_job_ready,

    // Jobs using the slot only: JOB_FFT
    input  logic i_fft_job_valid,
    input  job_t i_fft_job,
    output logic o_fft_job_ready,

    // Excision pass results
    output logic           o_excise_done,
    output excise_result_t o_excise_result,

    // Least-squares port
    output logic                  o_ls_req,
    output logic     [ ANT_W-1:0] o_ls_ant,
    output logic     [       1:0] o_ls_stream,
    output logic     [WORD_W-1:0] o_ls_group,
    input  logic                  i_ls_valid,
    input  ls_word_t              i_ls_value,
    input  logic     [ LANES-1:0] i_ls_known,

    // Slot reads: 0 inverse feed, 1 forward feed, 2 excision pass
    output logic              o_slot_rd0_en,
    output logic [SLOT_W-1:0] o_slot_rd0_slot,
    output logic [WORD_W-1:0] o_slot_rd0_addr,
    input  word_t             i_slot_rd0_data,
    output logic              o_slot_rd1_en,
    output logic [SLOT_W-1:0] o_slot_rd1_slot,
    output logic [WORD_W-1:0] o_slot_rd1_addr,
    input  word_t             i_slot_rd1_data,
    output logic              o_slot_rd2_en,
    output logic [SLOT_W-1:0] o_slot_rd2_slot,
    output logic [WORD_W-1:0] o_slot_rd2_addr,
    input  word_t             i_slot_rd2_data,

    // Excision state
    output logic        o_exc_rd_en,
    output logic [ 6:0] o_exc_rd_addr,
    input  logic [63:0] i_exc_rd_data,
    output logic        o_exc_wr_en,
    output logic [ 6:0] o_exc_wr_addr,
    output logic [63:0] o_exc_wr_data,

    // Engine input
    output logic       o_feed_valid,
    output logic       o_feed_first,
    output word_t      o_feed_data,
    output xform_tag_t o_feed_tag
);
endmodule
