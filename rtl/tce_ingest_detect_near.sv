// Neighbour test of the jammed-tone detector, on all eight lanes
//
// Each word of the second scan is shifted into its antenna's window of three
// groups. For every tone of the middle group we add the kept powers and counts
// four to seven tones away on either side into Pnear and Nnear, form the three
// products and raise the tone when it beats both the censored mean and its
// neighbours. The tag and known bits leave with the raised bits.
module tce_ingest_detect_near
  import tce_pkg::*;
  import tce_ingest_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Kept stage
    input scan_tag_t               i_tag,
    input tone_power_t [LANES-1:0] i_power,
    input logic        [LANES-1:0] i_kept,
    input logic        [LANES-1:0] i_known,

    // First scan results
    input logic [GAMMA_W-1:0]                   i_gamma,
    input logic [NRX_MAX-1:0][     COUNT_W-1:0] i_kept_count,
    input logic [NRX_MAX-1:0][GAMMA_KEPT_W-1:0] i_gamma_kept,
    input logic [NRX_MAX-1:0]                   i_kept_live,

    // Tested word
    output scan_tag_t             o_tag,
    output logic      [LANES-1:0] o_known,
    output logic      [LANES-1:0] o_raised
);

  localparam int NEAR_FIRST = 4;
  localparam int NEAR_WIDTH = 4;
  localparam int WINDOW = 3 * LANES;
  localparam int NEAR_SUM_W = TONE_POWER_W + 3;
  localparam int NEAR_COUNT_W = 4;
  localparam int MEAN_PRODUCT_W = TONE_POWER_W + COUNT_W;
  localparam int NEAR_PRODUCT_W = GAMMA_W + NEAR_SUM_W;
  localparam int LOCAL_PRODUCT_W = TONE_POWER_W + NEAR_COUNT_W;

  // First window entry of the lower and of the upper neighbours of middle tone 0
  localparam int NEAR_START[2] = '{LANES - NEAR_FIRST - NEAR_WIDTH + 1, LANES + NEAR_FIRST};

  typedef struct packed {
    tone_power_t power;
    logic kept;
    logic known;
  } window_entry_t;

  window_entry_t [NRX_MAX-1:0][WINDOW-1:0] window_r;
  scan_tag_t window_tag_r;
  window_entry_t [WINDOW-1:0] window;
  scan_tag_t quad_tag_r;
  logic [1:0][LANES-1:0][QUARTER_SUM_W-1:0] quad_sum_r;
  logic [1:0][LANES-1:0][QUARTER_COUNT_W-1:0] quad_count_r;
  tone_power_t [LANES-1:0] quad_power_r;
  logic [LANES-1:0] quad_known_r;
  scan_tag_t near_tag_r;
  logic [LANES-1:0][NEAR_SUM_W-1:0] near_sum_r;
  logic [LANES-1:0][NEAR_COUNT_W-1:0] near_count_r;
  tone_power_t [LANES-1:0] near_power_r;
  logic [LANES-1:0] near_known_r;
  scan_tag_t product_tag_r;
  logic [LANES-1:0][MEAN_PRODUCT_W-1:0] mean_product_r;
  logic [LANES-1:0][NEAR_PRODUCT_W-1:0] near_product_r;
  logic [LANES-1:0][LOCAL_PRODUCT_W-1:0] local_product_r;
  logic [LANES-1:0] product_known_r;

  // Window of three groups per antenna, shifted by each word of the second scan
  always_ff @(posedge i_clk) begin
    if (i_tag.valid && i_tag.second) begin
      for (int e = 0; e < 2 * LANES; e++) begin
        window_r[i_tag.ant][e] <= window_r[i_tag.ant][e+LANES];
      end
      for (int j = 0; j < LANES; j++) begin
        window_r[i_tag.ant][2*LANES+j] <= '{
            power: i_power[j],
            kept: i_kept[j],
            known: i_known[j]
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_tag_r <= '0;
    end else begin
      window_tag_r <= i_tag.second && i_tag.test ? i_tag : '0;
    end
  end

  // Four-tone sums of kept neighbours, then Pnear and Nnear of the middle tones
  assign window = window_r[window_tag_r.ant];

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      for (int side = 0; side < 2; side++) begin
        logic [NEAR_WIDTH-1:0][QUARTER_SUM_W-1:0] term;
        logic [NEAR_WIDTH-1:0] kept;
        for (int e = 0; e < NEAR_WIDTH; e++) begin
          kept[e] = window[NEAR_START[side]+j+e].kept;
          term[e] = kept[e] ? QUARTER_SUM_W'(window[NEAR_START[side]+j+e].power) : '0;
        end
        quad_sum_r[side][j]   <= (term[0] + term[1]) + (term[2] + term[3]);
        quad_count_r[side][j] <= QUARTER_COUNT_W'(count_ones(LANES'(kept)));
      end
      quad_power_r[j] <= window[LANES+j].power;
      quad_known_r[j] <= window[LANES+j].known;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      near_sum_r[j]   <= NEAR_SUM_W'(quad_sum_r[0][j]) + NEAR_SUM_W'(quad_sum_r[1][j]);
      near_count_r[j] <= NEAR_COUNT_W'(quad_count_r[0][j]) + NEAR_COUNT_W'(quad_count_r[1][j]);
    end
    near_power_r <= quad_power_r;
    near_known_r <= quad_known_r;
  end

  // Products of both tests
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      mean_product_r[j] <= MEAN_PRODUCT_W'(near_power_r[j])
          * MEAN_PRODUCT_W'(i_kept_count[near_tag_r.ant]);
      near_product_r[j] <= NEAR_PRODUCT_W'(near_sum_r[j]) * NEAR_PRODUCT_W'(i_gamma);
      local_product_r[j] <= LOCAL_PRODUCT_W'(near_power_r[j]) * LOCAL_PRODUCT_W'(near_count_r[j]);
    end
    product_known_r <= near_known_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quad_tag_r <= '0;
      near_tag_r <= '0;
      product_tag_r <= '0;
    end else begin
      quad_tag_r <= window_tag_r;
      near_tag_r <= quad_tag_r;
      product_tag_r <= near_tag_r;
    end
  end

  // Raised tones
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      o_raised[j] = product_known_r[j] && i_kept_live[product_tag_r.ant]
          && GAMMA_KEPT_W'(mean_product_r[j]) > i_gamma_kept[product_tag_r.ant]
          && NEAR_PRODUCT_W'(local_product_r[j]) > near_product_r[j];
    end
  end

  assign o_tag   = product_tag_r;
  assign o_known = product_known_r;

  // Assertions
`ifndef SYNTHESIS
  a_test_words_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      product_tag_r.valid |-> product_tag_r.second && product_tag_r.test);

  a_raised_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_raised & ~o_known) == '0);
`endif

endmodule
