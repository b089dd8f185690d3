// Layout of the transform engine's own logic, with its stages replaced
//
// The engine is placed from its own RTL, but the run's file list swaps the
// files of the six delay-feedback stages, both twiddle stages, the
// cross-lane butterfly and the reorder buffer for layout stand-ins of the
// same module names and ports. A stand-in samples every input bit and drives
// every output bit from a register. The run therefore holds the engine's own
// logic whole, on all eight lanes: the size register and its sampling while
// idle, the input stage (position count, block limit and direction, input
// scaling and conjugation), the tag queue with its pointers, count and read
// into the reorder buffer, the stage bypass for N below 512 with its valid
// gating, and the idle output.
//
// The stages' logic is not in this run. It is laid out by the runs of
// tce_layout_sdf, tce_layout_rotate, tce_layout_cross and tce_xform_reorder,
// where the stage ports take the port delays of the constraint file. A path
// that crosses a stage port is timed here only up to or from the stand-in
// register, and no run times it as one path. The reorder buffer's block
// start and busy outputs are combinational in the RTL (from its input valid
// and position, and from its read state) but registers here, so the tag
// queue's pop and the idle output are timed from a register.
module tce_layout_xform
  import tce_pkg::*;
  import tce_xform_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_n_log,

    input logic       i_valid,
    input logic       i_first,
    input word_t      i_data,
    input xform_tag_t i_tag,

    output logic                    o_valid,
    output logic                    o_first,
    output logic                    o_last,
    output word_t                   o_data,
    output logic       [WORD_W-1:0] o_word,
    output xform_tag_t              o_tag,
    output exp_t                    o_exp,
    output logic                    o_idle
);

  tce_xform u_xform (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_n_log(i_n_log),
      .i_valid(i_valid),
      .i_first(i_first),
      .i_data (i_data),
      .i_tag  (i_tag),
      .o_valid(o_valid),
      .o_first(o_first),
      .o_last (o_last),
      .o_data (o_data),
      .o_word (o_word),
      .o_tag  (o_tag),
      .o_exp  (o_exp),
      .o_idle (o_idle)
  );

endmodule
