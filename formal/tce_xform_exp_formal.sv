// Formal harness for the block exponent of tce_xform, formed in its reorder
// buffer. Input blocks come whole, word positions in order with any gaps,
// at one size N, and each block's tag names an input exponent in the range
// the engine accepts and 0 to n halving stages. The sample data and the
// buffer RAMs are free, so the renormalization shift takes any value the
// 22-bit samples allow. The reorder buffer's own assertions cannot be read
// with it, so this module only forms the conditions, and the check module
// below assumes and asserts them.
module tce_xform_exp_formal
  import tce_pkg::*;
  import tce_xform_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic       [1:0] i_n_log,
    input  logic             i_valid,
    input  xword_t           i_data,
    input  xform_tag_t       i_block_tag,
    output logic             o_inputs_ok,
    output logic             o_lemma_ok,
    output logic             o_formula_ok,
    output logic             o_inverse_ok,
    output logic             o_forward_ok
);

  localparam int LOG_N_MIN = 6;
  localparam int SUM_W = EXP_W + 3;
  localparam int SHIFT_MIN = -15;
  localparam int SHIFT_MAX = 6;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic       [WORD_W-1:0] pos_r;
  logic       [WORD_W-1:0] words_mask;
  logic                    block_start;
  logic                    out_valid;
  logic                    out_first;
  xform_tag_t              out_tag;
  exp_t                    out_exp;

  tce_xform_reorder u_reorder (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_n_log      (i_n_log),
      .i_valid      (i_valid),
      .i_pos        (pos_r),
      .i_data       (i_data),
      .i_block_tag  (i_block_tag),
      .o_block_start(block_start),
      .o_valid      (out_valid),
      .o_first      (out_first),
      .o_last       (),
      .o_data       (),
      .o_word       (),
      .o_tag        (out_tag),
      .o_exp        (out_exp),
      .o_busy       ()
  );

  // e_out = e_in + h + sh - 4, less n for the inverse direction
  function automatic sum_t base_of(input xform_tag_t tag, input logic [1:0] n_log);
    return SUM_W'(tag.exponent) + SUM_W'(tag.halve) - SUM_W'(4)
        - (tag.inverse ? SUM_W'(LOG_N_MIN) + SUM_W'(n_log) : SUM_W'(0));
  endfunction

  function automatic logic tag_in_range(input xform_tag_t tag, input logic [1:0] n_log);
    return tag.exponent >= exp_t'(EXP_TAP_MIN) && tag.exponent <= exp_t'(EXP_TAP_MAX)
        && 32'(tag.halve) <= LOG_N_MIN + 32'(n_log);
  endfunction

  // Reset in the first cycle, from an arbitrary state, and one size throughout
  logic       started_r = 1'b0;
  logic [1:0] n_log_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    n_log_r   <= i_n_log;
  end

  // Word positions of the input blocks
  assign words_mask = WORD_W'((8 << i_n_log) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
    end else if (i_valid) begin
      pos_r <= pos_r == words_mask ? '0 : pos_r + WORD_W'(1);
    end
  end

  // Inputs: the tag of the block completing is in the engine's input range
  assign o_inputs_ok = (started_r ? i_n_log == n_log_r : !i_rst_n) && (!block_start || tag_in_range(
      i_block_tag, i_n_log
  ));

  // Lemma: the read counter stays inside the block while reading, and while a
  // block is read out the held exponent base belongs to the held tag
  always_comb begin
    o_lemma_ok = !started_r || ((!u_reorder.read_active_r || u_reorder.read_count_r <= words_mask)
        && u_reorder.shift_r >= SHIFT_MIN && u_reorder.shift_r <= SHIFT_MAX);
    if (started_r && (u_reorder.read_active_r || u_reorder.stage1_valid_r
                      || u_reorder.stage2_valid_r)
        && (SUM_W'(u_reorder.base_exp_r) != base_of(
            u_reorder.read_tag_r, i_n_log
        ) || !tag_in_range(
            u_reorder.read_tag_r, i_n_log
        ))) begin
      o_lemma_ok = 1'b0;
    end
  end

  // Output exponent of each block
  sum_t shift;
  logic checking;

  assign shift = SUM_W'(out_exp) - base_of(out_tag, i_n_log);
  assign checking = started_r && i_rst_n && out_valid && out_first;

  // sh from -15 to 6, and e_out within the engine's output range
  assign o_formula_ok = !checking || (shift >= SUM_W'(SHIFT_MIN) && shift <= SUM_W'(SHIFT_MAX)
      && out_exp >= exp_t'(EXP_ENGINE_MIN) && out_exp <= exp_t'(EXP_EST_MAX));

  // Inverse with every stage halving: e_h from e_in - 19 to e_in + 2
  assign o_inverse_ok = !checking || !out_tag.inverse
      || 32'(out_tag.halve) != LOG_N_MIN + 32'(i_n_log)
      || (SUM_W'(out_exp) >= SUM_W'(out_tag.exponent) - SUM_W'(19)
          && SUM_W'(out_exp) <= SUM_W'(out_tag.exponent) + SUM_W'(2));

  // Forward with 1 to n halving stages: e_W from e_h - 18 to e_h + 11, so
  // within the estimate range
  assign o_forward_ok = !checking || out_tag.inverse || out_tag.halve == '0
      || (SUM_W'(out_exp) >= SUM_W'(out_tag.exponent) - SUM_W'(18)
          && SUM_W'(out_exp) <= SUM_W'(out_tag.exponent) + SUM_W'(11)
          && out_exp >= exp_t'(EXP_EST_MIN) && out_exp <= exp_t'(EXP_EST_MAX));

endmodule
