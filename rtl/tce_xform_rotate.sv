// General twiddle multiply on all eight lanes, three cycles
//
// The lane twiddle (CROSS = 0) rotates every lane by the same W64 constant,
// picked from the word position. The cross-lane twiddle (CROSS = 1) rotates
// lane j by W512^(j m), with m the bit-reversed word position, and leaves
// lane 0 alone. Coefficients and data are registered before the multiply and
// the products after it.
module tce_xform_rotate
  import tce_pkg::*;
  import tce_xform_pkg::*;
  import tce_twiddle_pkg::*;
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

  localparam int PRODUCT_W = SAMPLE_W + TWIDDLE_W;
  localparam int TOTAL_W = PRODUCT_W + 1;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TOTAL_W-1:0] total_t;

  localparam total_t ROUND_HALF = total_t'(1) <<< (TWIDDLE_FRAC - 1);

  xword_t                 data_r;
  logic      [       2:0] valid_r;
  elem_tag_t [       2:0] tag_r;

  logic      [WORD_W-1:0] lane_index;
  logic      [WORD_W-1:0] cross_index;

  // Table index
  always_comb begin
    logic [2:0] inner;
    logic [2:0] outer;
    logic [5:0] product;
    inner       = i_tag.pos[2:0];
    outer       = 3'(reverse_word(i_tag.pos));
    product     = 6'(inner) * 6'(outer);
    lane_index  = product;
    cross_index = reverse_word(i_tag.pos);
  end

  always_ff @(posedge i_clk) begin
    data_r <= i_data;
  end

  // Valid and tag alongside
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= {tag_r[1:0], i_tag};
  end

  assign o_valid = valid_r[2];
  assign o_tag   = tag_r[2];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    if (CROSS && lane == 0) begin : g_pass
      xcplx_t pass_r;
      always_ff @(posedge i_clk) begin
        pass_r       <= data_r[lane];
        o_data[lane] <= pass_r;
      end
    end else begin : g_multiply
      twiddle_t coef_r;
      product_t ic_r;
      product_t qs_r;
      product_t is_r;
      product_t qc_r;

      always_ff @(posedge i_clk) begin
        coef_r <= CROSS ? CROSS_TWIDDLE[lane][cross_index] : LANE_TWIDDLE[lane_index];
      end

      // Multiply
      always_ff @(posedge i_clk) begin
        ic_r <= product_t'(data_r[lane].i) * product_t'(coef_r.cos);
        qs_r <= product_t'(data_r[lane].q) * product_t'(coef_r.sin);
        is_r <= product_t'(data_r[lane].i) * product_t'(coef_r.sin);
        qc_r <= product_t'(data_r[lane].q) * product_t'(coef_r.cos);
      end

      // Sum, round and saturate
      always_ff @(posedge i_clk) begin
        o_data[lane].i <= saturate(
            wide_t'((total_t'(ic_r) - total_t'(qs_r) + ROUND_HALF) >>> TWIDDLE_FRAC)
        );
        o_data[lane].q <= saturate(
            wide_t'((total_t'(is_r) + total_t'(qc_r) + ROUND_HALF) >>> TWIDDLE_FRAC)
        );
      end
    end
  end

endmodule
