// Tap statistics and tap-count decision on the inverse transform output.
// An inverse block leaves the engine from tap CP upward and wraps, so the
// noise region, and with it Emax, is complete before taps 0 to CP - 1 arrive.
// We therefore scan the three-tap energy as the taps stream past, keep the
// last hit, and decide a few cycles after the last word. The link noise, the
// signal level and the antenna noise variances are formed in the submodules.
module tce_tapdet
  import tce_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration of the PROCESS bank
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the size, window and noise fields of the shared structs are needed here
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Engine output, inverse blocks only are used
    input logic                    i_valid,
    input logic                    i_first,
    input logic                    i_last,
    input word_t                   i_data,
    input logic       [WORD_W-1:0] i_word,
    /* verilator lint_off UNUSEDSIGNAL */
    input xform_tag_t              i_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input exp_t                    i_exp,

    // Decision, a few cycles after the last tap
    output logic      o_decision_valid,
    output decision_t o_decision,

    // Noise and signal level of the link, within 18 cycles of the divider starting
    output logic   o_noise_valid,
    output noise_t o_noise,

    // Antenna noise variances at the end of a packet
    input  logic                 i_antenna_start,
    input  float_t [  LINKS-1:0] i_link_sigma2,
    input  logic   [  LINKS-1:0] i_link_no_tones,
    output logic                 o_antenna_valid,
    output float_t [NRX_MAX-1:0] o_antenna_noise
);

  localparam int TONES_W = 10;
  localparam int TAP_IDX_W = WORD_W + 3;
  localparam int PAIR_W = POWER_W + 1;
  localparam int QUAD_W = POWER_W + 2;
  localparam int E3_W = POWER_W + 2;
  localparam int STAGES = 6;

  // Tests beyond the prefix
  localparam int HEAD_SUM_W = 39;
  localparam int INNER_SUM_W = 40;
  localparam int PRODUCT_W = 49;
  localparam int TAIL_W = NOISE_SUM_W + 2;

  // Noise and excess tests against the two floor regions, S1 (late) and
  // S2 (middle). Both sides of every floor test stay below 2^50.
  localparam int FLOORS = 2;
  localparam int LATE = 0;
  localparam int MIDDLE = 1;
  localparam int TAP_COUNT_W = 9;
  localparam int REGION_WORD_W = QUAD_W + 1;
  localparam int FLOOR_SUM_W = 39;
  localparam int EDGE_SUM_W = 38;
  localparam int FLOOR_PRODUCT_W = 47;
  localparam int EXCESS_BASE_W = 43;
  localparam int BOUND_W = 50;
  localparam int QUARTER_IN_W = BOUND_W - 7;

  typedef struct packed {
    logic [LINK_W-1:0]  link;
    logic [COUNT_W-1:0] known;
    exp_t               exponent;
  } block_info_t;

  typedef logic [POWER_W-1:0] power_t;

  function automatic power_t square(input mant_t value);
    logic signed [POWER_W-1:0] wide;
    wide = POWER_W'(value);
    return power_t'(wide * wide);
  endfunction

  // Packet constants
  logic [    TONES_W-1:0] tones_r;
  logic [  TAP_IDX_W-1:0] cp_r;
  logic [     WORD_W-1:0] cp_words_r;
  logic [     WORD_W-1:0] head_end_r;
  logic [    TONES_W-1:0] noise_end_r;
  logic [    TONES_W-1:0] inner_end_r;
  logic [    TONES_W-1:0] omega_count_r;
  logic [    TONES_W-1:0] peak_weight_r;
  logic [    TONES_W-1:0] head_weight_r;
  logic [    TONES_W-1:0] cp_triple_r;
  logic [            3:0] log_tones_r;
  logic [TAP_COUNT_W-1:0] inside_count_r;
  logic [TAP_COUNT_W-1:0] inner_count_r;

  always_ff @(posedge i_clk) begin
    tones_r <= TONES_W'(64) << i_cfg.n_log;
    log_tones_r <= 4'd6 + 4'(i_cfg.n_log);
    if (i_cfg.cp_eighth) begin
      cp_r <= TAP_IDX_W'(8) << i_cfg.n_log;
      cp_words_r <= WORD_W'(1) << i_cfg.n_log;
      head_end_r <= WORD_W'(2) << i_cfg.n_log;
    end else begin
      cp_r <= TAP_IDX_W'(16) << i_cfg.n_log;
      cp_words_r <= WORD_W'(2) << i_cfg.n_log;
      head_end_r <= WORD_W'(4) << i_cfg.n_log;
    end
    noise_end_r <= tones_r - TONES_W'(i_cfg.precursor);
    omega_count_r <= noise_end_r - TONES_W'(cp_r);

    // Inner region ends N/16 taps before the noise region
    inner_end_r <= tones_r - TONES_W'(i_cfg.precursor) - (tones_r >> 4);
    peak_weight_r <= inner_end_r - TONES_W'(cp_r) - 1'b1;
    head_weight_r <= inner_end_r + TONES_W'(cp_r);
    cp_triple_r <= TONES_W'(cp_r) + TONES_W'({cp_r, 1'b0});

    // Tap counts of the floor products, CP + P and |Omega'|
    inside_count_r <= TAP_COUNT_W'(cp_r) + TAP_COUNT_W'(i_cfg.precursor);
    inner_count_r <= TAP_COUNT_W'(inner_end_r - TONES_W'(cp_r));
  end

  // Shift by log2(N/4)
  function automatic logic [BOUND_W-1:0] quarter(input logic [QUARTER_IN_W-1:0] value);
    case (log_tones_r)
      4'd6: return BOUND_W'(value) << 4;
      4'd7: return BOUND_W'(value) << 5;
      4'd8: return BOUND_W'(value) << 6;
      default: return BOUND_W'(value) << 7;
    endcase
  endfunction

  // Shift by log2(N/8)
  function automatic logic [BOUND_W-1:0] eighth(input logic [FLOOR_SUM_W-1:0] value);
    case (log_tones_r)
      4'd6: return BOUND_W'(value) << 3;
      4'd7: return BOUND_W'(value) << 4;
      4'd8: return BOUND_W'(value) << 5;
      default: return BOUND_W'(value) << 6;
    endcase
  endfunction

  // Input register, tag and exponent come with the first word
  logic                     in_valid_r;
  logic                     in_first_r;
  logic                     in_last_r;
  logic                     block_inverse_r;
  word_t                    in_data_r;
  logic        [WORD_W-1:0] in_word_r;
  block_info_t              info_hold_r;
  block_info_t              info_in;
  logic                     take;

  assign take = i_valid && (i_first ? i_tag.inverse : block_inverse_r);
  assign info_in = i_first ?
      '{link: i_tag.link, known: i_tag.known_count, exponent: i_exp}
      : info_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_first_r <= 1'b0;
      in_last_r <= 1'b0;
      block_inverse_r <= 1'b0;
    end else begin
      in_valid_r <= take;
      in_first_r <= take && i_first;
      in_last_r  <= take && i_last;
      if (i_valid && i_first) block_inverse_r <= i_tag.inverse;
      if (i_valid && i_last) block_inverse_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      in_data_r   <= i_data;
      in_word_r   <= i_word;
      info_hold_r <= info_in;
    end
  end

  // Word flags and block info down the pipeline
  logic        [STAGES:1]             valid_r;
  logic        [STAGES:1]             first_r;
  logic        [STAGES:1]             last_r;
  block_info_t [STAGES:1]             info_r;
  logic        [STAGES:1][WORD_W-1:0] word_r;
  logic        [     4:1]             head_r;
  logic                               head_word;

  assign head_word = in_word_r >= cp_words_r && in_word_r < head_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      first_r <= '0;
      last_r  <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], in_valid_r};
      first_r <= {first_r[STAGES-1:1], in_first_r && in_valid_r};
      last_r  <= {last_r[STAGES-1:1], in_last_r && in_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    info_r <= {info_r[STAGES-1:1], info_hold_r};
    word_r <= {word_r[STAGES-1:1], in_word_r};
    head_r <= {head_r[3:1], head_word};
  end

  // Floor and edge regions of each quad of four taps. Every boundary is a
  // multiple of N/16 taps, so a quad lies wholly inside or outside each region.
  logic [       3:0]                  sixteenth;
  logic [FLOORS-1:0][       1:0]      floor_quad;
  logic [       1:0]                  edge_quad;
  logic                               edge_last;
  logic [       3:1][FLOORS-1:0][1:0] floor_r;
  logic [       3:1][       1:0]      edge_r;
  logic [       3:1]                  edge_last_r;

  always_comb begin
    floor_quad = '0;
    edge_quad  = '0;
    edge_last  = 1'b0;
    for (int k = 0; k < 2; k++) begin
      sixteenth = 4'({in_word_r, 1'(k)} >> i_cfg.n_log);
      floor_quad[MIDDLE][k] = sixteenth >= 4'd7 && sixteenth <= 4'd10;
      floor_quad[LATE][k] = sixteenth >= 4'd11 && sixteenth <= 4'd14;
      edge_quad[k] = sixteenth == 4'd0 || sixteenth == 4'd15;
      if (sixteenth == 4'd15) edge_last = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    floor_r <= {floor_r[2:1], floor_quad};
    edge_r <= {edge_r[2:1], edge_quad};
    edge_last_r <= {edge_last_r[2:1], edge_last};
  end

  // Squares and tap regions
  logic   [LANES-1:0] omega_lane;
  logic   [LANES-1:0] inner_lane;
  logic   [LANES-1:0] scan_lane;
  power_t [LANES-1:0] square_i_1;
  power_t [LANES-1:0] square_q_1;
  logic   [LANES-1:0] omega_1;
  logic   [LANES-1:0] inner_1;
  logic   [LANES-1:0] scan_1;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      omega_lane[j] = {in_word_r, 3'(j)} >= cp_r && TONES_W'({in_word_r, 3'(j)}) < noise_end_r;
      inner_lane[j] = {in_word_r, 3'(j)} >= cp_r && TONES_W'({in_word_r, 3'(j)}) < inner_end_r;
      // E3(i) needs i >= 3, and lane j of word w carries i = 8w + j + 1
      scan_lane[j]  = in_word_r < cp_words_r && (in_word_r != '0 || j >= 2);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      square_i_1[j] <= square(in_data_r[j].i);
      square_q_1[j] <= square(in_data_r[j].q);
    end
    omega_1 <= omega_lane;
    inner_1 <= inner_lane;
    scan_1  <= scan_lane;
  end

  // Tap power
  power_t [LANES-1:0] power_2;
  logic   [LANES-1:0] omega_2;
  logic   [LANES-1:0] inner_2;
  logic   [LANES-1:0] scan_2;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      power_2[j] <= square_i_1[j] + square_q_1[j];
    end
    omega_2 <= omega_1;
    inner_2 <= inner_1;
    scan_2  <= scan_1;
  end

  // Pairs
  power_t [        1:0]             power_prev_r;
  power_t [  LANES+1:0]             power_ext;
  power_t [  LANES-1:0]             power_omega;
  power_t [  LANES-1:0]             power_inner;
  power_t [LANES/2-1:0]             max_3;
  power_t [LANES/2-1:0]             xmax_3;
  logic   [LANES/2-1:0][PAIR_W-1:0] noise_3;
  logic   [LANES/2-1:0][PAIR_W-1:0] inner_3;
  logic   [LANES/2-1:0][PAIR_W-1:0] total_3;
  logic   [  LANES-1:0][PAIR_W-1:0] run2_3;
  power_t [  LANES-1:0]             power_3;
  logic   [  LANES-1:0]             scan_3;

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) power_prev_r <= power_2[LANES-1:LANES-2];
  end

  always_comb begin
    power_ext = {power_2, power_prev_r};
    for (int j = 0; j < LANES; j++) begin
      power_omega[j] = omega_2[j] ? power_2[j] : '0;
      power_inner[j] = inner_2[j] ? power_2[j] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES / 2; k++) begin
      max_3[k]   <= power_omega[2*k] > power_omega[2*k+1] ? power_omega[2*k] : power_omega[2*k+1];
      noise_3[k] <= PAIR_W'(power_omega[2*k]) + PAIR_W'(power_omega[2*k+1]);
      xmax_3[k]  <= power_inner[2*k] > power_inner[2*k+1] ? power_inner[2*k] : power_inner[2*k+1];
      inner_3[k] <= PAIR_W'(power_inner[2*k]) + PAIR_W'(power_inner[2*k+1]);
      total_3[k] <= PAIR_W'(power_2[2*k]) + PAIR_W'(power_2[2*k+1]);
    end
    for (int j = 0; j < LANES; j++) begin
      run2_3[j] <= PAIR_W'(power_ext[j]) + PAIR_W'(power_ext[j+1]);
    end
    power_3 <= power_2;
    scan_3  <= scan_2;
  end

  // Quads, floor and edge words and three-tap energies
  logic   [              1:0][       QUAD_W-1:0] quad_3;
  logic   [       FLOORS-1:0][REGION_WORD_W-1:0] floor_word_3;
  logic   [REGION_WORD_W-1:0]                    edge_word_3;
  power_t [              1:0]                    max_4;
  power_t [              1:0]                    xmax_4;
  logic   [              1:0][       QUAD_W-1:0] noise_4;
  logic   [              1:0][       QUAD_W-1:0] inner_4;
  logic   [              1:0][       QUAD_W-1:0] total_4;
  logic   [       FLOORS-1:0][REGION_WORD_W-1:0] floor_word_4;
  logic   [REGION_WORD_W-1:0]                    edge_word_4;
  logic                                          edge_last_4;
  logic   [        LANES-1:0][         E3_W-1:0] energy3_4;
  logic   [        LANES-1:0]                    scan_4;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      quad_3[k] = QUAD_W'(total_3[2*k]) + QUAD_W'(total_3[2*k+1]);
    end
    for (int r = 0; r < FLOORS; r++) begin
      floor_word_3[r] = (floor_r[3][r][0] ? REGION_WORD_W'(quad_3[0]) : '0) +
          (floor_r[3][r][1] ? REGION_WORD_W'(quad_3[1]) : '0);
    end
    edge_word_3 = (edge_r[3][0] ? REGION_WORD_W'(quad_3[0]) : '0) +
        (edge_r[3][1] ? REGION_WORD_W'(quad_3[1]) : '0);
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      max_4[k]   <= max_3[2*k] > max_3[2*k+1] ? max_3[2*k] : max_3[2*k+1];
      noise_4[k] <= QUAD_W'(noise_3[2*k]) + QUAD_W'(noise_3[2*k+1]);
      xmax_4[k]  <= xmax_3[2*k] > xmax_3[2*k+1] ? xmax_3[2*k] : xmax_3[2*k+1];
      inner_4[k] <= QUAD_W'(inner_3[2*k]) + QUAD_W'(inner_3[2*k+1]);
      total_4[k] <= quad_3[k];
    end
    floor_word_4 <= floor_word_3;
    edge_word_4  <= edge_word_3;
    edge_last_4  <= edge_last_r[3];
    for (int j = 0; j < LANES; j++) begin
      energy3_4[j] <= E3_W'(run2_3[j]) + E3_W'(power_3[j]);
    end
    scan_4 <= scan_3;
  end

  // Block accumulators, each taking the last tree level of its word
  power_t                                    max_word;
  power_t                                    xmax_word;
  power_t                                    emax_r;
  power_t                                    xmax_r;
  logic   [NOISE_SUM_W-1:0]                  snoise_r;
  logic   [NOISE_SUM_W-1:0]                  stotal_r;
  logic   [ HEAD_SUM_W-1:0]                  shead_r;
  logic   [INNER_SUM_W-1:0]                  sinner_r;
  logic   [     FLOORS-1:0][FLOOR_SUM_W-1:0] floor_sum_r;
  logic   [ EDGE_SUM_W-1:0]                  edge_sum_r;
  logic   [ EDGE_SUM_W-1:0]                  edge_step;
  logic   [      LANES-1:0][       E3_W-1:0] energy3_5;
  logic   [      LANES-1:0]                  scan_5;

  assign max_word  = max_4[0] > max_4[1] ? max_4[0] : max_4[1];
  assign xmax_word = xmax_4[0] > xmax_4[1] ? xmax_4[0] : xmax_4[1];

  // Sfirst - Slast, with the words of the last N/16 taps taken off
  assign edge_step = edge_last_4 ? -EDGE_SUM_W'(edge_word_4) : EDGE_SUM_W'(edge_word_4);

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      if (first_r[4]) begin
        emax_r   <= max_word;
        xmax_r   <= xmax_word;
        snoise_r <= NOISE_SUM_W'(noise_4[0]) + NOISE_SUM_W'(noise_4[1]);
        stotal_r <= NOISE_SUM_W'(total_4[0]) + NOISE_SUM_W'(total_4[1]);
        sinner_r <= INNER_SUM_W'(inner_4[0]) + INNER_SUM_W'(inner_4[1]);
        shead_r  <= head_r[4] ? HEAD_SUM_W'(noise_4[0]) + HEAD_SUM_W'(noise_4[1]) : '0;
        for (int r = 0; r < FLOORS; r++) floor_sum_r[r] <= FLOOR_SUM_W'(floor_word_4[r]);
        edge_sum_r <= edge_step;
      end else begin
        if (max_word > emax_r) emax_r <= max_word;
        if (xmax_word > xmax_r) xmax_r <= xmax_word;
        snoise_r <= snoise_r + NOISE_SUM_W'(noise_4[0]) + NOISE_SUM_W'(noise_4[1]);
        stotal_r <= stotal_r + NOISE_SUM_W'(total_4[0]) + NOISE_SUM_W'(total_4[1]);
        sinner_r <= sinner_r + INNER_SUM_W'(inner_4[0]) + INNER_SUM_W'(inner_4[1]);
        if (head_r[4]) shead_r <= shead_r + HEAD_SUM_W'(noise_4[0]) + HEAD_SUM_W'(noise_4[1]);
        for (int r = 0; r < FLOORS; r++) begin
          floor_sum_r[r] <= floor_sum_r[r] + FLOOR_SUM_W'(floor_word_4[r]);
        end
        edge_sum_r <= edge_sum_r + edge_step;
      end
    end
    energy3_5 <= energy3_4;
    scan_5 <= scan_4;
  end

  // Threshold and block figures. A scan word always trails the last noise
  // word by at least one word, so thresh_r holds the final 3 Emax by the
  // time the first scan word reaches the compare.
  logic [       E3_W-1:0] thresh_r;
  logic [      LANES-1:0] hit_lanes_6;
  logic [  PRODUCT_W-1:0] head_product_6;
  logic [  PRODUCT_W-1:0] head_limit_6;
  logic [  PRODUCT_W-1:0] peak_product_6;
  logic [  PRODUCT_W-1:0] peak_limit_6;
  logic                   tail_excess_6;
  logic                   noise_alone_6;
  logic                   excess_6;
  logic [NOISE_SUM_W-1:0] snoise_6;
  logic [NOISE_SUM_W-1:0] sin_6;

  always_ff @(posedge i_clk) begin
    thresh_r <= E3_W'(emax_r) + E3_W'({emax_r, 1'b0});
  end

  // Sinner - Xmax, 3 Snoise - Sinner, 3 Snoise - 2 Sinner, 3 Sinner,
  // 4 Sinner + Snoise, the floor and its products trail the accumulators by
  // one cycle. The last word of a block holds taps below CP only and adds
  // nothing to Snoise, Sinner, Xmax, S1 or S2, so all of them are final when
  // these registers take them.
  logic [    INNER_SUM_W-1:0] rest_r;
  logic [         TAIL_W-1:0] tail_bound_r;
  logic [         TAIL_W-1:0] tail_base_r;
  logic [    INNER_SUM_W+1:0] inner_triple_r;
  logic [  EXCESS_BASE_W-1:0] excess_base_r;
  logic                       late_floor;
  logic [    FLOOR_SUM_W-1:0] sfar;
  logic [    FLOOR_SUM_W-1:0] sfar_r;
  logic [FLOOR_PRODUCT_W-1:0] far_inside_r;
  logic [FLOOR_PRODUCT_W-1:0] far_inner_r;

  // The floor is S1 when S1 <= 4 S2
  assign late_floor = {2'b00, floor_sum_r[LATE]} <= {floor_sum_r[MIDDLE], 2'b00};
  assign sfar = late_floor ? floor_sum_r[LATE] : floor_sum_r[MIDDLE];

  always_ff @(posedge i_clk) begin
    rest_r <= sinner_r - INNER_SUM_W'(xmax_r);
    tail_bound_r <= TAIL_W'({snoise_r, 1'b0}) + TAIL_W'(snoise_r) - TAIL_W'(sinner_r);
    tail_base_r <= TAIL_W'({snoise_r, 1'b0}) + TAIL_W'(snoise_r) - TAIL_W'({sinner_r, 1'b0});
    inner_triple_r <= (INNER_SUM_W + 2)'({sinner_r, 1'b0}) + (INNER_SUM_W + 2)'(sinner_r);
    excess_base_r <= EXCESS_BASE_W'({sinner_r, 2'b00}) + EXCESS_BASE_W'(snoise_r);
    sfar_r <= sfar;
    far_inside_r <= FLOOR_PRODUCT_W'(sfar * inside_count_r);
    far_inner_r <= FLOOR_PRODUCT_W'(sfar * inner_count_r);
  end

  // Tests against the floor, with every term moved to the side where it is
  // positive so that the compares are unsigned
  logic        [    BOUND_W-1:0] total_quarter;
  logic        [    BOUND_W-1:0] noise_quarter;
  logic        [    BOUND_W-1:0] inner_half;
  logic        [    BOUND_W-1:0] inner_triple_quarter;
  logic        [    BOUND_W-1:0] excess_quarter;
  logic        [    BOUND_W-1:0] tail_quarter;
  logic        [    BOUND_W-1:0] far_eighth;
  logic signed [FLOOR_SUM_W+1:0] edge_difference;
  logic                          flat;
  logic                          inside_near;
  logic                          inner_near;
  logic                          sides_even;
  logic                          noise_alone;
  logic                          excess_inner;
  logic                          excess_tail;
  logic                          excess;

  assign total_quarter = quarter(QUARTER_IN_W'(stotal_r));
  assign noise_quarter = quarter(QUARTER_IN_W'(snoise_r));
  assign inner_half = quarter(QUARTER_IN_W'({sinner_r, 1'b0}));
  assign inner_triple_quarter = quarter(QUARTER_IN_W'(inner_triple_r));
  assign excess_quarter = quarter(QUARTER_IN_W'(excess_base_r));
  assign tail_quarter = quarter(QUARTER_IN_W'(tail_base_r));
  assign far_eighth = eighth(sfar_r);
  assign edge_difference = (FLOOR_SUM_W + 2)'($signed(edge_sum_r));

  // 2 Sinner N/4 <= 5 |Omega'| Sfar
  assign flat = inner_half <= BOUND_W'({far_inner_r, 2'b00}) + BOUND_W'(far_inner_r);

  // Sin N/4 <= 8 (CP + P) Sfar
  assign inside_near = total_quarter <= noise_quarter + BOUND_W'({far_inside_r, 3'b000});

  // Sfar |Omega'| <= 3 Sinner N/4
  assign inner_near = BOUND_W'(far_inner_r) <= inner_triple_quarter;

  // Sfirst <= Slast + 2 Sfar
  assign sides_even = edge_difference <= $signed({1'b0, sfar_r, 1'b0});

  assign noise_alone = flat && inside_near && inner_near && sides_even;

  // 4 (Sinner N/4 - |Omega'| Sfar) > Sin N/4 - (CP + P) Sfar
  assign excess_inner = !flat && excess_quarter + BOUND_W'(far_inside_r) >
      total_quarter + BOUND_W'({far_inner_r, 2'b00});

  // 2 ((Snoise - Sinner) N/4 - N/16 Sfar) > Sin N/4 - (CP + P) Sfar
  assign excess_tail = tail_quarter + BOUND_W'(far_inside_r) > total_quarter + far_eighth;

  assign excess = excess_inner || excess_tail;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      hit_lanes_6[j] <= scan_5[j] && energy3_5[j] > thresh_r;
    end
    if (valid_r[5] && last_r[5]) begin
      // Tests beyond the prefix
      head_product_6 <= shead_r * head_weight_r;
      head_limit_6 <= sinner_r * cp_triple_r;
      peak_product_6 <= xmax_r * peak_weight_r;
      peak_limit_6 <= rest_r * i_cfg.long_ratio;

      // Snoise - Sinner > 2 Sin, written as 3 Snoise - Sinner > 2 Stotal
      tail_excess_6 <= tail_bound_r > TAIL_W'({stotal_r, 1'b0});

      noise_alone_6 <= noise_alone;
      excess_6 <= excess;
      snoise_6 <= snoise_r;
      sin_6    <= stotal_r - snoise_r;
    end
  end

  // Last hit of the block
  logic                 hit_found_r;
  logic [TAP_IDX_W-1:0] hit_r;
  logic                 hit_found_nxt;
  logic [TAP_IDX_W-1:0] hit_nxt;

  always_comb begin
    hit_found_nxt = first_r[6] ? 1'b0 : hit_found_r;
    hit_nxt = hit_r;
    for (int j = 0; j < LANES; j++) begin
      if (hit_lanes_6[j]) begin
        hit_found_nxt = 1'b1;
        hit_nxt = {word_r[6], 3'(j)} + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_found_r <= 1'b0;
      hit_r <= '0;
    end else if (valid_r[6]) begin
      hit_found_r <= hit_found_nxt;
      hit_r <= hit_nxt;
    end
  end

  // Decision rules in order
  decision_t decision;
  logic      echo;
  logic      head;

  assign echo = i_cfg.long_ratio != '0 && peak_product_6 > peak_limit_6;
  assign head = i_cfg.long_ratio != '0 && head_product_6 > head_limit_6;

  always_comb begin
    decision.link  = info_r[6].link;
    decision.flags = '0;
    if (tail_excess_6) begin
      decision.taps = TAP_W'(cp_r);
      decision.flags.excess = 1'b1;
    end else if (echo) begin
      decision.taps = TAP_W'(cp_r);
      decision.flags.long_channel = 1'b1;
    end else if (noise_alone_6) begin
      decision.taps = i_cfg.lmin;
      decision.flags.noise_only = 1'b1;
    end else if (head) begin
      decision.taps = TAP_W'(cp_r);
      decision.flags.long_channel = 1'b1;
    end else if (excess_6) begin
      decision.taps = TAP_W'(cp_r);
      decision.flags.excess = 1'b1;
    end else if (!hit_found_nxt) begin
      decision.taps = i_cfg.lmin;
      decision.flags.noise_only = 1'b1;
    end else if (hit_nxt == cp_r) begin
      decision.taps = TAP_W'(cp_r);
      decision.flags.long_channel = 1'b1;
    end else if (hit_nxt < TAP_IDX_W'(i_cfg.lmin)) begin
      decision.taps = i_cfg.lmin;
    end else begin
      decision.taps = TAP_W'(hit_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_decision_valid <= 1'b0;
    end else begin
      o_decision_valid <= valid_r[6] && last_r[6];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[6] && last_r[6]) o_decision <= decision;
  end

  // Link noise
  tce_tapdet_noise u_noise (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_log_tones  (log_tones_r),
      .i_omega_count(omega_count_r),
      .i_req_valid  (valid_r[6] && last_r[6]),
      .i_req_link   (info_r[6].link),
      .i_req_snoise (snoise_6),
      .i_req_sin    (sin_6),
      .i_req_known  (info_r[6].known),
      .i_req_exp    (info_r[6].exponent),
      .o_noise_valid(o_noise_valid),
      .o_noise      (o_noise)
  );

  // Antenna noise
  tce_tapdet_antenna u_antenna (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_nrx_m1       (i_cfg.nrx_m1),
      .i_nss_m1       (i_cfg.nss_m1),
      .i_nsym_m1      (i_cfg.nsym_m1),
      .i_out_scale    (i_cfg.out_scale),
      .i_start        (i_antenna_start),
      .i_link_sigma2  (i_link_sigma2),
      .i_link_no_tones(i_link_no_tones),
      .o_valid        (o_antenna_valid),
      .o_noise        (o_antenna_noise)
  );

  // Assertions
`ifndef SYNTHESIS
  logic [TAP_W-1:0] decided_taps;

  assign decided_taps = o_decision.taps;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decision_valid |-> decided_taps >= i_cfg.lmin && TAP_IDX_W'(decided_taps) <= cp_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decision_valid |-> !o_decision.flags.no_tones && $countones(
      o_decision.flags
  ) <= 1);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decision_valid && (o_decision.flags.long_channel || o_decision.flags.excess) |->
      TAP_IDX_W'(decided_taps) == cp_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decision_valid && o_decision.flags.noise_only |-> decided_taps == i_cfg.lmin);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_first && i_tag.inverse |-> i_tag.known_count != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[6] && hit_found_nxt |-> hit_nxt >= TAP_IDX_W'(3) && hit_nxt <= cp_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_first |-> !block_inverse_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] && last_r[5] |-> stotal_r >= snoise_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] && last_r[5] |-> NOISE_SUM_W'(sinner_r) <= snoise_r && xmax_r <= emax_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] && last_r[5] |-> INNER_SUM_W'(shead_r) <= sinner_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] && last_r[5] |-> INNER_SUM_W'(xmax_r) <= sinner_r &&
      rest_r == sinner_r - INNER_SUM_W'(xmax_r) &&
      tail_bound_r == TAIL_W'({snoise_r, 1'b0}) + TAIL_W'(snoise_r) - TAIL_W'(sinner_r));

  // Region sums, floor products and floor tests against plain sums over
  // tap indices
  power_t [LANES-1:0] power_4;
  longint             first_word;
  longint             last_word;
  longint             floor_word      [FLOORS];
  longint             first_check;
  longint             last_check;
  longint             floor_word_check[FLOORS];
  logic               floors_match;

  always_ff @(posedge i_clk) begin
    power_4 <= power_3;
  end

  always_comb begin
    longint tones;
    longint tap;
    tones = longint'(tones_r);
    first_word = 0;
    last_word = 0;
    floor_word = '{0, 0};
    // Sixteen times the tap index, against multiples of N
    for (int j = 0; j < LANES; j++) begin
      tap = longint'({word_r[4], 3'(j)}) << 4;
      if (tap < tones) first_word += longint'(power_4[j]);
      if (tap >= 15 * tones) last_word += longint'(power_4[j]);
      if (tap >= 7 * tones && tap < 11 * tones) floor_word[MIDDLE] += longint'(power_4[j]);
      if (tap >= 11 * tones && tap < 15 * tones) floor_word[LATE] += longint'(power_4[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      first_check <= (first_r[4] ? 0 : first_check) + first_word;
      last_check  <= (first_r[4] ? 0 : last_check) + last_word;
      for (int r = 0; r < FLOORS; r++) begin
        floor_word_check[r] <= (first_r[4] ? 0 : floor_word_check[r]) + floor_word[r];
      end
    end
  end

  always_comb begin
    longint quarter_count;
    longint inside_taps;
    longint inner_taps;
    longint sinner;
    longint sin;
    longint late;
    longint middle;
    longint snoise;
    longint floor_check;
    logic   flat_check;
    logic   excess_check;
    quarter_count = longint'(tones_r) >> 2;
    inside_taps = longint'(inside_count_r);
    inner_taps = longint'(inner_count_r);
    sinner = longint'(sinner_r);
    snoise = longint'(snoise_r);
    sin = longint'(stotal_r) - snoise;
    late = floor_word_check[LATE];
    middle = floor_word_check[MIDDLE];
    floor_check = late <= 4 * middle ? late : middle;
    flat_check = 2 * sinner * quarter_count <= 5 * inner_taps * floor_check;
    floors_match = longint'(floor_sum_r[LATE]) == late &&
        longint'(floor_sum_r[MIDDLE]) == middle &&
        longint'($signed(edge_sum_r)) == first_check - last_check;
    if (longint'(excess_base_r) != 4 * sinner + snoise ||
        longint'(tail_base_r) != 3 * snoise - 2 * sinner ||
        longint'(inner_triple_r) != 3 * sinner ||
        longint'(sfar_r) != floor_check || longint'(far_inside_r) != inside_taps * floor_check ||
        longint'(far_inner_r) != inner_taps * floor_check || flat != flat_check) begin
      floors_match = 1'b0;
    end
    if (noise_alone != (flat_check && sin * quarter_count <= 8 * inside_taps * floor_check &&
                        floor_check * inner_taps <= 3 * sinner * quarter_count &&
                        first_check <= last_check + 2 * floor_check)) begin
      floors_match = 1'b0;
    end
    excess_check = !flat_check && 4 * (sinner * quarter_count - inner_taps * floor_check) >
        sin * quarter_count - inside_taps * floor_check;
    if (2 * ((snoise - sinner) * quarter_count - (quarter_count >> 2) * floor_check) >
        sin * quarter_count - inside_taps * floor_check) begin
      excess_check = 1'b1;
    end
    if (excess != excess_check) begin
      floors_match = 1'b0;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] && last_r[5] |-> floors_match);

  // Contracts of the sequencer proof. Each inverse block gets one decision,
  // exactly DECISION_LATENCY cycles after its last word, and one noise result,
  // in block order within NOISE_GAP_MAX cycles of its last word or of the
  // noise result before it. An antenna request is answered within
  // ANTENNA_MAX cycles.
  localparam int DECISION_LATENCY = STAGES + 2;
  localparam int NOISE_GAP_MAX = 32;
  localparam int ANTENNA_MAX = 16;
  localparam int ORDER_CHECK = 32;
  localparam int NOISE_WAITING_MAX = 9;
  int unsigned cycle_r;
  int unsigned block_in_r;
  int unsigned decision_out_r;
  int unsigned noise_out_r;
  int unsigned noise_gap_r;
  int unsigned antenna_wait_r;
  logic antenna_pending_r;
  int unsigned end_cycle_r[ORDER_CHECK];
  logic [LINK_W-1:0] block_link_r[ORDER_CHECK];
  logic inverse_end;

  assign inverse_end = take && i_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 0;
      block_in_r <= 0;
      decision_out_r <= 0;
      noise_out_r <= 0;
      noise_gap_r <= 0;
      antenna_wait_r <= 0;
      antenna_pending_r <= 1'b0;
    end else begin
      cycle_r <= cycle_r + 1;
      if (inverse_end) begin
        end_cycle_r[block_in_r%ORDER_CHECK] <= cycle_r;
        block_link_r[block_in_r%ORDER_CHECK] <= info_in.link;
        block_in_r <= block_in_r + 1;
      end
      decision_out_r <= decision_out_r + 32'(o_decision_valid);
      noise_out_r <= noise_out_r + 32'(o_noise_valid);
      noise_gap_r <= o_noise_valid || block_in_r == noise_out_r ? 0 : noise_gap_r + 1;

      // Antenna step
      if (i_antenna_start) begin
        antenna_pending_r <= 1'b1;
      end else if (o_antenna_valid) begin
        antenna_pending_r <= 1'b0;
      end
      antenna_wait_r <= antenna_pending_r && !o_antenna_valid ? antenna_wait_r + 1 : 0;
    end
  end

  a_decision_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decision_valid |-> decision_out_r < block_in_r &&
      cycle_r - end_cycle_r[decision_out_r%ORDER_CHECK] == DECISION_LATENCY &&
      o_decision.link == block_link_r[decision_out_r%ORDER_CHECK]);
  a_decision_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decision_out_r < block_in_r |->
      cycle_r - end_cycle_r[decision_out_r%ORDER_CHECK] <= DECISION_LATENCY);
  a_noise_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_noise_valid |-> noise_out_r < block_in_r &&
      o_noise.link == block_link_r[noise_out_r%ORDER_CHECK]);
  a_noise_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) noise_gap_r < NOISE_GAP_MAX);
  a_antenna :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      antenna_wait_r < ANTENNA_MAX && !(o_antenna_valid && !antenna_pending_r));
  a_antenna_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_antenna_start |-> !antenna_pending_r);
  a_order_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_in_r - noise_out_r <= ORDER_CHECK);

  // The noise proof assumes this bound, which the request queue needs
  a_noise_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_in_r - noise_out_r <= NOISE_WAITING_MAX);

  // Largest count since the last reset, reported at the end of the run
  int unsigned noise_waiting_most_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_waiting_most_r <= 0;
    end else if (block_in_r - noise_out_r > noise_waiting_most_r) begin
      noise_waiting_most_r <= block_in_r - noise_out_r;
    end
  end

  final
    $display(
        "tapdet: at most %0d inverse blocks waited for their noise result (limit %0d)",
        noise_waiting_most_r,
        NOISE_WAITING_MAX
    );
`endif

endmodule
