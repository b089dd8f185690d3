// Forward feed: windowed taps of a slot, one word per cycle
//
// Jobs wait in a two-entry queue until the scheduler launches them. A
// launched job reads its slot from word 0 on consecutive cycles, and each word
// keeps taps [0, L) and [N - P, N), so the block leaves a fixed number of
// cycles after the launch.
module tce_refill_forward
  import tce_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [      1:0] i_n_log,
    input logic [TAP_W-1:0] i_precursor,

    // Jobs
    input  logic i_job_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // A forward feed needs only the slot, the taps and the tag fields.
    input  job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_job_ready,

    // Scheduling
    output logic            o_pending,
    output logic [WORD_W:0] o_reads_left,
    input  logic            i_launch,

    // Slot read port
    output logic               o_slot_rd_en,
    output logic  [SLOT_W-1:0] o_slot_rd_slot,
    output logic  [WORD_W-1:0] o_slot_rd_addr,
    input  word_t              i_slot_rd_data,

    // Feed words
    output logic       o_valid,
    output logic       o_first,
    output word_t      o_data,
    output xform_tag_t o_tag
);

  localparam int QUEUE_DEPTH = 2;
  localparam int TAP_INDEX_W = TONE_W + 1;

  typedef struct packed {
    logic [LINK_W-1:0] link;
    logic [SLOT_W-1:0] slot;
    logic [1:0] iter;
    logic final_pass;
    logic [COUNT_W-1:0] known_count;
    exp_t slot_exp;
    logic [TAP_W-1:0] taps;
  } request_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic [LANES-1:0] keep;
    xform_tag_t tag;
  } stage_t;

  // Queue
  request_t queue_r[QUEUE_DEPTH];
  logic queue_head_r;
  logic queue_tail_r;
  logic [1:0] queue_count_r;
  logic alive_r;
  logic accept;

  // Reader
  logic read_active_r;
  logic [WORD_W-1:0] read_group_r;
  logic [WORD_W:0] read_left_r;
  logic [SLOT_W-1:0] read_slot_r;
  logic [TAP_W-1:0] read_taps_r;
  logic [TAP_INDEX_W-1:0] read_tail_start_r;
  xform_tag_t read_tag_r;
  logic read_first_r;

  request_t launch_job;
  logic [TAP_INDEX_W-1:0] taps_sum;
  logic [3:0] halve_bits;
  logic [3:0] halve;
  logic [3:0] n_bits;
  logic [WORD_W:0] words;
  logic [LANES-1:0] keep;

  stage_t issue_r;
  stage_t wait_r;
  stage_t capture_r;
  word_t capture_data_r;
  logic out_valid_r;
  logic out_first_r;
  xform_tag_t out_tag_r;
  word_t out_data_r;

  assign words = (WORD_W + 1)'(8) << i_n_log;
  assign n_bits = 4'd6 + 4'(i_n_log);

  // Job queue
  assign o_job_ready = alive_r && queue_count_r != 2'(QUEUE_DEPTH);
  assign accept = i_job_valid && o_job_ready;
  assign o_pending = queue_count_r != 2'd0;
  assign launch_job = queue_r[queue_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= 1'b0;
      queue_head_r <= 1'b0;
      queue_tail_r <= 1'b0;
      queue_count_r <= '0;
    end else begin
      alive_r <= 1'b1;
      if (accept) begin
        queue_tail_r <= !queue_tail_r;
      end
      if (i_launch) begin
        queue_head_r <= !queue_head_r;
      end
      queue_count_r <= queue_count_r + 2'(accept) - 2'(i_launch);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      queue_r[queue_tail_r] <= '{
          link: i_job.link,
          slot: i_job.slot,
          iter: i_job.iter,
          final_pass: i_job.final_pass,
          known_count: i_job.known_count,
          slot_exp: i_job.slot_exp,
          taps: i_job.taps
      };
    end
  end

  // Halving stages, min(n, ceil(log2(L + P)) + 1)
  always_comb begin
    logic [TAP_INDEX_W-1:0] span;
    taps_sum = TAP_INDEX_W'(launch_job.taps) + TAP_INDEX_W'(i_precursor);
    span = (taps_sum == '0) ? '0 : taps_sum - TAP_INDEX_W'(1);
    halve_bits = '0;
    for (int bit_index = 0; bit_index < TAP_INDEX_W; bit_index++) begin
      if (span[bit_index]) begin
        halve_bits = 4'(bit_index + 1);
      end
    end
    halve = (halve_bits + 4'd1 > n_bits) ? n_bits : halve_bits + 4'd1;
  end

  // Reader
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_active_r <= 1'b0;
      read_group_r  <= '0;
      read_left_r   <= '0;
      read_first_r  <= 1'b0;
    end else if (i_launch) begin
      read_active_r <= 1'b1;
      read_group_r  <= '0;
      read_left_r   <= words;
      read_first_r  <= 1'b1;
    end else if (read_active_r) begin
      read_first_r <= 1'b0;
      read_group_r <= read_group_r + WORD_W'(1);
      read_left_r  <= read_left_r - (WORD_W + 1)'(1);
      if (read_left_r == (WORD_W + 1)'(1)) begin
        read_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      read_slot_r <= launch_job.slot;
      read_taps_r <= launch_job.taps;
      read_tail_start_r <= TAP_INDEX_W'({words, 3'd0}) - TAP_INDEX_W'(i_precursor);
      read_tag_r <= '{
          link: launch_job.link,
          slot: launch_job.slot,
          iter: launch_job.iter,
          inverse: 1'b0,
          final_pass: launch_job.final_pass,
          known_count: launch_job.known_count,
          exponent: launch_job.slot_exp,
          halve: halve,
          start_word: '0
      };
    end
  end

  assign o_reads_left   = read_active_r ? read_left_r : '0;
  assign o_slot_rd_en   = read_active_r;
  assign o_slot_rd_slot = read_slot_r;
  assign o_slot_rd_addr = read_group_r;

  // Window mask of the word being read
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [TAP_INDEX_W-1:0] tap;
      tap = TAP_INDEX_W'({read_group_r, 3'(lane)});
      keep[lane] = tap < TAP_INDEX_W'(read_taps_r) || tap >= read_tail_start_r;
    end
  end

  // Read latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= '0;
      wait_r <= '0;
      capture_r <= '0;
      out_valid_r <= 1'b0;
      out_first_r <= 1'b0;
    end else begin
      issue_r <= '{valid: read_active_r, first: read_first_r, keep: keep, tag: read_tag_r};
      wait_r <= issue_r;
      capture_r <= wait_r;
      out_valid_r <= capture_r.valid;
      out_first_r <= capture_r.first;
    end
  end

  // Register the slot data, then apply the window
  always_ff @(posedge i_clk) begin
    capture_data_r <= i_slot_rd_data;
    out_tag_r <= capture_r.tag;
    for (int lane = 0; lane < LANES; lane++) begin
      out_data_r[lane] <= capture_r.keep[lane] ? capture_data_r[lane] : '0;
    end
  end

  assign o_valid = out_valid_r;
  assign o_first = out_first_r;
  assign o_data  = out_data_r;
  assign o_tag   = out_tag_r;

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> o_pending);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch |-> !read_active_r || read_left_r == (WORD_W + 1)'(1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= 2'(QUEUE_DEPTH));

  // e_h of the window in range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch |->
      launch_job.slot_exp >= exp_t'(EXP_TAP_MIN) && launch_job.slot_exp <= exp_t'(EXP_TAP_MAX));

endmodule
