// Interpolating feed: window of look-ahead groups and the ramp arithmetic
//
// Aligned groups enter a five-group window, so the head group sees the next
// 32 tones and we can find each unknown tone's next known tone without a
// second read. The previous known tone is carried from group to group, and
// the first known tone of the job is kept for the run that wraps past N - 1.
module tce_refill_interp
  import tce_pkg::*;
#(
    parameter int ID_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_n_log,

    // Aligned words of interpolating feeds
    input logic               i_valid,
    input logic               i_pre,
    input logic  [       2:0] i_pre_lane,
    input logic  [  ID_W-1:0] i_id,
    input logic  [WORD_W-1:0] i_group,
    input logic               i_first,
    input logic               i_last,
    input word_t              i_value,
    input logic  [ LANES-1:0] i_known,

    // Feed words
    output logic             o_valid,
    output logic             o_first,
    output logic             o_last,
    output logic  [ID_W-1:0] o_id,
    output word_t            o_data
);

  localparam int AHEAD = 4;
  localparam int INDEX_W = TONE_W + 2;
  localparam int SPAN_W = 6;
  localparam int RECIP_W = 16;
  localparam int DIFF_W = MANT_W + 1;
  localparam int FRACTION_W = 17;
  localparam int PRODUCT_W = DIFF_W + FRACTION_W;
  localparam int SPAN_MAX = INTERP_R + 1;

  typedef logic signed [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic signed [DIFF_W-1:0] q;
    logic signed [DIFF_W-1:0] i;
  } diff_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] q;
    logic signed [PRODUCT_W-1:0] i;
  } product_t;

  typedef struct packed {
    logic valid;
    logic pre;
    logic [2:0] pre_lane;
    logic [ID_W-1:0] id;
    logic [WORD_W-1:0] group;
    logic first;
    logic last;
    logic [LANES-1:0] known;
    word_t value;
    logic lead_valid;
    logic [2:0] lead_lane;
  } entry_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [ID_W-1:0] id;
  } word_tag_t;

  function automatic logic [RECIP_W-1:0] recip_entry(input int span);
    if (span == 0) begin
      return '0;
    end
    return RECIP_W'((131072 + span) / (2 * span));
  endfunction

  function automatic logic [SPAN_MAX:0][RECIP_W-1:0] recip_table();
    logic [SPAN_MAX:0][RECIP_W-1:0] table_value;
    for (int span = 0; span <= SPAN_MAX; span++) begin
      table_value[span] = recip_entry(span);
    end
    return table_value;
  endfunction

  // floor(65536 / D + 1/2) for D = 1 to R + 1
  localparam logic [SPAN_MAX:0][RECIP_W-1:0] RECIP = recip_table();

  index_t tones;

  entry_t incoming;
  entry_t window_r[AHEAD+1];
  entry_t head;

  // Carried across groups
  index_t carry_index_r;
  cplx_t carry_value_r;
  logic first_valid_r;
  index_t first_index_r;
  cplx_t first_value_r;

  logic head_any_known;
  logic [2:0] head_high_lane;
  logic wrap_valid;
  index_t wrap_index;
  cplx_t wrap_value;
  logic ahead_valid;
  index_t ahead_index;
  cplx_t ahead_value;

  // Neighbour stage
  word_tag_t near_tag_r;
  logic [WORD_W-1:0] near_group_r;
  logic [LANES-1:0] near_known_r;
  word_t near_own_r;
  index_t near_prev_index_r[LANES];
  cplx_t near_prev_value_r[LANES];
  logic [LANES-1:0] near_next_valid_r;
  index_t near_next_index_r[LANES];
  cplx_t near_next_value_r[LANES];

  index_t prev_index[LANES];
  cplx_t prev_value[LANES];
  logic [LANES-1:0] next_valid;
  index_t next_index[LANES];
  cplx_t next_value[LANES];

  // Anchor stage
  word_tag_t anchor_tag_r;
  logic [WORD_W-1:0] anchor_group_r;
  logic [LANES-1:0] anchor_active_r;
  index_t anchor_start_r[LANES];
  index_t anchor_next_r[LANES];
  diff_t anchor_diff_r[LANES];
  word_t anchor_base_r;

  // Span stage
  word_tag_t span_tag_r;
  logic [LANES-1:0] span_active_r;
  logic [SPAN_W-1:0] span_length_r[LANES];
  logic [SPAN_W-1:0] span_offset_r[LANES];
  diff_t span_diff_r[LANES];
  word_t span_base_r;

  // Reciprocal stage
  word_tag_t recip_tag_r;
  logic [LANES-1:0] recip_active_r;
  logic [RECIP_W-1:0] recip_value_r[LANES];
  logic [SPAN_W-1:0] recip_offset_r[LANES];
  diff_t recip_diff_r[LANES];
  word_t recip_base_r;

  // Fraction stage
  word_tag_t fraction_tag_r;
  logic [LANES-1:0] fraction_active_r;
  logic [FRACTION_W-1:0] fraction_r[LANES];
  diff_t fraction_diff_r[LANES];
  word_t fraction_base_r;

  // Product stage
  word_tag_t product_tag_r;
  logic [LANES-1:0] product_active_r;
  product_t product_r[LANES];
  word_t product_base_r;

  // Output stage
  word_tag_t out_tag_r;
  word_t out_data_r;

  assign tones = index_t'(64) <<< i_n_log;

  // Window entry
  always_comb begin
    incoming = '0;
    incoming.valid = i_valid;
    incoming.pre = i_pre;
    incoming.pre_lane = i_pre_lane;
    incoming.id = i_id;
    incoming.group = i_group;
    incoming.first = i_first;
    incoming.last = i_last;
    incoming.known = i_known;
    incoming.value = i_value;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (i_known[lane]) begin
        incoming.lead_valid = 1'b1;
        incoming.lead_lane  = 3'(lane);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage <= AHEAD; stage++) begin
        window_r[stage] <= '0;
      end
    end else begin
      window_r[AHEAD] <= incoming;
      for (int stage = 0; stage < AHEAD; stage++) begin
        window_r[stage] <= window_r[stage+1];
      end
    end
  end

  assign head = window_r[0];

  // Highest known lane of the head group
  always_comb begin
    head_any_known = |head.known;
    head_high_lane = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (head.known[lane]) begin
        head_high_lane = 3'(lane);
      end
    end
  end

  // Previous known tone and first known tone of the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_index_r <= '0;
      carry_value_r <= '0;
      first_valid_r <= 1'b0;
      first_index_r <= '0;
      first_value_r <= '0;
    end else if (head.valid && head.pre) begin
      carry_index_r <= index_t'({head.group, head.pre_lane}) - tones;
      carry_value_r <= head.value[head.pre_lane];
      first_valid_r <= 1'b0;
    end else if (head.valid && head_any_known) begin
      carry_index_r <= index_t'({head.group, head_high_lane});
      carry_value_r <= head.value[head_high_lane];
      if (!first_valid_r) begin
        first_valid_r <= 1'b1;
        first_index_r <= index_t'({head.group, head.lead_lane});
        first_value_r <= head.value[head.lead_lane];
      end
    end
  end

  // Next known tone beyond the head group, in this job
  always_comb begin
    ahead_valid = 1'b0;
    ahead_index = '0;
    ahead_value = '0;
    for (int stage = AHEAD; stage >= 1; stage--) begin
      if (window_r[stage].valid && !window_r[stage].pre && window_r[stage].id == head.id &&
          window_r[stage].lead_valid) begin
        ahead_valid = 1'b1;
        ahead_index = index_t'({window_r[stage].group, window_r[stage].lead_lane});
        ahead_value = window_r[stage].value[window_r[stage].lead_lane];
      end
    end
    wrap_valid = first_valid_r || head.lead_valid;
    wrap_index = (first_valid_r ? first_index_r : index_t'({head.group, head.lead_lane})) + tones;
    wrap_value = first_valid_r ? first_value_r : head.value[head.lead_lane];
  end

  // Neighbours of each lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      prev_index[lane] = carry_index_r;
      prev_value[lane] = carry_value_r;
      for (int other = 0; other < lane; other++) begin
        if (head.known[other]) begin
          prev_index[lane] = index_t'({head.group, 3'(other)});
          prev_value[lane] = head.value[other];
        end
      end

      if (ahead_valid) begin
        next_valid[lane] = 1'b1;
        next_index[lane] = ahead_index;
        next_value[lane] = ahead_value;
      end else begin
        next_valid[lane] = wrap_valid;
        next_index[lane] = wrap_index;
        next_value[lane] = wrap_value;
      end
      for (int other = LANES - 1; other > lane; other--) begin
        if (head.known[other]) begin
          next_valid[lane] = 1'b1;
          next_index[lane] = index_t'({head.group, 3'(other)});
          next_value[lane] = head.value[other];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_tag_r <= '0;
    end else begin
      near_tag_r <= '{
          valid: head.valid && !head.pre,
          first: head.first,
          last: head.last,
          id: head.id
      };
    end
  end

  always_ff @(posedge i_clk) begin
    near_group_r <= head.group;
    near_known_r <= head.known;
    near_own_r <= head.value;
    near_next_valid_r <= next_valid;
    for (int lane = 0; lane < LANES; lane++) begin
      near_prev_index_r[lane] <= prev_index[lane];
      near_prev_value_r[lane] <= prev_value[lane];
      near_next_index_r[lane] <= next_index[lane];
      near_next_value_r[lane] <= next_value[lane];
    end
  end

  // Start of the ramp, a' = max(a, b - R - 1)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      anchor_tag_r <= '0;
    end else begin
      anchor_tag_r <= near_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    anchor_group_r <= near_group_r;
    for (int lane = 0; lane < LANES; lane++) begin
      index_t ramp_start;
      ramp_start = near_next_index_r[lane] - index_t'(SPAN_MAX);
      anchor_start_r[lane] <= (near_prev_index_r[lane] > ramp_start) ?
          near_prev_index_r[lane] : ramp_start;
      anchor_next_r[lane] <= near_next_index_r[lane];
      anchor_active_r[lane] <= !near_known_r[lane] && near_next_valid_r[lane];
      anchor_diff_r[lane].i <= DIFF_W'(near_next_value_r[lane].i) -
          DIFF_W'(near_prev_value_r[lane].i);
      anchor_diff_r[lane].q <= DIFF_W'(near_next_value_r[lane].q) -
          DIFF_W'(near_prev_value_r[lane].q);
      anchor_base_r[lane] <= near_known_r[lane] ? near_own_r[lane] : near_prev_value_r[lane];
    end
  end

  // Span D and offset t
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_tag_r <= '0;
    end else begin
      span_tag_r <= anchor_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      index_t offset;
      offset = index_t'({anchor_group_r, 3'(lane)}) - anchor_start_r[lane];
      span_active_r[lane] <= anchor_active_r[lane] && offset > 0;
      span_length_r[lane] <= SPAN_W'(anchor_next_r[lane] - anchor_start_r[lane]);
      span_offset_r[lane] <= SPAN_W'(offset);
    end
    span_diff_r <= anchor_diff_r;
    span_base_r <= anchor_base_r;
  end

  // RECIP[D]
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recip_tag_r <= '0;
    end else begin
      recip_tag_r <= span_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      recip_value_r[lane] <= (span_length_r[lane] > SPAN_W'(SPAN_MAX)) ?
          '0 : RECIP[span_length_r[lane]];
    end
    recip_active_r <= span_active_r;
    recip_offset_r <= span_offset_r;
    recip_diff_r   <= span_diff_r;
    recip_base_r   <= span_base_r;
  end

  // t * RECIP[D], below 2^16
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fraction_tag_r <= '0;
    end else begin
      fraction_tag_r <= recip_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      fraction_r[lane] <= FRACTION_W'(recip_offset_r[lane] * recip_value_r[lane]);
    end
    fraction_active_r <= recip_active_r;
    fraction_diff_r   <= recip_diff_r;
    fraction_base_r   <= recip_base_r;
  end

  // (Vb - Va) * t * RECIP[D]
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_tag_r <= '0;
    end else begin
      product_tag_r <= fraction_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [FRACTION_W:0] fraction;
      fraction = {1'b0, fraction_r[lane]};
      product_r[lane].i <= PRODUCT_W'(fraction_diff_r[lane].i * fraction);
      product_r[lane].q <= PRODUCT_W'(fraction_diff_r[lane].q * fraction);
    end
    product_active_r <= fraction_active_r;
    product_base_r   <= fraction_base_r;
  end

  // Va + rnd(product, 16)
  // The ramp never leaves the span of Va and Vb, so the sum fits in 16 bits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_tag_r <= '0;
    end else begin
      out_tag_r <= product_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (product_active_r[lane]) begin
        out_data_r[lane].i <= product_base_r[lane].i +
            MANT_W'((product_r[lane].i + PRODUCT_W'(32768)) >>> 16);
        out_data_r[lane].q <= product_base_r[lane].q +
            MANT_W'((product_r[lane].q + PRODUCT_W'(32768)) >>> 16);
      end else begin
        out_data_r[lane] <= product_base_r[lane];
      end
    end
  end

  assign o_valid = out_tag_r.valid;
  assign o_first = out_tag_r.first;
  assign o_last = out_tag_r.last;
  assign o_id = out_tag_r.id;
  assign o_data = out_data_r;

  // Assertions
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        span_tag_r.valid && span_active_r[lane] |-> span_length_r[lane] >= 6'd2 &&
        span_length_r[lane] <= 6'(SPAN_MAX) && span_offset_r[lane] < span_length_r[lane]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fraction_tag_r.valid && fraction_active_r[lane] |-> !fraction_r[lane][FRACTION_W-1]);
  end

endmodule
