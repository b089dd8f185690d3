// Layout stand-ins for the transform engine's stages, used by tce_layout_xform
//
// Each stand-in has the module name, parameters and ports of the stage it
// replaces. Every input bit is sampled by a register and every output bit
// leaves from a register, so a path of the engine's own logic ends or starts
// at the stage boundary. What lies between the two registers is no model of
// the stage. It only carries every sampled bit to some output, so that
// synthesis keeps the engine's own logic in front of every input bit.

package tce_layout_xform_pkg;
  import tce_pkg::*;
  import tce_xform_pkg::*;

  localparam int MIX_SPAN = 8;

  // Each lane's bits XORed with the same bits rotated by eight. The engine's
  // input stage leaves four constant low bits and repeated sign bits in every
  // sample, and a plain copy would carry them through every stand-in, so the
  // stage bypass would lose those bits in synthesis. After the mix every bit
  // is a distinct function of the live bits, as a real stage's output is.
  function automatic xword_t mix(input xword_t value);
    xword_t result;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [XCPLX_W-1:0] bits;
      bits = value[lane];
      result[lane] = bits ^ {bits[MIX_SPAN-1:0], bits[XCPLX_W-1:MIX_SPAN]};
    end
    return result;
  endfunction

endpackage

module tce_xform_sdf
  import tce_pkg::*;
  import tce_xform_pkg::*;
  import tce_layout_xform_pkg::*;
#(
    parameter int DIST  = 32,
    parameter int STAGE = STAGE_D32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_valid,
    input elem_tag_t i_tag,
    input xword_t    i_data,

    output logic      o_valid,
    output elem_tag_t o_tag,
    output xword_t    o_data
);

  logic      valid_r;
  elem_tag_t tag_r;
  xword_t    data_r;

  // Inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r  <= i_tag;
    data_r <= i_data;
  end

  // Outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tag  <= tag_r;
    o_data <= mix(data_r);
  end

endmodule

module tce_xform_rotate
  import tce_pkg::*;
  import tce_xform_pkg::*;
  import tce_layout_xform_pkg::*;
#(
    parameter bit CROSS = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_valid,
    input elem_tag_t i_tag,
    input xword_t    i_data,

    output logic      o_valid,
    output elem_tag_t o_tag,
    output xword_t    o_data
);

  logic      valid_r;
  elem_tag_t tag_r;
  xword_t    data_r;

  // Inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r  <= i_tag;
    data_r <= i_data;
  end

  // Outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tag  <= tag_r;
    o_data <= mix(data_r);
  end

endmodule

module tce_xform_cross
  import tce_pkg::*;
  import tce_xform_pkg::*;
  import tce_layout_xform_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_valid,
    input elem_tag_t i_tag,
    input xword_t    i_data,

    output logic                o_valid,
    output logic   [WORD_W-1:0] o_pos,
    output xword_t              o_data
);

  logic      valid_r;
  elem_tag_t tag_r;
  xword_t    data_r;
  xword_t    folded;

  // Inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r  <= i_tag;
    data_r <= i_data;
  end

  // Limit and direction folded into lane 0
  always_comb begin
    folded = mix(data_r);
    folded[0].i[LIMIT_W:0] ^= {tag_r.limit, tag_r.inverse};
  end

  // Outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_pos  <= tag_r.pos;
    o_data <= folded;
  end

endmodule

module tce_xform_reorder
  import tce_pkg::*;
  import tce_xform_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_n_log,

    input logic                i_valid,
    input logic   [WORD_W-1:0] i_pos,
    input xword_t              i_data,

    input  xform_tag_t i_block_tag,
    output logic       o_block_start,

    output logic                    o_valid,
    output logic                    o_first,
    output logic                    o_last,
    output word_t                   o_data,
    output logic       [WORD_W-1:0] o_word,
    output xform_tag_t              o_tag,
    output exp_t                    o_exp,
    output logic                    o_busy
);

  localparam int HIGH_W = SAMPLE_W - MANT_W;

  logic       [       1:0] n_log_r;
  logic                    valid_r;
  logic       [WORD_W-1:0] pos_r;
  xword_t                  data_r;
  xform_tag_t              block_tag_r;

  // Inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    n_log_r     <= i_n_log;
    pos_r       <= i_pos;
    data_r      <= i_data;
    block_tag_r <= i_block_tag;
  end

  // Outputs. The upper bits of each sample are folded into its lower bits,
  // and the size into the exponent.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_block_start <= 1'b0;
      o_valid       <= 1'b0;
      o_first       <= 1'b0;
      o_last        <= 1'b0;
      o_busy        <= 1'b0;
    end else begin
      o_block_start <= valid_r && pos_r == '1;
      o_valid       <= valid_r;
      o_first       <= valid_r && pos_r == '0;
      o_last        <= valid_r && pos_r == '1;
      o_busy        <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_word <= pos_r;
    o_tag  <= block_tag_r;
    o_exp  <= block_tag_r.exponent ^ exp_t'(n_log_r);
    for (int lane = 0; lane < LANES; lane++) begin
      o_data[lane].i <= data_r[lane].i[MANT_W-1:0] ^ MANT_W'(data_r[lane].i[SAMPLE_W-1-:HIGH_W]);
      o_data[lane].q <= data_r[lane].q[MANT_W-1:0] ^ MANT_W'(data_r[lane].q[SAMPLE_W-1-:HIGH_W]);
    end
  end

endmodule
