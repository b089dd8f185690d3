// Tone input of the engine
//
// Every accepted beat is registered and checked in the next cycle, where a
// start of packet also claims its bank. Beats that pass are rotated by the
// conjugate of their training quadrant, gathered four at a time into raw words
// of eight tones and written to the bank's planes, while the bank's record
// builds up behind them. The bank is queued once the last word is written.
module tce_ingest
  import tce_pkg::*;
#(
    parameter int NUM_BANKS   = 2,
    parameter int EXCISION_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tone input
    input  logic                 i_s_axis_tvalid,
    input  logic [S_TDATA_W-1:0] i_s_axis_tdata,
    input  logic [S_TUSER_W-1:0] i_s_axis_tuser,
    input  logic                 i_s_axis_tlast,
    output logic                 o_s_axis_tready,

    // Configuration, of which ingest reads only the packet format fields
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                      i_active_cfg,
    input cfg_t      [NUM_BANKS-1:0] i_bank_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input tone_map_t [NUM_BANKS-1:0] i_bank_tone_map,
    input training_t [NUM_BANKS-1:0] i_bank_training,

    // Bank control
    input  bank_state_e [NUM_BANKS-1:0] i_bank_state,
    output logic                        o_claim,
    output bank_t                       o_claim_bank,
    output logic                        o_abort,
    output bank_t                       o_abort_bank,
    output logic                        o_queue,
    output bank_t                       o_queue_bank,

    // Raw plane writes into the INGEST bank
    output logic            o_raw_we,
    output bank_t           o_raw_bank,
    output logic      [1:0] o_raw_plane,
    output logic      [7:0] o_raw_addr,
    output raw_word_t       o_raw_wdata,

    // Raw plane reads from the PROCESS bank, all four planes at once
    input  bank_t                    i_process_bank,
    output logic                     o_raw_re,
    output logic      [         7:0] o_raw_raddr,
    input  raw_word_t [NSYM_MAX-1:0] i_raw_rdata,

    // Least-squares port, result LS_LATENCY cycles after the request
    input  logic                  i_ls_req,
    input  logic     [ ANT_W-1:0] i_ls_ant,
    input  logic     [       1:0] i_ls_stream,
    input  logic     [WORD_W-1:0] i_ls_group,
    output logic                  o_ls_valid,
    output ls_word_t              o_ls_value,
    output logic     [ LANES-1:0] o_ls_known,

    // Per-bank record, valid while the bank is QUEUED or later
    output ingest_meta_t [NUM_BANKS-1:0] o_meta,

    // Jammed-tone detector on the PROCESS bank
    input  logic           i_process_start,
    input  logic           i_detect_start,
    output logic           o_detect_done,
    output detect_result_t o_detect,

    // Events
    output logic   o_cause_valid,
    output cause_e o_cause,
    output logic   o_stray
);

  localparam int BEAT_TONES = 2;
  localparam int SAMPLE_W = 2 * IN_W;
  localparam int BEATS_PER_WORD = LANES / BEAT_TONES;
  localparam int MAG_W = IN_W;
  localparam int SAMPLE_COUNT_W = 4;
  localparam int IDLE_W = 16;
  localparam int COUNT_MAX = 65535;
  localparam int SQUARE_W = 2 * IN_W - 1;
  localparam int BEAT_POWER_W = SQUARE_W + 2;
  localparam int POWER_SUM_W = 35;
  localparam int POWER_COUNT_W = 12;
  localparam logic [IN_W-1:0] IN_MIN = {1'b1, {(IN_W - 1) {1'b0}}};
  localparam logic [IN_W-1:0] IN_MAX = {1'b0, {(IN_W - 1) {1'b1}}};

  typedef logic signed [IN_W-1:0] in_t;
  typedef logic signed [RAW_W-1:0] raw_sample_t;
  typedef logic [NRX_MAX-1:0][BEAT_TONES-1:0] sample_flags_t;

  // Ready
  logic ready_r;

  // Beat register
  logic beat_valid_r;
  logic [S_TDATA_W-1:0] beat_data_r;
  logic [S_TUSER_W-1:0] beat_user_r;
  logic beat_last_r;
  logic beat_sop;
  logic [TONE_W-1:0] beat_tone;

  // Packet state
  logic active_r;
  logic active_nxt;
  logic discard_r;
  logic discard_nxt;
  bank_t bank_r;
  bank_t bank_nxt;
  logic [1:0] symbol_r;
  logic [1:0] symbol_nxt;
  logic [TONE_W-1:0] tone_r;
  logic [TONE_W-1:0] tone_nxt;
  logic [IDLE_W-1:0] idle_r;
  logic [IDLE_W-1:0] idle_nxt;
  logic late_abort_r;
  logic late_abort_nxt;
  bank_t late_abort_bank_r;
  logic [1:0] packet_n_log;
  logic [1:0] packet_nsym_m1;
  logic [IDLE_W-1:0] packet_idle_limit;
  logic [TONE_W-1:0] packet_tone_last;
  logic packet_final;

  // Start of packet
  logic start_conflict;
  despread_t [NSS_MAX-1:0] start_despread;
  logic [NUM_BANKS-1:0] bank_open;
  logic open_valid;
  bank_t open_bank;

  // Decision
  logic claim;
  bank_t claim_bank;
  logic abort;
  bank_t abort_bank;
  logic stray;
  logic forward;
  logic forward_final;
  logic forward_last_symbol;
  logic cause_first_valid;
  cause_e cause_first;
  logic cause_second_valid;
  cause_e cause_second;

  // Cause queue
  logic cause_pending_r;
  cause_e cause_pending_code_r;

  // Lookup stage
  logic lookup_valid_r;
  bank_t lookup_bank_r;
  logic [1:0] lookup_symbol_r;
  logic [TONE_W-1:0] lookup_tone_r;
  logic lookup_final_r;
  logic lookup_last_symbol_r;
  logic [S_TDATA_W-1:0] lookup_data_r;
  sample_flags_t lookup_erase_r;
  logic [3:0] lookup_quadrant;
  logic [BEAT_TONES-1:0] lookup_used;
  logic [NRX_MAX-1:0][BEAT_TONES-1:0][MAG_W-1:0] lookup_mag;
  sample_flags_t lookup_saturated;

  // Rotate stage
  logic rotate_valid_r;
  bank_t rotate_bank_r;
  logic [1:0] rotate_symbol_r;
  logic [TONE_W-1:0] rotate_tone_r;
  logic rotate_final_r;
  logic rotate_last_symbol_r;
  logic [S_TDATA_W-1:0] rotate_data_r;
  sample_flags_t rotate_erase_r;
  logic [3:0] rotate_quadrant_r;
  logic [BEAT_TONES-1:0] rotate_used_r;
  sample_flags_t rotate_erased_before_r;
  logic [NRX_MAX-1:0][BEAT_TONES-1:0][MAG_W-1:0] rotate_mag_r;
  sample_flags_t rotate_saturated_r;
  raw_t [NRX_MAX-1:0][BEAT_TONES-1:0] rotate_raw;
  sample_flags_t rotate_known;
  logic [NRX_MAX-1:0] rotate_counted;
  logic [SAMPLE_COUNT_W-1:0] rotate_sat_count;
  logic [SAMPLE_COUNT_W-1:0] rotate_erased_count;
  logic [1:0] rotate_used_count;
  logic rotate_word_done;

  // Erased in an earlier symbol, per tone pair
  sample_flags_t [WORDS_MAX*BEATS_PER_WORD-1:0] erased_before_r;

  // Gather and write buffers
  raw_t [NRX_MAX-1:0][LANES-BEAT_TONES-1:0] gather_r;
  logic write_valid_r;
  logic [ANT_W-1:0] write_ant_r;
  raw_word_t [NRX_MAX-1:0] write_word_r;
  bank_t write_bank_r;
  logic [1:0] write_plane_r;
  logic [WORD_W-1:0] write_group_r;
  logic write_final_r;
  logic write_load;
  logic write_end;

  // Queue
  logic queue_r;
  bank_t queue_bank_r;

  // Record stage
  logic record_valid_r;
  bank_t record_bank_r;
  logic [TONE_W-1:0] record_tone_r;
  logic [NRX_MAX-1:0][MAG_W-1:0] record_mag_r;
  sample_flags_t record_known_r;
  logic [SAMPLE_COUNT_W-1:0] record_sat_count_r;
  logic [SAMPLE_COUNT_W-1:0] record_erased_count_r;
  logic [1:0] record_used_count_r;
  ingest_meta_t [NUM_BANKS-1:0] meta_r;

  // Least-squares port and the detector's scans
  logic ls_raw_re;
  logic [7:0] ls_raw_raddr;
  logic [LANES-1:0] ls_known;

  // Kill of the aborted packet's work in flight
  logic kill_lookup;
  logic kill_rotate;
  logic kill_write;

  function automatic logic [TONE_W-1:0] tone_last(input logic [1:0] n_log);
    return TONE_W'((words_of(n_log) * LANES) - BEAT_TONES);
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input in_t value);
    return value[IN_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  function automatic logic [15:0] add_saturate(input logic [15:0] count,
                                               input logic [SAMPLE_COUNT_W-1:0] step);
    logic [16:0] total;
    total = 17'(count) + 17'(step);
    return total > 17'(COUNT_MAX) ? 16'(COUNT_MAX) : total[15:0];
  endfunction

  // Ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_s_axis_tready = ready_r;

  // Beat register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_s_axis_tvalid && ready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_data_r <= i_s_axis_tdata;
    beat_user_r <= i_s_axis_tuser;
    beat_last_r <= i_s_axis_tlast;
  end

  assign beat_sop  = beat_user_r[0];
  assign beat_tone = beat_user_r[TONE_W:1];

  // Start of packet
  tce_ingest_cover u_cover (
      .i_cfg     (i_active_cfg),
      .o_conflict(start_conflict),
      .o_despread(start_despread)
  );

  // A truncated bank and a bank whose abort is out this cycle count as free,
  // because mem lets a claim win over an abort of the same bank.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open[b] = i_bank_state[b] == BANK_FREE
          || (active_r && bank_r == bank_t'(b))
          || (late_abort_r && late_abort_bank_r == bank_t'(b));
    end
  end

  always_comb begin
    open_valid = 1'b0;
    open_bank  = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (bank_open[b]) begin
        open_valid = 1'b1;
        open_bank  = bank_t'(b);
      end
    end
  end

  // Packet in progress
  assign packet_n_log = i_bank_cfg[bank_r].n_log;
  assign packet_nsym_m1 = i_bank_cfg[bank_r].nsym_m1;
  assign packet_idle_limit = i_bank_cfg[bank_r].idle_limit;
  assign packet_tone_last = tone_last(packet_n_log);
  assign packet_final = symbol_r == packet_nsym_m1 && tone_r == packet_tone_last;

  // Checks
  always_comb begin
    active_nxt = active_r;
    discard_nxt = discard_r;
    bank_nxt = bank_r;
    symbol_nxt = symbol_r;
    tone_nxt = tone_r;
    idle_nxt = idle_r;
    late_abort_nxt = 1'b0;
    claim = 1'b0;
    claim_bank = open_bank;
    abort = late_abort_r;
    abort_bank = late_abort_bank_r;
    stray = 1'b0;
    forward = 1'b0;
    forward_final = 1'b0;
    forward_last_symbol = 1'b0;
    cause_first_valid = 1'b0;
    cause_first = CAUSE_NONE;
    cause_second_valid = 1'b0;
    cause_second = CAUSE_NONE;

    if (beat_valid_r && beat_sop) begin
      idle_nxt = '0;
      active_nxt = 1'b0;
      discard_nxt = !beat_last_r;

      // Truncation of the packet in progress
      if (active_r) begin
        abort = 1'b1;
        abort_bank = bank_r;
        cause_first_valid = 1'b1;
        cause_first = CAUSE_TRUNCATED;
      end

      if (start_conflict) begin
        cause_second_valid = 1'b1;
        cause_second = CAUSE_STREAMS;
      end else if (!open_valid) begin
        cause_second_valid = 1'b1;
        cause_second = CAUSE_NO_BANK;
      end else begin
        claim = 1'b1;

        // The bank is claimed before the beat fails, so its abort waits a cycle
        if (beat_tone != '0) begin
          cause_second_valid = 1'b1;
          cause_second = CAUSE_TONE_GAP;
          late_abort_nxt = 1'b1;
        end else if (beat_last_r) begin
          cause_second_valid = 1'b1;
          cause_second = CAUSE_EARLY_LAST;
          late_abort_nxt = 1'b1;
        end else begin
          active_nxt = 1'b1;
          discard_nxt = 1'b0;
          bank_nxt = open_bank;
          symbol_nxt = '0;
          tone_nxt = TONE_W'(BEAT_TONES);
          forward = 1'b1;
          forward_last_symbol = i_active_cfg.nsym_m1 == '0;
        end
      end

    end else if (beat_valid_r && active_r) begin
      idle_nxt = '0;
      cause_second = CAUSE_NONE;
      if (beat_tone != tone_r) begin
        cause_second = beat_tone > tone_r ? CAUSE_TONE_GAP : CAUSE_TONE_DUP;
      end else if (beat_last_r && !packet_final) begin
        cause_second = CAUSE_EARLY_LAST;
      end else if (!beat_last_r && packet_final) begin
        cause_second = CAUSE_MISSING_LAST;
      end

      if (cause_second != CAUSE_NONE) begin
        cause_second_valid = 1'b1;
        abort = 1'b1;
        abort_bank = bank_r;
        active_nxt = 1'b0;
        discard_nxt = !beat_last_r;
      end else begin
        forward = 1'b1;
        forward_final = packet_final;
        forward_last_symbol = symbol_r == packet_nsym_m1;
        active_nxt = !packet_final;
        if (tone_r == packet_tone_last) begin
          tone_nxt   = '0;
          symbol_nxt = symbol_r + 2'd1;
        end else begin
          tone_nxt = tone_r + TONE_W'(BEAT_TONES);
        end
      end

    end else if (beat_valid_r) begin
      if (discard_r) begin
        discard_nxt = !beat_last_r;
      end else begin
        stray = 1'b1;
      end

    end else if (active_r) begin
      // Idle limit of the packet
      idle_nxt = idle_r + IDLE_W'(1);
      if (packet_idle_limit != '0 && idle_nxt == packet_idle_limit) begin
        cause_second_valid = 1'b1;
        cause_second = CAUSE_TRUNCATED;
        abort = 1'b1;
        abort_bank = bank_r;
        active_nxt = 1'b0;
        discard_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      discard_r <= 1'b0;
      bank_r <= '0;
      symbol_r <= '0;
      tone_r <= '0;
      idle_r <= '0;
      late_abort_r <= 1'b0;
      late_abort_bank_r <= '0;
    end else begin
      active_r <= active_nxt;
      discard_r <= discard_nxt;
      bank_r <= bank_nxt;
      symbol_r <= symbol_nxt;
      tone_r <= tone_nxt;
      idle_r <= idle_nxt;
      late_abort_r <= late_abort_nxt;
      late_abort_bank_r <= claim_bank;
    end
  end

  assign o_claim = claim;
  assign o_claim_bank = claim_bank;
  assign o_abort = abort;
  assign o_abort_bank = abort_bank;
  assign o_stray = stray;

  // Cause queue
  // A truncating start of packet that fails its own checks gives two causes
  // in one cycle, so the second waits here. It always drains before the next
  // pair, since a pair needs a packet in progress and that needs a clean
  // start of packet first.
  always_comb begin
    o_cause_valid = cause_pending_r || cause_first_valid || cause_second_valid;
    if (cause_pending_r) begin
      o_cause = cause_pending_code_r;
    end else if (cause_first_valid) begin
      o_cause = cause_first;
    end else begin
      o_cause = cause_second;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cause_pending_r <= 1'b0;
      cause_pending_code_r <= CAUSE_NONE;
    end else if (cause_pending_r) begin
      cause_pending_r <= cause_first_valid || cause_second_valid;
      cause_pending_code_r <= cause_first_valid ? cause_first : cause_second;
    end else begin
      cause_pending_r <= cause_first_valid && cause_second_valid;
      cause_pending_code_r <= cause_second;
    end
  end

  // Kill of the aborted packet's work in flight
  assign kill_lookup = abort && lookup_bank_r == abort_bank;
  assign kill_rotate = abort && rotate_bank_r == abort_bank;
  assign kill_write  = abort && write_bank_r == abort_bank;

  // Lookup stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= 1'b0;
    end else begin
      lookup_valid_r <= forward;
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_bank_r <= claim ? claim_bank : bank_r;
    lookup_symbol_r <= symbol_r & {2{!claim}};
    lookup_tone_r <= beat_tone;
    lookup_final_r <= forward_final;
    lookup_last_symbol_r <= forward_last_symbol;
    lookup_data_r <= beat_data_r;
    lookup_erase_r <= beat_user_r[S_TUSER_W-1:TONE_W+1];
  end

  // Training and tone map of the bank, valid from the edge after its claim
  assign lookup_quadrant = i_bank_training[lookup_bank_r][{lookup_tone_r[TONE_W-1:1], 2'b00}+:4];
  assign lookup_used = i_bank_tone_map[lookup_bank_r][{lookup_tone_r[TONE_W-1:1], 1'b0}+:2];

  always_comb begin
    for (int a = 0; a < NRX_MAX; a++) begin
      for (int t = 0; t < BEAT_TONES; t++) begin
        in_t sample_i;
        in_t sample_q;
        logic [MAG_W-1:0] mag_i;
        logic [MAG_W-1:0] mag_q;
        sample_i = lookup_data_r[SAMPLE_W*(2*a+t)+:IN_W];
        sample_q = lookup_data_r[SAMPLE_W*(2*a+t)+IN_W+:IN_W];
        mag_i = magnitude(sample_i);
        mag_q = magnitude(sample_q);
        lookup_mag[a][t] = mag_i > mag_q ? mag_i : mag_q;
        lookup_saturated[a][t] = sample_i == IN_MIN || sample_i == IN_MAX
            || sample_q == IN_MIN || sample_q == IN_MAX;
      end
    end
  end

  // Rotate stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotate_valid_r <= 1'b0;
    end else begin
      rotate_valid_r <= lookup_valid_r && !kill_lookup;
    end
  end

  always_ff @(posedge i_clk) begin
    rotate_bank_r <= lookup_bank_r;
    rotate_symbol_r <= lookup_symbol_r;
    rotate_tone_r <= lookup_tone_r;
    rotate_final_r <= lookup_final_r;
    rotate_last_symbol_r <= lookup_last_symbol_r;
    rotate_data_r <= lookup_data_r;
    rotate_erase_r <= lookup_erase_r;
    rotate_quadrant_r <= lookup_quadrant;
    rotate_used_r <= lookup_used;
    rotate_erased_before_r <= erased_before_r[lookup_tone_r[TONE_W-1:1]];
    rotate_mag_r <= lookup_mag;
    rotate_saturated_r <= lookup_saturated;
  end

  // Multiply by the conjugate of j^q
  always_comb begin
    for (int a = 0; a < NRX_MAX; a++) begin
      for (int t = 0; t < BEAT_TONES; t++) begin
        raw_sample_t in_i;
        raw_sample_t in_q;
        in_i = RAW_W'(in_t'(rotate_data_r[SAMPLE_W*(2*a+t)+:IN_W]));
        in_q = RAW_W'(in_t'(rotate_data_r[SAMPLE_W*(2*a+t)+IN_W+:IN_W]));
        case (rotate_quadrant_r[2*t+:2])
          2'd0: begin
            rotate_raw[a][t].i = in_i;
            rotate_raw[a][t].q = in_q;
          end
          2'd1: begin
            rotate_raw[a][t].i = in_q;
            rotate_raw[a][t].q = -in_i;
          end
          2'd2: begin
            rotate_raw[a][t].i = -in_i;
            rotate_raw[a][t].q = -in_q;
          end
          default: begin
            rotate_raw[a][t].i = -in_q;
            rotate_raw[a][t].q = in_i;
          end
        endcase
        rotate_raw[a][t].unknown = !rotate_used_r[t] || rotate_erase_r[a][t];
        rotate_known[a][t] = rotate_last_symbol_r && rotate_used_r[t] && !rotate_erase_r[a][t]
            && (rotate_symbol_r == '0 || !rotate_erased_before_r[a][t]);
      end
    end
  end

  // Counts over the antennas in use
  always_comb begin
    rotate_sat_count = '0;
    rotate_erased_count = '0;
    for (int a = 0; a < NRX_MAX; a++) begin
      rotate_counted[a] = a <= int'(i_bank_cfg[rotate_bank_r].nrx_m1);
      for (int t = 0; t < BEAT_TONES; t++) begin
        rotate_sat_count += SAMPLE_COUNT_W'(rotate_saturated_r[a][t] && rotate_counted[a]);
        rotate_erased_count += SAMPLE_COUNT_W'(rotate_erase_r[a][t] && rotate_counted[a]);
      end
    end
    rotate_used_count = rotate_symbol_r == '0 ? 2'(rotate_used_r[0]) + 2'(rotate_used_r[1]) : '0;
  end

  assign rotate_word_done = rotate_tone_r[2:1] == 2'(BEATS_PER_WORD - 1);

  always_ff @(posedge i_clk) begin
    if (rotate_valid_r) begin
      erased_before_r[rotate_tone_r[TONE_W-1:1]] <= rotate_erase_r
          | (rotate_symbol_r == '0 ? '0 : rotate_erased_before_r);
    end
  end

  // Gather buffer
  always_ff @(posedge i_clk) begin
    if (rotate_valid_r && !rotate_word_done) begin
      for (int a = 0; a < NRX_MAX; a++) begin
        for (int t = 0; t < BEAT_TONES; t++) begin
          gather_r[a][BEAT_TONES*int'(rotate_tone_r[2:1])+t] <= rotate_raw[a][t];
        end
      end
    end
  end

  // Write buffer, one raw word per cycle
  assign write_load = rotate_valid_r && rotate_word_done && !kill_rotate;
  assign write_end  = write_valid_r && write_ant_r == ANT_W'(NRX_MAX - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      write_ant_r   <= '0;
      write_final_r <= 1'b0;
    end else if (write_load) begin
      write_valid_r <= 1'b1;
      write_ant_r   <= '0;
      write_final_r <= rotate_final_r;
    end else if (kill_write || write_end) begin
      write_valid_r <= 1'b0;
      write_ant_r   <= '0;
      write_final_r <= 1'b0;
    end else if (write_valid_r) begin
      write_ant_r <= write_ant_r + ANT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_load) begin
      for (int a = 0; a < NRX_MAX; a++) begin
        write_word_r[a] <= {rotate_raw[a][1], rotate_raw[a][0], gather_r[a]};
      end
      write_bank_r  <= rotate_bank_r;
      write_plane_r <= rotate_symbol_r;
      write_group_r <= rotate_tone_r[TONE_W-1:3];
    end
  end

  assign o_raw_we = write_valid_r;
  assign o_raw_bank = write_bank_r;
  assign o_raw_plane = write_plane_r;
  assign o_raw_addr = {write_ant_r, write_group_r};
  assign o_raw_wdata = write_word_r[write_ant_r];

  // Queue after the last word is in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r <= 1'b0;
      queue_bank_r <= '0;
    end else begin
      queue_r <= write_end && write_final_r;
      queue_bank_r <= write_bank_r;
    end
  end

  assign o_queue = queue_r;
  assign o_queue_bank = queue_bank_r;

  // Record stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_valid_r <= 1'b0;
    end else begin
      record_valid_r <= rotate_valid_r && !kill_rotate;
    end
  end

  always_ff @(posedge i_clk) begin
    record_bank_r <= rotate_bank_r;
    record_tone_r <= rotate_tone_r;
    for (int a = 0; a < NRX_MAX; a++) begin
      record_mag_r[a] <= rotate_mag_r[a][1] > rotate_mag_r[a][0] ?
          rotate_mag_r[a][1] : rotate_mag_r[a][0];
    end
    record_known_r <= rotate_known;
    record_sat_count_r <= rotate_sat_count;
    record_erased_count_r <= rotate_erased_count;
    record_used_count_r <= rotate_used_count;
  end

  // Per-bank record, cleared by the claim
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n) begin
        meta_r[b] <= '0;
      end else if (claim && claim_bank == bank_t'(b)) begin
        meta_r[b] <= '0;
        meta_r[b].despread <= start_despread;
      end else if (record_valid_r && record_bank_r == bank_t'(b)) begin
        for (int a = 0; a < NRX_MAX; a++) begin
          if (RAW_W'(record_mag_r[a]) > meta_r[b].max_raw[a]) begin
            meta_r[b].max_raw[a] <= RAW_W'(record_mag_r[a]);
          end
          meta_r[b].known_count[a] <= meta_r[b].known_count[a]
              + COUNT_W'(record_known_r[a][0]) + COUNT_W'(record_known_r[a][1]);
          if (record_known_r[a][1]) begin
            meta_r[b].last_known[a] <= record_tone_r + TONE_W'(1);
          end else if (record_known_r[a][0]) begin
            meta_r[b].last_known[a] <= record_tone_r;
          end
        end
        meta_r[b].sat_count <= add_saturate(meta_r[b].sat_count, record_sat_count_r);
        meta_r[b].erased_count <= add_saturate(meta_r[b].erased_count, record_erased_count_r);
        meta_r[b].used_count <= meta_r[b].used_count + COUNT_W'(record_used_count_r);
      end
    end
  end

  assign o_meta = meta_r;

  // Least-squares port
  tce_ingest_ls u_ls (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_ls_req),
      .i_ant      (i_ls_ant),
      .i_stream   (i_ls_stream),
      .i_group    (i_ls_group),
      .i_despread (meta_r[i_process_bank].despread),
      .i_nsym_m1  (i_bank_cfg[i_process_bank].nsym_m1),
      .o_raw_re   (ls_raw_re),
      .o_raw_raddr(ls_raw_raddr),
      .i_raw_rdata(i_raw_rdata),
      .o_valid    (o_ls_valid),
      .o_value    (o_ls_value),
      .o_known    (ls_known)
  );

  // Jammed-tone detector
  if (EXCISION_EN != 0) begin : g_detect
    typedef logic [NRX_MAX-1:0][POWER_SUM_W-1:0] sample_sum_t;
    typedef logic [NRX_MAX-1:0][POWER_COUNT_W-1:0] sample_count_t;

    logic [NRX_MAX-1:0][BEAT_TONES-1:0][1:0][SQUARE_W-1:0] rotate_square_r;
    logic [NRX_MAX-1:0][BEAT_POWER_W-1:0] record_power_r;
    logic [NRX_MAX-1:0][1:0] record_samples_r;
    sample_sum_t [NUM_BANKS-1:0] sample_sum_r;
    sample_count_t [NUM_BANKS-1:0] sample_count_r;
    logic scan_re;
    logic [7:0] scan_raddr;
    logic [LANES-1:0] ls_flagged;

    // Sample powers on the beat path
    always_ff @(posedge i_clk) begin
      for (int a = 0; a < NRX_MAX; a++) begin
        for (int t = 0; t < BEAT_TONES; t++) begin
          in_t sample_i;
          in_t sample_q;
          sample_i = lookup_data_r[SAMPLE_W*(2*a+t)+:IN_W];
          sample_q = lookup_data_r[SAMPLE_W*(2*a+t)+IN_W+:IN_W];
          rotate_square_r[a][t][0] <= SQUARE_W'(sample_i * sample_i);
          rotate_square_r[a][t][1] <= SQUARE_W'(sample_q * sample_q);
        end
      end
    end

    // Used tones whose sample is not erased
    always_ff @(posedge i_clk) begin
      for (int a = 0; a < NRX_MAX; a++) begin
        logic [BEAT_TONES-1:0][BEAT_POWER_W-1:0] power;
        logic [BEAT_TONES-1:0] counted;
        for (int t = 0; t < BEAT_TONES; t++) begin
          counted[t] = rotate_used_r[t] && !rotate_erase_r[a][t];
          power[t] = counted[t] ? BEAT_POWER_W'(rotate_square_r[a][t][0])
              + BEAT_POWER_W'(rotate_square_r[a][t][1]) : '0;
        end
        record_power_r[a]   <= power[0] + power[1];
        record_samples_r[a] <= 2'(counted[0]) + 2'(counted[1]);
      end
    end

    // Psum and Nsamp in the bank's record, cleared by the claim
    always_ff @(posedge i_clk) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!i_rst_n || (claim && claim_bank == bank_t'(b))) begin
          sample_sum_r[b]   <= '0;
          sample_count_r[b] <= '0;
        end else if (record_valid_r && record_bank_r == bank_t'(b)) begin
          for (int a = 0; a < NRX_MAX; a++) begin
            sample_sum_r[b][a]   <= sample_sum_r[b][a] + POWER_SUM_W'(record_power_r[a]);
            sample_count_r[b][a] <= sample_count_r[b][a] + POWER_COUNT_W'(record_samples_r[a]);
          end
        end
      end
    end

    tce_ingest_detect #(
        .SAMPLE_SUM_W  (POWER_SUM_W),
        .SAMPLE_COUNT_W(POWER_COUNT_W)
    ) u_detect (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_process_start(i_process_start),
        .i_start        (i_detect_start),
        .o_done         (o_detect_done),
        .i_n_log        (i_bank_cfg[i_process_bank].n_log),
        .i_nrx_m1       (i_bank_cfg[i_process_bank].nrx_m1),
        .i_nsym_m1      (i_bank_cfg[i_process_bank].nsym_m1),
        .i_gamma        (i_bank_cfg[i_process_bank].gamma),
        .i_sample_sum   (sample_sum_r[i_process_bank]),
        .i_sample_count (sample_count_r[i_process_bank]),
        .i_known_count  (meta_r[i_process_bank].known_count),
        .o_raw_re       (scan_re),
        .o_raw_raddr    (scan_raddr),
        .i_raw_rdata    (i_raw_rdata),
        .i_ls_req       (i_ls_req),
        .i_ls_group     (i_ls_group),
        .o_ls_flagged   (ls_flagged),
        .o_result       (o_detect)
    );

    // The scan owns the raw read port while it runs
    assign o_raw_re    = scan_re || ls_raw_re;
    assign o_raw_raddr = scan_re ? scan_raddr : ls_raw_raddr;
    assign o_ls_known  = ls_known & ~ls_flagged;

  end else begin : g_no_detect
    assign o_raw_re      = ls_raw_re;
    assign o_raw_raddr   = ls_raw_raddr;
    assign o_ls_known    = ls_known;
    assign o_detect_done = 1'b0;
    assign o_detect      = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_detect;
    assign unused_detect = i_process_start ^ i_detect_start;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Assertions
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_s_axis_tready);

  a_claim_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim |-> bank_open[o_claim_bank]);

  a_one_abort_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_abort_r |-> !active_r);

  a_abort_ingest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abort |-> i_bank_state[o_abort_bank] == BANK_INGEST);

  a_queue_ingest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_queue |-> i_bank_state[o_queue_bank] == BANK_INGEST);

  a_write_ingest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_raw_we |-> i_bank_state[o_raw_bank] == BANK_INGEST);

  a_write_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_load |-> !write_valid_r || write_end);

  a_cause_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cause_pending_r |-> !(cause_first_valid && cause_second_valid));

  a_queue_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_queue |-> !(o_raw_we && o_raw_bank == o_queue_bank));

  a_final_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      forward_final |-> ##7 (!i_rst_n || (o_queue && o_queue_bank == $past(bank_r, 7))));

  a_only_final_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_queue |-> $past(forward_final, 7) && $past(bank_r, 7) == o_queue_bank);

endmodule
