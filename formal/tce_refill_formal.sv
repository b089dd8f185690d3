// Formal harness for the refill contracts of the sequencer proof
//
// The whole unit runs with free jobs on both channels and free memory data.
// The LS port, slot and excision reads answer at their fixed latencies and the
// engine input has no ready, so nothing outside the jobs paces the unit. The
// bounds are far too long for a deep induction, so we prove an invariant of
// the pipeline and the schedule first, and give each bound a ranking that
// falls by one every cycle. The unit's own assertions cannot be read with it,
// so this module only forms the conditions, and the check module assumes and
// asserts them.
module tce_refill_formal
  import tce_pkg::*;
  import tce_refill_pkg::*;
#(
    parameter int EXCISION_EN = 1,
    // 0 to 3 give N = 64 to 512, and 4 leaves N free but fixed for the run
    parameter int N_LOG = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t      i_cfg,
    input tone_map_t i_tone_map,

    input logic i_ls_job_valid,
    input job_t i_ls_job,
    input logic i_fft_job_valid,
    input job_t i_fft_job,

    input logic                 i_ls_valid,
    input ls_word_t             i_ls_value,
    input logic     [LANES-1:0] i_ls_known,
    input word_t                i_slot_rd0_data,
    input word_t                i_slot_rd1_data,
    input word_t                i_slot_rd2_data,
    input logic     [     63:0] i_exc_rd_data,

    // Choice of the watched block and excision pass
    input logic i_watch_block,
    input logic i_watch_fft,
    input logic i_watch_excise,

    output logic o_inputs_ok,
    output logic o_checking,
    output logic o_accept_ls_ok,
    output logic o_accept_fft_ok,
    output logic o_feed_gap_ok,
    output logic o_feed_order_ok,
    output logic o_excise_gap_ok,
    output logic o_excise_order_ok,
    output logic o_lemma_ok
);

  localparam int WAIT_W = 9;
  localparam int COUNT_W = 4;

  typedef logic signed [11:0] time_t;

  // Block size and contract bounds
  cfg_t cfg;
  logic [1:0] n_log_r;
  time_t words;
  time_t accept_max;
  time_t feed_gap_max;
  time_t excise_gap_max;

  always_comb begin
    cfg = i_cfg;
    if (N_LOG < 4) cfg.n_log = 2'(N_LOG);
  end

  always_ff @(posedge i_clk) begin
    n_log_r <= cfg.n_log;
  end

  assign words = time_t'(8) <<< cfg.n_log;
  assign accept_max = (words <<< 2) + (words <<< 1) + time_t'(64);
  assign feed_gap_max = (words <<< 1) + words + time_t'(48);
  assign excise_gap_max = (words <<< 3) - words + time_t'(32) > accept_max ?
      (words <<< 3) - words + time_t'(32) : accept_max;

  logic           ls_job_ready;
  logic           fft_job_ready;
  logic           excise_done;
  excise_result_t excise_result;
  logic           feed_valid;
  logic           feed_first;
  xform_tag_t     feed_tag;

  tce_refill #(
      .EXCISION_EN(EXCISION_EN)
  ) u_refill (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_tone_map     (i_tone_map),
      .i_ls_job_valid (i_ls_job_valid),
      .i_ls_job       (i_ls_job),
      .o_ls_job_ready (ls_job_ready),
      .i_fft_job_valid(i_fft_job_valid),
      .i_fft_job      (i_fft_job),
      .o_fft_job_ready(fft_job_ready),
      .o_excise_done  (excise_done),
      .o_excise_result(excise_result),
      .o_ls_req       (),
      .o_ls_ant       (),
      .o_ls_stream    (),
      .o_ls_group     (),
      .i_ls_valid     (i_ls_valid),
      .i_ls_value     (i_ls_value),
      .i_ls_known     (i_ls_known),
      .o_slot_rd0_en  (),
      .o_slot_rd0_slot(),
      .o_slot_rd0_addr(),
      .i_slot_rd0_data(i_slot_rd0_data),
      .o_slot_rd1_en  (),
      .o_slot_rd1_slot(),
      .o_slot_rd1_addr(),
      .i_slot_rd1_data(i_slot_rd1_data),
      .o_slot_rd2_en  (),
      .o_slot_rd2_slot(),
      .o_slot_rd2_addr(),
      .i_slot_rd2_data(i_slot_rd2_data),
      .o_exc_rd_en    (),
      .o_exc_rd_addr  (),
      .i_exc_rd_data  (i_exc_rd_data),
      .o_exc_wr_en    (),
      .o_exc_wr_addr  (),
      .o_exc_wr_data  (),
      .o_feed_valid   (feed_valid),
      .o_feed_first   (feed_first),
      .o_feed_data    (),
      .o_feed_tag     (feed_tag)
  );

  // Reset in the first cycle, from an arbitrary state
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign o_checking = started_r && i_rst_n;

  // Sequencer rules: one N for the whole run, because a bank starts only with
  // the engine idle, and the LS channel carries excision passes and inverse
  // feeds only, with no passes in a build without excision
  assign o_inputs_ok = (started_r || !i_rst_n) && (!started_r || cfg.n_log == n_log_r) &&
      (!i_ls_job_valid || (i_ls_job.kind == JOB_EXCISE && EXCISION_EN != 0) ||
       i_ls_job.kind == JOB_IFFT);

  // Handshakes
  logic ls_accept;
  logic fft_accept;
  logic ls_push;
  logic excise_accept;
  logic feed_start;

  assign ls_accept = i_ls_job_valid && ls_job_ready;
  assign fft_accept = i_fft_job_valid && fft_job_ready;
  assign ls_push = ls_accept && i_ls_job.kind == JOB_IFFT;
  assign excise_accept = ls_accept && i_ls_job.kind == JOB_EXCISE;
  assign feed_start = feed_valid && feed_first;

  // Acceptance
  logic [WAIT_W-1:0] ls_offer_r;
  logic [WAIT_W-1:0] fft_offer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls_offer_r  <= '0;
      fft_offer_r <= '0;
    end else begin
      ls_offer_r  <= i_ls_job_valid && !ls_job_ready ? ls_offer_r + 1'b1 : '0;
      fft_offer_r <= i_fft_job_valid && !fft_job_ready ? fft_offer_r + 1'b1 : '0;
    end
  end


  // Blocks: count, feed gap and order, with one watched block
  logic [COUNT_W-1:0] blocks_r;
  logic [ WAIT_W-1:0] feed_gap_r;
  logic               block_watch_r;
  logic [COUNT_W-1:0] block_ahead_r;
  logic               block_inverse_r;
  logic [ LINK_W-1:0] block_link_r;
  logic               block_watch_ls;
  logic               block_watch_fft;
  logic [COUNT_W-1:0] blocks_before;
  logic [   ID_W-1:0] block_job_r;
  logic               block_slot_r;
  logic               block_fired_r;

  assign block_watch_ls  = ls_push && !(fft_accept && i_watch_fft);
  assign block_watch_fft = fft_accept && !(ls_push && !i_watch_fft);
  assign blocks_before   = blocks_r - COUNT_W'(feed_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocks_r <= '0;
      feed_gap_r <= '0;
      block_watch_r <= 1'b0;
      block_ahead_r <= '0;
      block_inverse_r <= 1'b0;
      block_link_r <= '0;
    end else begin
      blocks_r   <= blocks_r + COUNT_W'(ls_push) + COUNT_W'(fft_accept) - COUNT_W'(feed_start);
      feed_gap_r <= feed_valid || blocks_r == '0 ? '0 : feed_gap_r + 1'b1;
      if (block_watch_r && !block_inverse_r && u_refill.fft_launch &&
          u_refill.u_forward.queue_head_r == block_slot_r) begin
        block_fired_r <= 1'b1;
      end
      if (block_watch_r && feed_start) begin
        if (block_ahead_r == '0) block_watch_r <= 1'b0;
        else block_ahead_r <= block_ahead_r - 1'b1;
      end
      if (!block_watch_r && i_watch_block && (block_watch_ls || block_watch_fft)) begin
        block_watch_r <= 1'b1;
        block_inverse_r <= block_watch_ls;
        block_link_r <= block_watch_ls ? i_ls_job.link : i_fft_job.link;
        block_job_r <= u_refill.accept_id;
        block_slot_r <= u_refill.u_forward.queue_tail_r;
        block_fired_r <= 1'b0;
        block_ahead_r <= blocks_before + COUNT_W'(block_watch_fft && ls_push);
      end
    end
  end


  // Excision passes: count, gap and order, with one watched pass
  logic [COUNT_W-1:0] passes_r;
  logic [ WAIT_W-1:0] excise_gap_r;
  logic               pass_watch_r;
  logic [COUNT_W-1:0] pass_ahead_r;
  logic [ LINK_W-1:0] pass_link_r;
  logic [   ID_W-1:0] pass_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passes_r <= '0;
      excise_gap_r <= '0;
      pass_watch_r <= 1'b0;
      pass_ahead_r <= '0;
      pass_link_r <= '0;
      pass_job_r <= '0;
    end else begin
      passes_r <= passes_r + COUNT_W'(excise_accept) - COUNT_W'(excise_done);
      excise_gap_r <= excise_done || passes_r == '0 ? '0 : excise_gap_r + 1'b1;
      if (pass_watch_r && excise_done) begin
        if (pass_ahead_r == '0) pass_watch_r <= 1'b0;
        else pass_ahead_r <= pass_ahead_r - 1'b1;
      end
      if (!pass_watch_r && i_watch_excise && excise_accept) begin
        pass_watch_r <= 1'b1;
        pass_link_r  <= i_ls_job.link;
        pass_job_r   <= u_refill.accept_id;
        pass_ahead_r <= passes_r - COUNT_W'(excise_done);
      end
    end
  end



  // Lemmas for the induction. A launched LS job sits in the read and align
  // pipeline at exactly the places its age since the launch gives, the job
  // ring, the block order and the forward queue agree, and a scheduled launch
  // never comes before the reads in progress end.
  localparam int STAGES = 26;
  localparam int AGE_W = 7;
  localparam logic [1:0] PATH_ALL = 2'd0;
  localparam logic [1:0] PATH_REFILL = 2'd1;
  localparam logic [1:0] PATH_INTERP = 2'd2;
  localparam logic [1:0] PATH_EXCISE = 2'd3;

  typedef logic signed [AGE_W+1:0] span_t;

  logic [LS_JOBS-1:0][AGE_W-1:0] age_r;
  logic [STAGES-1:0] stage_valid;
  logic [STAGES-1:0] stage_last;
  logic [STAGES-1:0] stage_first;
  logic [STAGES-1:0][ID_W-1:0] stage_id;
  logic [STAGES-1:0] stage_tagged;
  logic [STAGES-1:0] stage_excise;
  logic [STAGES-1:0] stage_interp;
  logic [STAGES-1:0] stage_pre;
  logic [STAGES-1:0][4:0] stage_pos;
  logic [STAGES-1:0][1:0] stage_path;
  logic [ID_W:0] ring_used;
  logic [LS_JOBS-1:0] in_ring;
  logic [3:0] order_ls;
  logic [2:0] ring_inverse;
  logic pipe_ok;
  logic ring_ok;
  logic order_ok;
  logic read_ok;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LS_JOBS; j++) begin
      if (!i_rst_n || u_refill.u_jobs.busy_clear[j]) begin
        age_r[j] <= '0;
      end else if (u_refill.ls_launch && u_refill.launch_id == ID_W'(j)) begin
        age_r[j] <= AGE_W'(1);
      end else if (age_r[j] != '0) begin
        age_r[j] <= age_r[j] + 1'b1;
      end
    end
  end

  function automatic logic [1:0] job_path(input int j);
    if (u_refill.u_jobs.record_r[j].excise) return PATH_EXCISE;
    if (u_refill.u_jobs.record_r[j].interp) return PATH_INTERP;
    return PATH_REFILL;
  endfunction

  function automatic span_t job_reads(input int j);
    return span_t'(words) + span_t'(u_refill.u_jobs.record_r[j].interp);
  endfunction

  // Position of the last word's result: refill register, ramp output or
  // excision result
  function automatic logic [4:0] job_done(input int j);
    if (u_refill.u_jobs.record_r[j].excise) return 5'd12;
    if (u_refill.u_jobs.record_r[j].interp) return 5'd19;
    return 5'd8;
  endfunction

  // Excision test stages, which a build without excision does not have
  logic [4:0] excise_valid;
  logic [4:0] excise_last;
  logic [4:0] excise_first;
  logic [4:0][ID_W-1:0] excise_id;

  if (EXCISION_EN != 0) begin : g_excise_stages
    assign excise_valid = {
      u_refill.g_excise.u_excise.done_r,
      u_refill.g_excise.u_excise.test_tag_r.valid,
      u_refill.g_excise.u_excise.distance_tag_r.valid,
      u_refill.g_excise.u_excise.square_tag_r.valid,
      u_refill.g_excise.u_excise.diff_tag_r.valid
    };
    assign excise_last = {
      1'b1,
      u_refill.g_excise.u_excise.test_tag_r.last,
      u_refill.g_excise.u_excise.distance_tag_r.last,
      u_refill.g_excise.u_excise.square_tag_r.last,
      u_refill.g_excise.u_excise.diff_tag_r.last
    };
    assign excise_first = {
      1'b0,
      u_refill.g_excise.u_excise.test_tag_r.first,
      u_refill.g_excise.u_excise.distance_tag_r.first,
      u_refill.g_excise.u_excise.square_tag_r.first,
      u_refill.g_excise.u_excise.diff_tag_r.first
    };
    assign excise_id = {
      u_refill.g_excise.u_excise.done_id_r,
      u_refill.g_excise.u_excise.test_tag_r.id,
      u_refill.g_excise.u_excise.distance_tag_r.id,
      u_refill.g_excise.u_excise.square_tag_r.id,
      u_refill.g_excise.u_excise.diff_tag_r.id
    };
  end else begin : g_no_excise_stages
    assign excise_valid = '0;
    assign excise_last  = '0;
    assign excise_first = '0;
    assign excise_id    = '0;
  end

  always_comb begin
    stage_valid = '0;
    stage_last = '0;
    stage_first = '0;
    stage_id = '0;
    stage_tagged = '0;
    stage_excise = '0;
    stage_interp = '0;
    stage_pre = '0;
    stage_pos = '0;
    stage_path = '0;

    // Reads and their tags
    stage_valid[0] = u_refill.u_reader.read_active_r;
    stage_id[0] = u_refill.u_reader.read_id_r;
    stage_last[0] = u_refill.u_reader.read_left_r == 7'd1;
    for (int k = 1; k <= 4; k++) begin
      stage_valid[k] = u_refill.u_reader.delay_r[k].valid;
      stage_last[k] = u_refill.u_reader.delay_r[k].last;
      stage_first[k] = u_refill.u_reader.delay_r[k].first;
      stage_id[k] = u_refill.u_reader.delay_r[k].id;
      stage_tagged[k] = 1'b1;
      stage_excise[k] = u_refill.u_reader.delay_r[k].excise;
      stage_interp[k] = u_refill.u_reader.delay_r[k].interp;
      stage_pre[k] = u_refill.u_reader.delay_r[k].pre;
      stage_pos[k] = 5'(k);
    end

    // Alignment
    stage_valid[5] = u_refill.u_front.capture_tag_r.valid;
    stage_last[5] = u_refill.u_front.capture_tag_r.last;
    stage_first[5] = u_refill.u_front.capture_tag_r.first;
    stage_id[5] = u_refill.u_front.capture_tag_r.id;
    stage_excise[5] = u_refill.u_front.capture_tag_r.excise;
    stage_interp[5] = u_refill.u_front.capture_tag_r.interp;
    stage_pre[5] = u_refill.u_front.capture_tag_r.pre;
    stage_valid[6] = u_refill.u_front.round_tag_r.valid;
    stage_last[6] = u_refill.u_front.round_tag_r.last;
    stage_first[6] = u_refill.u_front.round_tag_r.first;
    stage_id[6] = u_refill.u_front.round_tag_r.id;
    stage_excise[6] = u_refill.u_front.round_tag_r.excise;
    stage_interp[6] = u_refill.u_front.round_tag_r.interp;
    stage_pre[6] = u_refill.u_front.round_tag_r.pre;
    stage_valid[7] = u_refill.u_front.shift_tag_r.valid;
    stage_last[7] = u_refill.u_front.shift_tag_r.last;
    stage_first[7] = u_refill.u_front.shift_tag_r.first;
    stage_id[7] = u_refill.u_front.shift_tag_r.id;
    stage_excise[7] = u_refill.u_front.shift_tag_r.excise;
    stage_interp[7] = u_refill.u_front.shift_tag_r.interp;
    stage_pre[7] = u_refill.u_front.shift_tag_r.pre;
    for (int k = 5; k <= 7; k++) begin
      stage_tagged[k] = 1'b1;
      stage_pos[k] = 5'(k);
    end

    // Refill feed
    stage_valid[8] = u_refill.refill_valid_r;
    stage_last[8] = u_refill.refill_last_r;
    stage_first[8] = u_refill.refill_first_r;
    stage_id[8] = u_refill.refill_id_r;
    stage_pos[8] = 5'd8;
    stage_path[8] = PATH_REFILL;

    // Interpolating feed: window, then the ramp stages
    for (int k = 0; k <= 4; k++) begin
      stage_valid[9+k] = u_refill.u_interp.window_r[k].valid;
      stage_last[9+k] = u_refill.u_interp.window_r[k].last;
      stage_first[9+k] = u_refill.u_interp.window_r[k].first;
      stage_id[9+k] = u_refill.u_interp.window_r[k].id;
      stage_pre[9+k] = u_refill.u_interp.window_r[k].pre;
      stage_tagged[9+k] = 1'b1;
      stage_interp[9+k] = 1'b1;
      stage_pos[9+k] = 5'(12 - k);
      stage_path[9+k] = PATH_INTERP;
    end
    stage_valid[14] = u_refill.u_interp.near_tag_r.valid;
    stage_last[14] = u_refill.u_interp.near_tag_r.last;
    stage_first[14] = u_refill.u_interp.near_tag_r.first;
    stage_id[14] = u_refill.u_interp.near_tag_r.id;
    stage_valid[15] = u_refill.u_interp.anchor_tag_r.valid;
    stage_last[15] = u_refill.u_interp.anchor_tag_r.last;
    stage_first[15] = u_refill.u_interp.anchor_tag_r.first;
    stage_id[15] = u_refill.u_interp.anchor_tag_r.id;
    stage_valid[16] = u_refill.u_interp.span_tag_r.valid;
    stage_last[16] = u_refill.u_interp.span_tag_r.last;
    stage_first[16] = u_refill.u_interp.span_tag_r.first;
    stage_id[16] = u_refill.u_interp.span_tag_r.id;
    stage_valid[17] = u_refill.u_interp.recip_tag_r.valid;
    stage_last[17] = u_refill.u_interp.recip_tag_r.last;
    stage_first[17] = u_refill.u_interp.recip_tag_r.first;
    stage_id[17] = u_refill.u_interp.recip_tag_r.id;
    stage_valid[18] = u_refill.u_interp.fraction_tag_r.valid;
    stage_last[18] = u_refill.u_interp.fraction_tag_r.last;
    stage_first[18] = u_refill.u_interp.fraction_tag_r.first;
    stage_id[18] = u_refill.u_interp.fraction_tag_r.id;
    stage_valid[19] = u_refill.u_interp.product_tag_r.valid;
    stage_last[19] = u_refill.u_interp.product_tag_r.last;
    stage_first[19] = u_refill.u_interp.product_tag_r.first;
    stage_id[19] = u_refill.u_interp.product_tag_r.id;
    stage_valid[20] = u_refill.u_interp.out_tag_r.valid;
    stage_last[20] = u_refill.u_interp.out_tag_r.last;
    stage_first[20] = u_refill.u_interp.out_tag_r.first;
    stage_id[20] = u_refill.u_interp.out_tag_r.id;
    for (int k = 14; k <= 20; k++) begin
      stage_pos[k]  = 5'(k - 1);
      stage_path[k] = PATH_INTERP;
    end

    // Excision test
    for (int k = 0; k <= 4; k++) begin
      stage_valid[21+k] = excise_valid[k];
      stage_last[21+k] = excise_last[k];
      stage_first[21+k] = excise_first[k];
      stage_id[21+k] = excise_id[k];
    end
    for (int k = 21; k <= 25; k++) begin
      stage_pos[k]  = 5'(k - 13);
      stage_path[k] = PATH_EXCISE;
    end
  end

  // Each stage holds word w = age - 1 - pos of its job, with the flags of w.
  // The ramp stages drop the group read ahead, and the result register holds
  // the last word only.
  function automatic logic word_here(input int k, input int j);
    span_t word;
    span_t reads;
    word  = span_t'(age_r[j]) - span_t'(1) - span_t'(stage_pos[k]);
    reads = job_reads(j);
    if (stage_path[k] != PATH_ALL && stage_path[k] != job_path(j)) return 1'b0;
    if (k >= 14 && k <= 20 && word < span_t'(1)) return 1'b0;
    if (k == 25 && word != reads - span_t'(1)) return 1'b0;
    return word >= span_t'(0) && word < reads;
  endfunction

  always_comb begin
    pipe_ok = 1'b1;
    for (int k = 0; k < STAGES; k++) begin
      if (stage_valid[k]) begin
        if (k != 0 && k != 25) begin
          pipe_ok &= stage_first[k] == (span_t'(age_r[stage_id[k]]) - span_t'(1) -
              span_t'(stage_pos[k]) == span_t'(u_refill.u_jobs.record_r[stage_id[k]].interp));
        end
        pipe_ok &= u_refill.u_jobs.busy_r[stage_id[k]] && u_refill.u_jobs.launched_r[stage_id[k]]
            && word_here(
            k, int'(stage_id[k])
        ) && stage_last[k] == (span_t'(age_r[stage_id[k]]) - span_t'(stage_pos[k]) == job_reads(
            int'(stage_id[k])
        ));
        if (stage_tagged[k]) begin
          pipe_ok &= stage_excise[k] == u_refill.u_jobs.record_r[stage_id[k]].excise &&
              stage_interp[k] == u_refill.u_jobs.record_r[stage_id[k]].interp &&
              stage_pre[k] == (u_refill.u_jobs.record_r[stage_id[k]].interp &&
              span_t'(age_r[stage_id[k]]) == span_t'(stage_pos[k]) + span_t'(1));
        end
      end
    end
    for (int j = 0; j < LS_JOBS; j++) begin
      if (u_refill.u_jobs.busy_r[j] && u_refill.u_jobs.launched_r[j]) begin
        for (int k = 0; k < STAGES; k++) begin
          if (word_here(k, j)) pipe_ok &= stage_valid[k] && stage_id[k] == ID_W'(j);
        end
        pipe_ok &= age_r[j] != '0 && span_t'(age_r[j]) <= job_reads(j) + span_t'(job_done(j));
      end else begin
        pipe_ok &= age_r[j] == '0;
      end
      if (u_refill.u_jobs.busy_r[j]) begin
        pipe_ok &= !(u_refill.u_jobs.record_r[j].excise && u_refill.u_jobs.record_r[j].interp) &&
            (EXCISION_EN != 0 || !u_refill.u_jobs.record_r[j].excise);
      end
    end
  end

  // Reader against the age of the job being read
  always_comb begin
    read_ok = 1'b1;
    if (u_refill.u_reader.read_active_r) begin
      read_ok = span_t'(u_refill.u_reader.read_left_r) ==
          job_reads(int'(u_refill.u_reader.read_id_r)) + span_t'(1) -
          span_t'(age_r[u_refill.u_reader.read_id_r]) && u_refill.u_reader.read_pre_r ==
          (u_refill.u_jobs.record_r[u_refill.u_reader.read_id_r].interp &&
           age_r[u_refill.u_reader.read_id_r] == AGE_W'(1));
    end
    if (u_refill.u_reader.read_active_r && !u_refill.u_reader.read_pre_r) begin
      read_ok &= span_t'(u_refill.u_reader.read_group_r) ==
          span_t'(age_r[u_refill.u_reader.read_id_r]) - span_t'(1) -
          span_t'(u_refill.u_jobs.record_r[u_refill.u_reader.read_id_r].interp);
    end
    if (u_refill.ls_pending_r) begin
      read_ok &= time_t'(u_refill.ls_reads_left) <= time_t'(u_refill.ls_wait_r) + time_t'(1);
    end
    if (u_refill.u_forward.read_active_r) begin
      read_ok &= u_refill.u_forward.read_left_r != '0 &&
          u_refill.u_forward.read_left_r <= 7'(words);
    end
    if (u_refill.fft_pending_r) begin
      read_ok &= time_t'(u_refill.fft_reads_left) <= time_t'(u_refill.fft_wait_r) + time_t'(1);
    end
  end

  // Job ring: waiting jobs are busy, and only an excision pass that slipped
  // ahead of a scheduled feed is launched inside it. Such a pass may finish
  // before the feed launches.
  assign ring_used = u_refill.u_jobs.ls_tail_r - u_refill.u_jobs.ls_head_r;

  always_comb begin
    logic [ID_W-1:0] ring_place;
    ring_ok = ring_used <= (ID_W + 1)'(LS_JOBS);
    ring_inverse = '0;
    for (int j = 0; j < LS_JOBS; j++) begin
      ring_place = ID_W'(j) - u_refill.u_jobs.ls_head_r[ID_W-1:0];
      in_ring[j] = (ID_W + 1)'(ring_place) < ring_used;
      if (in_ring[j]) begin
        if (u_refill.u_jobs.launched_r[j]) begin
          ring_ok &= ID_W'(j) == u_refill.u_jobs.next_id && u_refill.u_jobs.record_r[j].excise &&
              u_refill.ls_pending_r;
        end else begin
          ring_ok &= u_refill.u_jobs.busy_r[j];
        end
        if (!u_refill.u_jobs.record_r[j].excise) ring_inverse = ring_inverse + 1'b1;
      end else if (u_refill.u_jobs.busy_r[j]) begin
        ring_ok &= u_refill.u_jobs.launched_r[j];
      end
    end
    if (u_refill.ls_pending_r) begin
      ring_ok &= u_refill.ls_waiting && !u_refill.head_excise &&
          !u_refill.u_jobs.launched_r[u_refill.head_id];
    end
  end

  // Block order against the waiting jobs of both channels
  always_comb begin
    order_ls = '0;
    for (int k = 0; k < 8; k++) begin
      if (4'(k) < u_refill.order_count &&
          !u_refill.order_r[3'(u_refill.order_rd_r[2:0] + 3'(k))]) begin
        order_ls = order_ls + 1'b1;
      end
    end
  end

  assign order_ok = u_refill.order_count <= 4'd8 &&
      order_ls + 4'(u_refill.ls_pending_r) == 4'(ring_inverse) &&
      u_refill.order_count - order_ls + 4'(u_refill.fft_pending_r) ==
      4'(u_refill.u_forward.queue_count_r) &&
      u_refill.u_forward.queue_count_r <= 2'd2 &&
      (u_refill.u_forward.queue_tail_r ^ u_refill.u_forward.queue_head_r) ==
      u_refill.u_forward.queue_count_r[0];

  // Schedule: every span given ends by the time the engine input is free,
  // that time is the end of the last span given, and the spans of launched
  // inverse feeds never overlap
  time_t free_bound;
  time_t ls_end;
  time_t fft_end;
  time_t ls_wait;
  time_t fft_wait;
  logic  timing_ok;
  logic  tight_ok;

  assign ls_wait = time_t'(u_refill.ls_wait_r);
  assign fft_wait = time_t'(u_refill.fft_wait_r);
  assign ls_end = ls_wait + words +
      (u_refill.head_interp ? time_t'(u_refill.INTERP_LATENCY) : time_t'(u_refill.REFILL_LATENCY));
  assign fft_end = fft_wait + words + time_t'(u_refill.FORWARD_LATENCY);

  always_comb begin
    free_bound = time_t'(6);
    if (u_refill.ls_pending_r && ls_end > free_bound) free_bound = ls_end;
    if (u_refill.fft_pending_r && fft_end > free_bound) free_bound = fft_end;
    if (u_refill.u_forward.read_active_r &&
        time_t'(u_refill.u_forward.read_left_r) + time_t'(5) > free_bound) begin
      free_bound = time_t'(u_refill.u_forward.read_left_r) + time_t'(5);
    end
    for (int j = 0; j < LS_JOBS; j++) begin
      time_t block_end;
      block_end = words - time_t'(age_r[j]) + (u_refill.u_jobs.record_r[j].interp ?
          time_t'(u_refill.INTERP_LATENCY) : time_t'(u_refill.REFILL_LATENCY));
      if (u_refill.u_jobs.busy_r[j] && u_refill.u_jobs.launched_r[j] &&
          !u_refill.u_jobs.record_r[j].excise && block_end > free_bound) begin
        free_bound = block_end;
      end
    end
  end

  // Feed spans of launched inverse feeds, relative to now
  time_t [LS_JOBS-1:0] block_start;
  logic  [LS_JOBS-1:0] block_live;

  always_comb begin
    for (int j = 0; j < LS_JOBS; j++) begin
      block_start[j] = (u_refill.u_jobs.record_r[j].interp ? time_t'(u_refill.INTERP_LATENCY) :
          time_t'(u_refill.REFILL_LATENCY)) - time_t'(age_r[j]);
      block_live[j] = u_refill.u_jobs.busy_r[j] && u_refill.u_jobs.launched_r[j] &&
          !u_refill.u_jobs.record_r[j].excise;
    end
  end

  always_comb begin
    timing_ok = time_t'(u_refill.out_free_r) <= free_bound;
    for (int i = 0; i < LS_JOBS; i++) begin
      if (block_live[i]) begin
        timing_ok &= block_start[i] + words <= time_t'(u_refill.out_free_r) ||
            block_start[i] + words <= time_t'(2);
        if (u_refill.ls_pending_r) begin
          timing_ok &= block_start[i] + words <= ls_end - words;
        end
        for (int j = 0; j < LS_JOBS; j++) begin
          if (i != j && block_live[j]) begin
            timing_ok &= block_start[i] + words <= block_start[j] ||
                block_start[j] + words <= block_start[i];
          end
        end
      end
    end
    if (u_refill.ls_pending_r) timing_ok &= ls_end <= time_t'(u_refill.out_free_r);
    if (u_refill.fft_pending_r) timing_ok &= fft_end <= time_t'(u_refill.out_free_r);
  end

  // A wait is set from the engine input's free time or the reads in progress,
  // so it never exceeds what the blocks scheduled before it still hold. We
  // note which channel was scheduled last.
  logic later_ls_r;

  always_ff @(posedge i_clk) begin
    if (u_refill.reserve_ls) later_ls_r <= u_refill.fft_pending_r;
    else if (u_refill.reserve_fft) later_ls_r <= 1'b0;
  end

  time_t ls_other;
  time_t fft_other;
  time_t ls_reads;
  time_t fft_reads;

  assign ls_reads  = time_t'(u_refill.ls_reads_left) - time_t'(1);
  assign fft_reads = time_t'(u_refill.fft_reads_left) - time_t'(1);

  always_comb begin
    time_t shared;
    shared = time_t'(6);
    if (u_refill.u_forward.read_active_r &&
        time_t'(u_refill.u_forward.read_left_r) + time_t'(5) > shared) begin
      shared = time_t'(u_refill.u_forward.read_left_r) + time_t'(5);
    end
    for (int j = 0; j < LS_JOBS; j++) begin
      if (block_live[j] && block_start[j] + words > shared) begin
        shared = block_start[j] + words;
      end
    end
    ls_other = shared;
    if (u_refill.fft_pending_r && later_ls_r && fft_end > ls_other) ls_other = fft_end;
    fft_other = shared;
    if (u_refill.ls_pending_r && !later_ls_r && ls_end > fft_other) fft_other = ls_end;
  end

  always_comb begin
    tight_ok = 1'b1;
    if (u_refill.ls_pending_r) begin
      tight_ok &= ls_wait <= time_t'(0) || ls_wait <= ls_reads || ls_wait <= ls_other -
          (u_refill.head_interp ? time_t'(u_refill.INTERP_LATENCY) :
          time_t'(u_refill.REFILL_LATENCY));
    end
    if (u_refill.fft_pending_r) begin
      tight_ok &= fft_wait <= time_t'(0) || fft_wait <= fft_reads ||
          fft_wait <= fft_other - time_t'(u_refill.FORWARD_LATENCY);
    end
  end

  // Ranking of the oldest LS job, which a new LS job waits for: the cycles it
  // still holds its record. A launched job is done at a fixed age. A waiting
  // pass launches once the reads in progress end. A waiting feed first waits
  // for the forward feeds ahead of it in the block order, each of which
  // takes its span once the one before it has launched.
  logic [ID_W-1:0] oldest;
  time_t oldest_latency;
  time_t oldest_done;
  time_t ls_rank;
  logic [1:0] fft_ahead;

  assign oldest = u_refill.u_jobs.ls_tail_r[ID_W-1:0];
  assign oldest_latency = u_refill.u_jobs.record_r[oldest].interp ?
      time_t'(u_refill.INTERP_LATENCY) : time_t'(u_refill.REFILL_LATENCY);
  assign oldest_done = time_t'(job_reads(int'(oldest))) + time_t'(job_done(int'(oldest)));

  always_comb begin
    logic seen_ls;
    fft_ahead = '0;
    seen_ls   = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (4'(k) < u_refill.order_count) begin
        if (!u_refill.order_r[3'(u_refill.order_rd_r[2:0]+3'(k))]) seen_ls = 1'b1;
        else if (!seen_ls) fft_ahead = fft_ahead + 1'b1;
      end
    end
  end

  always_comb begin
    time_t read_end;
    time_t first_free;
    time_t fft_reserve;
    time_t engine_free;
    time_t own_reserve;
    time_t start;
    time_t fft_span;
    fft_span = words + time_t'(u_refill.FORWARD_LATENCY - 1);
    read_end = time_t'(u_refill.ls_reads_left) - time_t'(1);
    if (read_end < time_t'(0)) read_end = time_t'(0);
    fft_reserve = u_refill.fft_pending_r ? fft_wait + time_t'(1) : time_t'(0);
    first_free  = time_t'(u_refill.out_free_r);
    if (fft_reserve + fft_span > first_free) first_free = fft_reserve + fft_span;
    engine_free = fft_ahead == 2'd0 ? time_t'(u_refill.out_free_r) :
        first_free + words * time_t'(fft_ahead);
    own_reserve = fft_ahead == 2'd0 ? time_t'(0) :
        fft_ahead == 2'd1 ? fft_reserve + time_t'(1) : first_free - time_t'(4);
    start = engine_free;
    if (own_reserve + time_t'(1) + oldest_latency > start) begin
      start = own_reserve + time_t'(1) + oldest_latency;
    end
    if (read_end + oldest_latency > start) start = read_end + oldest_latency;

    ls_rank = '0;
    if (u_refill.u_jobs.busy_r[oldest]) begin
      if (u_refill.u_jobs.launched_r[oldest]) begin
        ls_rank = oldest_done - time_t'(age_r[oldest]) + time_t'(1);
      end else if (u_refill.u_jobs.record_r[oldest].excise) begin
        ls_rank = read_end + time_t'(1) + oldest_done;
      end else if (u_refill.ls_pending_r) begin
        ls_rank = ls_wait + time_t'(1) + oldest_done;
      end else begin
        ls_rank = start + words - time_t'(1);
      end
    end
  end

  // Ranking of the oldest forward job, which a new forward job waits for
  // while the queue is full: the cycles until it launches. Unless it already
  // has its span, it waits for the LS feeds ahead of it in the block order.
  // Their schedule is fixed by the ring, so we replay it: a pass launches
  // once the reads in progress end, and a feed takes its span once the job
  // before it has launched.
  time_t fft_rank;
  logic [2:0] ls_ahead;

  always_comb begin
    logic seen_fft;
    ls_ahead = '0;
    seen_fft = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (4'(k) < u_refill.order_count) begin
        if (u_refill.order_r[3'(u_refill.order_rd_r[2:0]+3'(k))]) seen_fft = 1'b1;
        else if (!seen_fft) ls_ahead = ls_ahead + 1'b1;
      end
    end
  end

  always_comb begin
    time_t head_time;
    time_t read_free;
    time_t engine_free;
    time_t launch;
    time_t reserve_last;
    time_t engine_last;
    time_t latency;
    logic [2:0] feeds;
    logic [ID_W-1:0] job;
    engine_free = time_t'(u_refill.out_free_r);
    read_free   = time_t'(u_refill.ls_reads_left) - time_t'(1);
    if (read_free < time_t'(0)) read_free = time_t'(0);
    head_time = time_t'(0);
    reserve_last = time_t'(0);
    engine_last = engine_free;
    feeds = '0;
    for (int place = 0; place < LS_JOBS; place++) begin
      job = u_refill.u_jobs.ls_head_r[ID_W-1:0] + ID_W'(place);
      latency = u_refill.u_jobs.record_r[job].interp ? time_t'(u_refill.INTERP_LATENCY) :
          time_t'(u_refill.REFILL_LATENCY);
      if ((ID_W + 1)'(place) < ring_used && feeds < ls_ahead) begin
        if (place == 0 && u_refill.ls_pending_r) begin
          launch = ls_wait;
          read_free = launch + job_reads(int'(job));
          head_time = launch + time_t'(1);
        end else if (u_refill.u_jobs.launched_r[job]) begin
          // slipped pass, already reading
        end else if (u_refill.u_jobs.record_r[job].excise) begin
          launch = head_time > read_free ? head_time : read_free;
          read_free = launch + words;
          head_time = launch + time_t'(1);
        end else begin
          reserve_last = head_time;
          launch = head_time + time_t'(1);
          if (engine_free - latency > launch) launch = engine_free - latency;
          if (read_free > launch) launch = read_free;
          engine_free = launch + latency + words;
          engine_last = engine_free;
          read_free = launch + job_reads(int'(job));
          head_time = launch + time_t'(1);
          feeds = feeds + 1'b1;
        end
      end
    end

    fft_rank = '0;
    if (u_refill.u_forward.queue_count_r == 2'd2) begin
      if (u_refill.fft_pending_r) begin
        fft_rank = fft_wait + time_t'(1);
      end else begin
        fft_rank = ls_ahead == '0 ? time_t'(2) : reserve_last + time_t'(3);
        if (engine_last - time_t'(5) > fft_rank) fft_rank = engine_last - time_t'(5);
        if (time_t'(u_refill.fft_reads_left) > fft_rank)
          fft_rank = time_t'(u_refill.fft_reads_left);
      end
    end
  end

  // Excision passes, in acceptance order: the launched ones by age, then the
  // waiting ones in ring order. The next result belongs to the oldest. If it
  // is still waiting, we replay the block order and the ring ahead of it, as
  // both channels take their spans in that order.
  time_t pass_next;
  logic [3:0] pass_count;
  logic [3:0] pass_older;
  logic pass_watch_ok;

  function automatic logic pass_before(input int i, input int j);
    logic [ID_W-1:0] place_i;
    logic [ID_W-1:0] place_j;
    place_i = ID_W'(i) - u_refill.u_jobs.ls_head_r[ID_W-1:0];
    place_j = ID_W'(j) - u_refill.u_jobs.ls_head_r[ID_W-1:0];
    if (u_refill.u_jobs.launched_r[i] && u_refill.u_jobs.launched_r[j]) return age_r[i] > age_r[j];
    if (u_refill.u_jobs.launched_r[i]) return 1'b1;
    if (u_refill.u_jobs.launched_r[j]) return 1'b0;
    return place_i < place_j;
  endfunction

  always_comb begin
    pass_count = '0;
    pass_older = '0;
    for (int j = 0; j < LS_JOBS; j++) begin
      if (u_refill.u_jobs.busy_r[j] && u_refill.u_jobs.record_r[j].excise) begin
        pass_count = pass_count + 1'b1;
        if (j != int'(pass_job_r) && pass_before(j, int'(pass_job_r)))
          pass_older = pass_older + 1'b1;
      end
    end
    pass_watch_ok = !pass_watch_r || (u_refill.u_jobs.busy_r[pass_job_r] &&
        u_refill.u_jobs.record_r[pass_job_r].excise &&
        u_refill.u_jobs.record_r[pass_job_r].link == pass_link_r && pass_older == pass_ahead_r);
  end

  always_comb begin
    time_t head_time;
    time_t read_free;
    time_t engine_free;
    time_t order_time;
    time_t fft_free;
    time_t fft_read_free;
    time_t reserve;
    time_t launch;
    time_t latency;
    time_t oldest_age;
    logic found;
    logic [3:0] entry;
    logic [ID_W-1:0] job;
    engine_free = time_t'(u_refill.out_free_r);
    order_time = time_t'(0);
    fft_free = u_refill.fft_pending_r ? fft_wait + time_t'(1) : time_t'(0);
    fft_read_free = u_refill.fft_pending_r ? fft_wait + words :
        time_t'(u_refill.fft_reads_left) - time_t'(1);
    read_free = time_t'(u_refill.ls_reads_left) - time_t'(1);
    if (read_free < time_t'(0)) read_free = time_t'(0);
    head_time = time_t'(0);
    entry = '0;
    found = 1'b0;
    pass_next = time_t'(0);
    for (int place = 0; place < LS_JOBS; place++) begin
      job = u_refill.u_jobs.ls_head_r[ID_W-1:0] + ID_W'(place);
      latency = u_refill.u_jobs.record_r[job].interp ? time_t'(u_refill.INTERP_LATENCY) :
          time_t'(u_refill.REFILL_LATENCY);
      if ((ID_W + 1)'(place) < ring_used && !found) begin
        if (place == 0 && u_refill.ls_pending_r) begin
          launch = ls_wait;
          read_free = launch + job_reads(int'(job));
          head_time = launch + time_t'(1);
        end else if (u_refill.u_jobs.launched_r[job]) begin
          // slipped pass, counted by age below
        end else if (u_refill.u_jobs.record_r[job].excise) begin
          launch = head_time > read_free ? head_time : read_free;
          pass_next = launch + words + time_t'(job_done(int'(job)));
          found = 1'b1;
        end else begin
          // forward feeds ahead of this feed in the block order
          for (int step = 0; step < 3; step++) begin
            if (entry < u_refill.order_count &&
                u_refill.order_r[3'(u_refill.order_rd_r[2:0] + 3'(entry))]) begin
              reserve = order_time > fft_free ? order_time : fft_free;
              launch  = reserve + time_t'(1);
              if (engine_free - time_t'(u_refill.FORWARD_LATENCY) > launch) begin
                launch = engine_free - time_t'(u_refill.FORWARD_LATENCY);
              end
              if (fft_read_free > launch) launch = fft_read_free;
              engine_free = launch + time_t'(u_refill.FORWARD_LATENCY) + words;
              fft_read_free = launch + words;
              fft_free = launch + time_t'(1);
              order_time = reserve + time_t'(1);
              entry = entry + 1'b1;
            end
          end
          reserve = order_time > head_time ? order_time : head_time;
          launch  = reserve + time_t'(1);
          if (engine_free - latency > launch) launch = engine_free - latency;
          if (read_free > launch) launch = read_free;
          engine_free = launch + latency + words;
          read_free = launch + job_reads(int'(job));
          head_time = launch + time_t'(1);
          order_time = reserve + time_t'(1);
          entry = entry + 1'b1;
        end
      end
    end

    // A launched pass is older than every waiting one
    oldest_age = time_t'(0);
    for (int j = 0; j < LS_JOBS; j++) begin
      if (u_refill.u_jobs.busy_r[j] && u_refill.u_jobs.launched_r[j] &&
          u_refill.u_jobs.record_r[j].excise && time_t'(age_r[j]) > oldest_age) begin
        oldest_age = time_t'(age_r[j]);
      end
    end
    if (oldest_age != time_t'(0)) begin
      pass_next = words + time_t'(12) - oldest_age;
    end
  end

  assign o_excise_gap_ok = time_t'(excise_gap_r) < excise_gap_max &&
      passes_r == pass_count && (passes_r == '0 ||
      time_t'(excise_gap_r) + pass_next < excise_gap_max);
  assign o_excise_order_ok = (!excise_done || passes_r != '0) &&
      (!pass_watch_r || pass_ahead_r < passes_r) && passes_r == pass_count && pass_watch_ok &&
      (!pass_watch_r || !excise_done || pass_ahead_r != '0 || excise_result.link == pass_link_r);

  localparam int FORWARD_AGE_W = 7;

  // Forward feeds: age since the last launch, and the read and latency
  // stages it gives, one word per stage from the launch on
  logic [FORWARD_AGE_W-1:0] forward_age_r;
  logic [4:0][1:0] forward_stage;
  logic forward_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_age_r <= '0;
    end else if (u_refill.fft_launch) begin
      forward_age_r <= FORWARD_AGE_W'(1);
    end else if (forward_age_r != '0 && forward_age_r != '1) begin
      forward_age_r <= forward_age_r + 1'b1;
    end
  end

  always_comb begin
    forward_stage[0] = {u_refill.u_forward.read_active_r, u_refill.u_forward.read_first_r};
    forward_stage[1] = {u_refill.u_forward.issue_r.valid, u_refill.u_forward.issue_r.first};
    forward_stage[2] = {u_refill.u_forward.wait_r.valid, u_refill.u_forward.wait_r.first};
    forward_stage[3] = {u_refill.u_forward.capture_r.valid, u_refill.u_forward.capture_r.first};
    forward_stage[4] = {u_refill.u_forward.out_valid_r, u_refill.u_forward.out_first_r};
    forward_ok = !u_refill.u_forward.read_active_r ||
        time_t'(u_refill.u_forward.read_left_r) == words + time_t'(1) - time_t'(forward_age_r);
    for (int k = 0; k <= 4; k++) begin
      if (forward_age_r != '0 && time_t'(forward_age_r) - time_t'(1 + k) >= time_t'(0) &&
          time_t'(forward_age_r) - time_t'(1 + k) < words) begin
        forward_ok &= forward_stage[k][1] &&
            forward_stage[k][0] == (time_t'(forward_age_r) == time_t'(1 + k));
      end else begin
        forward_ok &= !forward_stage[k][0] && (k != 0 || !forward_stage[k][1]);
      end
    end
    if (u_refill.fft_pending_r) begin
      forward_ok &= forward_age_r == '0 || time_t'(forward_age_r) + fft_wait >= words;
    end
  end

  // Spans of the engine input: launched inverse feeds, the last forward feed
  // and the scheduled feeds of both channels
  localparam int SPANS = LS_JOBS + 3;

  time_t [SPANS-1:0] span_first;
  logic  [SPANS-1:0] span_live;

  always_comb begin
    for (int j = 0; j < LS_JOBS; j++) begin
      span_first[j] = block_start[j];
      span_live[j]  = block_live[j];
    end
    span_first[LS_JOBS] = time_t'(u_refill.FORWARD_LATENCY) - time_t'(forward_age_r);
    span_live[LS_JOBS] = forward_age_r != '0 &&
        time_t'(forward_age_r) < time_t'(u_refill.FORWARD_LATENCY) + words;
    span_first[LS_JOBS+1] = ls_end - words;
    span_live[LS_JOBS+1] = u_refill.ls_pending_r;
    span_first[LS_JOBS+2] = fft_end - words;
    span_live[LS_JOBS+2] = u_refill.fft_pending_r;
  end

  // Feed gap: the cycles until the next block starts on the engine input.
  // A launched or scheduled block starts at a fixed time, and blocks start
  // in order, so without one we replay the first entry of the block order.
  time_t feed_next;
  logic [3:0] blocks_out;
  logic feed_ok;

  always_comb begin
    time_t head_time;
    time_t read_free;
    time_t launch;
    time_t latency;
    time_t start;
    logic found;
    logic [ID_W-1:0] job;

    feed_next  = time_t'(1023);
    blocks_out = u_refill.order_count + 4'(u_refill.ls_pending_r) + 4'(u_refill.fft_pending_r);
    for (int j = 0; j < LS_JOBS; j++) begin
      start = block_start[j];
      if (block_live[j] && start >= time_t'(0)) begin
        blocks_out = blocks_out + 1'b1;
        if (start < feed_next) feed_next = start;
      end
    end
    if (forward_age_r != '0 && time_t'(forward_age_r) <= time_t'(u_refill.FORWARD_LATENCY)) begin
      blocks_out = blocks_out + 1'b1;
      start = time_t'(u_refill.FORWARD_LATENCY) - time_t'(forward_age_r);
      if (start < feed_next) feed_next = start;
    end
    if (u_refill.ls_pending_r && ls_end - words < feed_next) begin
      feed_next = ls_end - words;
    end
    if (u_refill.fft_pending_r && fft_end - words < feed_next) begin
      feed_next = fft_end - words;
    end

    // First entry of the block order
    if (feed_next == time_t'(1023) && u_refill.order_count != '0) begin
      if (u_refill.order_head) begin
        launch = time_t'(1);
        if (time_t'(u_refill.out_free_r) - time_t'(u_refill.FORWARD_LATENCY) > launch) begin
          launch = time_t'(u_refill.out_free_r) - time_t'(u_refill.FORWARD_LATENCY);
        end
        if (time_t'(u_refill.fft_reads_left) - time_t'(1) > launch) begin
          launch = time_t'(u_refill.fft_reads_left) - time_t'(1);
        end
        feed_next = launch + time_t'(u_refill.FORWARD_LATENCY);
      end else begin
        read_free = time_t'(u_refill.ls_reads_left) - time_t'(1);
        if (read_free < time_t'(0)) read_free = time_t'(0);
        head_time = time_t'(0);
        found = 1'b0;
        for (int place = 0; place < LS_JOBS; place++) begin
          job = u_refill.u_jobs.ls_head_r[ID_W-1:0] + ID_W'(place);
          latency = u_refill.u_jobs.record_r[job].interp ? time_t'(u_refill.INTERP_LATENCY) :
              time_t'(u_refill.REFILL_LATENCY);
          if ((ID_W + 1)'(place) < ring_used && !found && !u_refill.u_jobs.launched_r[job]) begin
            if (u_refill.u_jobs.record_r[job].excise) begin
              launch = head_time > read_free ? head_time : read_free;
              read_free = launch + words;
              head_time = launch + time_t'(1);
            end else begin
              launch = head_time + time_t'(1);
              if (time_t'(u_refill.out_free_r) - latency > launch) begin
                launch = time_t'(u_refill.out_free_r) - latency;
              end
              if (read_free > launch) launch = read_free;
              feed_next = launch + latency;
              found = 1'b1;
            end
          end
        end
      end
    end

    feed_ok = forward_ok && blocks_out == blocks_r;
    for (int j = 0; j < LS_JOBS; j++) begin
      if (block_live[j] && block_start[j] == time_t'(0)) feed_ok &= feed_valid && feed_first;
    end

    // Spans on the engine input never overlap, and each ends by the free time
    for (int i = 0; i < SPANS; i++) begin
      if (span_live[i]) begin
        feed_ok &= span_first[i] + words <= time_t'(u_refill.out_free_r) ||
            span_first[i] + words <= time_t'(2);
        for (int j = i + 1; j < SPANS; j++) begin
          if (span_live[j]) begin
            feed_ok &= span_first[i] + words <= span_first[j] ||
                span_first[j] + words <= span_first[i];
          end
        end
      end
    end
    if (forward_age_r == FORWARD_AGE_W'(u_refill.FORWARD_LATENCY))
      feed_ok &= feed_valid && feed_first;
    if (feed_start) begin
      logic starting;
      starting = forward_age_r == FORWARD_AGE_W'(u_refill.FORWARD_LATENCY);
      for (int j = 0; j < LS_JOBS; j++) begin
        if (block_live[j] && block_start[j] == time_t'(0)) starting = 1'b1;
      end
      feed_ok &= starting;
    end
    if (blocks_r != '0) feed_ok &= time_t'(feed_gap_r) + feed_next < feed_gap_max;
  end

  assign o_feed_gap_ok = time_t'(feed_gap_r) < feed_gap_max && feed_ok;

  // Block order. The blocks not yet started are the launched and scheduled
  // ones, by start time, then the entries of the block order. The watched
  // block is a job record, or a forward queue entry until it launches, and
  // as many blocks are ahead of it as start before it.
  logic [3:0] watch_ahead;
  logic watch_ok;
  logic tag_ok;

  always_comb begin
    time_t watch_start;
    logic watch_reserved;
    logic [3:0] reserved_count;
    logic [3:0] order_place;
    logic [3:0] kind_seen;
    logic [2:0] kind_rank;
    logic [ID_W-1:0] place_watch;
    logic [ID_W-1:0] place_other;
    logic [ID_W-1:0] job;
    logic in_queue;

    watch_ok = 1'b1;
    watch_reserved = 1'b0;
    watch_start = '0;
    kind_rank = '0;

    if (block_inverse_r) begin
      job = block_job_r;
      watch_ok = u_refill.u_jobs.busy_r[job] && !u_refill.u_jobs.record_r[job].excise &&
          u_refill.u_jobs.record_r[job].link == block_link_r;
      if (u_refill.u_jobs.launched_r[job]) begin
        watch_reserved = 1'b1;
        watch_start = block_start[job];
      end else if (u_refill.ls_pending_r && job == u_refill.head_id) begin
        watch_reserved = 1'b1;
        watch_start = ls_end - words;
      end else begin
        place_watch = job - u_refill.u_jobs.ls_head_r[ID_W-1:0];
        for (int j = 0; j < LS_JOBS; j++) begin
          place_other = ID_W'(j) - u_refill.u_jobs.ls_head_r[ID_W-1:0];
          if (in_ring[j] && place_other < place_watch && !u_refill.u_jobs.record_r[j].excise &&
              !u_refill.u_jobs.launched_r[j] &&
              !(u_refill.ls_pending_r && ID_W'(j) == u_refill.head_id)) begin
            kind_rank = kind_rank + 1'b1;
          end
        end
      end
    end else begin
      in_queue = 2'(block_slot_r ^ u_refill.u_forward.queue_head_r) <
          u_refill.u_forward.queue_count_r;
      if (!block_fired_r) begin
        watch_ok &= in_queue;
        watch_ok &= u_refill.u_forward.queue_r[block_slot_r].link == block_link_r;
        if (u_refill.fft_pending_r && block_slot_r == u_refill.u_forward.queue_head_r) begin
          watch_reserved = 1'b1;
          watch_start = fft_end - words;
        end else begin
          kind_rank = 3'(block_slot_r ^ u_refill.u_forward.queue_head_r) -
              3'(u_refill.fft_pending_r);
        end
      end else begin
        watch_ok = u_refill.u_forward.read_tag_r.link == block_link_r && forward_age_r != '0 &&
            time_t'(forward_age_r) <= time_t'(u_refill.FORWARD_LATENCY);
        watch_reserved = 1'b1;
        watch_start = time_t'(u_refill.FORWARD_LATENCY) - time_t'(forward_age_r);
      end
    end

    if (watch_reserved) watch_ok &= watch_start >= time_t'(0);

    // Started blocks are no longer counted
    reserved_count = '0;
    watch_ahead = '0;
    for (int i = 0; i < SPANS; i++) begin
      if (span_live[i] && span_first[i] >= time_t'(0)) begin
        reserved_count = reserved_count + 1'b1;
        if (span_first[i] < watch_start) watch_ahead = watch_ahead + 1'b1;
      end
    end
    if (!watch_reserved) begin
      order_place = '0;
      kind_seen   = '0;
      for (int k = 7; k >= 0; k--) begin
        if (4'(k) < u_refill.order_count &&
            u_refill.order_r[3'(u_refill.order_rd_r[2:0] + 3'(k))] == !block_inverse_r) begin
          order_place = 4'(k);
        end
      end
      for (int k = 0; k < 8; k++) begin
        if (4'(k) < u_refill.order_count &&
            u_refill.order_r[3'(u_refill.order_rd_r[2:0] + 3'(k))] == !block_inverse_r) begin
          if (kind_seen == 4'(kind_rank)) order_place = 4'(k);
          kind_seen = kind_seen + 1'b1;
        end
      end
      watch_ok &= kind_seen > 4'(kind_rank);
      watch_ahead = reserved_count + order_place;
    end
  end

  // Tags of the first word of a block, from the job record or the forward
  // read that launched it
  always_comb begin
    tag_ok = 1'b1;
    for (int j = 0; j < LS_JOBS; j++) begin
      if (block_live[j] && block_start[j] == time_t'(0)) begin
        tag_ok &= feed_tag.inverse && feed_tag.link == u_refill.u_jobs.record_r[j].link;
      end
    end
    if (forward_age_r == FORWARD_AGE_W'(u_refill.FORWARD_LATENCY)) begin
      tag_ok &= !feed_tag.inverse && feed_tag.link == u_refill.u_forward.read_tag_r.link;
    end
    if (forward_age_r != '0 && time_t'(forward_age_r) <= words + time_t'(2)) begin
      tag_ok &= !u_refill.u_forward.read_tag_r.inverse;
      if (time_t'(forward_age_r) >= time_t'(2)) begin
        tag_ok &= u_refill.u_forward.issue_r.tag.link == u_refill.u_forward.read_tag_r.link &&
            !u_refill.u_forward.issue_r.tag.inverse;
      end
      if (time_t'(forward_age_r) >= time_t'(3)) begin
        tag_ok &= u_refill.u_forward.wait_r.tag.link == u_refill.u_forward.read_tag_r.link &&
            !u_refill.u_forward.wait_r.tag.inverse;
      end
      if (time_t'(forward_age_r) >= time_t'(4)) begin
        tag_ok &= u_refill.u_forward.capture_r.tag.link == u_refill.u_forward.read_tag_r.link &&
            !u_refill.u_forward.capture_r.tag.inverse;
      end
      if (time_t'(forward_age_r) >= time_t'(5)) begin
        tag_ok &= u_refill.u_forward.out_tag_r.link == u_refill.u_forward.read_tag_r.link &&
            !u_refill.u_forward.out_tag_r.inverse;
      end
    end
  end

  assign o_feed_order_ok = feed_ok && tag_ok && (!feed_start || blocks_r != '0) &&
      (!block_watch_r || (block_ahead_r < blocks_r && watch_ok && block_ahead_r == watch_ahead)) &&
      (!block_watch_r || !feed_start || block_ahead_r != '0 ||
       (feed_tag.inverse == block_inverse_r && feed_tag.link == block_link_r));

  assign o_accept_ls_ok = time_t'(ls_offer_r) < accept_max &&
      (u_refill.alive_r || ls_offer_r == '0) &&
      time_t'(ls_offer_r) + ls_rank < accept_max;
  assign o_accept_fft_ok = time_t'(fft_offer_r) < accept_max &&
      (u_refill.u_forward.alive_r || fft_offer_r == '0) &&
      time_t'(fft_offer_r) + fft_rank < accept_max;

  assign o_lemma_ok = pipe_ok && read_ok && ring_ok && order_ok && timing_ok && tight_ok;

endmodule
