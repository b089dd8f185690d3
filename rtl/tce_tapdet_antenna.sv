// Noise variance of each receive antenna from the final noise of its links.
// The four antennas go down a short pipeline on consecutive cycles, and the
// results are held until the next request.
module tce_tapdet_antenna
  import tce_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        [1:0] i_nrx_m1,
    input logic        [1:0] i_nss_m1,
    input logic        [1:0] i_nsym_m1,
    input logic signed [5:0] i_out_scale,

    input  logic                 i_start,
    input  float_t [  LINKS-1:0] i_link_sigma2,
    input  logic   [  LINKS-1:0] i_link_no_tones,
    output logic                 o_valid,
    output float_t [NRX_MAX-1:0] o_noise
);

  localparam int ACC_W = MANT_W + 2;
  localparam int FACT_W = 17;
  localparam int PROD_W = ACC_W + FACT_W;
  localparam int LEN_W = 6;
  localparam int EXP_SUM_W = 11;
  localparam int DIFF_W = EXP_W + 1;

  typedef logic signed [EXP_SUM_W-1:0] exp_sum_t;

  localparam exp_sum_t EXP_LOW = -128;
  localparam exp_sum_t EXP_HIGH = 127;

  // Despreading gain factor, round(2^14 / (G * Nss))
  function automatic logic [FACT_W-1:0] gain_factor(input logic [1:0] nsym_m1,
                                                    input logic [1:0] nss_m1);
    case ({
      nsym_m1, nss_m1
    })
      4'b00_00: gain_factor = 17'd16384;
      4'b01_00: gain_factor = 17'd32768;
      4'b01_01: gain_factor = 17'd16384;
      4'b10_00: gain_factor = 17'd49152;
      4'b10_01: gain_factor = 17'd21845;
      4'b10_10: gain_factor = 17'd10923;
      4'b11_00: gain_factor = 17'd65536;
      4'b11_01: gain_factor = 17'd32768;
      4'b11_10: gain_factor = 17'd21845;
      4'b11_11: gain_factor = 17'd16384;
      default:  gain_factor = '0;
    endcase
  endfunction

  function automatic logic [LEN_W-1:0] bitlen(input logic [PROD_W-1:0] value);
    bitlen = '0;
    for (int b = 0; b < PROD_W; b++) begin
      if (value[b]) bitlen = LEN_W'(b + 1);
    end
  endfunction

  logic [FACT_W-1:0] fact_r;

  always_ff @(posedge i_clk) begin
    fact_r <= gain_factor(i_nsym_m1, i_nss_m1);
  end

  // Issue one antenna per cycle
  logic             issue_r;
  logic [ANT_W-1:0] issue_ant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
      issue_ant_r <= '0;
    end else if (i_start) begin
      issue_r <= 1'b1;
      issue_ant_r <= '0;
    end else if (issue_r) begin
      issue_ant_r <= issue_ant_r + 1'b1;
      if (issue_ant_r == ANT_W'(NRX_MAX - 1)) issue_r <= 1'b0;
    end
  end

  // Stage valids, antenna numbers and flags
  localparam int STAGES = 6;

  logic [STAGES:1]            valid_r;
  logic [STAGES:1][ANT_W-1:0] ant_r;
  logic [STAGES:2]            no_tones_r;
  exp_t [STAGES:2]            emax_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], issue_r};
    end
  end

  always_ff @(posedge i_clk) begin
    ant_r[STAGES:2] <= ant_r[STAGES-1:1];
    no_tones_r[STAGES:3] <= no_tones_r[STAGES-1:2];
    emax_r[STAGES:3] <= emax_r[STAGES-1:2];
  end

  // Gather the links of the antenna
  float_t [NSS_MAX-1:0] sigma2_gather;
  logic   [NSS_MAX-1:0] present_gather;
  logic                 no_tones_gather;
  logic   [ LINK_W-1:0] link_base;
  logic   [ LINK_W-1:0] link;

  always_comb begin
    link_base = LINK_W'(issue_ant_r) * LINK_W'({1'b0, i_nss_m1} + 3'd1);
    no_tones_gather = 1'b0;
    for (int s = 0; s < NSS_MAX; s++) begin
      link = link_base + LINK_W'(s);
      sigma2_gather[s] = i_link_sigma2[link];
      present_gather[s] = s <= int'(i_nss_m1) && i_link_sigma2[link].mant != '0;
      if (s <= int'(i_nss_m1) && i_link_no_tones[link]) no_tones_gather = 1'b1;
    end
  end

  float_t [NSS_MAX-1:0] sigma2_1;
  logic   [NSS_MAX-1:0] present_1;
  logic                 no_tones_1;

  always_ff @(posedge i_clk) begin
    if (issue_r) begin
      ant_r[1]   <= issue_ant_r;
      sigma2_1   <= sigma2_gather;
      present_1  <= present_gather;
      no_tones_1 <= no_tones_gather;
    end
  end

  // Largest exponent
  float_t [NSS_MAX-1:0] sigma2_2;
  logic   [NSS_MAX-1:0] present_2;
  exp_t                 emax;
  logic                 found;

  always_comb begin
    emax  = '0;
    found = 1'b0;
    for (int s = 0; s < NSS_MAX; s++) begin
      if (present_1[s] && (!found || sigma2_1[s].exp > emax)) emax = sigma2_1[s].exp;
      if (present_1[s]) found = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      sigma2_2 <= sigma2_1;
      present_2 <= present_1;
      emax_r[2] <= emax;
      no_tones_r[2] <= no_tones_1;
    end
  end

  // Align to the largest exponent
  logic [NSS_MAX-1:0][MANT_W-1:0] aligned;
  logic [NSS_MAX-1:0][MANT_W-1:0] aligned_3;
  logic [ DIFF_W-1:0]             diff;

  always_comb begin
    for (int s = 0; s < NSS_MAX; s++) begin
      diff = DIFF_W'(emax_r[2]) - DIFF_W'(sigma2_2[s].exp);
      if (!present_2[s] || diff >= DIFF_W'(MANT_W)) begin
        aligned[s] = '0;
      end else begin
        aligned[s] = sigma2_2[s].mant >> diff;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) aligned_3 <= aligned;
  end

  // Sum
  logic [ACC_W-1:0] acc_4;

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      acc_4 <= ACC_W'(aligned_3[0]) + ACC_W'(aligned_3[1]) + ACC_W'(aligned_3[2]) +
          ACC_W'(aligned_3[3]);
    end
  end

  // Gain
  logic [PROD_W-1:0] prod_5;

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) prod_5 <= acc_4 * fact_r;
  end

  // Bit length
  logic [PROD_W-1:0] prod_6;
  logic [ LEN_W-1:0] len_6;

  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      prod_6 <= prod_5;
      len_6  <= bitlen(prod_5);
    end
  end

  // Normalize, scale and clamp
  logic     [PROD_W-1:0] mant_wide;
  exp_sum_t              exponent;
  float_t                noise;

  always_comb begin
    if (len_6 >= LEN_W'(MANT_W)) begin
      mant_wide = prod_6 >> (len_6 - LEN_W'(MANT_W));
    end else begin
      mant_wide = prod_6 << (LEN_W'(MANT_W) - len_6);
    end
    exponent = EXP_SUM_W'(emax_r[STAGES]) + EXP_SUM_W'(len_6) - EXP_SUM_W'(30) +
        EXP_SUM_W'(i_out_scale) * 2;

    if (ant_r[STAGES] > i_nrx_m1) begin
      noise = FLOAT_ZERO;
    end else if (no_tones_r[STAGES]) begin
      noise = FLOAT_MAX;
    end else if (prod_6 == '0 || exponent < EXP_LOW) begin
      noise = FLOAT_ZERO;
    end else if (exponent > EXP_HIGH) begin
      noise = FLOAT_MAX;
    end else begin
      noise = '{exp: exponent[EXP_W-1:0], mant: mant_wide[MANT_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_r[STAGES] && ant_r[STAGES] == ANT_W'(NRX_MAX - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_noise <= '0;
    end else if (valid_r[STAGES]) begin
      o_noise[ant_r[STAGES]] <= noise;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !issue_r && valid_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGES] && prod_6 != '0 |-> mant_wide[MANT_W-1] && mant_wide[PROD_W-1:MANT_W] == '0);
`endif

endmodule
