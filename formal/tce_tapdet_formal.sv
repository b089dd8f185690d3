// Formal harness for the tapdet contracts of the sequencer proof
//
// The engine side is free apart from its framing: a block opens on a first
// word, carries at least WORDS_MIN words and closes on its last word, and the
// tag comes with the first word. Sample data, exponents, tags and the
// configuration are free at every cycle. The sequencer starts the antenna step
// only while none is open. The noise queue in front of the divider is sized
// for the sequencer's pace, so the harness also assumes that at most
// PENDING_MAX inverse blocks wait for their noise result.
module tce_tapdet_formal
  import tce_pkg::*;
#(
    parameter int PENDING_MAX = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t                    i_cfg,
    input logic                    i_valid,
    input logic                    i_first,
    input logic                    i_last,
    input word_t                   i_data,
    input logic       [WORD_W-1:0] i_word,
    input xform_tag_t              i_tag,
    input exp_t                    i_exp,
    input logic                    i_antenna_start,
    input float_t     [ LINKS-1:0] i_link_sigma2,
    input logic       [ LINKS-1:0] i_link_no_tones,
    input logic                    i_watch
);

  localparam int WORDS_MIN = 8;
  localparam int DECISION_LATENCY = 8;
  localparam int NOISE_GAP_MAX = 32;
  localparam int ANTENNA_MAX = 16;
  localparam int COUNT_W = 5;
  localparam int GAP_W = 6;

  logic                    decision_valid;
  decision_t               decision;
  logic                    noise_valid;
  noise_t                  noise;
  logic                    antenna_valid;
  float_t    [NRX_MAX-1:0] antenna_noise;

  tce_tapdet u_tapdet (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_valid         (i_valid),
      .i_first         (i_first),
      .i_last          (i_last),
      .i_data          (i_data),
      .i_word          (i_word),
      .i_tag           (i_tag),
      .i_exp           (i_exp),
      .o_decision_valid(decision_valid),
      .o_decision      (decision),
      .o_noise_valid   (noise_valid),
      .o_noise         (noise),
      .i_antenna_start (i_antenna_start),
      .i_link_sigma2   (i_link_sigma2),
      .i_link_no_tones (i_link_no_tones),
      .o_antenna_valid (antenna_valid),
      .o_antenna_noise (antenna_noise)
  );

  // Reset in the first cycle
  logic started;

  tce_formal_start u_start (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_started(started)
  );

  // Engine framing
  logic              open_r;
  logic              open_inverse_r;
  logic [LINK_W-1:0] open_link_r;
  logic [       3:0] words_r;
  logic              inverse_end;
  logic [LINK_W-1:0] end_link;

  assign inverse_end = i_valid && i_last && (i_first ? i_tag.inverse : open_inverse_r);
  assign end_link = i_first ? i_tag.link : open_link_r;

  always_comb begin
    if (i_rst_n && i_valid) begin
      assume (i_first ? !open_r : open_r);
      assume (!i_last || (!i_first && words_r >= 4'(WORDS_MIN - 1)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      open_inverse_r <= 1'b0;
      open_link_r <= '0;
      words_r <= '0;
    end else if (i_valid) begin
      if (i_first) begin
        open_inverse_r <= i_tag.inverse;
        open_link_r <= i_tag.link;
        words_r <= 4'd1;
      end else if (words_r != 4'(WORDS_MIN)) begin
        words_r <= words_r + 4'd1;
      end
      open_r <= !i_last;
    end
  end

  // Decisions, exactly DECISION_LATENCY cycles after the last word
  logic [DECISION_LATENCY-1:0]             end_line_r;
  logic [DECISION_LATENCY-1:0][LINK_W-1:0] link_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_line_r <= '0;
    end else begin
      end_line_r <= {end_line_r[DECISION_LATENCY-2:0], inverse_end};
    end
    link_line_r <= {link_line_r[DECISION_LATENCY-2:0], end_link};
  end

`ifdef CHECK_DECISION
  always_comb begin
    if (started && i_rst_n) begin
      assert (decision_valid == end_line_r[DECISION_LATENCY-1]);
      if (decision_valid) assert (decision.link == link_line_r[DECISION_LATENCY-1]);
    end
  end
`endif

  // Noise results: count, gap and order
  logic [COUNT_W-1:0] pending_r;
  logic [  GAP_W-1:0] gap_r;
  logic               watch_r;
  logic [COUNT_W-1:0] watch_ahead_r;
  logic [ LINK_W-1:0] watch_link_r;
  logic [COUNT_W-1:0] pending_after;

  assign pending_after = pending_r + COUNT_W'(inverse_end) - COUNT_W'(noise_valid);

  always_comb begin
    if (i_rst_n) assume (pending_after <= COUNT_W'(PENDING_MAX));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      gap_r <= '0;
      watch_r <= 1'b0;
      watch_ahead_r <= '0;
      watch_link_r <= '0;
    end else begin
      pending_r <= pending_after;
      gap_r <= noise_valid || pending_r == '0 ? '0 : gap_r + 1'b1;
      if (watch_r && noise_valid) begin
        if (watch_ahead_r == '0) watch_r <= 1'b0;
        else watch_ahead_r <= watch_ahead_r - 1'b1;
      end
      if (!watch_r && inverse_end && i_watch) begin
        watch_r <= 1'b1;
        watch_link_r <= end_link;
        watch_ahead_r <= pending_r - COUNT_W'(noise_valid);
      end
    end
  end

`ifdef CHECK_NOISE
  // Lemmas for the induction. Every pending block is in exactly one place on
  // its way to the noise port, the watched block is where its age in the
  // queue puts it, and the queue and divider counters are in range.
  logic [COUNT_W-1:0] in_flight;
  logic [COUNT_W-1:0] place;
  logic               watch_seen;
  logic [ LINK_W-1:0] watch_place_link;

  function automatic void visit(input logic present, input logic [LINK_W-1:0] link);
    if (present) begin
      if (place == watch_ahead_r) begin
        watch_seen = 1'b1;
        watch_place_link = link;
      end
      place = place + 1'b1;
    end
  endfunction

  always_comb begin
    place = '0;
    watch_seen = 1'b0;
    watch_place_link = '0;
    visit(noise_valid, noise.link);
    visit(u_tapdet.u_noise.u_div.busy_r || u_tapdet.u_noise.u_div.done_r,
          u_tapdet.u_noise.current_link_r);
    for (int i = 0; i < 8; i++) begin
      visit(4'(i) < u_tapdet.u_noise.count_r,
            u_tapdet.u_noise.fifo_r[3'(u_tapdet.u_noise.rd_ptr_r+3'(i))].link);
    end
    visit(u_tapdet.u_noise.push, u_tapdet.u_noise.push_entry.link);
    visit(u_tapdet.u_noise.valid_2, u_tapdet.u_noise.link_2);
    visit(u_tapdet.u_noise.valid_1, u_tapdet.u_noise.link_1);
    for (int k = 6; k >= 1; k--) begin
      visit(u_tapdet.valid_r[k] && u_tapdet.last_r[k], u_tapdet.info_r[k].link);
    end
    visit(u_tapdet.in_valid_r && u_tapdet.in_last_r, u_tapdet.info_hold_r.link);
    in_flight = place;
  end

  always_comb begin
    if (started && i_rst_n) begin
      assert (in_flight == pending_r);
      assert (u_tapdet.block_inverse_r == (open_r && open_inverse_r));
      if (open_r && open_inverse_r) assert (u_tapdet.info_hold_r.link == open_link_r);
      assert (u_tapdet.u_noise.count_r <= 4'd8);
      assert (u_tapdet.u_noise.wr_ptr_r - u_tapdet.u_noise.rd_ptr_r
          == u_tapdet.u_noise.count_r[2:0]);
      assert (u_tapdet.u_noise.u_div.busy_r == (u_tapdet.u_noise.u_div.steps_left_r != '0));
      assert (u_tapdet.u_noise.u_div.steps_left_r <= 4'd9);
      assert (!(u_tapdet.u_noise.u_div.busy_r && u_tapdet.u_noise.u_div.done_r));
      if (watch_r) assert (watch_seen && watch_place_link == watch_link_r);

      // Contract
      assert (!noise_valid || pending_r != '0);
      assert (gap_r < GAP_W'(NOISE_GAP_MAX));
      if (watch_r && noise_valid && watch_ahead_r == '0) assert (noise.link == watch_link_r);
      if (watch_r) assert (watch_ahead_r < pending_r);
    end
  end
`endif

  // Antenna step
  logic             antenna_open_r;
  logic [GAP_W-1:0] antenna_wait_r;

  always_comb begin
    if (i_rst_n && i_antenna_start) assume (!antenna_open_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      antenna_open_r <= 1'b0;
      antenna_wait_r <= '0;
    end else begin
      if (i_antenna_start) antenna_open_r <= 1'b1;
      else if (antenna_valid) antenna_open_r <= 1'b0;
      antenna_wait_r <= antenna_open_r && !antenna_valid ? antenna_wait_r + 1'b1 : '0;
    end
  end

`ifdef CHECK_ANTENNA
  always_comb begin
    if (started && i_rst_n) begin
      assert (!antenna_valid || antenna_open_r);
      assert (antenna_wait_r < GAP_W'(ANTENNA_MAX));
    end
  end
`endif

endmodule
