// Functional cover points of the top level, built only by make coverage
module tce_tb_cover
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_s_axis_tvalid,
    input logic                         i_s_axis_start,
    input logic                         i_s_axis_tlast,
    input logic                         o_s_axis_tready,
    input logic                         o_m_axis_tvalid,
    input logic        [ M_TDATA_W-1:0] o_m_axis_tdata,
    input logic        [           3:0] o_m_axis_tuser,
    input logic                         o_m_axis_tlast,
    input logic                         i_m_axis_tready,
    input logic                         i_apb_psel,
    input logic                         i_apb_penable,
    input logic                         i_apb_pwrite,
    input logic        [APB_ADDR_W-1:0] i_apb_paddr,
    input logic                         i_apb_apply,
    input logic                         i_apb_clear,
    input logic                         i_apb_clear_stray,
    input logic                         o_apb_pready,
    input logic                         o_apb_pslverr,
    input logic                         o_irq,
    input bank_state_e [ NUM_BANKS-1:0] i_bank_state,
    input logic                         i_cause_valid,
    input cause_e                       i_cause,
    input logic                         i_stray
);

  // Handshakes
  logic in_beat;
  logic in_start;
  logic in_last;
  logic out_beat;
  logic out_last;
  logic header0;
  logic record_beat;
  logic apb_done;
  logic apb_write;

  assign in_beat = i_s_axis_tvalid && o_s_axis_tready;
  assign in_start = in_beat && i_s_axis_start;
  assign in_last = in_beat && i_s_axis_tlast;
  assign out_beat = o_m_axis_tvalid && i_m_axis_tready;
  assign out_last = out_beat && o_m_axis_tlast;
  assign header0 = out_beat && o_m_axis_tuser[0] && o_m_axis_tuser[3:1] == 3'd0;
  assign record_beat = out_beat && o_m_axis_tuser[0] && o_m_axis_tuser[3:1] >= 3'd2;
  assign apb_done = i_apb_psel && i_apb_penable && o_apb_pready;
  assign apb_write = apb_done && i_apb_pwrite;

  // Bank summary
  logic any_ingest;
  logic any_drain;
  logic any_busy;
  logic all_held;
  logic none_free;
  logic any_queued;

  always_comb begin
    any_ingest = 1'b0;
    any_drain  = 1'b0;
    any_busy   = 1'b0;
    all_held   = 1'b1;
    none_free  = 1'b1;
    any_queued = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      any_ingest |= i_bank_state[bank] == BANK_INGEST;
      any_drain |= i_bank_state[bank] == BANK_DRAIN;
      any_busy |= i_bank_state[bank] != BANK_FREE;
      all_held &= i_bank_state[bank] == BANK_READY || i_bank_state[bank] == BANK_DRAIN;
      none_free &= i_bank_state[bank] != BANK_FREE;
      any_queued |= i_bank_state[bank] == BANK_QUEUED;
    end
  end

  // Header beat 0 fields
  logic [ 1:0] n_log;
  logic        cp_eighth;
  logic [ 1:0] nrx_m1;
  logic [ 1:0] nss_m1;
  logic [ 1:0] nsym_m1;
  logic [ 1:0] niter_m1;
  logic [ 7:0] precursor;
  logic [ 7:0] lmin;
  logic [15:0] saturated;
  logic [15:0] erased;
  logic [ 9:0] used_tones;

  assign n_log = o_m_axis_tdata[17:16];
  assign cp_eighth = o_m_axis_tdata[18];
  assign nrx_m1 = o_m_axis_tdata[20:19];
  assign nss_m1 = o_m_axis_tdata[22:21];
  assign nsym_m1 = o_m_axis_tdata[24:23];
  assign niter_m1 = o_m_axis_tdata[26:25];
  assign precursor = o_m_axis_tdata[39:32];
  assign lmin = o_m_axis_tdata[47:40];
  assign saturated = o_m_axis_tdata[63:48];
  assign erased = o_m_axis_tdata[79:64];
  assign used_tones = o_m_axis_tdata[89:80];

  // Link record flags of one header beat
  logic noise_only;
  logic long_channel;
  logic excess;
  logic no_tones;
  logic excised;

  always_comb begin
    noise_only = 1'b0;
    long_channel = 1'b0;
    excess = 1'b0;
    no_tones = 1'b0;
    excised = 1'b0;
    for (int link = 0; link < 4; link++) begin
      noise_only |= o_m_axis_tdata[32*link+8];
      long_channel |= o_m_axis_tdata[32*link+9];
      excess |= o_m_axis_tdata[32*link+10];
      no_tones |= o_m_axis_tdata[32*link+11];
      excised |= o_m_axis_tdata[32*link+12+:10] != 10'd0;
    end
  end

  // Causes
  c_cause_streams :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause_valid && i_cause == CAUSE_STREAMS);
  c_cause_tone_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause_valid && i_cause == CAUSE_TONE_GAP);
  c_cause_tone_dup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause_valid && i_cause == CAUSE_TONE_DUP);
  c_cause_early_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cause_valid && i_cause == CAUSE_EARLY_LAST);
  c_cause_missing_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cause_valid && i_cause == CAUSE_MISSING_LAST);
  c_cause_truncated_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cause_valid && i_cause == CAUSE_TRUNCATED && $past(
      in_start
  ));
  c_cause_truncated_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cause_valid && i_cause == CAUSE_TRUNCATED && !$past(
      in_beat
  ));
  c_cause_no_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause_valid && i_cause == CAUSE_NO_BANK);
  c_stray :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stray);

  // Packet flow
  c_abort_while_draining :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cause_valid && i_cause != CAUSE_NO_BANK && any_drain);
  c_start_after_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cause_valid && i_cause != CAUSE_NO_BANK ##1 in_start);
  c_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) in_last ##1 in_start);
  c_start_at_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) in_start && out_last);
  c_banks_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) all_held);
  c_start_at_release_no_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) in_start && out_last && none_free);
  c_truncate_no_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) in_start && any_ingest && none_free);
  c_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) any_queued);
  c_out_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_m_axis_tvalid && !i_m_axis_tready);
  c_input_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) any_ingest && !in_beat);

  // Sizes and shapes of output packets
  c_n64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && n_log == 2'd0);
  c_n128 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && n_log == 2'd1);
  c_n256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && n_log == 2'd2);
  c_n512 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && n_log == 2'd3);
  c_cp_eighth :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && cp_eighth);
  c_cp_quarter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && !cp_eighth);
  c_nrx1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && nrx_m1 == 2'd0);
  c_nrx2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && nrx_m1 == 2'd1);
  c_nrx3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && nrx_m1 == 2'd2);
  c_nrx4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && nrx_m1 == 2'd3);
  c_nss1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && nss_m1 == 2'd0);
  c_nss2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && nss_m1 == 2'd1);
  c_nss3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && nss_m1 == 2'd2);
  c_nss4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && nss_m1 == 2'd3);
  c_nsym1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && nsym_m1 == 2'd0);
  c_nsym2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && nsym_m1 == 2'd1);
  c_nsym3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && nsym_m1 == 2'd2);
  c_nsym4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && nsym_m1 == 2'd3);
  c_niter1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && niter_m1 == 2'd0);
  c_niter2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && niter_m1 == 2'd1);
  c_niter3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && niter_m1 == 2'd2);
  c_niter4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && niter_m1 == 2'd3);
  c_precursor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && precursor != 8'd0);
  c_lmin_above_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && lmin > 8'd1);
  c_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && saturated != 16'd0);
  c_erased :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && erased != 16'd0);
  c_no_used_tone :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header0 && used_tones == 10'd0);

  // Link flags
  c_noise_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_beat && noise_only);
  c_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_beat && long_channel);
  c_excess :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_beat && excess);
  c_no_tones :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_beat && no_tones);
  c_excised :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_beat && excised);

  // Registers and interrupt
  c_apb_read_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) apb_done && !i_apb_pwrite && o_apb_pslverr);
  c_apb_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) apb_write && o_apb_pslverr);
  c_write_during_packet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) apb_write && any_ingest);
  c_apply_during_packet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_write && any_ingest && i_apb_paddr == 12'h008 && i_apb_apply);
  c_irq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_irq);
  c_apply_at_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_write && i_apb_paddr == 12'h008 && i_apb_apply && in_start);
  c_clear_at_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_write && i_apb_paddr == 12'h008 && i_apb_clear && i_stray);
  c_status_clear_at_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_write && i_apb_paddr == 12'h030 && i_apb_clear_stray && i_stray);
  c_status_read_ingest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_done && !i_apb_pwrite && i_apb_paddr == 12'h00C && any_ingest);
  c_seq_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      header0 && o_m_axis_tdata[15:0] == 16'hFFFF);

  // Reset in traffic and the first cycles after it
  c_reset_busy :
  cover property (@(posedge i_clk) !i_rst_n && any_busy);
  c_reset_draining :
  cover property (@(posedge i_clk) !i_rst_n && any_drain);
  c_beat_after_reset :
  cover property (@(posedge i_clk) $rose(i_rst_n) ##1 in_beat);
  c_apb_after_reset :
  cover property (@(posedge i_clk) $rose(i_rst_n) ##1 apb_done);

endmodule

bind tce_top tce_tb_cover #(
    .NUM_BANKS(NUM_BANKS)
) u_tb_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_s_axis_tvalid  (i_s_axis_tvalid),
    .i_s_axis_start   (i_s_axis_tuser[0]),
    .i_s_axis_tlast   (i_s_axis_tlast),
    .o_s_axis_tready  (o_s_axis_tready),
    .o_m_axis_tvalid  (o_m_axis_tvalid),
    .o_m_axis_tdata   (o_m_axis_tdata),
    .o_m_axis_tuser   (o_m_axis_tuser[3:0]),
    .o_m_axis_tlast   (o_m_axis_tlast),
    .i_m_axis_tready  (i_m_axis_tready),
    .i_apb_psel       (i_apb_psel),
    .i_apb_penable    (i_apb_penable),
    .i_apb_pwrite     (i_apb_pwrite),
    .i_apb_paddr      (i_apb_paddr),
    .i_apb_apply      (i_apb_pwdata[0]),
    .i_apb_clear      (i_apb_pwdata[1]),
    .i_apb_clear_stray(i_apb_pwdata[4]),
    .o_apb_pready     (o_apb_pready),
    .o_apb_pslverr    (o_apb_pslverr),
    .o_irq            (o_irq),
    .i_bank_state     (bank_state),
    .i_cause_valid    (cause_valid),
    .i_cause          (cause),
    .i_stray          (stray)
);
