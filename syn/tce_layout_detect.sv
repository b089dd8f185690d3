// Layout of the jammed-tone detector with the samples of one lane
//
// The samples of lane 7 are driven and those of lanes 0 to 6 are tied to
// zero, so synthesis removes seven of the eight lanes of squares, pair and
// tone powers, censor products and test products. The unknown flags of every
// lane are driven, because the kept and known bits cost little and feed the
// neighbour counts and the per-antenna results. Lane 7 keeps its squares,
// powers, censor product, kept test, window entries, mean and local products
// and the final compare at full width. The scan sequencer, the censoring
// limits, the kept sums, the GAMMA products, the flag file (whose columns 0
// to 6 are only ever written with zeros) and the results are whole.
//
// The neighbour power sums of lane 7 are left out. The eight neighbours of a
// middle tone, four to seven tones away on either side, fall on the other
// seven lanes, so with one lane driven the four-tone sums, the near sum and
// the GAMMA product of the near sum are zero and the compare is against zero.
// The run of tce_layout_near lays them out on all eight lanes.
module tce_layout_detect
  import tce_pkg::*;
#(
    parameter int SAMPLE_SUM_W = 35,
    parameter int SAMPLE_COUNT_W = 12,
    parameter int LANE = LANES - 1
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

    output logic                           o_raw_re,
    output logic [         7:0]            o_raw_raddr,
    input  raw_t [NSYM_MAX-1:0]            i_raw_rdata,
    input  logic [NSYM_MAX-1:0][LANES-2:0] i_raw_unknown,

    input  logic              i_ls_req,
    input  logic [WORD_W-1:0] i_ls_group,
    output logic [ LANES-1:0] o_ls_flagged,

    output detect_result_t o_result
);

  raw_word_t [NSYM_MAX-1:0] raw_rdata;

  always_comb begin
    raw_rdata = '0;
    for (int plane = 0; plane < NSYM_MAX; plane++) begin
      for (int lane = 0; lane < LANES - 1; lane++) begin
        raw_rdata[plane][lane+int'(lane>=LANE)].unknown = i_raw_unknown[plane][lane];
      end
      raw_rdata[plane][LANE] = i_raw_rdata[plane];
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

endmodule
