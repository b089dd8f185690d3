// Start-of-packet configuration check and despreading coefficients
module tce_ingest_cover
  import tce_pkg::*;
(
    // Only the fields of the packet check are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    o_conflict,
    output despread_t [NSS_MAX-1:0] o_despread
);

  localparam int CP_W = TAP_W + 1;

  // Row s, column n negative when set
  logic        [ NSS_MAX-1:0][NSYM_MAX-1:0]      negative;
  logic        [NSYM_MAX-1:0]                    column_used;
  logic        [    CP_W-1:0]                    cp;
  logic                                          limit_conflict;
  logic                                          orthogonal_conflict;
  logic                                          three_conflict;

  // Pairwise differences over the used columns
  logic        [ NSS_MAX-1:0][ NSS_MAX-1:0][2:0] differ;

  // Three symbols, three streams
  logic        [         2:0][         2:0]      minor_zero;
  logic        [         2:0][         2:0]      minor_negative;
  logic signed [         3:0]                    determinant;
  logic                                          determinant_negative;

  // Three symbols, two streams
  logic                                          pair_negative;

  assign negative = i_cfg.cover_sign;

  always_comb begin
    for (int n = 0; n < NSYM_MAX; n++) begin
      column_used[n] = n <= int'(i_cfg.nsym_m1);
    end
  end

  // Prefix limits
  always_comb begin
    cp = i_cfg.cp_eighth ? CP_W'(8) << i_cfg.n_log : CP_W'(16) << i_cfg.n_log;
    limit_conflict = CP_W'(i_cfg.precursor) > cp || CP_W'(i_cfg.lmin) > cp;
  end

  // Row differences
  always_comb begin
    for (int s = 0; s < NSS_MAX; s++) begin
      for (int t = 0; t < NSS_MAX; t++) begin
        differ[s][t] = '0;
        for (int n = 0; n < NSYM_MAX; n++) begin
          differ[s][t] += {2'b00, (negative[s][n] ^ negative[t][n]) & column_used[n]};
        end
      end
    end
  end

  // Orthogonality for one, two and four symbols
  always_comb begin
    orthogonal_conflict = 1'b0;
    for (int s = 0; s < NSS_MAX; s++) begin
      for (int t = s + 1; t < NSS_MAX; t++) begin
        if (t <= int'(i_cfg.nss_m1) && {differ[s][t], 1'b0} != {1'b0, i_cfg.nsym_m1} + 4'd1) begin
          orthogonal_conflict = 1'b1;
        end
      end
    end
  end

  // No plus-or-minus-one cover of three symbols is orthogonal, so for Nsym = 3
  // we despread with the inverse of the cover. Its entries are cofactors over
  // half the determinant, and every 2 x 2 minor of such a cover is 0 or +-2.
  // Indices are taken cyclically, which gives each cofactor its sign.
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        logic diagonal;
        logic anti;
        diagonal = negative[(i+1)%3][(j+1)%3] ^ negative[(i+2)%3][(j+2)%3];
        anti = negative[(i+1)%3][(j+2)%3] ^ negative[(i+2)%3][(j+1)%3];
        minor_zero[i][j] = diagonal == anti;
        minor_negative[i][j] = diagonal;
      end
    end
  end

  always_comb begin
    determinant = '0;
    for (int j = 0; j < 3; j++) begin
      if (!minor_zero[0][j]) begin
        if (negative[0][j] ^ minor_negative[0][j]) begin
          determinant -= 4'sd2;
        end else begin
          determinant += 4'sd2;
        end
      end
    end
    determinant_negative = determinant < 0;
  end

  // Independence for three symbols
  assign pair_negative = differ[0][1] == 3'd2;

  always_comb begin
    three_conflict = 1'b0;
    if (i_cfg.nss_m1 == 2'd1) begin
      three_conflict = differ[0][1] == 3'd0 || differ[0][1] == 3'd3;
    end else if (i_cfg.nss_m1 == 2'd2) begin
      three_conflict = determinant == 0;
    end
  end

  always_comb begin
    o_conflict = limit_conflict || i_cfg.nss_m1 > i_cfg.nsym_m1;
    if (i_cfg.nsym_m1 == 2'd2) begin
      o_conflict |= three_conflict;
    end else begin
      o_conflict |= orthogonal_conflict;
    end
  end

  // Coefficients
  always_comb begin
    for (int s = 0; s < NSS_MAX; s++) begin
      o_despread[s].scale = SCALE_SHIFT0;
      o_despread[s].coef  = '0;
      if (s <= int'(i_cfg.nss_m1)) begin
        case (i_cfg.nsym_m1)
          2'd0: o_despread[s].scale = SCALE_SHIFT0;
          2'd1: o_despread[s].scale = SCALE_SHIFT1;
          2'd3: o_despread[s].scale = SCALE_SHIFT2;
          default: begin
            case (i_cfg.nss_m1)
              2'd0: o_despread[s].scale = SCALE_THIRD;
              2'd1: o_despread[s].scale = SCALE_SHIFT2;
              default: o_despread[s].scale = SCALE_SHIFT1;
            endcase
          end
        endcase

        for (int n = 0; n < NSYM_MAX; n++) begin
          if (column_used[n]) begin
            o_despread[s].coef[n] = negative[s][n] ? -3'sd1 : 3'sd1;
            if (i_cfg.nsym_m1 == 2'd2 && i_cfg.nss_m1 == 2'd1 && s < 2) begin
              // (3 C[s][n] - a C[1-s][n]) / 2 is C[s][n] or 2 C[s][n]
              if ((pair_negative ^ negative[1-s][n]) != negative[s][n]) begin
                o_despread[s].coef[n] = negative[s][n] ? -3'sd2 : 3'sd2;
              end
            end else if (i_cfg.nsym_m1 == 2'd2 && i_cfg.nss_m1 == 2'd2 && s < 3 && n < 3) begin
              // 2 (C^-1)[n][s] is the cofactor of (s, n) over half the determinant
              if (minor_zero[s][n]) begin
                o_despread[s].coef[n] = 3'sd0;
              end else begin
                o_despread[s].coef[n] =
                    (minor_negative[s][n] ^ determinant_negative) ? -3'sd1 : 3'sd1;
              end
            end
          end
        end
      end
    end
  end

endmodule
