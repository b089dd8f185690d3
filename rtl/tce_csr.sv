module tce_csr
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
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
    output logic                  o_irq,

    // Active set, and the copy committed into a bank at a claim
    output cfg_t                      o_active_cfg,
    input  logic                      i_commit,
    input  bank_t                     i_commit_bank,
    output cfg_t      [NUM_BANKS-1:0] o_bank_cfg,
    output tone_map_t [NUM_BANKS-1:0] o_bank_tone_map,
    output training_t [NUM_BANKS-1:0] o_bank_training,

    // Status
    input bank_state_e [NUM_BANKS-1:0] i_bank_state,
    input logic        [         15:0] i_next_seq,

    // Ingest events
    input logic   i_cause_valid,
    input cause_e i_cause,
    input logic   i_stray,

    // Output packet figures, at the TLAST handshake
    input logic        i_pkt_done,
    input logic [15:0] i_pkt_sat,
    input logic [15:0] i_pkt_erased,
    input logic [15:0] i_pkt_excised,
    input logic [ 4:0] i_pkt_low_conf,
    input logic [15:0] i_pkt_out_sat
);
endmodule
