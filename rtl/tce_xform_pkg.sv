// Internal types and arithmetic of the transform engine
package tce_xform_pkg;
  import tce_pkg::*;

  // Widths
  localparam int SAMPLE_W = 22;
  localparam int SAT_IN_W = 40;
  localparam int LIMIT_W = 4;
  localparam int SHIFT_W = 5;
  localparam int INPUT_SCALE = 4;
  localparam int ROUND_FRAC = 14;

  // W8 rotation, cos(pi/4) at 14 fraction bits
  localparam int W8_CONST = 11585;

  // Stage numbers as seen by the longest transform (N = 512)
  localparam int STAGE_D32 = 0;
  localparam int STAGE_D16 = 1;
  localparam int STAGE_D8 = 2;
  localparam int STAGE_D4 = 3;
  localparam int STAGE_D2 = 4;
  localparam int STAGE_D1 = 5;
  localparam int STAGE_X4 = 6;
  localparam int STAGE_X2 = 7;
  localparam int STAGE_X1 = 8;
  localparam int STAGES_MAX = 9;

  typedef logic signed [SAMPLE_W-1:0] sample_t;

  typedef struct packed {
    sample_t q;
    sample_t i;
  } xcplx_t;

  typedef xcplx_t [LANES-1:0] xword_t;

  localparam int XCPLX_W = $bits(xcplx_t);

  // Carried with every word through the pipeline
  typedef struct packed {
    logic [WORD_W-1:0]  pos;
    logic [LIMIT_W-1:0] limit;
    logic               inverse;
  } elem_tag_t;

  localparam int ELEM_TAG_W = $bits(elem_tag_t);

  localparam sample_t SAMPLE_MAX = sample_t'((1 << (SAMPLE_W - 1)) - 1);
  localparam sample_t SAMPLE_MIN = sample_t'(-(1 << (SAMPLE_W - 1)));

  typedef logic signed [SAT_IN_W-1:0] wide_t;

  function automatic sample_t saturate(input wide_t value);
    logic [SAT_IN_W-SAMPLE_W:0] upper;
    upper = value[SAT_IN_W-1:SAMPLE_W-1];
    if (&upper || ~|upper) begin
      return value[SAMPLE_W-1:0];
    end
    return value[SAT_IN_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
  endfunction

  function automatic sample_t negate(input sample_t value);
    return saturate(-wide_t'(value));
  endfunction

  function automatic xcplx_t times_minus_j(input xcplx_t value);
    return '{q: negate(value.i), i: value.q};
  endfunction

  function automatic xcplx_t conjugate(input xcplx_t value);
    return '{q: negate(value.q), i: value.i};
  endfunction

  typedef logic signed [SAMPLE_W:0] sum_t;

  // One butterfly output, with rnd(., 1) when the stage halves
  function automatic sample_t bfly_part(input sum_t total, input logic halve);
    return halve ? sample_t'((total + sum_t'(1)) >>> 1) : saturate(wide_t'(total));
  endfunction

  function automatic xcplx_t bfly_sum(input xcplx_t a, input xcplx_t b, input logic halve);
    return
    '{
        q: bfly_part(sum_t'(a.q) + sum_t'(b.q), halve),
        i: bfly_part(sum_t'(a.i) + sum_t'(b.i), halve)
    }
    ;
  endfunction

  function automatic xcplx_t bfly_diff(input xcplx_t a, input xcplx_t b, input logic halve);
    return
    '{
        q: bfly_part(sum_t'(a.q) - sum_t'(b.q), halve),
        i: bfly_part(sum_t'(a.i) - sum_t'(b.i), halve)
    }
    ;
  endfunction

  function automatic logic [WORD_W-1:0] reverse_word(input logic [WORD_W-1:0] value);
    logic [WORD_W-1:0] result;
    for (int b = 0; b < WORD_W; b++) begin
      result[b] = value[WORD_W-1-b];
    end
    return result;
  endfunction

endpackage
