// Widths and scan tags shared by the jammed-tone detector and its neighbour test
package tce_ingest_detect_pkg;
  import tce_pkg::*;

  // Tone power of up to four symbols
  localparam int SQUARE_W = 2 * IN_W - 1;
  localparam int SYMBOL_POWER_W = SQUARE_W + 1;
  localparam int PAIR_POWER_W = SYMBOL_POWER_W + 1;
  localparam int TONE_POWER_W = PAIR_POWER_W + 1;

  // Kept sums and GAMMA
  localparam int KEPT_SUM_W = TONE_POWER_W + TONE_W;
  localparam int QUARTER_SUM_W = TONE_POWER_W + 2;
  localparam int QUARTER_COUNT_W = 3;
  localparam int GAMMA_W = 8;
  localparam int GAMMA_KEPT_W = GAMMA_W + KEPT_SUM_W;
  localparam int LANE_COUNT_W = $clog2(LANES) + 1;

  typedef logic [TONE_POWER_W-1:0] tone_power_t;

  // Scan tag, carried with each word through the pipeline
  typedef struct packed {
    logic valid;
    logic second;
    logic [ANT_W-1:0] ant;
    logic ant_last;
    logic test;
    logic [WORD_W-1:0] test_group;
    logic group_last;
    logic scan_last;
  } scan_tag_t;

  function automatic logic [LANE_COUNT_W-1:0] count_ones(input logic [LANES-1:0] bits);
    logic [LANE_COUNT_W-1:0] total;
    total = '0;
    for (int j = 0; j < LANES; j++) total += LANE_COUNT_W'(bits[j]);
    return total;
  endfunction

endpackage
