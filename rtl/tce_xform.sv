// Transform engine: 8-lane pipelined FFT and IFFT of 64 to 512 points
//
// Lane j carries the stride-8 sequence x[8c + j], which every lane transforms
// with its own chain of single-path delay-feedback stages (M = N/8 points,
// smaller N enter further down the chain). A twiddle per lane and a radix-8
// butterfly across the lanes finish the N-point transform, and a reorder
// buffer returns the block in natural order with one block exponent.
module tce_xform
  import tce_pkg::*;
  import tce_xform_pkg::*;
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

  localparam int LIMIT_MAX = STAGES_MAX;
  localparam int BLOCKS_MAX = 8;
  localparam int BLOCK_PTR_W = $clog2(BLOCKS_MAX);

  typedef logic [BLOCK_PTR_W:0] block_count_t;

  logic         [            1:0] n_log;
  logic         [            1:0] n_log_r;
  logic         [     WORD_W-1:0] words_mask;

  // Input stage
  logic                           in_block_r;
  logic         [     WORD_W-1:0] next_pos_r;
  logic         [    LIMIT_W-1:0] block_limit_r;
  logic                           block_inverse_r;
  logic         [    LIMIT_W-1:0] first_limit;
  logic                           in_valid_r;
  elem_tag_t                      in_tag_r;
  xword_t                         in_data_r;

  // Tags of the blocks in flight
  xform_tag_t                     block_fifo          [BLOCKS_MAX];
  logic         [BLOCK_PTR_W-1:0] fifo_write_r;
  logic         [BLOCK_PTR_W-1:0] fifo_read_r;
  block_count_t                   fifo_count_r;
  logic                           fifo_push;
  logic                           fifo_pop;

  // Stage links
  logic                           d32_valid;
  elem_tag_t                      d32_tag;
  xword_t                         d32_data;
  logic                           d16_in_valid;
  elem_tag_t                      d16_in_tag;
  xword_t                         d16_in_data;
  logic                           d16_valid;
  elem_tag_t                      d16_tag;
  xword_t                         d16_data;
  logic                           d8_in_valid;
  elem_tag_t                      d8_in_tag;
  xword_t                         d8_in_data;
  logic                           d8_valid;
  elem_tag_t                      d8_tag;
  xword_t                         d8_data;
  logic                           lane_twiddle_valid;
  elem_tag_t                      lane_twiddle_tag;
  xword_t                         lane_twiddle_data;
  logic                           d4_in_valid;
  elem_tag_t                      d4_in_tag;
  xword_t                         d4_in_data;
  logic                           d4_valid;
  elem_tag_t                      d4_tag;
  xword_t                         d4_data;
  logic                           d2_valid;
  elem_tag_t                      d2_tag;
  xword_t                         d2_data;
  logic                           d1_valid;
  elem_tag_t                      d1_tag;
  xword_t                         d1_data;
  logic                           cross_twiddle_valid;
  elem_tag_t                      cross_twiddle_tag;
  xword_t                         cross_twiddle_data;
  logic                           cross_valid;
  logic         [     WORD_W-1:0] cross_pos;
  xword_t                         cross_data;
  logic                           reorder_busy;

  // Size, sampled while idle
  assign n_log      = o_idle ? i_n_log : n_log_r;
  assign words_mask = WORD_W'((8 << n_log) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_log_r <= '0;
    end else begin
      n_log_r <= n_log;
    end
  end

  // Input words
  always_comb begin
    logic [LIMIT_W:0] limit;
    limit = (LIMIT_W + 1)'(i_tag.halve) + (LIMIT_W + 1)'(3) - (LIMIT_W + 1)'(n_log);
    first_limit = (limit > (LIMIT_W + 1)'(LIMIT_MAX)) ? LIMIT_W'(LIMIT_MAX) : LIMIT_W'(limit);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r      <= 1'b0;
      in_block_r      <= 1'b0;
      next_pos_r      <= '0;
      block_limit_r   <= '0;
      block_inverse_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      if (i_valid) begin
        in_block_r <= (i_first ? '0 : next_pos_r) != words_mask;
        next_pos_r <= (i_first ? '0 : next_pos_r) + 1'b1;
        if (i_first) begin
          block_limit_r   <= first_limit;
          block_inverse_r <= i_tag.inverse;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic inverse;
    inverse = i_first ? i_tag.inverse : block_inverse_r;
    in_tag_r.pos     <= i_first ? '0 : next_pos_r;
    in_tag_r.limit   <= i_first ? first_limit : block_limit_r;
    in_tag_r.inverse <= inverse;
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [MANT_W:0] q;
      q = inverse ? -(MANT_W + 1)'(i_data[lane].q) : (MANT_W + 1)'(i_data[lane].q);
      in_data_r[lane].i <= sample_t'(i_data[lane].i) <<< INPUT_SCALE;
      in_data_r[lane].q <= sample_t'(q) <<< INPUT_SCALE;
    end
  end

  // Block tags
  assign fifo_push = i_valid && i_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_write_r <= '0;
      fifo_read_r  <= '0;
      fifo_count_r <= '0;
    end else begin
      fifo_write_r <= fifo_write_r + BLOCK_PTR_W'(fifo_push);
      fifo_read_r  <= fifo_read_r + BLOCK_PTR_W'(fifo_pop);
      fifo_count_r <= fifo_count_r + block_count_t'(fifo_push) - block_count_t'(fifo_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      block_fifo[fifo_write_r] <= i_tag;
    end
  end

  // Lane transforms, leading stages bypassed for smaller N
  tce_xform_sdf #(
      .DIST (32),
      .STAGE(STAGE_D32)
  ) u_d32 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r && n_log_r == 2'd3),
      .i_tag  (in_tag_r),
      .i_data (in_data_r),
      .o_valid(d32_valid),
      .o_tag  (d32_tag),
      .o_data (d32_data)
  );

  assign d16_in_valid = (n_log_r == 2'd3) ? d32_valid : in_valid_r && n_log_r == 2'd2;
  assign d16_in_tag   = (n_log_r == 2'd3) ? d32_tag : in_tag_r;
  assign d16_in_data  = (n_log_r == 2'd3) ? d32_data : in_data_r;

  tce_xform_sdf #(
      .DIST (16),
      .STAGE(STAGE_D16)
  ) u_d16 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(d16_in_valid),
      .i_tag  (d16_in_tag),
      .i_data (d16_in_data),
      .o_valid(d16_valid),
      .o_tag  (d16_tag),
      .o_data (d16_data)
  );

  assign d8_in_valid = (n_log_r >= 2'd2) ? d16_valid : in_valid_r && n_log_r == 2'd1;
  assign d8_in_tag   = (n_log_r >= 2'd2) ? d16_tag : in_tag_r;
  assign d8_in_data  = (n_log_r >= 2'd2) ? d16_data : in_data_r;

  tce_xform_sdf #(
      .DIST (8),
      .STAGE(STAGE_D8)
  ) u_d8 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(d8_in_valid),
      .i_tag  (d8_in_tag),
      .i_data (d8_in_data),
      .o_valid(d8_valid),
      .o_tag  (d8_tag),
      .o_data (d8_data)
  );

  tce_xform_rotate #(
      .CROSS(1'b0)
  ) u_lane_twiddle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(d8_valid && n_log_r != 2'd0),
      .i_tag  (d8_tag),
      .i_data (d8_data),
      .o_valid(lane_twiddle_valid),
      .o_tag  (lane_twiddle_tag),
      .o_data (lane_twiddle_data)
  );

  assign d4_in_valid = (n_log_r != 2'd0) ? lane_twiddle_valid : in_valid_r;
  assign d4_in_tag   = (n_log_r != 2'd0) ? lane_twiddle_tag : in_tag_r;
  assign d4_in_data  = (n_log_r != 2'd0) ? lane_twiddle_data : in_data_r;

  tce_xform_sdf #(
      .DIST (4),
      .STAGE(STAGE_D4)
  ) u_d4 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(d4_in_valid),
      .i_tag  (d4_in_tag),
      .i_data (d4_in_data),
      .o_valid(d4_valid),
      .o_tag  (d4_tag),
      .o_data (d4_data)
  );

  tce_xform_sdf #(
      .DIST (2),
      .STAGE(STAGE_D2)
  ) u_d2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(d4_valid),
      .i_tag  (d4_tag),
      .i_data (d4_data),
      .o_valid(d2_valid),
      .o_tag  (d2_tag),
      .o_data (d2_data)
  );

  tce_xform_sdf #(
      .DIST (1),
      .STAGE(STAGE_D1)
  ) u_d1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(d2_valid),
      .i_tag  (d2_tag),
      .i_data (d2_data),
      .o_valid(d1_valid),
      .o_tag  (d1_tag),
      .o_data (d1_data)
  );

  // Across the lanes
  tce_xform_rotate #(
      .CROSS(1'b1)
  ) u_cross_twiddle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(d1_valid),
      .i_tag  (d1_tag),
      .i_data (d1_data),
      .o_valid(cross_twiddle_valid),
      .o_tag  (cross_twiddle_tag),
      .o_data (cross_twiddle_data)
  );

  tce_xform_cross u_cross (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cross_twiddle_valid),
      .i_tag  (cross_twiddle_tag),
      .i_data (cross_twiddle_data),
      .o_valid(cross_valid),
      .o_pos  (cross_pos),
      .o_data (cross_data)
  );

  // Natural order and renormalization
  tce_xform_reorder u_reorder (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_n_log      (n_log_r),
      .i_valid      (cross_valid),
      .i_pos        (cross_pos),
      .i_data       (cross_data),
      .i_block_tag  (block_fifo[fifo_read_r]),
      .o_block_start(fifo_pop),
      .o_valid      (o_valid),
      .o_first      (o_first),
      .o_last       (o_last),
      .o_data       (o_data),
      .o_word       (o_word),
      .o_tag        (o_tag),
      .o_exp        (o_exp),
      .o_busy       (reorder_busy)
  );

  assign o_idle = fifo_count_r == '0 && !reorder_busy;

  // Assertions

  // A block starts only after the previous one is complete
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_first |-> !in_block_r);

  // Words of a block are consecutive
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_block_r |-> i_valid && !i_first);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_first |-> in_block_r);

  // Size held while busy
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_idle |-> i_n_log == n_log_r);

  // Tag queue never overflows or underflows
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_push |-> fifo_count_r < block_count_t'(BLOCKS_MAX) || fifo_pop);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_pop |-> fifo_count_r != '0);

  // Output block length
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_first |-> o_word == (o_tag.start_word & words_mask));

  // Block exponents in range, so the 8-bit sums never wrap
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_first |->
      i_tag.exponent >= exp_t'(EXP_TAP_MIN) && i_tag.exponent <= exp_t'(EXP_TAP_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_first |-> o_exp >= exp_t'(EXP_ENGINE_MIN) && o_exp <= exp_t'(EXP_EST_MAX));

