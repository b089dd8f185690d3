// Formal harness for the bank state machine
module tce_mem_banks_formal
  import tce_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_claim,
    input bank_t i_claim_bank,
    input logic  i_abort,
    input bank_t i_abort_bank,
    input logic  i_queue,
    input bank_t i_queue_bank,
    input logic  i_process_start,
    input logic  i_process_done,
    input logic  i_drain_start,
    input logic  i_release
);

  localparam int NUM_BANKS = 2;
  localparam int AGE_W = 6;
  localparam int INGEST_MAX = 8;
  localparam int START_MAX = 4;
  localparam int PROCESS_MAX = 8;

  // Progress bound in cycles from a claim to FREE or READY. The worst case is
  // the bank's own ingest, then the other bank's start and processing, then its
  // own. The proof is unbounded (pdr), so the bound holds on every trace.
  localparam int DONE_MAX = INGEST_MAX + 2 * (START_MAX + PROCESS_MAX) + 2;

  bank_state_e [NUM_BANKS-1:0]       bank_state;
  logic        [NUM_BANKS-1:0][15:0] bank_seq;
  logic                              queued_valid;
  bank_t                             queued_bank;
  logic                              ready_valid;
  bank_t                             ready_bank;
  bank_t                             process_bank;
  bank_t                             drain_bank;
  logic        [NUM_BANKS-1:0]       is_ingest;
  logic        [NUM_BANKS-1:0]       is_queued;
  logic        [NUM_BANKS-1:0]       is_process;
  logic        [NUM_BANKS-1:0]       is_ready;
  logic        [NUM_BANKS-1:0]       is_drain;
  logic                              checking;
  logic                              ingest_legal;
  logic                              process_legal;
  logic                              drain_legal;
  logic        [    AGE_W-1:0]       start_wait;
  logic        [    AGE_W-1:0]       process_age;

  tce_formal_banks #(
      .NUM_BANKS(NUM_BANKS),
      .AGE_W    (AGE_W)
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
      .o_bank_seq     (bank_seq),
      .o_queued_valid (queued_valid),
      .o_queued_bank  (queued_bank),
      .o_ready_valid  (ready_valid),
      .o_ready_bank   (ready_bank),
      .o_process_bank (process_bank),
      .o_drain_bank   (drain_bank),
      .o_ingest       (is_ingest),
      .o_queued       (is_queued),
      .o_process      (is_process),
      .o_ready        (is_ready),
      .o_drain        (is_drain),
      .o_started      (),
      .o_checking     (checking),
      .o_ingest_legal (ingest_legal),
      .o_process_legal(process_legal),
      .o_drain_legal  (drain_legal),
      .o_start_wait   (start_wait),
      .o_process_age  (process_age)
  );

  // Every unit sends only legal pulses
  always_comb begin
    assume (ingest_legal && process_legal && drain_legal);
  end

  // Fair environment. Ingest ends a packet within INGEST_MAX cycles, and seq
  // starts a waiting bank within START_MAX cycles and finishes it within
  // PROCESS_MAX. The drain side stays free, since READY already counts as done.
  logic [NUM_BANKS-1:0][AGE_W-1:0] ingest_age_r;
  logic [NUM_BANKS-1:0][AGE_W-1:0] packet_age_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n || (i_claim && i_claim_bank == bank_t'(b)) || !is_ingest[b]) begin
        ingest_age_r[b] <= '0;
      end else begin
        ingest_age_r[b] <= ingest_age_r[b] + AGE_W'(1);
      end

      // Cycles since the claim of the packet in this bank, until FREE or READY
      if (!i_rst_n || (i_claim && i_claim_bank == bank_t'(b))) begin
        packet_age_r[b] <= '0;
      end else if (bank_state[b] == BANK_FREE || is_ready[b] || is_drain[b]) begin
        packet_age_r[b] <= '0;
      end else if (packet_age_r[b] != '1) begin
        packet_age_r[b] <= packet_age_r[b] + AGE_W'(1);
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        assume (ingest_age_r[b] < AGE_W'(INGEST_MAX));
      end
      assume (start_wait < AGE_W'(START_MAX));
      assume (process_age < AGE_W'(PROCESS_MAX));
    end
  end

  // Previous cycle, for the transition checks
  bank_state_e [NUM_BANKS-1:0] state_past_r;
  logic        [NUM_BANKS-1:0] claimed_r;
  logic        [NUM_BANKS-1:0] aborted_r;

  always_ff @(posedge i_clk) begin
    state_past_r <= bank_state;
    for (int b = 0; b < NUM_BANKS; b++) begin
      claimed_r[b] <= i_claim && i_claim_bank == bank_t'(b);
      aborted_r[b] <= i_abort && i_abort_bank == bank_t'(b);
    end
  end

  // Ownership and progress
  always_ff @(posedge i_clk) begin
    if (checking && i_rst_n) begin
      assert ((is_process & (is_process - 1'b1)) == '0);
      assert ((is_drain & (is_drain - 1'b1)) == '0);
      assert (is_process == '0 || is_process[process_bank]);
      assert (is_drain == '0 || is_drain[drain_bank]);
      assert (!queued_valid || is_queued[queued_bank]);
      assert (!ready_valid || is_ready[ready_bank]);
      for (int b = 0; b < NUM_BANKS; b++) begin
        assert (bank_state[b] <= BANK_DRAIN);
        assert (packet_age_r[b] < AGE_W'(DONE_MAX));

        // A claim wins over an abort of the same bank
        assert (!claimed_r[b] || is_ingest[b]);
        assert (!aborted_r[b] || claimed_r[b] || bank_state[b] == BANK_FREE);

        // Legal transitions
        case (state_past_r[b])
          BANK_FREE: assert (bank_state[b] == BANK_FREE || is_ingest[b]);
          BANK_INGEST: assert (is_ingest[b] || bank_state[b] == BANK_FREE || is_queued[b]);
          BANK_QUEUED: assert (is_queued[b] || is_process[b]);
          BANK_PROCESS: assert (is_process[b] || is_ready[b]);
          BANK_READY: assert (is_ready[b] || is_drain[b]);
          default: assert (is_drain[b] || bank_state[b] == BANK_FREE);
        endcase
      end
    end
  end

endmodule
