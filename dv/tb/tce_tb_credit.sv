// Noise credit holds against the engine input, bound into tce_seq and tce_xform

package tce_tb_credit_pkg;

  // Engine input valid in the current cycle
  logic engine_input;

endpackage

module tce_tb_credit_input (
    input logic i_valid
);

  always_comb tce_tb_credit_pkg::engine_input = i_valid;

endmodule

// The sequencer offers no inverse job while it owes OWED_MAX noise results,
// and it offers a held job in the cycle after the result that frees the
// credit. A hold is therefore the tail of a run of cycles at the limit that
// ends with a result and then an inverse offer. We cannot see when the held
// job became ready, so for each such run we add up the cycles after its last
// idle engine input (the free tail). When the hold total that tce_seq reports
// is larger than the free tail, some hold met an idle engine input.
module tce_tb_credit #(
    parameter int OWED_MAX = 9
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input int unsigned i_owed,
    input logic        i_noise_valid,
    input logic        i_inverse_offer
);

  localparam int LISTED_MAX = 8;

  logic limit;
  logic freed_r = 1'b0;
  longint unsigned run = 0;
  longint unsigned run_idle = 0;
  longint unsigned run_tail = 0;
  longint unsigned last_run = 0;
  longint unsigned last_idle = 0;
  longint unsigned last_tail = 0;
  longint unsigned runs = 0;
  longint unsigned limit_cycles = 0;
  longint unsigned idle_cycles = 0;
  longint unsigned free_tail = 0;
  longint unsigned cycle = 0;
  int listed = 0;

  assign limit = i_owed == OWED_MAX && !i_noise_valid && !i_inverse_offer;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      freed_r <= 1'b0;
      run <= 0;
      run_idle <= 0;
      run_tail <= 0;
      runs <= 0;
      limit_cycles <= 0;
      idle_cycles <= 0;
      free_tail <= 0;
    end else begin
      if (limit) begin
        run <= run + 1;
        run_idle <= run_idle + longint'(!tce_tb_credit_pkg::engine_input);
        run_tail <= tce_tb_credit_pkg::engine_input ? run_tail + 1 : 0;
      end else begin
        run <= 0;
        run_idle <= 0;
        run_tail <= 0;
      end

      // a result that ends a run at the limit, then the offer
      freed_r <= run != 0 && !limit && i_noise_valid;
      if (!limit && i_noise_valid) begin
        last_run  <= run;
        last_idle <= run_idle;
        last_tail <= run_tail;
      end
      if (freed_r && i_inverse_offer) begin
        runs <= runs + 1;
        limit_cycles <= limit_cycles + last_run;
        idle_cycles <= idle_cycles + last_idle;
        free_tail <= free_tail + last_tail;
        if (last_idle != 0 && listed < LISTED_MAX) begin
          $display(
              "credit: cycle %0d, offer after %0d cycles at the limit, %0d idle, the last %0d busy",
              cycle, last_run, last_idle, last_tail);
          listed <= listed + 1;
        end
      end
    end
  end

  final
    $display(
        "credit: %0d runs at the limit end in an offer, %0d cycles, %0d idle, free tail %0d",
        runs,
        limit_cycles,
        idle_cycles,
        free_tail
    );

endmodule

`ifndef TCE_NETLIST
bind tce_seq tce_tb_credit u_tb_credit (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_owed         (int'(noise_owed_r)),
    .i_noise_valid  (i_noise_valid),
    .i_inverse_offer(o_ls_job_valid && o_ls_job.kind == tce_pkg::JOB_IFFT)
);

bind tce_xform tce_tb_credit_input u_tb_credit_input (.i_valid(i_valid));
`endif
