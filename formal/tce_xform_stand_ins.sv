// Engine stages replaced by their proved control models, for the chained proof
module tce_xform_sdf
  import tce_pkg::*;
  import tce_xform_pkg::*;
#(
    parameter int DIST  = 32,
    parameter int STAGE = STAGE_D32
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_valid,
    input  elem_tag_t i_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input  xword_t    i_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_valid,
    output elem_tag_t o_tag,
    output xword_t    o_data
);

  tce_xform_delay_model #(
      .LATENCY(DIST + 1)
  ) u_model (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_tag  (i_tag),
      .o_valid(o_valid),
      .o_tag  (o_tag)
  );

  assign o_data = '0;

endmodule

module tce_xform_rotate
  import tce_pkg::*;
  import tce_xform_pkg::*;
#(
    parameter bit CROSS = 1'b0
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_valid,
    input  elem_tag_t i_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input  xword_t    i_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_valid,
    output elem_tag_t o_tag,
    output xword_t    o_data
);

  tce_xform_delay_model #(
      .LATENCY(3)
  ) u_model (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_tag  (i_tag),
      .o_valid(o_valid),
      .o_tag  (o_tag)
  );

  assign o_data = '0;

endmodule

module tce_xform_cross
  import tce_pkg::*;
  import tce_xform_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  elem_tag_t              i_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input  xword_t                 i_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   o_valid,
    output logic      [WORD_W-1:0] o_pos,
    output xword_t                 o_data
);

  elem_tag_t tag;

  tce_xform_delay_model #(
      .LATENCY(8)
  ) u_model (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_tag  (i_tag),
      .o_valid(o_valid),
      .o_tag  (tag)
  );

  assign o_pos  = tag.pos;
  assign o_data = '0;

endmodule

module tce_xform_reorder
  import tce_pkg::*;
  import tce_xform_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_n_log,

    input logic                i_valid,
    input logic   [WORD_W-1:0] i_pos,
    /* verilator lint_off UNUSEDSIGNAL */
    input xword_t              i_data,
    /* verilator lint_on UNUSEDSIGNAL */

    input  xform_tag_t i_block_tag,
    output logic       o_block_start,

    output logic                    o_valid,
    output logic                    o_first,
    output logic                    o_last,
    output word_t                   o_data,
    output logic       [WORD_W-1:0] o_word,
    output xform_tag_t              o_tag,
    output exp_t                    o_exp,
    output logic                    o_busy
);

  tce_xform_reorder_model u_model (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_n_log      (i_n_log),
      .i_valid      (i_valid),
      .i_pos        (i_pos),
      .i_block_tag  (i_block_tag),
      .o_block_start(o_block_start),
      .o_valid      (o_valid),
      .o_first      (o_first),
      .o_last       (o_last),
      .o_tag        (o_tag),
      .o_busy       (o_busy)
  );

  assign o_data = '0;
  assign o_word = '0;
  assign o_exp  = '0;

endmodule
