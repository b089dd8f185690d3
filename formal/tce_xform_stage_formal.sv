// Formal harness for one engine stage against its delay model
//
// The stage and tce_xform_delay_model get the same free valid bits, tags and
// samples. The stage must return each valid bit and, with a valid bit, the
// tag exactly as the model does. The lemmas tie every valid and tag register
// of the stage, and every entry of its tag delay line, to the model's line,
// so the induction closes at depth 1. The stage's own assertions cannot be
// read with it, so the check module asserts the two results.
module tce_xform_stage_formal
  import tce_pkg::*;
  import tce_xform_pkg::*;
#(
    // 0: delay-feedback stage of span DIST, 1: lane twiddle, 2: cross twiddle,
    // 3: cross-lane butterfly
    parameter int KIND = 0,
    parameter int DIST = 32
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_valid,
    input  elem_tag_t i_tag,
    input  xword_t    i_data,
    output logic      o_lemma_ok,
    output logic      o_contract_ok
);

  localparam int KIND_SDF = 0;
  localparam int KIND_LANE_TWIDDLE = 1;
  localparam int KIND_CROSS_TWIDDLE = 2;
  localparam int KIND_CROSS = 3;
  localparam int LATENCY = KIND == KIND_SDF ? DIST + 1 : KIND == KIND_CROSS ? 8 : 3;

  logic      stage_valid;
  elem_tag_t stage_tag;
  logic      model_valid;
  elem_tag_t model_tag;

  if (KIND == KIND_SDF) begin : g_sdf
    tce_xform_sdf #(
        .DIST (DIST),
        .STAGE(STAGE_D1 - $clog2(DIST))
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_tag  (i_tag),
        .i_data (i_data),
        .o_valid(stage_valid),
        .o_tag  (stage_tag),
        .o_data ()
    );
  end else if (KIND == KIND_CROSS) begin : g_cross
    logic [WORD_W-1:0] pos;

    tce_xform_cross u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_tag  (i_tag),
        .i_data (i_data),
        .o_valid(stage_valid),
        .o_pos  (pos),
        .o_data ()
    );

    // Only the word position leaves the butterfly
    always_comb begin
      stage_tag = model_tag;
      stage_tag.pos = pos;
    end
  end else begin : g_rotate
    tce_xform_rotate #(
        .CROSS(KIND == KIND_CROSS_TWIDDLE)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_tag  (i_tag),
        .i_data (i_data),
        .o_valid(stage_valid),
        .o_tag  (stage_tag),
        .o_data ()
    );
  end

  tce_xform_delay_model #(
      .LATENCY(LATENCY)
  ) u_model (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_tag  (i_tag),
      .o_valid(model_valid),
      .o_tag  (model_tag)
  );

  // Contract
  assign o_contract_ok = stage_valid == model_valid && (!model_valid || stage_tag == model_tag);

  // Lemmas. Entry k of the model's line holds the input of k + 1 cycles ago.
  logic      [LATENCY-1:0] line_valid;
  elem_tag_t [LATENCY-1:0] line_tag;

  assign line_valid = u_model.valid_line_r;
  assign line_tag   = u_model.tag_line_r;

  function automatic logic tag_at(input int k, input elem_tag_t tag);
    return !line_valid[k] || tag == line_tag[k];
  endfunction

  if (KIND == KIND_SDF) begin : g_sdf_lemmas
    localparam int LOG_DIST = $clog2(DIST);
    localparam bit USE_W8 = (DIST >> ((DIST >= 8) ? 3 : 0)) == 4;
    localparam int STORE_LATENCY = USE_W8 ? DIST - 3 : DIST;
    logic line_ok;
    logic store_ok;
    logic turn_ok;

    assign line_ok = g_sdf.u_stage.valid_sr == line_valid[DIST-1:0];

    if (DIST >= 16) begin : g_rf
      localparam int READ_AHEAD = STORE_LATENCY - 2;

      always_comb begin
        store_ok = tag_at(READ_AHEAD, elem_tag_t'(g_sdf.u_stage.g_rf.u_tag_line.o_rdata)) &&
            tag_at(READ_AHEAD + 1, g_sdf.u_stage.g_rf.store_tag_r);
        for (int k = 0; k < DIST; k++) begin
          logic [LOG_DIST-1:0] address;
          address = g_sdf.u_stage.g_rf.count_r - LOG_DIST'(k + 1);
          if (!tag_at(k, elem_tag_t'(g_sdf.u_stage.g_rf.u_tag_line.mem[address]))) begin
            store_ok = 1'b0;
          end
        end
      end
    end else begin : g_flops
      always_comb begin
        store_ok = 1'b1;
        for (int k = 0; k < STORE_LATENCY; k++) begin
          if (!tag_at(k, g_sdf.u_stage.g_flops.store_tag_sr[k])) store_ok = 1'b0;
        end
      end
    end

    if (USE_W8) begin : g_w8
      always_comb begin
        turn_ok = 1'b1;
        for (int m = 0; m < 3; m++) begin
          if (!tag_at(STORE_LATENCY + m, g_sdf.u_stage.g_w8.tag_sr[m])) turn_ok = 1'b0;
        end
      end
    end else begin : g_no_w8
      assign turn_ok = 1'b1;
    end

    assign o_lemma_ok = line_ok && store_ok && turn_ok;
  end else if (KIND == KIND_CROSS) begin : g_cross_lemmas
    always_comb begin
      o_lemma_ok = g_cross.u_stage.valid_sr == line_valid;
      for (int k = 0; k < LATENCY; k++) begin
        if (!tag_at(k, g_cross.u_stage.tag_sr[k])) o_lemma_ok = 1'b0;
      end
    end
  end else begin : g_rotate_lemmas
    always_comb begin
      o_lemma_ok = g_rotate.u_stage.valid_r == line_valid;
      for (int k = 0; k < LATENCY; k++) begin
        if (!tag_at(k, g_rotate.u_stage.tag_r[k])) o_lemma_ok = 1'b0;
      end
    end
  end

endmodule
