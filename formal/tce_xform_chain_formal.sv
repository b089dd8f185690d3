// Formal harness for the engine contract, with the stages as their models
//
// The engine's own logic (input stage, tag queue, size register and the stage
// bypass) runs with every delay-feedback stage, twiddle stage, the cross-lane
// butterfly and the reorder buffer replaced by the control model that its own
// proof checks it against. Input blocks are N/8 consecutive words at one size
// N, with free tags. The harness keeps the age and tag of every block from its
// first input word to its first output word, and the lemmas place every word
// of those blocks in the models' delay lines, the tag queue and the reorder
// model, so the induction closes at depth 1.
module tce_xform_chain_formal
  import tce_pkg::*;
  import tce_xform_pkg::*;
#(
    parameter int N_LOG = 0
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    input  logic       i_first,
    input  word_t      i_data,
    input  xform_tag_t i_tag,
    output logic       o_inputs_ok,
    output logic       o_lemma_ok,
    output logic       o_contract_ok
);

  localparam int WORDS = 8 << N_LOG;
  localparam int LATENCY_MAX = 2 * WORDS + 32;

  // Stages in use at this size and their latencies
  localparam int D32 = N_LOG == 3 ? 33 : 0;
  localparam int D16 = N_LOG >= 2 ? 17 : 0;
  localparam int D8 = N_LOG >= 1 ? 9 : 0;
  localparam int LANE = N_LOG >= 1 ? 3 : 0;
  localparam int AT_D16 = D32;
  localparam int AT_D8 = AT_D16 + D16;
  localparam int AT_LANE = AT_D8 + D8;
  localparam int AT_D4 = AT_LANE + LANE;
  localparam int AT_D2 = AT_D4 + 5;
  localparam int AT_D1 = AT_D2 + 3;
  localparam int AT_CROSS_TWIDDLE = AT_D1 + 2;
  localparam int AT_CROSS = AT_CROSS_TWIDDLE + 3;
  localparam int MIDDLE = AT_CROSS + 8;

  // Block age, counted from its first input word, at its last column write
  // and at its first output word
  localparam int WRITE_AGE = WORDS + MIDDLE;
  localparam int FIRST_AGE = WRITE_AGE + 4;
  localparam int BLOCKS = (FIRST_AGE - 1) / WORDS + 1;
  localparam int AGE_W = 8;
  localparam int COUNT_W = 4;
  localparam int SINCE_W = 7;

  if (FIRST_AGE > LATENCY_MAX || FIRST_AGE < WORDS || FIRST_AGE >= (1 << AGE_W) ||
      BLOCKS >= (1 << COUNT_W)) begin : g_bad_latency
    $error("tce_xform_chain_formal: latency outside the contract");
  end

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [COUNT_W-1:0] count_t;

  logic       out_valid;
  logic       out_first;
  logic       out_last;
  xform_tag_t out_tag;
  logic       idle;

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
      .o_data (),
      .o_word (),
      .o_tag  (out_tag),
      .o_exp  (),
      .o_idle (idle)
  );

  // Input blocks, N/8 consecutive words
  logic [WORD_W:0] in_left_r;

  assign o_inputs_ok = in_left_r != '0 ? i_valid && !i_first : !i_valid || i_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_left_r <= '0;
    end else if (i_valid) begin
      in_left_r <= i_first ? (WORD_W + 1)'(WORDS - 1) : in_left_r - 1'b1;
    end
  end

  // Blocks from the first input word to the first output word, oldest first
  logic                    push;
  logic                    pop;
  count_t                  count_r;
  age_t       [BLOCKS-1:0] age_r;
  xform_tag_t [BLOCKS-1:0] tag_r;

  assign push = i_valid && i_first;
  assign pop  = out_valid && out_first;

  always_ff @(posedge i_clk) begin
    age_t       [BLOCKS-1:0] age;
    xform_tag_t [BLOCKS-1:0] tag;
    count_t                  count;
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count = count_r;
      tag   = tag_r;
      for (int i = 0; i < BLOCKS; i++) age[i] = age_r[i] + 1'b1;
      if (pop && count != '0) begin
        for (int i = 0; i < BLOCKS - 1; i++) begin
          age[i] = age[i+1];
          tag[i] = tag[i+1];
        end
        count = count - 1'b1;
      end
      if (push && count < COUNT_W'(BLOCKS)) begin
        age[count] = AGE_W'(1);
        tag[count] = i_tag;
        count = count + 1'b1;
      end
      count_r <= count;
      age_r   <= age;
      tag_r   <= tag;
    end
  end

  // Words of the reorder buffer's input, counted as its own proof counts them
  logic [WORD_W-1:0] words_mask;
  logic [WORD_W-1:0] write_pos_r;

  assign words_mask = WORD_W'(WORDS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pos_r <= '0;
    end else if (u_xform.cross_valid) begin
      write_pos_r <= write_pos_r == words_mask ? '0 : write_pos_r + 1'b1;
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

  // Contract
  logic head;
  logic fifo_push;
  logic fifo_pop;

  assign head = count_r != '0;
  assign fifo_push = u_xform.fifo_push;
  assign fifo_pop = u_xform.fifo_pop;

  always_comb begin
    o_contract_ok = 1'b1;

    // Each block's first word exactly FIRST_AGE cycles after its first
    // input word, in order and with its tag
    if (pop != (head && age_r[0] == AGE_W'(FIRST_AGE))) o_contract_ok = 1'b0;
    if (pop && out_tag != tag_r[0]) o_contract_ok = 1'b0;
    if (head && age_r[0] > AGE_W'(FIRST_AGE)) o_contract_ok = 1'b0;

    // Whole blocks
    if (out_left_r != '0 && !(out_valid && !out_first)) o_contract_ok = 1'b0;
    if (out_valid && !out_first && out_left_r == '0) o_contract_ok = 1'b0;
    if (out_valid && out_last != ((out_first ? (WORD_W + 1)'(WORDS) : out_left_r) == 1)) begin
      o_contract_ok = 1'b0;
    end

    // Idle once every block has left
    if (!head && out_left_r == '0 && !idle) o_contract_ok = 1'b0;

    // Input rules of the reorder buffer proof, and the tag queue in range
    if (u_xform.cross_valid && u_xform.cross_pos != write_pos_r) o_contract_ok = 1'b0;
    if (fifo_push && u_xform.fifo_count_r == 4'd8 && !fifo_pop) o_contract_ok = 1'b0;
    if (fifo_pop && u_xform.fifo_count_r == '0) o_contract_ok = 1'b0;
  end

  // Where the words of the blocks are. A word at delay k has left the input
  // register k cycles ago.
  function automatic logic word_ok(input int delay, input logic valid,
                                   input logic [WORD_W-1:0] pos);
    logic              present;
    logic [WORD_W-1:0] expected;
    present  = 1'b0;
    expected = '0;
    for (int i = 0; i < BLOCKS; i++) begin
      if (COUNT_W'(i) < count_r && age_r[i] >= AGE_W'(delay + 1) &&
          age_r[i] <= AGE_W'(delay + WORDS)) begin
        present  = 1'b1;
        expected = WORD_W'(age_r[i] - AGE_W'(delay + 1));
      end
    end
    return valid == present && (!present || pos == expected);
  endfunction

  // Blocks not yet written to the reorder buffer are the youngest
  count_t unwritten;
  int     oldest_unwritten;

  always_comb begin
    unwritten = '0;
    oldest_unwritten = 0;
    for (int i = BLOCKS - 1; i >= 0; i--) begin
      if (COUNT_W'(i) < count_r && age_r[i] <= AGE_W'(WRITE_AGE)) begin
        unwritten = unwritten + 1'b1;
        oldest_unwritten = int'(age_r[i]);
      end
    end
  end

  // Every entry of the stage models' delay lines
  logic [8:0] lines_ok;

  `define TCE_LINE_CHECK(index, stage, length, at, used) \
  logic [length-1:0] stage``_ok; \
  for (genvar k = 0; k < length; k++) begin : g_``stage \
    assign stage``_ok[k] = (used) ? word_ok(at + k + 1, u_xform.stage.u_model.valid_line_r[k], \
                                            u_xform.stage.u_model.tag_line_r[k].pos) : \
                                    !u_xform.stage.u_model.valid_line_r[k]; \
  end \
  assign lines_ok[index] = &stage``_ok;

  `TCE_LINE_CHECK(0, u_d32, 33, 0, N_LOG == 3)
  `TCE_LINE_CHECK(1, u_d16, 17, AT_D16, N_LOG >= 2)
  `TCE_LINE_CHECK(2, u_d8, 9, AT_D8, N_LOG >= 1)
  `TCE_LINE_CHECK(3, u_lane_twiddle, 3, AT_LANE, N_LOG >= 1)
  `TCE_LINE_CHECK(4, u_d4, 5, AT_D4, 1)
  `TCE_LINE_CHECK(5, u_d2, 3, AT_D2, 1)
  `TCE_LINE_CHECK(6, u_d1, 2, AT_D1, 1)
  `TCE_LINE_CHECK(7, u_cross_twiddle, 3, AT_CROSS_TWIDDLE, 1)
  `TCE_LINE_CHECK(8, u_cross, 8, AT_CROSS, 1)

  `undef TCE_LINE_CHECK

  // Lemmas
  typedef logic [SINCE_W-1:0] since_t;

  logic   new_valid;
  since_t new_since;
  logic   old_valid;
  since_t old_since;
  logic   written;

  assign new_valid = u_xform.u_reorder.u_model.new_valid_r;
  assign new_since = u_xform.u_reorder.u_model.new_since_r;
  assign old_valid = u_xform.u_reorder.u_model.old_valid_r;
  assign old_since = u_xform.u_reorder.u_model.old_since_r;
  assign written   = head && age_r[0] > AGE_W'(WRITE_AGE);

  always_comb begin
    logic [WORD_W-1:0] write_pos;
    o_lemma_ok = 1'b1;

    // Size register, which takes the size in the first cycle after reset
    if (u_xform.n_log_r != 2'(N_LOG) && (head || new_valid || old_valid)) o_lemma_ok = 1'b0;

    // Blocks in age order, at least N/8 cycles apart
    if (count_r > COUNT_W'(BLOCKS)) o_lemma_ok = 1'b0;
    for (int i = 0; i < BLOCKS; i++) begin
      if (COUNT_W'(i) < count_r && age_r[i] == '0) o_lemma_ok = 1'b0;
      if (COUNT_W'(i + 1) < count_r && int'(age_r[i]) < int'(age_r[i+1]) + WORDS) begin
        o_lemma_ok = 1'b0;
      end
    end

    // Input stage and the block being received
    if (in_left_r > (WORD_W + 1)'(WORDS - 1)) o_lemma_ok = 1'b0;
    if (u_xform.in_block_r != (in_left_r != '0)) o_lemma_ok = 1'b0;
    if (in_left_r != '0 && (!head || int'(age_r[count_r-1]) != WORDS - int'(in_left_r) ||
                            u_xform.next_pos_r != WORD_W'(age_r[count_r-1]))) begin
      o_lemma_ok = 1'b0;
    end
    if (in_left_r == '0 && head && int'(age_r[count_r-1]) < WORDS) o_lemma_ok = 1'b0;
    if (!word_ok(0, u_xform.in_valid_r, u_xform.in_tag_r.pos)) o_lemma_ok = 1'b0;

    // Delay lines of the stage models
    if (lines_ok != '1) o_lemma_ok = 1'b0;

    // Tag queue: one entry per block not yet written, in order
    if (u_xform.fifo_count_r != unwritten ||
        u_xform.fifo_write_r - u_xform.fifo_read_r != 3'(unwritten)) begin
      o_lemma_ok = 1'b0;
    end
    for (int j = 0; j < BLOCKS; j++) begin
      if (COUNT_W'(j) < unwritten &&
          u_xform.block_fifo[3'(u_xform.fifo_read_r+3'(j))] != tag_r[count_r-unwritten+COUNT_W'(j)])
      begin
        o_lemma_ok = 1'b0;
      end
    end

    // Words already written of the oldest block not yet written
    write_pos = unwritten != '0 && oldest_unwritten - 1 - MIDDLE > 0 ?
        WORD_W'(oldest_unwritten - 1 - MIDDLE) : '0;
    if (write_pos_r != write_pos) o_lemma_ok = 1'b0;

    // Reorder model: the written block waiting for its first output word,
    // and the spacing the model's own proof needs
    if (written ? !new_valid || int'(new_since) != int'(age_r[0]) - WRITE_AGE ||
        u_xform.u_reorder.u_model.new_tag_r != tag_r[0] :
        new_valid && new_since < SINCE_W'(5)) begin
      o_lemma_ok = 1'b0;
    end
    if (written && COUNT_W'(1) < count_r && age_r[1] > AGE_W'(WRITE_AGE)) o_lemma_ok = 1'b0;
    if (new_valid && (new_since == '0 || new_since > SINCE_W'(WORDS + 4))) o_lemma_ok = 1'b0;
    if (new_valid && unwritten != '0 && int'(new_since) < oldest_unwritten - MIDDLE) begin
      o_lemma_ok = 1'b0;
    end
    if (old_valid && (!new_valid || old_since > SINCE_W'(WORDS + 4) ||
                      (old_since != SINCE_W'(WORDS + 4) &&
                       int'(old_since) < int'(new_since) + WORDS))) begin
      o_lemma_ok = 1'b0;
    end

    // Output block under way
    if (new_valid && new_since >= SINCE_W'(5) && new_since <= SINCE_W'(WORDS + 3)) begin
      if (int'(out_left_r) != WORDS + 4 - int'(new_since)) o_lemma_ok = 1'b0;
    end else if (old_valid && old_since >= SINCE_W'(5) && old_since <= SINCE_W'(WORDS + 3)) begin
      if (int'(out_left_r) != WORDS + 4 - int'(old_since)) o_lemma_ok = 1'b0;
    end else if (out_left_r != '0) begin
      o_lemma_ok = 1'b0;
    end
  end

endmodule
