// Radix-8 butterfly across the eight lanes, then the inverse conjugate
//
// Each word holds A_0[k1] .. A_7[k1], and the three radix-2 stages run
// across lanes with W8 rotations after the first and -j after the second.
// The result leaves with lane k2 holding X[k1 + M k2].
module tce_xform_cross
  import tce_pkg::*;
  import tce_xform_pkg::*;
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

  localparam int LATENCY = 8;

  // Cycle after the input at which each step's register is loaded
  localparam int AT_SPAN4 = 4;
  localparam int AT_SPAN2 = 6;

  logic      [LATENCY-1:0] valid_sr;
  elem_tag_t [LATENCY-1:0] tag_sr;

  xword_t                  span8_r;
  xword_t                  rotated;
  xword_t                  span4_r;
  xword_t                  span4_turned_r;
  xword_t                  span2_r;

  // Valid and tag alongside
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_sr <= '0;
    end else begin
      valid_sr <= {valid_sr[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_sr <= {tag_sr[LATENCY-2:0], i_tag};
  end

  // Span 8
  always_ff @(posedge i_clk) begin
    logic halve;
    halve = STAGE_X4 < int'(i_tag.limit);
    for (int t = 0; t < 4; t++) begin
      span8_r[t]   <= bfly_sum(i_data[t], i_data[t+4], halve);
      span8_r[t+4] <= bfly_diff(i_data[t], i_data[t+4], halve);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_w8
    tce_xform_w8 u_w8 (
        .i_clk (i_clk),
        .i_data(span8_r[lane]),
        .i_turn(lane >= 4 ? 2'(lane - 4) : 2'd0),
        .o_data(rotated[lane])
    );
  end

  // Span 4
  always_ff @(posedge i_clk) begin
    logic halve;
    halve = STAGE_X2 < int'(tag_sr[AT_SPAN4-1].limit);
    for (int base = 0; base < LANES; base += 4) begin
      for (int t = 0; t < 2; t++) begin
        span4_r[base+t]   <= bfly_sum(rotated[base+t], rotated[base+t+2], halve);
        span4_r[base+t+2] <= bfly_diff(rotated[base+t], rotated[base+t+2], halve);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      span4_turned_r[lane] <= (lane % 4 == 3) ? times_minus_j(span4_r[lane]) : span4_r[lane];
    end
  end

  // Span 2
  always_ff @(posedge i_clk) begin
    logic halve;
    halve = STAGE_X1 < int'(tag_sr[AT_SPAN2-1].limit);
    for (int base = 0; base < LANES; base += 2) begin
      span2_r[base]   <= bfly_sum(span4_turned_r[base], span4_turned_r[base+1], halve);
      span2_r[base+1] <= bfly_diff(span4_turned_r[base], span4_turned_r[base+1], halve);
    end
  end

  // Natural order and conjugate
  always_ff @(posedge i_clk) begin
    logic [2:0] source;
    for (int k2 = 0; k2 < LANES; k2++) begin
      source = {k2[0], k2[1], k2[2]};
      o_data[k2] <= tag_sr[LATENCY-2].inverse ? conjugate(span2_r[source]) : span2_r[source];
    end
  end

  assign o_valid = valid_sr[LATENCY-1];
  assign o_pos   = tag_sr[LATENCY-1].pos;

endmodule
