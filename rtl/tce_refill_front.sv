// Refill front end: least-squares and slot words carried to the feed exponent
//
// We register the LS port, slot and excision data as they arrive, then bring
// V and the slot mantissas to the job's exponent in two stages (round, then
// shift and saturate). Known flags leave with the excision state applied.
module tce_refill_front
  import tce_pkg::*;
#(
    parameter int ID_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read tag, aligned with the data below
    input logic              i_valid,
    input logic              i_excise,
    input logic              i_interp,
    input logic              i_pre,
    input logic [       2:0] i_pre_lane,
    input logic [  ID_W-1:0] i_id,
    input logic [WORD_W-1:0] i_group,
    input logic              i_first,
    input logic              i_last,
    input logic [       5:0] i_shift_value,
    input logic [       4:0] i_shift_previous,
    input logic              i_use_excised,

    // Memory data
    input ls_word_t             i_ls_value,
    input logic     [LANES-1:0] i_ls_known,
    input word_t                i_slot_data,
    input logic     [     63:0] i_excised_word,

    // Aligned words
    output logic               o_valid,
    output logic               o_excise,
    output logic               o_interp,
    output logic               o_pre,
    output logic  [       2:0] o_pre_lane,
    output logic  [  ID_W-1:0] o_id,
    output logic  [WORD_W-1:0] o_group,
    output logic               o_first,
    output logic               o_last,
    output word_t              o_value,
    output word_t              o_previous,
    output logic  [ LANES-1:0] o_known,
    output logic  [ LANES-1:0] o_excised
);

  localparam int SUM_W = 33;
  localparam int PREV_SUM_W = MANT_W + 2;

  typedef struct packed {
    logic valid;
    logic excise;
    logic interp;
    logic pre;
    logic [2:0] pre_lane;
    logic [ID_W-1:0] id;
    logic [WORD_W-1:0] group;
    logic first;
    logic last;
  } tag_t;

  tag_t tag_in;
  tag_t capture_tag_r;
  tag_t round_tag_r;
  tag_t shift_tag_r;

  // Capture stage
  ls_word_t capture_value_r;
  logic [LANES-1:0] capture_known_r;
  word_t capture_slot_r;
  logic [63:0] capture_excised_r;
  logic [5:0] capture_shift_value_r;
  logic [4:0] capture_shift_previous_r;
  logic capture_use_excised_r;

  // Rounding stage
  logic signed [SUM_W-1:0] round_value_i_r[LANES];
  logic signed [SUM_W-1:0] round_value_q_r[LANES];
  logic signed [PREV_SUM_W-1:0] round_previous_i_r[LANES];
  logic signed [PREV_SUM_W-1:0] round_previous_q_r[LANES];
  logic [5:0] round_shift_value_r;
  logic [4:0] round_shift_previous_r;
  logic [LANES-1:0] round_known_r;
  logic [LANES-1:0] round_excised_r;

  // Shift stage
  word_t shift_value_r;
  word_t shift_previous_r;
  logic [LANES-1:0] shift_known_r;
  logic [LANES-1:0] shift_excised_r;

  logic [7:0] excised_slice;

  function automatic logic signed [SUM_W-1:0] round_value(input ls_value_t value,
                                                          input logic [5:0] shift);
    logic signed [SUM_W-1:0] half;
    half = (shift == 6'd0) ? '0 : SUM_W'(1) <<< (shift - 6'd1);
    return SUM_W'(value) + half;
  endfunction

  function automatic logic signed [PREV_SUM_W-1:0] round_previous(input mant_t value,
                                                                  input logic [4:0] shift);
    logic signed [PREV_SUM_W-1:0] half;
    half = (shift == 5'd0) ? '0 : PREV_SUM_W'(1) <<< (shift - 5'd1);
    return PREV_SUM_W'(value) + half;
  endfunction

  function automatic mant_t sat_value(input logic signed [SUM_W-1:0] sum, input logic [5:0] shift);
    logic signed [SUM_W-1:0] shifted;
    shifted = sum >>> shift;
    if (shifted > SUM_W'(32767)) begin
      return 16'sh7fff;
    end else if (shifted < -SUM_W'(32768)) begin
      return -16'sh8000;
    end
    return shifted[MANT_W-1:0];
  endfunction

  function automatic mant_t shift_previous(input logic signed [PREV_SUM_W-1:0] sum,
                                           input logic [4:0] shift);
    return MANT_W'(sum >>> shift);
  endfunction

  assign tag_in = '{
          valid: i_valid,
          excise: i_excise,
          interp: i_interp,
          pre: i_pre,
          pre_lane: i_pre_lane,
          id: i_id,
          group: i_group,
          first: i_first,
          last: i_last
      };

  // Capture the memory outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_tag_r <= '0;
    end else begin
      capture_tag_r <= tag_in;
    end
  end

  always_ff @(posedge i_clk) begin
    capture_value_r <= i_ls_value;
    capture_known_r <= i_ls_known;
    capture_slot_r <= i_slot_data;
    capture_excised_r <= i_excised_word;
    capture_shift_value_r <= i_shift_value;
    capture_shift_previous_r <= i_shift_previous;
    capture_use_excised_r <= i_use_excised;
  end

  // Add the rounding half
  assign excised_slice = capture_use_excised_r ?
      capture_excised_r[8*capture_tag_r.group[2:0]+:8] : 8'd0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_tag_r <= '0;
    end else begin
      round_tag_r <= capture_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      round_value_i_r[lane] <= round_value(capture_value_r[lane].i, capture_shift_value_r);
      round_value_q_r[lane] <= round_value(capture_value_r[lane].q, capture_shift_value_r);
      round_previous_i_r[lane] <= round_previous(capture_slot_r[lane].i, capture_shift_previous_r);
      round_previous_q_r[lane] <= round_previous(capture_slot_r[lane].q, capture_shift_previous_r);
    end
    round_shift_value_r <= capture_shift_value_r;
    round_shift_previous_r <= capture_shift_previous_r;
    round_known_r <= capture_known_r & ~excised_slice;
    round_excised_r <= excised_slice;
  end

  // Shift and saturate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_tag_r <= '0;
    end else begin
      shift_tag_r <= round_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      shift_value_r[lane].i <= sat_value(round_value_i_r[lane], round_shift_value_r);
      shift_value_r[lane].q <= sat_value(round_value_q_r[lane], round_shift_value_r);
      shift_previous_r[lane].i <= shift_previous(round_previous_i_r[lane], round_shift_previous_r);
      shift_previous_r[lane].q <= shift_previous(round_previous_q_r[lane], round_shift_previous_r);
    end
    shift_known_r   <= round_known_r;
    shift_excised_r <= round_excised_r;
  end

  assign o_valid = shift_tag_r.valid;
  assign o_excise = shift_tag_r.excise;
  assign o_interp = shift_tag_r.interp;
  assign o_pre = shift_tag_r.pre;
  assign o_pre_lane = shift_tag_r.pre_lane;
  assign o_id = shift_tag_r.id;
  assign o_group = shift_tag_r.group;
  assign o_first = shift_tag_r.first;
  assign o_last = shift_tag_r.last;
  assign o_value = shift_value_r;
  assign o_previous = shift_previous_r;
  assign o_known = shift_known_r;
  assign o_excised = shift_excised_r;

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_shift_value <= 6'd32);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_shift_previous <= 5'd17);

endmodule
