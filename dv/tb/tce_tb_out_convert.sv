// Output conversion checks bound into tce_out
//
// Each sample the tone select takes from the estimate memory is followed to
// the round stage, two cycles later, and must leave there as the output
// conversion of the interface specification, with its own link's exponent and
// the packet's OUT_SCALE. The saturated samples of a packet's data beats are
// counted here and must match the count the output reports at its TLAST.
module tce_tb_out_convert
  import tce_pkg::*;
  import tce_tb_convert_pkg::*;
#(
    localparam int LANE_W = $clog2(LANES)
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_start,
    input logic                         i_select_valid,
    input logic                         i_select_header,
    input logic         [          1:0] i_select_beat,
    input logic         [   LANE_W-1:0] i_select_lane,
    input word_t        [          3:0] i_est_rd_data,
    input logic         [          4:0] i_links,
    input link_result_t [    LINKS-1:0] i_link_result,
    input scale_t                       i_out_scale,
    input logic                         i_round_valid,
    input logic                         i_round_header,
    input logic         [M_TDATA_W-1:0] i_round_data,
    input logic                         i_pkt_done,
    input logic         [         15:0] i_pkt_out_sat
);

  localparam int LINKS_PER_BEAT = 4;
  localparam int DELAY = 2;

  // Expected round stage output of the beat at the tone select
  logic [M_TDATA_W-1:0] select_data;
  logic [2:0] select_saturated;

  always_comb begin
    select_data = '0;
    select_saturated = '0;
    for (int i = 0; i < LINKS_PER_BEAT; i++) begin
      int unsigned link;
      cplx_t sample;
      logic [MANT_W:0] out_i;
      logic [MANT_W:0] out_q;
      link   = 4 * int'(i_select_beat) + i;
      sample = i_est_rd_data[i][i_select_lane];
      out_i  = convert(sample.i, i_link_result[link].exponent, i_out_scale);
      out_q  = convert(sample.q, i_link_result[link].exponent, i_out_scale);
      if (5'(link) < i_links && !i_link_result[link].flags.no_tones) begin
        select_data[32*i+:32] = {out_q[MANT_W-1:0], out_i[MANT_W-1:0]};
        select_saturated += 3'(out_i[MANT_W] || out_q[MANT_W]);
      end
    end
  end

  logic [DELAY-1:0] check_r;
  logic [DELAY-1:0][M_TDATA_W-1:0] expect_data_r;
  logic [DELAY-1:0][2:0] expect_saturated_r;
  logic [15:0] saturated_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= '0;
    end else begin
      check_r <= {check_r[DELAY-2:0], i_select_valid && !i_select_header};
    end
    expect_data_r <= {expect_data_r[DELAY-2:0], select_data};
    expect_saturated_r <= {expect_saturated_r[DELAY-2:0], select_saturated};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      saturated_r <= '0;
    end else if (check_r[DELAY-1]) begin
      saturated_r <= saturated_r + 16'(expect_saturated_r[DELAY-1]);
    end
  end

  a_out_convert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_r[DELAY-1] |-> i_round_valid && !i_round_header
      && i_round_data == expect_data_r[DELAY-1]);

  a_out_sat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pkt_done |-> i_pkt_out_sat == saturated_r);

endmodule

`ifndef TCE_NETLIST
bind tce_out tce_tb_out_convert u_tb_out_convert (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (start_r),
    .i_select_valid (select_beat.valid),
    .i_select_header(select_beat.header),
    .i_select_beat  (select_beat.index[1:0]),
    .i_select_lane  (select_beat.tone[LANE_W-1:0]),
    .i_est_rd_data  (i_est_rd_data),
    .i_links        (links_r),
    .i_link_result  (link_result),
    .i_out_scale    (cfg.out_scale),
    .i_round_valid  (wide_beat_r.valid),
    .i_round_header (wide_beat_r.header),
    .i_round_data   (data_beat),
    .i_pkt_done     (o_pkt_done),
    .i_pkt_out_sat  (o_pkt_out_sat)
);
`endif
