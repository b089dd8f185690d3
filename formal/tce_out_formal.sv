// Formal harness for tce_out against the bank state machine, at N = 64 with a
// free tone map and free Nrx and Nss. We predict the packet from the draining
// bank's tone map and check the walker's issue order against it, then follow a
// beat picked at random from its issue to its handshake, so the port carries
// the issued beats unchanged and in order under any TREADY pattern. The flow
// checks add no pause inside a packet, the first beat within FIRST_MAX cycles
// and fair progress. PROVE selects the lemma a run proves (1 to 3), the
// sample transport to the port (4) or the output conversion up to the round
// stage (5), and the CHECK_ parameters the properties a run checks with every
// lemma assumed (PROVE = 0).
module tce_out_formal
  import tce_pkg::*;
  import tce_tb_convert_pkg::*;
#(
    parameter int NUM_BANKS    = 2,
    parameter int PROVE        = 0,
    parameter bit CHECK_ORDER  = 1'b1,
    parameter bit CHECK_STREAM = 1'b1
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_claim,
    input bank_t                                     i_claim_bank,
    input logic                                      i_abort,
    input bank_t                                     i_abort_bank,
    input logic                                      i_queue,
    input bank_t                                     i_queue_bank,
    input logic                                      i_process_start,
    input logic                                      i_process_done,
    input cfg_t                                      i_cfg,
    input tone_map_t                                 i_tone_map,
    input ingest_meta_t [NUM_BANKS-1:0]              i_meta,
    input link_result_t [NUM_BANKS-1:0][  LINKS-1:0] i_link_result,
    input float_t       [NUM_BANKS-1:0][NRX_MAX-1:0] i_antenna_noise,
    input word_t        [          3:0]              i_est_rd_data,
    input logic                                      i_m_axis_tready,
    input logic                                      i_pick,
    input mant_t                                     i_key_i,
    input mant_t                                     i_key_q
);

  localparam int N = 64;
  localparam int N_TONE_W = $clog2(N);
  localparam int GROUPS_ALL = NMAX / LANES;

  // State encoding of tce_out
  localparam logic [1:0] OUT_IDLE = 2'd0;
  localparam logic [1:0] OUT_HEADER = 2'd1;
  localparam logic [1:0] OUT_DATA = 2'd2;
  localparam logic [1:0] OUT_TAIL = 2'd3;

  // Cycles from the drain start to the first beat at the output
  localparam int FIRST_MAX = 8;

  // Fairness of the detector for the progress check. With TREADY high at
  // least once in every FAIR_WINDOW cycles, a beat leaves at least that
  // often, so the TLAST handshake of a packet of P beats comes at most
  // FIRST_MAX - 1 + FAIR_WINDOW * P cycles after the drain start.
  localparam int FAIR_WINDOW = 4;
  localparam int WAIT_W = 5;

  // Banks
  bank_state_e  [NUM_BANKS-1:0]            bank_state;
  logic         [NUM_BANKS-1:0][     15:0] bank_seq;
  logic                                    queued_valid;
  bank_t                                   queued_bank;
  logic                                    ready_valid;
  bank_t                                   ready_bank;
  bank_t                                   process_bank;
  bank_t                                   drain_bank;
  cfg_t         [NUM_BANKS-1:0]            bank_cfg_r;
  tone_map_t    [NUM_BANKS-1:0]            bank_tone_map_r;
  logic         [NUM_BANKS-1:0]            is_process;
  logic         [NUM_BANKS-1:0]            is_drain;
  logic                                    started_r;
  logic                                    checking_r;
  logic                                    ingest_legal;
  logic                                    process_legal;
  logic                                    drain_legal;

  // Link records as the sequencer leaves them, written only in PROCESS
  link_result_t [NUM_BANKS-1:0][LINKS-1:0] bank_result_r;
  link_result_t [NUM_BANKS-1:0][LINKS-1:0] link_result;

  // Output
  logic                                    drain_start;
  logic         [         15:0]            pkt_out_sat;
  logic                                    release_bank;
  logic                                    tvalid;
  logic         [M_TDATA_W-1:0]            tdata;
  logic         [M_TUSER_W-1:0]            tuser;
  logic         [          7:0]            est_addr;
  word_t        [          3:0]            est_data;
  logic                                    tlast;

  // Read ahead of the harness with the same NUM_BANKS
  tce_out u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ready_valid  (ready_valid),
      .i_ready_bank   (ready_bank),
      .o_drain_start  (drain_start),
      .o_release      (release_bank),
      .i_bank_cfg     (bank_cfg_r),
      .i_bank_tone_map(bank_tone_map_r),
      .i_meta         (i_meta),
      .i_bank_seq     (bank_seq),
      .i_link_result  (link_result),
      .i_antenna_noise(i_antenna_noise),
      .o_est_rd_en    (),
      .o_est_rd_addr  (est_addr),
      .i_est_rd_data  (est_data),
      .o_m_axis_tvalid(tvalid),
      .o_m_axis_tdata (tdata),
      .o_m_axis_tuser (tuser),
      .o_m_axis_tlast (tlast),
      .i_m_axis_tready(i_m_axis_tready),
      .o_pkt_done     (),
      .o_pkt_sat      (),
      .o_pkt_erased   (),
      .o_pkt_excised  (),
      .o_pkt_low_conf (),
      .o_pkt_out_sat  (pkt_out_sat)
  );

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
      .i_process_start(i_process_start),
      .i_process_done (i_process_done),
      .i_drain_start  (drain_start),
      .i_release      (release_bank),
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
      .o_drain        (is_drain),
      .o_started      (started_r),
      .o_checking     (checking_r),
      .o_ingest_legal (ingest_legal),
      .o_process_legal(process_legal),
      .o_drain_legal  (drain_legal),
      .o_start_wait   (),
      .o_process_age  ()
  );

  // Ingest and sequencer, as the bank proof allows them
  always_comb begin
    assume (ingest_legal && process_legal);
    assume (i_cfg.n_log == '0);
  end

  // Configuration and tone map, committed at the claim
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n || (i_claim && i_claim_bank == bank_t'(b))) begin
        bank_cfg_r[b] <= i_cfg;
        bank_tone_map_r[b] <= i_tone_map;
      end
    end
  end

  // Beats as the walker issues them
  logic              issue;
  logic              issue_header;
  logic [       2:0] issue_index;
  logic [TONE_W-1:0] issue_tone;
  logic              issue_last;

  assign issue = u_out.issue;
  assign issue_header = u_out.issue_beat.header;
  assign issue_index = u_out.issue_beat.index;
  assign issue_tone = u_out.issue_beat.tone;
  assign issue_last = u_out.issue_beat.last;

  // B - 1, where B = ceil(Nrx * Nss / 4) beats carry one tone
  function automatic logic [1:0] beats_m1_of(input cfg_t cfg);
    logic [4:0] links;
    links = ({3'd0, cfg.nrx_m1} + 5'd1) * ({3'd0, cfg.nss_m1} + 5'd1);
    return 2'(((links + 5'd3) >> 2) - 5'd1);
  endfunction

  // The packet being drained, from the drain start to the TLAST handshake
  logic                pop;
  logic                draining_r;
  logic                issued_last_r;
  logic [       N-1:0] map_r;
  logic [         1:0] beats_m1_r;
  logic [         2:0] header_r;
  logic                any_tone_r;
  logic [N_TONE_W-1:0] tone_r;
  logic [         1:0] beat_r;

  assign pop = tvalid && i_m_axis_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r <= 1'b0;
      issued_last_r <= 1'b0;
      header_r <= '0;
      any_tone_r <= 1'b0;
      tone_r <= '0;
      beat_r <= '0;
    end else begin
      if (drain_start) begin
        draining_r <= 1'b1;
        issued_last_r <= 1'b0;
        map_r <= bank_tone_map_r[ready_bank][N-1:0];
        beats_m1_r <= beats_m1_of(bank_cfg_r[ready_bank]);
        header_r <= '0;
        any_tone_r <= 1'b0;
      end
      if (issue) begin
        issued_last_r <= issue_last;
        if (header_r != 3'(HEADER_BEATS)) begin
          header_r <= header_r + 3'd1;
        end else begin
          any_tone_r <= 1'b1;
          tone_r <= N_TONE_W'(issue_tone);
          beat_r <= issue_index[1:0];
        end
      end
      if (pop && tlast) begin
        draining_r <= 1'b0;
      end
    end
  end

  // Expected data beat
  logic [       N-1:0] above;
  logic [       N-1:0] next_lowest;
  logic [N_TONE_W-1:0] next_tone;
  logic [       N-1:0] after_next;
  logic                same_tone;
  logic [N_TONE_W-1:0] expect_tone;
  logic [         1:0] expect_beat;
  logic                expect_last;

  always_comb begin
    above = any_tone_r ? map_r & ~((N'(2) << tone_r) - N'(1)) : map_r;
    next_lowest = above & (~above + N'(1));
    next_tone = '0;
    for (int t = 0; t < N; t++) begin
      if (next_lowest[t]) next_tone |= N_TONE_W'(t);
    end
    same_tone   = any_tone_r && beat_r != beats_m1_r;
    expect_tone = same_tone ? tone_r : next_tone;
    expect_beat = same_tone ? beat_r + 2'd1 : 2'd0;
    after_next  = map_r & ~((N'(2) << expect_tone) - N'(1));
    expect_last = expect_beat == beats_m1_r && after_next == '0;
  end

  // One beat followed from its issue to its handshake
  localparam int FLIGHT_W = 4;

  logic [ FLIGHT_W-1:0] in_flight_r;
  logic                 watching_r;
  logic [ FLIGHT_W-1:0] ahead_r;
  logic [M_TUSER_W-1:0] watched_user_r;
  logic                 watched_last_r;
  logic [          2:0] watched_age_r;
  logic [          2:0] watched_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
      watching_r  <= 1'b0;
    end else begin
      // Age since the issue, for the place lemma, and the FIFO slot it takes
      if (watched_age_r != 3'd7) begin
        watched_age_r <= watched_age_r + 3'd1;
      end
      if (watched_age_r == 3'd6) begin
        watched_slot_r <= u_out.write_ptr_r;
      end

      in_flight_r <= in_flight_r + FLIGHT_W'(issue) - FLIGHT_W'(pop);
      if (watching_r && pop) begin
        ahead_r <= ahead_r - FLIGHT_W'(1);
        if (ahead_r == '0) begin
          watching_r <= 1'b0;
        end
      end
      if (!watching_r && issue && i_pick) begin
        watching_r <= 1'b1;
        ahead_r <= in_flight_r - FLIGHT_W'(pop);
        watched_user_r <= issue_header ? {12'd0, issue_index, 1'b1} :
            {3'd0, issue_tone, issue_index, 1'b0};
        watched_last_r <= issue_last;
        watched_age_r <= 3'd1;
      end
    end
  end

  // Held beat
  logic                 stalled_r;
  logic [M_TUSER_W-1:0] tuser_r;
  logic                 tlast_r;

  always_ff @(posedge i_clk) begin
    stalled_r <= i_rst_n && tvalid && !i_m_axis_tready;
    tuser_r   <= tuser;
    tlast_r   <= tlast;
  end

  // Pipeline lemmas
  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_PTR_W = 3;

  logic [           3:0]              pipe_count;
  logic [           3:0]              fill;
  logic [           3:0]              credit;
  logic                               tail;
  logic                               idle;
  logic [           5:0]              stage_valid;
  logic [           5:0]              stage_last;
  logic [FIFO_DEPTH-1:0]              slot_used;
  logic [FIFO_DEPTH-1:0]              slot_last;
  logic [FIFO_DEPTH-1:0]              slot_newest;
  logic [           5:0]              stage_newest;
  logic [           5:0][M_TUSER_W:0] stage_word;
  logic [           3:0]              position;
  logic                               watched_in_place;
  logic                               gaps_covered;
  logic                               lemmas_hold;

  function automatic logic [M_TUSER_W:0] beat_word(input logic header, input logic [2:0] index,
                                                   input logic [TONE_W-1:0] tone, input logic last);
    return {header ? {12'd0, index, 1'b1} : {3'd0, tone, index, 1'b0}, last};
  endfunction

  always_comb begin
    stage_valid = {
      u_out.out_valid_r,
      u_out.wide_beat_r.valid,
      u_out.sample_beat_r.valid,
      u_out.read_pipe_r[2].valid,
      u_out.read_pipe_r[1].valid,
      u_out.read_pipe_r[0].valid
    };
    stage_last = {
      u_out.out_beat_r.last,
      u_out.wide_beat_r.last,
      u_out.sample_beat_r.last,
      u_out.read_pipe_r[2].last,
      u_out.read_pipe_r[1].last,
      u_out.read_pipe_r[0].last
    };
    stage_word[5] = {u_out.out_beat_r.user, u_out.out_beat_r.last};
    stage_word[4] = beat_word(
      u_out.wide_beat_r.header,
      u_out.wide_beat_r.index,
      u_out.wide_beat_r.tone,
      u_out.wide_beat_r.last
    );
    stage_word[3] = beat_word(
      u_out.sample_beat_r.header,
      u_out.sample_beat_r.index,
      u_out.sample_beat_r.tone,
      u_out.sample_beat_r.last
    );
    for (int k = 0; k < 3; k++) begin
      stage_word[k] = beat_word(
        u_out.read_pipe_r[k].header,
        u_out.read_pipe_r[k].index,
        u_out.read_pipe_r[k].tone,
        u_out.read_pipe_r[k].last
      );
    end
    pipe_count = '0;
    for (int k = 0; k < 6; k++) pipe_count += 4'(stage_valid[k]);
    fill = 4'(u_out.fill_r);
    credit = 4'(u_out.credit_r);
    tail = u_out.state_r == OUT_TAIL;
    idle = u_out.state_r == OUT_IDLE;

    // Youngest beat in flight: the first valid stage, else the FIFO's last write
    stage_newest = stage_valid & (~stage_valid + 6'd1);
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      logic [FIFO_PTR_W-1:0] offset;
      offset = FIFO_PTR_W'(k) - u_out.read_ptr_r;
      slot_used[k] = 4'(offset) < fill;
      slot_last[k] = u_out.fifo_r[k].last;
      slot_newest[k] = stage_valid == '0 && fill != '0
          && FIFO_PTR_W'(k) == u_out.write_ptr_r - FIFO_PTR_W'(1);
    end

    // The watched beat is in the stage its age gives, or in the FIFO slot it
    // was written to, with ahead_r older beats in front of it
    watched_in_place = 1'b1;
    if (watching_r && watched_age_r != 3'd7) begin
      position = fill;
      for (int k = 5; k >= 0; k--) begin
        if (k > int'(watched_age_r) - 1 && stage_valid[k]) position += 4'd1;
      end
      watched_in_place = watched_age_r != 3'd0 && stage_valid[watched_age_r-3'd1]
          && stage_word[watched_age_r-3'd1] == {watched_user_r, watched_last_r}
          && ahead_r == position;
    end else if (watching_r) begin
      watched_in_place = slot_used[watched_slot_r]
          && {u_out.fifo_r[watched_slot_r].user, u_out.fifo_r[watched_slot_r].last}
          == {watched_user_r, watched_last_r}
          && ahead_r == 4'(FIFO_PTR_W'(watched_slot_r - u_out.read_ptr_r));
    end

    // A stage left empty while the walker was still issuing was held back
    // by credit, so enough older beats are in flight to cover the gap
    gaps_covered = 1'b1;
    for (int k = 0; k < 6; k++) begin
      logic [3:0] older;
      older = fill;
      for (int j = k + 1; j < 6; j++) older += 4'(stage_valid[j]);
      if (!stage_valid[k] && !(older >= 4'(7 - k) || older == '0
          || ((tail || idle) && (stage_valid & ((6'd1 << k) - 6'd1)) == '0))) begin
        gaps_covered = 1'b0;
      end
    end

    lemmas_hold = gaps_covered && credit <= 4'(FIFO_DEPTH) && fill <= credit
        && credit == pipe_count + fill
        && 4'(in_flight_r) == credit
        && u_out.write_ptr_r == u_out.read_ptr_r + FIFO_PTR_W'(fill)
        && (!idle || credit == '0)
        && bank_cfg_r[0].n_log == '0 && bank_cfg_r[NUM_BANKS-1].n_log == '0
        && draining_r == !idle && (idle || (is_drain[u_out.bank_r] && drain_bank == u_out.bank_r))
        && (tail ? ((stage_valid & stage_last) == stage_newest
                    && (slot_used & slot_last) == slot_newest)
                 : ((stage_valid & stage_last) == '0 && (slot_used & slot_last) == '0));
  end

  // Walker lemma: the tones the walker still holds are exactly the used
  // tones that have not had all their beats issued, in group order
  localparam int N_GROUPS = N / LANES;

  logic [N-1:0] remaining;
  logic [N-1:0] walker_holds;
  logic         walker_in_order;
  logic         walker_holds_rest;
  logic         walker_settling;
  logic         walker_packet;
  logic         walker_start;
  logic         walker_header;
  logic         walker_beat;
  logic         walker_run;

  always_comb begin
    if (!any_tone_r) begin
      remaining = map_r;
    end else if (beat_r != beats_m1_r) begin
      remaining = map_r & ~((N'(1) << tone_r) - N'(1));
    end else begin
      remaining = map_r & ~((N'(2) << tone_r) - N'(1));
    end

    walker_holds = '0;
    walker_in_order = u_out.pending_r[GROUPS_ALL-1:N_GROUPS] == '0
        && (!u_out.cur_valid_r || u_out.cur_bits_r != '0)
        && (!u_out.next_valid_r || u_out.next_bits_r != '0)
        && (!u_out.cur_valid_r || !u_out.next_valid_r
            || u_out.next_group_r > u_out.cur_group_r)
        && (!u_out.cur_valid_r || u_out.next_valid_r || u_out.pending_r == '0);
    for (int g = 0; g < N_GROUPS; g++) begin
      if (u_out.pending_r[g]) begin
        walker_holds[LANES*g+:LANES] |= map_r[LANES*g+:LANES];
        if (map_r[LANES*g+:LANES] == '0 || (u_out.next_valid_r && int'(u_out.next_group_r) >= g)
            || (u_out.cur_valid_r && int'(u_out.cur_group_r) >= g)) begin
          walker_in_order = 1'b0;
        end
      end
      if (u_out.cur_valid_r && int'(u_out.cur_group_r) == g) begin
        walker_holds[LANES*g+:LANES] |= u_out.cur_bits_r;
      end
      if (u_out.next_valid_r && int'(u_out.next_group_r) == g) begin
        walker_holds[LANES*g+:LANES] |= u_out.next_bits_r;
        if (u_out.next_bits_r != map_r[LANES*g+:LANES]) walker_in_order = 1'b0;
      end
    end
    if (u_out.cur_valid_r && int'(u_out.cur_group_r) >= N_GROUPS) walker_in_order = 1'b0;
    if (u_out.next_valid_r && int'(u_out.next_group_r) >= N_GROUPS) walker_in_order = 1'b0;

    // The walker loads its first group in the two cycles after the start
    case (header_r)
      3'd1: walker_settling = !u_out.cur_valid_r && !u_out.next_valid_r;
      3'd2: walker_settling = !u_out.cur_valid_r && u_out.next_valid_r == (map_r != '0);
      default: walker_settling = header_r == '0 || u_out.cur_valid_r == (map_r != '0);
    endcase

    walker_packet = bank_tone_map_r[u_out.bank_r][N-1:0] == map_r && beats_m1_r ==
        beats_m1_of(bank_cfg_r[u_out.bank_r]) && issued_last_r == (u_out.state_r == OUT_TAIL);
    walker_start = u_out.state_r == OUT_HEADER && u_out.header_index_r == '0 && header_r == '0
        && !any_tone_r && credit == '0;
    walker_header = u_out.beat_r == '0 && !any_tone_r && header_r != '0
        && header_r < 3'(HEADER_BEATS) && header_r == u_out.header_index_r
        && credit <= 4'(header_r) && walker_settling;
    walker_beat = u_out.cur_valid_r
        && u_out.beat_r == (any_tone_r && beat_r != beats_m1_r ? beat_r + 2'd1 : 2'd0);
    walker_run = walker_holds == remaining && walker_in_order
        && (!any_tone_r || (map_r[tone_r] && beat_r <= beats_m1_r))
        && u_out.beats_m1_r == beats_m1_r
        && (u_out.state_r == OUT_HEADER ? walker_header
            : header_r == 3'(HEADER_BEATS) && u_out.header_index_r == 3'(HEADER_BEATS))
        && (u_out.state_r != OUT_DATA || walker_beat);
    walker_holds_rest = !draining_r || u_out.state_r == OUT_IDLE
        || (walker_packet && (u_out.start_r ? walker_start : walker_run));
  end

  // Lemmas are proved in their own runs (PROVE = 1 to 3) and assumed
  // elsewhere. The place and walker runs assume only the pipeline lemmas,
  // so no run depends on its own result. The lemmas read registers only, so
  // they hold in every cycle after the first reset, whatever i_rst_n does.
  always_comb begin
    if (started_r) begin
      if (PROVE == 1)
        assert (lemmas_hold);
        else assume (lemmas_hold);
      if (PROVE == 2)
        assert (watched_in_place);
        else if (PROVE == 0) assume (watched_in_place);
      if (PROVE == 3)
        assert (walker_holds_rest);
        else if (PROVE == 0) assume (walker_holds_rest);
    end
  end

  // Output samples (PROVE = 4). The estimate memory returns on every macro m
  // and lane t the sample I = {address, t} ^ KEY_I and Q = m ^ KEY_Q, two
  // cycles after the address, for a key chosen freely at reset. Each sample
  // names its own place, and for any stored word and place some key puts
  // that word there. Exponents, NO_TONES and OUT_SCALE are free, so the run
  // checks every data beat against the output conversion of the interface
  // specification, and the packet's saturation count against its samples.
  localparam int DATA_RUN = 4;
  localparam int ROUND_RUN = 5;
  localparam bit SAMPLES = PROVE == DATA_RUN || PROVE == ROUND_RUN;
  localparam int SAT_W = 3;
  localparam int CODE_W = 6;
  localparam int SHIFT_LIMIT = 16;

  // Records change only while the sequencer owns the bank
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (is_process[b]) begin
        bank_result_r[b] <= i_link_result[b];
      end
    end
  end

  assign link_result = SAMPLES ? bank_result_r : i_link_result;

  // Key, held from the first cycle
  mant_t key_i_r;
  mant_t key_q_r;

  always_ff @(posedge i_clk) begin
    key_i_r <= i_key_i;
    key_q_r <= i_key_q;
  end

  always_comb begin
    if (started_r) begin
      assume (i_key_i == key_i_r && i_key_q == key_q_r);
    end
  end

  logic [7:0] est_addr_d1_r;
  logic [7:0] est_addr_d2_r;

  always_ff @(posedge i_clk) begin
    est_addr_d1_r <= est_addr;
    est_addr_d2_r <= est_addr_d1_r;
  end

  always_comb begin
    for (int m = 0; m < 4; m++) begin
      for (int t = 0; t < LANES; t++) begin
        est_data[m][t].i = SAMPLES ? 16'({est_addr_d2_r, 3'(t)}) ^ key_i_r : i_est_rd_data[m][t].i;
        est_data[m][t].q = SAMPLES ? 16'(m) ^ key_q_r : i_est_rd_data[m][t].q;
      end
    end
  end

  function automatic logic [4:0] links_of(input cfg_t cfg);
    return ({3'd0, cfg.nrx_m1} + 5'd1) * ({3'd0, cfg.nss_m1} + 5'd1);
  endfunction

  function automatic logic link_on(input logic [4:0] links, input logic [2:0] index, input int i);
    return 5'({index[1:0], 2'(i)}) < links;
  endfunction

  // Stored sample of a place
  function automatic cplx_t stored(input logic [2:0] index, input logic [TONE_W-1:0] tone,
                                   input int i, input mant_t key_i, input mant_t key_q);
    return {16'(i) ^ key_q, 16'({index[1:0], tone}) ^ key_i};
  endfunction

  // Lemma on the unit's own link control: e_W + S clamped to 16 either way,
  // offset by 16
  function automatic logic [CODE_W-1:0] shift_code(input exp_t exponent, input scale_t scale);
    logic signed [EXP_W+1:0] power;
    power = (EXP_W + 2)'(exponent) + (EXP_W + 2)'(scale);
    if (power > SHIFT_LIMIT) power = SHIFT_LIMIT;
    if (power < -SHIFT_LIMIT) power = -SHIFT_LIMIT;
    return CODE_W'(power + SHIFT_LIMIT);
  endfunction

  logic [4:0] drain_links;
  link_result_t [LINKS-1:0] drain_result;
  scale_t drain_scale;

  assign drain_links  = links_of(bank_cfg_r[u_out.bank_r]);
  assign drain_result = link_result[u_out.bank_r];
  assign drain_scale  = bank_cfg_r[u_out.bank_r].out_scale;

  // Expected beat at the round stage, from copies of the tone select stage's
  // samples and of their links' records. What the round stage gives is
  // carried with the beat to the output register and into the FIFO slot it
  // takes.
  cplx_t  [           3:0]                round_sample_r;
  exp_t   [           3:0]                round_exp_r;
  logic   [           3:0]                round_on_r;
  scale_t                                 round_scale_r;
  logic                                   round_data_beat;
  logic   [     SAT_W-1:0]                round_sat;
  logic   [ M_TDATA_W-1:0]                round_data;
  logic                                   entry_data_beat_r;
  logic   [     SAT_W-1:0]                entry_sat_r;
  logic   [ M_TDATA_W-1:0]                entry_data_r;
  logic   [ M_TUSER_W-1:0]                entry_user_r;
  logic   [FIFO_DEPTH-1:0][M_TDATA_W-1:0] shadow_data_r;
  logic   [FIFO_DEPTH-1:0][M_TUSER_W-1:0] shadow_user_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 4; i++) begin
      link_result_t link;
      link = drain_result[4*u_out.sample_beat_r.index[1:0]+i];
      round_sample_r[i] <= u_out.sample_r[i];
      round_exp_r[i] <= link.exponent;
      round_on_r[i] <= link_on(drain_links, u_out.sample_beat_r.index, i) && !link.flags.no_tones;
    end
    round_scale_r <= drain_scale;
  end

  assign round_data_beat = u_out.wide_beat_r.valid && !u_out.wide_beat_r.header;

  always_comb begin
    round_data = '0;
    round_sat  = '0;
    for (int i = 0; i < 4; i++) begin
      logic [MANT_W:0] out_i;
      logic [MANT_W:0] out_q;
      out_i = convert(round_sample_r[i].i, round_exp_r[i], round_scale_r);
      out_q = convert(round_sample_r[i].q, round_exp_r[i], round_scale_r);
      if (round_on_r[i]) begin
        round_data[32*i+:32] = {out_q[MANT_W-1:0], out_i[MANT_W-1:0]};
        round_sat += SAT_W'(out_i[MANT_W] || out_q[MANT_W]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    entry_data_beat_r <= round_data_beat;
    entry_sat_r <= round_data_beat ? u_out.beat_saturated : '0;
    entry_data_r <= u_out.data_beat;
    entry_user_r <= {3'd0, u_out.wide_beat_r.tone, u_out.wide_beat_r.index, 1'b0};
    if (u_out.out_valid_r) begin
      shadow_data_r[u_out.write_ptr_r] <= entry_data_r;
      shadow_user_r[u_out.write_ptr_r] <= entry_user_r;
    end
  end

  // Saturated samples of the packet's beats that entered the FIFO
  logic [15:0] written_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drain_start) begin
      written_sat_r <= '0;
    end else if (u_out.out_valid_r) begin
      written_sat_r <= written_sat_r + 16'(entry_sat_r);
    end
  end

  // Round lemma (ROUND_RUN): every stage up to the round stage holds the
  // stored samples of its beat's place and its links' controls, and the
  // round stage gives their output conversion
  logic round_hold;
  logic data_hold;

  always_comb begin
    round_hold = 1'b1;
    if (!idle && !u_out.start_r && u_out.links_r != drain_links) round_hold = 1'b0;
    if (u_out.start_r && (u_out.state_r != OUT_HEADER || credit != '0)) round_hold = 1'b0;

    // Read pipeline and link controls
    for (int k = 1; k < 3; k++) begin
      if (u_out.read_pipe_r[k].valid && !u_out.read_pipe_r[k].header
          && (k == 1 ? est_addr_d1_r : est_addr_d2_r)
          != {u_out.read_pipe_r[k].index[1:0], u_out.read_pipe_r[k].tone[TONE_W-1:3]}) begin
        round_hold = 1'b0;
      end
    end
    if (u_out.read_pipe_r[2].valid && !u_out.read_pipe_r[2].header) begin
      for (int l = 0; l < LINKS; l++) begin
        if (u_out.link_zero_r[l] != (!(5'(l) < drain_links) || drain_result[l].flags.no_tones)
            || u_out.link_shift_r[l] != shift_code(
                drain_result[l].exponent, drain_scale
            )) begin
          round_hold = 1'b0;
        end
      end
    end

    // Tone select stage
    if (u_out.sample_beat_r.valid && !u_out.sample_beat_r.header) begin
      for (int i = 0; i < 4; i++) begin
        link_result_t link;
        link = drain_result[4*u_out.sample_beat_r.index[1:0]+i];
        if (u_out.sample_r[i] != stored(
                u_out.sample_beat_r.index, u_out.sample_beat_r.tone, i, key_i_r, key_q_r
            ) || u_out.sample_zero_r[i] != (!link_on(
                drain_links, u_out.sample_beat_r.index, i
            ) || link.flags.no_tones) || u_out.sample_shift_r[i] != shift_code(
                link.exponent, drain_scale
            )) begin
          round_hold = 1'b0;
        end
      end
    end

    // Round stage
    if (round_data_beat && (u_out.data_beat != round_data || u_out.beat_saturated != round_sat))
    begin
      round_hold = 1'b0;
    end

  end

  // Data lemma (DATA_RUN): the output register and the FIFO hold the beats
  // the round stage gave, and the count covers every beat the FIFO took
  always_comb begin
    data_hold = 1'b1;
    if (u_out.start_r && (u_out.state_r != OUT_HEADER || credit != '0 || written_sat_r != '0)) begin
      data_hold = 1'b0;
    end

    // Output register
    if (u_out.out_valid_r && !u_out.out_beat_r.user[0]) begin
      if (!entry_data_beat_r || u_out.out_beat_r.data != entry_data_r
          || u_out.out_beat_r.user != entry_user_r || u_out.out_saturated_r != entry_sat_r) begin
        data_hold = 1'b0;
      end
    end else if (u_out.out_saturated_r != '0 || (u_out.out_valid_r && entry_sat_r != '0)) begin
      data_hold = 1'b0;
    end

    // FIFO, against the copies taken as each beat was written
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      if (slot_used[k] && !u_out.fifo_r[k].user[0] && (u_out.fifo_r[k].data != shadow_data_r[k]
          || u_out.fifo_r[k].user != shadow_user_r[k])) begin
        data_hold = 1'b0;
      end
    end

    if (!idle && !u_out.start_r && u_out.out_sat_r != written_sat_r) data_hold = 1'b0;
  end

  if (PROVE == ROUND_RUN) begin : g_round
    always_comb begin
      if (started_r) begin
        assert (round_hold);
      end
    end
  end

  if (PROVE == DATA_RUN) begin : g_data
    always_comb begin
      if (started_r) begin
        assert (data_hold);
      end
    end

    always_ff @(posedge i_clk) begin
      if (checking_r && i_rst_n && pop && !tuser[0]) begin
        assert (tdata == shadow_data_r[u_out.read_ptr_r]
                && tuser == shadow_user_r[u_out.read_ptr_r]);
      end
      if (checking_r && i_rst_n && pop && tlast) begin
        assert (pkt_out_sat == written_sat_r);
      end
    end
  end

  // Issue order
  if (CHECK_ORDER) begin : g_order
    always_ff @(posedge i_clk) begin
      if (checking_r && i_rst_n) begin
        assert (!issue || (draining_r && !issued_last_r));
        if (issue && header_r != 3'(HEADER_BEATS)) begin
          assert (issue_header && issue_index == header_r);
          assert (issue_last == (header_r == 3'(HEADER_BEATS - 1) && map_r == '0));
        end
        if (issue && header_r == 3'(HEADER_BEATS)) begin
          assert (!issue_header && (same_tone || above != '0));
          assert (issue_tone == TONE_W'(expect_tone) && issue_index == {1'b0, expect_beat});
          assert (issue_last == expect_last);
        end
      end
    end
  end

  // Transport and flow
  if (CHECK_STREAM) begin : g_stream
    logic              flowing_r;
    logic [WAIT_W-1:0] first_wait_r;
    logic [WAIT_W-1:0] ready_wait_r;
    logic [WAIT_W-1:0] pop_wait_r;
    logic              fair_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || (pop && tlast)) begin
        flowing_r <= 1'b0;
      end else if (tvalid) begin
        flowing_r <= 1'b1;
      end

      if (!i_rst_n || !draining_r) begin
        first_wait_r <= '0;
      end else if (!flowing_r && !tvalid && first_wait_r != '1) begin
        first_wait_r <= first_wait_r + WAIT_W'(1);
      end

      if (!i_rst_n || i_m_axis_tready) begin
        ready_wait_r <= '0;
      end else if (ready_wait_r != '1) begin
        ready_wait_r <= ready_wait_r + WAIT_W'(1);
      end

      if (!i_rst_n || drain_start) begin
        fair_r <= 1'b1;
      end else if (!i_m_axis_tready && ready_wait_r >= WAIT_W'(FAIR_WINDOW - 1)) begin
        fair_r <= 1'b0;
      end

      if (!i_rst_n || !flowing_r || pop) begin
        pop_wait_r <= '0;
      end else if (pop_wait_r != '1) begin
        pop_wait_r <= pop_wait_r + WAIT_W'(1);
      end
    end

    always_ff @(posedge i_clk) begin
      if (checking_r && i_rst_n) begin
        // Pulses the bank proof assumes
        assert (drain_legal);
        assert (draining_r == (is_drain != '0));
        assert (release_bank == (pop && tlast));

        // Transport: nothing extra, the watched beat unchanged and in its place
        assert (!pop || in_flight_r != '0);
        assert (!(pop && tlast) || in_flight_r == FLIGHT_W'(1));
        if (watching_r && pop && ahead_r == '0) begin
          assert (tuser == watched_user_r && tlast == watched_last_r);
        end
        assert (!stalled_r || (tvalid && tuser == tuser_r && tlast == tlast_r));

        // Flow, with the pipeline filling in step before the first beat
        assert (!tvalid || draining_r);
        assert (!flowing_r || tvalid);
        assert (!draining_r || flowing_r || fill != '0
                || (stage_valid == (6'd1 << first_wait_r) - 6'd1
                    && 5'(u_out.header_index_r) == first_wait_r
                    && (u_out.state_r == OUT_HEADER) == (first_wait_r < 5'(HEADER_BEATS))));
        assert (first_wait_r < WAIT_W'(FIRST_MAX));
        assert (!fair_r || pop_wait_r < WAIT_W'(FAIR_WINDOW));
      end
    end
  end

endmodule
