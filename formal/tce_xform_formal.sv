// Formal harness for the engine contract of the sequencer proof
//
// The refill side sends whole blocks of N/8 consecutive words at one size N,
// with the tag on the first word, as the engine's own input rules ask. Sample
// data and tags are free. The harness watches one block, chosen freely when
// its first word enters, and checks that it is the next to leave once every
// older block has left, with its own tag, whole, and within the latency.
module tce_xform_formal
  import tce_pkg::*;
#(
    parameter int N_LOG = 0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_valid,
    input logic       i_first,
    input word_t      i_data,
    input xform_tag_t i_tag,
    input logic       i_watch
);

  localparam int WORDS = 8 << N_LOG;
  localparam int LATENCY_MAX = 2 * WORDS + 32;
  localparam int COUNT_W = 4;
  localparam int AGE_W = 8;

  logic                    out_valid;
  logic                    out_first;
  logic                    out_last;
  word_t                   out_data;
  logic       [WORD_W-1:0] out_word;
  xform_tag_t              out_tag;
  exp_t                    out_exp;
  logic                    idle;

  tce_xform u_xform (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_n_log(2'(N_LOG)),
      .i_valid(i_valid),
      .i_first(i_first),
      .i_data (i_data),
      .i_tag  (i_tag),
      .o_valid(out_valid),
      .o_first(out_first),
      .o_last (out_last),
      .o_data (out_data),
      .o_word (out_word),
      .o_tag  (out_tag),
      .o_exp  (out_exp),
      .o_idle (idle)
  );

  // Reset in the first cycle
  logic started;

  tce_formal_start u_start (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_started(started)
  );

  // Input blocks, N/8 consecutive words
  logic [WORD_W:0] in_left_r;

  always_comb begin
    if (i_rst_n) begin
      if (in_left_r != '0) begin
        assume (i_valid && !i_first);
      end else begin
        assume (!i_valid || i_first);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_left_r <= '0;
    end else if (i_valid) begin
      in_left_r <= i_first ? (WORD_W + 1)'(WORDS - 1) : in_left_r - 1'b1;
    end
  end

  // Blocks in flight, counted from the first input word to the first output word
  logic [COUNT_W-1:0] flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_r + COUNT_W'(i_valid && i_first) - COUNT_W'(out_valid && out_first);
    end
  end

  // Output blocks whole
  logic [WORD_W:0] out_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_left_r <= '0;
    end else if (out_valid) begin
      out_left_r <= out_first ? (WORD_W + 1)'(WORDS - 1) : out_left_r - 1'b1;
    end
  end

  // Watched block
  logic               watch_r;
  logic [COUNT_W-1:0] watch_ahead_r;
  logic [ LINK_W-1:0] watch_link_r;
  logic               watch_inverse_r;
  logic [  AGE_W-1:0] watch_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
      watch_ahead_r <= '0;
      watch_link_r <= '0;
      watch_inverse_r <= 1'b0;
      watch_age_r <= '0;
    end else begin
      if (watch_r) begin
        if (watch_age_r != '1) watch_age_r <= watch_age_r + 1'b1;
        if (out_valid && out_first) begin
          if (watch_ahead_r == '0) watch_r <= 1'b0;
          else watch_ahead_r <= watch_ahead_r - 1'b1;
        end
      end else if (i_valid && i_first && i_watch) begin
        watch_r <= 1'b1;
        watch_ahead_r <= flight_r - COUNT_W'(out_valid && out_first);
        watch_link_r <= i_tag.link;
        watch_inverse_r <= i_tag.inverse;
        watch_age_r <= AGE_W'(1);
      end
    end
  end

  always_comb begin
    if (started && i_rst_n) begin
      assert (!(out_valid && out_first) || flight_r != '0);
      assert (flight_r <= COUNT_W'(8));
      if (out_left_r != '0) assert (out_valid && !out_first);
      if (out_valid && !out_first) assert (out_left_r != '0);
      if (out_valid) assert (out_last == ((out_first ? (WORD_W + 1)'(WORDS) : out_left_r) == 1));
      if (watch_r) begin
        assert (watch_ahead_r < flight_r);
        assert (watch_age_r <= AGE_W'(LATENCY_MAX));
        if (out_valid && out_first && watch_ahead_r == '0) begin
          assert (out_tag.link == watch_link_r && out_tag.inverse == watch_inverse_r);
          assert (watch_age_r >= AGE_W'(WORDS));
        end
      end
    end
  end

endmodule
