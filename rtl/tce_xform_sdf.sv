// Single-path delay-feedback radix-2 stage on all eight lanes
//
// The first DIST words of each 2*DIST group wait in the delay line and meet
// the next DIST words in the butterfly. Sums leave at once and differences go
// back into the line, to leave with their twiddle while the next group fills
// it. The line shifts every cycle with the valid and tag bits beside the data,
// so each word leaves DIST + 1 cycles after it came in and gaps between blocks
// need no control.
module tce_xform_sdf
  import tce_pkg::*;
  import tce_xform_pkg::*;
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

  localparam int LOG_DIST = $clog2(DIST);
  localparam int GROUP_SHIFT = (DIST >= 8) ? 3 : 0;
  localparam int TURN_SPAN = DIST >> GROUP_SHIFT;
  localparam bit USE_W8 = TURN_SPAN == 4;
  localparam bit USE_NEG_J = TURN_SPAN == 2;
  localparam bit USE_RF = DIST >= 16;
  localparam int W8_LATENCY = 3;
  localparam int STORE_LATENCY = USE_W8 ? DIST - W8_LATENCY : DIST;

  logic                 mode;
  logic                 halve;
  xword_t               sum;
  xword_t               diff;
  xword_t               delay_in;

  xword_t               store_out;
  elem_tag_t            store_out_tag;
  xword_t               delay_out;
  elem_tag_t            delay_out_tag;
  logic                 delay_out_valid;
  logic      [DIST-1:0] valid_sr;

  // Butterfly
  assign mode  = i_valid && i_tag.pos[LOG_DIST];
  assign halve = STAGE < int'(i_tag.limit);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sum[lane]  = bfly_sum(delay_out[lane], i_data[lane], halve);
      diff[lane] = bfly_diff(delay_out[lane], i_data[lane], halve);
    end
  end

  assign delay_in = mode ? diff : i_data;

  // Valid bits of the delay line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_sr <= '0;
    end else begin
      valid_sr <= DIST'({valid_sr, i_valid});
    end
  end

  assign delay_out_valid = valid_sr[DIST-1];

  // Storage
  if (USE_RF) begin : g_rf
    localparam int READ_AHEAD = STORE_LATENCY - 2;

    if (READ_AHEAD < 1 || READ_AHEAD >= DIST) begin : g_bad_depth
      $error("tce_xform_sdf: read would meet the write address");
    end

    logic      [  LOG_DIST-1:0] count_r;
    logic      [  LOG_DIST-1:0] read_addr;
    xword_t                     read_data;
    logic      [ELEM_TAG_W-1:0] read_tag;
    xword_t                     store_r;
    elem_tag_t                  store_tag_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r <= '0;
      end else begin
        count_r <= count_r + 1'b1;
      end
    end

    // A word written at count c is read when the count reaches c + READ_AHEAD
    assign read_addr = count_r - LOG_DIST'(READ_AHEAD);

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      tce_rf_2p #(
          .DEPTH(DIST),
          .WIDTH(XCPLX_W)
      ) u_line (
          .i_clk  (i_clk),
          .i_we   (1'b1),
          .i_waddr(count_r),
          .i_wdata(delay_in[lane]),
          .i_re   (1'b1),
          .i_raddr(read_addr),
          .o_rdata(read_data[lane])
      );
    end

    tce_rf_2p #(
        .DEPTH(DIST),
        .WIDTH(ELEM_TAG_W)
    ) u_tag_line (
        .i_clk  (i_clk),
        .i_we   (1'b1),
        .i_waddr(count_r),
        .i_wdata(i_tag),
        .i_re   (1'b1),
        .i_raddr(read_addr),
        .o_rdata(read_tag)
    );

    always_ff @(posedge i_clk) begin
      store_r     <= read_data;
      store_tag_r <= read_tag;
    end

    assign store_out     = store_r;
    assign store_out_tag = store_tag_r;
  end else begin : g_flops
    xword_t    store_sr    [STORE_LATENCY];
    elem_tag_t store_tag_sr[STORE_LATENCY];

    always_ff @(posedge i_clk) begin
      store_sr[0]     <= delay_in;
      store_tag_sr[0] <= i_tag;
      for (int k = 1; k < STORE_LATENCY; k++) begin
        store_sr[k]     <= store_sr[k-1];
        store_tag_sr[k] <= store_tag_sr[k-1];
      end
    end

    assign store_out     = store_sr[STORE_LATENCY-1];
    assign store_out_tag = store_tag_sr[STORE_LATENCY-1];
  end

  // W8 rotation inside the loop
  if (USE_W8) begin : g_w8
    logic      [           1:0] turn;
    elem_tag_t [W8_LATENCY-1:0] tag_sr;

    assign turn = store_out_tag.pos[LOG_DIST] ? store_out_tag.pos[GROUP_SHIFT+:2] : 2'd0;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      tce_xform_w8 u_w8 (
          .i_clk (i_clk),
          .i_data(store_out[lane]),
          .i_turn(turn),
          .o_data(delay_out[lane])
      );
    end

    always_ff @(posedge i_clk) begin
      tag_sr <= {tag_sr[W8_LATENCY-2:0], store_out_tag};
    end

    assign delay_out_tag = tag_sr[W8_LATENCY-1];
  end else begin : g_no_w8
    assign delay_out     = store_out;
    assign delay_out_tag = store_out_tag;
  end

  // Output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= delay_out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tag <= delay_out_tag;
    if (mode) begin
      o_data <= sum;
    end else if (USE_NEG_J && delay_out_tag.pos[LOG_DIST] && delay_out_tag.pos[GROUP_SHIFT]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        o_data[lane] <= times_minus_j(delay_out[lane]);
      end
    end else begin
      o_data <= delay_out;
    end
  end

  // Assertions

  // A second-half word always meets its partner from the same block
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode |-> delay_out_valid && delay_out_tag.pos == i_tag.pos - WORD_W'(DIST));

  // A first-half word never leaves the line unpaired
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      delay_out_valid && !delay_out_tag.pos[LOG_DIST] |-> mode);

endmodule
