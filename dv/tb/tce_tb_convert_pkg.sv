// Output conversion of the interface specification, shared by the output
// proof and the simulation checks
package tce_tb_convert_pkg;
  import tce_pkg::*;

  localparam int SCALE_W = 6;
  localparam int SUM_W = EXP_W + 2;
  localparam int EXACT_W = 40;

  typedef logic signed [SCALE_W-1:0] scale_t;

  // sat16(shift(m, -(e_W + S))), with the saturation flag above the sample
  function automatic logic [MANT_W:0] convert(input mant_t value, input exp_t exponent,
                                              input scale_t scale);
    logic signed [SUM_W-1:0] power;
    logic signed [EXACT_W-1:0] exact;
    logic saturated;
    power = SUM_W'(exponent) + SUM_W'(scale);
    if (power >= 0) begin
      // m * 2^power is out of the 16-bit range for every m other than 0 once power > 16
      if (power > 16) begin
        exact = value == '0 ? EXACT_W'(0) : (value < 0 ? -EXACT_W'(65536) : EXACT_W'(65536));
      end else begin
        exact = EXACT_W'(value) <<< power;
      end
    end else begin
      // floor((m + 2^(s-1)) / 2^s) with s = -power is 0 for every m once s > 16
      if (power < -16) begin
        exact = '0;
      end else begin
        exact = (EXACT_W'(value) + (EXACT_W'(1) <<< (-power - 1))) >>> (-power);
      end
    end
    saturated = exact > EXACT_W'(32767) || exact < -EXACT_W'(32768);
    if (exact > EXACT_W'(32767)) exact = EXACT_W'(32767);
    if (exact < -EXACT_W'(32768)) exact = -EXACT_W'(32768);
    return {saturated, exact[MANT_W-1:0]};
  endfunction

endpackage
