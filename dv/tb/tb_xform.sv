// Unit testbench of the transform engine against the model's vectors
/* verilator lint_off PROCASSINIT */
// Testbench state takes its declared start value before any process runs.
module tb_xform;
  import tce_pkg::*;
  import tce_tb_pkg::*;

  // Clock and cycle count
  logic clk;
  logic rst_n = 1'b0;
  logic [63:0] cycle;

  tce_tb_clock u_clock (
      .o_clk  (clk),
      .o_cycle(cycle)
  );

  // Engine
  logic [1:0] n_log = 2'd0;
  logic in_valid = 1'b0;
  logic in_first = 1'b0;
  word_t in_data = '0;
  xform_tag_t in_tag = '0;
  logic out_valid;
  logic out_first;
  logic out_last;
  word_t out_data;
  logic [WORD_W-1:0] out_word;
  xform_tag_t out_tag;
  exp_t out_exp;
  logic idle;

  tce_xform u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_n_log(n_log),
      .i_valid(in_valid),
      .i_first(in_first),
      .i_data (in_data),
      .i_tag  (in_tag),
      .o_valid(out_valid),
      .o_first(out_first),
      .o_last (out_last),
      .o_data (out_data),
      .o_word (out_word),
      .o_tag  (out_tag),
      .o_exp  (out_exp),
      .o_idle (idle)
  );

  /* verilator lint_off UNDRIVEN */
  // Lint reports the sampled copies of clocking inputs as undriven.
  clocking cb @(posedge clk);
    input cycle;
    input out_valid;
    input out_first;
    input out_last;
    input out_data;
    input out_word;
    input out_tag;
    input out_exp;
    input idle;
  endclocking
  /* verilator lint_on UNDRIVEN */

  // Vectors
  int block_count = 0;
  logic [1:0] block_n_log[$];
  xform_tag_t block_tag[$];
  int block_gap[$];
  exp_t block_exp[$];
  string block_name[$];
  int block_base[$];
  word_t input_words[$];
  word_t output_words[$];

  // Progress
  logic [63:0] start_cycles[$];
  logic [63:0] last_in_cycle[$];
  int blocks_started = 0;
  int blocks_finished = 0;
  int seen_started = 0;
  bit out_active = 1'b0;
  int out_count = 0;
  bit gap_reported = 1'b0;
  bit quiet_expected = 1'b0;

  // Results
  tce_tb_tally u_tally ();
  int latency_max[4] = '{default: 0};
  int latency_blocks[4] = '{default: 0};
  longint unsigned watchdog = 400000;
  /* verilator lint_off UNUSEDSIGNAL */
  // Used through the inout argument of next_random, which lint does not count.
  logic [31:0] rng_state = 32'h7f4a_7c15;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int words_in(input int block);
    return int'(words_of(block_n_log[block]));
  endfunction

  task automatic load(input string path, output bit ok);
    int fd;
    int line_number;
    int fields;
    int words;
    int in_left;
    int out_left;
    logic [1:0] size_log;
    string line;
    string word;
    string text;
    string name;
    logic inverse;
    logic [3:0] halve;
    exp_t e_in;
    int gap;
    logic [LINK_W-1:0] link;
    logic [SLOT_W-1:0] slot;
    logic [1:0] iter;
    logic final_pass;
    logic [COUNT_W-1:0] known;
    logic [WORD_W-1:0] start_word;
    exp_t e_out;
    word_t data;
    xform_tag_t tag;

    ok = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return;
    end
    line_number = 0;
    size_log = 2'd0;
    in_left = 0;
    out_left = 0;
    while (next_line(
        fd, line_number, line, word
    )) begin
      fields = field_count(line);

      if (word == "SIZE" && fields == 2 && in_left == 0 && out_left == 0) begin
        void'($sscanf(line, "%*s %d", words));
        size_log = 2'(words);

      end else if (word == "BLOCK" && fields == 13 && in_left == 0 && out_left == 0) begin
        void'($sscanf(
            line,
            "%*s %d %d %d %d %d %d %d %d %d %d %d %s",
            inverse,
            halve,
            e_in,
            gap,
            link,
            slot,
            iter,
            final_pass,
            known,
            start_word,
            e_out,
            name
        ));
        tag = '{
            link: link,
            slot: slot,
            iter: iter,
            inverse: inverse,
            final_pass: final_pass,
            known_count: known,
            exponent: e_in,
            halve: halve,
            start_word: start_word
        };
        block_n_log.push_back(size_log);
        block_tag.push_back(tag);
        block_gap.push_back(gap);
        block_exp.push_back(e_out);
        block_name.push_back(name);
        block_base.push_back(input_words.size());
        words = int'(words_of(size_log));
        in_left = words;
        out_left = words;

      end else if (word == "IN" && fields == 2 && in_left > 0) begin
        void'($sscanf(line, "%*s %s", text));
        if (!is_hex(text, $bits(word_t) / 4)) break;
        void'($sscanf(text, "%h", data));
        input_words.push_back(data);
        in_left--;

      end else if (word == "OUT" && fields == 2 && in_left == 0 && out_left > 0) begin
        void'($sscanf(line, "%*s %s", text));
        if (!is_hex(text, $bits(word_t) / 4)) break;
        void'($sscanf(text, "%h", data));
        output_words.push_back(data);
        out_left--;

      end else if (word == "END" && fields == 1 && in_left == 0 && out_left == 0) begin
        ok = 1'b1;
        break;

      end else begin
        break;
      end
    end
    $fclose(fd);
    if (!ok) $display("FAIL %s:%0d: cannot parse '%s'", path, line_number, line);
    block_count = block_n_log.size();
  endtask

  // Input side
  function automatic word_t junk_word();
    logic [$bits(word_t)-1:0] flat;
    for (int k = 0; k < $bits(word_t) / 32; k++) flat[32*k+:32] = next_random(rng_state);
    return word_t'(flat);
  endfunction

  function automatic xform_tag_t junk_tag();
    logic [$bits(xform_tag_t)-1:0] flat;
    flat[31:0] = next_random(rng_state);
    flat[$bits(xform_tag_t)-1:32] = ($bits(xform_tag_t) - 32)'(next_random(rng_state));
    return flat;
  endfunction

  task automatic drive_idle();
    in_valid <= 1'b0;
    in_first <= 1'b0;
    in_data  <= junk_word();
    in_tag   <= junk_tag();
  endtask

  // Words after the first carry a random tag, because the engine takes it with the first word
  task automatic send_block(input int block, input int words);
    for (int w = 0; w < words; w++) begin
      in_valid <= 1'b1;
      in_first <= w == 0;
      in_data  <= input_words[block_base[block]+w];
      in_tag   <= w == 0 ? block_tag[block] : junk_tag();
      @(cb);
      if (w == 0) start_cycles.push_back(cb.cycle);
    end
    last_in_cycle.push_back(cb.cycle);
  endtask

  task automatic wait_idle(input string where);
    int waited = 0;
    while ((blocks_finished < blocks_started || !cb.idle) && waited < 4000) begin
      @(cb);
      waited++;
    end
    u_tally.check(blocks_finished == blocks_started && cb.idle, $sformatf(
                  "%s: engine not idle after %0d cycles, %0d of %0d blocks out",
                  where,
                  waited,
                  blocks_finished,
                  blocks_started
                  ));
  endtask

  task automatic run_blocks();
    for (int block = 0; block < block_count; block++) begin
      if (block == 0 || block_n_log[block] != n_log) begin
        drive_idle();
        wait_idle("before a change of N");
        n_log <= block_n_log[block];
        @(cb);
      end
      if (block_gap[block] > 0) begin
        drive_idle();
        repeat (block_gap[block]) @(cb);
      end
      blocks_started++;
      send_block(block, words_in(block));
    end
    drive_idle();
    wait_idle("after the last block");
  endtask

  // Half a block, then reset: nothing may come out, and the engine must then work again
  task automatic reset_in_traffic();
    int block = block_count - 1;
    int words = words_in(block);
    logic [63:0] quiet_from;
    for (int w = 0; w < words / 2; w++) begin
      in_valid <= 1'b1;
      in_first <= w == 0;
      in_data  <= input_words[block_base[block]+w];
      in_tag   <= block_tag[block];
      @(cb);
    end
    drive_idle();
    rst_n <= 1'b0;
    quiet_expected = 1'b1;
    repeat (4) @(cb);
    rst_n <= 1'b1;
    quiet_from = cb.cycle;
    repeat (2 * words + 40) @(cb);
    quiet_expected = 1'b0;
    u_tally.check(cb.idle, $sformatf(
                  "engine not idle %0d cycles after a reset in traffic", cb.cycle - quiet_from));
    blocks_started++;
    block_n_log.push_back(block_n_log[block]);
    block_tag.push_back(block_tag[block]);
    block_exp.push_back(block_exp[block]);
    block_name.push_back({block_name[block], "_after_reset"});
    block_base.push_back(block_base[block]);
    send_block(block_count, words);
    drive_idle();
    wait_idle("after the block that follows the reset");
  endtask

  // Output side
  always @(cb) begin
    int block;
    int words;
    int expected_word;
    int latency;
    bit ok;

    // The engine is busy while a block has entered and not yet left completely
    while (seen_started < start_cycles.size() && start_cycles[seen_started] < cb.cycle)
    seen_started++;
    if (rst_n && !quiet_expected && seen_started > blocks_finished && cb.idle)
      u_tally.check(1'b0, $sformatf(
                    "cycle %0d: o_idle high with block %0d in flight", cb.cycle, blocks_finished));

    if (!rst_n || quiet_expected) begin
      if (cb.out_valid && rst_n)
        u_tally.check(1'b0, $sformatf("cycle %0d: output word after a reset in traffic", cb.cycle));
      out_active = 1'b0;
    end else if (cb.out_valid) begin
      block = blocks_finished;
      if (block >= blocks_started) begin
        u_tally.check(1'b0, $sformatf("cycle %0d: output word with no block in flight", cb.cycle));
      end else begin
        words = words_in(block);

        // First word: tag, exponent and latency
        if (!out_active) begin
          out_active = 1'b1;
          out_count = 0;
          gap_reported = 1'b0;
          u_tally.check(
              cb.out_first && cb.out_tag == block_tag[block] && cb.out_exp == block_exp[block],
              $sformatf(
              "cycle %0d: block %0d (%s) first word: o_first %0d, o_tag %h expected %h, o_exp %0d expected %0d",
              cb.cycle,
              block,
              block_name[block],
              cb.out_first,
              cb.out_tag,
              block_tag[block],
              cb.out_exp,
              block_exp[block]
              ));
          latency = int'(cb.cycle - start_cycles[block]);
          ok = latency <= 2 * words + 32 && cb.cycle > last_in_cycle[block];
          u_tally.check(ok, $sformatf(
                        "block %0d (%s) at N = %0d: latency %0d, limit %0d",
                        block,
                        block_name[block],
                        8 * words,
                        latency,
                        2 * words + 32
                        ));
          if (latency > latency_max[block_n_log[block]]) latency_max[block_n_log[block]] = latency;
          latency_blocks[block_n_log[block]]++;
        end else if (cb.out_first) begin
          u_tally.check(1'b0, $sformatf(
                        "cycle %0d: block %0d o_first on word %0d", cb.cycle, block, out_count));
        end

        // Every word in order from start_word, wrapping
        expected_word = (int'(block_tag[block].start_word) + out_count) % words;
        u_tally.check(
            int'(cb.out_word) == expected_word && cb.out_last == (out_count == words - 1) &&
              cb.out_data == output_words[block_base[block]+expected_word],
            $sformatf(
            "cycle %0d: block %0d (%s) N = %0d word %0d of %0d\n  expected o_word %0d o_last %0d %h\n  received o_word %0d o_last %0d %h",
            cb.cycle,
            block,
            block_name[block],
            8 * words,
            out_count,
            words,
            expected_word,
            out_count == words - 1,
            output_words[block_base[block]+expected_word],
            cb.out_word,
            cb.out_last,
            cb.out_data
            ));
        out_count++;
        if (out_count == words) begin
          out_active = 1'b0;
          blocks_finished++;
        end
      end
    end else if (out_active && !gap_reported) begin
      gap_reported = 1'b1;
      u_tally.check(
          1'b0, $sformatf(
          "cycle %0d: block %0d output stops after %0d words", cb.cycle, blocks_finished, out_count
          ));
    end
  end

  // Watchdog
  always @(cb) begin
    if (cb.cycle >= watchdog) begin
      u_tally.failed++;
      $display("FAIL watchdog fired at cycle %0d with %0d of %0d blocks out", cb.cycle,
               blocks_finished, blocks_started);
      finish_run();
    end
  end

  function automatic void finish_run();
    for (int size = 0; size < 4; size++)
    if (latency_blocks[size] > 0)
      $display(
          "LATENCY N = %0d: worst %0d cycles over %0d blocks, limit %0d",
          64 << size,
          latency_max[size],
          latency_blocks[size],
          2 * (8 << size) + 32
      );
    u_tally.finish();
  endfunction

  initial begin
    string path;
    bit loaded;
    if (!$value$plusargs("vectors=%s", path)) path = "build/unit/xform.txt";
    void'($value$plusargs("watchdog=%d", watchdog));
    load(path, loaded);
    if (!loaded) begin
      u_tally.failed++;
    end else begin
      $display("%0d blocks from %s", block_count, path);
      drive_idle();
      repeat (8) @(cb);
      rst_n <= 1'b1;
      @(cb);
      run_blocks();
      reset_in_traffic();
    end
    finish_run();
  end

endmodule
