// Excision test of one pass, and the write-back of the excision state
//
// Each group's LS and slot mantissas, already at e_X, give D = dI^2 + dQ^2,
// which is compared with the job's threshold T. We collect a word of 64 tones
// before writing it back, and count the new excisions and the last tone still
// known, so the result is ready with the last write.
module tce_refill_excise
  import tce_pkg::*;
#(
    parameter int ID_W = 2,
    parameter int THRESH_W = 40,
    localparam int JOBS = 1 << ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Aligned words of excision passes
    input logic               i_valid,
    input logic  [  ID_W-1:0] i_id,
    input logic  [WORD_W-1:0] i_group,
    input logic               i_first,
    input logic               i_last,
    input word_t              i_value,
    input word_t              i_previous,
    input logic  [ LANES-1:0] i_known,
    input logic  [ LANES-1:0] i_excised,

    // Job records
    input logic [JOBS-1:0][THRESH_W-1:0] i_threshold,
    input logic [JOBS-1:0]               i_no_excise,
    input logic [JOBS-1:0][  LINK_W-1:0] i_link,
    input logic [JOBS-1:0][ COUNT_W-1:0] i_known_count,

    // Excision state write
    output logic        o_exc_wr_en,
    output logic [ 6:0] o_exc_wr_addr,
    output logic [63:0] o_exc_wr_data,

    // Pass result
    output logic                      o_done,
    output logic           [ID_W-1:0] o_done_id,
    output excise_result_t            o_result
);

  localparam int DIFF_W = MANT_W + 1;
  localparam int SQUARE_W = 2 * MANT_W;
  localparam int DISTANCE_W = SQUARE_W + 1;

  typedef struct packed {
    logic valid;
    logic [ID_W-1:0] id;
    logic [WORD_W-1:0] group;
    logic first;
    logic last;
    logic [LANES-1:0] known;
    logic [LANES-1:0] excised;
  } tag_t;

  tag_t diff_tag_r;
  tag_t square_tag_r;
  tag_t distance_tag_r;
  tag_t test_tag_r;

  logic signed [DIFF_W-1:0] diff_i_r[LANES];
  logic signed [DIFF_W-1:0] diff_q_r[LANES];
  logic [SQUARE_W-1:0] square_i_r[LANES];
  logic [SQUARE_W-1:0] square_q_r[LANES];
  logic [DISTANCE_W-1:0] distance_r[LANES];
  logic [LANES-1:0] test_hit_r;

  // Accumulation over the pass
  logic [COUNT_W-1:0] count_r;
  logic [TONE_W-1:0] last_known_r;
  logic wr_en_r;
  logic [6:0] wr_addr_r;
  logic [63:0] wr_data_r;
  logic done_r;
  logic [ID_W-1:0] done_id_r;
  excise_result_t result_r;

  logic [LANES-1:0] still_known;
  logic [3:0] hit_count;
  logic [COUNT_W-1:0] count_sum;
  logic [TONE_W-1:0] last_known_nxt;

  // dI and dQ
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_tag_r <= '0;
    end else begin
      diff_tag_r <= '{
          valid: i_valid,
          id: i_id,
          group: i_group,
          first: i_first,
          last: i_last,
          known: i_known,
          excised: i_excised
      };
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      diff_i_r[lane] <= DIFF_W'(i_value[lane].i) - DIFF_W'(i_previous[lane].i);
      diff_q_r[lane] <= DIFF_W'(i_value[lane].q) - DIFF_W'(i_previous[lane].q);
    end
  end

  // Squares
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      square_tag_r <= '0;
    end else begin
      square_tag_r <= diff_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      square_i_r[lane] <= SQUARE_W'(diff_i_r[lane] * diff_i_r[lane]);
      square_q_r[lane] <= SQUARE_W'(diff_q_r[lane] * diff_q_r[lane]);
    end
  end

  // D
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      distance_tag_r <= '0;
    end else begin
      distance_tag_r <= square_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      distance_r[lane] <= DISTANCE_W'(square_i_r[lane]) + DISTANCE_W'(square_q_r[lane]);
    end
  end

  // D > T
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_tag_r <= '0;
    end else begin
      test_tag_r <= distance_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      test_hit_r[lane] <= distance_tag_r.known[lane] && !i_no_excise[distance_tag_r.id] &&
          THRESH_W'(distance_r[lane]) > i_threshold[distance_tag_r.id];
    end
  end

  // Count, last known tone and the state word
  always_comb begin
    still_known = test_tag_r.known & ~test_hit_r;
    hit_count   = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      hit_count = hit_count + 4'(test_hit_r[lane]);
    end
    count_sum = (test_tag_r.first ? '0 : count_r) + COUNT_W'(hit_count);
    last_known_nxt = test_tag_r.first ? '0 : last_known_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (still_known[lane]) begin
        last_known_nxt = {test_tag_r.group, 3'(lane)};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      last_known_r <= '0;
      wr_en_r <= 1'b0;
      wr_addr_r <= '0;
      wr_data_r <= '0;
      done_r <= 1'b0;
      done_id_r <= '0;
      result_r <= '0;
    end else begin
      wr_en_r <= 1'b0;
      done_r  <= 1'b0;
      if (test_tag_r.valid) begin
        count_r <= count_sum;
        last_known_r <= last_known_nxt;
        wr_data_r[8*test_tag_r.group[2:0]+:8] <= test_tag_r.excised | test_hit_r;
        if (test_tag_r.group[2:0] == 3'd7) begin
          wr_en_r   <= 1'b1;
          wr_addr_r <= {i_link[test_tag_r.id], test_tag_r.group[5:3]};
        end
        if (test_tag_r.last) begin
          done_r <= 1'b1;
          done_id_r <= test_tag_r.id;
          result_r <= '{
              link: i_link[test_tag_r.id],
              known_count: i_known_count[test_tag_r.id] - count_sum,
              last_known: last_known_nxt,
              excised_new: count_sum
          };
        end
      end
    end
  end

  assign o_exc_wr_en = wr_en_r;
  assign o_exc_wr_addr = wr_addr_r;
  assign o_exc_wr_data = wr_data_r;
  assign o_done = done_r;
  assign o_done_id = done_id_r;
  assign o_result = result_r;

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      test_tag_r.valid && test_tag_r.last |-> test_tag_r.group[2:0] == 3'd7);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      test_tag_r.valid && test_tag_r.last |-> count_sum <= i_known_count[test_tag_r.id]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      test_tag_r.valid |-> (test_hit_r & ~test_tag_r.known) == '0);

endmodule
