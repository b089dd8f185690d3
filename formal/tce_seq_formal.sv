// Formal harness for the sequencer with refill, engine and tapdet as contracts
//
// tce_seq runs against the real bank state machine. Its neighbours become a
// set of open requests (a job offered, a block to return, a decision, a noise
// result, an excision result, the antenna step) that the harness answers in
// any order and at any time, except that once WINDOW cycles have passed
// without an answer it must answer one. The neighbours' own assertions bound
// each answer by RESPONSE_MAX cycles, and the proof shows that the sequencer
// never spends QUIET_MAX cycles with no request open, so the real units
// answer within every window as well. The detector's scans are one more
// request, answered within the scan bound of their start, and the windows
// stand still while they run.
module tce_seq_formal
  import tce_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ingest and output events
    input logic  i_claim,
    input bank_t i_claim_bank,
    input logic  i_abort,
    input bank_t i_abort_bank,
    input logic  i_queue,
    input bank_t i_queue_bank,
    input logic  i_drain_start,
    input logic  i_release,

    // Packet configuration and ingest record
    input cfg_t         [1:0] i_bank_cfg,
    input ingest_meta_t [1:0] i_meta,

    // Choices of the neighbour models
    input logic       i_ls_ready,
    input logic       i_fft_ready,
    input logic       i_block_go,
    input logic [1:0] i_block_link,
    input logic       i_decision_go,
    input logic [1:0] i_decision_link,
    input logic       i_noise_go,
    input logic [1:0] i_noise_link,
    input logic       i_excise_go,
    input logic [1:0] i_excise_link,
    input logic       i_excise_empty,
    input logic       i_antenna_go,
    input logic       i_detect_go,
    input logic       i_xform_idle,

    // Detector result, any value
    input detect_result_t i_detect
);

  localparam int NUM_BANKS = 2;
  localparam int WORDS = 8;
  localparam int LINKS_USED = 4;

  // Neighbour figures at N = 64, as checked by the assertions of tce_refill,
  // tce_xform and tce_tapdet
  localparam int ACCEPT_MAX = 6 * WORDS + 64;
  localparam int FEED_GAP_MAX = 3 * WORDS + 48;
  localparam int EXCISE_GAP_MAX = 7 * WORDS + 32 > ACCEPT_MAX ? 7 * WORDS + 32 : ACCEPT_MAX;
  localparam int LATENCY_MAX = 2 * WORDS + 32;
  localparam int DECISION_LATENCY = 8;
  localparam int NOISE_GAP_MAX = 32;
  localparam int ANTENNA_MAX = 16;

  // Detector scans, Nrx N/8 + Nrx (N/8 + 2) requests and a tail of 14 cycles,
  // as asserted in tce_ingest_detect
  localparam int DETECT_TAIL = 14;
  localparam int DETECT_ONE = (2 * WORDS + 2) + DETECT_TAIL;
  localparam int DETECT_TWO = 2 * (2 * WORDS + 2) + DETECT_TAIL;
  localparam int DETECT_W = 7;

  // A block may become the oldest before its feed has started, so its first
  // output word can trail the end of the previous block by a feed gap and the
  // engine latency.
  localparam int HEAD_MAX = FEED_GAP_MAX + LATENCY_MAX + 2;

  localparam int RESPONSE_MAX = HEAD_MAX;
  localparam int QUIET_MAX = LINKS + 16;
  localparam int WINDOW = RESPONSE_MAX + QUIET_MAX + 1;
  localparam int WINDOW_W = 8;

  // Proved bounds
  localparam int START_MAX = 4;
  localparam int LINK_RESPONSES_W = 5;
  localparam int AGE_W = 14;

  if (ACCEPT_MAX > RESPONSE_MAX || EXCISE_GAP_MAX > RESPONSE_MAX ||
      NOISE_GAP_MAX > RESPONSE_MAX || ANTENNA_MAX > RESPONSE_MAX ||
      DECISION_LATENCY > RESPONSE_MAX || WINDOW >= 1 << WINDOW_W ||
      DETECT_TWO >= 1 << DETECT_W) begin : g_bad_window
    $error("tce_seq_formal: WINDOW does not cover the neighbour figures");
  end

  // Banks
  bank_state_e [NUM_BANKS-1:0]       bank_state;
  logic        [NUM_BANKS-1:0][15:0] bank_seq;
  logic                              queued_valid;
  bank_t                             queued_bank;
  logic                              ready_valid;
  bank_t                             ready_bank;
  bank_t                             process_bank;
  bank_t                             drain_bank;
  logic                              process_start;
  logic                              process_done;
  logic        [NUM_BANKS-1:0]       is_process;
  logic                              started_r;
  logic                              ingest_legal;
  logic                              drain_legal;

  // Both units run with their default parameters, two banks and excision
  // built in
  tce_formal_banks #(
      .NUM_BANKS(NUM_BANKS)
  ) u_banks (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_claim        (i_claim),
      .i_claim_bank   (i_claim_bank),
      .i_abort        (i_abort),
      .i_abort_bank   (i_abort_bank),
      .i_queue        (i_queue),
      .i_queue_bank   (i_queue_bank),
      .i_process_start(process_start),
      .i_process_done (process_done),
      .i_drain_start  (i_drain_start),
      .i_release      (i_release),
      .o_bank_state   (bank_state),
      .o_bank_seq     (bank_seq),
      .o_queued_valid (queued_valid),
      .o_queued_bank  (queued_bank),
      .o_ready_valid  (ready_valid),
      .o_ready_bank   (ready_bank),
      .o_process_bank (process_bank),
      .o_drain_bank   (drain_bank),
      .o_ingest       (),
      .o_queued       (),
      .o_process      (is_process),
      .o_ready        (),
      .o_drain        (),
      .o_started      (started_r),
      .o_checking     (),
      .o_ingest_legal (ingest_legal),
      .o_process_legal(),
      .o_drain_legal  (drain_legal),
      .o_start_wait   (),
      .o_process_age  ()
  );

  // Legal ingest and output pulses. Ingest may claim, abort or queue the
  // other bank at any time, which covers an abort between two training
  // symbols while a bank is processing.
  always_comb begin
    assume (ingest_legal && drain_legal);
  end

  // Proved configurations: N = 64, 1x1 or 2x2, one or two iterations, any
  // BETA and GAMMA, and antennas with or without known tones
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      assume (i_bank_cfg[b].n_log == 2'd0);
      assume (i_bank_cfg[b].nrx_m1 == i_bank_cfg[b].nss_m1);
      assume (i_bank_cfg[b].nrx_m1 <= 2'd1);
      assume (i_bank_cfg[b].niter_m1 <= 2'd1);
    end
  end

  // Sequencer
  logic                                        ls_job_valid;
  job_t                                        ls_job;
  logic                                        ls_job_ready;
  logic                                        fft_job_valid;
  job_t                                        fft_job;
  logic                                        fft_job_ready;
  logic                                        excise_done;
  excise_result_t                              excise_result;
  logic                                        xform_valid;
  logic                                        xform_first;
  logic                                        xform_last;
  xform_tag_t                                  xform_tag;
  logic                                        decision_valid;
  decision_t                                   decision;
  logic                                        noise_valid;
  noise_t                                      noise;
  logic                                        antenna_start;
  logic                                        antenna_valid;

  float_t         [    LINKS-1:0]              link_sigma2;
  logic           [    LINKS-1:0]              link_no_tones;
  link_result_t   [NUM_BANKS-1:0][  LINKS-1:0] link_result;
  float_t         [NUM_BANKS-1:0][NRX_MAX-1:0] antenna_noise;
  logic                                        detect_start;
  logic                                        detect_done;
  flag_count_t    [NUM_BANKS-1:0]              flag_count;

  tce_seq u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_queued_valid  (queued_valid),
      .i_queued_bank   (queued_bank),
      .i_process_bank  (process_bank),
      .i_bank_state    (bank_state),
      .o_process_start (process_start),
      .o_process_done  (process_done),
      .i_bank_cfg      (i_bank_cfg),
      .i_meta          (i_meta),
      .i_xform_idle    (i_xform_idle),
      .o_ls_job_valid  (ls_job_valid),
      .o_ls_job        (ls_job),
      .i_ls_job_ready  (ls_job_ready),
      .o_fft_job_valid (fft_job_valid),
      .o_fft_job       (fft_job),
      .i_fft_job_ready (fft_job_ready),
      .i_excise_done   (excise_done),
      .i_excise_result (excise_result),
      .i_xform_valid   (xform_valid),
      .i_xform_first   (xform_first),
      .i_xform_last    (xform_last),
      .i_xform_tag     (xform_tag),
      .i_xform_exp     ('0),
      .i_decision_valid(decision_valid),
      .i_decision      (decision),
      .i_noise_valid   (noise_valid),
      .i_noise         (noise),
      .o_antenna_start (antenna_start),
      .o_link_sigma2   (link_sigma2),
      .o_link_no_tones (link_no_tones),
      .i_antenna_valid (antenna_valid),
      .i_antenna_noise ('0),
      .o_detect_start  (detect_start),
      .i_detect_done   (detect_done),
      .i_detect        (i_detect),
      .o_link_result   (link_result),
      .o_antenna_noise (antenna_noise),
      .o_flag_count    (flag_count)
  );

  // Open requests, at most one of each kind per link
  logic [LINKS_USED-1:0]      block_pending_r;
  logic [LINKS_USED-1:0]      block_inverse_r;
  logic [           3:0]      out_left_r;
  logic [           1:0]      out_link_r;
  logic                       out_inverse_r;
  logic [LINKS_USED-1:0]      decision_pending_r;
  logic [LINKS_USED-1:0][1:0] noise_pending_r;
  logic [LINKS_USED-1:0]      excise_pending_r;
  logic                       antenna_pending_r;

  logic [LINKS_USED-1:0]      noise_open_links;
  logic                       ls_open;
  logic                       fft_open;
  logic                       block_open;
  logic                       decision_open;
  logic                       noise_open;
  logic                       excise_open;
  logic                       any_open;

  always_comb begin
    for (int l = 0; l < LINKS_USED; l++) noise_open_links[l] = noise_pending_r[l] != '0;
  end

  assign ls_open = ls_job_valid;
  assign fft_open = fft_job_valid;
  // A block may start in the cycle of the previous block's last word
  assign block_open = block_pending_r != '0 && out_left_r <= 4'd1;
  assign decision_open = decision_pending_r != '0;
  assign noise_open = noise_open_links != '0;
  assign excise_open = excise_pending_r != '0;
  assign any_open = ls_open || fft_open || block_open || decision_open || noise_open ||
      excise_open || antenna_pending_r;

  // Answer at will, and answer the first open kind at the end of a window
  logic [WINDOW_W-1:0] stall_r;
  logic                forced;
  logic                force_ls;
  logic                force_fft;
  logic                force_block;
  logic                force_decision;
  logic                force_noise;
  logic                force_excise;
  logic                force_antenna;

  assign forced = stall_r == WINDOW_W'(WINDOW - 1);
  assign force_ls = forced && ls_open;
  assign force_fft = forced && !ls_open && fft_open;
  assign force_block = forced && !ls_open && !fft_open && block_open;
  assign force_decision = forced && !ls_open && !fft_open && !block_open && decision_open;
  assign force_noise = forced && !ls_open && !fft_open && !block_open && !decision_open &&
      noise_open;
  assign force_excise = forced && !ls_open && !fft_open && !block_open && !decision_open &&
      !noise_open && excise_open;
  assign force_antenna = forced && !ls_open && !fft_open && !block_open && !decision_open &&
      !noise_open && !excise_open && antenna_pending_r;

  function automatic logic [1:0] pick(input logic [LINKS_USED-1:0] open, input logic [1:0] choice);
    pick = choice;
    if (!open[choice]) begin
      for (int l = LINKS_USED - 1; l >= 0; l--) begin
        if (open[l]) pick = 2'(l);
      end
    end
  endfunction

  // Jobs
  logic ls_fire;
  logic fft_fire;
  logic ls_inverse;
  logic excise_push;

  assign ls_job_ready = i_ls_ready || force_ls;
  assign fft_job_ready = i_fft_ready || force_fft;
  assign ls_fire = ls_job_valid && ls_job_ready;
  assign fft_fire = fft_job_valid && fft_job_ready;
  assign ls_inverse = ls_fire && ls_job.kind != JOB_EXCISE;
  assign excise_push = ls_fire && ls_job.kind == JOB_EXCISE;

  // Blocks, one at a time on the engine output, each WORDS words long
  logic       block_start;
  logic [1:0] block_link;
  logic       inverse_end;

  assign block_link  = pick(block_pending_r, i_block_link);
  assign block_start = block_open && (i_block_go || force_block);
  assign xform_valid = out_left_r != '0;
  assign xform_first = out_left_r == 4'(WORDS);
  assign xform_last  = out_left_r == 4'd1;
  assign inverse_end = xform_valid && xform_last && out_inverse_r;

  always_comb begin
    xform_tag = '0;
    xform_tag.link = LINK_W'(out_link_r);
    xform_tag.inverse = out_inverse_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_pending_r <= '0;
      block_inverse_r <= '0;
      out_left_r <= '0;
      out_link_r <= '0;
      out_inverse_r <= 1'b0;
    end else begin
      if (block_start) begin
        block_pending_r[block_link] <= 1'b0;
        out_link_r <= block_link;
        out_inverse_r <= block_inverse_r[block_link];
      end
      if (ls_inverse) begin
        block_pending_r[ls_job.link[1:0]] <= 1'b1;
        block_inverse_r[ls_job.link[1:0]] <= 1'b1;
      end
      if (fft_fire) begin
        block_pending_r[fft_job.link[1:0]] <= 1'b1;
        block_inverse_r[fft_job.link[1:0]] <= 1'b0;
      end
      out_left_r <= block_start ? 4'(WORDS) : out_left_r != '0 ? out_left_r - 1'b1 : '0;
    end
  end

  // Engine idle once the last block has left
  logic out_valid_past_r;

  always_ff @(posedge i_clk) begin
    out_valid_past_r <= i_rst_n && xform_valid;
  end

  always_comb begin
    if (i_rst_n && block_pending_r == '0 && out_left_r == '0 && !out_valid_past_r) begin
      assume (i_xform_idle);
    end
  end

  // Decisions and noise results of inverse blocks, excision results and the
  // antenna step
  logic [1:0] decision_link;
  logic [1:0] noise_link;
  logic [1:0] excise_link;

  assign decision_link = pick(decision_pending_r, i_decision_link);
  assign decision_valid = decision_open && (i_decision_go || force_decision);
  assign noise_link = pick(noise_open_links, i_noise_link);
  assign noise_valid = noise_open && (i_noise_go || force_noise);
  assign excise_link = pick(excise_pending_r, i_excise_link);
  assign excise_done = excise_open && (i_excise_go || force_excise);
  assign antenna_valid = antenna_pending_r && (i_antenna_go || force_antenna);

  always_comb begin
    decision = '0;
    decision.link = LINK_W'(decision_link);
    decision.taps = 8'd1;
    noise = '0;
    noise.link = LINK_W'(noise_link);
    excise_result = '0;
    excise_result.link = LINK_W'(excise_link);
    excise_result.known_count = i_excise_empty ? '0 : COUNT_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_pending_r <= '0;
      noise_pending_r <= '0;
      excise_pending_r <= '0;
      antenna_pending_r <= 1'b0;
    end else begin
      for (int l = 0; l < LINKS_USED; l++) begin
        if (inverse_end && out_link_r == 2'(l)) begin
          decision_pending_r[l] <= 1'b1;
        end else if (decision_valid && decision_link == 2'(l)) begin
          decision_pending_r[l] <= 1'b0;
        end

        noise_pending_r[l] <= noise_pending_r[l] + 2'(inverse_end && out_link_r == 2'(l)) -
            2'(noise_valid && noise_link == 2'(l));

        if (excise_push && ls_job.link == LINK_W'(l)) begin
          excise_pending_r[l] <= 1'b1;
        end else if (excise_done && excise_link == 2'(l)) begin
          excise_pending_r[l] <= 1'b0;
        end
      end

      if (antenna_start) begin
        antenna_pending_r <= 1'b1;
      end else if (antenna_valid) begin
        antenna_pending_r <= 1'b0;
      end
    end
  end

  // Detector, done at will and at the latest detect_max cycles after the start
  logic                detect_pending_r;
  logic [DETECT_W-1:0] detect_time_r;
  logic [DETECT_W-1:0] detect_max;

  assign detect_done = detect_pending_r && (i_detect_go || detect_time_r == detect_max - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      detect_pending_r <= 1'b0;
    end else if (detect_start) begin
      detect_pending_r <= 1'b1;
    end else if (detect_done) begin
      detect_pending_r <= 1'b0;
    end
  end

  // Answers per link in the current packet
  logic                                        any_response;
  logic [LINKS_USED-1:0][LINK_RESPONSES_W-1:0] link_responses_r;
  logic [LINKS_USED-1:0][LINK_RESPONSES_W-1:0] link_responses_nxt;
  logic                                        processing;

  assign processing = is_process != '0;
  assign any_response = ls_fire || fft_fire || block_start || decision_valid || noise_valid ||
      excise_done || antenna_valid;

  always_comb begin
    for (int l = 0; l < LINKS_USED; l++) begin
      link_responses_nxt[l] = link_responses_r[l] +
          LINK_RESPONSES_W'(ls_fire && ls_job.link == LINK_W'(l)) +
          LINK_RESPONSES_W'(fft_fire && fft_job.link == LINK_W'(l)) +
          LINK_RESPONSES_W'(block_start && block_link == 2'(l)) +
          LINK_RESPONSES_W'(decision_valid && decision_link == 2'(l)) +
          LINK_RESPONSES_W'(noise_valid && noise_link == 2'(l)) +
          LINK_RESPONSES_W'(excise_done && excise_link == 2'(l));
    end
  end

  // Links and iterations of the packet, read when the sequencer reads them
  logic       process_start_r;
  logic [2:0] links_r;
  logic       two_iterations_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      process_start_r <= 1'b0;
      links_r <= '0;
      two_iterations_r <= 1'b0;
    end else begin
      process_start_r <= process_start;
      if (process_start_r) begin
        links_r <= i_bank_cfg[process_bank].nrx_m1 == 2'd0 ? 3'd1 : 3'd4;
        two_iterations_r <= i_bank_cfg[process_bank].niter_m1 != 2'd0;
      end
    end
  end

  assign detect_max = links_r == 3'd1 ? DETECT_W'(DETECT_ONE) : DETECT_W'(DETECT_TWO);

  // Window, quiet time and packet age
  logic [WINDOW_W-1:0] quiet_r;
  logic                antenna_done_r;
  logic [   AGE_W-1:0] process_age_r;
  logic [   AGE_W-1:0] start_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !processing) begin
      stall_r <= '0;
      quiet_r <= '0;
      process_age_r <= '0;
      link_responses_r <= '0;
      antenna_done_r <= 1'b0;
      detect_time_r <= '0;
    end else begin
      if (antenna_valid) antenna_done_r <= 1'b1;
      if (any_response) begin
        stall_r <= '0;
      end else if (!detect_pending_r) begin
        stall_r <= stall_r + 1'b1;
      end
      if (any_response || any_open) begin
        quiet_r <= '0;
      end else if (!detect_pending_r) begin
        quiet_r <= quiet_r + 1'b1;
      end
      if (detect_pending_r) detect_time_r <= detect_time_r + 1'b1;
      process_age_r <= process_age_r + 1'b1;
      link_responses_r <= link_responses_nxt;
    end

    if (!i_rst_n || !queued_valid || processing || process_start) begin
      start_wait_r <= '0;
    end else begin
      start_wait_r <= start_wait_r + 1'b1;
    end
  end

  // Each link answers at most 6 requests in its first iteration and 8 in a
  // later one, where an excision pass comes first. The antenna step adds one
  // per packet, and the scans add at most detect_max cycles.
  logic [LINK_RESPONSES_W-1:0] link_responses_max;
  logic [                 6:0] responses_total;
  logic [             AGE_W:0] process_max;

  assign link_responses_max = two_iterations_r ? LINK_RESPONSES_W'(14) : LINK_RESPONSES_W'(6);
  assign process_max = ((AGE_W + 1)'(links_r) * (AGE_W + 1)'(link_responses_max) + 2) *
      (AGE_W + 1)'(WINDOW) + (AGE_W + 1)'(detect_max);

  always_comb begin
    responses_total = 7'(antenna_done_r);
    for (int l = 0; l < LINKS_USED; l++) begin
      responses_total = responses_total + 7'(link_responses_r[l]);
    end
  end

  // Helper lemmas over the sequencer's own state. They tie every link record
  // to its open requests, so that the properties become 3-inductive.
  localparam logic [2:0] PHASE_IDLE = 3'd0;
  localparam logic [2:0] PHASE_EXCISE = 3'd1;
  localparam logic [2:0] PHASE_EXCISE_WAIT = 3'd2;
  localparam logic [2:0] PHASE_IFFT = 3'd3;
  localparam logic [2:0] PHASE_INVERSE_WAIT = 3'd4;
  localparam logic [2:0] PHASE_FFT = 3'd5;
  localparam logic [2:0] PHASE_FORWARD_WAIT = 3'd6;
  localparam logic [2:0] SEQ_IDLE = 3'd0;
  localparam logic [2:0] SEQ_START = 3'd1;
  localparam logic [2:0] SEQ_RUN = 3'd3;
  localparam logic [2:0] SEQ_ANTENNA_WAIT = 3'd5;
  localparam logic [2:0] SEQ_DONE = 3'd6;
  localparam logic [2:0] SEQ_DETECT = 3'd7;
  localparam logic [2:0] SEQ_INIT = 3'd2;
  localparam int HELPERS = LINKS + 14 * LINKS_USED + 16;

  logic [     LINKS-1:0][2:0] phase;
  logic                       packet_set;
  logic [   HELPERS-1:0]      helper;
  logic [LINKS_USED-1:0][5:0] answers;

  // Answers a link has had, from its record: 6 in the first iteration and
  // 8 in a later one with an excision pass
  function automatic logic [5:0] answers_expected(input int l);
    logic [5:0] base;
    logic [5:0] pass;
    logic       started;
    started = !block_pending_r[l];
    if (u_seq.link_r[l].iteration == '0) begin
      base = '0;
      pass = '0;
    end else begin
      base = u_seq.excise_on_r ? 6'd6 + 6'd8 * 6'(u_seq.link_r[l].iteration - 1'b1) :
          6'd6 * 6'(u_seq.link_r[l].iteration);
      pass = u_seq.excise_on_r ? 6'd2 : 6'd0;
    end
    case (phase[l])
      PHASE_EXCISE: answers_expected = base;
      PHASE_EXCISE_WAIT: answers_expected = base + 6'd1;
      PHASE_IFFT: answers_expected = base + pass;
      PHASE_INVERSE_WAIT:
      answers_expected = base + pass + 6'd1 + (started ? 6'd2 : 6'd0) + 6'(u_seq.link_r[l].decided);
      PHASE_FFT: answers_expected = base + pass + 6'd4;
      PHASE_FORWARD_WAIT: answers_expected = base + pass + 6'd5 + (started ? 6'd1 : 6'd0);
      default: answers_expected = '0;
    endcase
  endfunction

  always_comb begin
    for (int l = 0; l < LINKS; l++) phase[l] = 3'(u_seq.link_r[l].phase);
  end

  // Packet constants are loaded once the scans start or the links run
  assign packet_set = u_seq.state_r == SEQ_RUN || u_seq.state_r == SEQ_DETECT;

  always_comb begin
    logic [SLOTS-1:0] held;
    logic [LINKS_USED-1:0] holds;
    logic [5:0] owed;
    held   = '0;
    holds  = '0;
    helper = '1;

    // Only the configured links leave IDLE
    for (int l = 0; l < LINKS; l++) begin
      helper[l] = (phase[l] == PHASE_IDLE) == (l >= LINKS_USED || 5'(l) >= 5'(u_seq.next_link_r)) &&
          (phase[l] != PHASE_IDLE || u_seq.link_r[l] == '0);
    end

    for (int l = 0; l < LINKS_USED; l++) begin
      logic outputting;
      logic inverse_wait;
      outputting = out_left_r != '0 && out_link_r == 2'(l);
      inverse_wait = phase[l] == PHASE_INVERSE_WAIT;

      // Blocks
      helper[LINKS+14*l] = (block_pending_r[l] || outputting) ==
          ((inverse_wait && !u_seq.link_r[l].inverse_out) || phase[l] == PHASE_FORWARD_WAIT);
      helper[LINKS+14*l+1] = !block_pending_r[l] || block_inverse_r[l] == inverse_wait;
      helper[LINKS+14*l+11] = !(block_pending_r[l] && outputting);
      helper[LINKS+14*l+2] = !outputting || out_inverse_r == inverse_wait;

      // Decisions, noise and excision passes
      helper[LINKS+14*l+3] = decision_pending_r[l] ==
          (inverse_wait && u_seq.link_r[l].inverse_out && !u_seq.link_r[l].decided);
      helper[LINKS+14*l+4] = !inverse_wait || u_seq.link_r[l].inverse_out ||
          !u_seq.link_r[l].decided;
      helper[LINKS+14*l+5] = u_seq.link_r[l].noise_pending ==
          noise_pending_r[l] + 2'(outputting && out_inverse_r && !xform_first);
      helper[LINKS+14*l+6] = excise_pending_r[l] == (phase[l] == PHASE_EXCISE_WAIT);
      helper[LINKS+14*l+12] = !(phase[l] == PHASE_EXCISE || phase[l] == PHASE_EXCISE_WAIT) ||
          (u_seq.excise_on_r && u_seq.link_r[l].iteration != '0);

      // Jobs waiting on the channels
      helper[LINKS+14*l+7] = !(ls_job_valid && ls_job.link == LINK_W'(l)) ||
          (ls_job.kind == JOB_EXCISE ? phase[l] == PHASE_EXCISE &&
           u_seq.link_r[l].noise_pending == '0 : phase[l] == PHASE_IFFT);
      helper[LINKS+14*l+8] = !(fft_job_valid && fft_job.link == LINK_W'(l)) ||
          (phase[l] == PHASE_FFT && fft_job.slot == u_seq.link_r[l].slot &&
           fft_job.final_pass == (u_seq.link_r[l].remaining == '0));

      // Iterations
      helper[LINKS+14*l+9] = phase[l] == PHASE_IDLE ||
          {1'b0, u_seq.link_r[l].iteration} + {1'b0, u_seq.link_r[l].remaining} ==
          3'(u_seq.niter_m1_r);

      // Answers so far, counting a started inverse block's noise as given
      answers[l] = 6'(link_responses_r[l]) + 6'(noise_pending_r[l]) +
          6'(outputting && out_inverse_r);
      helper[LINKS+14*l+10] = 3'(phase[l]) == 3'd7 ? answers[l] <= 6'(link_responses_max) :
          answers[l] == answers_expected(l);

      // Noise owed for at most the inverse blocks started so far
      helper[LINKS+14*l+13] = 3'(noise_pending_r[l]) + 3'(outputting && out_inverse_r) <=
          (3'(phase[l]) == 3'd7 ? 3'(u_seq.niter_m1_r) + 3'd1 : 3'(u_seq.link_r[l].iteration) +
           3'(phase[l] == PHASE_FFT || phase[l] == PHASE_FORWARD_WAIT ||
              (inverse_wait && !block_pending_r[l])));

      if (phase[l] != PHASE_IDLE && 3'(phase[l]) != 3'd7 &&
          !(phase[l] == PHASE_FORWARD_WAIT && u_seq.link_r[l].remaining == '0)) begin
        held[u_seq.link_r[l].slot] = 1'b1;
        holds[l] = 1'b1;
      end
    end

    // Packet constants and slots
    helper[LINKS+14*LINKS_USED] = !packet_set || u_seq.slot_busy_r == held;
    helper[LINKS+14*LINKS_USED+1] = (links_r == 3'd1 || links_r == 3'd4 || links_r == 3'd0) &&
        u_seq.next_link_r <= 5'(links_r) && (!packet_set ||
        (u_seq.link_count_r == 5'(links_r) && u_seq.next_link_r <= u_seq.link_count_r &&
         u_seq.more_links_r == (u_seq.next_link_r < u_seq.link_count_r)));
    helper[LINKS+14*LINKS_USED+2] = u_seq.niter_m1_r <= 2'd1 &&
        (!packet_set || two_iterations_r == (u_seq.niter_m1_r != '0));
    helper[LINKS+14*LINKS_USED+3] = u_seq.state_r != SEQ_RUN || processing;

    // Time without an open request, bounded by the block on the output
    helper[LINKS+14*LINKS_USED+4] = any_open || stall_r == quiet_r;
    helper[LINKS+14*LINKS_USED+5] = any_open || (out_left_r == '0 ?
        quiet_r <= WINDOW_W'(WORDS + 2) : quiet_r + WINDOW_W'(out_left_r) <= WINDOW_W'(WORDS + 1));
    if (u_seq.state_r == SEQ_RUN && u_seq.more_links_r &&
        stall_r > WINDOW_W'(u_seq.next_link_r) + WINDOW_W'(1)) begin
      helper[LINKS+14*LINKS_USED+5] = 1'b0;
    end

    // Antenna step
    helper[LINKS+14*LINKS_USED+6] = antenna_pending_r == (u_seq.state_r == SEQ_ANTENNA_WAIT);
    helper[LINKS+14*LINKS_USED+7] = !antenna_done_r || u_seq.state_r == SEQ_DONE ||
        (u_seq.state_r == SEQ_IDLE && !processing);

    // Sequencer state against the banks
    helper[LINKS+14*LINKS_USED+12] =
        (u_seq.state_r != SEQ_IDLE && u_seq.state_r != SEQ_START) == processing &&
        (!processing || (is_process[process_bank] && is_process != 2'b11)) &&
        (u_seq.state_r != SEQ_START || queued_valid);

    // Detector scans, once per packet and before any link
    helper[LINKS+14*LINKS_USED+13] = detect_pending_r == (u_seq.state_r == SEQ_DETECT) &&
        (u_seq.state_r != SEQ_DETECT || (u_seq.next_link_r == '0 && stall_r == WINDOW_W'(1))) &&
        (u_seq.state_r != SEQ_INIT || stall_r == '0);
    helper[LINKS+14*LINKS_USED+14] = detect_time_r <= detect_max &&
        (!detect_pending_r || detect_time_r < detect_max) &&
        (u_seq.state_r != SEQ_START && u_seq.state_r != SEQ_INIT || detect_time_r == '0);

    // Every link holds a slot of its own
    for (int a = 0; a < LINKS_USED; a++) begin
      for (int b = a + 1; b < LINKS_USED; b++) begin
        if (holds[a] && holds[b] && u_seq.link_r[a].slot == u_seq.link_r[b].slot) begin
          helper[LINKS+14*LINKS_USED+11] = 1'b0;
        end
      end
    end

    // Jobs on the channels
    helper[LINKS+14*LINKS_USED+10] =
        (!ls_job_valid || (ls_job.link < LINK_W'(LINKS_USED) && ls_job.kind != JOB_FFT)) &&
        (!fft_job_valid || (fft_job.link < LINK_W'(LINKS_USED) && fft_job.kind == JOB_FFT));

    // Block on the output as the sequencer sees it
    helper[LINKS+14*LINKS_USED+9] = out_left_r <= 4'(WORDS) &&
        (out_left_r != '0 && !xform_first ? u_seq.out_active_r &&
         u_seq.out_link_r == LINK_W'(out_link_r) && u_seq.out_inverse_r == out_inverse_r :
         !u_seq.out_active_r);

    // Noise credit, from the offer of an inverse job to its noise result
    owed = 6'(ls_job_valid && ls_job.kind != JOB_EXCISE);
    for (int l = 0; l < LINKS_USED; l++) begin
      owed = owed + 6'(block_pending_r[l] && block_inverse_r[l]) +
          6'(out_left_r != '0 && out_link_r == 2'(l) && out_inverse_r) + 6'(noise_pending_r[l]);
    end
    helper[LINKS+14*LINKS_USED+15] = 6'(u_seq.noise_owed_r) == owed;

    // Nothing is open for a link outside the run
    helper[LINKS+14*LINKS_USED+8] = u_seq.state_r == SEQ_RUN ||
        (!ls_job_valid && !fft_job_valid && block_pending_r == '0 && out_left_r == '0 &&
         decision_pending_r == '0 && noise_open_links == '0 && excise_pending_r == '0 &&
         !out_valid_past_r);
    for (int l = 0; l < LINKS_USED; l++) begin
      if (u_seq.state_r != SEQ_RUN && phase[l] != PHASE_IDLE && 3'(phase[l]) != 3'd7) begin
        helper[LINKS+14*LINKS_USED+8] = 1'b0;
      end
    end
  end

  // Properties, proved together with the helper lemmas by k-induction. The
  // bound below then assumes them all in a proof of its own, which keeps
  // each solver run short.
  localparam int LEMMAS = 16 + 2 * LINKS_USED;
  logic [LEMMAS-1:0] lemma;

  always_comb begin
    // Progress of the sequencer and the window rule
    lemma[0] = quiet_r < WINDOW_W'(QUIET_MAX);
    lemma[1] = stall_r < WINDOW_W'(WINDOW);
    lemma[2] = start_wait_r < AGE_W'(START_MAX);
    lemma[3] = !(antenna_valid && antenna_done_r);

    // Legal pulses to the banks
    lemma[4] = !process_start || (queued_valid && is_process == '0);
    lemma[5] = !process_done || is_process != '0;

    // Requests stay within the model
    lemma[6] = !ls_fire || ls_job.link < LINK_W'(LINKS_USED);
    lemma[7] = !fft_fire || fft_job.link < LINK_W'(LINKS_USED);
    lemma[8] = !ls_inverse || !block_pending_r[ls_job.link[1:0]];
    lemma[9] = !fft_fire || !block_pending_r[fft_job.link[1:0]];
    lemma[10] = !(ls_inverse && fft_fire && ls_job.link == fft_job.link);
    lemma[11] = !(inverse_end && decision_pending_r[out_link_r]);
    lemma[12] = !(inverse_end && noise_pending_r[out_link_r] == 2'd3);
    lemma[13] = !(excise_push && excise_pending_r[ls_job.link[1:0]]);

    // Scans started only on a PROCESS bank, and none started twice
    lemma[14+2*LINKS_USED] = !detect_start || (processing && !detect_pending_r);
    lemma[15+2*LINKS_USED] = !detect_pending_r || !(ls_job_valid || fft_job_valid);

    // Answers per link
    for (int l = 0; l < LINKS_USED; l++) begin
      lemma[14+2*l] = link_responses_r[l] <= link_responses_max;
      lemma[15+2*l] = LINK_W'(l) < LINK_W'(links_r) || link_responses_r[l] == '0;
    end
  end

  always_comb begin
    if (i_rst_n) begin
`ifdef TCE_SEQ_BOUND
      assume (&lemma && &helper);
`elsif TCE_SEQ_NOISE
      assume (&lemma && &helper);
`else
      assert (&lemma && &helper);
`endif
    end
  end

  // A packet gets at most links_r * link_responses_max + 1 answers, and each
  // answer comes within a window of the one before, apart from the time the
  // scans take.
`ifdef TCE_SEQ_BOUND
  always_comb begin
    if (i_rst_n) begin
      assert ((AGE_W + 1)'(process_age_r) <=
              (AGE_W + 1)'(responses_total) * (AGE_W + 1)'(WINDOW) + (AGE_W + 1)'(stall_r) +
              (AGE_W + 1)'(detect_time_r));
      assert ((AGE_W + 1)'(process_age_r) < process_max);
    end
  end
`endif

  // Inverse blocks that have ended without their noise result, the count
  // that the tapdet noise proof assumes to stay at 9 or below
`ifdef TCE_SEQ_NOISE
  logic [4:0] noise_waiting;

  always_comb begin
    noise_waiting = '0;
    for (int l = 0; l < LINKS_USED; l++) begin
      noise_waiting = noise_waiting + 5'(noise_pending_r[l]);
    end
    if (i_rst_n) assert (noise_waiting <= 5'd9);
  end
`endif

endmodule
