// Bank state machine for the formal harnesses, with the pulses its own proof
// allows. Each harness assumes the flags of the pulses it drives from free
// inputs and asserts those its unit drives. The design is reset in the first
// cycle, from an arbitrary state, and reset may come back at any later cycle.
module tce_formal_banks
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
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
    output logic                              o_drain_legal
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
  logic started_r = 1'b0;
  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    checking_r <= started_r && i_rst_n;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  assign o_started  = started_r;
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
