// Port assertions bound into tce_top
/* verilator lint_off PROCASSINIT */
// Testbench state takes its declared start value before any process runs.
module tce_tb_sva
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_s_axis_tvalid,
    input logic [ S_TDATA_W-1:0] i_s_axis_tdata,
    input logic [ S_TUSER_W-1:0] i_s_axis_tuser,
    input logic                  i_s_axis_tlast,
    input logic                  o_s_axis_tready,
    input logic                  o_m_axis_tvalid,
    input logic [ M_TDATA_W-1:0] o_m_axis_tdata,
    input logic [ M_TUSER_W-1:0] o_m_axis_tuser,
    input logic                  o_m_axis_tlast,
    input logic                  i_m_axis_tready,
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic [APB_DATA_W-1:0] i_apb_pwdata,
    input logic [APB_DATA_W-1:0] o_apb_prdata,
    input logic                  o_apb_pready,
    input logic                  o_apb_pslverr,
    input logic                  o_irq,

    // Bank traffic inside the block
    input logic                        i_claim,
    input bank_t                       i_claim_bank,
    input logic                        i_abort,
    input bank_t                       i_abort_bank,
    input logic                        i_queue,
    input bank_t                       i_queue_bank,
    input logic                        i_drain_start,
    input logic                        i_release,
    input bank_t                       i_ready_bank,
    input bank_state_e [NUM_BANKS-1:0] i_bank_state,
    input cfg_t        [NUM_BANKS-1:0] i_bank_cfg,
    input tone_map_t   [NUM_BANKS-1:0] i_bank_tone_map
);

  int unsigned failures = 0;

  // Start checking once a first edge has given $past a value
  int unsigned edges = 0;
  logic armed;

  always @(posedge i_clk) if (edges < 2) edges <= edges + 1;
  assign armed = edges >= 2;

  function automatic void fail(input string name);
    failures++;
    if (failures <= 20) $display("FAIL assertion %s at %0t", name, $time);
  endfunction

  // Output stream
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!armed)
      o_m_axis_tvalid && !i_m_axis_tready && i_rst_n |=>
      o_m_axis_tvalid && $stable(
      o_m_axis_tdata
  ) && $stable(
      o_m_axis_tuser
  ) && $stable(
      o_m_axis_tlast
  ))
  else fail("a_out_hold");

  a_out_reset :
  assert property (@(posedge i_clk) disable iff (!armed) !i_rst_n |=> !o_m_axis_tvalid)
  else fail("a_out_reset");

  a_out_last_reset :
  assert property (@(posedge i_clk) disable iff (!armed) !i_rst_n |=> !o_m_axis_tlast)
  else fail("a_out_last_reset");

  // Input stream
  a_in_ready_reset :
  assert property (@(posedge i_clk) disable iff (!armed) !i_rst_n |=> !o_s_axis_tready)
  else fail("a_in_ready_reset");

  a_in_ready_run :
  assert property (@(posedge i_clk) disable iff (!armed) i_rst_n |=> o_s_axis_tready || !i_rst_n)
  else fail("a_in_ready_run");

  // Set by the bench while the tone source keeps a beat on the bus through a
  // reset. TVALID in reset is then allowed, and the beat must hold.
  bit hold_through_reset = 1'b0;

  a_in_quiet_reset :
  assert property (@(posedge i_clk) disable iff (!armed || hold_through_reset)
      !i_rst_n |-> !i_s_axis_tvalid)
  else fail("a_in_quiet_reset");

  a_in_hold_reset :
  assert property (@(posedge i_clk) disable iff (!armed || !hold_through_reset)
      i_s_axis_tvalid && !o_s_axis_tready |=>
      i_s_axis_tvalid && $stable(
      i_s_axis_tdata
  ) && $stable(
      i_s_axis_tuser
  ) && $stable(
      i_s_axis_tlast
  ))
  else fail("a_in_hold_reset");

  a_in_release :
  assert property (@(posedge i_clk) disable iff (!armed) i_rst_n && !$past(
      i_rst_n
  ) && i_s_axis_tvalid |-> !o_s_axis_tready ##1 (o_s_axis_tready || !i_rst_n))
  else fail("a_in_release");

  a_in_hold :
  assert property (@(posedge i_clk) disable iff (!armed)
      i_s_axis_tvalid && !o_s_axis_tready && i_rst_n |=>
      i_s_axis_tvalid && $stable(
      i_s_axis_tdata
  ) && $stable(
      i_s_axis_tuser
  ) && $stable(
      i_s_axis_tlast
  ))
  else fail("a_in_hold");

  // APB
  a_apb_ready_reset :
  assert property (@(posedge i_clk) disable iff (!armed) !i_rst_n |=> !o_apb_pready)
  else fail("a_apb_ready_reset");

  a_apb_ready_run :
  assert property (@(posedge i_clk) disable iff (!armed) i_rst_n |=> o_apb_pready || !i_rst_n)
  else fail("a_apb_ready_run");

  a_apb_error :
  assert property (@(posedge i_clk) disable iff (!armed)
      o_apb_pslverr |-> i_apb_psel && i_apb_penable && o_apb_pready)
  else fail("a_apb_error");

  a_apb_rdata_zero :
  assert property (@(posedge i_clk) disable iff (!armed)
      !(i_apb_psel && !i_apb_pwrite) |-> o_apb_prdata == '0)
  else fail("a_apb_rdata_zero");

  a_apb_enable :
  assert property (@(posedge i_clk) disable iff (!armed) i_apb_penable |-> i_apb_psel)
  else fail("a_apb_enable");

  a_apb_setup :
  assert property (@(posedge i_clk) disable iff (!armed)
      i_apb_psel && !i_apb_penable |=>
      i_apb_psel && i_apb_penable && $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && $stable(
      i_apb_pwdata
  ))
  else fail("a_apb_setup");

  // Interrupt
  a_irq_reset :
  assert property (@(posedge i_clk) disable iff (!armed) !i_rst_n |=> !o_irq)
  else fail("a_irq_reset");

  // Ingest progress
  // Our own view of each input packet, from the checks of the specification.
  // A packet ends at its last beat, at the beat that fails a check or when
  // IDLE_LIMIT idle cycles have passed, and its bank must then be queued or
  // aborted within CLOSE_MAX cycles.
  localparam int CLOSE_MAX = 7;

  logic                        in_valid_r = 1'b0;
  logic                        in_sop_r;
  logic                        in_last_r;
  logic        [   TONE_W-1:0] in_tone_r;
  logic                        live_r = 1'b0;
  logic                        live_nxt;
  bank_t                       live_bank_r;
  logic        [          1:0] symbol_r;
  logic        [   TONE_W-1:0] tone_r;
  logic        [         15:0] idle_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the packet format fields of these copies are read.
  cfg_t                        live_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   TONE_W-1:0] live_tone_last;
  logic                        live_final;
  logic                        live_ends;
  logic                        packet_complete;
  logic        [NUM_BANKS-1:0] ends_now;
  logic        [NUM_BANKS-1:0] closes_now;
  logic        [NUM_BANKS-1:0] complete_r = '0;
  logic        [NUM_BANKS-1:0] open_r = '0;
  logic        [NUM_BANKS-1:0] gap_seen_r;
  int unsigned                 open_age_r        [NUM_BANKS];

  always_ff @(posedge i_clk) begin
    in_valid_r <= i_rst_n && i_s_axis_tvalid && o_s_axis_tready;
    in_sop_r   <= i_s_axis_tuser[0];
    in_tone_r  <= i_s_axis_tuser[TONE_W:1];
    in_last_r  <= i_s_axis_tlast;
  end

  assign live_cfg = i_bank_cfg[live_bank_r];
  assign live_tone_last = TONE_W'((32'd64 << live_cfg.n_log) - 32'd2);
  assign live_final = symbol_r == live_cfg.nsym_m1 && tone_r == live_tone_last;

  always_comb begin
    live_ends = 1'b0;
    packet_complete = 1'b0;
    if (live_r && in_valid_r) begin
      live_ends = in_sop_r || in_tone_r != tone_r || in_last_r || live_final;
      packet_complete = !in_sop_r && in_tone_r == tone_r && in_last_r && live_final;
    end else if (live_r) begin
      live_ends = live_cfg.idle_limit != '0 && idle_r + 16'd1 == live_cfg.idle_limit;
    end
    live_nxt = live_r && !live_ends;
    if (in_valid_r && in_sop_r) begin
      live_nxt = i_claim && in_tone_r == '0 && !in_last_r;
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      ends_now[b] = (live_ends && live_bank_r == bank_t'(b))
          || (i_claim && i_claim_bank == bank_t'(b) && !live_nxt);
      closes_now[b] = (i_abort && i_abort_bank == bank_t'(b))
          || (i_queue && i_queue_bank == bank_t'(b));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      idle_r <= '0;
    end else begin
      live_r <= live_nxt;
      if (in_valid_r && in_sop_r) begin
        live_bank_r <= i_claim_bank;
        symbol_r <= '0;
        tone_r <= TONE_W'(2);
        idle_r <= '0;
      end else if (in_valid_r) begin
        idle_r <= '0;
        if (tone_r == live_tone_last) begin
          symbol_r <= symbol_r + 2'd1;
          tone_r   <= '0;
        end else begin
          tone_r <= tone_r + TONE_W'(2);
        end
      end else if (live_r) begin
        idle_r <= idle_r + 16'd1;
      end
    end
  end

  // Per bank: open from the claim to the queue or abort, the age of the open
  // packet and whether its source has paused
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n) begin
        open_r[b] <= 1'b0;
        complete_r[b] <= 1'b0;
      end else if (i_claim && i_claim_bank == bank_t'(b)) begin
        open_r[b] <= 1'b1;
        complete_r[b] <= 1'b0;
        open_age_r[b] <= 0;
        gap_seen_r[b] <= 1'b0;
      end else begin
        if (closes_now[b]) open_r[b] <= 1'b0;
        if (packet_complete && live_bank_r == bank_t'(b)) complete_r[b] <= 1'b1;
        open_age_r[b] <= open_age_r[b] + 1;
        if (live_r && live_bank_r == bank_t'(b) && !in_valid_r) gap_seen_r[b] <= 1'b1;
      end
    end
  end

  // A packet leaves INGEST within this many cycles of its claim when its
  // source never pauses, or pauses less than IDLE_LIMIT cycles at a time.
  // Without IDLE_LIMIT a pausing source can hold it open.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned ingest_bound(input cfg_t cfg);
    int unsigned beats;
    int unsigned spacing;
    beats   = (32'(cfg.nsym_m1) + 1) * (32'd32 << cfg.n_log);
    spacing = cfg.idle_limit != '0 ? 32'(cfg.idle_limit) : 1;
    return (beats - 1) * spacing + CLOSE_MAX;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ingest
    a_ingest_close :
    assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
        ends_now[b] |-> ##[0:CLOSE_MAX] (!i_rst_n || closes_now[b]))
    else fail("a_ingest_close");

    a_ingest_queue :
    assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
        packet_complete && live_bank_r == bank_t'(b) |->
        ##CLOSE_MAX (!i_rst_n || (i_queue && i_queue_bank == bank_t'(b))))
    else fail("a_ingest_queue");

    a_ingest_queue_complete :
    assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
        i_queue && i_queue_bank == bank_t'(b) |-> complete_r[b])
    else fail("a_ingest_queue_complete");

    a_ingest_abort_incomplete :
    assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
        i_abort && i_abort_bank == bank_t'(b) && !(i_claim && i_claim_bank == bank_t'(b))
        |-> !complete_r[b])
    else fail("a_ingest_abort_incomplete");

    a_ingest_open :
    assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
        open_r[b] == (i_bank_state[b] == BANK_INGEST))
    else fail("a_ingest_open");

    a_ingest_bound :
    assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
        open_r[b] && (i_bank_cfg[b].idle_limit != '0 || !gap_seen_r[b])
        |-> open_age_r[b] <= ingest_bound(
        i_bank_cfg[b]
    ))
    else fail("a_ingest_bound");
  end

  // Banks are queued in claim order: the bank of the last claim is never
  // queued while the other bank is INGEST
  if (NUM_BANKS == 2) begin : g_queue_order
    bank_t newest_r;

    always_ff @(posedge i_clk) begin
      if (i_claim) newest_r <= i_claim_bank;
    end

    a_ingest_queue_order :
    assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
        i_queue && i_queue_bank == newest_r |-> i_bank_state[!i_queue_bank] != BANK_INGEST)
    else fail("a_ingest_queue_order");
  end

  // Output order and progress
  // The draining packet's handshakes are predicted from its bank's tone map.
  // With TREADY high at least once in every FAIR_WINDOW cycles, a beat
  // leaves at least that often, and the TLAST handshake of a packet of P
  // beats comes at most FIRST_MAX - 1 + FAIR_WINDOW * P cycles after the
  // drain start (drain_age_r counts from zero in the cycle after it).
  localparam int FIRST_MAX = 8;
  localparam int FAIR_WINDOW = 4;

  logic                     pop;
  logic                     draining_r = 1'b0;
  logic                     flowing_r = 1'b0;
  tone_map_t                map_r;
  logic        [       1:0] beats_m1_r;
  int unsigned              packet_beats_r;
  logic        [       2:0] header_r;
  logic                     any_tone_r;
  logic        [TONE_W-1:0] out_tone_r;
  logic        [       1:0] out_beat_r;
  int unsigned              drain_age_r;
  int unsigned              ready_wait_r = 0;
  int unsigned              pop_wait_r;
  logic                     fair_r;
  logic                     next_found;
  logic        [TONE_W-1:0] next_tone;
  logic                     same_tone;
  logic        [TONE_W-1:0] expect_tone;
  logic        [       1:0] expect_beat;
  logic                     later_found;
  logic                     expect_last;

  assign pop = o_m_axis_tvalid && i_m_axis_tready;

  always_ff @(posedge i_clk) begin
    int unsigned links;
    int unsigned used;
    /* verilator lint_off UNUSEDSIGNAL */
    cfg_t cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    if (!i_rst_n) begin
      draining_r <= 1'b0;
      flowing_r  <= 1'b0;
    end else begin
      if (i_drain_start) begin
        cfg   = i_bank_cfg[i_ready_bank];
        links = (32'(cfg.nrx_m1) + 1) * (32'(cfg.nss_m1) + 1);
        used  = 0;
        for (int t = 0; t < NMAX; t++) begin
          map_r[t] <= t < (64 << cfg.n_log) && i_bank_tone_map[i_ready_bank][t];
          if (t < (64 << cfg.n_log) && i_bank_tone_map[i_ready_bank][t]) used++;
        end
        beats_m1_r <= 2'(((links + 3) >> 2) - 1);
        packet_beats_r <= HEADER_BEATS + used * ((links + 3) >> 2);
        draining_r <= 1'b1;
        header_r <= '0;
        any_tone_r <= 1'b0;
        drain_age_r <= 0;
        fair_r <= 1'b1;
      end else begin
        drain_age_r <= drain_age_r + 1;
        if (!i_m_axis_tready && ready_wait_r >= FAIR_WINDOW - 1) fair_r <= 1'b0;
      end
      if (o_m_axis_tvalid) flowing_r <= 1'b1;
      if (pop) begin
        if (header_r != 3'(HEADER_BEATS)) begin
          header_r <= header_r + 3'd1;
        end else begin
          any_tone_r <= 1'b1;
          out_tone_r <= o_m_axis_tuser[12:4];
          out_beat_r <= o_m_axis_tuser[2:1];
        end
        if (o_m_axis_tlast) begin
          draining_r <= 1'b0;
          flowing_r  <= 1'b0;
        end
      end
    end
    ready_wait_r <= i_m_axis_tready ? 0 : ready_wait_r + 1;
    pop_wait_r   <= (pop || !flowing_r) ? 0 : pop_wait_r + 1;
  end

  always_comb begin
    next_found  = 1'b0;
    next_tone   = '0;
    later_found = 1'b0;
    same_tone   = any_tone_r && out_beat_r != beats_m1_r;
    for (int t = NMAX - 1; t >= 0; t--) begin
      if (map_r[t] && (!any_tone_r || t > int'(out_tone_r))) begin
        next_found = 1'b1;
        next_tone  = TONE_W'(t);
      end
    end
    expect_tone = same_tone ? out_tone_r : next_tone;
    expect_beat = same_tone ? out_beat_r + 2'd1 : 2'd0;
    for (int t = 0; t < NMAX; t++) begin
      if (map_r[t] && t > int'(expect_tone)) later_found = 1'b1;
    end
    expect_last = expect_beat == beats_m1_r && !later_found;
  end

  a_out_header :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      pop && header_r != 3'(HEADER_BEATS) |->
      o_m_axis_tuser == {12'd0, header_r, 1'b1}
      && o_m_axis_tlast == (header_r == 3'(HEADER_BEATS - 1) && map_r == '0))
  else fail("a_out_header");

  a_out_tone_order :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      pop && header_r == 3'(HEADER_BEATS) |->
      (same_tone || next_found) && o_m_axis_tuser == {3'd0, expect_tone, 1'b0, expect_beat, 1'b0}
      && o_m_axis_tlast == expect_last)
  else fail("a_out_tone_order");

  a_out_in_packet :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n) o_m_axis_tvalid |-> draining_r)
  else fail("a_out_in_packet");

  a_out_no_pause :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      o_m_axis_tvalid && !(i_m_axis_tready && o_m_axis_tlast) |=> !i_rst_n || o_m_axis_tvalid)
  else fail("a_out_no_pause");

  a_out_release :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_release == (pop && o_m_axis_tlast))
  else fail("a_out_release");

  a_out_first_beat :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_drain_start |-> ##[1:FIRST_MAX] (!i_rst_n || o_m_axis_tvalid))
  else fail("a_out_first_beat");

  a_out_fair_beat :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      fair_r && flowing_r |-> pop_wait_r < FAIR_WINDOW)
  else fail("a_out_fair_beat");

  a_out_fair_drain :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      fair_r && draining_r |-> drain_age_r + 1 <= FIRST_MAX - 1 + FAIR_WINDOW * packet_beats_r)
  else fail("a_out_fair_drain");

endmodule
