// Antenna maximum A(r) of every bank record at most 2048, bound into tce_ingest
module tce_tb_ingest_max
  import tce_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input ingest_meta_t [NUM_BANKS-1:0] i_meta
);

  localparam int A_MAX = 1 << (IN_W - 1);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar a = 0; a < NRX_MAX; a++) begin : g_antenna
      a_antenna_max :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_meta[b].max_raw[a]) <= A_MAX);
    end
  end

endmodule

`ifndef TCE_NETLIST
bind tce_ingest tce_tb_ingest_max #(
    .NUM_BANKS(NUM_BANKS)
) u_tb_ingest_max (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_meta (o_meta)
);
`endif
