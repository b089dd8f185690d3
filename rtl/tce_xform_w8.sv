// Rotation of one sample by W8^turn, three cycles
module tce_xform_w8
  import tce_xform_pkg::*;
(
    input  logic         i_clk,
    input  xcplx_t       i_data,
    input  logic   [1:0] i_turn,
    output xcplx_t       o_data
);

  localparam int OPERAND_W = SAMPLE_W + 1;
  localparam int PRODUCT_W = OPERAND_W + 15;

  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  localparam product_t ROUND_HALF = product_t'(1) <<< (ROUND_FRAC - 1);

  operand_t plus;
  operand_t minus;
  operand_t operand_i_r;
  operand_t operand_q_r;
  logic     negate_q_r;
  xcplx_t   pass_r;
  logic     odd_r;
  product_t product_i_r;
  product_t product_q_r;
  logic     negate_q_2_r;
  xcplx_t   pass_2_r;
  logic     odd_2_r;

  // Operands
  assign plus  = operand_t'(i_data.i) + operand_t'(i_data.q);
  assign minus = operand_t'(i_data.q) - operand_t'(i_data.i);

  always_ff @(posedge i_clk) begin
    odd_r       <= i_turn[0];
    negate_q_r  <= i_turn[1];
    operand_i_r <= i_turn[1] ? minus : plus;
    operand_q_r <= i_turn[1] ? plus : minus;
    pass_r      <= i_turn[1] ? times_minus_j(i_data) : i_data;
  end

  // Constant multiply
  always_ff @(posedge i_clk) begin
    product_i_r  <= product_t'(operand_i_r) * product_t'(W8_CONST);
    product_q_r  <= product_t'(operand_q_r) * product_t'(W8_CONST);
    negate_q_2_r <= negate_q_r;
    pass_2_r     <= pass_r;
    odd_2_r      <= odd_r;
  end

  // Round and saturate. W8^3 needs rnd(-p), taken as ~p + 1 + half so that
  // the negation costs no second carry chain.
  always_ff @(posedge i_clk) begin
    product_t rounded_i;
    product_t rounded_q;
    rounded_i = (product_i_r + ROUND_HALF) >>> ROUND_FRAC;
    rounded_q = (negate_q_2_r ? ~product_q_r + ROUND_HALF + product_t'(1) : product_q_r + ROUND_HALF)
        >>> ROUND_FRAC;
    if (odd_2_r) begin
      o_data.i <= saturate(wide_t'(rounded_i));
      o_data.q <= saturate(wide_t'(rounded_q));
    end else begin
      o_data <= pass_2_r;
    end
  end

endmodule
