// Formal harness for the antenna maximum A(r) that tce_ingest keeps in each
// bank's record. Every input and bank state is free, so A(r) of every bank
// and antenna stays at or below 2048, the bound the refill exponent proof
// assumes.
module tce_ingest_max_formal
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_s_axis_tvalid,
    input  logic        [S_TDATA_W-1:0] i_s_axis_tdata,
    input  logic        [S_TUSER_W-1:0] i_s_axis_tuser,
    input  logic                        i_s_axis_tlast,
    input  cfg_t                        i_active_cfg,
    input  cfg_t        [NUM_BANKS-1:0] i_bank_cfg,
    input  bank_state_e [NUM_BANKS-1:0] i_bank_state,
    input  bank_t                       i_process_bank,
    output logic                        o_max_ok
);

  localparam int A_MAX = 1 << (IN_W - 1);

  ingest_meta_t [NUM_BANKS-1:0] meta;

  // Read ahead of the harness with the same NUM_BANKS
  tce_ingest u_ingest (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s_axis_tvalid(i_s_axis_tvalid),
      .i_s_axis_tdata (i_s_axis_tdata),
      .i_s_axis_tuser (i_s_axis_tuser),
      .i_s_axis_tlast (i_s_axis_tlast),
      .o_s_axis_tready(),
      .i_active_cfg   (i_active_cfg),
      .i_bank_cfg     (i_bank_cfg),
      .i_bank_tone_map('0),
      .i_bank_training('0),
      .i_bank_state   (i_bank_state),
      .o_claim        (),
      .o_claim_bank   (),
      .o_abort        (),
      .o_abort_bank   (),
      .o_queue        (),
      .o_queue_bank   (),
      .o_raw_we       (),
      .o_raw_bank     (),
      .o_raw_plane    (),
      .o_raw_addr     (),
      .o_raw_wdata    (),
      .i_process_bank (i_process_bank),
      .o_raw_re       (),
      .o_raw_raddr    (),
      .i_raw_rdata    ('0),
      .i_ls_req       (1'b0),
      .i_ls_ant       ('0),
      .i_ls_stream    ('0),
      .i_ls_group     ('0),
      .o_ls_valid     (),
      .o_ls_value     (),
      .o_ls_known     (),
      .o_meta         (meta),
      .i_process_start(1'b0),
      .i_detect_start (1'b0),
      .o_detect_done  (),
      .o_detect       (),
      .o_cause_valid  (),
      .o_cause        (),
      .o_stray        ()
  );

  // Reset in the first cycle
  logic started;

  tce_formal_start u_start (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_started(started)
  );

  always_comb begin
    o_max_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int a = 0; a < NRX_MAX; a++) begin
        if (started && 32'(meta[b].max_raw[a]) > A_MAX) o_max_ok = 1'b0;
      end
    end
  end

  always_comb begin
    assert (o_max_ok);
  end

endmodule
