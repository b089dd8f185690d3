// Layout of one lane of each twiddle stage of the transform engine
//
// The lane twiddle and the cross-lane twiddle are placed with lane 7 alone
// driven and observed. The other lanes are the same logic with other table
// contents, so synthesis removes them and the lane keeps its full widths,
// its table and its three register stages.
module tce_layout_rotate
  import tce_pkg::*;
  import tce_xform_pkg::*;
#(
    parameter int LANE = LANES - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lane twiddle
    input  logic      i_lane_valid,
    input  elem_tag_t i_lane_tag,
    input  xcplx_t    i_lane_data,
    output logic      o_lane_valid,
    output elem_tag_t o_lane_tag,
    output xcplx_t    o_lane_data,

    // Cross-lane twiddle
    input  logic      i_cross_valid,
    input  elem_tag_t i_cross_tag,
    input  xcplx_t    i_cross_data,
    output logic      o_cross_valid,
    output elem_tag_t o_cross_tag,
    output xcplx_t    o_cross_data
);

  xword_t lane_in;
  xword_t lane_out;
  xword_t cross_in;
  xword_t cross_out;

  always_comb begin
    lane_in        = '0;
    lane_in[LANE]  = i_lane_data;
    cross_in       = '0;
    cross_in[LANE] = i_cross_data;
  end

  tce_xform_rotate #(
      .CROSS(1'b0)
  ) u_lane_twiddle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_lane_valid),
      .i_tag  (i_lane_tag),
      .i_data (lane_in),
      .o_valid(o_lane_valid),
      .o_tag  (o_lane_tag),
      .o_data (lane_out)
  );

  tce_xform_rotate #(
      .CROSS(1'b1)
  ) u_cross_twiddle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cross_valid),
      .i_tag  (i_cross_tag),
      .i_data (cross_in),
      .o_valid(o_cross_valid),
      .o_tag  (o_cross_tag),
      .o_data (cross_out)
  );

  assign o_lane_data  = lane_out[LANE];
  assign o_cross_data = cross_out[LANE];

endmodule
