// Block exponent formula of tce_xform, bound into it
//
// Every block leaves at e_out = e_in + h + sh - 4, less n for the inverse
// direction, with the renormalization shift sh from -15 to 6.
module tce_tb_xform_exp
  import tce_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_out_first,
    input exp_t       i_in_exp,
    input logic [3:0] i_halve,
    input logic       i_inverse,
    input exp_t       i_out_exp,
    input logic [1:0] i_n_log
);

  localparam int LOG_N_MIN = 6;
  localparam int SHIFT_MIN = -15;
  localparam int SHIFT_MAX = 6;

  int shift;

  assign shift = int'(i_out_exp) - (int'(i_in_exp) + int'(i_halve) - 4
      - (i_inverse ? LOG_N_MIN + int'(i_n_log) : 0));

  a_xform_exp_formula :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_first |-> shift >= SHIFT_MIN && shift <= SHIFT_MAX);

endmodule

`ifndef TCE_NETLIST
bind tce_xform tce_tb_xform_exp u_tb_xform_exp (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_out_first(o_valid && o_first),
    .i_in_exp   (o_tag.exponent),
    .i_halve    (o_tag.halve),
    .i_inverse  (o_tag.inverse),
    .i_out_exp  (o_exp),
    .i_n_log    (n_log_r)
);
`endif
