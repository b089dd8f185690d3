// Layout of the interpolating feed with output lanes 0 and 7
//
// Every input lane is driven, because each lane's previous and next known
// tone is picked from the values and known bits of all the other lanes of the
// window. Only lanes 0 and 7 of the feed are observed, so synthesis removes
// the neighbour selection and ramp arithmetic (anchor, span, reciprocal,
// fraction, product and rounding) of lanes 1 to 6. Lane 7 has the longest
// search for its previous known tone and lane 0 the longest for its next one.
// The five-group window, the carried and first known tones, the look-ahead
// search and the wrap are whole.
module tce_layout_interp
  import tce_pkg::*;
#(
    parameter int ID_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_n_log,

    input logic               i_valid,
    input logic               i_pre,
    input logic  [       2:0] i_pre_lane,
    input logic  [  ID_W-1:0] i_id,
    input logic  [WORD_W-1:0] i_group,
    input logic               i_first,
    input logic               i_last,
    input word_t              i_value,
    input logic  [ LANES-1:0] i_known,

    output logic             o_valid,
    output logic             o_first,
    output logic             o_last,
    output logic  [ID_W-1:0] o_id,
    output cplx_t [     1:0] o_data
);

  /* verilator lint_off UNUSEDSIGNAL */
  word_t data;
  /* verilator lint_on UNUSEDSIGNAL */

  tce_refill_interp #(
      .ID_W(ID_W)
  ) u_interp (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_n_log   (i_n_log),
      .i_valid   (i_valid),
      .i_pre     (i_pre),
      .i_pre_lane(i_pre_lane),
      .i_id      (i_id),
      .i_group   (i_group),
      .i_first   (i_first),
      .i_last    (i_last),
      .i_value   (i_value),
      .i_known   (i_known),
      .o_valid   (o_valid),
      .o_first   (o_first),
      .o_last    (o_last),
      .o_id      (o_id),
      .o_data    (data)
  );

  assign o_data[0] = data[0];
  assign o_data[1] = data[LANES-1];

endmodule
