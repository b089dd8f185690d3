module tce_ingest
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tone input
    input  logic                 i_s_axis_tvalid,
    input  logic [S_TDATA_W-1:0] i_s_axis_tdata,
    input  logic [S_TUSER_W-1:0] i_s_axis_tuser,
    input  logic                 i_s_axis_tlast,
    output logic                 o_s_axis_tready,

    // Configuration
    input cfg_t                       i_active_cfg,
    input cfg_t      [NUM_BANKS-1:0] i_bank_cfg,
    input tone_map_t [NUM_BANKS-1:0] i_bank_tone_map,
    input training_t [NUM_BANKS-1:0] i_bank_training,

    // Bank control
    input  bank_state_e [NUM_BANKS-1:0] i_bank_state,
    output logic                        o_claim,
    output bank_t                       o_claim_bank,
    output logic                        o_abort,
    output bank_t                       o_abort_bank,
    output logic                        o_queue,
    output bank_t                       o_queue_bank,

    // Raw plane writes into the INGEST bank
    output logic              o_raw_we,
    output bank_t             o_raw_bank,
    output logic        [1:0] o_raw_plane,
    output logic        [7:0] o_raw_addr,
    output raw_word_t         o_raw_wdata,

    // Raw plane reads from the PROCESS bank, all four planes at once
    input  bank_t                      i_process_bank,
    output logic                       o_raw_re,
    output logic      [           7:0] o_raw_raddr,
    input  raw_word_t [NSYM_MAX-1:0] i_raw_rdata,

    // Least-squares port, result LS_LATENCY cycles after the request
    input  logic                 i_ls_req,
    input  logic     [ANT_W-1:0] i_ls_ant,
    input  logic     [      1:0] i_ls_stream,
    input  logic     [WORD_W-1:0] i_ls_group,
    output logic                 o_ls_valid,
    output ls_word_t             o_ls_value,
    output logic     [LANES-1:0] o_ls_known,

    // Per-bank record, valid while the bank is QUEUED or later
    output ingest_meta_t [NUM_BANKS-1:0] o_meta,

    // Events
    output logic   o_cause_valid,
    output cause_e o_cause,
    output logic   o_stray
);
endmodule
