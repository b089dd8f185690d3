// Register file of the block: APB4 slave, shadow and active sets, the
// per-bank copies taken at a claim, counters and interrupts. An access is
// decoded in its setup phase and the read data, the error and the merged write
// value are registered, so the access phase only drives flops onto the bus
// and the write lands at the edge that completes it.
module tce_csr
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    // verilator lint_off UNUSEDSIGNAL
    // Address bits 1:0 and the protection attributes are ignored by definition.
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,
    output logic                  o_irq,

    // Active set, and the copy committed into a bank at a claim
    output cfg_t                      o_active_cfg,
    input  logic                      i_commit,
    input  bank_t                     i_commit_bank,
    output cfg_t      [NUM_BANKS-1:0] o_bank_cfg,
    output tone_map_t [NUM_BANKS-1:0] o_bank_tone_map,
    output training_t [NUM_BANKS-1:0] o_bank_training,

    // Status
    input bank_state_e [NUM_BANKS-1:0] i_bank_state,
    input logic        [         15:0] i_next_seq,

    // Ingest events
    input logic   i_cause_valid,
    input cause_e i_cause,
    input logic   i_stray,

    // Output packet figures, at the TLAST handshake
    input logic        i_pkt_done,
    input logic [15:0] i_pkt_sat,
    input logic [15:0] i_pkt_erased,
    input logic [15:0] i_pkt_excised,
    input logic [ 4:0] i_pkt_low_conf,
    input logic [15:0] i_pkt_out_sat
);

  // Word addresses
  localparam int WADDR_W = APB_ADDR_W - 2;
  typedef logic [WADDR_W-1:0] waddr_t;

  localparam waddr_t ADDR_ID = waddr_t'('h000 >> 2);
  localparam waddr_t ADDR_VERSION = waddr_t'('h004 >> 2);
  localparam waddr_t ADDR_CTRL = waddr_t'('h008 >> 2);
  localparam waddr_t ADDR_STATUS = waddr_t'('h00C >> 2);
  localparam waddr_t ADDR_CFG0 = waddr_t'('h010 >> 2);
  localparam waddr_t ADDR_CFG1 = waddr_t'('h014 >> 2);
  localparam waddr_t ADDR_CFG2 = waddr_t'('h018 >> 2);
  localparam waddr_t ADDR_SIGMA2_FLOOR = waddr_t'('h01C >> 2);
  localparam waddr_t ADDR_IDLE_LIMIT = waddr_t'('h020 >> 2);
  localparam waddr_t ADDR_COVER = waddr_t'('h024 >> 2);
  localparam waddr_t ADDR_CFG3 = waddr_t'('h028 >> 2);
  localparam waddr_t ADDR_IRQ_STATUS = waddr_t'('h030 >> 2);
  localparam waddr_t ADDR_IRQ_ENABLE = waddr_t'('h034 >> 2);
  localparam waddr_t ADDR_LAST_CAUSE = waddr_t'('h038 >> 2);
  localparam waddr_t ADDR_SEQ = waddr_t'('h03C >> 2);
  localparam waddr_t ADDR_COUNTER = waddr_t'('h040 >> 2);
  localparam waddr_t ADDR_TONE_MAP = waddr_t'('h100 >> 2);
  localparam waddr_t ADDR_TRAINING = waddr_t'('h200 >> 2);

  localparam int NUM_COUNTERS = 14;
  localparam int TONE_MAP_WORDS = NMAX / 32;
  localparam int TRAINING_WORDS = 2 * NMAX / 32;

  // Counter indices, the cause counters in cause code order from STREAMS
  localparam int CNT_NO_BANK = 6;
  localparam int CNT_STRAY = 7;
  localparam int CNT_SAT = 8;
  localparam int CNT_ERASED = 9;
  localparam int CNT_EXCISED = 10;
  localparam int CNT_LOW_CONF = 11;
  localparam int CNT_OUT_SAT = 12;
  localparam int CNT_PACKETS = 13;

  // Interrupt bits
  localparam int IRQ_BITS = 5;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ABORT = 1;
  localparam int IRQ_DROP = 2;
  localparam int IRQ_LOW_CONF = 3;
  localparam int IRQ_STRAY = 4;

  // Field masks and reset values
  localparam logic [31:0] CFG0_MASK = 32'h0003_3337;
  localparam logic [31:0] CFG1_MASK = 32'h003F_FFFF;
  localparam logic [31:0] CFG2_MASK = 32'h00FF_FFFF;
  localparam logic [31:0] SIGMA2_FLOOR_MASK = 32'h00FF_FFFF;
  localparam logic [31:0] IDLE_LIMIT_MASK = 32'h0000_FFFF;
  localparam logic [31:0] COVER_MASK = 32'h0000_FFFF;
  localparam logic [31:0] CFG3_MASK = 32'h0000_00FF;
  localparam logic [31:0] IRQ_MASK = 32'h0000_001F;

  localparam logic [31:0] CFG0_RESET = 32'h0002_3330;
  localparam logic [31:0] CFG1_RESET = 32'h0000_0100;
  localparam logic [31:0] CFG2_RESET = 32'h0018_0600;
  localparam logic [31:0] COVER_RESET = 32'h0000_6CA0;
  localparam logic [31:0] CFG3_RESET = 32'h0000_000C;

  localparam int TAP_LIMIT = 128;

  // Configuration registers as written by software
  typedef struct packed {
    logic [31:0] cfg0;
    logic [31:0] cfg1;
    logic [31:0] cfg2;
    logic [31:0] sigma2_floor;
    logic [31:0] idle_limit;
    logic [31:0] cover_word;
    logic [31:0] cfg3;
  } cfg_words_t;

  localparam cfg_words_t CFG_WORDS_RESET = '{
      cfg0: CFG0_RESET,
      cfg1: CFG1_RESET,
      cfg2: CFG2_RESET,
      sigma2_floor: 32'h0,
      idle_limit: 32'h0,
      cover_word: COVER_RESET,
      cfg3: CFG3_RESET
  };

  function automatic cfg_t cfg_of(input cfg_words_t words);
    cfg_t cfg;
    cfg.n_log = words.cfg0[1:0];
    cfg.cp_eighth = words.cfg0[2];
    cfg.nrx_m1 = words.cfg0[5:4];
    cfg.nss_m1 = words.cfg0[9:8];
    cfg.nsym_m1 = words.cfg0[13:12];
    cfg.niter_m1 = words.cfg0[17:16];
    cfg.precursor = words.cfg1[7:0];
    cfg.lmin = words.cfg1[15:8];
    cfg.out_scale = words.cfg1[21:16];
    cfg.beta = words.cfg2[15:0];
    cfg.gamma = words.cfg3[7:0];
    cfg.long_ratio = words.cfg2[23:16];
    cfg.sigma2_floor.mant = words.sigma2_floor[15:0];
    cfg.sigma2_floor.exp = words.sigma2_floor[23:16];
    cfg.idle_limit = words.idle_limit[15:0];
    cfg.cover_sign = words.cover_word[15:0];
    return cfg;
  endfunction

  function automatic logic [31:0] sat_add(input logic [31:0] count, input logic [31:0] amount);
    logic [32:0] sum;
    sum = {1'b0, count} + {1'b0, amount};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // Registers
  logic                                pready_r;
  logic       [  APB_DATA_W-1:0]       prdata_r;
  logic                                pslverr_r;
  logic                                wr_pending_r;
  waddr_t                              wr_addr_r;
  logic       [  APB_DATA_W-1:0]       wr_value_r;

  cfg_words_t                          shadow_cfg_r;
  tone_map_t                           shadow_tone_map_r;
  training_t                           shadow_training_r;
  cfg_words_t                          active_cfg_r;
  tone_map_t                           active_tone_map_r;
  training_t                           active_training_r;
  cfg_t       [   NUM_BANKS-1:0]       bank_cfg_r;
  tone_map_t  [   NUM_BANKS-1:0]       bank_tone_map_r;
  training_t  [   NUM_BANKS-1:0]       bank_training_r;

  logic       [    IRQ_BITS-1:0]       irq_status_r;
  logic       [    IRQ_BITS-1:0]       irq_enable_r;
  cause_e                              last_cause_r;
  logic       [NUM_COUNTERS-1:0][31:0] counter_r;

  // Access decode
  waddr_t                              addr;
  logic                                capture;
  logic                                access_done;
  logic       [            31:0]       byte_mask;
  logic       [            31:0]       current;
  logic       [            31:0]       field_mask;
  logic       [            31:0]       merged;
  logic                                mapped;
  logic                                read_only;
  logic                                value_error;
  logic                                access_error;

  assign addr = i_apb_paddr[APB_ADDR_W-1:2];
  assign capture = i_apb_psel && !(i_apb_penable && pready_r);
  assign access_done = i_apb_psel && i_apb_penable && pready_r;

  for (genvar b = 0; b < 4; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{i_apb_pstrb[b]}};
  end

  // Bank states, bank 1 reads FREE in the one-bank build
  logic [5:0] status_value;

  always_comb begin
    status_value = '0;
    for (int b = 0; b < NUM_BANKS && b < 2; b++) begin
      status_value[3*b+:3] = i_bank_state[b];
    end
  end

  // Read mux, also the current value for the merge
  always_comb begin
    current = '0;
    field_mask = '1;
    mapped = 1'b1;
    read_only = 1'b0;
    if (addr >= ADDR_TONE_MAP && addr < ADDR_TONE_MAP + waddr_t'(TONE_MAP_WORDS)) begin
      current = shadow_tone_map_r[32*addr[3:0]+:32];
    end else if (addr >= ADDR_TRAINING && addr < ADDR_TRAINING + waddr_t'(TRAINING_WORDS)) begin
      current = shadow_training_r[32*addr[4:0]+:32];
    end else if (addr >= ADDR_COUNTER && addr < ADDR_COUNTER + waddr_t'(NUM_COUNTERS)) begin
      current   = counter_r[addr[3:0]];
      read_only = 1'b1;
    end else begin
      unique case (addr)
        ADDR_ID: begin
          current   = TCE_ID;
          read_only = 1'b1;
        end
        ADDR_VERSION: begin
          current   = TCE_VERSION;
          read_only = 1'b1;
        end
        ADDR_CTRL: begin
          field_mask = 32'h3;
        end
        ADDR_STATUS: begin
          current   = 32'(status_value);
          read_only = 1'b1;
        end
        ADDR_CFG0: begin
          current = shadow_cfg_r.cfg0;
          field_mask = CFG0_MASK;
        end
        ADDR_CFG1: begin
          current = shadow_cfg_r.cfg1;
          field_mask = CFG1_MASK;
        end
        ADDR_CFG2: begin
          current = shadow_cfg_r.cfg2;
          field_mask = CFG2_MASK;
        end
        ADDR_SIGMA2_FLOOR: begin
          current = shadow_cfg_r.sigma2_floor;
          field_mask = SIGMA2_FLOOR_MASK;
        end
        ADDR_IDLE_LIMIT: begin
          current = shadow_cfg_r.idle_limit;
          field_mask = IDLE_LIMIT_MASK;
        end
        ADDR_COVER: begin
          current = shadow_cfg_r.cover_word;
          field_mask = COVER_MASK;
        end
        ADDR_CFG3: begin
          current = shadow_cfg_r.cfg3;
          field_mask = CFG3_MASK;
        end
        ADDR_IRQ_STATUS: begin
          current = 32'(irq_status_r);
          field_mask = IRQ_MASK;
        end
        ADDR_IRQ_ENABLE: begin
          current = 32'(irq_enable_r);
          field_mask = IRQ_MASK;
        end
        ADDR_LAST_CAUSE: begin
          current   = 32'(last_cause_r);
          read_only = 1'b1;
        end
        ADDR_SEQ: begin
          current   = 32'(i_next_seq);
          read_only = 1'b1;
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  // Write value and its checks
  always_comb begin
    if (addr == ADDR_CTRL || addr == ADDR_IRQ_STATUS) begin
      merged = i_apb_pwdata & byte_mask & field_mask;
    end else begin
      merged = ((i_apb_pwdata & byte_mask) | (current & ~byte_mask)) & field_mask;
    end

    value_error = 1'b0;
    if (addr == ADDR_CFG1) begin
      value_error = merged[7:0] > TAP_LIMIT[7:0] || merged[15:8] == 8'd0
          || merged[15:8] > TAP_LIMIT[7:0];
    end else if (addr == ADDR_SIGMA2_FLOOR) begin
      value_error = merged[15:0] != 16'd0 && !merged[15];
    end

    access_error = !mapped || (i_apb_pwrite && (read_only || value_error));
  end

  // Access registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
      prdata_r <= '0;
      pslverr_r <= 1'b0;
      wr_pending_r <= 1'b0;
      wr_addr_r <= '0;
      wr_value_r <= '0;
    end else begin
      pready_r <= 1'b1;
      if (capture) begin
        prdata_r <= (i_apb_pwrite || !mapped) ? '0 : current;
        pslverr_r <= access_error;
        wr_pending_r <= i_apb_pwrite && !access_error;
        wr_addr_r <= addr;
        wr_value_r <= merged;
      end else begin
        prdata_r <= '0;
        pslverr_r <= 1'b0;
        wr_pending_r <= 1'b0;
      end
    end
  end

  assign o_apb_pready  = pready_r;
  assign o_apb_prdata  = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  // Write strobes at the completing edge
  logic write_fire;
  logic apply;
  logic clear_counters;
  logic [IRQ_BITS-1:0] irq_clear;

  assign write_fire = access_done && wr_pending_r;
  assign apply = write_fire && wr_addr_r == ADDR_CTRL && wr_value_r[0];
  assign clear_counters = write_fire && wr_addr_r == ADDR_CTRL && wr_value_r[1];
  assign irq_clear = (write_fire && wr_addr_r == ADDR_IRQ_STATUS) ? wr_value_r[IRQ_BITS-1:0] : '0;

  // Shadow set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_cfg_r <= CFG_WORDS_RESET;
      shadow_tone_map_r <= '0;
      shadow_training_r <= '0;
      irq_enable_r <= '0;
    end else if (write_fire) begin
      if (wr_addr_r >= ADDR_TONE_MAP && wr_addr_r < ADDR_TONE_MAP + waddr_t'(TONE_MAP_WORDS)) begin
        shadow_tone_map_r[32*wr_addr_r[3:0]+:32] <= wr_value_r;
      end
      if (wr_addr_r >= ADDR_TRAINING && wr_addr_r < ADDR_TRAINING + waddr_t'(TRAINING_WORDS)) begin
        shadow_training_r[32*wr_addr_r[4:0]+:32] <= wr_value_r;
      end
      case (wr_addr_r)
        ADDR_CFG0: shadow_cfg_r.cfg0 <= wr_value_r;
        ADDR_CFG1: shadow_cfg_r.cfg1 <= wr_value_r;
        ADDR_CFG2: shadow_cfg_r.cfg2 <= wr_value_r;
        ADDR_SIGMA2_FLOOR: shadow_cfg_r.sigma2_floor <= wr_value_r;
        ADDR_IDLE_LIMIT: shadow_cfg_r.idle_limit <= wr_value_r;
        ADDR_COVER: shadow_cfg_r.cover_word <= wr_value_r;
        ADDR_CFG3: shadow_cfg_r.cfg3 <= wr_value_r;
        ADDR_IRQ_ENABLE: irq_enable_r <= wr_value_r[IRQ_BITS-1:0];
        default: ;
      endcase
    end
  end

  // Active set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_cfg_r <= CFG_WORDS_RESET;
      active_tone_map_r <= '0;
      active_training_r <= '0;
    end else if (apply) begin
      active_cfg_r <= shadow_cfg_r;
      active_tone_map_r <= shadow_tone_map_r;
      active_training_r <= shadow_training_r;
    end
  end

  assign o_active_cfg = cfg_of(active_cfg_r);

  // Per-bank copies
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_cfg_r[b] <= cfg_of(CFG_WORDS_RESET);
        bank_tone_map_r[b] <= '0;
        bank_training_r[b] <= '0;
      end else if (i_commit && (NUM_BANKS == 1 || i_commit_bank == bank_t'(b))) begin
        bank_cfg_r[b] <= cfg_of(active_cfg_r);
        bank_tone_map_r[b] <= active_tone_map_r;
        bank_training_r[b] <= active_training_r;
      end
    end
  end

  assign o_bank_cfg = bank_cfg_r;
  assign o_bank_tone_map = bank_tone_map_r;
  assign o_bank_training = bank_training_r;

  // Counter events
  logic [NUM_COUNTERS-1:0] count_event;
  logic [NUM_COUNTERS-1:0][31:0] count_amount;

  always_comb begin
    count_event  = '0;
    count_amount = '0;
    for (int c = 0; c <= CNT_NO_BANK; c++) begin
      count_event[c]  = i_cause_valid && i_cause == cause_e'(c + 1);
      count_amount[c] = 32'd1;
    end
    count_event[CNT_STRAY]  = i_stray;
    count_amount[CNT_STRAY] = 32'd1;
    for (int c = CNT_SAT; c <= CNT_PACKETS; c++) begin
      count_event[c] = i_pkt_done;
    end
    count_amount[CNT_SAT] = 32'(i_pkt_sat);
    count_amount[CNT_ERASED] = 32'(i_pkt_erased);
    count_amount[CNT_EXCISED] = 32'(i_pkt_excised);
    count_amount[CNT_LOW_CONF] = 32'(i_pkt_low_conf);
    count_amount[CNT_OUT_SAT] = 32'(i_pkt_out_sat);
    count_amount[CNT_PACKETS] = 32'd1;
  end

  // Counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_counters) begin
      counter_r <= '0;
    end else begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        if (count_event[c]) begin
          counter_r[c] <= sat_add(counter_r[c], count_amount[c]);
        end
      end
    end
  end

  // Interrupt events
  logic [IRQ_BITS-1:0] irq_event;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_DONE] = i_pkt_done;
    irq_event[IRQ_ABORT] = i_cause_valid && i_cause != CAUSE_NO_BANK;
    irq_event[IRQ_DROP] = i_cause_valid && i_cause == CAUSE_NO_BANK;
    irq_event[IRQ_LOW_CONF] = i_pkt_done && i_pkt_low_conf != '0;
    irq_event[IRQ_STRAY] = i_stray;
  end

  // Status, cause and interrupt line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      last_cause_r <= CAUSE_NONE;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_event;
      if (i_cause_valid) begin
        last_cause_r <= i_cause;
      end
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // Assertions
`ifndef SYNTHESIS
  a_pready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_apb_pready);

  a_pready_high :
  assert property (@(posedge i_clk) i_rst_n |=> o_apb_pready);

  a_prdata_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_apb_psel && i_apb_penable) |-> o_apb_prdata == '0);

  a_pslverr_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_apb_psel && i_apb_penable) |-> !o_apb_pslverr);

  a_write_needs_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_pending_r |-> i_apb_psel && i_apb_penable && i_apb_pwrite);

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));

  logic [IRQ_BITS-1:0] irq_event_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_event_q <= '0;
    end else begin
      irq_event_q <= irq_event;
    end
  end

  a_event_wins_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (irq_status_r & irq_event_q) == irq_event_q);

  // CFG3 takes any value, and GAMMA follows it into the active set and the banks
  a_cfg3_no_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture && addr == ADDR_CFG3 |-> !access_error);

  a_cfg3_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shadow_cfg_r.cfg3[31:8] == '0 && active_cfg_r.cfg3[31:8] == '0);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_gamma_checks
    a_gamma_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_commit && (NUM_BANKS == 1 || i_commit_bank == bank_t'(b)) |=>
        bank_cfg_r[b].gamma == $past(
        active_cfg_r.cfg3[7:0]
    ));
  end

  a_cause_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cause_valid |-> i_cause != CAUSE_NONE);

  a_counter_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_counters |=> counter_r == '0);

  // Counter step, with the sum kept apart from sat_add
  logic [NUM_COUNTERS-1:0][31:0] counter_expect;
  logic [NUM_COUNTERS-1:0] counter_full;

  always_comb begin
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      logic [32:0] sum;
      sum = 33'(counter_r[c]) + 33'(count_amount[c]);
      counter_full[c] = counter_r[c] == '1;
      if (!count_event[c]) begin
        counter_expect[c] = counter_r[c];
      end else if (sum > 33'(32'hFFFF_FFFF)) begin
        counter_expect[c] = 32'hFFFF_FFFF;
      end else begin
        counter_expect[c] = sum[31:0];
      end
    end
  end

  a_counter_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_counters |=> counter_r == $past(
      counter_expect
  ));

  a_counter_stays_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_counters |=> ($past(
      counter_full
  ) & ~counter_full) == '0);
`endif

endmodule
