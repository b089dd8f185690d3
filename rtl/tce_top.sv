// Tundra-CE channel-estimation engine
//
// Training tones enter through tce_ingest into the raw planes of a bank.
// tce_seq then runs every link through tce_refill, tce_xform and tce_tapdet
// for the configured number of iterations, and tce_out sends the header and
// the estimate to the detector. tce_csr holds the registers and the
// per-bank configuration copies.
module tce_top
  import tce_pkg::*;
#(
    parameter int EXCISION_EN = 1,
    parameter int NUM_BANKS   = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tone input
    input  logic                 i_s_axis_tvalid,
    input  logic [S_TDATA_W-1:0] i_s_axis_tdata,
    input  logic [S_TUSER_W-1:0] i_s_axis_tuser,
    input  logic                 i_s_axis_tlast,
    output logic                 o_s_axis_tready,

    // Estimate output
    output logic                 o_m_axis_tvalid,
    output logic [M_TDATA_W-1:0] o_m_axis_tdata,
    output logic [M_TUSER_W-1:0] o_m_axis_tuser,
    output logic                 o_m_axis_tlast,
    input  logic                 i_m_axis_tready,

    // Registers
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,
    output logic                  o_irq
);

  // Configuration
  cfg_t                                        active_cfg;
  cfg_t           [NUM_BANKS-1:0]              bank_cfg;
  tone_map_t      [NUM_BANKS-1:0]              bank_tone_map;
  training_t      [NUM_BANKS-1:0]              bank_training;
  cfg_t                                        process_cfg;
  tone_map_t                                   process_tone_map;

  // Banks
  bank_state_e    [NUM_BANKS-1:0]              bank_state;
  logic           [NUM_BANKS-1:0][       15:0] bank_seq;
  logic           [         15:0]              next_seq;
  logic                                        claim;
  bank_t                                       claim_bank;
  logic                                        abort;
  bank_t                                       abort_bank;
  logic                                        queue;
  bank_t                                       queue_bank;
  logic                                        queued_valid;
  bank_t                                       queued_bank;
  logic                                        ready_valid;
  bank_t                                       ready_bank;
  bank_t                                       process_bank;
  bank_t                                       drain_bank;
  logic                                        process_start;
  logic                                        process_done;
  logic                                        drain_start;
  logic                                        release_bank;

  // Ingest records and events
  ingest_meta_t   [NUM_BANKS-1:0]              meta;
  logic                                        cause_valid;
  cause_e                                      cause;
  logic                                        stray;

  // Raw planes
  logic                                        raw_we;
  bank_t                                       raw_bank;
  logic           [          1:0]              raw_plane;
  logic           [          7:0]              raw_addr;
  raw_word_t                                   raw_wdata;
  logic                                        raw_re;
  logic           [          7:0]              raw_raddr;
  raw_word_t      [ NSYM_MAX-1:0]              raw_rdata;

  // Least-squares port
  logic                                        ls_req;
  logic           [    ANT_W-1:0]              ls_ant;
  logic           [          1:0]              ls_stream;
  logic           [   WORD_W-1:0]              ls_group;
  logic                                        ls_valid;
  ls_word_t                                    ls_value;
  logic           [    LANES-1:0]              ls_known;

  // Slots
  logic                                        slot_rd0_en;
  logic           [   SLOT_W-1:0]              slot_rd0_slot;
  logic           [   WORD_W-1:0]              slot_rd0_addr;
  word_t                                       slot_rd0_data;
  logic                                        slot_rd1_en;
  logic           [   SLOT_W-1:0]              slot_rd1_slot;
  logic           [   WORD_W-1:0]              slot_rd1_addr;
  word_t                                       slot_rd1_data;
  logic                                        slot_rd2_en;
  logic           [   SLOT_W-1:0]              slot_rd2_slot;
  logic           [   WORD_W-1:0]              slot_rd2_addr;
  word_t                                       slot_rd2_data;
  logic                                        slot_wr_en;

  // Estimate and excision state
  logic                                        est_wr_en;
  logic                                        est_rd_en;
  logic           [          7:0]              est_rd_addr;
  word_t          [          3:0]              est_rd_data;
  logic                                        exc_rd_en;
  logic           [          6:0]              exc_rd_addr;
  logic           [         63:0]              exc_rd_data;
  logic                                        exc_wr_en;
  logic           [          6:0]              exc_wr_addr;
  logic           [         63:0]              exc_wr_data;

  // Jobs
  logic                                        ls_job_valid;
  job_t                                        ls_job;
  logic                                        ls_job_ready;
  logic                                        fft_job_valid;
  job_t                                        fft_job;
  logic                                        fft_job_ready;
  logic                                        excise_done;
  excise_result_t                              excise_result;

  // Engine
  logic                                        feed_valid;
  logic                                        feed_first;
  word_t                                       feed_data;
  xform_tag_t                                  feed_tag;
  logic                                        xform_valid;
  logic                                        xform_first;
  logic                                        xform_last;
  word_t                                       xform_data;
  logic           [   WORD_W-1:0]              xform_word;
  xform_tag_t                                  xform_tag;
  exp_t                                        xform_exp;
  logic                                        xform_idle;

  // Tap decisions and noise
  logic                                        decision_valid;
  decision_t                                   decision;
  logic                                        noise_valid;
  noise_t                                      noise;
  logic                                        antenna_start;
  float_t         [    LINKS-1:0]              link_sigma2;
  logic           [    LINKS-1:0]              link_no_tones;
  logic                                        antenna_valid;
  float_t         [  NRX_MAX-1:0]              antenna_noise;

  // Results per bank
  link_result_t   [NUM_BANKS-1:0][  LINKS-1:0] link_result;
  float_t         [NUM_BANKS-1:0][NRX_MAX-1:0] bank_antenna_noise;

  // Jammed-tone detector
  logic                                        detect_start;
  logic                                        detect_done;
  detect_result_t                              detect;
  flag_count_t    [NUM_BANKS-1:0]              flag_count;

  // Output packet figures
  logic                                        pkt_done;
  logic           [         15:0]              pkt_sat;
  logic           [         15:0]              pkt_erased;
  logic           [         15:0]              pkt_excised;
  logic           [          4:0]              pkt_low_conf;
  logic           [         15:0]              pkt_out_sat;

  // PROCESS bank configuration
  assign process_cfg = bank_cfg[process_bank];
  assign process_tone_map = bank_tone_map[process_bank];

  // Engine output routing
  assign slot_wr_en = xform_valid && (xform_tag.inverse || !xform_tag.final_pass);
  assign est_wr_en = xform_valid && !xform_tag.inverse && xform_tag.final_pass;

  tce_csr #(
      .NUM_BANKS(NUM_BANKS)
  ) u_csr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_apb_psel     (i_apb_psel),
      .i_apb_penable  (i_apb_penable),
      .i_apb_pwrite   (i_apb_pwrite),
      .i_apb_paddr    (i_apb_paddr),
      .i_apb_pwdata   (i_apb_pwdata),
      .i_apb_pstrb    (i_apb_pstrb),
      .i_apb_pprot    (i_apb_pprot),
      .o_apb_prdata   (o_apb_prdata),
      .o_apb_pready   (o_apb_pready),
      .o_apb_pslverr  (o_apb_pslverr),
      .o_irq          (o_irq),
      .o_active_cfg   (active_cfg),
      .i_commit       (claim),
      .i_commit_bank  (claim_bank),
      .o_bank_cfg     (bank_cfg),
      .o_bank_tone_map(bank_tone_map),
      .o_bank_training(bank_training),
      .i_bank_state   (bank_state),
      .i_next_seq     (next_seq),
      .i_cause_valid  (cause_valid),
      .i_cause        (cause),
      .i_stray        (stray),
      .i_pkt_done     (pkt_done),
      .i_pkt_sat      (pkt_sat),
      .i_pkt_erased   (pkt_erased),
      .i_pkt_excised  (pkt_excised),
      .i_pkt_low_conf (pkt_low_conf),
      .i_pkt_out_sat  (pkt_out_sat)
  );

  tce_ingest #(
      .NUM_BANKS  (NUM_BANKS),
      .EXCISION_EN(EXCISION_EN)
  ) u_ingest (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s_axis_tvalid(i_s_axis_tvalid),
      .i_s_axis_tdata (i_s_axis_tdata),
      .i_s_axis_tuser (i_s_axis_tuser),
      .i_s_axis_tlast (i_s_axis_tlast),
      .o_s_axis_tready(o_s_axis_tready),
      .i_active_cfg   (active_cfg),
      .i_bank_cfg     (bank_cfg),
      .i_bank_tone_map(bank_tone_map),
      .i_bank_training(bank_training),
      .i_bank_state   (bank_state),
      .o_claim        (claim),
      .o_claim_bank   (claim_bank),
      .o_abort        (abort),
      .o_abort_bank   (abort_bank),
      .o_queue        (queue),
      .o_queue_bank   (queue_bank),
      .o_raw_we       (raw_we),
      .o_raw_bank     (raw_bank),
      .o_raw_plane    (raw_plane),
      .o_raw_addr     (raw_addr),
      .o_raw_wdata    (raw_wdata),
      .i_process_bank (process_bank),
      .o_raw_re       (raw_re),
      .o_raw_raddr    (raw_raddr),
      .i_raw_rdata    (raw_rdata),
      .i_ls_req       (ls_req),
      .i_ls_ant       (ls_ant),
      .i_ls_stream    (ls_stream),
      .i_ls_group     (ls_group),
      .o_ls_valid     (ls_valid),
      .o_ls_value     (ls_value),
      .o_ls_known     (ls_known),
      .o_meta         (meta),
      .i_process_start(process_start),
      .i_detect_start (detect_start),
      .o_detect_done  (detect_done),
      .o_detect       (detect),
      .o_cause_valid  (cause_valid),
      .o_cause        (cause),
      .o_stray        (stray)
  );

  tce_mem #(
      .NUM_BANKS(NUM_BANKS)
  ) u_mem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_claim        (claim),
      .i_claim_bank   (claim_bank),
      .i_abort        (abort),
      .i_abort_bank   (abort_bank),
      .i_queue        (queue),
      .i_queue_bank   (queue_bank),
      .i_process_start(process_start),
      .i_process_done (process_done),
      .i_drain_start  (drain_start),
      .i_release      (release_bank),
      .o_bank_state   (bank_state),
      .o_bank_seq     (bank_seq),
      .o_next_seq     (next_seq),
      .o_queued_valid (queued_valid),
      .o_queued_bank  (queued_bank),
      .o_ready_valid  (ready_valid),
      .o_ready_bank   (ready_bank),
      .o_process_bank (process_bank),
      .o_drain_bank   (drain_bank),
      .i_raw_we       (raw_we),
      .i_raw_bank     (raw_bank),
      .i_raw_plane    (raw_plane),
      .i_raw_addr     (raw_addr),
      .i_raw_wdata    (raw_wdata),
      .i_raw_re       (raw_re),
      .i_raw_raddr    (raw_raddr),
      .o_raw_rdata    (raw_rdata),
      .i_slot_rd0_en  (slot_rd0_en),
      .i_slot_rd0_slot(slot_rd0_slot),
      .i_slot_rd0_addr(slot_rd0_addr),
      .o_slot_rd0_data(slot_rd0_data),
      .i_slot_rd1_en  (slot_rd1_en),
      .i_slot_rd1_slot(slot_rd1_slot),
      .i_slot_rd1_addr(slot_rd1_addr),
      .o_slot_rd1_data(slot_rd1_data),
      .i_slot_rd2_en  (slot_rd2_en),
      .i_slot_rd2_slot(slot_rd2_slot),
      .i_slot_rd2_addr(slot_rd2_addr),
      .o_slot_rd2_data(slot_rd2_data),
      .i_slot_wr_en   (slot_wr_en),
      .i_slot_wr_slot (xform_tag.slot),
      .i_slot_wr_addr (xform_word),
      .i_slot_wr_data (xform_data),
      .i_est_wr_en    (est_wr_en),
      .i_est_wr_link  (xform_tag.link),
      .i_est_wr_addr  (xform_word),
      .i_est_wr_data  (xform_data),
      .i_est_rd_en    (est_rd_en),
      .i_est_rd_addr  (est_rd_addr),
      .o_est_rd_data  (est_rd_data),
      .i_exc_rd_en    (exc_rd_en),
      .i_exc_rd_addr  (exc_rd_addr),
      .o_exc_rd_data  (exc_rd_data),
      .i_exc_wr_en    (exc_wr_en),
      .i_exc_wr_addr  (exc_wr_addr),
      .i_exc_wr_data  (exc_wr_data)
  );

  tce_refill #(
      .EXCISION_EN(EXCISION_EN)
  ) u_refill (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (process_cfg),
      .i_tone_map     (process_tone_map),
      .i_ls_job_valid (ls_job_valid),
      .i_ls_job       (ls_job),
      .o_ls_job_ready (ls_job_ready),
      .i_fft_job_valid(fft_job_valid),
      .i_fft_job      (fft_job),
      .o_fft_job_ready(fft_job_ready),
      .o_excise_done  (excise_done),
      .o_excise_result(excise_result),
      .o_ls_req       (ls_req),
      .o_ls_ant       (ls_ant),
      .o_ls_stream    (ls_stream),
      .o_ls_group     (ls_group),
      .i_ls_valid     (ls_valid),
      .i_ls_value     (ls_value),
      .i_ls_known     (ls_known),
      .o_slot_rd0_en  (slot_rd0_en),
      .o_slot_rd0_slot(slot_rd0_slot),
      .o_slot_rd0_addr(slot_rd0_addr),
      .i_slot_rd0_data(slot_rd0_data),
      .o_slot_rd1_en  (slot_rd1_en),
      .o_slot_rd1_slot(slot_rd1_slot),
      .o_slot_rd1_addr(slot_rd1_addr),
      .i_slot_rd1_data(slot_rd1_data),
      .o_slot_rd2_en  (slot_rd2_en),
      .o_slot_rd2_slot(slot_rd2_slot),
      .o_slot_rd2_addr(slot_rd2_addr),
      .i_slot_rd2_data(slot_rd2_data),
      .o_exc_rd_en    (exc_rd_en),
      .o_exc_rd_addr  (exc_rd_addr),
      .i_exc_rd_data  (exc_rd_data),
      .o_exc_wr_en    (exc_wr_en),
      .o_exc_wr_addr  (exc_wr_addr),
      .o_exc_wr_data  (exc_wr_data),
      .o_feed_valid   (feed_valid),
      .o_feed_first   (feed_first),
      .o_feed_data    (feed_data),
      .o_feed_tag     (feed_tag)
  );

  tce_xform u_xform (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_n_log(process_cfg.n_log),
      .i_valid(feed_valid),
      .i_first(feed_first),
      .i_data (feed_data),
      .i_tag  (feed_tag),
      .o_valid(xform_valid),
      .o_first(xform_first),
      .o_last (xform_last),
      .o_data (xform_data),
      .o_word (xform_word),
      .o_tag  (xform_tag),
      .o_exp  (xform_exp),
      .o_idle (xform_idle)
  );

  tce_tapdet u_tapdet (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (process_cfg),
      .i_valid         (xform_valid),
      .i_first         (xform_first),
      .i_last          (xform_last),
      .i_data          (xform_data),
      .i_word          (xform_word),
      .i_tag           (xform_tag),
      .i_exp           (xform_exp),
      .o_decision_valid(decision_valid),
      .o_decision      (decision),
      .o_noise_valid   (noise_valid),
      .o_noise         (noise),
      .i_antenna_start (antenna_start),
      .i_link_sigma2   (link_sigma2),
      .i_link_no_tones (link_no_tones),
      .o_antenna_valid (antenna_valid),
      .o_antenna_noise (antenna_noise)
  );

  tce_seq #(
      .NUM_BANKS  (NUM_BANKS),
      .EXCISION_EN(EXCISION_EN)
  ) u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_queued_valid  (queued_valid),
      .i_queued_bank   (queued_bank),
      .i_process_bank  (process_bank),
      .i_bank_state    (bank_state),
      .o_process_start (process_start),
      .o_process_done  (process_done),
      .i_bank_cfg      (bank_cfg),
      .i_meta          (meta),
      .i_xform_idle    (xform_idle),
      .o_ls_job_valid  (ls_job_valid),
      .o_ls_job        (ls_job),
      .i_ls_job_ready  (ls_job_ready),
      .o_fft_job_valid (fft_job_valid),
      .o_fft_job       (fft_job),
      .i_fft_job_ready (fft_job_ready),
      .i_excise_done   (excise_done),
      .i_excise_result (excise_result),
      .i_xform_valid   (xform_valid),
      .i_xform_first   (xform_first),
      .i_xform_last    (xform_last),
      .i_xform_tag     (xform_tag),
      .i_xform_exp     (xform_exp),
      .i_decision_valid(decision_valid),
      .i_decision      (decision),
      .i_noise_valid   (noise_valid),
      .i_noise         (noise),
      .o_antenna_start (antenna_start),
      .o_link_sigma2   (link_sigma2),
      .o_link_no_tones (link_no_tones),
      .i_antenna_valid (antenna_valid),
      .i_antenna_noise (antenna_noise),
      .o_detect_start  (detect_start),
      .i_detect_done   (detect_done),
      .i_detect        (detect),
      .o_link_result   (link_result),
      .o_antenna_noise (bank_antenna_noise),
      .o_flag_count    (flag_count)
  );

  tce_out #(
      .NUM_BANKS(NUM_BANKS)
  ) u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ready_valid  (ready_valid),
      .i_ready_bank   (ready_bank),
      .o_drain_start  (drain_start),
      .o_release      (release_bank),
      .i_bank_cfg     (bank_cfg),
      .i_bank_tone_map(bank_tone_map),
      .i_meta         (meta),
      .i_bank_seq     (bank_seq),
      .i_link_result  (link_result),
      .i_antenna_noise(bank_antenna_noise),
      .i_flag_count   (flag_count),
      .o_est_rd_en    (est_rd_en),
      .o_est_rd_addr  (est_rd_addr),
      .i_est_rd_data  (est_rd_data),
      .o_m_axis_tvalid(o_m_axis_tvalid),
      .o_m_axis_tdata (o_m_axis_tdata),
      .o_m_axis_tuser (o_m_axis_tuser),
      .o_m_axis_tlast (o_m_axis_tlast),
      .i_m_axis_tready(i_m_axis_tready),
      .o_pkt_done     (pkt_done),
      .o_pkt_sat      (pkt_sat),
      .o_pkt_erased   (pkt_erased),
      .o_pkt_excised  (pkt_excised),
      .o_pkt_low_conf (pkt_low_conf),
      .o_pkt_out_sat  (pkt_out_sat)
  );

  // Parameter checks
  if (NUM_BANKS != 1 && NUM_BANKS != 2) begin : g_bad_banks
    $error("tce_top: NUM_BANKS must be 1 or 2");
  end
  if (EXCISION_EN != 0 && EXCISION_EN != 1) begin : g_bad_excision
    $error("tce_top: EXCISION_EN must be 0 or 1");
  end

`ifndef SYNTHESIS
  // Engine output goes to exactly one memory
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(slot_wr_en && est_wr_en));
  // A final forward block is only written while a bank is processing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   est_wr_en |-> bank_state[process_bank] == BANK_PROCESS);
  // The output reads only the bank it drains
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   est_rd_en |-> bank_state[drain_bank] == BANK_DRAIN);

  // One detector run at a time, on the PROCESS bank, with no LS traffic
  logic detect_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      detect_busy_r <= 1'b0;
    end else if (detect_start) begin
      detect_busy_r <= 1'b1;
    end else if (detect_done) begin
      detect_busy_r <= 1'b0;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   detect_start |-> !detect_busy_r && bank_state[process_bank] == BANK_PROCESS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) detect_done |-> detect_busy_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   detect_busy_r |-> !ls_job_valid && !ls_req);
  if (EXCISION_EN == 0) begin : g_no_detect_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !detect_start && !detect_done);
  end
`endif

endmodule
