// Noise per tone and signal level of each inverse transform, as unsigned
// floating values. Both divider operands are normalized on the way in,
// requests wait in a small FIFO in front of the divider, and results leave in
// request order. The signal level needs no division, so it is formed on the
// way in and rides in the FIFO beside its request.
module tce_tapdet_noise
  import tce_pkg::*;
#(
    parameter int FIFO_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [3:0] i_log_tones,
    input logic [9:0] i_omega_count,

    input logic                   i_req_valid,
    input logic [     LINK_W-1:0] i_req_link,
    input logic [NOISE_SUM_W-1:0] i_req_snoise,
    input logic [NOISE_SUM_W-1:0] i_req_sin,
    input logic [    COUNT_W-1:0] i_req_known,
    input exp_t                   i_req_exp,

    output logic   o_noise_valid,
    output noise_t o_noise
);

  localparam int SN_W = 32;
  localparam int DN_W = 18;
  // Signal level is Sin / 16
  localparam int LEVEL_SHIFT = 4;
  localparam int QUOTIENT_W = 18;
  localparam int EXP_SUM_W = 11;
  localparam int LEN_W = 6;
  localparam int PTR_W = $clog2(FIFO_DEPTH);

  typedef logic signed [EXP_SUM_W-1:0] exp_sum_t;

  localparam exp_sum_t EXP_LOW = -128;
  localparam exp_sum_t EXP_HIGH = 127;

  typedef struct packed {
    logic [LINK_W-1:0] link;
    logic [SN_W-1:0]   sn;
    logic [DN_W-1:0]   dn;
    exp_sum_t          exp_part;
    logic              zero;
    float_t            level;
  } request_t;

  function automatic logic [LEN_W-1:0] bitlen(input logic [NOISE_SUM_W-1:0] value);
    bitlen = '0;
    for (int b = 0; b < NOISE_SUM_W; b++) begin
      if (value[b]) bitlen = LEN_W'(b + 1);
    end
  endfunction

  // Bit length and denominator
  logic                       valid_1;
  logic     [     LINK_W-1:0] link_1;
  logic     [NOISE_SUM_W-1:0] snoise_1;
  logic     [      LEN_W-1:0] len_sn_1;
  logic     [           19:0] dn_1;
  exp_sum_t                   exp_1;
  logic     [NOISE_SUM_W-1:0] sin_1;
  logic     [      LEN_W-1:0] len_sin_1;
  exp_sum_t                   level_exp_1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= i_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid) begin
      link_1 <= i_req_link;
      snoise_1 <= i_req_snoise;
      len_sn_1 <= bitlen(i_req_snoise);
      dn_1 <= i_omega_count * i_req_known;
      exp_1 <= EXP_SUM_W'(i_log_tones) * 2 + EXP_SUM_W'(i_req_exp) * 2 - EXP_SUM_W'(16);
      sin_1 <= i_req_sin;
      len_sin_1 <= bitlen(i_req_sin);
      level_exp_1 <= EXP_SUM_W'(i_req_exp) * 2 - EXP_SUM_W'(MANT_W + LEVEL_SHIFT);
    end
  end

  // Numerator to 32 bits
  logic                  valid_2;
  logic     [LINK_W-1:0] link_2;
  logic     [  SN_W-1:0] sn_2;
  logic                  zero_2;
  logic     [  DN_W-1:0] dn_2;
  logic     [ LEN_W-1:0] len_dn_2;
  exp_sum_t              exp_2;
  float_t                level_2;
  logic     [  SN_W-1:0] sn_norm;
  logic     [MANT_W-1:0] level_mant;
  exp_sum_t              level_exp;
  float_t                level;

  always_comb begin
    if (len_sn_1 > LEN_W'(SN_W)) begin
      sn_norm = SN_W'(snoise_1 >> (len_sn_1 - LEN_W'(SN_W)));
    end else begin
      sn_norm = SN_W'(snoise_1 << (LEN_W'(SN_W) - len_sn_1));
    end
  end

  // Signal level, Sin / 16 with the mantissa truncated to 16 bits
  always_comb begin
    if (len_sin_1 > LEN_W'(MANT_W)) begin
      level_mant = MANT_W'(sin_1 >> (len_sin_1 - LEN_W'(MANT_W)));
    end else begin
      level_mant = MANT_W'(sin_1 << (LEN_W'(MANT_W) - len_sin_1));
    end
    level_exp = level_exp_1 + EXP_SUM_W'(len_sin_1);

    if (len_sin_1 == '0 || level_exp < EXP_LOW) begin
      level = FLOAT_ZERO;
    end else if (level_exp > EXP_HIGH) begin
      level = FLOAT_MAX;
    end else begin
      level = '{exp: level_exp[EXP_W-1:0], mant: level_mant};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_1) begin
      link_2 <= link_1;
      sn_2 <= sn_norm;
      zero_2 <= len_sn_1 == '0;
      dn_2 <= dn_1[DN_W-1:0];
      len_dn_2 <= bitlen(NOISE_SUM_W'(dn_1));
      exp_2 <= exp_1 + EXP_SUM_W'(len_sn_1);
      level_2 <= level;
    end
  end

  // Denominator to 18 bits
  logic     push;
  request_t push_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push <= 1'b0;
    end else begin
      push <= valid_2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_2) begin
      push_entry.link <= link_2;
      push_entry.sn <= sn_2;
      push_entry.dn <= dn_2 << (LEN_W'(DN_W) - len_dn_2);
      push_entry.exp_part <= exp_2 - EXP_SUM_W'(len_dn_2);
      push_entry.zero <= zero_2;
      push_entry.level <= level_2;
    end
  end

  // Request queue
  request_t [FIFO_DEPTH-1:0] fifo_r;
  logic     [     PTR_W-1:0] wr_ptr_r;
  logic     [     PTR_W-1:0] rd_ptr_r;
  logic     [       PTR_W:0] count_r;
  logic                      pop;
  logic                      div_busy;
  logic                      div_done;
  logic     [QUOTIENT_W-1:0] quotient;

  assign pop = count_r != '0 && !div_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      count_r <= count_r + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) fifo_r[wr_ptr_r] <= push_entry;
  end

  // Division
  request_t              head;
  logic     [LINK_W-1:0] current_link_r;
  exp_sum_t              current_exp_r;
  logic                  current_zero_r;
  float_t                current_level_r;

  assign head = fifo_r[rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (pop) begin
      current_link_r  <= head.link;
      current_exp_r   <= head.exp_part;
      current_zero_r  <= head.zero;
      current_level_r <= head.level;
    end
  end

  tce_tapdet_div #(
      .DIVIDEND_W(SN_W + 2),
      .DIVISOR_W (DN_W),
      .QUOTIENT_W(QUOTIENT_W)
  ) u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (pop),
      .i_dividend({head.sn, 2'b00}),
      .i_divisor (head.dn),
      .o_busy    (div_busy),
      .o_done    (div_done),
      .o_quotient(quotient)
  );

  // Mantissa, exponent and clamps
  logic     [MANT_W-1:0] mant;
  exp_sum_t              exponent;
  float_t                sigma2;

  always_comb begin
    if (quotient[MANT_W]) begin
      mant = quotient[MANT_W:1];
      exponent = current_exp_r + EXP_SUM_W'(1);
    end else begin
      mant = quotient[MANT_W-1:0];
      exponent = current_exp_r;
    end

    if (current_zero_r || exponent < EXP_LOW) begin
      sigma2 = FLOAT_ZERO;
    end else if (exponent > EXP_HIGH) begin
      sigma2 = FLOAT_MAX;
    end else begin
      sigma2 = '{exp: exponent[EXP_W-1:0], mant: mant};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_noise_valid <= 1'b0;
    end else begin
      o_noise_valid <= div_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (div_done) begin
      o_noise.link   <= current_link_r;
      o_noise.sigma2 <= sigma2;
      o_noise.level  <= current_level_r;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (PTR_W + 1)'(FIFO_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> count_r < (PTR_W + 1)'(FIFO_DEPTH) || pop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_1 |-> dn_1 != '0 && dn_1 < 20'(1 << DN_W));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      div_done && !current_zero_r |->
      quotient >= QUOTIENT_W'(1 << (MANT_W - 1)) && quotient < QUOTIENT_W'(1 << (MANT_W + 1)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_2 |-> level_2.mant == '0 ? level_2.exp == '0 : level_2.mant[MANT_W-1]);
`endif

endmodule
