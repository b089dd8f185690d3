// Formal harness for the counters and status bits of tce_csr. We rebuild
// every counter and status bit from the events at its ports and from the
// CLEAR_COUNTERS and IRQ_STATUS writes seen on the APB pins, and check the
// register at each edge against that rebuild. The counters start from any
// value, because the base case leaves them free and the step is inductive.
module tce_csr_counters_formal
  import tce_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_apb_psel,
    input logic                    i_apb_penable,
    input logic                    i_apb_pwrite,
    input logic   [APB_ADDR_W-1:0] i_apb_paddr,
    input logic   [APB_DATA_W-1:0] i_apb_pwdata,
    input logic   [           3:0] i_apb_pstrb,
    input logic   [           2:0] i_apb_pprot,
    input logic                    i_commit,
    input logic                    i_cause_valid,
    input cause_e                  i_cause,
    input logic                    i_stray,
    input logic                    i_pkt_done,
    input logic   [          15:0] i_pkt_sat,
    input logic   [          15:0] i_pkt_erased,
    input logic   [          15:0] i_pkt_excised,
    input logic   [           4:0] i_pkt_low_conf,
    input logic   [          15:0] i_pkt_out_sat
);

  localparam int NUM_COUNTERS = 14;
  localparam int IRQ_BITS = 5;
  localparam logic [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam logic [APB_ADDR_W-3:0] WORD_CTRL = 'h008 >> 2;
  localparam logic [APB_ADDR_W-3:0] WORD_IRQ_STATUS = 'h030 >> 2;

  logic apb_pready;
  logic irq;

  tce_csr #(
      .NUM_BANKS(1)
  ) u_csr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_apb_psel     (i_apb_psel),
      .i_apb_penable  (i_apb_penable),
      .i_apb_pwrite   (i_apb_pwrite),
      .i_apb_paddr    (i_apb_paddr),
      .i_apb_pwdata   (i_apb_pwdata),
      .i_apb_pstrb    (i_apb_pstrb),
      .i_apb_pprot    (i_apb_pprot),
      .o_apb_prdata   (),
      .o_apb_pready   (apb_pready),
      .o_apb_pslverr  (),
      .o_irq          (irq),
      .o_active_cfg   (),
      .i_commit       (i_commit),
      .i_commit_bank  ('0),
      .o_bank_cfg     (),
      .o_bank_tone_map(),
      .o_bank_training(),
      .i_bank_state   ('0),
      .i_next_seq     ('0),
      .i_cause_valid  (i_cause_valid),
      .i_cause        (i_cause),
      .i_stray        (i_stray),
      .i_pkt_done     (i_pkt_done),
      .i_pkt_sat      (i_pkt_sat),
      .i_pkt_erased   (i_pkt_erased),
      .i_pkt_excised  (i_pkt_excised),
      .i_pkt_low_conf (i_pkt_low_conf),
      .i_pkt_out_sat  (i_pkt_out_sat)
  );

  // Registers under test
  logic [NUM_COUNTERS-1:0][31:0] counter;
  logic [IRQ_BITS-1:0] irq_status;
  logic [NUM_COUNTERS-1:0] counter_full;

  assign counter = u_csr.counter_r;
  assign irq_status = u_csr.irq_status_r;

  // APB4 master rules: an access phase follows a setup phase or a wait state
  // of the same access, with the bus held
  logic past_valid_r = 1'b0;
  logic past_psel_r;
  logic past_penable_r;
  logic past_pready_r;
  logic past_pwrite_r;
  logic [APB_ADDR_W-1:0] past_paddr_r;
  logic [APB_DATA_W-1:0] past_pwdata_r;
  logic [3:0] past_pstrb_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    past_psel_r <= i_apb_psel;
    past_penable_r <= i_apb_penable;
    past_pready_r <= apb_pready;
    past_pwrite_r <= i_apb_pwrite;
    past_paddr_r <= i_apb_paddr;
    past_pwdata_r <= i_apb_pwdata;
    past_pstrb_r <= i_apb_pstrb;
  end

  // The counters and status bits start free, with no access under way
  always_comb begin
    if (!past_valid_r) begin
      assume (!u_csr.wr_pending_r);
      assume (!(i_apb_psel && i_apb_penable));
    end else if (i_apb_psel && i_apb_penable) begin
      assume (past_psel_r && !(past_penable_r && past_pready_r));
      assume (i_apb_pwrite == past_pwrite_r && i_apb_paddr == past_paddr_r
          && i_apb_pwdata == past_pwdata_r && i_apb_pstrb == past_pstrb_r);
    end
  end

  // Clears completing at this edge, as the specification defines them
  logic write_done;
  logic clear_counters;
  logic [IRQ_BITS-1:0] irq_clear;

  assign write_done = i_apb_psel && i_apb_penable && apb_pready && i_apb_pwrite;
  assign clear_counters = write_done && i_apb_paddr[APB_ADDR_W-1:2] == WORD_CTRL
      && i_apb_pstrb[0] && i_apb_pwdata[1];
  assign irq_clear = write_done && i_apb_paddr[APB_ADDR_W-1:2] == WORD_IRQ_STATUS
      && i_apb_pstrb[0] ? i_apb_pwdata[IRQ_BITS-1:0] : '0;

  // Events and amounts in register order
  logic [NUM_COUNTERS-1:0] event_hit;
  logic [NUM_COUNTERS-1:0][15:0] event_amount;
  logic [IRQ_BITS-1:0] irq_event;

  always_comb begin
    for (int c = 0; c < 7; c++) begin
      event_hit[c] = i_cause_valid && i_cause == cause_e'(c + 1);
      event_amount[c] = 16'd1;
    end
    event_hit[7] = i_stray;
    event_amount[7] = 16'd1;
    for (int c = 8; c < NUM_COUNTERS; c++) begin
      event_hit[c] = i_pkt_done;
    end
    event_amount[8] = i_pkt_sat;
    event_amount[9] = i_pkt_erased;
    event_amount[10] = i_pkt_excised;
    event_amount[11] = 16'(i_pkt_low_conf);
    event_amount[12] = i_pkt_out_sat;
    event_amount[13] = 16'd1;

    irq_event[0] = i_pkt_done;
    irq_event[1] = i_cause_valid && i_cause != CAUSE_NO_BANK;
    irq_event[2] = i_cause_valid && i_cause == CAUSE_NO_BANK;
    irq_event[3] = i_pkt_done && i_pkt_low_conf != '0;
    irq_event[4] = i_stray;
  end

  // Values expected after this edge
  logic [NUM_COUNTERS-1:0][31:0] counter_expect;
  logic [IRQ_BITS-1:0] irq_status_expect;

  always_comb begin
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      logic [32:0] sum;
      sum = {1'b0, counter[c]} + 33'(event_amount[c]);
      if (!i_rst_n || clear_counters) begin
        counter_expect[c] = '0;
      end else if (!event_hit[c]) begin
        counter_expect[c] = counter[c];
      end else if (sum[32]) begin
        counter_expect[c] = COUNT_MAX;
      end else begin
        counter_expect[c] = sum[31:0];
      end
    end
    irq_status_expect = i_rst_n ? (irq_status & ~irq_clear) | irq_event : '0;
  end

  logic [NUM_COUNTERS-1:0][31:0] counter_expect_r;
  logic [NUM_COUNTERS-1:0] counter_full_r;
  logic [NUM_COUNTERS-1:0] full_kept_r;
  logic [IRQ_BITS-1:0] irq_status_expect_r;

  always_ff @(posedge i_clk) begin
    counter_expect_r <= counter_expect;
    irq_status_expect_r <= irq_status_expect;
    counter_full_r <= counter_full;
    full_kept_r <= {NUM_COUNTERS{i_rst_n && !clear_counters}};
  end

  // Checks
  always_comb begin
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      counter_full[c] = counter[c] == COUNT_MAX;
    end
  end

  always_comb begin
    if (past_valid_r) begin
      assert (counter == counter_expect_r);
      assert ((counter_full_r & full_kept_r & ~counter_full) == '0);
      assert (irq_status == irq_status_expect_r);
      assert (irq == |(irq_status & u_csr.irq_enable_r));
    end
  end

endmodule
