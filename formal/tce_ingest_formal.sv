// Formal harness for tce_ingest against the bank state machine. We keep our
// own view of the input packet from the specification's checks, and prove that
// the packet's bank is queued or aborted within CLOSE_MAX cycles of the moment
// that view says the packet is over: its last beat, the beat that fails a
// check, or IDLE_LIMIT idle cycles. The pulses to the bank state machine are the ones
// its own proof assumes, and only a packet that passed every check is queued.
module tce_ingest_formal
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_s_axis_tvalid,
    input logic [S_TDATA_W-1:0] i_s_axis_tdata,
    input logic [S_TUSER_W-1:0] i_s_axis_tuser,
    input logic                 i_s_axis_tlast,
    input cfg_t                 i_active_cfg,
    input logic                 i_process_start,
    input logic                 i_process_done,
    input logic                 i_drain_start,
    input logic                 i_release
);

  // Cycles after the end of a packet in our view within which its bank is
  // queued or aborted. The end is the cycle after the handshake of the beat
  // that ends it, or the cycle in which the idle count reaches IDLE_LIMIT. A
  // complete packet is queued seven cycles later, while its last raw word is
  // written, and an abort takes at most one cycle.
  localparam int CLOSE_MAX = 7;
  localparam int CLOSE_W = 4;
  localparam int IDLE_W = 16;

  // Banks
  bank_state_e [NUM_BANKS-1:0]       bank_state;
  logic        [NUM_BANKS-1:0][15:0] bank_seq;
  logic                              queued_valid;
  bank_t                             queued_bank;
  logic                              ready_valid;
  bank_t                             ready_bank;
  bank_t                             process_bank;
  bank_t                             drain_bank;
  cfg_t        [NUM_BANKS-1:0]       bank_cfg_r;
  logic        [NUM_BANKS-1:0]       is_ingest;
  logic                              checking;
  logic                              ingest_legal;
  logic                              process_legal;
  logic                              drain_legal;

  // Ingest outputs
  logic                              s_axis_tready;
  logic                              claim;
  bank_t                             claim_bank;
  logic                              abort;
  bank_t                             abort_bank;
  logic                              queue;
  bank_t                             queue_bank;
  logic                              raw_we;
  bank_t                             raw_bank;

  // Read ahead of the harness with the same NUM_BANKS
  tce_ingest u_ingest (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s_axis_tvalid(i_s_axis_tvalid),
      .i_s_axis_tdata (i_s_axis_tdata),
      .i_s_axis_tuser (i_s_axis_tuser),
      .i_s_axis_tlast (i_s_axis_tlast),
      .o_s_axis_tready(s_axis_tready),
      .i_active_cfg   (i_active_cfg),
      .i_bank_cfg     (bank_cfg_r),
      .i_bank_tone_map('0),
      .i_bank_training('0),
      .i_bank_state   (bank_state),
      .o_claim        (claim),
      .o_claim_bank   (claim_bank),
      .o_abort        (abort),
      .o_abort_bank   (abort_bank),
      .o_queue        (queue),
      .o_queue_bank   (queue_bank),
      .o_raw_we       (raw_we),
      .o_raw_bank     (raw_bank),
      .o_raw_plane    (),
      .o_raw_addr     (),
      .o_raw_wdata    (),
      .i_process_bank (process_bank),
      .o_raw_re       (),
      .o_raw_raddr    (),
      .i_raw_rdata    ('0),
      .i_ls_req       (1'b0),
      .i_ls_ant       ('0),
      .i_ls_stream    ('0),
      .i_ls_group     ('0),
      .o_ls_valid     (),
      .o_ls_value     (),
      .o_ls_known     (),
      .o_meta         (),
      .i_process_start(i_process_start),
      .i_detect_start (1'b0),
      .o_detect_done  (),
      .o_detect       (),
      .o_cause_valid  (),
      .o_cause        (),
      .o_stray        ()
  );

  tce_formal_banks #(
      .NUM_BANKS(NUM_BANKS)
  ) u_banks (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_claim        (claim),
      .i_claim_bank   (claim_bank),
      .i_abort        (abort),
      .i_abort_bank   (abort_bank),
      .i_queue        (queue),
      .i_queue_bank   (queue_bank),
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
      .o_queued       (),
      .o_process      (),
      .o_ready        (),
      .o_drain        (),
      .o_started      (),
      .o_checking     (checking),
      .o_ingest_legal (ingest_legal),
      .o_process_legal(process_legal),
      .o_drain_legal  (drain_legal),
      .o_start_wait   (),
      .o_process_age  ()
  );

  // Bank configuration, committed at the claim as the register block does
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (claim && (NUM_BANKS == 1 || claim_bank == bank_t'(b))) begin
        bank_cfg_r[b] <= i_active_cfg;
      end
    end
  end

  // Sequencer and output, as the bank proof allows them
  always_comb begin
    assume (process_legal && drain_legal);
  end

  // Beat as ingest sees it, one cycle after the handshake
  logic              beat_valid_r;
  logic              beat_sop_r;
  logic              beat_last_r;
  logic [TONE_W-1:0] beat_tone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_s_axis_tvalid && s_axis_tready;
    end
    beat_sop_r  <= i_s_axis_tuser[0];
    beat_tone_r <= i_s_axis_tuser[TONE_W:1];
    beat_last_r <= i_s_axis_tlast;
  end

  // Our view of the packet. It is live from its claim until the input has
  // ended it, and complete when it ended on a correct last beat with TLAST.
  logic               live_r;
  logic               live_nxt;
  bank_t              live_bank_r;
  bank_t              live_bank_nxt;
  logic  [       1:0] symbol_r;
  logic  [       1:0] symbol_nxt;
  logic  [TONE_W-1:0] tone_r;
  logic  [TONE_W-1:0] tone_nxt;
  logic  [IDLE_W-1:0] idle_r;
  logic  [IDLE_W-1:0] idle_nxt;
  logic               complete;
  cfg_t               live_cfg;
  logic  [TONE_W-1:0] live_tone_last;
  logic               live_final;

  assign live_cfg = bank_cfg_r[live_bank_r];
  assign live_tone_last = TONE_W'((32'd64 << live_cfg.n_log) - 32'd2);
  assign live_final = symbol_r == live_cfg.nsym_m1 && tone_r == live_tone_last;

  always_comb begin
    live_nxt = live_r;
    live_bank_nxt = live_bank_r;
    symbol_nxt = symbol_r;
    tone_nxt = tone_r;
    idle_nxt = idle_r;
    complete = 1'b0;

    if (beat_valid_r && beat_sop_r) begin
      live_nxt = claim && beat_tone_r == '0 && !beat_last_r;
      live_bank_nxt = claim_bank;
      symbol_nxt = '0;
      tone_nxt = TONE_W'(2);
      idle_nxt = '0;
    end else if (beat_valid_r && live_r) begin
      idle_nxt = '0;
      if (beat_tone_r != tone_r || beat_last_r || live_final) begin
        live_nxt = 1'b0;
        complete = beat_tone_r == tone_r && beat_last_r && live_final;
      end else if (tone_r == live_tone_last) begin
        symbol_nxt = symbol_r + 2'd1;
        tone_nxt   = '0;
      end else begin
        tone_nxt = tone_r + TONE_W'(2);
      end
    end else if (live_r) begin
      idle_nxt = idle_r + IDLE_W'(1);
      if (live_cfg.idle_limit != '0 && idle_nxt == live_cfg.idle_limit) begin
        live_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      live_bank_r <= '0;
      symbol_r <= '0;
      tone_r <= '0;
      idle_r <= '0;
    end else begin
      live_r <= live_nxt;
      live_bank_r <= live_bank_nxt;
      symbol_r <= symbol_nxt;
      tone_r <= tone_nxt;
      idle_r <= idle_nxt;
    end
  end

  // Per bank: open from the claim until queued or aborted, closing once our
  // view has ended the packet, and how long it has been closing
  logic [NUM_BANKS-1:0]              open_r;
  logic [NUM_BANKS-1:0]              open_nxt;
  logic [NUM_BANKS-1:0]              complete_r;
  logic [NUM_BANKS-1:0]              closing;
  logic [NUM_BANKS-1:0][CLOSE_W-1:0] close_age_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      open_nxt[b] = open_r[b];
      if ((abort && abort_bank == bank_t'(b)) || (queue && queue_bank == bank_t'(b))) begin
        open_nxt[b] = 1'b0;
      end
      if (claim && claim_bank == bank_t'(b)) begin
        open_nxt[b] = 1'b1;
      end
      closing[b] = open_r[b] && !(live_r && live_bank_r == bank_t'(b));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n) begin
        open_r[b] <= 1'b0;
        complete_r[b] <= 1'b0;
        close_age_r[b] <= '0;
      end else begin
        open_r[b] <= open_nxt[b];
        if (claim && claim_bank == bank_t'(b)) begin
          complete_r[b] <= 1'b0;
        end else if (complete && live_bank_r == bank_t'(b)) begin
          complete_r[b] <= 1'b1;
        end
        if (claim && claim_bank == bank_t'(b) || !closing[b]) begin
          close_age_r[b] <= '0;
        end else begin
          close_age_r[b] <= close_age_r[b] + CLOSE_W'(1);
        end
      end
    end
  end

  // Bank of the last claim
  bank_t newest_r;

  always_ff @(posedge i_clk) begin
    if (claim) begin
      newest_r <= claim_bank;
    end
  end

  // Guarantees
  always_ff @(posedge i_clk) begin
    if (checking && i_rst_n) begin
      // Pulses the bank proof assumes, and queues in claim order
      assert (ingest_legal);
      if (NUM_BANKS == 2) begin
        assert (!queue || queue_bank != newest_r || !is_ingest[!queue_bank]);
      end
      assert (!raw_we || is_ingest[raw_bank]);

      // A claim answers a start of packet
      assert (!claim || (beat_valid_r && beat_sop_r));
      assert (!live_r || open_r[live_bank_r]);

      // Two banks are INGEST only while one of them is closing, which bounds
      // the overlap that tce_mem_banks asserts on
      if (NUM_BANKS > 1) begin
        assert (!(&is_ingest) || closing != '0);
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        // INGEST exactly while a packet is open
        assert (open_r[b] == is_ingest[b]);

        // Progress
        assert (!closing[b] || close_age_r[b] < CLOSE_W'(CLOSE_MAX));

        // Only a complete packet is queued, and a complete one is never aborted
        if (queue && queue_bank == bank_t'(b)) begin
          assert (complete_r[b]);
        end
        if (abort && abort_bank == bank_t'(b) && !(claim && claim_bank == bank_t'(b))) begin
          assert (!complete_r[b]);
        end
      end
    end
  end

endmodule
