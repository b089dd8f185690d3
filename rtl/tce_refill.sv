// Feeder of the transform engine: inverse feeds, excision passes and forward feeds
//
// Jobs on the LS channel share one read sequencer for the LS port, slot and
// excision state, and jobs on the FFT channel have their own slot reader.
// Both paths run at a fixed latency without stalls, so we give every block a
// slot on the engine input, in acceptance order, when its job is scheduled,
// and launch its reads exactly that latency earlier. This lets a block follow
// the previous one with no gap, even when the two feeds differ in latency.
module tce_refill
  import tce_pkg::*;
  import tce_refill_pkg::*;
#(
    parameter int EXCISION_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration of the PROCESS bank
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the size, prefix, precursor and excision fields matter here, and
    // the tone map reaches us through the known flags of the LS port.
    input cfg_t      i_cfg,
    input tone_map_t i_tone_map,
    /* verilator lint_on UNUSEDSIGNAL */

    // Jobs using the LS port: JOB_EXCISE or JOB_IFFT
    input  logic i_ls_job_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The LS channel has no use for the forward-feed fields (taps, final_pass).
    input  job_t i_ls_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_ls_job_ready,

    // Jobs using the slot only: JOB_FFT
    input  logic i_fft_job_valid,
    input  job_t i_fft_job,
    output logic o_fft_job_ready,

    // Excision pass results
    output logic           o_excise_done,
    output excise_result_t o_excise_result,

    // Least-squares port
    output logic                  o_ls_req,
    output logic     [ ANT_W-1:0] o_ls_ant,
    output logic     [       1:0] o_ls_stream,
    output logic     [WORD_W-1:0] o_ls_group,
    /* verilator lint_off UNUSEDSIGNAL */
    // The port answers at a fixed latency, so our own read tags time the data.
    input  logic                  i_ls_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ls_word_t              i_ls_value,
    input  logic     [ LANES-1:0] i_ls_known,

    // Slot reads: 0 inverse feed, 1 forward feed, 2 excision pass
    output logic               o_slot_rd0_en,
    output logic  [SLOT_W-1:0] o_slot_rd0_slot,
    output logic  [WORD_W-1:0] o_slot_rd0_addr,
    input  word_t              i_slot_rd0_data,
    output logic               o_slot_rd1_en,
    output logic  [SLOT_W-1:0] o_slot_rd1_slot,
    output logic  [WORD_W-1:0] o_slot_rd1_addr,
    input  word_t              i_slot_rd1_data,
    output logic               o_slot_rd2_en,
    output logic  [SLOT_W-1:0] o_slot_rd2_slot,
    output logic  [WORD_W-1:0] o_slot_rd2_addr,
    input  word_t              i_slot_rd2_data,

    // Excision state
    output logic        o_exc_rd_en,
    output logic [ 6:0] o_exc_rd_addr,
    input  logic [63:0] i_exc_rd_data,
    output logic        o_exc_wr_en,
    output logic [ 6:0] o_exc_wr_addr,
    output logic [63:0] o_exc_wr_data,

    // Engine input
    output logic       o_feed_valid,
    output logic       o_feed_first,
    output word_t      o_feed_data,
    output xform_tag_t o_feed_tag
);

  localparam int THRESH_W = 40;
  localparam int TIME_W = 10;
  localparam int ORDER_DEPTH = 8;
  localparam int ORDER_W = $clog2(ORDER_DEPTH);

  // Cycles from a launch to the first word on o_feed_valid. An interpolating
  // feed first reads the group of its last known tone, hence the extra cycle.
  localparam int FRONT_STAGES = 3;
  localparam int WINDOW_STAGES = 5;
  localparam int EMIT_STAGES = 7;
  localparam int REFILL_LATENCY = 1 + LS_LATENCY + FRONT_STAGES + 1 + 1;
  localparam int INTERP_LATENCY = 2 + LS_LATENCY + FRONT_STAGES + WINDOW_STAGES + EMIT_STAGES + 1;
  localparam int FORWARD_LATENCY = 1 + SLOT_RD_LATENCY + 2 + 1;

  typedef logic signed [TIME_W:0] time_t;

  logic alive_r;
  logic [3:0] n_bits;
  logic [WORD_W:0] words;
  logic [WORD_W-1:0] start_word;

  // LS job queue
  logic ls_accept;
  logic excising;
  logic jobs_free;
  logic [ID_W-1:0] head_id;
  logic ls_waiting;
  logic [ID_W-1:0] next_id;
  logic next_waiting;
  logic next_launched;
  record_t [LS_JOBS-1:0] records;
  exp_t [LS_JOBS-1:0] record_exp;
  logic [LS_JOBS-1:0][5:0] record_shift_value;
  logic [LS_JOBS-1:0][4:0] record_shift_previous;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the excision threshold takes these, and it is left out without excision.
  logic [ID_W-1:0] accept_id;
  logic derive_valid;
  exp_t derive_exp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Order of blocks and scheduling
  logic [ORDER_DEPTH-1:0] order_r;
  logic [ORDER_W:0] order_wr_r;
  logic [ORDER_W:0] order_rd_r;
  logic [ORDER_W:0] order_count;
  logic order_head;
  logic order_any;
  logic fft_accept;
  logic ls_push;

  logic [TIME_W-1:0] out_free_r;
  logic ls_pending_r;
  logic [TIME_W-1:0] ls_wait_r;
  logic fft_pending_r;
  logic [TIME_W-1:0] fft_wait_r;

  logic head_excise;
  logic head_interp;
  logic reserve_ls;
  logic reserve_fft;
  time_t reserve_latency;
  time_t reserve_reads_left;
  time_t reserve_offset;
  logic ls_launch;
  logic excise_launch;
  logic slip_launch;
  logic pending_launch;
  logic [ID_W-1:0] launch_id;
  logic fft_launch;
  logic fft_waiting;
  logic [WORD_W:0] fft_reads_left;

  // LS reads
  logic [WORD_W:0] ls_reads_left;
  read_tag_t arrive;

  // Front end
  logic front_valid;
  logic front_excise;
  logic front_interp;
  logic front_pre;
  logic [2:0] front_pre_lane;
  logic [ID_W-1:0] front_id;
  logic [WORD_W-1:0] front_group;
  logic front_first;
  logic front_last;
  word_t front_value;
  word_t front_previous;
  logic [LANES-1:0] front_known;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the excision pass writes the old state back.
  logic [LANES-1:0] front_excised;
  /* verilator lint_on UNUSEDSIGNAL */

  // Inverse feed words
  logic interp_valid;
  logic interp_first;
  logic interp_last;
  logic [ID_W-1:0] interp_id;
  word_t interp_data;
  logic refill_valid_r;
  logic refill_first_r;
  logic refill_last_r;
  logic [ID_W-1:0] refill_id_r;
  word_t refill_data_r;
  logic inverse_valid;
  logic inverse_first;
  logic inverse_last;
  logic [ID_W-1:0] inverse_id;
  word_t inverse_data;
  xform_tag_t inverse_tag;

  // Forward feed words
  logic forward_valid;
  logic forward_first;
  word_t forward_data;
  xform_tag_t forward_tag;

  // Excision pass
  logic excise_done;
  logic [ID_W-1:0] excise_done_id;

  // Engine input
  logic feed_valid_r;
  logic feed_first_r;
  word_t feed_data_r;
  xform_tag_t feed_tag_r;

  assign words = (WORD_W + 1)'(8) << i_cfg.n_log;
  assign n_bits = 4'd6 + 4'(i_cfg.n_log);
  assign start_word = i_cfg.cp_eighth ? WORD_W'(words >> 3) : WORD_W'(words >> 2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
    end
  end

  // LS job acceptance
  assign o_ls_job_ready = alive_r && jobs_free;
  assign ls_accept = i_ls_job_valid && o_ls_job_ready;
  assign excising = EXCISION_EN != 0 && i_cfg.beta != '0;

  // LS job queue
  tce_refill_jobs u_jobs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_excising(excising),
      .i_accept(ls_accept),
      .i_job(i_ls_job),
      .o_free(jobs_free),
      .o_accept_id(accept_id),
      .i_launch(ls_launch),
      .i_slip(slip_launch),
      .i_launch_id(launch_id),
      .i_block_done(inverse_valid && inverse_last),
      .i_block_done_id(inverse_id),
      .i_excise_done(excise_done),
      .i_excise_done_id(excise_done_id),
      .o_waiting(ls_waiting),
      .o_head_id(head_id),
      .o_next_waiting(next_waiting),
      .o_next_id(next_id),
      .o_next_launched(next_launched),
      .o_record(records),
      .o_exponent(record_exp),
      .o_shift_value(record_shift_value),
      .o_shift_previous(record_shift_previous),
      .o_derive_valid(derive_valid),
      .o_derive_exp(derive_exp)
  );

  // Order of blocks, LS first when both channels accept at one edge
  assign fft_accept = i_fft_job_valid && o_fft_job_ready;
  assign ls_push = ls_accept && i_ls_job.kind == JOB_IFFT;
  assign order_count = order_wr_r - order_rd_r;
  assign order_any = order_count != '0;
  assign order_head = order_r[order_rd_r[ORDER_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_wr_r <= '0;
      order_rd_r <= '0;
    end else begin
      order_wr_r <= order_wr_r + (ORDER_W + 1)'(ls_push) + (ORDER_W + 1)'(fft_accept);
      if (reserve_ls || reserve_fft) begin
        order_rd_r <= order_rd_r + (ORDER_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ls_push) begin
      order_r[order_wr_r[ORDER_W-1:0]] <= 1'b0;
    end
    if (fft_accept) begin
      order_r[order_wr_r[ORDER_W-1:0]+ORDER_W'(ls_push)] <= 1'b1;
    end
  end

  // Scheduling: a block gets the first free span of the engine input that its
  // feed can still reach, and the feed launches that span's latency before it.
  assign head_excise = records[head_id].excise;
  assign head_interp = records[head_id].interp;

  assign reserve_ls  = order_any && !order_head && ls_waiting && !head_excise && !ls_pending_r;
  assign reserve_fft = order_any && order_head && fft_waiting && !fft_pending_r;

  always_comb begin
    time_t free_offset;
    time_t read_offset;
    if (reserve_ls) begin
      reserve_latency = head_interp ? time_t'(INTERP_LATENCY) : time_t'(REFILL_LATENCY);
      reserve_reads_left = time_t'(ls_reads_left);
    end else begin
      reserve_latency = time_t'(FORWARD_LATENCY);
      reserve_reads_left = time_t'(fft_reads_left);
    end
    free_offset = time_t'(out_free_r) - reserve_latency;
    read_offset = reserve_reads_left - time_t'(1);
    reserve_offset = time_t'(1);
    if (free_offset > reserve_offset) begin
      reserve_offset = free_offset;
    end
    if (read_offset > reserve_offset) begin
      reserve_offset = read_offset;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_free_r <= '0;
      ls_pending_r <= 1'b0;
      ls_wait_r <= '0;
      fft_pending_r <= 1'b0;
      fft_wait_r <= '0;
    end else begin
      if (reserve_ls || reserve_fft) begin
        out_free_r <= TIME_W'(reserve_offset + reserve_latency + time_t'(words) - time_t'(1));
      end else if (out_free_r != '0) begin
        out_free_r <= out_free_r - TIME_W'(1);
      end

      if (reserve_ls) begin
        ls_pending_r <= 1'b1;
        ls_wait_r <= TIME_W'(reserve_offset - time_t'(1));
      end else if (pending_launch) begin
        ls_pending_r <= 1'b0;
      end else if (ls_pending_r) begin
        ls_wait_r <= ls_wait_r - TIME_W'(1);
      end

      if (reserve_fft) begin
        fft_pending_r <= 1'b1;
        fft_wait_r <= TIME_W'(reserve_offset - time_t'(1));
      end else if (fft_launch) begin
        fft_pending_r <= 1'b0;
      end else if (fft_pending_r) begin
        fft_wait_r <= fft_wait_r - TIME_W'(1);
      end
    end
  end

  // An excision pass has no block, so it starts as soon as the port is free.
  // It may also go ahead of an inverse feed that is waiting for its span,
  // when its reads end before that feed launches. The two belong to
  // different links, because a link's next pass follows its forward feed.
  assign excise_launch = ls_waiting && head_excise && !ls_pending_r &&
      ls_reads_left <= (WORD_W + 1)'(1);
  assign slip_launch = ls_pending_r && next_waiting && records[next_id].excise &&
      !next_launched && ls_wait_r >= TIME_W'(words) && ls_reads_left <= (WORD_W + 1)'(1);
  assign pending_launch = ls_pending_r && ls_wait_r == '0;
  assign ls_launch = pending_launch || excise_launch || slip_launch;
  assign launch_id = slip_launch ? next_id : head_id;
  assign fft_launch = fft_pending_r && fft_wait_r == '0;

  // LS read sequencer
  tce_refill_reader #(
      .EXCISION_EN(EXCISION_EN)
  ) u_reader (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_words(words),
      .i_launch(ls_launch),
      .i_launch_id(launch_id),
      .i_record(records),
      .o_reads_left(ls_reads_left),
      .o_ls_req(o_ls_req),
      .o_ls_ant(o_ls_ant),
      .o_ls_stream(o_ls_stream),
      .o_ls_group(o_ls_group),
      .o_slot_rd0_en(o_slot_rd0_en),
      .o_slot_rd0_slot(o_slot_rd0_slot),
      .o_slot_rd0_addr(o_slot_rd0_addr),
      .o_slot_rd2_en(o_slot_rd2_en),
      .o_slot_rd2_slot(o_slot_rd2_slot),
      .o_slot_rd2_addr(o_slot_rd2_addr),
      .o_exc_rd_en(o_exc_rd_en),
      .o_exc_rd_addr(o_exc_rd_addr),
      .o_arrive(arrive)
  );

  // Alignment to e_F
  tce_refill_front #(
      .ID_W(ID_W)
  ) u_front (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(arrive.valid),
      .i_excise(arrive.excise),
      .i_interp(arrive.interp),
      .i_pre(arrive.pre),
      .i_pre_lane(arrive.pre_lane),
      .i_id(arrive.id),
      .i_group(arrive.group),
      .i_first(arrive.first),
      .i_last(arrive.last),
      .i_shift_value(record_shift_value[arrive.id]),
      .i_shift_previous(record_shift_previous[arrive.id]),
      .i_use_excised(arrive.exc_en),
      .i_ls_value(i_ls_value),
      .i_ls_known(i_ls_known),
      .i_slot_data(arrive.excise ? i_slot_rd2_data : i_slot_rd0_data),
      .i_excised_word(i_exc_rd_data),
      .o_valid(front_valid),
      .o_excise(front_excise),
      .o_interp(front_interp),
      .o_pre(front_pre),
      .o_pre_lane(front_pre_lane),
      .o_id(front_id),
      .o_group(front_group),
      .o_first(front_first),
      .o_last(front_last),
      .o_value(front_value),
      .o_previous(front_previous),
      .o_known(front_known),
      .o_excised(front_excised)
  );

  // Inverse feed
  tce_refill_interp #(
      .ID_W(ID_W)
  ) u_interp (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_n_log(i_cfg.n_log),
      .i_valid(front_valid && front_interp),
      .i_pre(front_pre),
      .i_pre_lane(front_pre_lane),
      .i_id(front_id),
      .i_group(front_group),
      .i_first(front_first),
      .i_last(front_last),
      .i_value(front_value),
      .i_known(front_known),
      .o_valid(interp_valid),
      .o_first(interp_first),
      .o_last(interp_last),
      .o_id(interp_id),
      .o_data(interp_data)
  );

  // Refill feed, which needs no look-ahead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_valid_r <= 1'b0;
    end else begin
      refill_valid_r <= front_valid && !front_excise && !front_interp;
    end
  end

  always_ff @(posedge i_clk) begin
    refill_first_r <= front_first;
    refill_last_r  <= front_last;
    refill_id_r    <= front_id;
    for (int lane = 0; lane < LANES; lane++) begin
      refill_data_r[lane] <= front_known[lane] ? front_value[lane] : front_previous[lane];
    end
  end

  assign inverse_valid = interp_valid || refill_valid_r;
  assign inverse_first = interp_valid ? interp_first : refill_first_r;
  assign inverse_last = interp_valid ? interp_last : refill_last_r;
  assign inverse_id = interp_valid ? interp_id : refill_id_r;
  assign inverse_data = interp_valid ? interp_data : refill_data_r;

  assign inverse_tag = '{
          link: records[inverse_id].link,
          slot: records[inverse_id].slot,
          iter: records[inverse_id].iter,
          inverse: 1'b1,
          final_pass: 1'b0,
          known_count: records[inverse_id].known_count,
          exponent: record_exp[inverse_id],
          halve: n_bits,
          start_word: start_word
      };

  // Excision pass
  if (EXCISION_EN != 0) begin : g_excise
    logic [LS_JOBS-1:0][THRESH_W-1:0] threshold_r;
    logic [LS_JOBS-1:0] no_excise_r;
    logic [LS_JOBS-1:0][LINK_W-1:0] record_link;
    logic [LS_JOBS-1:0][COUNT_W-1:0] record_known_count;

    tce_refill_threshold #(
        .ID_W(ID_W),
        .THRESH_W(THRESH_W)
    ) u_threshold (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_beta(i_cfg.beta),
        .i_sigma2_floor(i_cfg.sigma2_floor),
        .i_accept(ls_accept),
        .i_accept_id(accept_id),
        .i_sigma2(i_ls_job.sigma2),
        .i_exp_valid(derive_valid),
        .i_exp(derive_exp),
        .o_threshold(threshold_r),
        .o_no_excise(no_excise_r)
    );

    for (genvar job = 0; job < LS_JOBS; job++) begin : g_record
      assign record_link[job] = records[job].link;
      assign record_known_count[job] = records[job].known_count;
    end

    tce_refill_excise #(
        .ID_W(ID_W),
        .THRESH_W(THRESH_W)
    ) u_excise (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(front_valid && front_excise),
        .i_id(front_id),
        .i_group(front_group),
        .i_first(front_first),
        .i_last(front_last),
        .i_value(front_value),
        .i_previous(front_previous),
        .i_known(front_known),
        .i_excised(front_excised),
        .i_threshold(threshold_r),
        .i_no_excise(no_excise_r),
        .i_link(record_link),
        .i_known_count(record_known_count),
        .o_exc_wr_en(o_exc_wr_en),
        .o_exc_wr_addr(o_exc_wr_addr),
        .o_exc_wr_data(o_exc_wr_data),
        .o_done(excise_done),
        .o_done_id(excise_done_id),
        .o_result(o_excise_result)
    );
  end else begin : g_no_excise
    assign o_exc_wr_en = 1'b0;
    assign o_exc_wr_addr = '0;
    assign o_exc_wr_data = '0;
    assign excise_done = 1'b0;
    assign excise_done_id = '0;
    assign o_excise_result = '0;
  end

  assign o_excise_done = excise_done;

  // Forward feed
  tce_refill_forward u_forward (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_n_log(i_cfg.n_log),
      .i_precursor(i_cfg.precursor),
      .i_job_valid(i_fft_job_valid),
      .i_job(i_fft_job),
      .o_job_ready(o_fft_job_ready),
      .o_pending(fft_waiting),
      .o_reads_left(fft_reads_left),
      .i_launch(fft_launch),
      .o_slot_rd_en(o_slot_rd1_en),
      .o_slot_rd_slot(o_slot_rd1_slot),
      .o_slot_rd_addr(o_slot_rd1_addr),
      .i_slot_rd_data(i_slot_rd1_data),
      .o_valid(forward_valid),
      .o_first(forward_first),
      .o_data(forward_data),
      .o_tag(forward_tag)
  );

  // Engine input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_valid_r <= 1'b0;
      feed_first_r <= 1'b0;
    end else begin
      feed_valid_r <= inverse_valid || forward_valid;
      feed_first_r <= inverse_valid ? inverse_first : forward_first;
    end
  end

  always_ff @(posedge i_clk) begin
    feed_data_r <= inverse_valid ? inverse_data : forward_data;
    feed_tag_r  <= inverse_valid ? inverse_tag : forward_tag;
  end

  assign o_feed_valid = feed_valid_r;
  assign o_feed_first = feed_first_r;
  assign o_feed_data  = feed_data_r;
  assign o_feed_tag   = feed_tag_r;

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(inverse_valid && forward_valid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(interp_valid && refill_valid_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ls_accept |-> EXCISION_EN != 0 || i_ls_job.kind != JOB_EXCISE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ls_accept |-> i_ls_job.kind == JOB_EXCISE || i_ls_job.kind == JOB_IFFT);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fft_accept |-> i_fft_job.kind == JOB_FFT);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_count <= (ORDER_W + 1)'(ORDER_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {pending_launch, excise_launch, slip_launch}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserve_ls || reserve_fft |-> reserve_offset + reserve_latency + time_t'(words) <=
      time_t'((1 << TIME_W) - 1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ls_job_ready || o_fft_job_ready |-> alive_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      forward_valid && forward_first |=> !forward_valid || !forward_first);

  // Feed blocks are whole: N/8 words on consecutive cycles, first word tagged
  logic [WORD_W:0] block_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_left_r <= '0;
    end else if (o_feed_valid) begin
      block_left_r <= o_feed_first ? words - (WORD_W + 1)'(1) : block_left_r - (WORD_W + 1)'(1);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_feed_valid |-> o_feed_first == (block_left_r == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_left_r != '0 |-> o_feed_valid);

`ifndef SYNTHESIS
  // Every block starts exactly at the cycle it was given
  localparam int PLAN_DEPTH = 8;
  int unsigned cycle_r;
  int unsigned plan_r[PLAN_DEPTH];
  int plan_wr_r;
  int plan_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r   <= 0;
      plan_wr_r <= 0;
      plan_rd_r <= 0;
    end else begin
      cycle_r <= cycle_r + 1;
      if (reserve_ls || reserve_fft) begin
        plan_r[plan_wr_r%PLAN_DEPTH] <= cycle_r + 32'(reserve_offset + reserve_latency);
        plan_wr_r <= plan_wr_r + 1;
      end
      if (o_feed_valid && o_feed_first) begin
        plan_rd_r <= plan_rd_r + 1;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_feed_valid && o_feed_first |-> plan_rd_r < plan_wr_r &&
      plan_r[plan_rd_r%PLAN_DEPTH] == cycle_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) plan_wr_r - plan_rd_r <= PLAN_DEPTH);

  // Contracts of the sequencer proof. A job is accepted within ACCEPT_MAX
  // cycles. Blocks start on the engine input in acceptance order, each within
  // FEED_GAP_MAX idle cycles of the feed, and excision results come in
  // acceptance order, each within EXCISE_GAP_MAX cycles of its acceptance or
  // of the result before it.
  localparam int ORDER_CHECK = 16;
  int unsigned accept_max;
  int unsigned feed_gap_max;
  int unsigned excise_gap_max;
  int unsigned ls_offer_r;
  int unsigned fft_offer_r;
  int unsigned feed_gap_r;
  int unsigned excise_gap_r;
  int unsigned block_in_r;
  int unsigned block_out_r;
  int unsigned excise_in_r;
  int unsigned excise_out_r;
  logic [LINK_W:0] block_order_r[ORDER_CHECK];
  logic [LINK_W-1:0] excise_order_r[ORDER_CHECK];
  logic excise_accept;

  assign accept_max = 6 * int'(words) + 64;
  assign feed_gap_max = 3 * int'(words) + 48;
  assign excise_accept = ls_accept && i_ls_job.kind == JOB_EXCISE;

  // A pass can queue behind three inverse feeds and three forward blocks, and
  // an interpolating feed behind a refill feed loses 12 cycles on the engine
  // input. That is about 7 N/8 + 20 cycles, past 6 N/8 + 64 at N = 512.
  assign excise_gap_max = 7 * int'(words) + 32 > accept_max ? 7 * int'(words) + 32 : accept_max;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls_offer_r   <= 0;
      fft_offer_r  <= 0;
      feed_gap_r   <= 0;
      excise_gap_r <= 0;
      block_in_r   <= 0;
      block_out_r  <= 0;
      excise_in_r  <= 0;
      excise_out_r <= 0;
    end else begin
      ls_offer_r  <= i_ls_job_valid && !o_ls_job_ready ? ls_offer_r + 1 : 0;
      fft_offer_r <= i_fft_job_valid && !o_fft_job_ready ? fft_offer_r + 1 : 0;

      // Blocks, LS first when both channels accept at one edge
      if (ls_push) block_order_r[block_in_r%ORDER_CHECK] <= {1'b1, i_ls_job.link};
      if (fft_accept) begin
        block_order_r[(block_in_r+32'(ls_push))%ORDER_CHECK] <= {1'b0, i_fft_job.link};
      end
      block_in_r  <= block_in_r + 32'(ls_push) + 32'(fft_accept);
      block_out_r <= block_out_r + 32'(o_feed_valid && o_feed_first);
      feed_gap_r  <= o_feed_valid || block_in_r == block_out_r ? 0 : feed_gap_r + 1;

      // Excision passes
      if (excise_accept) excise_order_r[excise_in_r%ORDER_CHECK] <= i_ls_job.link;
      excise_in_r  <= excise_in_r + 32'(excise_accept);
      excise_out_r <= excise_out_r + 32'(o_excise_done);
      excise_gap_r <= o_excise_done || excise_in_r == excise_out_r ? 0 : excise_gap_r + 1;
    end
  end

  a_ls_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ls_offer_r < accept_max);
  a_fft_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fft_offer_r < accept_max);
  a_feed_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) feed_gap_r < feed_gap_max);
  a_feed_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_feed_valid && o_feed_first |-> block_out_r < block_in_r &&
      block_order_r[block_out_r%ORDER_CHECK] == {o_feed_tag.inverse, o_feed_tag.link});
  a_excise_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) excise_gap_r < excise_gap_max);
  a_excise_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_excise_done |-> excise_out_r < excise_in_r &&
      excise_order_r[excise_out_r%ORDER_CHECK] == o_excise_result.link);
  a_order_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_in_r - block_out_r <= ORDER_CHECK && excise_in_r - excise_out_r <= ORDER_CHECK);
`endif

endmodule
