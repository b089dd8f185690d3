// Bank states, sequence numbers and arrival order
module tce_mem_banks
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Transitions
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

    // Status
    output bank_state_e [NUM_BANKS-1:0]       o_bank_state,
    output logic        [NUM_BANKS-1:0][15:0] o_bank_seq,
    output logic        [         15:0]       o_next_seq,
    output logic                              o_queued_valid,
    output bank_t                             o_queued_bank,
    output logic                              o_ready_valid,
    output bank_t                             o_ready_bank,
    output bank_t                             o_process_bank,
    output bank_t                             o_drain_bank
);

  localparam int SEQ_W = 16;
  localparam int OVERLAP_W = 5;

  // An INGEST bank drains its last raw words for a few cycles after its last
  // beat, and the next packet can claim the other bank meanwhile.
  localparam int OVERLAP_MAX = 16;

  bank_state_e [NUM_BANKS-1:0]            state_r;
  bank_state_e [NUM_BANKS-1:0]            state_nxt;
  logic        [NUM_BANKS-1:0][SEQ_W-1:0] seq_r;
  logic        [    SEQ_W-1:0]            next_seq_r;
  bank_t                                  process_bank_r;
  bank_t                                  drain_bank_r;

  logic        [NUM_BANKS-1:0]            is_queued;
  logic        [NUM_BANKS-1:0]            is_ready;
  logic        [NUM_BANKS-1:0]            is_ingest;
  logic        [NUM_BANKS-1:0]            is_process;
  logic        [NUM_BANKS-1:0]            is_drain;
  logic                                   queued_valid;
  bank_t                                  queued_bank;
  logic                                   ready_valid;
  bank_t                                  ready_bank;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      is_ingest[b]  = state_r[b] == BANK_INGEST;
      is_queued[b]  = state_r[b] == BANK_QUEUED;
      is_process[b] = state_r[b] == BANK_PROCESS;
      is_ready[b]   = state_r[b] == BANK_READY;
      is_drain[b]   = state_r[b] == BANK_DRAIN;
    end
  end

  // Oldest QUEUED and READY banks. With two banks the older of two is the one
  // not claimed last, so the bank of the last claim is all we keep.
  if (NUM_BANKS == 1) begin : g_one
    assign queued_valid = is_queued[0];
    assign queued_bank  = '0;
    assign ready_valid  = is_ready[0];
    assign ready_bank   = '0;
  end else begin : g_two
    bank_t newest_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        newest_r <= '0;
      end else if (i_claim) begin
        newest_r <= i_claim_bank;
      end
    end

    assign queued_valid = |is_queued;
    assign queued_bank  = &is_queued ? !newest_r : is_queued[1];
    assign ready_valid  = |is_ready;
    assign ready_bank   = &is_ready ? !newest_r : is_ready[1];
  end

  // Next state; a claim wins over an abort of the same bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      state_nxt[b] = state_r[b];
      case (state_r[b])
        BANK_FREE: begin
          if (i_claim && i_claim_bank == bank_t'(b)) begin
            state_nxt[b] = BANK_INGEST;
          end
        end
        BANK_INGEST: begin
          if (i_claim && i_claim_bank == bank_t'(b)) begin
            state_nxt[b] = BANK_INGEST;
          end else if (i_abort && i_abort_bank == bank_t'(b)) begin
            state_nxt[b] = BANK_FREE;
          end else if (i_queue && i_queue_bank == bank_t'(b)) begin
            state_nxt[b] = BANK_QUEUED;
          end
        end
        BANK_QUEUED: begin
          if (i_process_start && queued_bank == bank_t'(b)) begin
            state_nxt[b] = BANK_PROCESS;
          end
        end
        BANK_PROCESS: begin
          if (i_process_done) begin
            state_nxt[b] = BANK_READY;
          end
        end
        BANK_READY: begin
          if (i_drain_start && ready_bank == bank_t'(b)) begin
            state_nxt[b] = BANK_DRAIN;
          end
        end
        BANK_DRAIN: begin
          if (i_release) begin
            state_nxt[b] = BANK_FREE;
          end
        end
        default: state_nxt[b] = BANK_FREE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {NUM_BANKS{BANK_FREE}};
      seq_r <= '0;
      next_seq_r <= '0;
      process_bank_r <= '0;
      drain_bank_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (i_claim) begin
        seq_r[i_claim_bank] <= next_seq_r;
        next_seq_r <= next_seq_r + SEQ_W'(1);
      end
      if (i_process_start) begin
        process_bank_r <= queued_bank;
      end
      if (i_drain_start) begin
        drain_bank_r <= ready_bank;
      end
    end
  end

  assign o_bank_state   = state_r;
  assign o_bank_seq     = seq_r;
  assign o_next_seq     = next_seq_r;
  assign o_queued_valid = queued_valid;
  assign o_queued_bank  = queued_bank;
  assign o_ready_valid  = ready_valid;
  assign o_ready_bank   = ready_bank;
  assign o_process_bank = process_bank_r;
  assign o_drain_bank   = drain_bank_r;

  // Time with two banks in INGEST
  logic [OVERLAP_W-1:0] overlap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(&is_ingest) || NUM_BANKS == 1) begin
      overlap_r <= '0;
    end else if (overlap_r != '1) begin
      overlap_r <= overlap_r + OVERLAP_W'(1);
    end
  end

  // Assertions
  a_claim_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim |-> state_r[i_claim_bank] == BANK_FREE
      || (state_r[i_claim_bank] == BANK_INGEST && i_abort && i_abort_bank == i_claim_bank));

  a_abort_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort |-> state_r[i_abort_bank] == BANK_INGEST);

  a_queue_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_queue |-> state_r[i_queue_bank] == BANK_INGEST
      && !(i_abort && i_abort_bank == i_queue_bank)
      && !(i_claim && i_claim_bank == i_queue_bank));

  a_process_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_process_start |-> queued_valid && !(|is_process));

  a_process_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_process_done |-> |is_process);

  a_drain_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_start |-> ready_valid && !(|is_drain));

  a_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> |is_drain);

  a_one_process :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(is_process));

  a_one_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(is_drain));

  a_process_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |is_process |-> is_process[process_bank_r]);

  a_drain_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |is_drain |-> is_drain[drain_bank_r]);

  a_ingest_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overlap_r < OVERLAP_W'(OVERLAP_MAX));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_legal
    a_from_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b] == BANK_FREE |=> state_r[b] == BANK_FREE || state_r[b] == BANK_INGEST);

    a_from_ingest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b] == BANK_INGEST |=> state_r[b] == BANK_INGEST || state_r[b] == BANK_FREE
        || state_r[b] == BANK_QUEUED);

    a_from_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b] == BANK_QUEUED |=> state_r[b] == BANK_QUEUED || state_r[b] == BANK_PROCESS);

    a_from_process :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b] == BANK_PROCESS |=> state_r[b] == BANK_PROCESS || state_r[b] == BANK_READY);

    a_from_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b] == BANK_READY |=> state_r[b] == BANK_READY || state_r[b] == BANK_DRAIN);

    a_from_drain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b] == BANK_DRAIN |=> state_r[b] == BANK_DRAIN || state_r[b] == BANK_FREE);

    a_known_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[b] <= BANK_DRAIN);
  end

endmodule
