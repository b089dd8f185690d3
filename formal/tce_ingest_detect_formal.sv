// Formal harness for the scan bound of tce_ingest_detect. The raw words, the
// record figures and the LS port are free, and the packet format is taken at
// the start and held, as the PROCESS bank's configuration is. The done pulse
// must come exactly scan_bound cycles after the start, and the scans must
// issue raw requests only in between.
module tce_ingest_detect_formal
  import tce_pkg::*;
#(
    parameter int SAMPLE_SUM_W   = 35,
    parameter int SAMPLE_COUNT_W = 12
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic                                         i_process_start,
    input logic                                         i_start,
    input logic      [         1:0]                     i_n_log,
    input logic      [         1:0]                     i_nrx_m1,
    input logic      [         1:0]                     i_nsym_m1,
    input logic      [         7:0]                     i_gamma,
    input logic      [ NRX_MAX-1:0][  SAMPLE_SUM_W-1:0] i_sample_sum,
    input logic      [ NRX_MAX-1:0][SAMPLE_COUNT_W-1:0] i_sample_count,
    input logic      [ NRX_MAX-1:0][       COUNT_W-1:0] i_known_count,
    input raw_word_t [NSYM_MAX-1:0]                     i_raw_rdata,
    input logic                                         i_ls_req,
    input logic      [  WORD_W-1:0]                     i_ls_group
);

  localparam int SCAN_TAIL = 14;
  localparam int ELAPSED_W = 10;

  logic done;
  logic raw_re;
  logic pending_r;
  logic [ELAPSED_W-1:0] elapsed_r;
  logic [1:0] n_log_r;
  logic [1:0] nrx_m1_r;
  logic [1:0] nsym_m1_r;
  logic [1:0] n_log;
  logic [1:0] nrx_m1;
  logic [1:0] nsym_m1;
  logic [ELAPSED_W-1:0] bound;

  // Packet format, held from the start
  assign n_log   = i_start ? i_n_log : n_log_r;
  assign nrx_m1  = i_start ? i_nrx_m1 : nrx_m1_r;
  assign nsym_m1 = i_start ? i_nsym_m1 : nsym_m1_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      n_log_r   <= i_n_log;
      nrx_m1_r  <= i_nrx_m1;
      nsym_m1_r <= i_nsym_m1;
    end
  end

  // Read ahead of the harness with its default widths
  tce_ingest_detect u_detect (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_process_start(i_process_start),
      .i_start        (i_start),
      .o_done         (done),
      .i_n_log        (n_log),
      .i_nrx_m1       (nrx_m1),
      .i_nsym_m1      (nsym_m1),
      .i_gamma        (i_gamma),
      .i_sample_sum   (i_sample_sum),
      .i_sample_count (i_sample_count),
      .i_known_count  (i_known_count),
      .o_raw_re       (raw_re),
      .o_raw_raddr    (),
      .i_raw_rdata    (i_raw_rdata),
      .i_ls_req       (i_ls_req),
      .i_ls_group     (i_ls_group),
      .o_ls_flagged   (),
      .o_result       ()
  );

  // Our view of the scans: from the start to the done pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      elapsed_r <= '0;
    end else if (i_start) begin
      pending_r <= 1'b1;
      elapsed_r <= ELAPSED_W'(1);
    end else if (done) begin
      pending_r <= 1'b0;
      elapsed_r <= '0;
    end else if (pending_r) begin
      elapsed_r <= elapsed_r + ELAPSED_W'(1);
    end
  end

  assign bound = ELAPSED_W'((32'(nrx_m1) + 1) * (2 * words_of(n_log) + 2) + SCAN_TAIL);

  // Lemmas: where the request sequencer and every stage of the pipeline stand
  // against the cycles since the start
  localparam int STAGES = 11;
  localparam int SHARE_DELAY = STAGES + 1;

  logic [ELAPSED_W-1:0] requests;
  logic [ELAPSED_W-1:0] words;
  logic [ELAPSED_W-1:0] antennas;
  logic [STAGES:1] stage_valid;
  logic [STAGES:1] stage_last;
  logic [STAGES:1] stage_group_last;
  logic [STAGES:1] stage_test;
  logic lemmas_ok;

  assign words = ELAPSED_W'(words_of(n_log));
  assign antennas = ELAPSED_W'(nrx_m1) + ELAPSED_W'(1);
  assign requests = bound - ELAPSED_W'(SCAN_TAIL);

  assign stage_valid = {
    u_detect.u_near.product_tag_r.valid,
    u_detect.u_near.near_tag_r.valid,
    u_detect.u_near.quad_tag_r.valid,
    u_detect.u_near.window_tag_r.valid,
    u_detect.kept_tag_r.valid,
    u_detect.censor_tag_r.valid,
    u_detect.tone_tag_r.valid,
    u_detect.pair_tag_r.valid,
    u_detect.square_tag_r.valid,
    u_detect.read_tag_r[2].valid,
    u_detect.read_tag_r[1].valid
  };

  assign stage_last = {
    u_detect.u_near.product_tag_r.scan_last,
    u_detect.u_near.near_tag_r.scan_last,
    u_detect.u_near.quad_tag_r.scan_last,
    u_detect.u_near.window_tag_r.scan_last,
    u_detect.kept_tag_r.scan_last,
    u_detect.censor_tag_r.scan_last,
    u_detect.tone_tag_r.scan_last,
    u_detect.pair_tag_r.scan_last,
    u_detect.square_tag_r.scan_last,
    u_detect.read_tag_r[2].scan_last,
    u_detect.read_tag_r[1].scan_last
  };

  assign stage_test = {
    u_detect.u_near.product_tag_r.second && u_detect.u_near.product_tag_r.test,
    u_detect.u_near.near_tag_r.second && u_detect.u_near.near_tag_r.test,
    u_detect.u_near.quad_tag_r.second && u_detect.u_near.quad_tag_r.test,
    u_detect.u_near.window_tag_r.second && u_detect.u_near.window_tag_r.test,
    u_detect.kept_tag_r.second && u_detect.kept_tag_r.test,
    u_detect.censor_tag_r.second && u_detect.censor_tag_r.test,
    u_detect.tone_tag_r.second && u_detect.tone_tag_r.test,
    u_detect.pair_tag_r.second && u_detect.pair_tag_r.test,
    u_detect.square_tag_r.second && u_detect.square_tag_r.test,
    u_detect.read_tag_r[2].second && u_detect.read_tag_r[2].test,
    u_detect.read_tag_r[1].second && u_detect.read_tag_r[1].test
  };

  assign stage_group_last = {
    u_detect.u_near.product_tag_r.group_last,
    u_detect.u_near.near_tag_r.group_last,
    u_detect.u_near.quad_tag_r.group_last,
    u_detect.u_near.window_tag_r.group_last,
    u_detect.kept_tag_r.group_last,
    u_detect.censor_tag_r.group_last,
    u_detect.tone_tag_r.group_last,
    u_detect.pair_tag_r.group_last,
    u_detect.square_tag_r.group_last,
    u_detect.read_tag_r[2].group_last,
    u_detect.read_tag_r[1].group_last
  };

  always_comb begin
    lemmas_ok = 1'b1;
    if (!pending_r) begin
      if (u_detect.state_r != 2'd0 || stage_valid != '0 || u_detect.share_last_r) lemmas_ok = 1'b0;
      if (u_detect.count_last_r || u_detect.done_r) lemmas_ok = 1'b0;
    end else begin
      case (u_detect.state_r)
        2'd0: if (elapsed_r <= requests) lemmas_ok = 1'b0;
        2'd1: begin
          if (elapsed_r != ELAPSED_W'(1) + ELAPSED_W'(u_detect.ant_r) * words
              + ELAPSED_W'(u_detect.group_r))
            lemmas_ok = 1'b0;
          if (ELAPSED_W'(u_detect.group_r) >= words || u_detect.ant_r > nrx_m1) lemmas_ok = 1'b0;
          if (u_detect.step_r != '0) lemmas_ok = 1'b0;
        end
        2'd2: begin
          if (elapsed_r != ELAPSED_W'(1) + antennas * words
              + ELAPSED_W'(u_detect.step_r) * antennas + ELAPSED_W'(u_detect.ant_r)) begin
            lemmas_ok = 1'b0;
          end
          if (ELAPSED_W'(u_detect.step_r) > words + ELAPSED_W'(1) || u_detect.ant_r > nrx_m1) begin
            lemmas_ok = 1'b0;
          end
        end
        default: lemmas_ok = 1'b0;
      endcase
      for (int d = 1; d <= STAGES; d++) begin
        if (stage_valid[d] && elapsed_r > requests + ELAPSED_W'(d)) lemmas_ok = 1'b0;
        if ((stage_valid[d] && stage_last[d]) != (elapsed_r == requests + ELAPSED_W'(d))) begin
          lemmas_ok = 1'b0;
        end
      end
      if (u_detect.share_last_r != (elapsed_r == requests + ELAPSED_W'(SHARE_DELAY))) begin
        lemmas_ok = 1'b0;
      end
      if ((u_detect.count_valid_r && u_detect.count_last_r)
          != (elapsed_r == requests + ELAPSED_W'(SHARE_DELAY + 1))) begin
        lemmas_ok = 1'b0;
      end
      if (u_detect.count_last_r && !u_detect.count_valid_r) lemmas_ok = 1'b0;
      if (u_detect.share_last_r && !u_detect.share_valid_r) lemmas_ok = 1'b0;
      if ((stage_valid & stage_last & ~stage_group_last) != '0) lemmas_ok = 1'b0;
      if ((stage_valid & stage_last & ~stage_test) != '0) lemmas_ok = 1'b0;
      if (u_detect.done_r != (elapsed_r == bound)) lemmas_ok = 1'b0;
    end
  end

  // Reset in the first cycle
  logic started;

  tce_formal_start u_start (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_started(started)
  );

  always_comb begin
    if (pending_r) assume (!i_start);
    if (started && i_rst_n) begin
      assert (!done || (pending_r && elapsed_r == bound));
      assert (!pending_r || elapsed_r <= bound);
      assert (!raw_re || pending_r);
      assert (lemmas_ok);
    end
  end

endmodule
