// Job sequencer: moves banks through PROCESS and runs every link's iterations.
// When GAMMA is set, the jammed-tone detector in ingest runs first, and its
// known counts seed the links in place of the ingest record. Each link keeps a
// small record and steps through excision pass, inverse feed, decision,
// forward feed, driven by the handshakes and by the engine output, for exactly
// Niter iterations. Up to eight links hold a work slot at once, and every
// cycle the two feed channels are offered a job from whichever links are
// ready, so the engine input stays busy while other links wait on the engine
// latency.
module tce_seq
  import tce_pkg::*;
#(
    parameter int NUM_BANKS   = 2,
    parameter int EXCISION_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Banks
    input  logic                         i_queued_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // tce_mem picks the oldest QUEUED bank itself, and the one-bank build
    // has no bank number to read
    input  bank_t                        i_queued_bank,
    input  bank_t                        i_process_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bank_state_e  [NUM_BANKS-1:0] i_bank_state,
    output logic                         o_process_start,
    output logic                         o_process_done,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields that steer the link loop are read
    input  cfg_t         [NUM_BANKS-1:0] i_bank_cfg,
    input  ingest_meta_t [NUM_BANKS-1:0] i_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_xform_idle,

    // Jobs to the feeds
    output logic           o_ls_job_valid,
    output job_t           o_ls_job,
    input  logic           i_ls_job_ready,
    output logic           o_fft_job_valid,
    output job_t           o_fft_job,
    input  logic           i_fft_job_ready,
    input  logic           i_excise_done,
    input  excise_result_t i_excise_result,

    // Engine output
    input logic       i_xform_valid,
    input logic       i_xform_first,
    input logic       i_xform_last,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the link and the direction of a block are needed here
    input xform_tag_t i_xform_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input exp_t       i_xform_exp,

    // Tap decisions and noise
    input  logic                    i_decision_valid,
    input  decision_t               i_decision,
    input  logic                    i_noise_valid,
    input  noise_t                  i_noise,
    output logic                    o_antenna_start,
    output float_t    [  LINKS-1:0] o_link_sigma2,
    output logic      [  LINKS-1:0] o_link_no_tones,
    input  logic                    i_antenna_valid,
    input  float_t    [NRX_MAX-1:0] i_antenna_noise,

    // Jammed-tone detector
    output logic           o_detect_start,
    input  logic           i_detect_done,
    input  detect_result_t i_detect,

    // Results per bank, read by the output
    output link_result_t [NUM_BANKS-1:0][  LINKS-1:0] o_link_result,
    output float_t       [NUM_BANKS-1:0][NRX_MAX-1:0] o_antenna_noise,
    output flag_count_t  [NUM_BANKS-1:0]              o_flag_count
);

  localparam int LINK_COUNT_W = LINK_W + 1;
  localparam int ITER_W = 2;

  // Tapdet queues 8 noise requests in front of a divider that holds one more
  localparam int NOISE_OWED_MAX = 9;
  localparam int OWED_W = 4;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_START,
    SEQ_INIT,
    SEQ_RUN,
    SEQ_ANTENNA,
    SEQ_ANTENNA_WAIT,
    SEQ_DONE,
    SEQ_DETECT
  } seq_state_e;

  typedef enum logic [2:0] {
    LINK_IDLE,
    LINK_EXCISE,
    LINK_EXCISE_WAIT,
    LINK_IFFT,
    LINK_INVERSE_WAIT,
    LINK_FFT,
    LINK_FORWARD_WAIT,
    LINK_DONE
  } link_phase_e;

  typedef struct packed {
    link_phase_e        phase;
    logic [ITER_W-1:0]  iteration;
    logic [ITER_W-1:0]  remaining;
    logic [SLOT_W-1:0]  slot;
    logic [ANT_W-1:0]   ant;
    logic [1:0]         stream;
    logic [COUNT_W-1:0] known_count;
    logic [TONE_W-1:0]  last_known;
    logic               interp;
    exp_t               tap_exp;
    exp_t               est_exp;
    logic [TAP_W-1:0]   taps;
    link_flags_t        flags;
    float_t             sigma2;
    float_t             excise_level;
    logic [COUNT_W-1:0] excised;
    logic [1:0]         noise_pending;
    logic               inverse_out;
    logic               decided;
  } link_rec_t;

  seq_state_e                                   state_r;
  seq_state_e                                   state_nxt;
  link_rec_t    [       LINKS-1:0]              link_r;
  link_rec_t    [       LINKS-1:0]              link_nxt;
  logic         [       SLOTS-1:0]              slot_busy_r;
  logic         [       SLOTS-1:0]              slot_busy_nxt;
  logic         [LINK_COUNT_W-1:0]              next_link_r;
  logic         [       ANT_W-1:0]              next_ant_r;
  logic         [             1:0]              next_stream_r;
  logic         [LINK_COUNT_W-1:0]              link_count_r;
  logic         [             1:0]              niter_m1_r;
  logic                                         excise_on_r;
  logic         [       TAP_W-1:0]              lmin_r;
  logic         [             1:0]              nss_m1_r;
  logic         [     NRX_MAX-1:0]              antenna_empty_r;
  logic                                         more_links_r;
  link_result_t [   NUM_BANKS-1:0][  LINKS-1:0] result_r;
  float_t       [   NUM_BANKS-1:0][NRX_MAX-1:0] antenna_r;
  flag_count_t  [   NUM_BANKS-1:0]              flag_count_r;

  // Known count and last known tone per antenna for the link starts
  logic         [     NRX_MAX-1:0][COUNT_W-1:0] seed_known_r;
  logic         [     NRX_MAX-1:0][ TONE_W-1:0] seed_last_r;

  // PROCESS bank
  /* verilator lint_off UNUSEDSIGNAL */
  // Views of the bank record, read in part like the ports above
  cfg_t                                         cfg;
  ingest_meta_t                                 meta;
  /* verilator lint_on UNUSEDSIGNAL */
  bank_t                                        bank;
  logic                                         process_busy;

  if (NUM_BANKS == 1) begin : g_one_bank
    assign bank = '0;
    assign cfg  = i_bank_cfg[0];
    assign meta = i_meta[0];
  end else begin : g_banks
    assign bank = i_process_bank;
    assign cfg  = i_bank_cfg[i_process_bank];
    assign meta = i_meta[i_process_bank];
  end

  logic detect_on;

  assign detect_on = EXCISION_EN != 0 && cfg.gamma != '0;

  always_comb begin
    process_busy = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_bank_state[b] == BANK_PROCESS) process_busy = 1'b1;
    end
  end

  // Engine output, tag and exponent are taken from the first word
  logic              out_active_r;
  logic [LINK_W-1:0] out_link_r;
  logic              out_inverse_r;
  logic [LINK_W-1:0] out_link;
  logic              out_inverse;
  logic              out_first;
  logic              out_last;

  assign out_first = i_xform_valid && i_xform_first;
  assign out_last = i_xform_valid && i_xform_last && (out_active_r || i_xform_first);
  assign out_link = i_xform_first ? i_xform_tag.link : out_link_r;
  assign out_inverse = i_xform_first ? i_xform_tag.inverse : out_inverse_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_active_r <= 1'b0;
      out_link_r <= '0;
      out_inverse_r <= 1'b0;
    end else if (i_xform_valid) begin
      out_active_r <= !i_xform_last;
      out_link_r <= out_link;
      out_inverse_r <= out_inverse;
    end
  end

  // Ready links are taken from the next records, so an event and the job it
  // enables meet in one cycle, and a job that fires now has left its phase.
  logic [LINKS-1:0] excise_ready;
  logic [LINKS-1:0] ifft_ready;
  logic [LINKS-1:0] fft_ready;
  logic             ls_fire;
  logic             fft_fire;

  assign ls_fire  = o_ls_job_valid && i_ls_job_ready;
  assign fft_fire = o_fft_job_valid && i_fft_job_ready;

  // Noise credit. Every inverse job counts from its offer until its noise
  // result, and no inverse job is offered once NOISE_OWED_MAX are owed. The
  // tapdet request queue then cannot overflow, whatever the engine timing.
  logic [OWED_W-1:0] noise_owed_r;
  logic              noise_credit;
  logic              ifft_offer;

  assign noise_credit = noise_owed_r < OWED_W'(NOISE_OWED_MAX) || i_noise_valid;

  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      excise_ready[l] = state_r == SEQ_RUN && link_nxt[l].phase == LINK_EXCISE &&
          link_nxt[l].noise_pending == '0;
      ifft_ready[l] = state_r == SEQ_RUN && link_nxt[l].phase == LINK_IFFT && noise_credit;
      fft_ready[l] = state_r == SEQ_RUN && link_nxt[l].phase == LINK_FFT;
    end
  end

  // Lowest request, as a tree of halves to keep the pick shallow
  function automatic logic [LINK_W-1:0] lowest(input logic [LINKS-1:0] request);
    logic [LINKS/2-1:0] half;
    logic [LINKS/4-1:0] quarter;
    lowest[3] = request[LINKS/2-1:0] == '0;
    half = lowest[3] ? request[LINKS-1:LINKS/2] : request[LINKS/2-1:0];
    lowest[2] = half[LINKS/4-1:0] == '0;
    quarter = lowest[2] ? half[LINKS/2-1:LINKS/4] : half[LINKS/4-1:0];
    lowest[1] = quarter[LINKS/8-1:0] == '0;
    lowest[0] = lowest[1] ? !quarter[LINKS/8] : !quarter[0];
  endfunction

  // The feed runs LS jobs in acceptance order, and an excision pass needs no
  // engine time, so we hand it over ahead of any inverse feed. It then runs
  // under the forward feeds of other links instead of behind inverse feeds.
  logic              ls_pick;
  logic              ls_pick_excise;
  logic [LINK_W-1:0] ls_pick_link;
  logic              fft_pick;
  logic [LINK_W-1:0] fft_pick_link;

  always_comb begin
    ls_pick = excise_ready != '0 || ifft_ready != '0;
    ls_pick_excise = excise_ready != '0;
    ls_pick_link = ls_pick_excise ? lowest(excise_ready) : lowest(ifft_ready);
    fft_pick = fft_ready != '0;
    fft_pick_link = lowest(fft_ready);
  end

  // Job payloads
  /* verilator lint_off UNUSEDSIGNAL */
  // A job carries only some of the record fields
  function automatic job_t make_job(input job_kind_e kind, input logic [LINK_W-1:0] link,
                                    input link_rec_t rec, input logic [RAW_W-1:0] max_raw);
    job_t job;
    job.kind = kind;
    job.link = link;
    job.ant = rec.ant;
    job.stream = rec.stream;
    job.slot = rec.slot;
    job.iter = rec.iteration;
    job.final_pass = kind == JOB_FFT && rec.remaining == '0;
    job.interp = rec.interp;
    job.known_count = rec.known_count;
    job.last_known = rec.last_known;
    job.max_raw = max_raw;
    job.slot_exp = kind == JOB_FFT ? rec.tap_exp : rec.est_exp;
    job.sigma2 = kind == JOB_EXCISE ? rec.excise_level : rec.sigma2;
    job.taps = rec.taps;
    return job;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ls_job_valid  <= 1'b0;
      o_fft_job_valid <= 1'b0;
    end else begin
      if (!o_ls_job_valid || i_ls_job_ready) o_ls_job_valid <= ls_pick;
      if (!o_fft_job_valid || i_fft_job_ready) o_fft_job_valid <= fft_pick;
    end
  end

  assign ifft_offer = (!o_ls_job_valid || i_ls_job_ready) && ls_pick && !ls_pick_excise;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_owed_r <= '0;
    end else begin
      noise_owed_r <= noise_owed_r + OWED_W'(ifft_offer) - OWED_W'(i_noise_valid);
    end
  end

  // Every link's job is formed beside the pick, which then only selects
  job_t [LINKS-1:0] ls_candidate;
  job_t [LINKS-1:0] fft_candidate;

  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      ls_candidate[l] = make_job(
        link_nxt[l].phase == LINK_EXCISE ? JOB_EXCISE : JOB_IFFT,
        LINK_W'(l),
        link_nxt[l],
        meta.max_raw[link_nxt[l].ant]
      );
      fft_candidate[l] = make_job(JOB_FFT, LINK_W'(l), link_nxt[l], meta.max_raw[link_nxt[l].ant]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!o_ls_job_valid || i_ls_job_ready) o_ls_job <= ls_candidate[ls_pick_link];
    if (!o_fft_job_valid || i_fft_job_ready) o_fft_job <= fft_candidate[fft_pick_link];
  end

  // Link start, one per cycle in link order
  logic              start_link;
  logic              start_empty;
  logic [SLOT_W-1:0] free_slot;
  logic              slot_free;

  always_comb begin
    slot_free = slot_busy_r != '1;
    free_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_r[s]) free_slot = SLOT_W'(s);
    end
    start_empty = antenna_empty_r[next_ant_r];
    start_link  = state_r == SEQ_RUN && more_links_r && (start_empty || slot_free);
  end

  // Unsigned floating compare, zero below every other value
  function automatic logic float_greater(input float_t a, input float_t b);
    return a.mant != '0 && (b.mant == '0 ||
        {~a.exp[EXP_W-1], a.exp[EXP_W-2:0], a.mant} > {~b.exp[EXP_W-1], b.exp[EXP_W-2:0], b.mant});
  endfunction

  // The excision pass compares against the larger of sigma2 and the signal
  // level. Refill adds SIGMA2_FLOOR itself, and the antenna step keeps using
  // the plain sigma2.
  float_t noise_excise_level;

  assign noise_excise_level = float_greater(
      i_noise.level, i_noise.sigma2
  ) ? i_noise.level : i_noise.sigma2;

  // Link records
  function automatic link_rec_t finish_empty(input link_rec_t rec, input logic [TAP_W-1:0] lmin);
    link_rec_t done;
    done = rec;
    done.phase = LINK_DONE;
    done.taps = lmin;
    done.flags = '0;
    done.flags.no_tones = 1'b1;
    done.sigma2 = FLOAT_MAX;
    done.est_exp = '0;
    return done;
  endfunction

  // Each record is updated from its own decoded events, so the pick that
  // follows sees the next records after only a few levels of logic.
  always_comb begin
    slot_busy_nxt = state_r == SEQ_INIT ? '0 : slot_busy_r;
    if (start_link && !start_empty) slot_busy_nxt[free_slot] = 1'b1;
    if (fft_fire && o_fft_job.final_pass) slot_busy_nxt[o_fft_job.slot] = 1'b0;
    if (i_excise_done && i_excise_result.known_count == '0) begin
      slot_busy_nxt[link_r[i_excise_result.link].slot] = 1'b0;
    end
  end

  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      link_rec_t rec;
      rec = state_r == SEQ_INIT ? '0 : link_r[l];

      // New link
      if (start_link && next_link_r[LINK_W-1:0] == LINK_W'(l)) begin
        rec.ant = next_ant_r;
        rec.stream = next_stream_r;
        rec.known_count = seed_known_r[next_ant_r];
        rec.last_known = seed_last_r[next_ant_r];
        rec.interp = 1'b1;
        rec.remaining = ITER_W'(niter_m1_r);
        if (start_empty) begin
          rec = finish_empty(rec, lmin_r);
        end else begin
          rec.phase = LINK_IFFT;
          rec.slot  = free_slot;
        end
      end

      // Accepted jobs
      if (ls_fire && o_ls_job.link == LINK_W'(l)) begin
        if (o_ls_job.kind == JOB_EXCISE) begin
          rec.phase = LINK_EXCISE_WAIT;
        end else begin
          rec.phase = LINK_INVERSE_WAIT;
          rec.inverse_out = 1'b0;
          rec.decided = 1'b0;
        end
      end
      // The final forward feed reads the slot for the last time. A new
      // link's first block is accepted after it and overwrites the slot only
      // when it leaves the engine, so the slot is released here already.
      if (fft_fire && o_fft_job.link == LINK_W'(l)) begin
        rec.phase = LINK_FORWARD_WAIT;
      end

      // Excision result
      if (i_excise_done && i_excise_result.link == LINK_W'(l)) begin
        rec.known_count = i_excise_result.known_count;
        rec.last_known = i_excise_result.last_known;
        rec.excised = rec.excised + i_excise_result.excised_new;
        rec.interp = i_excise_result.excised_new != '0;
        if (i_excise_result.known_count == '0) begin
          rec = finish_empty(rec, lmin_r);
        end else begin
          rec.phase = LINK_IFFT;
        end
      end

      // Engine output
      if (out_first && out_link == LINK_W'(l)) begin
        if (out_inverse) begin
          rec.tap_exp = i_xform_exp;
        end else begin
          rec.est_exp = i_xform_exp;
        end
      end
      if (out_last && out_link == LINK_W'(l)) begin
        if (out_inverse) begin
          rec.inverse_out = 1'b1;
        end else if (link_r[l].remaining == '0) begin
          rec.phase = LINK_DONE;
        end else begin
          rec.iteration = link_r[l].iteration + 1'b1;
          rec.remaining = link_r[l].remaining - 1'b1;
          rec.interp    = 1'b0;
          rec.phase     = excise_on_r ? LINK_EXCISE : LINK_IFFT;
        end
      end

      // Decision and noise
      if (i_decision_valid && i_decision.link == LINK_W'(l)) begin
        rec.taps = i_decision.taps;
        rec.flags = i_decision.flags;
        rec.decided = 1'b1;
      end
      if (i_noise_valid && i_noise.link == LINK_W'(l)) begin
        rec.sigma2 = i_noise.sigma2;
        rec.excise_level = noise_excise_level;
      end
      rec.noise_pending = rec.noise_pending +
          2'(out_first && out_inverse && out_link == LINK_W'(l)) -
          2'(i_noise_valid && i_noise.link == LINK_W'(l));

      // Forward feed once the taps are in the slot and the window is known
      if (rec.phase == LINK_INVERSE_WAIT && rec.inverse_out && rec.decided) begin
        rec.phase = LINK_FFT;
      end

      link_nxt[l] = rec;
    end
  end

  // Packet control
  logic all_done;

  always_comb begin
    all_done = next_link_r == link_count_r;
    for (int l = 0; l < LINKS; l++) begin
      if (LINK_COUNT_W'(l) < link_count_r &&
          (link_r[l].phase != LINK_DONE || link_r[l].noise_pending != '0)) begin
        all_done = 1'b0;
      end
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      SEQ_IDLE: if (i_queued_valid && !process_busy && i_xform_idle) state_nxt = SEQ_START;
      SEQ_START: state_nxt = SEQ_INIT;
      SEQ_INIT: state_nxt = detect_on ? SEQ_DETECT : SEQ_RUN;
      SEQ_DETECT: if (i_detect_done) state_nxt = SEQ_RUN;
      SEQ_RUN: if (all_done) state_nxt = SEQ_ANTENNA;
      SEQ_ANTENNA: state_nxt = SEQ_ANTENNA_WAIT;
      SEQ_ANTENNA_WAIT: if (i_antenna_valid) state_nxt = SEQ_DONE;
      SEQ_DONE: state_nxt = SEQ_IDLE;
      default: state_nxt = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SEQ_IDLE;
      link_r <= '0;
      slot_busy_r <= '0;
      next_link_r <= '0;
      next_ant_r <= '0;
      next_stream_r <= '0;
      link_count_r <= '0;
      niter_m1_r <= '0;
      excise_on_r <= 1'b0;
      lmin_r <= '0;
      nss_m1_r <= '0;
      antenna_empty_r <= '0;
      more_links_r <= 1'b0;
      seed_known_r <= '0;
      seed_last_r <= '0;
    end else begin
      state_r <= state_nxt;
      link_r <= link_nxt;
      slot_busy_r <= slot_busy_nxt;

      if (state_r == SEQ_INIT) begin
        next_link_r <= '0;
        next_ant_r <= '0;
        next_stream_r <= '0;
        link_count_r <= (LINK_COUNT_W'(cfg.nrx_m1) + 1'b1) * (LINK_COUNT_W'(cfg.nss_m1) + 1'b1);
        niter_m1_r <= cfg.niter_m1;
        excise_on_r <= EXCISION_EN != 0 && cfg.beta != '0;
        lmin_r <= cfg.lmin;
        nss_m1_r <= cfg.nss_m1;
        for (int r = 0; r < NRX_MAX; r++) antenna_empty_r[r] <= meta.known_count[r] == '0;
        seed_known_r <= meta.known_count;
        seed_last_r  <= meta.last_known;
        more_links_r <= 1'b1;
      end else if (state_r == SEQ_DETECT && i_detect_done) begin
        for (int r = 0; r < NRX_MAX; r++) antenna_empty_r[r] <= i_detect.known_count[r] == '0;
        seed_known_r <= i_detect.known_count;
        seed_last_r  <= i_detect.last_known;
      end else if (start_link) begin
        next_link_r  <= next_link_r + 1'b1;
        more_links_r <= next_link_r + 1'b1 < link_count_r;
        if (next_stream_r == nss_m1_r) begin
          next_stream_r <= '0;
          next_ant_r <= next_ant_r + 1'b1;
        end else begin
          next_stream_r <= next_stream_r + 1'b1;
        end
      end
    end
  end

  assign o_process_start = state_r == SEQ_START;
  assign o_detect_start  = state_r == SEQ_INIT && detect_on;
  assign o_process_done  = state_r == SEQ_DONE;
  assign o_antenna_start = state_r == SEQ_ANTENNA;

  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      o_link_no_tones[l] = link_r[l].flags.no_tones;
      o_link_sigma2[l]   = link_r[l].flags.no_tones ? FLOAT_MAX : link_r[l].sigma2;
    end
  end

  // Results of the PROCESS bank, written once at the end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r  <= '0;
      antenna_r <= '0;
    end else if (state_r == SEQ_ANTENNA_WAIT && i_antenna_valid) begin
      antenna_r[bank] <= i_antenna_noise;
      for (int l = 0; l < LINKS; l++) begin
        result_r[bank][l].taps <= link_r[l].taps;
        result_r[bank][l].flags <= link_r[l].flags;
        result_r[bank][l].excised <= link_r[l].excised;
        result_r[bank][l].exponent <= link_r[l].est_exp;
      end
    end
  end

  assign o_link_result   = result_r;
  assign o_antenna_noise = antenna_r;

  // Flagged counts of the PROCESS bank, zero unless the detector ran for it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_count_r <= '0;
    end else if (state_r == SEQ_INIT) begin
      flag_count_r[bank] <= '0;
    end else if (state_r == SEQ_DETECT && i_detect_done) begin
      flag_count_r[bank] <= i_detect.flag_count;
    end
  end

  assign o_flag_count = flag_count_r;

  // Assertions
`ifndef SYNTHESIS
  function automatic logic holds_slot(input link_phase_e phase, input logic [ITER_W-1:0] remaining);
    return phase != LINK_IDLE && phase != LINK_DONE &&
        !(phase == LINK_FORWARD_WAIT && remaining == '0);
  endfunction

  function automatic logic slot_clash(input link_rec_t [LINKS-1:0] links);
    logic [LINKS-1:0] held;
    for (int l = 0; l < LINKS; l++) held[l] = holds_slot(links[l].phase, links[l].remaining);
    slot_clash = 1'b0;
    for (int a = 0; a < LINKS; a++) begin
      for (int b = a + 1; b < LINKS; b++) begin
        if (held[a] && held[b] && links[a].slot == links[b].slot) slot_clash = 1'b1;
      end
    end
  endfunction

  function automatic logic slots_match(input link_rec_t [LINKS-1:0] links,
                                       input logic [SLOTS-1:0] busy);
    logic [SLOTS-1:0] held;
    held = '0;
    for (int l = 0; l < LINKS; l++) begin
      if (holds_slot(links[l].phase, links[l].remaining)) held[links[l].slot] = 1'b1;
    end
    return held == busy;
  endfunction

  function automatic logic link_in(input link_rec_t [LINKS-1:0] links,
                                   input logic [LINK_W-1:0] link, input link_phase_e phase);
    return links[link].phase == phase;
  endfunction

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_clash(link_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == SEQ_RUN |-> slots_match(
      link_r, slot_busy_r
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ls_job_valid && !i_ls_job_ready |=> o_ls_job_valid && $stable(
      o_ls_job
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fft_job_valid && !i_fft_job_ready |=> o_fft_job_valid && $stable(
      o_fft_job
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_process_done |-> all_done && i_bank_state[bank] == BANK_PROCESS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_process_start |-> !process_busy && i_xform_idle && i_queued_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_RUN |-> i_bank_state[bank] == BANK_PROCESS);

  // Every event must find its link waiting for it
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_excise_done |-> link_in(
      link_r, i_excise_result.link, LINK_EXCISE_WAIT
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid |-> link_in(
      link_r, i_decision.link, LINK_INVERSE_WAIT
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_first && out_inverse |-> link_in(
      link_r, out_link, LINK_INVERSE_WAIT
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_first && !out_inverse |-> link_in(
      link_r, out_link, LINK_FORWARD_WAIT
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_noise_valid |-> link_r[i_noise.link].noise_pending != '0 || (out_first && out_inverse &&
      out_link == i_noise.link));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_first && out_inverse |-> link_r[out_link].noise_pending != 2'd3);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_RUN |-> more_links_r == (next_link_r < link_count_r));

  // Every started link finishes before the antenna step
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_antenna_start |-> next_link_r == link_count_r);
  for (genvar l = 0; l < LINKS; l++) begin : g_link_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_antenna_start && LINK_COUNT_W'(l) < link_count_r |->
        link_r[l].phase == LINK_DONE && link_r[l].noise_pending == '0);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        link_r[l].phase == LINK_DONE && !link_r[l].flags.no_tones |->
        link_r[l].taps >= lmin_r);

    // Exactly Niter iterations, and a tone-bearing link ends with none left
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == SEQ_RUN && link_r[l].phase != LINK_IDLE |->
        {1'b0, link_r[l].iteration} + {1'b0, link_r[l].remaining} == (ITER_W + 1)'(niter_m1_r));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        link_r[l].phase == LINK_DONE && !link_r[l].flags.no_tones |->
        link_r[l].remaining == '0);
  end

  // Noise credit covers every block that has left the engine without its
  // noise result. The report counts the cycles since the last reset in which
  // the credit held an inverse job back.
  logic [OWED_W+LINK_W:0] noise_pending_sum;
  logic [LINKS-1:0] ifft_held;
  int unsigned credit_held_r;

  always_comb begin
    noise_pending_sum = '0;
    for (int l = 0; l < LINKS; l++) begin
      noise_pending_sum += (OWED_W + LINK_W + 1)'(link_r[l].noise_pending);
      ifft_held[l] = state_r == SEQ_RUN && link_nxt[l].phase == LINK_IFFT && !noise_credit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_held_r <= 0;
    end else if ((!o_ls_job_valid || i_ls_job_ready) && excise_ready == '0 && ifft_held != '0) begin
      credit_held_r <= credit_held_r + 1;
    end
  end

  final $display("seq: the noise credit held inverse jobs back in %0d cycles", credit_held_r);

  a_noise_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      noise_owed_r <= OWED_W'(NOISE_OWED_MAX) &&
      (OWED_W + LINK_W + 1)'(noise_owed_r) >= noise_pending_sum);
  a_noise_owed_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_IDLE |-> noise_owed_r == '0);

  // Excision jobs carry the excision level
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ls_job_valid && o_ls_job.kind == JOB_EXCISE |->
      !float_greater(
      link_r[o_ls_job.link].sigma2, o_ls_job.sigma2
  ) && o_ls_job.sigma2 == link_r[o_ls_job.link].excise_level);

  // Job fields follow the link record
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fft_job_valid |->
      o_fft_job.final_pass == (link_r[o_fft_job.link].remaining == '0) &&
      o_fft_job.iter == link_r[o_fft_job.link].iteration);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ls_job_valid |-> o_ls_job.iter == link_r[o_ls_job.link].iteration);

  // Detector step. While the scans run no link starts and no job is offered,
  // and the links then start from the detector's counts. Ingest holds its
  // result until the next start, so the seeds can be checked against it.
  logic detect_ran_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == SEQ_INIT) begin
      detect_ran_r <= 1'b0;
    end else if (state_r == SEQ_DETECT && i_detect_done) begin
      detect_ran_r <= 1'b1;
    end
  end

  a_detect_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_detect_start |-> state_r == SEQ_INIT && EXCISION_EN != 0 && cfg.gamma != '0 &&
      i_bank_state[bank] == BANK_PROCESS);
  a_detect_done_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_detect_done |-> state_r == SEQ_DETECT);
  a_detect_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_DETECT |-> !o_ls_job_valid && !o_fft_job_valid && !start_link &&
      next_link_r == '0 && slot_busy_r == '0);
  a_detect_skipped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_INIT && !detect_on |=> state_r == SEQ_RUN);

  a_seed_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_link |-> link_nxt[next_link_r[LINK_W-1:0]].known_count ==
      (detect_ran_r ? i_detect.known_count[next_ant_r] : meta.known_count[next_ant_r]));
  a_seed_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_link |-> link_nxt[next_link_r[LINK_W-1:0]].last_known ==
      (detect_ran_r ? i_detect.last_known[next_ant_r] : meta.last_known[next_ant_r]));
  a_seed_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_RUN |-> antenna_empty_r[next_ant_r] == ((detect_ran_r ?
      i_detect.known_count[next_ant_r] : meta.known_count[next_ant_r]) == '0));
  a_flag_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_RUN |-> flag_count_r[bank] == (detect_ran_r ? i_detect.flag_count : '0));

  // Progress, as in the formal proof. A QUEUED bank starts within
  // START_MAX cycles when none is processing. While a bank is processing,
  // a request to a neighbour is open at least once every QUIET_MAX cycles
  // (links without tones start one per cycle and open none), and the
  // neighbours answer one within every window. A link gets at most
  // 8 Niter - 2 answers, so the packet lasts less than a window per answer.
  // The detector's scans come on top, done at most Nrx (2 N/8 + 2) +
  // DETECT_TAIL cycles after the start.
  localparam int START_MAX = 4;
  localparam int DETECT_TAIL = 14;
  localparam int QUIET_MAX = LINKS + 16;
  int unsigned start_wait_r;
  int unsigned quiet_r;
  int unsigned stall_r;
  int unsigned response_max;
  int unsigned window;
  int unsigned words;
  int unsigned antennas;
  int unsigned detect_max;
  int unsigned detect_wait_r;
  int unsigned answers_r[LINKS];
  int unsigned answers_nxt[LINKS];
  logic request_open;
  logic answer;

  assign words = 8 << cfg.n_log;
  assign antennas = int'(cfg.nrx_m1) + 1;
  assign detect_max = antennas * (2 * words + 2) + DETECT_TAIL;

  // The slowest answer is a job acceptance (6 N/8 + 64), an excision result
  // (7 N/8 + 32 at N = 512) or the oldest block, which can trail the one
  // before it by a feed gap and the engine latency (5 N/8 + 82).
  always_comb begin
    response_max = 6 * words + 64;
    if (EXCISION_EN != 0 && 7 * words + 32 > response_max) response_max = 7 * words + 32;
    if (5 * words + 82 > response_max) response_max = 5 * words + 82;
  end

  assign window = response_max + QUIET_MAX + 1;

  always_comb begin
    request_open = o_ls_job_valid || o_fft_job_valid || state_r == SEQ_ANTENNA_WAIT ||
        state_r == SEQ_DETECT;
    for (int l = 0; l < LINKS; l++) begin
      if (link_r[l].phase == LINK_EXCISE_WAIT || link_r[l].phase == LINK_INVERSE_WAIT ||
          link_r[l].phase == LINK_FORWARD_WAIT || link_r[l].noise_pending != '0) begin
        request_open = 1'b1;
      end
    end
    answer = ls_fire || fft_fire || out_first || i_decision_valid || i_noise_valid ||
        i_excise_done || i_antenna_valid;
    for (int l = 0; l < LINKS; l++) begin
      answers_nxt[l] = answers_r[l] + 32'(ls_fire && o_ls_job.link == LINK_W'(l)) +
          32'(fft_fire && o_fft_job.link == LINK_W'(l)) + 32'(out_first && out_link == LINK_W'(l)) +
          32'(i_decision_valid && i_decision.link == LINK_W'(l)) +
          32'(i_noise_valid && i_noise.link == LINK_W'(l)) +
          32'(i_excise_done && i_excise_result.link == LINK_W'(l));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_queued_valid || process_busy || o_process_start) begin
      start_wait_r <= 0;
    end else begin
      start_wait_r <= start_wait_r + 1;
    end

    if (!i_rst_n || !process_busy) begin
      quiet_r <= 0;
      stall_r <= 0;
      for (int l = 0; l < LINKS; l++) answers_r[l] <= 0;
    end else begin
      quiet_r <= request_open || answer ? 0 : quiet_r + 1;
      if (answer) begin
        stall_r <= 0;
      end else if (state_r != SEQ_DETECT) begin
        stall_r <= stall_r + 1;
      end
      for (int l = 0; l < LINKS; l++) answers_r[l] <= answers_nxt[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(o_detect_start || state_r == SEQ_DETECT)) begin
      detect_wait_r <= 0;
    end else begin
      detect_wait_r <= detect_wait_r + 1;
    end
  end

  a_detect_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_DETECT |-> detect_wait_r <= detect_max);
  a_start_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_wait_r < START_MAX);
  a_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet_r < QUIET_MAX);
  a_answer_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_r < window);
  for (genvar l = 0; l < LINKS; l++) begin : g_answer_checks
    a_link_answers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        answers_r[l] <= 8 * (int'(niter_m1_r) + 1) - 2);
  end
`endif

endmodule
