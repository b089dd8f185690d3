// Excision threshold T of each pass, computed while its reads start
//
// When a pass is accepted we pick F = max(sigma2, SIGMA2_FLOOR), and once its
// e_X is known we form T = shift(BETA * F.mantissa, 2 e_X + 8 - F.exponent),
// clamped to 2^40 - 1, in three more stages. T lands in the job's record well
// before the first group reaches the test.
module tce_refill_threshold
  import tce_pkg::*;
#(
    parameter int ID_W = 2,
    parameter int THRESH_W = 40,
    localparam int JOBS = 1 << ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic   [15:0] i_beta,
    input float_t        i_sigma2_floor,

    // Accepted pass, and its exponent one cycle later
    input logic              i_accept,
    input logic   [ID_W-1:0] i_accept_id,
    input float_t            i_sigma2,
    input logic              i_exp_valid,
    input exp_t              i_exp,

    // Job records
    output logic [JOBS-1:0][THRESH_W-1:0] o_threshold,
    output logic [JOBS-1:0]               o_no_excise
);

  logic [JOBS-1:0][THRESH_W-1:0] threshold_r;
  logic [JOBS-1:0] no_excise_r;

  float_t noise_floor;
  logic sigma2_larger;
  logic [ID_W-1:0] level_id_r;
  float_t level_r;
  logic shift_valid_r;
  logic [ID_W-1:0] shift_id_r;
  logic [31:0] shift_product_r;
  logic signed [EXP_W+2:0] shift_amount_r;
  logic shift_zero_r;
  logic align_valid_r;
  logic [ID_W-1:0] align_id_r;
  logic [32:0] align_sum_r;
  logic [5:0] align_right_r;
  logic [31+THRESH_W+1:0] align_left_r;
  logic align_down_r;
  logic align_gone_r;
  logic align_zero_r;

  // F = max(sigma2, SIGMA2_FLOOR) by value, a zero mantissa being zero
  always_comb begin
    if (i_sigma2.mant == '0) begin
      sigma2_larger = 1'b0;
    end else if (i_sigma2_floor.mant == '0) begin
      sigma2_larger = 1'b1;
    end else if (i_sigma2.exp != i_sigma2_floor.exp) begin
      sigma2_larger = i_sigma2.exp > i_sigma2_floor.exp;
    end else begin
      sigma2_larger = i_sigma2.mant > i_sigma2_floor.mant;
    end
    noise_floor = sigma2_larger ? i_sigma2 : i_sigma2_floor;
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      level_id_r <= i_accept_id;
      level_r <= noise_floor;
    end
  end

  // BETA * F.mantissa, and the shift 2 e_X + 8 - F.exponent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_valid_r <= 1'b0;
    end else begin
      shift_valid_r <= i_exp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_exp_valid) begin
      shift_id_r <= level_id_r;
      shift_product_r <= 32'(i_beta) * 32'(level_r.mant);
      shift_amount_r <= (EXP_W + 3)'(i_exp) + (EXP_W + 3)'(i_exp) +
          (EXP_W + 3)'(8) - (EXP_W + 3)'(level_r.exp);
      shift_zero_r <= level_r.mant == '0;
    end
  end

  // Round to the right, or move to the left with room to see an overflow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_valid_r <= 1'b0;
    end else begin
      align_valid_r <= shift_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (shift_valid_r) begin
      logic [5:0] left;
      left = (shift_amount_r < -(EXP_W + 3)'(THRESH_W + 1)) ? 6'(THRESH_W + 1) :
          (shift_amount_r > 0) ? 6'd0 : 6'(-shift_amount_r);
      align_id_r <= shift_id_r;
      align_zero_r <= shift_zero_r;
      align_down_r <= shift_amount_r > 0;
      align_gone_r <= shift_amount_r > (EXP_W + 3)'(32);
      align_right_r <= (shift_amount_r > (EXP_W + 3)'(32)) ? 6'd32 : 6'(shift_amount_r);
      align_sum_r <= 33'(shift_product_r) + ((shift_amount_r > 0 &&
          shift_amount_r <= (EXP_W + 3)'(32)) ? 33'(1) << (shift_amount_r - 1) : 33'(0));
      align_left_r <= (32 + THRESH_W + 1)'(shift_product_r) << left;
    end
  end

  // Clamp to 2^40 - 1
  always_ff @(posedge i_clk) begin
    if (align_valid_r) begin
      logic [32:0] right;
      right = align_sum_r >> align_right_r;
      no_excise_r[align_id_r] <= align_zero_r;
      if (align_down_r) begin
        threshold_r[align_id_r] <= align_gone_r ? '0 : THRESH_W'(right);
      end else if (align_left_r[31+THRESH_W+1:THRESH_W] != '0) begin
        threshold_r[align_id_r] <= '1;
      end else begin
        threshold_r[align_id_r] <= align_left_r[THRESH_W-1:0];
      end
    end
  end

  assign o_threshold = threshold_r;
  assign o_no_excise = no_excise_r;

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |=> i_exp_valid);

endmodule
