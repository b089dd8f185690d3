// Estimate output. We take the oldest READY bank, send the six header beats
// from the bank's records and then every used tone of its tone map in
// increasing order, B beats of four links per tone. Beats are issued into a
// fixed pipeline (estimate read, tone select, shift, round and saturate) that
// ends in a small FIFO, and a credit count keeps the pipeline from issuing
// more than the FIFO can hold, so detector stalls never lose a read.
module tce_out
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Banks
    input  logic  i_ready_valid,
    input  bank_t i_ready_bank,
    output logic  o_drain_start,
    output logic  o_release,

    // Packet records
    // verilator lint_off UNUSEDSIGNAL
    // The configuration and the ingest record also carry fields for other units.
    input cfg_t         [NUM_BANKS-1:0]              i_bank_cfg,
    input tone_map_t    [NUM_BANKS-1:0]              i_bank_tone_map,
    input ingest_meta_t [NUM_BANKS-1:0]              i_meta,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [NUM_BANKS-1:0][       15:0] i_bank_seq,
    input link_result_t [NUM_BANKS-1:0][  LINKS-1:0] i_link_result,
    input float_t       [NUM_BANKS-1:0][NRX_MAX-1:0] i_antenna_noise,
    input flag_count_t  [NUM_BANKS-1:0]              i_flag_count,

    // Estimate reads from the DRAIN bank, one address for all four macros
    output logic        o_est_rd_en,
    output logic  [7:0] o_est_rd_addr,
    input  word_t [3:0] i_est_rd_data,

    // Estimate output
    output logic                 o_m_axis_tvalid,
    output logic [M_TDATA_W-1:0] o_m_axis_tdata,
    output logic [M_TUSER_W-1:0] o_m_axis_tuser,
    output logic                 o_m_axis_tlast,
    input  logic                 i_m_axis_tready,

    // Packet figures, at the TLAST handshake
    output logic        o_pkt_done,
    output logic [15:0] o_pkt_sat,
    output logic [15:0] o_pkt_erased,
    output logic [15:0] o_pkt_excised,
    output logic [ 4:0] o_pkt_low_conf,
    output logic [15:0] o_pkt_out_sat
);

  localparam int LINKS_PER_BEAT = 4;
  localparam int GROUPS = NMAX / LANES;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int LANE_W = $clog2(LANES);
  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int CREDIT_W = FIFO_PTR_W + 1;

  // Shifts beyond 16 either way give zero or saturation, so we clamp there.
  localparam int SHIFT_LIMIT = 16;
  localparam int SHIFT_W = 6;
  localparam int WIDE_W = MANT_W + 2 * SHIFT_LIMIT;
  localparam int ROUND_W = WIDE_W - SHIFT_LIMIT + 1;
  localparam logic signed [EXP_W+1:0] SHIFT_MAX = (EXP_W + 2)'(SHIFT_LIMIT);

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_HEADER,
    OUT_DATA,
    OUT_TAIL
  } out_state_e;

  // Beat descriptor carried down the pipeline
  typedef struct packed {
    logic valid;
    logic header;
    logic [2:0] index;
    logic [TONE_W-1:0] tone;
    logic last;
  } beat_t;

  typedef struct packed {
    logic [M_TDATA_W-1:0] data;
    logic [M_TUSER_W-1:0] user;
    logic last;
  } axis_beat_t;

  typedef logic [ROUND_W-1:0] wide_t;

  function automatic logic [GROUP_W-1:0] encode_group(input logic [GROUPS-1:0] one_hot);
    logic [GROUP_W-1:0] index;
    index = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (one_hot[g]) index |= GROUP_W'(g);
    end
    return index;
  endfunction

  function automatic logic [LANE_W-1:0] encode_lane(input logic [LANES-1:0] one_hot);
    logic [LANE_W-1:0] index;
    index = '0;
    for (int t = 0; t < LANES; t++) begin
      if (one_hot[t]) index |= LANE_W'(t);
    end
    return index;
  endfunction

  // Mantissa times 2^(shift - 16), keeping one bit below the point for rounding
  function automatic wide_t shift_sample(input mant_t mantissa, input logic [SHIFT_W-1:0] shift);
    // verilator lint_off UNUSEDSIGNAL
    // Bits below the rounding bit do not affect the result.
    logic signed [WIDE_W-1:0] wide;
    // verilator lint_on UNUSEDSIGNAL
    wide = WIDE_W'(mantissa) <<< shift;
    return wide[WIDE_W-1:SHIFT_LIMIT-1];
  endfunction

  // Round half up and saturate to 16 bits
  function automatic logic [MANT_W:0] round_sample(input wide_t wide);
    logic signed [ROUND_W-2:0] rounded;
    logic saturated;
    mant_t value;
    rounded   = wide[ROUND_W-1:1] + (ROUND_W - 1)'(wide[0]);
    saturated = rounded[ROUND_W-2:MANT_W-1] != '0 && rounded[ROUND_W-2:MANT_W-1] != '1;
    if (!saturated) value = rounded[MANT_W-1:0];
    else if (rounded[ROUND_W-2]) value = {1'b1, {(MANT_W - 1) {1'b0}}};
    else value = {1'b0, {(MANT_W - 1) {1'b1}}};
    return {saturated, value};
  endfunction

  // Records of the draining bank
  bank_t bank_r;
  // verilator lint_off UNUSEDSIGNAL
  // Only the format fields and the ingest counts are sent.
  cfg_t cfg;
  ingest_meta_t meta;
  // verilator lint_on UNUSEDSIGNAL
  tone_map_t tone_map;
  logic [15:0] seq;
  link_result_t [LINKS-1:0] link_result;
  float_t [NRX_MAX-1:0] antenna_noise;
  flag_count_t flag_count;

  always_comb begin
    cfg = i_bank_cfg[0];
    tone_map = i_bank_tone_map[0];
    meta = i_meta[0];
    seq = i_bank_seq[0];
    link_result = i_link_result[0];
    antenna_noise = i_antenna_noise[0];
    flag_count = i_flag_count[0];
    for (int b = 1; b < NUM_BANKS; b++) begin
      if (bank_r == bank_t'(b)) begin
        cfg = i_bank_cfg[b];
        tone_map = i_bank_tone_map[b];
        meta = i_meta[b];
        seq = i_bank_seq[b];
        link_result = i_link_result[b];
        antenna_noise = i_antenna_noise[b];
        flag_count = i_flag_count[b];
      end
    end
  end

  // Packet constants
  logic [4:0] links_r;
  logic [1:0] beats_m1_r;
  logic [LINKS-1:0] link_zero_r;
  logic [LINKS-1:0][SHIFT_W-1:0] link_shift_r;
  logic [LINKS-1:0] link_active;

  always_ff @(posedge i_clk) begin
    logic [4:0] links;
    links = ({3'd0, cfg.nrx_m1} + 5'd1) * ({3'd0, cfg.nss_m1} + 5'd1);
    if (!i_rst_n) begin
      links_r <= '0;
      beats_m1_r <= '0;
    end else begin
      links_r <= links;
      beats_m1_r <= 2'((links - 5'd1) >> 2);
    end
  end

  always_ff @(posedge i_clk) begin
    logic signed [EXP_W+1:0] shift;
    for (int l = 0; l < LINKS; l++) begin
      shift = (EXP_W + 2)'(link_result[l].exponent) + (EXP_W + 2)'(cfg.out_scale);
      if (shift > SHIFT_MAX) shift = SHIFT_MAX;
      if (shift < -SHIFT_MAX) shift = -SHIFT_MAX;
      link_shift_r[l] <= SHIFT_W'(shift + SHIFT_MAX);
      link_zero_r[l]  <= !link_active[l] || link_result[l].flags.no_tones;
    end
  end

  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      link_active[l] = 5'(l) < links_r;
    end
  end

  // Packet figures
  logic [LINKS_PER_BEAT-1:0][COUNT_W+1:0] excised_part_r;
  logic [LINKS_PER_BEAT-1:0][2:0] low_conf_part_r;
  logic [15:0] excised_r;
  logic [4:0] low_conf_r;
  logic [15:0] sat_r;
  logic [15:0] erased_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LINKS_PER_BEAT; j++) begin
      logic [COUNT_W+1:0] excised_sum;
      logic [2:0] low_conf_sum;
      excised_sum  = '0;
      low_conf_sum = '0;
      for (int i = 0; i < LINKS_PER_BEAT; i++) begin
        if (link_active[4*j+i]) begin
          excised_sum += (COUNT_W + 2)'(link_result[4*j+i].excised);
          low_conf_sum += 3'(link_result[4*j+i].flags != '0);
        end
      end
      excised_part_r[j]  <= excised_sum;
      low_conf_part_r[j] <= low_conf_sum;
    end
    excised_r <= 16'(excised_part_r[0]) + 16'(excised_part_r[1]) + 16'(excised_part_r[2])
        + 16'(excised_part_r[3]);
    low_conf_r <= 5'(low_conf_part_r[0]) + 5'(low_conf_part_r[1]) + 5'(low_conf_part_r[2])
        + 5'(low_conf_part_r[3]);
    sat_r <= meta.sat_count;
    erased_r <= meta.erased_count;
  end

  // Tone groups inside N
  logic [GROUPS-1:0][LANES-1:0] group_bits;
  logic [GROUPS-1:0] group_any;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_bits[g] = (g < (LANES << cfg.n_log)) ? tone_map[LANES*g+:LANES] : '0;
      group_any[g]  = |group_bits[g];
    end
  end

  // Control
  out_state_e state_r;
  logic start_r;
  logic [2:0] header_index_r;
  logic [1:0] beat_r;
  logic [CREDIT_W-1:0] credit_r;
  logic issue;
  logic pop;
  beat_t issue_beat;

  // Tone walker
  logic [GROUPS-1:0] pending_r;
  logic [GROUP_W-1:0] cur_group_r;
  logic [LANES-1:0] cur_bits_r;
  logic cur_valid_r;
  logic [GROUP_W-1:0] next_group_r;
  logic [LANES-1:0] next_bits_r;
  logic next_valid_r;

  logic [LANES-1:0] cur_lowest;
  logic [LANES-1:0] cur_rest;
  logic [GROUPS-1:0] pending_lowest;
  logic [LANES-1:0] pending_bits;
  logic tone_last_beat;
  logic last_tone;
  logic advance;
  logic cur_take;

  assign cur_lowest = cur_bits_r & (~cur_bits_r + 1'b1);
  assign cur_rest = cur_bits_r & ~cur_lowest;
  assign pending_lowest = pending_r & (~pending_r + 1'b1);
  assign tone_last_beat = beat_r == beats_m1_r;
  assign last_tone = cur_rest == '0 && !next_valid_r;

  always_comb begin
    pending_bits = '0;
    for (int g = 0; g < GROUPS; g++) begin
      pending_bits |= pending_lowest[g] ? group_bits[g] : '0;
    end
  end

  // Issue
  always_comb begin
    issue = 1'b0;
    issue_beat = '0;
    if (credit_r < CREDIT_W'(FIFO_DEPTH)) begin
      if (state_r == OUT_HEADER) begin
        issue = 1'b1;
        issue_beat.header = 1'b1;
        issue_beat.index = header_index_r;
        issue_beat.last = header_index_r == 3'(HEADER_BEATS - 1) && !cur_valid_r;
      end else if (state_r == OUT_DATA) begin
        issue = 1'b1;
        issue_beat.index = 3'(beat_r);
        issue_beat.tone = {cur_group_r, encode_lane(cur_lowest)};
        issue_beat.last = tone_last_beat && last_tone;
      end
    end
    issue_beat.valid = issue;
  end

  assign advance = issue && state_r == OUT_DATA && tone_last_beat;
  assign cur_take = !cur_valid_r || (advance && cur_rest == '0);

  assign pop = o_m_axis_tvalid && i_m_axis_tready;
  assign o_release = pop && o_m_axis_tlast;
  assign o_drain_start = state_r == OUT_IDLE && i_ready_valid;

  // Packet state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= OUT_IDLE;
      bank_r <= '0;
      start_r <= 1'b0;
      header_index_r <= '0;
      beat_r <= '0;
      credit_r <= '0;
    end else begin
      start_r  <= o_drain_start;
      credit_r <= credit_r + CREDIT_W'(issue) - CREDIT_W'(pop);

      unique case (state_r)
        OUT_IDLE: begin
          if (o_drain_start) begin
            state_r <= OUT_HEADER;
            bank_r <= i_ready_bank;
            header_index_r <= '0;
            beat_r <= '0;
          end
        end
        OUT_HEADER: begin
          if (issue) begin
            header_index_r <= header_index_r + 3'd1;
            if (header_index_r == 3'(HEADER_BEATS - 1)) begin
              state_r <= cur_valid_r ? OUT_DATA : OUT_TAIL;
            end
          end
        end
        OUT_DATA: begin
          if (issue) begin
            beat_r <= tone_last_beat ? 2'd0 : beat_r + 2'd1;
            if (tone_last_beat && last_tone) begin
              state_r <= OUT_TAIL;
            end
          end
        end
        OUT_TAIL: begin
          if (o_release) begin
            state_r <= OUT_IDLE;
          end
        end
        default: state_r <= OUT_IDLE;
      endcase
    end
  end

  // Walker registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      cur_group_r <= '0;
      cur_bits_r <= '0;
      cur_valid_r <= 1'b0;
      next_group_r <= '0;
      next_bits_r <= '0;
      next_valid_r <= 1'b0;
    end else if (start_r) begin
      pending_r <= group_any;
      cur_valid_r <= 1'b0;
      next_valid_r <= 1'b0;
    end else begin
      if (cur_take) begin
        cur_group_r <= next_group_r;
        cur_bits_r <= next_bits_r;
        cur_valid_r <= next_valid_r;
        next_group_r <= encode_group(pending_lowest);
        next_bits_r <= pending_bits;
        next_valid_r <= pending_r != '0;
        pending_r <= pending_r & ~pending_lowest;
      end else if (advance) begin
        cur_bits_r <= cur_rest;
      end
    end
  end

  // Read stage and descriptor pipeline
  beat_t [EST_RD_LATENCY:0] read_pipe_r;
  beat_t select_beat;
  beat_t sample_beat_r;
  beat_t wide_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pipe_r   <= '0;
      sample_beat_r <= '0;
      wide_beat_r   <= '0;
    end else begin
      read_pipe_r   <= {read_pipe_r[EST_RD_LATENCY-1:0], issue_beat};
      sample_beat_r <= select_beat;
      wide_beat_r   <= sample_beat_r;
    end
  end

  assign select_beat   = read_pipe_r[EST_RD_LATENCY];
  assign o_est_rd_en   = read_pipe_r[0].valid && !read_pipe_r[0].header;
  assign o_est_rd_addr = {read_pipe_r[0].index[1:0], read_pipe_r[0].tone[TONE_W-1:LANE_W]};

  // Tone select, with the link controls of the beat
  cplx_t [LINKS_PER_BEAT-1:0] sample_r;
  logic [LINKS_PER_BEAT-1:0][SHIFT_W-1:0] sample_shift_r;
  logic [LINKS_PER_BEAT-1:0] sample_zero_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LINKS_PER_BEAT; i++) begin
      sample_r[i] <= i_est_rd_data[i][select_beat.tone[LANE_W-1:0]];
      sample_shift_r[i] <= link_shift_r[4*select_beat.index[1:0]+i];
      sample_zero_r[i] <= link_zero_r[4*select_beat.index[1:0]+i];
    end
  end

  // Shift
  wide_t [LINKS_PER_BEAT-1:0] wide_i_r;
  wide_t [LINKS_PER_BEAT-1:0] wide_q_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LINKS_PER_BEAT; i++) begin
      wide_i_r[i] <= sample_zero_r[i] ? '0 : shift_sample(sample_r[i].i, sample_shift_r[i]);
      wide_q_r[i] <= sample_zero_r[i] ? '0 : shift_sample(sample_r[i].q, sample_shift_r[i]);
    end
  end

  // Round, saturate and format
  logic [M_TDATA_W-1:0] data_beat;
  logic [2:0] beat_saturated;
  logic [HEADER_BEATS-1:0][M_TDATA_W-1:0] header_beat;
  axis_beat_t fifo_in;

  always_comb begin
    data_beat = '0;
    beat_saturated = '0;
    for (int i = 0; i < LINKS_PER_BEAT; i++) begin
      logic [MANT_W:0] out_i;
      logic [MANT_W:0] out_q;
      out_i = round_sample(wide_i_r[i]);
      out_q = round_sample(wide_q_r[i]);
      data_beat[32*i+:32] = {out_q[MANT_W-1:0], out_i[MANT_W-1:0]};
      beat_saturated += 3'(out_i[MANT_W] || out_q[MANT_W]);
    end
  end

  always_comb begin
    header_beat = '0;
    header_beat[0][15:0] = seq;
    header_beat[0][17:16] = cfg.n_log;
    header_beat[0][18] = cfg.cp_eighth;
    header_beat[0][20:19] = cfg.nrx_m1;
    header_beat[0][22:21] = cfg.nss_m1;
    header_beat[0][24:23] = cfg.nsym_m1;
    header_beat[0][26:25] = cfg.niter_m1;
    header_beat[0][39:32] = cfg.precursor;
    header_beat[0][47:40] = cfg.lmin;
    header_beat[0][63:48] = meta.sat_count;
    header_beat[0][79:64] = meta.erased_count;
    header_beat[0][89:80] = meta.used_count;
    for (int a = 0; a < NRX_MAX; a++) begin
      if (2'(a) <= cfg.nrx_m1) begin
        header_beat[1][32*a+:24]   = 24'(antenna_noise[a]);
        header_beat[1][32*a+24+:8] = flag_count[a];
      end
    end
    for (int l = 0; l < LINKS; l++) begin
      if (link_active[l]) begin
        header_beat[2+l/4][32*(l%4)+:32] = 32'({
          link_result[l].excised, link_result[l].flags, link_result[l].taps
        });
      end
    end
  end

  always_comb begin
    fifo_in.last = wide_beat_r.last;
    if (wide_beat_r.header) begin
      fifo_in.data = header_beat[wide_beat_r.index];
      fifo_in.user = {12'd0, wide_beat_r.index, 1'b1};
    end else begin
      fifo_in.data = data_beat;
      fifo_in.user = {3'd0, wide_beat_r.tone, wide_beat_r.index, 1'b0};
    end
  end

  // Output stage, the FIFO and the saturation count take a beat at the same edge
  axis_beat_t out_beat_r;
  logic out_valid_r;
  logic [2:0] out_saturated_r;
  logic [15:0] out_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_saturated_r <= '0;
    end else begin
      out_valid_r <= wide_beat_r.valid;
      out_saturated_r <= (wide_beat_r.valid && !wide_beat_r.header) ? beat_saturated : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    out_beat_r <= fifo_in;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_r) begin
      out_sat_r <= '0;
    end else begin
      out_sat_r <= out_sat_r + 16'(out_saturated_r);
    end
  end

  // Output FIFO
  axis_beat_t [FIFO_DEPTH-1:0] fifo_r;
  logic [FIFO_PTR_W-1:0] write_ptr_r;
  logic [FIFO_PTR_W-1:0] read_ptr_r;
  logic [CREDIT_W-1:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (out_valid_r) begin
      fifo_r[write_ptr_r] <= out_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      fill_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + FIFO_PTR_W'(out_valid_r);
      read_ptr_r <= read_ptr_r + FIFO_PTR_W'(pop);
      fill_r <= fill_r + CREDIT_W'(out_valid_r) - CREDIT_W'(pop);
    end
  end

  assign o_m_axis_tvalid = fill_r != '0;
  assign o_m_axis_tdata = fifo_r[read_ptr_r].data;
  assign o_m_axis_tuser = fifo_r[read_ptr_r].user;
  // Gated with valid so that the line is known before the FIFO has been written
  assign o_m_axis_tlast = o_m_axis_tvalid && fifo_r[read_ptr_r].last;

  assign o_pkt_done = o_release;
  assign o_pkt_sat = sat_r;
  assign o_pkt_erased = erased_r;
  assign o_pkt_excised = excised_r;
  assign o_pkt_low_conf = low_conf_r;
  assign o_pkt_out_sat = out_sat_r;

  // Assertions
`ifndef SYNTHESIS
  logic [2:0] walker_settle_r;
  logic [TONE_W-1:0] last_tone_r;
  logic tone_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walker_settle_r <= '0;
      tone_sent_r <= 1'b0;
      last_tone_r <= '0;
    end else begin
      walker_settle_r <= {walker_settle_r[1:0], start_r};
      if (start_r) begin
        tone_sent_r <= 1'b0;
      end else if (advance) begin
        tone_sent_r <= 1'b1;
        last_tone_r <= issue_beat.tone;
      end
    end
  end

  axis_beat_t head;
  axis_beat_t head_q;
  logic stalled_q;

  assign head = {o_m_axis_tdata, o_m_axis_tuser, o_m_axis_tlast};

  always_ff @(posedge i_clk) begin
    head_q <= head;
    stalled_q <= i_rst_n && o_m_axis_tvalid && !i_m_axis_tready;
  end

  a_hold_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stalled_q |-> o_m_axis_tvalid && head == head_q);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_r <= CREDIT_W'(FIFO_DEPTH) && fill_r <= credit_r);

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r |-> fill_r < CREDIT_W'(FIFO_DEPTH) || pop);

  a_read_while_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_est_rd_en |-> state_r != OUT_IDLE);

  a_release_in_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release |-> state_r == OUT_TAIL);

  a_walker_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && issue_beat.header && issue_beat.index == 3'(HEADER_BEATS - 1)
      |-> !start_r && walker_settle_r == '0);

  a_tone_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && !issue_beat.header |-> cur_valid_r
      && 32'(issue_beat.tone) < (32'(NMAX >> 3) << cfg.n_log));

  a_tones_increase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && tone_sent_r |-> issue_beat.tone > last_tone_r);

  a_no_issue_in_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == OUT_IDLE |-> credit_r == '0 && !o_m_axis_tvalid);

  // e_W of every link in range while its tones are sent
  for (genvar l = 0; l < LINKS; l++) begin : g_exponent_range
    a_exponent_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == OUT_DATA && link_active[l] |->
        link_result[l].exponent >= exp_t'(EXP_EST_MIN) &&
        link_result[l].exponent <= exp_t'(EXP_EST_MAX));
  end

  // First beat at the output within eight cycles of the drain start
  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain_start |-> ##[1:8] (!i_rst_n || o_m_axis_tvalid));

  a_no_pause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axis_tvalid && !(i_m_axis_tready && o_m_axis_tlast) |=> !i_rst_n || o_m_axis_tvalid);

  // Flagged counts of the bank in header beat 1, zero above Nrx
  for (genvar a = 0; a < NRX_MAX; a++) begin : g_flag_field
    a_flag_field :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wide_beat_r.valid && wide_beat_r.header && wide_beat_r.index == 3'd1 |->
        fifo_in.data[32*a+24+:8] == (a <= int'(cfg.nrx_m1) ?
        i_flag_count[NUM_BANKS == 1 ? 0 : int'(bank_r)][a] : 8'd0));
  end

  a_release_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release |-> credit_r == CREDIT_W'(1) && fill_r == CREDIT_W'(1));
`endif

endmodule
