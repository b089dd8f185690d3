// Layout of the engine feeder with lane 7 of its data path
//
// Lane 7 of the LS port and of the three slot reads is driven, the other
// seven lanes are tied to zero and only lane 7 of the feed is observed, so
// synthesis removes the other lanes' alignment, interpolation, excision and
// forward arithmetic. The job queue, block order, feed scheduling, read
// sequencers, known flags, excision state and threshold are whole.
module tce_layout_refill
  import tce_pkg::*;
  import tce_refill_pkg::*;
#(
    parameter int LANE = LANES - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t      i_cfg,
    input tone_map_t i_tone_map,

    input  logic i_ls_job_valid,
    input  job_t i_ls_job,
    output logic o_ls_job_ready,

    input  logic i_fft_job_valid,
    input  job_t i_fft_job,
    output logic o_fft_job_ready,

    output logic           o_excise_done,
    output excise_result_t o_excise_result,

    output logic                  o_ls_req,
    output logic     [ ANT_W-1:0] o_ls_ant,
    output logic     [       1:0] o_ls_stream,
    output logic     [WORD_W-1:0] o_ls_group,
    input  logic                  i_ls_valid,
    input  ls_cplx_t              i_ls_value,
    input  logic     [ LANES-1:0] i_ls_known,

    output logic               o_slot_rd0_en,
    output logic  [SLOT_W-1:0] o_slot_rd0_slot,
    output logic  [WORD_W-1:0] o_slot_rd0_addr,
    input  cplx_t              i_slot_rd0_data,
    output logic               o_slot_rd1_en,
    output logic  [SLOT_W-1:0] o_slot_rd1_slot,
    output logic  [WORD_W-1:0] o_slot_rd1_addr,
    input  cplx_t              i_slot_rd1_data,
    output logic               o_slot_rd2_en,
    output logic  [SLOT_W-1:0] o_slot_rd2_slot,
    output logic  [WORD_W-1:0] o_slot_rd2_addr,
    input  cplx_t              i_slot_rd2_data,

    output logic        o_exc_rd_en,
    output logic [ 6:0] o_exc_rd_addr,
    input  logic [63:0] i_exc_rd_data,
    output logic        o_exc_wr_en,
    output logic [ 6:0] o_exc_wr_addr,
    output logic [63:0] o_exc_wr_data,

    output logic       o_feed_valid,
    output logic       o_feed_first,
    output cplx_t      o_feed_data,
    output xform_tag_t o_feed_tag
);

  ls_word_t ls_value;
  word_t    slot_rd0_data;
  word_t    slot_rd1_data;
  word_t    slot_rd2_data;
  word_t    feed_data;

  always_comb begin
    ls_value            = '0;
    ls_value[LANE]      = i_ls_value;
    slot_rd0_data       = '0;
    slot_rd0_data[LANE] = i_slot_rd0_data;
    slot_rd1_data       = '0;
    slot_rd1_data[LANE] = i_slot_rd1_data;
    slot_rd2_data       = '0;
    slot_rd2_data[LANE] = i_slot_rd2_data;
  end

  tce_refill u_refill (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_tone_map     (i_tone_map),
      .i_ls_job_valid (i_ls_job_valid),
      .i_ls_job       (i_ls_job),
      .o_ls_job_ready (o_ls_job_ready),
      .i_fft_job_valid(i_fft_job_valid),
      .i_fft_job      (i_fft_job),
      .o_fft_job_ready(o_fft_job_ready),
      .o_excise_done  (o_excise_done),
      .o_excise_result(o_excise_result),
      .o_ls_req       (o_ls_req),
      .o_ls_ant       (o_ls_ant),
      .o_ls_stream    (o_ls_stream),
      .o_ls_group     (o_ls_group),
      .i_ls_valid     (i_ls_valid),
      .i_ls_value     (ls_value),
      .i_ls_known     (i_ls_known),
      .o_slot_rd0_en  (o_slot_rd0_en),
      .o_slot_rd0_slot(o_slot_rd0_slot),
      .o_slot_rd0_addr(o_slot_rd0_addr),
      .i_slot_rd0_data(slot_rd0_data),
      .o_slot_rd1_en  (o_slot_rd1_en),
      .o_slot_rd1_slot(o_slot_rd1_slot),
      .o_slot_rd1_addr(o_slot_rd1_addr),
      .i_slot_rd1_data(slot_rd1_data),
      .o_slot_rd2_en  (o_slot_rd2_en),
      .o_slot_rd2_slot(o_slot_rd2_slot),
      .o_slot_rd2_addr(o_slot_rd2_addr),
      .i_slot_rd2_data(slot_rd2_data),
      .o_exc_rd_en    (o_exc_rd_en),
      .o_exc_rd_addr  (o_exc_rd_addr),
      .i_exc_rd_data  (i_exc_rd_data),
      .o_exc_wr_en    (o_exc_wr_en),
      .o_exc_wr_addr  (o_exc_wr_addr),
      .o_exc_wr_data  (o_exc_wr_data),
      .o_feed_valid   (o_feed_valid),
      .o_feed_first   (o_feed_first),
      .o_feed_data    (feed_data),
      .o_feed_tag     (o_feed_tag)
  );

  assign o_feed_data = feed_data[LANE];

endmodule
