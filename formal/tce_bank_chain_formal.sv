// Formal harness for the bank state machine with the stage figures that the
// unit proofs give. A packet's end (its last beat, a failed check or the idle
// limit, as the ingest proof sees it) is a free event, after which ingest
// closes the bank within CLOSE_MAX cycles. The sequencer starts the oldest
// QUEUED bank within START_MAX cycles once none is processing, and finishes
// it within PROCESS_MAX cycles (N = 64, 2x2, two iterations, detector scans
// included). We prove that a bank is READY or FREE within DONE_MAX cycles of
// its packet's end, with a hand-written bound on the cycles each state still
// has to go. The bank state machine's own assertions cannot be read with it,
// so this module only forms the conditions, and the check module assumes and
// asserts them.
module tce_bank_chain_formal
  import tce_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_claim,
    input  bank_t i_claim_bank,
    input  logic  i_abort,
    input  bank_t i_abort_bank,
    input  logic  i_queue,
    input  bank_t i_queue_bank,
    input  logic  i_process_start,
    input  logic  i_process_done,
    input  logic  i_drain_start,
    input  logic  i_release,
    input  logic  i_end,
    input  bank_t i_end_bank,
    output logic  o_inputs_ok,
    output logic  o_lemmas_ok,
    output logic  o_progress_ok
);

  localparam int NUM_BANKS = 2;
  localparam int AGE_W = 16;
  localparam int CLOSE_MAX = 7;
  localparam int START_MAX = 4;
  localparam int PROCESS_MAX = 9040;
  localparam int DONE_MAX = CLOSE_MAX + 2 * (START_MAX + PROCESS_MAX);

  typedef logic [AGE_W-1:0] age_t;

  bank_state_e [NUM_BANKS-1:0] bank_state;
  logic                        queued_valid;
  bank_t                       queued_bank;
  logic        [NUM_BANKS-1:0] is_ingest;
  logic        [NUM_BANKS-1:0] is_queued;
  logic        [NUM_BANKS-1:0] is_process;
  logic        [NUM_BANKS-1:0] is_ready;
  logic        [NUM_BANKS-1:0] is_drain;
  logic                        started;
  logic                        checking;
  logic                        ingest_legal;
  logic                        process_legal;
  logic                        drain_legal;
  age_t                        start_wait;
  age_t                        process_age;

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
      .o_bank_seq     (),
      .o_queued_valid (queued_valid),
      .o_queued_bank  (queued_bank),
      .o_ready_valid  (),
      .o_ready_bank   (),
      .o_process_bank (),
      .o_drain_bank   (),
      .o_ingest       (is_ingest),
      .o_queued       (is_queued),
      .o_process      (is_process),
      .o_ready        (is_ready),
      .o_drain        (is_drain),
      .o_started      (started),
      .o_checking     (checking),
      .o_ingest_legal (ingest_legal),
      .o_process_legal(process_legal),
      .o_drain_legal  (drain_legal),
      .o_start_wait   (start_wait),
      .o_process_age  (process_age)
  );

  // Packet ends, at most one per claim, and a queue only after its end
  logic [NUM_BANKS-1:0] ended_r;
  logic [NUM_BANKS-1:0] end_now;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      end_now[b] = i_end && i_end_bank == bank_t'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n || (i_claim && i_claim_bank == bank_t'(b))) begin
        ended_r[b] <= 1'b0;
      end else if (end_now[b]) begin
        ended_r[b] <= 1'b1;
      end
    end
  end

  // Bank of the last claim, once there has been one since reset
  bank_t newest_r;
  logic  claimed_r;

  always_ff @(posedge i_clk) begin
    if (i_claim) begin
      newest_r <= i_claim_bank;
    end
    if (!i_rst_n) begin
      claimed_r <= 1'b0;
    end else if (i_claim) begin
      claimed_r <= 1'b1;
    end
  end

  // Stage ages
  age_t [NUM_BANKS-1:0] close_age_r;
  age_t [NUM_BANKS-1:0] done_age_r;
  logic [NUM_BANKS-1:0] counting;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      counting[b] = ended_r[b] && (is_ingest[b] || is_queued[b] || is_process[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n || !counting[b]) begin
        close_age_r[b] <= '0;
        done_age_r[b]  <= '0;
      end else begin
        close_age_r[b] <= is_ingest[b] ? close_age_r[b] + age_t'(1) : '0;
        done_age_r[b]  <= done_age_r[b] + age_t'(1);
      end
    end
  end

  // Cycles a counting bank may still take to READY: the rest of its own
  // stage, the other bank's turn when that one goes first, and its own start
  // and processing
  function automatic int remaining(input int b);
    int other;
    int wait_other;
    other = 1 - b;
    wait_other = 0;
    if (is_process[other]) begin
      wait_other = PROCESS_MAX - int'(process_age);
    end else if (is_queued[other] && queued_bank == bank_t'(other)) begin
      wait_other = START_MAX - int'(start_wait) + PROCESS_MAX;
    end
    if (is_process[b]) begin
      return PROCESS_MAX - 1 - int'(process_age);
    end else if (is_queued[b]) begin
      return wait_other == 0 ? START_MAX + PROCESS_MAX - 1 - int'(start_wait) :
          wait_other + START_MAX + PROCESS_MAX - 1;
    end
    return CLOSE_MAX - int'(close_age_r[b]) + 2 * (START_MAX + PROCESS_MAX) - 1;
  endfunction

  // Inputs: legal pulses, packet ends at most one per claim, a queue only
  // after its end, the stage figures, and queues in claim order. Ingest
  // never queues the bank of the last claim while the other bank is still
  // INGEST, because the older packet closes within CLOSE_MAX cycles of its
  // end and the newer one lasts longer than that.
  always_comb begin
    o_inputs_ok = (started || !i_rst_n) && ingest_legal && process_legal && drain_legal;
    if (i_rst_n) begin
      if (i_end && !(is_ingest[i_end_bank] && !ended_r[i_end_bank]
                     && !(i_claim && i_claim_bank == i_end_bank))) begin
        o_inputs_ok = 1'b0;
      end
      if (i_queue && !(ended_r[i_queue_bank] || end_now[i_queue_bank])) o_inputs_ok = 1'b0;
      if (i_queue && i_queue_bank == newest_r && is_ingest[!i_queue_bank]) o_inputs_ok = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (counting[b] && is_ingest[b] && close_age_r[b] >= age_t'(CLOSE_MAX)) o_inputs_ok = 1'b0;
      end
      if (start_wait >= age_t'(START_MAX) || process_age >= age_t'(PROCESS_MAX)) begin
        o_inputs_ok = 1'b0;
      end
    end
  end

  // Lemmas: the ages of the stages and the order of the banks
  always_comb begin
    o_lemmas_ok = (is_process & (is_process - 1'b1)) == '0
        && (is_process != '0 || process_age == '0)
        && (start_wait == '0 || (queued_valid && is_process == '0))
        && (!claimed_r || newest_r == u_banks.u_banks.g_two.newest_r)
        && (claimed_r || bank_state == '0);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if ((counting[b] && is_ingest[b] && close_age_r[b] != done_age_r[b])
          || (is_queued[b] && !ended_r[b]) || ((is_process[b] || is_queued[b]) && !counting[b])
          || (is_ingest[!b] && bank_state[b] != BANK_FREE && !is_ingest[b] && newest_r != !b))
      begin
        o_lemmas_ok = 1'b0;
      end
    end
    if (!started || !i_rst_n) o_lemmas_ok = 1'b1;
  end

  // Progress
  always_comb begin
    o_progress_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (checking && i_rst_n && counting[b] && int'(done_age_r[b]) + remaining(
              b
          ) >= DONE_MAX) begin
        o_progress_ok = 1'b0;
      end
    end
  end

endmodule
