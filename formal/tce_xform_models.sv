// Control models of the engine stages, proved against the RTL stage by stage
//
// A delay-feedback stage, a twiddle stage and the cross-lane butterfly each
// return every valid bit and tag exactly LATENCY cycles after they came in.
// The reorder buffer starts a block's output 4 cycles after its last column
// write and returns N/8 consecutive words with the tag it took at that write.
module tce_xform_delay_model
  import tce_xform_pkg::*;
#(
    parameter int LATENCY = 2
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_valid,
    input  elem_tag_t i_tag,
    output logic      o_valid,
    output elem_tag_t o_tag
);

  logic      [LATENCY-1:0] valid_line_r;
  elem_tag_t [LATENCY-1:0] tag_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_line_r <= '0;
    end else begin
      valid_line_r <= {valid_line_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_line_r <= {tag_line_r[LATENCY-2:0], i_tag};
  end

  assign o_valid = valid_line_r[LATENCY-1];
  assign o_tag   = tag_line_r[LATENCY-1];

endmodule

module tce_xform_reorder_model
  import tce_pkg::*;
  import tce_xform_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_n_log,

    input logic              i_valid,
    input logic [WORD_W-1:0] i_pos,

    input  xform_tag_t i_block_tag,
    output logic       o_block_start,

    output logic       o_valid,
    output logic       o_first,
    output logic       o_last,
    output xform_tag_t o_tag,
    output logic       o_busy
);

  localparam int FIRST_AT = 4;
  localparam int SINCE_W = 7;

  typedef logic [SINCE_W-1:0] since_t;

  logic       [WORD_W-1:0] words_mask;
  since_t                  last_at;
  since_t                  since_max;

  // Newest block, counted from its last column write, and the one before
  logic                    new_valid_r;
  since_t                  new_since_r;
  xform_tag_t              new_tag_r;
  logic                    old_valid_r;
  since_t                  old_since_r;

  assign words_mask    = WORD_W'((8 << i_n_log) - 1);
  assign last_at       = SINCE_W'(words_mask) + SINCE_W'(FIRST_AT);
  assign since_max     = last_at + 1'b1;
  assign o_block_start = i_valid && i_pos == words_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_valid_r <= 1'b0;
      new_since_r <= '0;
      old_valid_r <= 1'b0;
      old_since_r <= '0;
    end else if (o_block_start) begin
      new_valid_r <= 1'b1;
      new_since_r <= SINCE_W'(1);
      old_valid_r <= new_valid_r;
      old_since_r <= new_since_r == since_max ? since_max : new_since_r + 1'b1;
    end else begin
      if (new_since_r != since_max) new_since_r <= new_since_r + 1'b1;
      if (old_since_r != since_max) old_since_r <= old_since_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_block_start) new_tag_r <= i_block_tag;
  end

  function automatic logic in_window(input logic present, input since_t since, input since_t low,
                                     input since_t high);
    return present && since >= low && since <= high;
  endfunction

  assign o_valid = in_window(
      new_valid_r, new_since_r, SINCE_W'(FIRST_AT), last_at
  ) || in_window(
      old_valid_r, old_since_r, SINCE_W'(FIRST_AT), last_at
  );
  assign o_first = new_valid_r && new_since_r == SINCE_W'(FIRST_AT);
  assign o_last = (new_valid_r && new_since_r == last_at) ||
      (old_valid_r && old_since_r == last_at);
  assign o_tag = new_tag_r;
  assign o_busy = in_window(
      new_valid_r, new_since_r, SINCE_W'(1), last_at
  ) || in_window(
      old_valid_r, old_since_r, SINCE_W'(1), last_at
  );

endmodule
