// Output monitor and scoreboard against the model's expected packets
/* verilator lint_off PROCASSINIT */
// Testbench state takes its declared start value before any process runs.
module tce_tb_scoreboard
  import tce_pkg::*;
  import tce_tb_pkg::*;
(
    input logic                 i_clk,
    input logic [         63:0] i_cycle,
    input logic                 i_rst_n,
    input logic                 i_tvalid,
    input logic                 i_tready,
    input logic [M_TDATA_W-1:0] i_tdata,
    input logic [M_TUSER_W-1:0] i_tuser,
    input logic                 i_tlast
);

  localparam int MESSAGE_LIMIT = 20;

  // Detector marks of an expected packet, from the model
  localparam int MARK_DETECTED = 0;
  localparam int MARK_SHARED = 1;
  localparam int MARK_SATURATED = 2;
  localparam int MARK_NO_TONES = 3;
  localparam int MARKS = 4;

  /* verilator lint_off UNDRIVEN */
  // Lint reports the sampled copies of clocking inputs as undriven.
  clocking cb @(posedge i_clk);
    input i_cycle;
    input i_rst_n;
    input i_tvalid;
    input i_tready;
    input i_tdata;
    input i_tuser;
    input i_tlast;
  endclocking
  /* verilator lint_on UNDRIVEN */

  // Expected packets, beats stored flat
  bit                          packet_required      [$];
  int                          packet_reset         [$];
  int                          packet_first         [$];
  int                          packet_length        [$];
  logic        [    MARKS-1:0] packet_marks         [$];
  logic        [M_TUSER_W-1:0] beat_tuser           [$];
  logic                        beat_tlast           [$];
  logic        [M_TDATA_W-1:0] beat_tdata           [$];
  int                          last_required = -1;

  // Receive state
  int                          next_packet = 0;
  int                          current_packet = -1;
  bit                          in_packet = 1'b0;
  int                          beat_index = 0;
  bit                          packet_clean = 1'b0;
  logic        [    MARKS-1:0] matched_marks = '0;
  bit                          pending = 1'b0;
  int unsigned                 resets_due = 0;
  int unsigned                 resets_seen = 0;
  int unsigned                 packets_received = 0;
  int unsigned                 beats_received = 0;
  logic        [         63:0] header_cycles        [$];

  int unsigned                 passed = 0;
  int unsigned                 failed = 0;
  int unsigned                 messages = 0;
  int                          dump_fd = 0;

  // Marks named after the kind on a PKT line
  function automatic bit parse_marks(input string line, input int first,
                                     output logic [MARKS-1:0] marks);
    string name;
    marks = '0;
    for (int index = first; index < field_count(line); index++) begin
      name = field(line, index);
      case (name)
        "detected": marks[MARK_DETECTED] = 1'b1;
        "shared": marks[MARK_SHARED] = 1'b1;
        "saturated": marks[MARK_SATURATED] = 1'b1;
        "no_tones": marks[MARK_NO_TONES] = 1'b1;
        default: return 1'b0;
      endcase
    end
    return 1'b1;
  endfunction

  task automatic load(input string path, output bit ok);
    int    fd;
    int    line_number;
    int    fields;
    bit    open;
    string line;
    string word;
    string kind;
    string reset_text;
    int reset;
    int first_mark;
    logic [MARKS-1:0] marks;
    string tuser_text;
    string tlast_text;
    string tdata_text;
    logic [M_TUSER_W-1:0] tuser;
    logic [M_TDATA_W-1:0] tdata;

    ok = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return;
    end

    line_number = 0;
    open = 1'b0;
    while (next_line(
        fd, line_number, line, word
    )) begin

      if (word == "PKT") begin
        fields = $sscanf(line, "%*s %s", kind);
        reset = 0;
        first_mark = 2;
        if (kind == "OPTIONAL") begin
          reset_text = field(line, 2);
          if ($sscanf(
                  reset_text, "%d", reset
              ) == 1 && reset > 0 && $sformatf(
                  "%0d", reset
              ) == reset_text)
            first_mark = 3;
          else reset = 0;
        end
        if (open || fields != 1 || !parse_marks(
                line, first_mark, marks
            ) || (kind != "REQUIRED" && kind != "OPTIONAL") ||
                (kind == "OPTIONAL" && reset == 0)) begin
          $display("FAIL %s:%0d: cannot parse '%s'", path, line_number, line);
          $fclose(fd);
          return;
        end
        open = 1'b1;
        packet_required.push_back(kind == "REQUIRED");
        packet_reset.push_back(reset);
        packet_first.push_back(beat_tuser.size());
        packet_length.push_back(0);
        packet_marks.push_back(marks);

      end else if (word == "ENDPKT") begin
        if (!open || line != "ENDPKT" || packet_length[$] == 0) begin
          $display("FAIL %s:%0d: cannot parse '%s'", path, line_number, line);
          $fclose(fd);
          return;
        end
        open = 1'b0;

      end else begin
        fields = $sscanf(line, "%s %s %s", tuser_text, tlast_text, tdata_text);
        if (!open || fields != 3 || field_count(
                line
            ) != 3 || !is_hex(
                tuser_text, M_TUSER_W / 4
            ) || (tlast_text != "0" && tlast_text != "1") || !is_hex(
                tdata_text, M_TDATA_W / 4
            )) begin
          $display("FAIL %s:%0d: cannot parse '%s'", path, line_number, line);
          $fclose(fd);
          return;
        end
        void'($sscanf(tuser_text, "%h", tuser));
        void'($sscanf(tdata_text, "%h", tdata));
        beat_tuser.push_back(tuser);
        beat_tlast.push_back(tlast_text == "1");
        beat_tdata.push_back(tdata);
        packet_length[$]++;
      end
    end
    $fclose(fd);

    if (open) begin
      $display("FAIL %s: last packet has no ENDPKT", path);
      return;
    end
    foreach (packet_required[p]) if (packet_required[p]) last_required = p;
    ok = 1'b1;
  endtask

  task automatic open_dump(input string path);
    dump_fd = $fopen(path, "w");
    if (dump_fd == 0) begin
      $display("FAIL cannot open dump file %s", path);
      failed++;
    end
  endtask

  function automatic void close_dump();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endfunction

  function automatic void fail(input string text);
    failed++;
    messages++;
    if (messages <= MESSAGE_LIMIT) $display("FAIL %s", text);
    else if (messages == MESSAGE_LIMIT + 1)
      $display("FAIL ... further output mismatches not shown");
  endfunction

  function automatic bit all_required_received();
    if (next_packet <= last_required) return 1'b0;
    return !(in_packet && current_packet == last_required);
  endfunction

  // Required packets never seen count as failed checks
  function automatic void report_missing();
    if (in_packet && current_packet >= 0 && packet_required[current_packet])
      fail($sformatf("packet %0d incomplete after %0d beats", current_packet, beat_index));
    for (int p = next_packet; p <= last_required; p++)
    if (packet_required[p]) fail($sformatf("required packet %0d never received", p));
  endfunction

  function automatic void take_beat(input logic [M_TUSER_W-1:0] tuser, input logic tlast,
                                    input logic [M_TDATA_W-1:0] tdata, input logic [63:0] cycle);
    int index;

    // Start of a packet
    if (!in_packet) begin
      in_packet = 1'b1;
      beat_index = 0;
      packet_clean = 1'b1;
      if (next_packet < packet_required.size()) begin
        current_packet = next_packet;
        next_packet++;
      end else begin
        current_packet = -1;
      end
      if (dump_fd != 0) $fdisplay(dump_fd, "PKT");
    end

    if (dump_fd != 0) $fdisplay(dump_fd, "%h %0d %h", tuser, tlast, tdata);
    beats_received++;

    // Compare
    if (current_packet < 0) begin
      fail($sformatf(
           "cycle %0d: unexpected beat %0d of packet %0d: %h %0d %h",
           cycle,
           beat_index,
           packets_received,
           tuser,
           tlast,
           tdata
           ));
    end else if (beat_index >= packet_length[current_packet]) begin
      fail($sformatf(
           "cycle %0d: packet %0d beat %0d beyond its %0d beats: %h %0d %h",
           cycle,
           current_packet,
           beat_index,
           packet_length[current_packet],
           tuser,
           tlast,
           tdata
           ));
    end else begin
      index = packet_first[current_packet] + beat_index;
      if (beat_tuser[index] == tuser && beat_tlast[index] == tlast && beat_tdata[index] == tdata)
        passed++;
      else begin
        packet_clean = 1'b0;
        fail($sformatf(
             "cycle %0d: packet %0d beat %0d\n  expected %h %0d %h\n  received %h %0d %h",
             cycle,
             current_packet,
             beat_index,
             beat_tuser[index],
             beat_tlast[index],
             beat_tdata[index],
             tuser,
             tlast,
             tdata
             ));
      end
    end
    if (current_packet < 0 || beat_index >= packet_length[current_packet]) packet_clean = 1'b0;
    beat_index++;

    // End of packet
    if (tlast) begin
      if (current_packet >= 0 && beat_index < packet_length[current_packet])
        fail($sformatf(
             "packet %0d ended after %0d of %0d beats",
             current_packet,
             beat_index,
             packet_length[current_packet]
             ));
      if (current_packet >= 0 && packet_clean && beat_index == packet_length[current_packet])
        matched_marks = packet_marks[current_packet];
      in_packet = 1'b0;
      packets_received++;
      if (dump_fd != 0) $fdisplay(dump_fd, "ENDPKT");
    end
  endfunction

  // A reset discards the packet in progress
  function automatic void cut_packet();
    if (current_packet >= 0 && packet_required[current_packet])
      fail($sformatf("required packet %0d cut by reset after %0d beats", current_packet, beat_index
           ));
    else $display("NOTE packet cut by reset after %0d beats", beat_index);
    if (dump_fd != 0) $fdisplay(dump_fd, "ENDPKT CUT");
    in_packet = 1'b0;
  endfunction

  // Called by the script player as it starts each reset of the script
  function automatic void script_reset();
    resets_due++;
  endfunction

  // A packet that the model marked optional at a reset and that had not left
  // whole by the first reset edge is lost, so it leaves the expected queue
  // here. Required packets are never dropped, and a required packet still
  // missing ahead of the reset's own optional packets fails.
  function automatic void drop_lost(input int reset);
    while (next_packet < packet_required.size() && !packet_required[next_packet] &&
           packet_reset[next_packet] == reset) begin
      $display("NOTE optional packet %0d lost to reset %0d", next_packet, reset);
      next_packet++;
    end
    for (int p = next_packet; p < packet_required.size(); p++)
    if (!packet_required[p] && packet_reset[p] == reset) begin
      fail($sformatf("required packet %0d not received before reset %0d", next_packet, reset));
      break;
    end
  endfunction

  // Monitor
  always @(cb) begin
    matched_marks = '0;
    if (!cb.i_rst_n) begin
      if (in_packet) cut_packet();
      pending = 1'b0;
      while (resets_due > 0) begin
        resets_due--;
        resets_seen++;
        drop_lost(resets_seen);
      end
    end else begin
      if (cb.i_tvalid && !pending && cb.i_tuser[0] && cb.i_tuser[3:1] == 3'd0)
        header_cycles.push_back(cb.i_cycle);
      pending = cb.i_tvalid && !cb.i_tready;
      if (cb.i_tvalid && cb.i_tready) take_beat(cb.i_tuser, cb.i_tlast, cb.i_tdata, cb.i_cycle);
    end
  end

  // Detector cover points. The counts are seen on header beat 1, and the
  // marks come from the model on a packet whose every beat matched.
  logic header1;
  logic any_flag_count;
  logic flag_count_full;

  assign header1 = i_tvalid && i_tready && i_tuser[0] && i_tuser[3:1] == 3'd1;

  always_comb begin
    any_flag_count  = 1'b0;
    flag_count_full = 1'b0;
    for (int antenna = 0; antenna < 4; antenna++) begin
      any_flag_count |= i_tdata[32*antenna+24+:8] != 8'd0;
      flag_count_full |= i_tdata[32*antenna+24+:8] == 8'd255;
    end
  end

  c_detector_flag_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header1 && any_flag_count);
  c_detector_flag_count_255 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header1 && flag_count_full);
  c_detector_ran :
  cover property (@(posedge i_clk) matched_marks[MARK_DETECTED]);
  c_detector_shared_flag :
  cover property (@(posedge i_clk) matched_marks[MARK_SHARED]);
  c_detector_count_saturated :
  cover property (@(posedge i_clk) matched_marks[MARK_SATURATED]);
  c_detector_no_tones :
  cover property (@(posedge i_clk) matched_marks[MARK_NO_TONES]);

endmodule