`ifndef SYNTHESIS
  // Contracts of the sequencer proof. Blocks leave whole and in order, each
  // starting at most 2 N/8 + 32 cycles after its first input word and not
  // before its last one, and the engine is idle once every block has left.
  localparam int ORDER_CHECK = 16;
  int unsigned words;
  int unsigned cycle_r;
  int unsigned block_in_r;
  int unsigned block_out_r;
  int unsigned block_done_r;
  int unsigned out_left_r;
  int unsigned start_cycle_r[ORDER_CHECK];
  logic [LINK_W:0] block_order_r[ORDER_CHECK];

  assign words = 8 << n_log;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 0;
      block_in_r <= 0;
      block_out_r <= 0;
      block_done_r <= 0;
      out_left_r <= 0;
    end else begin
      cycle_r <= cycle_r + 1;
      if (i_valid && i_first) begin
        start_cycle_r[block_in_r%ORDER_CHECK] <= cycle_r;
        block_order_r[block_in_r%ORDER_CHECK] <= {i_tag.inverse, i_tag.link};
        block_in_r <= block_in_r + 1;
      end
      if (o_valid && o_first) begin
        block_out_r <= block_out_r + 1;
        out_left_r  <= words - 1;
      end else if (o_valid) begin
        out_left_r <= out_left_r - 1;
      end
      if (o_valid && o_last) block_done_r <= block_done_r + 1;
    end
  end

  a_block_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_first |-> block_out_r < block_in_r &&
      block_order_r[block_out_r%ORDER_CHECK] == {o_tag.inverse, o_tag.link} &&
      cycle_r - start_cycle_r[block_out_r%ORDER_CHECK] >= words);
  a_block_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_out_r < block_in_r |->
      cycle_r - start_cycle_r[block_out_r%ORDER_CHECK] <= 2 * words + 32);
  a_block_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_left_r != 0 |-> o_valid && !o_first);
  a_block_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !o_first |-> out_left_r != 0);
  a_block_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_last == ((o_first ? words : out_left_r) == 1));
  a_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_done_r == block_in_r && !(i_valid && i_first) && !$past(
      o_valid
  ) |-> o_idle);
  a_order_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_in_r - block_out_r <= ORDER_CHECK);
`endif

endmodule
