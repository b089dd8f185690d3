// LS read sequencer: one job at a time on the LS port
//
// A launched job reads its N/8 groups from the LS port on consecutive cycles,
// and an interpolating feed first reads the group of its last known tone. The
// slot and excision reads of each group go out later than the LS request, so
// that all the data and the read tag arrive together LS_LATENCY cycles after
// the request.
module tce_refill_reader
  import tce_pkg::*;
  import tce_refill_pkg::*;
#(
    parameter int EXCISION_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [WORD_W:0] i_words,

    // Launches
    input  logic                  i_launch,
    input  logic    [   ID_W-1:0] i_launch_id,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reads need neither the iteration nor the known count of a job.
    input  record_t [LS_JOBS-1:0] i_record,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [   WORD_W:0] o_reads_left,

    // Least-squares port
    output logic              o_ls_req,
    output logic [ ANT_W-1:0] o_ls_ant,
    output logic [       1:0] o_ls_stream,
    output logic [WORD_W-1:0] o_ls_group,

    // Slot reads of the refill feed and the excision pass
    output logic              o_slot_rd0_en,
    output logic [SLOT_W-1:0] o_slot_rd0_slot,
    output logic [WORD_W-1:0] o_slot_rd0_addr,
    output logic              o_slot_rd2_en,
    output logic [SLOT_W-1:0] o_slot_rd2_slot,
    output logic [WORD_W-1:0] o_slot_rd2_addr,

    // Excision state reads
    output logic       o_exc_rd_en,
    output logic [6:0] o_exc_rd_addr,

    // Tag of the word whose data arrive now
    output read_tag_t o_arrive
);

  localparam int READ_DELAY = LS_LATENCY;
  localparam int SIDE_READ_STAGE = LS_LATENCY - SLOT_RD_LATENCY;

  // Slot and excision read requests, which go out later than the LS request
  typedef struct packed {
    logic slot0_en;
    logic slot2_en;
    logic exc_en;
    logic [SLOT_W-1:0] slot;
    logic [LINK_W-1:0] link;
    logic [WORD_W-1:0] group;
  } side_read_t;

  logic launch_interp;
  logic [WORD_W-1:0] launch_last_group;
  logic [ANT_W-1:0] launch_ant;
  logic [1:0] launch_stream;

  logic read_active_r;
  logic [ID_W-1:0] read_id_r;
  logic read_pre_r;
  logic [WORD_W-1:0] read_group_r;
  logic [WORD_W:0] read_left_r;
  logic [ANT_W-1:0] read_ant_r;
  logic [1:0] read_stream_r;
  logic read_excise;
  logic read_interp;
  logic read_use_excised;
  logic [2:0] read_last_lane;
  logic [SLOT_W-1:0] read_slot;
  logic [LINK_W-1:0] read_link;
  read_tag_t read_tag;
  read_tag_t delay_r[1:READ_DELAY];
  side_read_t side_read;
  side_read_t side_r[1:SIDE_READ_STAGE];

  assign launch_interp = i_record[i_launch_id].interp;
  assign launch_last_group = i_record[i_launch_id].last_known[TONE_W-1:3];
  assign launch_ant = i_record[i_launch_id].ant;
  assign launch_stream = i_record[i_launch_id].stream;

  // Group sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_active_r <= 1'b0;
      read_id_r <= '0;
      read_pre_r <= 1'b0;
      read_group_r <= '0;
      read_left_r <= '0;
    end else if (i_launch) begin
      read_active_r <= 1'b1;
      read_id_r <= i_launch_id;
      read_pre_r <= launch_interp;
      read_group_r <= launch_interp ? launch_last_group : '0;
      read_left_r <= i_words + (WORD_W + 1)'(launch_interp);
    end else if (read_active_r) begin
      read_pre_r   <= 1'b0;
      read_group_r <= read_pre_r ? '0 : read_group_r + WORD_W'(1);
      read_left_r  <= read_left_r - (WORD_W + 1)'(1);
      if (read_left_r == (WORD_W + 1)'(1)) begin
        read_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      read_ant_r <= launch_ant;
      read_stream_r <= launch_stream;
    end
  end

  assign o_reads_left = read_active_r ? read_left_r : '0;

  assign o_ls_req = read_active_r;
  assign o_ls_ant = read_ant_r;
  assign o_ls_stream = read_stream_r;
  assign o_ls_group = read_group_r;

  // Read tags follow the request until the data arrives
  assign read_excise = i_record[read_id_r].excise;
  assign read_interp = i_record[read_id_r].interp;
  assign read_use_excised = i_record[read_id_r].use_excised;
  assign read_last_lane = i_record[read_id_r].last_known[2:0];
  assign read_slot = i_record[read_id_r].slot;
  assign read_link = i_record[read_id_r].link;

  always_comb begin
    read_tag = '{
        valid: read_active_r,
        excise: read_excise,
        interp: read_interp,
        pre: read_pre_r,
        pre_lane: read_last_lane,
        id: read_id_r,
        group: read_group_r,
        first: !read_pre_r && read_group_r == '0,
        last: !read_pre_r && read_left_r == (WORD_W + 1)'(1),
        exc_en: read_active_r && read_use_excised && !read_pre_r
    };
    side_read = '{
        slot0_en: read_active_r && !read_excise && !read_interp,
        slot2_en: read_active_r && EXCISION_EN != 0 && read_excise,
        exc_en: read_active_r && read_use_excised && !read_pre_r,
        slot: read_slot,
        link: read_link,
        group: read_group_r
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= READ_DELAY; stage++) begin
        delay_r[stage] <= '0;
      end
    end else begin
      delay_r[1] <= read_tag;
      for (int stage = 2; stage <= READ_DELAY; stage++) begin
        delay_r[stage] <= delay_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= SIDE_READ_STAGE; stage++) begin
        side_r[stage] <= '0;
      end
    end else begin
      side_r[1] <= side_read;
      for (int stage = 2; stage <= SIDE_READ_STAGE; stage++) begin
        side_r[stage] <= side_r[stage-1];
      end
    end
  end

  assign o_arrive = delay_r[READ_DELAY];

  // Slot and excision reads go out later, so all data arrive together.
  assign o_slot_rd0_en = side_r[SIDE_READ_STAGE].slot0_en;
  assign o_slot_rd0_slot = side_r[SIDE_READ_STAGE].slot;
  assign o_slot_rd0_addr = side_r[SIDE_READ_STAGE].group;
  assign o_slot_rd2_en = side_r[SIDE_READ_STAGE].slot2_en;
  assign o_slot_rd2_slot = side_r[SIDE_READ_STAGE].slot;
  assign o_slot_rd2_addr = side_r[SIDE_READ_STAGE].group;
  assign o_exc_rd_en = side_r[SIDE_READ_STAGE].exc_en;
  assign o_exc_rd_addr = {side_r[SIDE_READ_STAGE].link, side_r[SIDE_READ_STAGE].group[5:3]};

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch |-> !read_active_r || read_left_r == (WORD_W + 1)'(1));

  // Slot and excision reads share one issue stage
  if (EXC_RD_LATENCY != SLOT_RD_LATENCY || SLOT_RD_LATENCY > LS_LATENCY) begin : g_latency_check
    $error("tce_refill_reader: slot and excision reads must have one latency, below LS_LATENCY");
  end

endmodule
