// Bank state machine for the formal harnesses, with the pulses its own proof
// allows. Each harness assumes the flags of the pulses it drives from free
// inputs and asserts those its unit drives. The design is reset in the first
// cycle, from an arbitrary state, and reset may come back at any later cycle.
module tce_formal_banks
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2,
    parameter int AGE_W     = 8
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_claim,
    input  bank_t                             i_claim_bank,
    input  logic                              i_abort,
    input  bank_t                             i_abort_bank,
    input  logic                              i_queue,
    input  bank_t                             i_queue_bank,
    input  logic                              i_process_start,
    input  logic                              i_process_done,
    input  logic                              i_drain_start,
    input  logic                              i_release,
    output bank_state_e [NUM_BANKS-1:0]       o_bank_state,
    output logic        [NUM_BANKS-1:0][15:0] o_bank_seq,
    output logic                              o_queued_valid,
    output bank_t                             o_queued_bank,
    output logic                              o_ready_valid,
    output bank_t                             o_ready_bank,
    output bank_t                             o_process_bank,
    output bank_t                             o_drain_bank,
    output logic        [NUM_BANKS-1:0]       o_ingest,
    output logic        [NUM_BANKS-1:0]       o_queued,
    output logic        [NUM_BANKS-1:0]       o_process,
    output logic        [NUM_BANKS-1:0]       o_ready,
    output logic        [NUM_BANKS-1:0]       o_drain,
    output logic                              o_started,
    output logic                              o_checking,
    output logic                              o_ingest_legal,
    output logic                              o_process_legal,
    output logic                              o_drain_legal,
    output logic        [    AGE_W-1:0]       o_start_wait,
    output logic        [    AGE_W-1:0]       o_process_age
);

  tce_mem_banks u_banks (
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
      .o_bank_state   (o_bank_state),
      .o_bank_seq     (o_bank_seq),
      .o_next_seq     (),
      .o_queued_valid (o_queued_valid),
      .o_queued_bank  (o_queued_bank),
      .o_ready_valid  (o_ready_valid),
      .o_ready_bank   (o_ready_bank),
      .o_process_bank (o_process_bank),
      .o_drain_bank   (o_drain_bank)
  );

  // Reset in the first cycle
  logic checking_r = 1'b0;

  tce_formal_start u_start (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_started(o_started)
  );

  always_ff @(posedge i_clk) checking_r <= o_started && i_rst_n;

  assign o_checking = checking_r;

  // State summaries
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_ingest[b]  = o_bank_state[b] == BANK_INGEST;
      o_queued[b]  = o_bank_state[b] == BANK_QUEUED;
      o_process[b] = o_bank_state[b] == BANK_PROCESS;
      o_ready[b]   = o_bank_state[b] == BANK_READY;
      o_drain[b]   = o_bank_state[b] == BANK_DRAIN;
    end
  end

  // Sequencer stage ages: cycles that the oldest QUEUED bank has waited with
  // none processing, and cycles of the PROCESS bank
  logic [AGE_W-1:0] start_wait_r;
  logic [AGE_W-1:0] process_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_queued_valid || o_process != '0 || i_process_start) begin
      start_wait_r <= '0;
    end else begin
      start_wait_r <= start_wait_r + AGE_W'(1);
    end

    if (!i_rst_n || o_process == '0 || i_process_done) begin
      process_age_r <= '0;
    end else begin
      process_age_r <= process_age_r + AGE_W'(1);
    end
  end

  assign o_start_wait = start_wait_r;
  assign o_process_age = process_age_r;

  // Legal pulses: ingest, sequencer and output
  assign o_ingest_legal = !i_rst_n || ((!i_claim || o_bank_state[i_claim_bank] == BANK_FREE
      || (o_ingest[i_claim_bank] && i_abort && i_abort_bank == i_claim_bank))
      && (!i_abort || o_ingest[i_abort_bank])
      && (!i_queue || (o_ingest[i_queue_bank] && !(i_abort && i_abort_bank == i_queue_bank)
                       && !(i_claim && i_claim_bank == i_queue_bank))));

  assign o_process_legal = !i_rst_n || ((!i_process_start || (o_queued_valid && o_process == '0))
      && (!i_process_done || o_process != '0));

  assign o_drain_legal = !i_rst_n || ((!i_drain_start || (o_ready_valid && o_drain == '0))
      && (!i_release || o_drain != '0));

endmodule
