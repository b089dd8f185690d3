// Jammed-tone detector on the PROCESS bank
//
// The first scan reads every antenna's words in tone order and forms the
// censored mean of its known tones. The second goes group by group, every
// antenna of a group in consecutive cycles, and tests the middle group of a
// three-group window against the censored mean and the kept neighbours four to
// seven tones away. A tone raised on any antenna goes into the flag file, which
// clears the LS port's known flags once the scans are done.
module tce_ingest_detect
  import tce_pkg::*;
  import tce_ingest_detect_pkg::*;
#(
    parameter int SAMPLE_SUM_W   = 35,
    parameter int SAMPLE_COUNT_W = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // Control
    input  logic i_process_start,
    input  logic i_start,
    output logic o_done,

    // PROCESS bank
    input logic [        1:0]                     i_n_log,
    input logic [        1:0]                     i_nrx_m1,
    input logic [        1:0]                     i_nsym_m1,
    input logic [        7:0]                     i_gamma,
    input logic [NRX_MAX-1:0][  SAMPLE_SUM_W-1:0] i_sample_sum,
    input logic [NRX_MAX-1:0][SAMPLE_COUNT_W-1:0] i_sample_count,
    input logic [NRX_MAX-1:0][       COUNT_W-1:0] i_known_count,

    // Raw planes
    output logic                     o_raw_re,
    output logic      [         7:0] o_raw_raddr,
    input  raw_word_t [NSYM_MAX-1:0] i_raw_rdata,

    // Flags of the LS port, LS_LATENCY cycles after its request
    input  logic              i_ls_req,
    input  logic [WORD_W-1:0] i_ls_group,
    output logic [ LANES-1:0] o_ls_flagged,

    output detect_result_t o_result
);

  localparam int CENSOR_SHIFT = 2;
  localparam int STEP_W = WORD_W + 1;
  localparam int FLAG_COUNT_MAX = 255;

  localparam int CENSOR_PRODUCT_W = TONE_POWER_W + SAMPLE_COUNT_W;
  localparam int LIMIT_W = SAMPLE_SUM_W + 4;
  localparam int GAMMA_HALF_W = GAMMA_W / 2;
  localparam int LANE_W = $clog2(LANES);

  // Requests end SCAN_TAIL cycles before the done pulse, and the first one is
  // issued in the cycle after the start
  localparam int SCAN_TAIL = 14;
  localparam int SCAN_BOUND_MAX = NRX_MAX * (2 * (NMAX / LANES) + 2) + SCAN_TAIL;

  typedef enum logic [1:0] {
    SCAN_IDLE = 2'd0,
    SCAN_KEPT = 2'd1,
    SCAN_TEST = 2'd2
  } scan_state_e;

  // Request sequencer
  scan_state_e state_r;
  scan_state_e state_nxt;
  logic [ANT_W-1:0] ant_r;
  logic [ANT_W-1:0] ant_nxt;
  logic [WORD_W-1:0] group_r;
  logic [WORD_W-1:0] group_nxt;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] step_nxt;
  logic running_r;
  logic [WORD_W-1:0] group_top;
  logic [WORD_W-1:0] request_group;
  scan_tag_t request_tag;
  scan_tag_t [RAW_RD_LATENCY:1] read_tag_r;

  // Front end
  logic [NRX_MAX-1:0][LIMIT_W-1:0] limit_r;
  logic [NRX_MAX-1:0][SAMPLE_COUNT_W-1:0] sample_count_r;
  scan_tag_t square_tag_r;
  logic [LANES-1:0][NSYM_MAX-1:0][1:0][SQUARE_W-1:0] square_r;
  logic [LANES-1:0] square_known_r;
  logic [LANES-1:0] read_known;
  scan_tag_t pair_tag_r;
  logic [LANES-1:0][1:0][PAIR_POWER_W-1:0] pair_r;
  logic [LANES-1:0] pair_known_r;
  scan_tag_t tone_tag_r;
  tone_power_t [LANES-1:0] tone_power_r;
  logic [LANES-1:0] tone_known_r;
  scan_tag_t censor_tag_r;
  logic [LANES-1:0][CENSOR_PRODUCT_W-1:0] censor_product_r;
  tone_power_t [LANES-1:0] censor_power_r;
  logic [LANES-1:0] censor_known_r;
  scan_tag_t kept_tag_r;
  tone_power_t [LANES-1:0] kept_power_r;
  logic [LANES-1:0] kept_r;
  logic [LANES-1:0] kept_known_r;

  // Censored mean
  /* verilator lint_off UNUSEDSIGNAL */
  scan_tag_t quarter_tag_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][QUARTER_SUM_W-1:0] quarter_sum_r;
  logic [1:0][QUARTER_COUNT_W-1:0] quarter_count_r;
  logic [NRX_MAX-1:0][KEPT_SUM_W-1:0] kept_sum_r;
  logic [NRX_MAX-1:0][COUNT_W-1:0] kept_count_r;
  logic gamma_low_valid_r;
  logic [ANT_W-1:0] gamma_low_ant_r;
  logic gamma_high_valid_r;
  logic [ANT_W-1:0] gamma_high_ant_r;
  logic [GAMMA_KEPT_W-1:0] gamma_low_r;
  logic [GAMMA_KEPT_W-1:0] gamma_high_r;
  logic [NRX_MAX-1:0][GAMMA_KEPT_W-1:0] gamma_kept_r;
  logic [NRX_MAX-1:0] kept_live_r;

  // Tested words and rows
  /* verilator lint_off UNUSEDSIGNAL */
  scan_tag_t product_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0] product_known;
  logic [LANES-1:0] raised;
  logic [LANES-1:0] row_r;
  logic [LANES-1:0] row_nxt;
  logic [NRX_MAX-1:0][LANES-1:0] group_known_r;

  // Group results
  logic share_valid_r;
  logic share_last_r;
  logic [WORD_W-1:0] share_group_r;
  logic [LANES-1:0] share_row_r;
  logic [NRX_MAX-1:0][LANES-1:0] share_known_r;
  logic count_valid_r;
  logic count_last_r;
  logic [NRX_MAX-1:0][LANE_COUNT_W-1:0] count_flagged_r;
  logic [NRX_MAX-1:0] count_found_r;
  logic [NRX_MAX-1:0][TONE_W-1:0] count_tone_r;
  logic done_r;

  // Per-antenna result
  logic [NRX_MAX-1:0][COUNT_W-1:0] known_r;
  logic [NRX_MAX-1:0][TONE_W-1:0] last_r;
  logic [NRX_MAX-1:0][COUNT_W-1:0] flagged_r;

  // Flag file and LS mask
  logic [WORDS_MAX-1:0][LANES-1:0] flag_file_r;
  logic mask_r;
  logic flag_read_r;
  logic [WORD_W-1:0] flag_group_r;
  logic [LS_LATENCY:2][LANES-1:0] flag_pipe_r;

  // Request sequencer
  assign group_top = WORD_W'(words_of(i_n_log) - 1);
  assign request_group = state_r == SCAN_KEPT ? group_r : WORD_W'(step_r - STEP_W'(1)) & group_top;

  always_comb begin
    state_nxt = state_r;
    ant_nxt   = ant_r;
    group_nxt = group_r;
    step_nxt  = step_r;
    case (state_r)
      SCAN_IDLE: begin
        if (i_start) begin
          state_nxt = SCAN_KEPT;
          ant_nxt   = '0;
          group_nxt = '0;
          step_nxt  = '0;
        end
      end
      SCAN_KEPT: begin
        if (group_r == group_top) begin
          group_nxt = '0;
          if (ant_r == i_nrx_m1) begin
            state_nxt = SCAN_TEST;
            ant_nxt   = '0;
          end else begin
            ant_nxt = ant_r + ANT_W'(1);
          end
        end else begin
          group_nxt = group_r + WORD_W'(1);
        end
      end
      SCAN_TEST: begin
        if (ant_r == i_nrx_m1) begin
          ant_nxt  = '0;
          step_nxt = step_r + STEP_W'(1);
          if (step_r == STEP_W'(group_top) + STEP_W'(2)) begin
            state_nxt = SCAN_IDLE;
          end
        end else begin
          ant_nxt = ant_r + ANT_W'(1);
        end
      end
      default: state_nxt = SCAN_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SCAN_IDLE;
      ant_r   <= '0;
      group_r <= '0;
      step_r  <= '0;
    end else begin
      state_r <= state_nxt;
      ant_r   <= ant_nxt;
      group_r <= group_nxt;
      step_r  <= step_nxt;
    end
  end

  always_comb begin
    request_tag = '0;
    request_tag.valid = state_r != SCAN_IDLE;
    request_tag.second = state_r == SCAN_TEST;
    request_tag.ant = ant_r;
    request_tag.ant_last = group_r == group_top;
    request_tag.test = step_r >= STEP_W'(2);
    request_tag.test_group = WORD_W'(step_r - STEP_W'(2)) & group_top;
    request_tag.group_last = ant_r == i_nrx_m1;
    request_tag.scan_last = step_r == STEP_W'(group_top) + STEP_W'(2) && ant_r == i_nrx_m1;
  end

  assign o_raw_re = state_r != SCAN_IDLE;
  assign o_raw_raddr = {ant_r, request_group};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_tag_r <= '0;
      running_r  <= 1'b0;
    end else begin
      read_tag_r <= {read_tag_r[RAW_RD_LATENCY-1:1], request_tag};
      if (i_start) begin
        running_r <= 1'b1;
      end else if (done_r) begin
        running_r <= 1'b0;
      end
    end
  end

  // Nsamp and the censoring limit 4 Nsym Psum, taken once at the start
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      sample_count_r <= i_sample_count;
      for (int a = 0; a < NRX_MAX; a++) begin
        logic [LIMIT_W-1:0] limit_nxt;
        case (i_nsym_m1)
          2'd0: limit_nxt = LIMIT_W'(i_sample_sum[a]);
          2'd1: limit_nxt = LIMIT_W'(i_sample_sum[a]) << 1;
          2'd2: limit_nxt = LIMIT_W'(i_sample_sum[a]) + (LIMIT_W'(i_sample_sum[a]) << 1);
          default: limit_nxt = LIMIT_W'(i_sample_sum[a]) << 2;
        endcase
        limit_r[a] <= limit_nxt << CENSOR_SHIFT;
      end
    end
  end

  // Squares of the symbols in use, and the known bits
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      read_known[j] = 1'b1;
      for (int n = 0; n < NSYM_MAX; n++) begin
        if (n <= int'(i_nsym_m1) && i_raw_rdata[n][j].unknown) read_known[j] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      for (int n = 0; n < NSYM_MAX; n++) begin
        if (n <= int'(i_nsym_m1)) begin
          square_r[j][n][0] <= SQUARE_W'(i_raw_rdata[n][j].i * i_raw_rdata[n][j].i);
          square_r[j][n][1] <= SQUARE_W'(i_raw_rdata[n][j].q * i_raw_rdata[n][j].q);
        end else begin
          square_r[j][n] <= '0;
        end
      end
    end
    square_known_r <= read_known;
  end

  // Tone power, two symbols at a time
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      for (int h = 0; h < 2; h++) begin
        pair_r[j][h] <= (PAIR_POWER_W'(square_r[j][2*h][0]) + PAIR_POWER_W'(square_r[j][2*h][1]))
            + (PAIR_POWER_W'(square_r[j][2*h+1][0]) + PAIR_POWER_W'(square_r[j][2*h+1][1]));
      end
    end
    pair_known_r <= square_known_r;
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      tone_power_r[j] <= TONE_POWER_W'(pair_r[j][0]) + TONE_POWER_W'(pair_r[j][1]);
    end
    tone_known_r <= pair_known_r;
  end

  // Censoring, Ptone Nsamp <= 4 Nsym Psum
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      censor_product_r[j] <= CENSOR_PRODUCT_W'(tone_power_r[j])
          * CENSOR_PRODUCT_W'(sample_count_r[tone_tag_r.ant]);
    end
    censor_power_r <= tone_power_r;
    censor_known_r <= tone_known_r;
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      kept_r[j] <= censor_known_r[j] && LIMIT_W'(censor_product_r[j]) <= limit_r[censor_tag_r.ant];
    end
    kept_power_r <= censor_power_r;
    kept_known_r <= censor_known_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      square_tag_r <= '0;
      pair_tag_r   <= '0;
      tone_tag_r   <= '0;
      censor_tag_r <= '0;
      kept_tag_r   <= '0;
    end else begin
      square_tag_r <= read_tag_r[RAW_RD_LATENCY];
      pair_tag_r   <= square_tag_r;
      tone_tag_r   <= pair_tag_r;
      censor_tag_r <= tone_tag_r;
      kept_tag_r   <= censor_tag_r;
    end
  end

  // Kept sum and count of the first scan, four tones at a time
  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      logic [3:0][QUARTER_SUM_W-1:0] term;
      for (int e = 0; e < 4; e++) begin
        term[e] = kept_r[4*h+e] ? QUARTER_SUM_W'(kept_power_r[4*h+e]) : '0;
      end
      quarter_sum_r[h]   <= (term[0] + term[1]) + (term[2] + term[3]);
      quarter_count_r[h] <= QUARTER_COUNT_W'(count_ones(LANES'(kept_r[4*h+:4])));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quarter_tag_r <= '0;
    end else begin
      quarter_tag_r <= kept_tag_r.second ? '0 : kept_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      kept_sum_r   <= '0;
      kept_count_r <= '0;
    end else if (quarter_tag_r.valid) begin
      kept_sum_r[quarter_tag_r.ant] <= kept_sum_r[quarter_tag_r.ant]
          + (KEPT_SUM_W'(quarter_sum_r[0]) + KEPT_SUM_W'(quarter_sum_r[1]));
      kept_count_r[quarter_tag_r.ant] <= kept_count_r[quarter_tag_r.ant]
          + COUNT_W'(quarter_count_r[0]) + COUNT_W'(quarter_count_r[1]);
    end
  end

  // GAMMA Pkept in two halves of GAMMA, once per antenna
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gamma_low_valid_r  <= 1'b0;
      gamma_high_valid_r <= 1'b0;
    end else begin
      gamma_low_valid_r  <= quarter_tag_r.valid && quarter_tag_r.ant_last;
      gamma_high_valid_r <= gamma_low_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    gamma_low_ant_r <= quarter_tag_r.ant;
    gamma_high_ant_r <= gamma_low_ant_r;
    gamma_low_r <= GAMMA_KEPT_W'(kept_sum_r[gamma_low_ant_r]) * GAMMA_KEPT_W'(i_gamma[GAMMA_HALF_W-1:0]);
    gamma_high_r <= GAMMA_KEPT_W'(kept_sum_r[gamma_low_ant_r])
        * GAMMA_KEPT_W'(i_gamma[GAMMA_W-1:GAMMA_HALF_W]);
    if (gamma_high_valid_r) begin
      gamma_kept_r[gamma_high_ant_r] <= gamma_low_r + (gamma_high_r << GAMMA_HALF_W);
      kept_live_r[gamma_high_ant_r]  <= kept_sum_r[gamma_high_ant_r] != '0;
    end
  end

  // Windows and neighbour test of the second scan
  tce_ingest_detect_near u_near (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tag       (kept_tag_r),
      .i_power     (kept_power_r),
      .i_kept      (kept_r),
      .i_known     (kept_known_r),
      .i_gamma     (i_gamma),
      .i_kept_count(kept_count_r),
      .i_gamma_kept(gamma_kept_r),
      .i_kept_live (kept_live_r),
      .o_tag       (product_tag),
      .o_known     (product_known),
      .o_raised    (raised)
  );

  // Raised tones, shared over the antennas of the group
  assign row_nxt = (product_tag.ant == '0 ? '0 : row_r) | raised;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      group_known_r <= '0;
    end else if (product_tag.valid) begin
      row_r <= row_nxt;
      group_known_r[product_tag.ant] <= product_known;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_valid_r <= 1'b0;
      share_last_r  <= 1'b0;
    end else begin
      share_valid_r <= product_tag.valid && product_tag.group_last;
      share_last_r  <= product_tag.valid && product_tag.scan_last;
    end
  end

  always_ff @(posedge i_clk) begin
    share_group_r <= product_tag.test_group;
    share_row_r   <= row_nxt;
    for (int a = 0; a < NRX_MAX; a++) begin
      share_known_r[a] <= product_tag.ant == ANT_W'(a) ? product_known : group_known_r[a];
    end
  end

  // Flagged count and highest known tone left, per antenna
  always_ff @(posedge i_clk) begin
    if (share_valid_r) begin
      flag_file_r[share_group_r] <= share_row_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NRX_MAX; a++) begin
      logic [LANES-1:0] left;
      left = share_known_r[a] & ~share_row_r;
      count_flagged_r[a] <= count_ones(share_known_r[a] & share_row_r);
      count_found_r[a] <= left != '0;
      count_tone_r[a] <= {share_group_r, LANE_W'(0)};
      for (int j = 0; j < LANES; j++) begin
        if (left[j]) count_tone_r[a] <= {share_group_r, LANE_W'(j)};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= 1'b0;
      count_last_r  <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      count_valid_r <= share_valid_r;
      count_last_r  <= share_last_r;
      done_r        <= count_valid_r && count_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int a = 0; a < NRX_MAX; a++) begin
        known_r[a] <= a <= int'(i_nrx_m1) ? i_known_count[a] : '0;
      end
      last_r <= '0;
      flagged_r <= '0;
    end else if (count_valid_r) begin
      for (int a = 0; a < NRX_MAX; a++) begin
        known_r[a]   <= known_r[a] - COUNT_W'(count_flagged_r[a]);
        flagged_r[a] <= flagged_r[a] + COUNT_W'(count_flagged_r[a]);
        if (count_found_r[a]) last_r[a] <= count_tone_r[a];
      end
    end
  end

  assign o_done = done_r;

  always_comb begin
    o_result = '0;
    for (int a = 0; a < NRX_MAX; a++) begin
      o_result.known_count[a] = known_r[a];
      o_result.last_known[a] = last_r[a];
      o_result.flag_count[a] = flagged_r[a] > COUNT_W'(FLAG_COUNT_MAX) ?
          8'(FLAG_COUNT_MAX) : flagged_r[a][7:0];
    end
  end

  // LS mask, clear from the start of processing until the scans are done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= 1'b0;
    end else if (i_process_start) begin
      mask_r <= 1'b0;
    end else if (count_valid_r && count_last_r) begin
      mask_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_read_r <= 1'b0;
    end else begin
      flag_read_r <= i_ls_req && mask_r;
    end
  end

  always_ff @(posedge i_clk) begin
    flag_group_r   <= i_ls_group;
    flag_pipe_r[2] <= flag_read_r ? flag_file_r[flag_group_r] : '0;
    for (int s = 3; s <= LS_LATENCY; s++) begin
      flag_pipe_r[s] <= flag_pipe_r[s-1];
    end
  end

  assign o_ls_flagged = flag_pipe_r[LS_LATENCY];

  // Assertions
`ifndef SYNTHESIS
  function automatic int scan_bound(input logic [1:0] nrx_m1, input logic [1:0] n_log);
    return (int'(nrx_m1) + 1) * (2 * int'(words_of(n_log)) + 2) + SCAN_TAIL;
  endfunction

  int elapsed_r;
  logic [NRX_MAX-1:0][COUNT_W-1:0] start_known_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      elapsed_r <= 1;
      start_known_r <= i_known_count;
    end else if (running_r) begin
      elapsed_r <= elapsed_r + 1;
    end
  end

  int bound;
  int unsigned words;
  logic scanning;
  logic counts_match;

  assign bound = scan_bound(i_nrx_m1, i_n_log);
  assign words = words_of(i_n_log);
  assign scanning = running_r && !done_r || i_start;

  // K after the scans is the record's count less the flagged count
  always_comb begin
    counts_match = 1'b1;
    for (int a = 0; a < NRX_MAX; a++) begin
      if (a <= int'(i_nrx_m1) && known_r[a] != start_known_r[a] - flagged_r[a]) begin
        counts_match = 1'b0;
      end
      if (a > int'(i_nrx_m1) && (known_r[a] != '0 || flagged_r[a] != '0)) counts_match = 1'b0;
    end
  end

  initial begin
    assert (LS_LATENCY >= 2)
    else $error("tce_ingest_detect: the flag row is read one cycle after the LS request");
    assert (SCAN_BOUND_MAX == 534)
    else $error("tce_ingest_detect: scan bound changed");
  end

  a_no_ls_during_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ls_req && scanning));

  a_mask_clear_on_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_raw_re |-> !mask_r);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r);

  a_scan_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r |-> elapsed_r <= bound);

  a_done_on_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> running_r && elapsed_r == bound);

  a_known_after_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> counts_match);

  a_flag_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flag_read_r |-> 32'(flag_group_r) < words && mask_r);

  a_flag_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      share_valid_r |-> 32'(share_group_r) < words && !mask_r);
`endif

endmodule
