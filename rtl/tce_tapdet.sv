module tce_tapdet
  import tce_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration of the PROCESS bank
    input cfg_t i_cfg,

    // Engine output, inverse blocks only are used
    input logic                    i_valid,
    input logic                    i_first,
    input logic                    i_last,
    input word_t                   i_data,
    input logic       [WORD_W-1:0] i_word,
    input xform_tag_t              i_tag,
    input exp_t                    i_exp,

    // Decision, a few cycles after the last tap
    output logic      o_decision_valid,
    output decision_t o_decision,

    // Noise of the link, within 18 cycles of the divider starting
    output logic   o_noise_valid,
    output noise_t o_noise,

    // Antenna noise variances at the end of a packet
    input  logic                         i_antenna_start,
    input  float_t      [   LINKS-1:0] i_link_sigma2,
    input  logic        [   LINKS-1:0] i_link_no_tones,
    output logic                         o_antenna_valid,
    output float_t      [ NRX_MAX-1:0] o_antenna_noise
);
endmodule
