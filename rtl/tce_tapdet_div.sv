// Radix-4 restoring divider for the link noise, two quotient bits per cycle.
// A division takes one load cycle and QUOTIENT_W / 2 step cycles. Each step
// compares the shifted remainder with D, 2D and 3D in parallel and keeps the
// largest multiple that fits.
module tce_tapdet_div #(
    parameter int DIVIDEND_W = 34,
    parameter int DIVISOR_W  = 18,
    parameter int QUOTIENT_W = 18
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_start,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    output logic                  o_busy,
    output logic                  o_done,
    output logic [QUOTIENT_W-1:0] o_quotient
);

  localparam int STEPS = QUOTIENT_W / 2;
  localparam int STEP_W = $clog2(STEPS + 1);
  localparam int REM_W = DIVISOR_W + 2;
  localparam int HIGH_W = DIVIDEND_W - QUOTIENT_W;

  logic                  busy_r;
  logic                  done_r;
  logic [    STEP_W-1:0] steps_left_r;
  logic [     REM_W-1:0] remainder_r;
  logic [QUOTIENT_W-1:0] low_bits_r;
  logic [QUOTIENT_W-1:0] quotient_r;
  logic [     REM_W-1:0] divisor1_r;
  logic [     REM_W-1:0] divisor2_r;
  logic [     REM_W-1:0] divisor3_r;

  // One radix-4 step
  logic [     REM_W-1:0] shifted;
  logic [       REM_W:0] diff1;
  logic [       REM_W:0] diff2;
  logic [       REM_W:0] diff3;
  logic [           1:0] digit;
  logic [     REM_W-1:0] remainder_nxt;

  always_comb begin
    shifted = {remainder_r[REM_W-3:0], low_bits_r[QUOTIENT_W-1-:2]};
    diff1   = {1'b0, shifted} - {1'b0, divisor1_r};
    diff2   = {1'b0, shifted} - {1'b0, divisor2_r};
    diff3   = {1'b0, shifted} - {1'b0, divisor3_r};

    if (!diff3[REM_W]) begin
      digit = 2'd3;
      remainder_nxt = diff3[REM_W-1:0];
    end else if (!diff2[REM_W]) begin
      digit = 2'd2;
      remainder_nxt = diff2[REM_W-1:0];
    end else if (!diff1[REM_W]) begin
      digit = 2'd1;
      remainder_nxt = diff1[REM_W-1:0];
    end else begin
      digit = 2'd0;
      remainder_nxt = shifted;
    end
  end

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      steps_left_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start && !busy_r) begin
        busy_r <= 1'b1;
        steps_left_r <= STEP_W'(STEPS);
      end else if (busy_r) begin
        steps_left_r <= steps_left_r - 1'b1;
        if (steps_left_r == STEP_W'(1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  // Datapath
  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      remainder_r <= REM_W'(i_dividend[DIVIDEND_W-1-:HIGH_W]);
      low_bits_r  <= i_dividend[QUOTIENT_W-1:0];
      divisor1_r  <= REM_W'(i_divisor);
      divisor2_r  <= REM_W'({i_divisor, 1'b0});
      divisor3_r  <= REM_W'(i_divisor) + REM_W'({i_divisor, 1'b0});
      quotient_r  <= '0;
    end else if (busy_r) begin
      remainder_r <= remainder_nxt;
      low_bits_r  <= {low_bits_r[QUOTIENT_W-3:0], 2'b00};
      quotient_r  <= {quotient_r[QUOTIENT_W-3:0], digit};
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_quotient = quotient_r;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (QUOTIENT_W % 2 == 0);
    assert (HIGH_W <= DIVISOR_W);
  end

  // The first partial remainder must be below the divisor, or the quotient overflows
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && !busy_r |-> DIVISOR_W'(i_dividend[DIVIDEND_W-1-:HIGH_W]) < i_divisor);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> remainder_r < divisor1_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> !done_r);
`endif

endmodule
