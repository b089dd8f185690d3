// Memories of the engine and bank ownership
//
// Each port is steered to the macro of the bank or slot it addresses, and its
// read data is registered once behind the macro. Raw planes are written in the
// INGEST bank and read in the PROCESS bank, and the estimate is written in the
// PROCESS bank and read in the DRAIN bank, so two agents never meet on a macro.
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
    input  logic                     i_raw_we,
    input  bank_t                    i_raw_bank,
    input  logic      [         1:0] i_raw_plane,
    input  logic      [         7:0] i_raw_addr,
    input  raw_word_t                i_raw_wdata,
    input  logic                     i_raw_re,
    input  logic      [         7:0] i_raw_raddr,
    output raw_word_t [NSYM_MAX-1:0] o_raw_rdata,

    // Work slots: read port 0 (inverse feed), 1 (forward feed), 2 (excision)
    input  logic               i_slot_rd0_en,
    input  logic  [SLOT_W-1:0] i_slot_rd0_slot,
    input  logic  [WORD_W-1:0] i_slot_rd0_addr,
    output word_t              o_slot_rd0_data,
    input  logic               i_slot_rd1_en,
    input  logic  [SLOT_W-1:0] i_slot_rd1_slot,
    input  logic  [WORD_W-1:0] i_slot_rd1_addr,
    output word_t              o_slot_rd1_data,
    input  logic               i_slot_rd2_en,
    input  logic  [SLOT_W-1:0] i_slot_rd2_slot,
    input  logic  [WORD_W-1:0] i_slot_rd2_addr,
    output word_t              o_slot_rd2_data,
    input  logic               i_slot_wr_en,
    input  logic  [SLOT_W-1:0] i_slot_wr_slot,
    input  logic  [WORD_W-1:0] i_slot_wr_addr,
    input  word_t              i_slot_wr_data,

    // Estimate, written in the PROCESS bank and read from the DRAIN bank
    input  logic               i_est_wr_en,
    input  logic  [LINK_W-1:0] i_est_wr_link,
    input  logic  [WORD_W-1:0] i_est_wr_addr,
    input  word_t              i_est_wr_data,
    input  logic               i_est_rd_en,
    input  logic  [       7:0] i_est_rd_addr,
    output word_t [       3:0] o_est_rd_data,

    // Excision state, 64 tones of one link per word at link * 8 + tone / 64
    input  logic        i_exc_rd_en,
    input  logic [ 6:0] i_exc_rd_addr,
    output logic [63:0] o_exc_rd_data,
    input  logic        i_exc_wr_en,
    input  logic [ 6:0] i_exc_wr_addr,
    input  logic [63:0] i_exc_wr_data
);

  localparam int PLANE_DEPTH = NRX_MAX * WORDS_MAX;
  localparam int EST_MACROS = 4;
  localparam int EST_DEPTH = LINKS / EST_MACROS * WORDS_MAX;
  localparam int SLOT_DEPTH = WORDS_MAX;
  localparam int SLOT_READS = 3;
  localparam int EXC_DEPTH = 128;
  localparam int EXC_W = 64;
  localparam int RAW_WORD_W = $bits(raw_word_t);
  localparam int WORD_BITS = $bits(word_t);
  localparam int MACRO_SEL_W = 2;

  bank_state_e [NUM_BANKS-1:0] bank_state;
  bank_t                       process_bank;
  bank_t                       drain_bank;

  // Banks
  tce_mem_banks #(
      .NUM_BANKS(NUM_BANKS)
  ) u_banks (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_claim        (i_claim),
      .i_claim_bank   (i_claim_bank),
      .i_abort        (i_abort),
      .i_abort_bank   (i_abort_bank),
      .i_queue        (i_queue),
      .i_queue_bank   (i_queue_bank),
      .i_process_start(i_process_start),
      .i_process_done (i_process_done),
      .i_drain_start  (i_drain_start),
      .i_release      (i_release),
      .o_bank_state   (bank_state),
      .o_bank_seq     (o_bank_seq),
      .o_next_seq     (o_next_seq),
      .o_queued_valid (o_queued_valid),
      .o_queued_bank  (o_queued_bank),
      .o_ready_valid  (o_ready_valid),
      .o_ready_bank   (o_ready_bank),
      .o_process_bank (process_bank),
      .o_drain_bank   (drain_bank)
  );

  assign o_bank_state   = bank_state;
  assign o_process_bank = process_bank;
  assign o_drain_bank   = drain_bank;

  // Raw planes
  logic      [NUM_BANKS-1:0][NSYM_MAX-1:0]                 raw_ce;
  logic      [NUM_BANKS-1:0][NSYM_MAX-1:0]                 raw_wsel;
  logic      [NUM_BANKS-1:0][NSYM_MAX-1:0][RAW_WORD_W-1:0] raw_macro_rdata;
  logic                                                    raw_read_r;
  bank_t                                                   raw_read_bank_r;
  raw_word_t [ NSYM_MAX-1:0]                               raw_rdata_r;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_raw_bank
    for (genvar p = 0; p < NSYM_MAX; p++) begin : g_plane
      assign raw_wsel[b][p] = i_raw_we && i_raw_bank == bank_t'(b) && i_raw_plane == 2'(p);
      assign raw_ce[b][p]   = raw_wsel[b][p] || (i_raw_re && process_bank == bank_t'(b));

      tce_ram_sp #(
          .DEPTH(PLANE_DEPTH),
          .WIDTH(RAW_WORD_W)
      ) u_plane (
          .i_clk  (i_clk),
          .i_ce   (raw_ce[b][p]),
          .i_we   (raw_wsel[b][p]),
          .i_addr (raw_wsel[b][p] ? i_raw_addr : i_raw_raddr),
          .i_wdata(i_raw_wdata),
          .o_rdata(raw_macro_rdata[b][p])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_read_r <= 1'b0;
    end else begin
      raw_read_r <= i_raw_re;
    end
  end

  always_ff @(posedge i_clk) begin
    raw_read_bank_r <= process_bank;
    if (raw_read_r) begin
      for (int p = 0; p < NSYM_MAX; p++) begin
        raw_rdata_r[p] <= raw_macro_rdata[raw_read_bank_r][p];
      end
    end
  end

  assign o_raw_rdata = raw_rdata_r;

  // Estimate, macro l mod 4 holds link l at (l / 4) * 64 + word
  logic  [ NUM_BANKS-1:0][EST_MACROS-1:0]                est_ce;
  logic  [ NUM_BANKS-1:0][EST_MACROS-1:0]                est_wsel;
  logic  [ NUM_BANKS-1:0][EST_MACROS-1:0][WORD_BITS-1:0] est_macro_rdata;
  logic  [           7:0]                                est_wr_full_addr;
  logic                                                  est_read_r;
  bank_t                                                 est_read_bank_r;
  word_t [EST_MACROS-1:0]                                est_rdata_r;

  assign est_wr_full_addr = {i_est_wr_link[LINK_W-1:MACRO_SEL_W], i_est_wr_addr};

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_est_bank
    for (genvar m = 0; m < EST_MACROS; m++) begin : g_macro
      assign est_wsel[b][m] = i_est_wr_en && process_bank == bank_t'(b)
          && i_est_wr_link[MACRO_SEL_W-1:0] == MACRO_SEL_W'(m);
      assign est_ce[b][m] = est_wsel[b][m] || (i_est_rd_en && drain_bank == bank_t'(b));

      tce_ram_sp #(
          .DEPTH(EST_DEPTH),
          .WIDTH(WORD_BITS)
      ) u_estimate (
          .i_clk  (i_clk),
          .i_ce   (est_ce[b][m]),
          .i_we   (est_wsel[b][m]),
          .i_addr (est_wsel[b][m] ? est_wr_full_addr : i_est_rd_addr),
          .i_wdata(i_est_wr_data),
          .o_rdata(est_macro_rdata[b][m])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_read_r <= 1'b0;
    end else begin
      est_read_r <= i_est_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    est_read_bank_r <= drain_bank;
    if (est_read_r) begin
      for (int m = 0; m < EST_MACROS; m++) begin
        est_rdata_r[m] <= est_macro_rdata[est_read_bank_r][m];
      end
    end
  end

  assign o_est_rd_data = est_rdata_r;

  // Work slots, one agent per slot and cycle
  logic  [     SLOTS-1:0]                 slot_wsel;
  logic  [     SLOTS-1:0][SLOT_READS-1:0] slot_rsel;
  logic  [     SLOTS-1:0]                 slot_ce;
  logic  [     SLOTS-1:0][    WORD_W-1:0] slot_addr;
  logic  [     SLOTS-1:0][ WORD_BITS-1:0] slot_macro_rdata;
  logic  [SLOT_READS-1:0]                 read_en;
  logic  [SLOT_READS-1:0][    SLOT_W-1:0] read_slot;
  logic  [SLOT_READS-1:0][    WORD_W-1:0] read_addr;
  logic  [SLOT_READS-1:0]                 read_en_r;
  logic  [SLOT_READS-1:0][    SLOT_W-1:0] read_slot_r;
  word_t [SLOT_READS-1:0]                 read_data_r;

  assign read_en   = {i_slot_rd2_en, i_slot_rd1_en, i_slot_rd0_en};
  assign read_slot = {i_slot_rd2_slot, i_slot_rd1_slot, i_slot_rd0_slot};
  assign read_addr = {i_slot_rd2_addr, i_slot_rd1_addr, i_slot_rd0_addr};

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_wsel[s] = i_slot_wr_en && i_slot_wr_slot == SLOT_W'(s);
      slot_addr[s] = i_slot_wr_addr;
      for (int r = SLOT_READS - 1; r >= 0; r--) begin
        slot_rsel[s][r] = read_en[r] && read_slot[r] == SLOT_W'(s);
        if (slot_rsel[s][r] && !slot_wsel[s]) begin
          slot_addr[s] = read_addr[r];
        end
      end
      slot_ce[s] = slot_wsel[s] || |slot_rsel[s];
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    tce_ram_sp #(
        .DEPTH(SLOT_DEPTH),
        .WIDTH(WORD_BITS)
    ) u_slot (
        .i_clk  (i_clk),
        .i_ce   (slot_ce[s]),
        .i_we   (slot_wsel[s]),
        .i_addr (slot_addr[s]),
        .i_wdata(i_slot_wr_data),
        .o_rdata(slot_macro_rdata[s])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_en_r <= '0;
    end else begin
      read_en_r <= read_en;
    end
  end

  always_ff @(posedge i_clk) begin
    read_slot_r <= read_slot;
    for (int r = 0; r < SLOT_READS; r++) begin
      if (read_en_r[r]) begin
        read_data_r[r] <= slot_macro_rdata[read_slot_r[r]];
      end
    end
  end

  assign o_slot_rd0_data = read_data_r[0];
  assign o_slot_rd1_data = read_data_r[1];
  assign o_slot_rd2_data = read_data_r[2];

  // Excision state
  logic [EXC_W-1:0] exc_macro_rdata;
  logic [EXC_W-1:0] exc_rdata_r;
  logic             exc_read_r;

  tce_rf_2p #(
      .DEPTH(EXC_DEPTH),
      .WIDTH(EXC_W)
  ) u_excision (
      .i_clk  (i_clk),
      .i_we   (i_exc_wr_en),
      .i_waddr(i_exc_wr_addr),
      .i_wdata(i_exc_wr_data),
      .i_re   (i_exc_rd_en),
      .i_raddr(i_exc_rd_addr),
      .o_rdata(exc_macro_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exc_read_r <= 1'b0;
    end else begin
      exc_read_r <= i_exc_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (exc_read_r) begin
      exc_rdata_r <= exc_macro_rdata;
    end
  end

  assign o_exc_rd_data = exc_rdata_r;

  // Assertions
  a_raw_write_ingest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_raw_we |-> bank_state[i_raw_bank] == BANK_INGEST);

  a_raw_read_process :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_raw_re |-> bank_state[process_bank] == BANK_PROCESS);

  a_raw_one_agent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_raw_we && i_raw_re && i_raw_bank == process_bank));

  a_est_write_process :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_est_wr_en |-> bank_state[process_bank] == BANK_PROCESS);

  a_est_read_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_est_rd_en |-> bank_state[drain_bank] == BANK_DRAIN);

  a_est_one_agent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_est_wr_en && i_est_rd_en && process_bank == drain_bank));

  a_slot_read0_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_slot_rd0_en && i_slot_wr_en && i_slot_rd0_slot == i_slot_wr_slot));

  a_slot_read1_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_slot_rd1_en && i_slot_wr_en && i_slot_rd1_slot == i_slot_wr_slot));

  a_slot_read2_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_slot_rd2_en && i_slot_wr_en && i_slot_rd2_slot == i_slot_wr_slot));

  a_slot_read0_read1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_slot_rd0_en && i_slot_rd1_en && i_slot_rd0_slot == i_slot_rd1_slot));

  a_slot_read0_read2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_slot_rd0_en && i_slot_rd2_en && i_slot_rd0_slot == i_slot_rd2_slot));

  a_slot_read1_read2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_slot_rd1_en && i_slot_rd2_en && i_slot_rd1_slot == i_slot_rd2_slot));

  // A read of the word being written returns undefined data from the macro
  a_exc_read_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_exc_rd_en && i_exc_wr_en && i_exc_rd_addr == i_exc_wr_addr));

endmodule
