// Layout of the detector's neighbour test with the window of one antenna
//
// Every lane of the kept stage is driven, so the window entries, the
// four-tone sums either side, Pnear and Nnear, the GAMMA Pnear and
// Ptone Nnear products and the neighbour compare of all eight middle tones
// stay at full width and depth. Two inputs are tied to cut repetition:
//
// The tag's antenna is 0, so the windows of antennas 1 to 3 are never written
// and synthesis removes them with the antenna selects of the window, Nkept,
// GAMMA Pkept and the live bit.
//
// Nkept is 1, so Ptone Nkept is Ptone itself and the eight multipliers of
// the mean test go, and its compare with GAMMA Pkept narrows to the width of
// Ptone. Lane 7 of that product and compare is laid out whole by
// tce_layout_detect.
module tce_layout_near
  import tce_pkg::*;
  import tce_ingest_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input scan_tag_t               i_tag,
    input tone_power_t [LANES-1:0] i_power,
    input logic        [LANES-1:0] i_kept,
    input logic        [LANES-1:0] i_known,

    input logic [     GAMMA_W-1:0] i_gamma,
    input logic [GAMMA_KEPT_W-1:0] i_gamma_kept,
    input logic                    i_kept_live,

    output scan_tag_t             o_tag,
    output logic      [LANES-1:0] o_known,
    output logic      [LANES-1:0] o_raised
);

  scan_tag_t tag;
  logic [NRX_MAX-1:0][COUNT_W-1:0] kept_count;
  logic [NRX_MAX-1:0][GAMMA_KEPT_W-1:0] gamma_kept;
  logic [NRX_MAX-1:0] kept_live;

  always_comb begin
    tag = i_tag;
    tag.ant = '0;
    kept_count = '0;
    kept_count[0] = COUNT_W'(1);
    gamma_kept = '0;
    gamma_kept[0] = i_gamma_kept;
    kept_live = '0;
    kept_live[0] = i_kept_live;
  end

  tce_ingest_detect_near u_near (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tag       (tag),
      .i_power     (i_power),
      .i_kept      (i_kept),
      .i_known     (i_known),
      .i_gamma     (i_gamma),
      .i_kept_count(kept_count),
      .i_gamma_kept(gamma_kept),
      .i_kept_live (kept_live),
      .o_tag       (o_tag),
      .o_known     (o_known),
      .o_raised    (o_raised)
  );

endmodule
