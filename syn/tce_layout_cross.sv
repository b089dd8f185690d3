// Layout of one output lane of the cross-lane butterfly of the transform engine
//
// All eight input lanes are driven and only output lane 7 is observed, so
// synthesis keeps the cone of that lane and removes the rest. Lane 7 reads
// the span-8 differences of all four lane pairs, the rotations of lanes 4 to
// 7 by W8^0 to W8^3 (both constant multiplies among them), the span-4
// differences into lanes 6 and 7, the -j turn of lane 7, the span-2
// difference and the conjugate, each at full width and with every register
// stage. The valid and tag lines are whole.
module tce_layout_cross
  import tce_pkg::*;
  import tce_xform_pkg::*;
#(
    parameter int LANE = LANES - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_valid,
    input elem_tag_t i_tag,
    input xword_t    i_data,

    output logic                o_valid,
    output logic   [WORD_W-1:0] o_pos,
    output xcplx_t              o_data
);

  xword_t cross_out;

  tce_xform_cross u_cross (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_tag  (i_tag),
      .i_data (i_data),
      .o_valid(o_valid),
      .o_pos  (o_pos),
      .o_data (cross_out)
  );

  assign o_data = cross_out[LANE];

endmodule
