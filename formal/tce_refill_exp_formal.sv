// Formal harness for the LS and feed exponents of tce_refill, formed in its
// job queue. Each accepted LS job names an antenna maximum A(r) of at most
// 2048, and a job that reads the previous estimate (an excision pass or a
// refill feed, iteration i > 1) names an e_W of at most 13 (i - 1) - 2, the
// bound of the previous iteration. The queue's own assertions cannot be read
// with it, so this module only forms the conditions, and the check module
// assumes and asserts them.
module tce_refill_exp_formal
  import tce_pkg::*;
  import tce_refill_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_excising,
    input  logic            i_accept,
    input  job_t            i_job,
    input  logic            i_launch,
    input  logic            i_slip,
    input  logic [ID_W-1:0] i_launch_id,
    input  logic            i_block_done,
    input  logic [ID_W-1:0] i_block_done_id,
    input  logic            i_excise_done,
    input  logic [ID_W-1:0] i_excise_done_id,
    output logic            o_inputs_ok,
    output logic            o_ls_ok,
    output logic            o_feed_ok,
    output logic            o_derive_ok
);

  localparam int A_MAX = 1 << (IN_W - 1);
  localparam int ITER_STEP = 13;
  localparam int SUM_W = EXP_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic derive_valid;
  exp_t derive_exp;

  tce_refill_jobs u_jobs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_excising      (i_excising),
      .i_accept        (i_accept),
      .i_job           (i_job),
      .o_free          (),
      .o_accept_id     (),
      .i_launch        (i_launch),
      .i_slip          (i_slip),
      .i_launch_id     (i_launch_id),
      .i_block_done    (i_block_done),
      .i_block_done_id (i_block_done_id),
      .i_excise_done   (i_excise_done),
      .i_excise_done_id(i_excise_done_id),
      .o_waiting       (),
      .o_head_id       (),
      .o_next_waiting  (),
      .o_next_id       (),
      .o_next_launched (),
      .o_record        (),
      .o_exponent      (),
      .o_shift_value   (),
      .o_shift_previous(),
      .o_derive_valid  (derive_valid),
      .o_derive_exp    (derive_exp)
  );

  // Reset in the first cycle, from an arbitrary state
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Iteration i = iter + 1, and the bound 13 i - 15 of e_F and e_X in it
  logic reads_estimate;
  sum_t estimate_max;
  sum_t feed_max;

  assign reads_estimate = i_job.kind == JOB_EXCISE || !i_job.interp;
  assign estimate_max = sum_t'(ITER_STEP) * sum_t'(i_job.iter) - sum_t'(2);
  assign feed_max = sum_t'(ITER_STEP) * (sum_t'(i_job.iter) + sum_t'(1)) - sum_t'(15);

  assign o_inputs_ok = (started_r || !i_rst_n) && (!i_accept
      || ((i_job.kind == JOB_EXCISE || i_job.kind == JOB_IFFT) && 32'(i_job.max_raw) <= A_MAX
          && (!reads_estimate || (i_job.iter != '0 && sum_t'(i_job.slot_exp) <= estimate_max))));

  // e_LS, and e_F or e_X, at the acceptance
  assign o_ls_ok = !started_r || !i_rst_n || !i_accept
      || (u_jobs.ls_exponent >= exp_t'(EXP_LS_MIN) && u_jobs.ls_exponent <= exp_t'(EXP_LS_MAX));

  assign o_feed_ok = !started_r || !i_rst_n || !i_accept
      || (u_jobs.feed_exponent >= exp_t'(EXP_LS_MIN) && sum_t'(u_jobs.feed_exponent) <= feed_max
          && u_jobs.feed_exponent <= exp_t'(EXP_FEED_MAX));

  // The exponent held for the feed and its shifts
  assign o_derive_ok = !started_r || !i_rst_n || !derive_valid
      || (derive_exp >= exp_t'(EXP_LS_MIN) && derive_exp <= exp_t'(EXP_FEED_MAX));

endmodule
