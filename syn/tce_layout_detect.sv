// Layout of the jammed-tone detector with the samples of two lanes
//
// Each middle tone is tested against neighbours four to seven tones away on
// both sides, and those eight neighbours fall on all eight lanes, so no lane
// can be laid out with its neighbour sums alone. We drive the samples of lanes
// 3 and 7, which sit four tones apart, so each of the two is one neighbour of
// the other on each side. Both lanes keep their squares, pair and tone powers,
// censor product, window entries, near sum, three products and compare at full
// width. The unknown flags of every lane are driven, so the kept and known
// bits, the neighbour counts and the per-antenna results are whole, as are the
// scan sequencer, the censored means and the GAMMA products.
//
// Left out are the squares, powers, censor products and back ends of lanes 0
// to 2 and 4 to 6, the flag file columns of those lanes, and the adders of
// the four-tone sums, each of which has a single driven term here.
module tce_layout_detect
  import tce_pkg::*;
#(
    parameter int SAMPLE_SUM_W = 35,
    parameter int SAMPLE_COUNT_W = 12,
    parameter int FIRST_LANE = LANES / 2 - 1,
    parameter int SECOND_LANE = LANES - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_process_start,
    input  logic i_start,
    output logic o_done,

    input logic [        1:0]                     i_n_log,
    input logic [        1:0]                     i_nrx_m1,
    input logic [        1:0]                     i_nsym_m1,
    input logic [        7:0]                     i_gamma,
    input logic [NRX_MAX-1:0][  SAMPLE_SUM_W-1:0] i_sample_sum,
    input logic [NRX_MAX-1:0][SAMPLE_COUNT_W-1:0] i_sample_count,
    input logic [NRX_MAX-1:0][       COUNT_W-1:0] i_known_count,

    output logic                                 o_raw_re,
    output logic [         7:0]                  o_raw_raddr,
    input  raw_t [NSYM_MAX-1:0][            1:0] i_raw_samples,
    input  logic [NSYM_MAX-1:0][      LANES-1:0] i_raw_unknown,

    input  logic              i_ls_req,
    input  logic [WORD_W-1:0] i_ls_group,
    output logic [ LANES-1:0] o_ls_flagged,

    output detect_result_t o_result
);

  raw_word_t [NSYM_MAX-1:0] raw_rdata;

  always_comb begin
    raw_rdata = '0;
    for (int plane = 0; plane < NSYM_MAX; plane++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        raw_rdata[plane][lane].unknown = i_raw_unknown[plane][lane];
      end
      raw_rdata[plane][FIRST_LANE]  = i_raw_samples[plane][0];
      raw_rdata[plane][SECOND_LANE] = i_raw_samples[plane][1];
      raw_rdata[plane][FIRST_LANE].unknown  = i_raw_unknown[plane][FIRST_LANE];
      raw_rdata[plane][SECOND_LANE].unknown = i_raw_unknown[plane][SECOND_LANE];
    end
  end

  tce_ingest_detect #(
      .SAMPLE_SUM_W  (SAMPLE_SUM_W),
      .SAMPLE_COUNT_W(SAMPLE_COUNT_W)
  ) u_detect (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_process_start(i_process_start),
      .i_start        (i_start),
      .o_done         (o_done),
      .i_n_log        (i_n_log),
      .i_nrx_m1       (i_nrx_m1),
      .i_nsym_m1      (i_nsym_m1),
      .i_gamma        (i_gamma),
      .i_sample_sum   (i_sample_sum),
      .i_sample_count (i_sample_count),
      .i_known_count  (i_known_count),
      .o_raw_re       (o_raw_re),
      .o_raw_raddr    (o_raw_raddr),
      .i_raw_rdata    (raw_rdata),
      .i_ls_req       (i_ls_req),
      .i_ls_group     (i_ls_group),
      .o_ls_flagged   (o_ls_flagged),
      .o_result       (o_result)
  );

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (SECOND_LANE - FIRST_LANE == LANES / 2)
    else $error("tce_layout_detect: the two lanes must be four tones apart");
  end
`endif

endmodule
