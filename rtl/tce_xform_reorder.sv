// Output reorder buffer and block renormalization
//
// Words arrive as columns (one k1, all eight k2) in bit-reversed k1 order and
// leave as rows of eight consecutive outputs. X[k1 + M k2] is kept in bank
// (k1 + k2) mod 8, so a column write and a row read each touch every bank
// once, and the two halves of the buffer alternate between blocks. Reads start
// the cycle after a block's last write and shift every sample by the amount
// found from the block maximum gathered during the writes.
module tce_xform_reorder
  import tce_pkg::*;
  import tce_xform_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_n_log,

    // Transform result in bit-reversed word order
    input logic                i_valid,
    input logic   [WORD_W-1:0] i_pos,
    input xword_t              i_data,

    // Oldest block tag, taken at o_block_start
    input  xform_tag_t i_block_tag,
    output logic       o_block_start,

    output logic                    o_valid,
    output logic                    o_first,
    output logic                    o_last,
    output word_t                   o_data,
    output logic       [WORD_W-1:0] o_word,
    output xform_tag_t              o_tag,
    output exp_t                    o_exp,
    output logic                    o_busy
);

  localparam int GROUP_W = 3;
  localparam int ADDR_W = 1 + GROUP_W + GROUP_W;
  localparam int DEPTH = 1 << ADDR_W;
  localparam int PEAK_W = SAMPLE_W - 1;
  localparam int BITLEN_W = $clog2(PEAK_W + 1);
  localparam int LOG_N_MIN = 6;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;

  localparam mant_t MANT_MAX = mant_t'((1 << (MANT_W - 1)) - 1);
  localparam mant_t MANT_MIN = mant_t'(-(1 << (MANT_W - 1)));

  logic       [WORD_W-1:0] words_mask;

  // Write side
  logic       [WORD_W-1:0] column;
  group_t                  rotation;
  logic                    last_write;
  logic                    write_buf_r;
  addr_t      [ LANES-1:0] write_addr;
  xword_t                  write_data;

  // Block maximum
  logic       [PEAK_W-1:0] word_peak;
  logic       [PEAK_W-1:0] peak_r;
  logic                    peak_last_r;
  logic       [PEAK_W-1:0] gather_r;
  logic       [PEAK_W-1:0] block_peak_r;
  shift_t                  shift_r;

  // Read side
  logic                    read_active_r;
  logic       [WORD_W-1:0] read_count_r;
  logic       [WORD_W-1:0] read_word_r;
  logic                    read_buf_r;
  xform_tag_t              read_tag_r;
  exp_t                    base_exp_r;
  addr_t                   read_addr;
  xword_t                  read_data;

  logic                    stage1_valid_r;
  logic                    stage1_first_r;
  logic                    stage1_last_r;
  logic       [WORD_W-1:0] stage1_word_r;
  group_t                  stage1_rotation_r;
  logic                    stage2_valid_r;
  logic                    stage2_first_r;
  logic                    stage2_last_r;
  logic       [WORD_W-1:0] stage2_word_r;
  group_t                  stage2_rotation_r;
  xword_t                  stage2_data_r;
  shift_t                  block_shift_r;
  shift_t                  shift;

  assign words_mask = WORD_W'((8 << i_n_log) - 1);

  // Column write
  assign column     = reverse_word(i_pos) >> (2'd3 - i_n_log);
  assign rotation   = column[GROUP_W-1:0];
  assign last_write = i_valid && i_pos == words_mask;

  always_comb begin
    for (int bank = 0; bank < LANES; bank++) begin
      group_t lane;
      lane             = group_t'(bank) - rotation;
      write_addr[bank] = {write_buf_r, lane, column[WORD_W-1:GROUP_W]};
      write_data[bank] = i_data[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_buf_r <= 1'b0;
    end else if (last_write) begin
      write_buf_r <= !write_buf_r;
    end
  end

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    tce_rf_2p #(
        .DEPTH(DEPTH),
        .WIDTH(XCPLX_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_we   (i_valid),
        .i_waddr(write_addr[bank]),
        .i_wdata(write_data[bank]),
        .i_re   (read_active_r),
        .i_raddr(read_addr),
        .o_rdata(read_data[bank])
    );
  end

  // Block maximum
  always_comb begin
    word_peak = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      word_peak |= PEAK_W'(i_data[lane].i[SAMPLE_W-1] ? ~i_data[lane].i : i_data[lane].i);
      word_peak |= PEAK_W'(i_data[lane].q[SAMPLE_W-1] ? ~i_data[lane].q : i_data[lane].q);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_r       <= '0;
      peak_last_r  <= 1'b0;
      gather_r     <= '0;
      block_peak_r <= '0;
      shift_r      <= '0;
    end else begin
      peak_r      <= i_valid ? word_peak : '0;
      peak_last_r <= last_write;
      if (peak_last_r) begin
        gather_r     <= '0;
        block_peak_r <= gather_r | peak_r;
      end else begin
        gather_r <= gather_r | peak_r;
      end
      shift_r <= shift_t'(bit_length(block_peak_r)) - shift_t'(MANT_W - 1);
    end
  end

  function automatic logic [BITLEN_W-1:0] bit_length(input logic [PEAK_W-1:0] value);
    logic [BITLEN_W-1:0] length;
    length = '0;
    for (int b = 0; b < PEAK_W; b++) begin
      if (value[b]) begin
        length = BITLEN_W'(b + 1);
      end
    end
    return length;
  endfunction

  // Row reads, from the cycle after the last column write
  assign o_block_start = last_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_active_r <= 1'b0;
      read_count_r  <= '0;
      read_word_r   <= '0;
      read_buf_r    <= 1'b0;
    end else if (last_write) begin
      read_active_r <= 1'b1;
      read_count_r  <= '0;
      read_word_r   <= i_block_tag.start_word & words_mask;
      read_buf_r    <= write_buf_r;
    end else if (read_active_r) begin
      read_active_r <= read_count_r != words_mask;
      read_count_r  <= read_count_r + 1'b1;
      read_word_r   <= (read_word_r + 1'b1) & words_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (last_write) begin
      read_tag_r <= i_block_tag;
      base_exp_r <= i_block_tag.exponent + exp_t'(i_block_tag.halve) - exp_t'(4) -
          (i_block_tag.inverse ? exp_t'(LOG_N_MIN) + exp_t'(i_n_log) : exp_t'(0));
    end
  end

  always_comb begin
    group_t row;
    group_t band;
    row       = group_t'(read_word_r & WORD_W'((1 << i_n_log) - 1));
    band      = group_t'(read_word_r >> i_n_log);
    read_addr = {read_buf_r, band, row};
  end

  // Read pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= read_active_r;
      stage2_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_first_r    <= read_count_r == '0;
    stage1_last_r     <= read_count_r == words_mask;
    stage1_word_r     <= read_word_r;
    stage1_rotation_r <= group_t'(read_word_r >> i_n_log);
    stage2_first_r    <= stage1_first_r;
    stage2_last_r     <= stage1_last_r;
    stage2_word_r     <= stage1_word_r;
    stage2_rotation_r <= stage1_rotation_r;
    stage2_data_r     <= read_data;
  end

  // Renormalize. The first word takes its shift straight from shift_r, which
  // settles just in time for it. The rest of the block uses a held copy, so
  // the next block's shift can arrive without a margin to check.
  assign shift = stage2_first_r ? shift_r : block_shift_r;

  function automatic mant_t renormalize(input sample_t value, input shift_t amount);
    sample_t                  shifted;
    logic signed [SAMPLE_W:0] rounded;
    if (amount > 0) begin
      shifted = value >>> (amount - 1);
      rounded = ((SAMPLE_W + 1)'(shifted) + (SAMPLE_W + 1)'(1)) >>> 1;
      if (rounded > (SAMPLE_W + 1)'(MANT_MAX)) begin
        return MANT_MAX;
      end
      if (rounded < (SAMPLE_W + 1)'(MANT_MIN)) begin
        return MANT_MIN;
      end
      return rounded[MANT_W-1:0];
    end
    shifted = value <<< (-amount);
    return shifted[MANT_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_first <= 1'b0;
      o_last  <= 1'b0;
    end else begin
      o_valid <= stage2_valid_r;
      o_first <= stage2_valid_r && stage2_first_r;
      o_last  <= stage2_valid_r && stage2_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_word <= stage2_word_r;
    for (int lane = 0; lane < LANES; lane++) begin
      group_t bank;
      bank = group_t'(lane) + stage2_rotation_r;
      o_data[lane].i <= renormalize(stage2_data_r[bank].i, shift);
      o_data[lane].q <= renormalize(stage2_data_r[bank].q, shift);
    end
    if (stage2_valid_r && stage2_first_r) begin
      block_shift_r <= shift_r;
      o_tag         <= read_tag_r;
      o_exp         <= base_exp_r + exp_t'(shift_r);
    end
  end

  assign o_busy = read_active_r || stage1_valid_r || stage2_valid_r || o_valid;

  // Assertions

  // A block's reads end before the next block's reads start
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_write |-> !read_active_r || read_count_r == words_mask);

  // A read never meets a write to the same entry
  for (genvar bank = 0; bank < LANES; bank++) begin : g_collision
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && read_active_r |-> write_addr[bank] != read_addr);
  end

  // Output blocks are contiguous
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !o_last |=> o_valid && !o_first);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_last |=> !o_valid || o_first);

endmodule
