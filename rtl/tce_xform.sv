module tce_xform
  import tce_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Size, held while the engine is busy
    input logic [1:0] i_n_log,

    // Input block, N/8 consecutive words, tag with the first word
    input logic       i_valid,
    input logic       i_first,
    input word_t      i_data,
    input xform_tag_t i_tag,

    // Output block in natural order from word i_tag.start_word, wrapping
    output logic                    o_valid,
    output logic                    o_first,
    output logic                    o_last,
    output word_t                   o_data,
    output logic       [WORD_W-1:0] o_word,
    output xform_tag_t              o_tag,
    output exp_t                    o_exp,

    // No transform in flight
    output logic o_idle
);
endmodule
