// Layout of one lane of the six delay-feedback stages of the transform engine
//
// Each stage is placed with its instance parameters and lane 7 alone driven
// and observed. The lanes of a stage are identical, so synthesis removes the
// other seven with their delay lines, and the lane keeps its full widths,
// its delay line, its W8 or -j rotation and its tag line.
module tce_layout_sdf
  import tce_pkg::*;
  import tce_xform_pkg::*;
#(
    parameter int LANE = LANES - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic      [STAGE_X4-1:0] i_valid,
    input  elem_tag_t [STAGE_X4-1:0] i_tag,
    input  xcplx_t    [STAGE_X4-1:0] i_data,
    output logic      [STAGE_X4-1:0] o_valid,
    output elem_tag_t [STAGE_X4-1:0] o_tag,
    output xcplx_t    [STAGE_X4-1:0] o_data
);

  // Stages D32 to D1
  for (genvar stage = STAGE_D32; stage < STAGE_X4; stage++) begin : g_stage
    xword_t data_in;
    xword_t data_out;

    always_comb begin
      data_in       = '0;
      data_in[LANE] = i_data[stage];
    end

    tce_xform_sdf #(
        .DIST (32 >> stage),
        .STAGE(stage)
    ) u_sdf (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid[stage]),
        .i_tag  (i_tag[stage]),
        .i_data (data_in),
        .o_valid(o_valid[stage]),
        .o_tag  (o_tag[stage]),
        .o_data (data_out)
    );

    assign o_data[stage] = data_out[LANE];
  end

endmodule
