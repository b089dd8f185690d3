// LS job queue: records of the accepted LS jobs and their exponents
//
// Accepted jobs fill a ring of LS_JOBS records and normally launch in order
// from its head. An excision pass queued right behind the head may launch
// first, and the head then steps over it. A record stays busy until its
// inverse block or excision result is out, and its exponents are written one
// cycle after the acceptance.
module tce_refill_jobs
  import tce_pkg::*;
  import tce_refill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Excision enabled for this packet (built in and BETA not zero)
    input logic i_excising,

    // Acceptance
    input  logic            i_accept,
    /* verilator lint_off UNUSEDSIGNAL */
    // A record keeps no forward-feed fields (taps, final_pass), and sigma2
    // goes to the threshold instead.
    input  job_t            i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            o_free,
    output logic [ID_W-1:0] o_accept_id,

    // Launches
    input logic            i_launch,
    input logic            i_slip,
    input logic [ID_W-1:0] i_launch_id,

    // Completions
    input logic            i_block_done,
    input logic [ID_W-1:0] i_block_done_id,
    input logic            i_excise_done,
    input logic [ID_W-1:0] i_excise_done_id,

    // Queue state
    output logic            o_waiting,
    output logic [ID_W-1:0] o_head_id,
    output logic            o_next_waiting,
    output logic [ID_W-1:0] o_next_id,
    output logic            o_next_launched,

    // Records
    output record_t [LS_JOBS-1:0]      o_record,
    output exp_t    [LS_JOBS-1:0]      o_exponent,
    output logic    [LS_JOBS-1:0][5:0] o_shift_value,
    output logic    [LS_JOBS-1:0][4:0] o_shift_previous,

    // Exponent of the job accepted one cycle earlier
    output logic o_derive_valid,
    output exp_t o_derive_exp
);

  record_t [LS_JOBS-1:0] record_r;
  exp_t [LS_JOBS-1:0] record_exp_r;
  logic [LS_JOBS-1:0][5:0] record_shift_value_r;
  logic [LS_JOBS-1:0][4:0] record_shift_previous_r;
  logic [LS_JOBS-1:0] busy_r;
  logic [LS_JOBS-1:0] launched_r;
  logic [ID_W:0] ls_tail_r;
  logic [ID_W:0] ls_head_r;
  logic use_excised;
  logic [LS_JOBS-1:0] busy_set;
  logic [LS_JOBS-1:0] busy_clear;
  logic [ID_W-1:0] next_id;
  logic next_waiting;

  // Exponents of an accepted job
  logic derive_valid_r;
  logic [ID_W-1:0] derive_id_r;
  exp_t derive_exp_r;
  exp_t derive_slot_exp_r;
  exp_t ls_exponent;
  exp_t feed_exponent;
  logic [3:0] ls_bits;

  assign o_free = !busy_r[ls_tail_r[ID_W-1:0]];
  assign o_accept_id = ls_tail_r[ID_W-1:0];

  // A pass reads the old state from iteration 3 on, and a feed from
  // iteration 2 on, once the first pass of the packet has written it.
  assign use_excised = i_excising &&
      (i_job.kind == JOB_EXCISE ? i_job.iter >= 2'd2 : i_job.iter >= 2'd1);

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      record_r[ls_tail_r[ID_W-1:0]] <= '{
          excise: i_job.kind == JOB_EXCISE,
          interp: i_job.kind == JOB_IFFT && i_job.interp,
          use_excised: use_excised,
          link: i_job.link,
          ant: i_job.ant,
          stream: i_job.stream,
          slot: i_job.slot,
          iter: i_job.iter,
          known_count: i_job.known_count,
          last_known: i_job.last_known
      };
    end
  end

  // e_LS = bitlen(A(r)) - 14, and e_F = e_X = max(e_LS, e_W) unless interpolating
  always_comb begin
    ls_bits = '0;
    for (int bit_index = 0; bit_index < RAW_W; bit_index++) begin
      if (i_job.max_raw[bit_index]) begin
        ls_bits = 4'(bit_index + 1);
      end
    end
    ls_exponent = exp_t'(ls_bits) - exp_t'(14);
    if (i_job.kind == JOB_IFFT && i_job.interp) begin
      feed_exponent = ls_exponent;
    end else begin
      feed_exponent = (i_job.slot_exp > ls_exponent) ? i_job.slot_exp : ls_exponent;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      derive_valid_r <= 1'b0;
    end else begin
      derive_valid_r <= i_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      derive_id_r <= ls_tail_r[ID_W-1:0];
      derive_exp_r <= feed_exponent;
      derive_slot_exp_r <= i_job.slot_exp;
    end
  end

  // Shifts of V (16 + e_F, 32 and up all give zero) and of m_W (e_F - e_W)
  always_ff @(posedge i_clk) begin
    if (derive_valid_r) begin
      logic signed [EXP_W+1:0] value_shift;
      logic signed [EXP_W+1:0] previous_shift;
      value_shift = (EXP_W + 2)'(derive_exp_r) + (EXP_W + 2)'(16);
      previous_shift = (EXP_W + 2)'(derive_exp_r) - (EXP_W + 2)'(derive_slot_exp_r);
      record_exp_r[derive_id_r] <= derive_exp_r;
      record_shift_value_r[derive_id_r] <= (value_shift > (EXP_W + 2)'(32)) ? 6'd32 :
          (value_shift < 0) ? 6'd0 : 6'(value_shift);
      record_shift_previous_r[derive_id_r] <= (previous_shift > (EXP_W + 2)'(17)) ? 5'd17 :
          (previous_shift < 0) ? 5'd0 : 5'(previous_shift);
    end
  end

  assign o_record = record_r;
  assign o_exponent = record_exp_r;
  assign o_shift_value = record_shift_value_r;
  assign o_shift_previous = record_shift_previous_r;
  assign o_derive_valid = derive_valid_r;
  assign o_derive_exp = derive_exp_r;

  // Records in use
  always_comb begin
    busy_set   = '0;
    busy_clear = '0;
    if (i_accept) begin
      busy_set[ls_tail_r[ID_W-1:0]] = 1'b1;
    end
    if (i_block_done) begin
      busy_clear[i_block_done_id] = 1'b1;
    end
    if (i_excise_done) begin
      busy_clear[i_excise_done_id] = 1'b1;
    end
  end

  // The head steps over a job that has already slipped ahead of it
  assign next_id = ls_head_r[ID_W-1:0] + ID_W'(1);
  assign next_waiting = ls_tail_r - ls_head_r >= (ID_W + 1)'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      launched_r <= '0;
      ls_tail_r <= '0;
      ls_head_r <= '0;
    end else begin
      busy_r <= (busy_r & ~busy_clear) | busy_set;
      if (i_accept) begin
        ls_tail_r <= ls_tail_r + (ID_W + 1)'(1);
        launched_r[ls_tail_r[ID_W-1:0]] <= 1'b0;
      end
      if (i_launch) begin
        launched_r[i_launch_id] <= 1'b1;
      end
      if (i_launch && !i_slip) begin
        ls_head_r <= ls_head_r + (ID_W + 1)'(1) + (ID_W + 1)'(next_waiting && launched_r[next_id]);
      end
    end
  end

  assign o_waiting = ls_head_r != ls_tail_r;
  assign o_head_id = ls_head_r[ID_W-1:0];
  assign o_next_waiting = next_waiting;
  assign o_next_id = next_id;
  assign o_next_launched = launched_r[next_id];

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> o_free);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch |-> busy_r[i_launch_id] && !launched_r[i_launch_id]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ls_tail_r - ls_head_r <= (ID_W + 1)'(LS_JOBS));

  // e_LS, and e_F or e_X, in range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accept |-> ls_exponent >= exp_t'(EXP_LS_MIN) && ls_exponent <= exp_t'(EXP_LS_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accept |-> feed_exponent >= exp_t'(EXP_LS_MIN) && feed_exponent <= exp_t'(EXP_FEED_MAX));

endmodule
