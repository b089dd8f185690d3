// Bank progress checks bound into tce_top
//
// Every claimed bank must reach FREE or READY, and every READY bank FREE,
// within a bound worked out from the packet's configuration. Cycles in which
// the environment holds the block up do not count: an INGEST bank counts a
// cycle only when a beat is accepted, when IDLE_LIMIT is not zero or after
// the packet's TLAST, and a READY or DRAIN bank counts only cycles in which
// the sink is ready.
module tce_tb_progress
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_s_axis_tvalid,
    input logic                         i_s_axis_tlast,
    input logic                         o_s_axis_tready,
    input logic                         i_m_axis_tready,
    input bank_state_e  [NUM_BANKS-1:0] i_bank_state,
    input logic                         i_claim,
    input bank_t                        i_claim_bank,
    input cfg_t         [NUM_BANKS-1:0] i_bank_cfg,
    input ingest_meta_t [NUM_BANKS-1:0] i_meta
);

  localparam int QUIET_MAX = LINKS + 16;
  localparam int DRAIN_SLACK = 64;
  localparam int INGEST_SLACK = 32;
  localparam int START_SLACK = 16;

  /* verilator lint_off UNUSEDSIGNAL */
  // Each bound reads a few fields of the records
  function automatic int unsigned words_of_cfg(input cfg_t cfg);
    return 8 << cfg.n_log;
  endfunction

  function automatic int unsigned links_of_cfg(input cfg_t cfg);
    return (int'(cfg.nrx_m1) + 1) * (int'(cfg.nss_m1) + 1);
  endfunction

  // The bound of the sequencer proof. Refill, the engine and tapdet answer
  // every request within RESPONSE_MAX cycles, the slowest being a job
  // acceptance or a block that waits for a feed gap and the engine latency.
  // A link gets 6 answers in its first iteration and 8 in each later one,
  // the antenna step one, and consecutive answers are less than a window
  // apart. The detector's scans, when GAMMA is set, come on top with the
  // bound that tce_ingest_detect asserts.
  function automatic int unsigned process_bound(input cfg_t cfg);
    int unsigned words;
    int unsigned response_max;
    int unsigned window;
    int unsigned answers;
    int unsigned scans;
    words = words_of_cfg(cfg);
    scans = cfg.gamma != '0 ? (int'(cfg.nrx_m1) + 1) * (2 * words + 2) + 14 : 0;
    response_max = 6 * words + 64;
    if (7 * words + 32 > response_max) begin
      response_max = 7 * words + 32;
    end
    if ((3 * words + 48) + (2 * words + 32) + 2 > response_max) begin
      response_max = (3 * words + 48) + (2 * words + 32) + 2;
    end
    window  = response_max + QUIET_MAX + 1;
    answers = links_of_cfg(cfg) * (8 * (int'(cfg.niter_m1) + 1) - 2) + 1;
    return (answers + 1) * window + scans;
  endfunction

  function automatic int unsigned ingest_bound(input cfg_t cfg);
    int unsigned beats;
    beats = (int'(cfg.nsym_m1) + 1) * words_of_cfg(cfg) * 4 + INGEST_SLACK;
    return cfg.idle_limit == '0 ? beats : beats * int'(cfg.idle_limit);
  endfunction

  function automatic int unsigned packet_beats(input cfg_t cfg, input ingest_meta_t meta);
    return HEADER_BEATS + int'(meta.used_count) * ((links_of_cfg(cfg) + 3) >> 2);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic beat;

  assign beat = i_s_axis_tvalid && o_s_axis_tready;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    localparam int OTHER = NUM_BANKS - 1 - b;

    logic        claimed;
    logic        ingest;
    logic        busy;
    logic        held;
    logic        other_held;
    logic        tlast_seen_r;
    int unsigned claim_age_r;
    int unsigned process_age_r;
    int unsigned drain_age_r;
    int unsigned drain_bound_r;
    int unsigned claim_bound;
    int unsigned own_process;
    int unsigned other_process;
    int unsigned own_beats;
    int unsigned other_beats;

    assign claimed = i_claim && i_claim_bank == bank_t'(b);
    assign ingest = i_bank_state[b] == BANK_INGEST;
    assign busy = ingest || i_bank_state[b] == BANK_QUEUED || i_bank_state[b] == BANK_PROCESS;
    assign held = i_bank_state[b] == BANK_READY || i_bank_state[b] == BANK_DRAIN;
    assign other_held = OTHER != b &&
        (i_bank_state[OTHER] == BANK_READY || i_bank_state[OTHER] == BANK_DRAIN);

    // The other bank may be processing or draining ahead of this one
    assign own_process = process_bound(i_bank_cfg[b]);
    assign other_process = OTHER != b ? process_bound(i_bank_cfg[OTHER]) : 0;
    assign own_beats = packet_beats(i_bank_cfg[b], i_meta[b]);
    assign other_beats = other_held ? packet_beats(i_bank_cfg[OTHER], i_meta[OTHER]) : 0;
    assign claim_bound = ingest_bound(i_bank_cfg[b]) + own_process + other_process + START_SLACK;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tlast_seen_r  <= 1'b0;
        claim_age_r   <= 0;
        process_age_r <= 0;
        drain_age_r   <= 0;
        drain_bound_r <= 0;
      end else begin
        // Claim to FREE or READY
        if (claimed) begin
          tlast_seen_r <= 1'b0;
          claim_age_r  <= 0;
        end else if (!busy) begin
          claim_age_r <= 0;
        end else begin
          if (ingest && beat && i_s_axis_tlast) tlast_seen_r <= 1'b1;
          if (!ingest || beat || tlast_seen_r || i_bank_cfg[b].idle_limit != '0) begin
            claim_age_r <= claim_age_r + 1;
          end
        end

        // PROCESS to READY
        process_age_r <= i_bank_state[b] == BANK_PROCESS ? process_age_r + 1 : 0;

        // READY to FREE, in cycles with the sink ready
        if (!held) begin
          drain_age_r   <= 0;
          drain_bound_r <= own_beats + other_beats + DRAIN_SLACK;
        end else if (i_m_axis_tready) begin
          drain_age_r <= drain_age_r + 1;
        end
      end
    end

    a_claim_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_age_r < claim_bound);
    a_process_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) process_age_r < own_process);
    a_drain_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held |-> drain_age_r < drain_bound_r);
  end

endmodule

bind tce_top tce_tb_progress #(
    .NUM_BANKS($bits(bank_state) / $bits(tce_pkg::bank_state_e))
) u_tb_progress (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_s_axis_tvalid(i_s_axis_tvalid),
    .i_s_axis_tlast (i_s_axis_tlast),
    .o_s_axis_tready(o_s_axis_tready),
    .i_m_axis_tready(i_m_axis_tready),
    .i_bank_state   (bank_state),
    .i_claim        (claim),
    .i_claim_bank   (claim_bank),
    .i_bank_cfg     (bank_cfg),
    .i_meta         (meta)
);
