module tce_out
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Banks
    input  logic  i_ready_valid,
    input  bank_t i_ready_bank,
    output logic  o_drain_start,
    output logic  o_release,

    // Packet records
    input cfg_t         [NUM_BANKS-1:0]              i_bank_cfg,
    input tone_map_t    [NUM_BANKS-1:0]              i_bank_tone_map,
    input ingest_meta_t [NUM_BANKS-1:0]              i_meta,
    input logic         [NUM_BANKS-1:0][       15:0] i_bank_seq,
    input link_result_t [NUM_BANKS-1:0][  LINKS-1:0] i_link_result,
    input float_t       [NUM_BANKS-1:0][NRX_MAX-1:0] i_antenna_noise,

    // Estimate reads from the DRAIN bank, one address for all four macros
    output logic            o_est_rd_en,
    output logic  [    7:0] o_est_rd_addr,
    input  word_t [    3:0] i_est_rd_data,

    // Estimate output
    output logic                 o_m_axis_tvalid,
    output logic [M_TDATA_W-1:0] o_m_axis_tdata,
    output logic [M_TUSER_W-1:0] o_m_axis_tuser,
    output logic                 o_m_axis_tlast,
    input  logic                 i_m_axis_tready,

    // Packet figures, at the TLAST handshake
    output logic        o_pkt_done,
    output logic [15:0] o_pkt_sat,
    output logic [15:0] o_pkt_erased,
    output logic [15:0] o_pkt_excised,
    output logic [ 4:0] o_pkt_low_conf,
    output logic [15:0] o_pkt_out_sat
);
endmodule
