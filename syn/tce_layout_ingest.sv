// Layout of the tone input with one antenna and a constant raw read
//
// The samples of antenna 0 are driven and those of antennas 1 to 3 are tied
// to zero. The raw plane reads return a constant, 1 in lane 7 of every
// symbol and 0 elsewhere, so synthesis removes the least-squares despreading,
// which tce_ingest_ls lays out whole, and the detector's squares and per-lane
// products, which tce_layout_detect lays out with one lane of samples. We tie
// lane 7 to 1 rather than 0 because the detector's censoring test then still
// compares a tone power against Psum and Nsamp, which keeps the sample powers
// and power sums of antenna 0 in the run. The beat checks, the packet state,
// the tone-map and training lookups, the erasure record, the bank records,
// the least-squares read control, the scan sequencer, the censoring limits,
// the kept sums and their GAMMA products are whole.
module tce_layout_ingest
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2,
    parameter int ANTENNA_W = S_TDATA_W / NRX_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                 i_s_axis_tvalid,
    input  logic [ANTENNA_W-1:0] i_s_axis_tdata,
    input  logic [S_TUSER_W-1:0] i_s_axis_tuser,
    input  logic                 i_s_axis_tlast,
    output logic                 o_s_axis_tready,

    input cfg_t                      i_active_cfg,
    input cfg_t      [NUM_BANKS-1:0] i_bank_cfg,
    input tone_map_t [NUM_BANKS-1:0] i_bank_tone_map,
    input training_t [NUM_BANKS-1:0] i_bank_training,

    input  bank_state_e [NUM_BANKS-1:0] i_bank_state,
    output logic                        o_claim,
    output bank_t                       o_claim_bank,
    output logic                        o_abort,
    output bank_t                       o_abort_bank,
    output logic                        o_queue,
    output bank_t                       o_queue_bank,

    output logic            o_raw_we,
    output bank_t           o_raw_bank,
    output logic      [1:0] o_raw_plane,
    output logic      [7:0] o_raw_addr,
    output raw_word_t       o_raw_wdata,

    input  bank_t       i_process_bank,
    output logic        o_raw_re,
    output logic  [7:0] o_raw_raddr,

    input  logic              i_ls_req,
    input  logic [ ANT_W-1:0] i_ls_ant,
    input  logic [       1:0] i_ls_stream,
    input  logic [WORD_W-1:0] i_ls_group,
    output logic              o_ls_valid,
    output logic [ LANES-1:0] o_ls_known,

    output ingest_meta_t [NUM_BANKS-1:0] o_meta,

    input  logic           i_process_start,
    input  logic           i_detect_start,
    output logic           o_detect_done,
    output detect_result_t o_detect,

    output logic   o_cause_valid,
    output cause_e o_cause,
    output logic   o_stray
);

  localparam raw_t RAW_TIE = '{unknown: 1'b0, q: '0, i: RAW_W'(1)};

  logic [S_TDATA_W-1:0] tdata;
  raw_word_t [NSYM_MAX-1:0] raw_rdata;

  /* verilator lint_off UNUSEDSIGNAL */
  ls_word_t ls_value;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tdata = S_TDATA_W'(i_s_axis_tdata);

  always_comb begin
    raw_rdata = '0;
    for (int n = 0; n < NSYM_MAX; n++) begin
      raw_rdata[n][LANES-1] = RAW_TIE;
    end
  end

  tce_ingest #(
      .NUM_BANKS(NUM_BANKS)
  ) u_ingest (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s_axis_tvalid(i_s_axis_tvalid),
      .i_s_axis_tdata (tdata),
      .i_s_axis_tuser (i_s_axis_tuser),
      .i_s_axis_tlast (i_s_axis_tlast),
      .o_s_axis_tready(o_s_axis_tready),
      .i_active_cfg   (i_active_cfg),
      .i_bank_cfg     (i_bank_cfg),
      .i_bank_tone_map(i_bank_tone_map),
      .i_bank_training(i_bank_training),
      .i_bank_state   (i_bank_state),
      .o_claim        (o_claim),
      .o_claim_bank   (o_claim_bank),
      .o_abort        (o_abort),
      .o_abort_bank   (o_abort_bank),
      .o_queue        (o_queue),
      .o_queue_bank   (o_queue_bank),
      .o_raw_we       (o_raw_we),
      .o_raw_bank     (o_raw_bank),
      .o_raw_plane    (o_raw_plane),
      .o_raw_addr     (o_raw_addr),
      .o_raw_wdata    (o_raw_wdata),
      .i_process_bank (i_process_bank),
      .o_raw_re       (o_raw_re),
      .o_raw_raddr    (o_raw_raddr),
      .i_raw_rdata    (raw_rdata),
      .i_ls_req       (i_ls_req),
      .i_ls_ant       (i_ls_ant),
      .i_ls_stream    (i_ls_stream),
      .i_ls_group     (i_ls_group),
      .o_ls_valid     (o_ls_valid),
      .o_ls_value     (ls_value),
      .o_ls_known     (o_ls_known),
      .o_meta         (o_meta),
      .i_process_start(i_process_start),
      .i_detect_start (i_detect_start),
      .o_detect_done  (o_detect_done),
      .o_detect       (o_detect),
      .o_cause_valid  (o_cause_valid),
      .o_cause        (o_cause),
      .o_stray        (o_stray)
  );

endmodule
