// Formal harness for the engine's reorder buffer against its control model
//
// Input blocks come at one size N with their word positions in order and any
// gaps. The position is free between words, the size is free in the first
// cycle after reset while no word comes, and the block tag is free. The buffer and tce_xform_reorder_model see
// the same inputs, and the buffer must match the model's block start, valid,
// first, last and busy outputs in every cycle, and its tag on every first
// word. Samples and the buffer RAMs are outside the cone and are cut. The
// lemmas tie the read counter and the read pipeline to the model's two block
// counters.
module tce_xform_reorder_formal
  import tce_pkg::*;
  import tce_xform_pkg::*;
#(
    parameter int N_LOG = 0
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic       [       1:0] i_n_log,
    input  logic                    i_valid,
    input  logic       [WORD_W-1:0] i_pos,
    input  xword_t                  i_data,
    input  xform_tag_t              i_block_tag,
    output logic                    o_inputs_ok,
    output logic                    o_lemma_ok,
    output logic                    o_contract_ok
);

  localparam int WORDS = 8 << N_LOG;
  localparam int SINCE_W = 7;

  typedef logic [SINCE_W-1:0] since_t;

  logic       [WORD_W-1:0] pos_r;
  logic       [WORD_W-1:0] pos;
  logic       [WORD_W-1:0] words_mask;
  logic                    reset_r;

  logic                    block_start;
  logic                    out_valid;
  logic                    out_first;
  logic                    out_last;
  xform_tag_t              out_tag;
  logic                    busy;
  logic                    model_block_start;
  logic                    model_valid;
  logic                    model_first;
  logic                    model_last;
  xform_tag_t              model_tag;
  logic                    model_busy;

  // Word positions of the input blocks, and the size
  assign words_mask = WORD_W'(WORDS - 1);
  assign pos = i_valid ? pos_r : i_pos;

  always_ff @(posedge i_clk) reset_r <= !i_rst_n;

  assign o_inputs_ok = i_n_log == 2'(N_LOG) || (reset_r && !i_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
    end else if (i_valid) begin
      pos_r <= pos_r == words_mask ? '0 : pos_r + WORD_W'(1);
    end
  end

  tce_xform_reorder u_reorder (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_n_log      (i_n_log),
      .i_valid      (i_valid),
      .i_pos        (pos),
      .i_data       (i_data),
      .i_block_tag  (i_block_tag),
      .o_block_start(block_start),
      .o_valid      (out_valid),
      .o_first      (out_first),
      .o_last       (out_last),
      .o_data       (),
      .o_word       (),
      .o_tag        (out_tag),
      .o_exp        (),
      .o_busy       (busy)
  );

  tce_xform_reorder_model u_model (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_n_log      (i_n_log),
      .i_valid      (i_valid),
      .i_pos        (pos),
      .i_block_tag  (i_block_tag),
      .o_block_start(model_block_start),
      .o_valid      (model_valid),
      .o_first      (model_first),
      .o_last       (model_last),
      .o_tag        (model_tag),
      .o_busy       (model_busy)
  );

  // Contract
  assign o_contract_ok = block_start == model_block_start && out_valid == model_valid &&
      out_first == model_first && out_last == model_last && busy == model_busy &&
      (!model_first || out_tag == model_tag);

  // Lemmas over the two block counters of the model
  logic   new_valid;
  since_t new_since;
  logic   old_valid;
  since_t old_since;

  assign new_valid = u_model.new_valid_r;
  assign new_since = u_model.new_since_r;
  assign old_valid = u_model.old_valid_r;
  assign old_since = u_model.old_since_r;

  function automatic logic at(input logic present, input since_t since, input int value);
    return present && since == SINCE_W'(value);
  endfunction

  function automatic logic inside_of(input int low, input int high);
    return (new_valid && new_since >= SINCE_W'(low) && new_since <= SINCE_W'(high)) ||
        (old_valid && old_since >= SINCE_W'(low) && old_since <= SINCE_W'(high));
  endfunction

  always_comb begin
    o_lemma_ok = 1'b1;

    // Counters in range, blocks at least N/8 cycles apart, and the words of
    // the next block each take a cycle
    if (new_valid && (new_since == '0 || new_since > SINCE_W'(WORDS + 4))) o_lemma_ok = 1'b0;
    if (old_valid && (!new_valid || old_since > SINCE_W'(WORDS + 4) ||
                      (old_since != SINCE_W'(WORDS + 4) &&
                       int'(old_since) < int'(new_since) + WORDS))) begin
      o_lemma_ok = 1'b0;
    end
    if (pos_r > words_mask || (new_valid && new_since <= SINCE_W'(pos_r))) o_lemma_ok = 1'b0;

    // Row reads
    if (u_reorder.read_active_r != inside_of(1, WORDS)) o_lemma_ok = 1'b0;
    if (u_reorder.read_active_r && (!new_valid ||
        SINCE_W'(u_reorder.read_count_r) != new_since - 1'b1)) begin
      o_lemma_ok = 1'b0;
    end
    if (new_valid && u_reorder.read_tag_r != u_model.new_tag_r) o_lemma_ok = 1'b0;

    // Read pipeline
    if (u_reorder.stage1_valid_r != inside_of(2, WORDS + 1)) o_lemma_ok = 1'b0;
    if (u_reorder.stage1_valid_r && (u_reorder.stage1_first_r != at(
            new_valid, new_since, 2
        ) || u_reorder.stage1_last_r != (at(
            new_valid, new_since, WORDS + 1
        ) || at(
            old_valid, old_since, WORDS + 1
        )))) begin
      o_lemma_ok = 1'b0;
    end
    if (u_reorder.stage2_valid_r != inside_of(3, WORDS + 2)) o_lemma_ok = 1'b0;
    if (u_reorder.stage2_valid_r && (u_reorder.stage2_first_r != at(
            new_valid, new_since, 3
        ) || u_reorder.stage2_last_r != (at(
            new_valid, new_since, WORDS + 2
        ) || at(
            old_valid, old_since, WORDS + 2
        )))) begin
      o_lemma_ok = 1'b0;
    end
  end

endmodule
