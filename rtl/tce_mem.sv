module tce_mem
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Bank transitions
    input logic  i_claim,
    input bank_t i_claim_bank,
    input logic  i_abort,
    input bank_t i_abort_bank,
    input logic  i_queue,
    input bank_t i_queue_bank,
    input logic  i_process_start,
    input logic  i_process_done,
    input logic  i_drain_start,
    input logic  i_release,

    // Bank status
    output bank_state_e [NUM_BANKS-1:0]       o_bank_state,
    output logic        [NUM_BANKS-1:0][15:0] o_bank_seq,
    output logic        [         15:0]       o_next_seq,
    output logic                              o_queued_valid,
    output bank_t                             o_queued_bank,
    output logic                              o_ready_valid,
    output bank_t                             o_ready_bank,
    output bank_t                             o_process_bank,
    output bank_t                             o_drain_bank,

    // Raw planes
    input  logic                       i_raw_we,
    input  bank_t                      i_raw_bank,
    input  logic      [           1:0] i_raw_plane,
    input  logic      [           7:0] i_raw_addr,
    input  raw_word_t                  i_raw_wdata,
    input  logic                       i_raw_re,
    input  logic      [           7:0] i_raw_raddr,
    output raw_word_t [NSYM_MAX-1:0] o_raw_rdata,

    // Work slots: read port 0 (inverse feed), 1 (forward feed), 2 (excision)
    input  logic                           i_slot_rd0_en,
    input  logic       [SLOT_W-1:0]        i_slot_rd0_slot,
    input  logic       [WORD_W-1:0]        i_slot_rd0_addr,
    output word_t                          o_slot_rd0_data,
    input  logic                           i_slot_rd1_en,
    input  logic       [SLOT_W-1:0]        i_slot_rd1_slot,
    input  logic       [WORD_W-1:0]        i_slot_rd1_addr,
    output word_t                          o_slot_rd1_data,
    input  logic                           i_slot_rd2_en,
    input  logic       [SLOT_W-1:0]        i_slot_rd2_slot,
    input  logic       [WORD_W-1:0]        i_slot_rd2_addr,
    output word_t                          o_slot_rd2_data,
    input  logic                           i_slot_wr_en,
    input  logic       [SLOT_W-1:0]        i_slot_wr_slot,
    input  logic       [WORD_W-1:0]        i_slot_wr_addr,
    input  word_t                          i_slot_wr_data,

    // Estimate, written in the PROCESS bank and read from the DRAIN bank
    input  logic                     i_est_wr_en,
    input  logic        [LINK_W-1:0] i_est_wr_link,
    input  logic        [WORD_W-1:0] i_est_wr_addr,
    input  word_t                    i_est_wr_data,
    input  logic                     i_est_rd_en,
    input  logic        [       7:0] i_est_rd_addr,
    output word_t       [       3:0] o_est_rd_data,

    // Excision state, 64 tones of one link per word at link * 8 + tone / 64
    input  logic        i_exc_rd_en,
    input  logic [ 6:0] i_exc_rd_addr,
    output logic [63:0] o_exc_rd_data,
    input  logic        i_exc_wr_en,
    input  logic [ 6:0] i_exc_wr_addr,
    input  logic [63:0] i_exc_wr_data
);
endmodule
