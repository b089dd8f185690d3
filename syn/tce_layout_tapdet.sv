// Layout of the tap detector with two of its eight tap lanes
//
// Lanes 6 and 7 of the engine word are driven and the other six are tied to
// zero, so synthesis removes their squares and sums. The two lanes keep their
// full widths, one real adder at the pair level of each tree and the
// neighbour sum of the three-tap energy, and every other part of the unit
// (block accumulators, threshold, decision, link and antenna noise) is whole.
module tce_layout_tapdet
  import tce_pkg::*;
#(
    parameter int FIRST_LANE = LANES - 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,

    input logic                              i_valid,
    input logic                              i_first,
    input logic                              i_last,
    input cplx_t      [LANES-FIRST_LANE-1:0] i_data,
    input logic       [          WORD_W-1:0] i_word,
    input xform_tag_t                        i_tag,
    input exp_t                              i_exp,

    output logic      o_decision_valid,
    output decision_t o_decision,

    output logic   o_noise_valid,
    output noise_t o_noise,

    input  logic                 i_antenna_start,
    input  float_t [  LINKS-1:0] i_link_sigma2,
    input  logic   [  LINKS-1:0] i_link_no_tones,
    output logic                 o_antenna_valid,
    output float_t [NRX_MAX-1:0] o_antenna_noise
);

  word_t data;

  always_comb begin
    data = '0;
    for (int lane = FIRST_LANE; lane < LANES; lane++) begin
      data[lane] = i_data[lane-FIRST_LANE];
    end
  end

  tce_tapdet u_tapdet (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_valid         (i_valid),
      .i_first         (i_first),
      .i_last          (i_last),
      .i_data          (data),
      .i_word          (i_word),
      .i_tag           (i_tag),
      .i_exp           (i_exp),
      .o_decision_valid(o_decision_valid),
      .o_decision      (o_decision),
      .o_noise_valid   (o_noise_valid),
      .o_noise         (o_noise),
      .i_antenna_start (i_antenna_start),
      .i_link_sigma2   (i_link_sigma2),
      .i_link_no_tones (i_link_no_tones),
      .o_antenna_valid (o_antenna_valid),
      .o_antenna_noise (o_antenna_noise)
  );

endmodule
