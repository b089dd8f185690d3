// Unit testbench of the tap detector against the model's vectors
/* verilator lint_off PROCASSINIT */
// Testbench state takes its declared start value before any process runs.
module tb_tapdet;
  import tce_pkg::*;
  import tce_tb_pkg::*;

  localparam int RESULT_TIMEOUT = 2000;
  localparam logic [15:0] COVER_HADAMARD = 16'h6ca0;

  // Clock and cycle count
  logic clk;
  logic rst_n = 1'b0;
  logic [63:0] cycle;

  tce_tb_clock u_clock (
      .o_clk  (clk),
      .o_cycle(cycle)
  );

  // Detector
  cfg_t cfg = '0;
  logic in_valid = 1'b0;
  logic in_first = 1'b0;
  logic in_last = 1'b0;
  word_t in_data = '0;
  logic [WORD_W-1:0] in_word = '0;
  xform_tag_t in_tag = '0;
  exp_t in_exp = '0;
  logic decision_valid;
  decision_t decision;
  logic noise_valid;
  noise_t noise;
  logic antenna_start = 1'b0;
  float_t [LINKS-1:0] link_sigma2 = '0;
  logic [LINKS-1:0] link_no_tones = '0;
  logic antenna_valid;
  float_t [NRX_MAX-1:0] antenna_noise;

  tce_tapdet u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_valid         (in_valid),
      .i_first         (in_first),
      .i_last          (in_last),
      .i_data          (in_data),
      .i_word          (in_word),
      .i_tag           (in_tag),
      .i_exp           (in_exp),
      .o_decision_valid(decision_valid),
      .o_decision      (decision),
      .o_noise_valid   (noise_valid),
      .o_noise         (noise),
      .i_antenna_start (antenna_start),
      .i_link_sigma2   (link_sigma2),
      .i_link_no_tones (link_no_tones),
      .o_antenna_valid (antenna_valid),
      .o_antenna_noise (antenna_noise)
  );

  /* verilator lint_off UNDRIVEN */
  // Lint reports the sampled copies of clocking inputs as undriven.
  clocking cb @(posedge clk);
    input cycle;
    input rst_n;
    input decision_valid;
    input decision;
    input noise_valid;
    input noise;
    input antenna_valid;
    input antenna_noise;
  endclocking
  /* verilator lint_on UNDRIVEN */

  // Expected results of the inverse blocks sent, oldest first
  decision_t expected_decision[$];
  noise_t expected_noise[$];
  string decision_label[$];
  string noise_label[$];
  logic [63:0] decision_due[$];
  logic [63:0] noise_due[$];
  bit quiet_expected = 1'b0;
  bit running = 1'b0;

  // Results
  tce_tb_tally u_tally ();
  int unsigned blocks = 0;
  int unsigned antenna_steps = 0;
  int decision_latency_max = 0;
  int noise_latency_max = 0;
  longint unsigned watchdog = 400000;
  /* verilator lint_off UNUSEDSIGNAL */
  // Used through the inout argument of next_random, which lint does not count.
  logic [31:0] rng_state = 32'h3c6e_f372;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic word_t junk_word();
    logic [$bits(word_t)-1:0] flat;
    for (int k = 0; k < $bits(word_t) / 32; k++) flat[32*k+:32] = next_random(rng_state);
    return word_t'(flat);
  endfunction

  function automatic string float_text(input float_t value);
    return $sformatf("%04h*2^%0d", value.mant, value.exp);
  endfunction

  task automatic drive_idle();
    logic [WORD_W+EXP_W-1:0] junk;
    junk = (WORD_W + EXP_W)'(next_random(rng_state));
    in_valid <= 1'b0;
    in_first <= 1'b0;
    in_last  <= 1'b0;
    in_data  <= junk_word();
    in_word  <= junk[WORD_W-1:0];
    in_tag   <= $bits(xform_tag_t)'({junk, next_random(rng_state)});
    in_exp   <= junk[WORD_W+:EXP_W];
  endtask

  task automatic wait_results(input string where);
    int waited = 0;
    while ((expected_decision.size() != 0 || expected_noise.size() != 0) &&
           waited < RESULT_TIMEOUT) begin
      @(cb);
      waited++;
    end
    if (expected_decision.size() != 0 || expected_noise.size() != 0) begin
      u_tally.check(1'b0, $sformatf(
                    "%s: %0d decisions and %0d noise values missing after %0d cycles",
                    where,
                    expected_decision.size(),
                    expected_noise.size(),
                    waited
                    ));
      expected_decision.delete();
      expected_noise.delete();
      decision_label.delete();
      noise_label.delete();
      decision_due.delete();
      noise_due.delete();
    end
  endtask

  // One block in the engine's output order, from start_word and wrapping, tag and
  // exponent held through the block.
  task automatic send_block(input word_t words[$], input int start_word, input xform_tag_t tag,
                            input exp_t exponent, input int count);
    int size = words.size();
    for (int k = 0; k < count; k++) begin
      int index = (start_word + k) % size;
      in_valid <= 1'b1;
      in_first <= k == 0;
      in_last  <= k == size - 1;
      in_data  <= words[index];
      in_word  <= WORD_W'(index);
      in_tag   <= tag;
      in_exp   <= exponent;
      @(cb);
    end
  endtask

  task automatic run_antenna(input logic [LINKS-1:0] no_tones, input float_t sigma2[LINKS],
                             input float_t expected[NRX_MAX], input string label);
    int waited = 0;
    int antennas = int'(cfg.nrx_m1) + 1;
    bit ok;
    string text;
    for (int l = 0; l < LINKS; l++) link_sigma2[l] <= sigma2[l];
    link_no_tones <= no_tones;
    antenna_start <= 1'b1;
    @(cb);
    antenna_start <= 1'b0;
    while (!cb.antenna_valid && waited < RESULT_TIMEOUT) begin
      @(cb);
      waited++;
    end
    if (!cb.antenna_valid) begin
      u_tally.check(1'b0, $sformatf("%s: no antenna result after %0d cycles", label, waited));
      return;
    end

    // Antennas at or above Nrx are not compared
    ok   = 1'b1;
    text = "";
    for (int r = 0; r < antennas; r++) begin
      if (cb.antenna_noise[r] != expected[r]) ok = 1'b0;
      text = {
        text,
        $sformatf(
            "\n  antenna %0d expected %s received %s",
            r,
            float_text(
                expected[r]
            ),
            float_text(
                cb.antenna_noise[r]
            )
        )
      };
    end
    u_tally.check(ok, $sformatf(
                  "%s: Nrx %0d Nss %0d Nsym %0d OUT_SCALE %0d no_tones %h%s",
                  label,
                  antennas,
                  cfg.nss_m1 + 1,
                  cfg.nsym_m1 + 1,
                  cfg.out_scale,
                  no_tones,
                  text
                  ));
    antenna_steps++;
  endtask

  task automatic run_vectors(input string path, output bit ok);
    int fd;
    int line_number;
    int fields;
    int words_left;
    int value;
    string line;
    string word;
    string text;
    string kind;
    string label;
    word_t block_words[$];
    word_t data;
    xform_tag_t tag;
    exp_t exponent;
    int gap;
    int start_word;
    bit inverse;
    logic [1:0] n_log;
    logic cp_eighth;
    logic [TAP_W-1:0] precursor;
    logic [TAP_W-1:0] lmin;
    logic [7:0] long_ratio;
    logic [1:0] nrx_m1;
    logic [1:0] nss_m1;
    logic [1:0] nsym_m1;
    logic [1:0] niter_m1;
    logic signed [5:0] out_scale;
    logic [TAP_W-1:0] taps;
    logic [3:0] flags;
    logic [LINKS-1:0] no_tones;
    float_t sigma2[LINKS];
    float_t expected[NRX_MAX];
    logic [23:0] float_bits;
    logic [23:0] level_bits;
    cfg_t next_cfg;
    logic [LINK_W-1:0] link;
    logic [COUNT_W-1:0] known;
    logic [SLOT_W-1:0] slot;
    logic [1:0] iter;

    ok = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return;
    end
    line_number = 0;
    words_left = 0;
    inverse = 1'b0;
    while (next_line(
        fd, line_number, line, word
    )) begin
      fields = field_count(line);

      // New configuration once every result of the old one is in
      if (word == "CFG" && fields == 11 && words_left == 0) begin
        void'($sscanf(
            line,
            "%*s %d %d %d %d %d %d %d %d %d %d",
            n_log,
            cp_eighth,
            precursor,
            lmin,
            long_ratio,
            nrx_m1,
            nss_m1,
            nsym_m1,
            niter_m1,
            out_scale
        ));
        drive_idle();
        wait_results($sformatf("line %0d", line_number));
        next_cfg = '0;
        next_cfg.n_log = n_log;
        next_cfg.cp_eighth = cp_eighth;
        next_cfg.nrx_m1 = nrx_m1;
        next_cfg.nss_m1 = nss_m1;
        next_cfg.nsym_m1 = nsym_m1;
        next_cfg.niter_m1 = niter_m1;
        next_cfg.precursor = precursor;
        next_cfg.lmin = lmin;
        next_cfg.out_scale = out_scale;
        next_cfg.beta = 16'(next_random(rng_state));
        next_cfg.long_ratio = long_ratio;
        next_cfg.sigma2_floor = '{exp: 8'(next_random(rng_state)), mant: 16'h8000};
        next_cfg.idle_limit = 16'(next_random(rng_state));
        // The cover is the last field. Its name is a keyword, so it is set by position.
        next_cfg[15:0] = COVER_HADAMARD;
        cfg <= next_cfg;
        repeat (2) @(cb);

      end else if (word == "BLOCK" && fields == 10 && words_left == 0) begin
        void'($sscanf(
            line,
            "%*s %d %d %d %d %d %d %d %d %s",
            value,
            exponent,
            gap,
            link,
            known,
            slot,
            iter,
            start_word,
            kind
        ));
        inverse = value != 0;
        tag.link = link;
        tag.known_count = known;
        tag.slot = slot;
        tag.iter = iter;
        tag.inverse = inverse;
        tag.final_pass = 1'b0;
        tag.exponent = exponent;
        tag.halve = 4'(next_random(rng_state));
        tag.start_word = WORD_W'(start_word);
        label = $sformatf(
            "line %0d block %0d (%s, N %0d CP %0d P %0d Lmin %0d LONG_RATIO %0d)",
            line_number,
            blocks,
            kind,
            32'd64 << cfg.n_log,
            cfg.cp_eighth ? 32'd8 << cfg.n_log : 32'd16 << cfg.n_log,
            cfg.precursor,
            cfg.lmin,
            cfg.long_ratio
        );
        block_words.delete();
        words_left = int'(words_of(cfg.n_log));

      end else if (word == "IN" && fields == 2 && words_left > 0) begin
        void'($sscanf(line, "%*s %s", text));
        if (!is_hex(text, $bits(word_t) / 4)) break;
        void'($sscanf(text, "%h", data));
        block_words.push_back(data);
        words_left--;
        if (words_left == 0 && !inverse) begin
          if (gap > 0) begin
            drive_idle();
            repeat (gap) @(cb);
          end
          send_block(block_words, start_word, tag, exponent, block_words.size());
        end

      end else if (word == "EXPECT" && fields == 5 && words_left == 0 && inverse) begin
        void'($sscanf(line, "%*s %d %d %h %h", taps, flags, float_bits, level_bits));
        inverse = 1'b0;
        if (gap > 0) begin
          drive_idle();
          repeat (gap) @(cb);
        end
        expected_decision.push_back('{link: tag.link, taps: taps, flags: link_flags_t'(flags)});
        expected_noise.push_back('{link: tag.link, sigma2: float_t'(float_bits),
                                 level: float_t'(level_bits)});
        decision_label.push_back(label);
        noise_label.push_back(label);
        send_block(block_words, start_word, tag, exponent, block_words.size());
        decision_due.push_back(cb.cycle);
        noise_due.push_back(cb.cycle);
        blocks++;

      end else if (word == "ANTENNA" && fields == 22 && words_left == 0) begin
        void'($sscanf(line, "%*s %h", no_tones));
        for (int k = 0; k < LINKS + NRX_MAX; k++) begin
          text = field(line, 2 + k);
          if (!is_hex(text, 6)) break;
          void'($sscanf(text, "%h", float_bits));
          if (k < LINKS) sigma2[k] = float_t'(float_bits);
          else expected[k-LINKS] = float_t'(float_bits);
        end
        drive_idle();
        wait_results($sformatf("line %0d", line_number));
        run_antenna(no_tones, sigma2, expected, $sformatf("line %0d antenna step", line_number));

      end else if (word == "END" && fields == 1 && words_left == 0) begin
        ok = 1'b1;
        break;

      end else begin
        break;
      end
    end
    $fclose(fd);
    if (!ok) $display("FAIL %s:%0d: cannot parse '%s'", path, line_number, line);
    drive_idle();
    wait_results("end of vectors");
  endtask

  // Half a block, then reset: no result may follow
  task automatic reset_in_traffic();
    word_t words[$];
    xform_tag_t tag;
    int size = int'(words_of(cfg.n_log));
    for (int k = 0; k < size; k++) words.push_back(junk_word());
    tag = '0;
    tag.inverse = 1'b1;
    tag.known_count = COUNT_W'(size);
    send_block(words, 0, tag, 8'sd0, size / 2);
    drive_idle();
    rst_n <= 1'b0;
    quiet_expected = 1'b1;
    repeat (4) @(cb);
    rst_n <= 1'b1;
    repeat (200) @(cb);
    quiet_expected = 1'b0;
    u_tally.check(1'b1, "");
  endtask

  // Results, in order, once a rising edge has seen the reset released
  always @(cb) begin
    int latency;
    if (!running) begin
      running = cb.rst_n;
    end else if (quiet_expected) begin
      running = cb.rst_n;
      if (cb.decision_valid || cb.noise_valid || cb.antenna_valid)
        u_tally.check(1'b0, $sformatf("cycle %0d: result after a reset in traffic", cb.cycle));
    end else begin
      if (cb.decision_valid) begin
        if (expected_decision.size() == 0) begin
          u_tally.check(1'b0, $sformatf(
                        "cycle %0d: decision %h with none expected", cb.cycle, cb.decision));
        end else begin
          u_tally.check(cb.decision == expected_decision[0], $sformatf(
                        "cycle %0d: %s decision\n  expected link %0d L %0d flags %b\n  received link %0d L %0d flags %b",
                        cb.cycle,
                        decision_label[0],
                        expected_decision[0].link,
                        expected_decision[0].taps,
                        expected_decision[0].flags,
                        cb.decision.link,
                        cb.decision.taps,
                        cb.decision.flags
                        ));
          latency = int'(cb.cycle - decision_due[0]);
          if (latency > decision_latency_max) decision_latency_max = latency;
          void'(expected_decision.pop_front());
          void'(decision_label.pop_front());
          void'(decision_due.pop_front());
        end
      end
      if (cb.noise_valid) begin
        if (expected_noise.size() == 0) begin
          u_tally.check(1'b0, $sformatf("cycle %0d: noise %h with none expected", cb.cycle, cb.noise
                        ));
        end else begin
          u_tally.check(cb.noise == expected_noise[0], $sformatf(
                        "cycle %0d: %s noise\n  expected link %0d sigma2 %s level %s\n  received link %0d sigma2 %s level %s",
                        cb.cycle,
                        noise_label[0],
                        expected_noise[0].link,
                        float_text(
                            expected_noise[0].sigma2
                        ),
                        float_text(
                            expected_noise[0].level
                        ),
                        cb.noise.link,
                        float_text(
                            cb.noise.sigma2
                        ),
                        float_text(
                            cb.noise.level
                        )
                        ));
          latency = int'(cb.cycle - noise_due[0]);
          if (latency > noise_latency_max) noise_latency_max = latency;
          void'(expected_noise.pop_front());
          void'(noise_label.pop_front());
          void'(noise_due.pop_front());
        end
      end
    end
  end

  // Watchdog
  always @(cb) begin
    if (cb.cycle >= watchdog) begin
      u_tally.failed++;
      $display("FAIL watchdog fired at cycle %0d", cb.cycle);
      finish_run();
    end
  end

  function automatic void finish_run();
    $display("%0d inverse blocks, %0d antenna steps", blocks, antenna_steps);
    $display("decision at most %0d cycles and noise at most %0d cycles after the last tap",
             decision_latency_max, noise_latency_max);
    u_tally.finish();
  endfunction

  initial begin
    string path;
    bit ok;
    if (!$value$plusargs("vectors=%s", path)) path = "build/unit/tapdet.txt";
    void'($value$plusargs("watchdog=%d", watchdog));
    drive_idle();
    repeat (8) @(cb);
    rst_n <= 1'b1;
    @(cb);
    run_vectors(path, ok);
    if (!ok) u_tally.failed++;
    else reset_in_traffic();
    finish_run();
  end

endmodule
