// Least-squares read port over the raw planes of the PROCESS bank
module tce_ingest_ls
  import tce_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Request
    input logic              i_req,
    input logic [ ANT_W-1:0] i_ant,
    input logic [       1:0] i_stream,
    input logic [WORD_W-1:0] i_group,

    // PROCESS bank
    input despread_t [NSS_MAX-1:0] i_despread,
    input logic      [        1:0] i_nsym_m1,

    // Raw planes
    output logic                     o_raw_re,
    output logic      [         7:0] o_raw_raddr,
    input  raw_word_t [NSYM_MAX-1:0] i_raw_rdata,

    // Result
    output logic                 o_valid,
    output ls_word_t             o_value,
    output logic     [LANES-1:0] o_known
);

  localparam int SUM_W = 16;

  typedef logic signed [SUM_W-1:0] sum_t;

  // Request pipeline
  logic            [RAW_RD_LATENCY:1]      req_r;
  logic            [RAW_RD_LATENCY:1][1:0] stream_r;

  // Despread sums
  logic                                    sum_valid_r;
  despread_scale_e                         sum_scale_r;
  sum_t            [       LANES-1:0]      sum_i_nxt;
  sum_t            [       LANES-1:0]      sum_q_nxt;
  sum_t            [       LANES-1:0]      sum_i_r;
  sum_t            [       LANES-1:0]      sum_q_r;
  logic            [       LANES-1:0]      known_nxt;
  logic            [       LANES-1:0]      known_r;
  despread_t                               despread;

  // Scaled output
  logic                                    value_valid_r;
  ls_word_t                                value_nxt;
  ls_word_t                                value_r;
  logic            [       LANES-1:0]      value_known_r;

  function automatic sum_t weigh(input logic signed [RAW_W-1:0] sample, input coef_t coef);
    sum_t term;
    term = SUM_W'(sample);
    case (coef)
      3'sd1:   return term;
      -3'sd1:  return -term;
      3'sd2:   return term <<< 1;
      -3'sd2:  return -(term <<< 1);
      default: return '0;
    endcase
  endfunction

  assign o_raw_re    = i_req;
  assign o_raw_raddr = {i_ant, i_group};

  // Request pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
    end else begin
      req_r <= {req_r[RAW_RD_LATENCY-1:1], i_req};
    end
  end

  always_ff @(posedge i_clk) begin
    stream_r <= {stream_r[RAW_RD_LATENCY-1:1], i_stream};
  end

  // Despread
  assign despread = i_despread[stream_r[RAW_RD_LATENCY]];

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      sum_i_nxt[j] = '0;
      sum_q_nxt[j] = '0;
      known_nxt[j] = 1'b1;
      for (int n = 0; n < NSYM_MAX; n++) begin
        sum_i_nxt[j] += weigh(i_raw_rdata[n][j].i, despread.coef[n]);
        sum_q_nxt[j] += weigh(i_raw_rdata[n][j].q, despread.coef[n]);
        if (n <= int'(i_nsym_m1) && i_raw_rdata[n][j].unknown) begin
          known_nxt[j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= req_r[RAW_RD_LATENCY];
    end
  end

  always_ff @(posedge i_clk) begin
    sum_i_r     <= sum_i_nxt;
    sum_q_r     <= sum_q_nxt;
    known_r     <= known_nxt;
    sum_scale_r <= despread.scale;
  end

  // Scale to 16 fraction bits
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      case (sum_scale_r)
        SCALE_SHIFT0: begin
          value_nxt[j].i = ls_value_t'(sum_i_r[j]) <<< 16;
          value_nxt[j].q = ls_value_t'(sum_q_r[j]) <<< 16;
        end
        SCALE_SHIFT1: begin
          value_nxt[j].i = ls_value_t'(sum_i_r[j]) <<< 15;
          value_nxt[j].q = ls_value_t'(sum_q_r[j]) <<< 15;
        end
        SCALE_SHIFT2: begin
          value_nxt[j].i = ls_value_t'(sum_i_r[j]) <<< 14;
          value_nxt[j].q = ls_value_t'(sum_q_r[j]) <<< 14;
        end
        default: begin
          value_nxt[j].i = ls_value_t'(sum_i_r[j]) * 32'sd21845;
          value_nxt[j].q = ls_value_t'(sum_q_r[j]) * 32'sd21845;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_valid_r <= 1'b0;
    end else begin
      value_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    value_r       <= value_nxt;
    value_known_r <= known_r;
  end

  assign o_valid = value_valid_r;
  assign o_value = value_r;
  assign o_known = value_known_r;

  // Assertions
  localparam int LS_STAGES = LS_LATENCY - RAW_RD_LATENCY;

  initial begin
    assert (LS_STAGES == 2)
    else $error("tce_ingest_ls: two stages after the raw read");
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req |-> ##LS_LATENCY o_valid);

  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_req, LS_LATENCY));

endmodule
