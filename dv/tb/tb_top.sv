// Top-level testbench that runs one case's script against its expected packets
/* verilator lint_off PROCASSINIT */
// Testbench state takes its declared start value before any process runs.
module tb_top;
  import tce_pkg::*;
  import tce_tb_pkg::*;

  parameter int EXCISION_EN = 1;
  parameter int NUM_BANKS = 2;

  // Clock, reset and cycle count
  logic clk;
  logic rst_n = 1'b0;
  logic [63:0] cycle;

  tce_tb_clock u_clock (
      .o_clk  (clk),
      .o_cycle(cycle)
  );

  // Buses
  logic                  s_tvalid;
  logic [ S_TDATA_W-1:0] s_tdata;
  logic [ S_TUSER_W-1:0] s_tuser;
  logic                  s_tlast;
  logic                  s_tready;
  logic                  m_tvalid;
  logic [ M_TDATA_W-1:0] m_tdata;
  logic [ M_TUSER_W-1:0] m_tuser;
  logic                  m_tlast;
  logic                  m_tready;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  /* verilator lint_off UNDRIVEN */
  // Lint reports the sampled copies of clocking inputs as undriven.
  clocking cb @(posedge clk);
    input cycle;
    input irq;
    input m_tvalid;
    input m_tlast;
    input m_tready;
    input prdata;
    input pslverr;
  endclocking
  /* verilator lint_on UNDRIVEN */

  // The synthesized netlist is the default build and has no parameters
`ifdef TCE_NETLIST
  tce_top u_dut (
      `include "tce_tb_dut_ports.svh"
  );
`else
  tce_top #(
      .EXCISION_EN(EXCISION_EN),
      .NUM_BANKS  (NUM_BANKS)
  ) u_dut (
      `include "tce_tb_dut_ports.svh"
  );
`endif

  // The netlist has no parameters, so the bound checkers take the bank count
  // from the width of bank_state.
  bind tce_top tce_tb_sva #(
      .NUM_BANKS($bits(bank_state) / $bits(tce_pkg::bank_state_e))
  ) u_tb_sva (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s_axis_tvalid(i_s_axis_tvalid),
      .i_s_axis_tdata (i_s_axis_tdata),
      .i_s_axis_tuser (i_s_axis_tuser),
      .i_s_axis_tlast (i_s_axis_tlast),
      .o_s_axis_tready(o_s_axis_tready),
      .o_m_axis_tvalid(o_m_axis_tvalid),
      .o_m_axis_tdata (o_m_axis_tdata),
      .o_m_axis_tuser (o_m_axis_tuser),
      .o_m_axis_tlast (o_m_axis_tlast),
      .i_m_axis_tready(i_m_axis_tready),
      .i_apb_psel     (i_apb_psel),
      .i_apb_penable  (i_apb_penable),
      .i_apb_pwrite   (i_apb_pwrite),
      .i_apb_paddr    (i_apb_paddr),
      .i_apb_pwdata   (i_apb_pwdata),
      .o_apb_prdata   (o_apb_prdata),
      .o_apb_pready   (o_apb_pready),
      .o_apb_pslverr  (o_apb_pslverr),
      .o_irq          (o_irq),
      .i_claim        (claim),
      .i_claim_bank   (claim_bank),
      .i_abort        (abort),
      .i_abort_bank   (abort_bank),
      .i_queue        (queue),
      .i_queue_bank   (queue_bank),
      .i_drain_start  (drain_start),
      .i_release      (release_bank),
      .i_ready_bank   (ready_bank),
      .i_bank_state   (bank_state),
      .i_bank_cfg     (bank_cfg),
      .i_bank_tone_map(bank_tone_map)
  );

  // Bus-functional models
  tce_tb_source u_source (
      .i_clk   (clk),
      .i_cycle (cycle),
      .o_tvalid(s_tvalid),
      .o_tdata (s_tdata),
      .o_tuser (s_tuser),
      .o_tlast (s_tlast),
      .i_tready(s_tready)
  );

  tce_tb_sink u_sink (
      .i_clk   (clk),
      .i_tvalid(m_tvalid),
      .i_tlast (m_tlast),
      .o_tready(m_tready)
  );

  tce_tb_apb u_apb (
      .i_clk    (clk),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  tce_tb_scoreboard u_scoreboard (
      .i_clk   (clk),
      .i_cycle (cycle),
      .i_rst_n (rst_n),
      .i_tvalid(m_tvalid),
      .i_tready(m_tready),
      .i_tdata (m_tdata),
      .i_tuser (m_tuser),
      .i_tlast (m_tlast)
  );

  // Check counts of the script commands
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned watchdog = 2000000;
  bit finished = 1'b0;
  bit watchdog_fired = 1'b0;

  // Script line of the command being run, for the failure messages
  int script_line = 0;

  function automatic void check(input bit ok, input string text);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s (script line %0d)", text, script_line);
    end
  endfunction

  function automatic void finish_run();
    int unsigned total_passed;
    int unsigned total_failed;
    finished = 1'b1;
    u_scoreboard.report_missing();
    u_scoreboard.close_dump();
    total_passed = passed + u_scoreboard.passed;
    total_failed = failed + u_scoreboard.failed + u_dut.u_tb_sva.failures;
    $display("beats received %0d, packets received %0d, assertion failures %0d",
             u_scoreboard.beats_received, u_scoreboard.packets_received, u_dut.u_tb_sva.failures);
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || watchdog_fired) $fatal(1);
    $finish;
  endfunction

  // Watchdog
  always @(cb) begin
    if (!finished && cb.cycle >= watchdog) begin
      watchdog_fired = 1'b1;
      failed++;
      $display("FAIL watchdog fired at cycle %0d", cb.cycle);
      finish_run();
    end
  end

  // An APB write that the script ties to the next input beat, and a held
  // output TLAST beat that the next input beat releases
  bit sync_write = 1'b0;
  logic [APB_ADDR_W-1:0] sync_addr;
  logic [APB_DATA_W-1:0] sync_data;
  logic [3:0] sync_strb;
  int sync_error;
  int sync_offset;
  bit sync_read = 1'b0;
  logic [APB_DATA_W-1:0] sync_mask;
  bit sync_release = 1'b0;
  longint last_beat_edge = 0;

  // STATUS fields of one bank seen by TRACE, by read edge after the last beat
  int trace_state[longint];

  // Script commands
  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(cb);
    rst_n <= 1'b1;
  endtask

  // A reset that the tone source meets with a beat on the bus, as a source
  // outside this reset domain can. The reset runs on its own, so that its
  // length never depends on when the source sees TREADY.
  bit hold_pending = 1'b0;
  int hold_lost = 0;
  longint hold_first_edge = 0;
  longint hold_release_edge = -1;

  // With LOST at 1 the next beat is presented with the reset, so it completes
  // on the first reset edge and is lost, and the beat after it is held.
  // Otherwise the next beat goes valid after the first reset edge.
  task automatic do_resethold(input string line);
    int cycles;
    int lost;
    if (field_count(
            line
        ) != 3 || $sscanf(
            line, "%*s %d %d", cycles, lost
        ) != 2 || cycles < 1 || lost < 0 || lost > 1 || cycles + lost < 2) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    if (sync_write || sync_release || hold_pending) begin
      check(1'b0, $sformatf("%s meets a beat tied to another command", line));
      return;
    end
    hold_pending = 1'b1;
    hold_lost = lost;
    hold_first_edge = longint'(cb.cycle) + 1;
    hold_release_edge = -1;
    u_dut.u_tb_sva.hold_through_reset = 1'b1;
    u_scoreboard.script_reset();
    rst_n <= 1'b0;
    fork
      begin
        repeat (cycles) @(cb);
        rst_n <= 1'b1;
        hold_release_edge = longint'(cb.cycle);
      end
    join_none
    if (lost == 0) @(cb);
  endtask

  // The held beat must be taken at the second edge after the release
  task automatic send_through_reset(input logic [S_TUSER_W-1:0] tuser, input logic tlast,
                                    input logic [S_TDATA_W-1:0] tdata);
    u_source.send(tuser, tlast, tdata);
    last_beat_edge = longint'(cb.cycle);
    if (hold_lost > 0) begin
      hold_lost--;
      check(longint'(cb.cycle) == hold_first_edge, $sformatf(
            "cycle %0d: the beat presented with the reset completed here, not on the first reset edge at %0d",
            cb.cycle,
            hold_first_edge
            ));
      return;
    end
    hold_pending = 1'b0;
    u_dut.u_tb_sva.hold_through_reset = 1'b0;
    check(hold_release_edge >= 0 && longint'(cb.cycle) == hold_release_edge + 2, $sformatf(
          "cycle %0d: the beat held through the reset was taken here, the last reset edge was %0d",
          cb.cycle,
          hold_release_edge
          ));
  endtask

  task automatic do_apbw(input string line);
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [3:0] strb;
    int expected_error;
    logic error;
    if (field_count(
            line
        ) != 5 || $sscanf(
            line, "%*s %h %h %h %d", addr, data, strb, expected_error
        ) != 4) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    u_apb.write(addr, data, strb, error);
    check(int'(error) == expected_error, $sformatf(
          "cycle %0d: %s gave PSLVERR %0d", cb.cycle, line, error));
  endtask

  task automatic do_apbr(input string line);
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] mask;
    logic [APB_DATA_W-1:0] rdata;
    int expected_error;
    logic error;
    if (field_count(
            line
        ) != 5 || $sscanf(
            line, "%*s %h %h %h %d", addr, data, mask, expected_error
        ) != 4) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    u_apb.read(addr, rdata, error);
    check((rdata & mask) == data && int'(error) == expected_error, $sformatf(
          "cycle %0d: %s read %h with PSLVERR %0d", cb.cycle, line, rdata, error));
  endtask

  task automatic do_poll(input string line);
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] mask;
    logic [APB_DATA_W-1:0] rdata;
    longint unsigned max_cycles;
    longint unsigned start;
    logic error;
    if (field_count(
            line
        ) != 5 || $sscanf(
            line, "%*s %h %h %h %d", addr, data, mask, max_cycles
        ) != 4) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    start = cb.cycle;
    forever begin
      u_apb.read(addr, rdata, error);
      if ((rdata & mask) == data) begin
        check(1'b1, "");
        break;
      end
      if (cb.cycle - start >= max_cycles) begin
        check(1'b0, $sformatf(
              "cycle %0d: %s timed out, last read %h with PSLVERR %0d", cb.cycle, line, rdata, error
              ));
        break;
      end
    end
  endtask

  task automatic do_waitout(input string line);
    int unsigned packets;
    longint unsigned max_cycles;
    longint unsigned start;
    if (field_count(line) != 3 || $sscanf(line, "%*s %d %d", packets, max_cycles) != 2) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    start = cb.cycle;
    while (u_scoreboard.packets_received < packets) begin
      if (cb.cycle - start >= max_cycles) begin
        failed++;
        $display("FAIL cycle %0d: %s timed out with %0d packets", cb.cycle, line,
                 u_scoreboard.packets_received);
        break;
      end
      @(cb);
    end
  endtask

  // The latency runs from the marked input handshake to the first cycle in which the
  // next header beat 0 is valid.
  task automatic do_latcheck(input string line);
    string label;
    longint unsigned limit;
    longint unsigned latency;
    bit found;
    if (field_count(line) != 3 || $sscanf(line, "%*s %d %s", limit, label) != 2) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    if (!u_source.mark_taken && !u_source.mark_armed) begin
      check(1'b0, $sformatf("%s without LATSTART", line));
      return;
    end
    found = 1'b0;
    while (!found) begin
      if (u_source.mark_taken) begin
        foreach (u_scoreboard.header_cycles[k]) begin
          if (u_scoreboard.header_cycles[k] > u_source.mark_cycle) begin
            latency = u_scoreboard.header_cycles[k] - u_source.mark_cycle;
            found   = 1'b1;
            break;
          end
        end
      end
      if (!found) @(cb);
    end
    $display("LATENCY %s %0d limit %0d", label, latency, limit);
    check(latency <= limit, $sformatf("latency %s of %0d cycles is above %0d", label, latency, limit
          ));
  endtask

  // Holds back the TLAST beat of the output packet now leaving, until the next
  // BEAT command hands it over at the edge that accepts that beat.
  task automatic do_synclast(input string line);
    longint unsigned max_cycles;
    longint unsigned start;
    if (field_count(line) != 2 || $sscanf(line, "%*s %d", max_cycles) != 1) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    u_sink.hold_last = 1'b1;
    start = cb.cycle;
    do begin
      @(cb);
      if (cb.cycle - start >= max_cycles) begin
        check(1'b0, $sformatf("cycle %0d: %s found no TLAST beat", cb.cycle, line));
        u_sink.hold_last = 1'b0;
        return;
      end
    end while (!(cb.m_tvalid && cb.m_tlast));
    sync_release = 1'b1;
  endtask

  // The next BEAT's handshake comes OFFSET edges after the edge that
  // completes this write.
  task automatic do_apbwsync(input string line);
    if (field_count(
            line
        ) != 6 || $sscanf(
            line, "%*s %h %h %h %d %d", sync_addr, sync_data, sync_strb, sync_error, sync_offset
        ) != 5 || sync_offset < -16 || sync_offset > 8) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    sync_read  = 1'b0;
    sync_write = 1'b1;
  endtask

  // The next BEAT's handshake comes OFFSET edges after the edge at which this
  // read's setup phase begins, which is two edges before the one that
  // completes it. The read sees what that edge left.
  task automatic do_apbrsync(input string line);
    int offset;
    if (field_count(
            line
        ) != 6 || $sscanf(
            line, "%*s %h %h %h %d %d", sync_addr, sync_data, sync_mask, sync_error, offset
        ) != 5 || offset < -14 || offset > 10) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    sync_strb   = 4'b0000;
    sync_offset = offset - 2;
    sync_read   = 1'b1;
    sync_write  = 1'b1;
  endtask

  // Reads STATUS back to back until the bank's field reads DRAIN or FREE, and
  // keeps each field by the edge its read saw, counted from the last beat.
  task automatic do_trace(input string line);
    int bank;
    longint unsigned max_cycles;
    longint unsigned start;
    longint seen;
    int state;
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    if (field_count(
            line
        ) != 3 || $sscanf(
            line, "%*s %d %d", bank, max_cycles
        ) != 2 || bank < 0 || bank > 1) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    start = cb.cycle;
    forever begin
      u_apb.read(12'h00c, rdata, error);
      seen  = longint'(cb.cycle) - 2 - last_beat_edge;
      state = int'(rdata[3*bank+:3]);
      if (error) check(1'b0, $sformatf("cycle %0d: STATUS read gave PSLVERR", cb.cycle));
      if (trace_state.exists(seen) && trace_state[seen] != state)
        check(1'b0, $sformatf(
              "cycle %0d: bank %0d read %0d at edge %0d after the last beat, %0d in an earlier trace",
              cb.cycle,
              bank,
              state,
              seen,
              trace_state[seen]
              ));
      trace_state[seen] = state;
      if (state == 5 || state == 0) break;
      if (cb.cycle - start >= max_cycles) begin
        check(1'b0, $sformatf(
              "cycle %0d: %s timed out, bank %0d at %0d", cb.cycle, line, bank, state));
        break;
      end
    end
  endtask

  // The traces so far must show the bank READY at exactly one edge r, in
  // ingest or processing (INGEST, QUEUED or PROCESS) before it and DRAIN at
  // r + 1 and at every later edge read.
  task automatic do_tracecheck(input string line);
    longint ready_edge;
    int ready_count;
    bit ok;
    if (field_count(line) != 1) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    ready_count = 0;
    ready_edge  = 0;
    foreach (trace_state[read_edge]) begin
      if (trace_state[read_edge] == 4) begin
        ready_count++;
        ready_edge = read_edge;
      end
    end
    ok = ready_count == 1 && trace_state.exists(ready_edge + 1) && trace_state[ready_edge+1] == 5;
    foreach (trace_state[read_edge]) begin
      if (read_edge < ready_edge && !(trace_state[read_edge] inside {1, 2, 3})) ok = 1'b0;
      if (read_edge > ready_edge && trace_state[read_edge] != 5) ok = 1'b0;
    end
    if (!ok) begin
      foreach (trace_state[read_edge]) begin
        $display("TRACE edge %0d state %0d", read_edge, trace_state[read_edge]);
      end
    end
    check(ok, $sformatf(
          "cycle %0d: the traces show READY at %0d edges, not one followed by DRAIN",
          cb.cycle,
          ready_count
          ));
    if (ready_count == 1)
      $display("TRACE READY at edge %0d after the last beat, DRAIN at the next", ready_edge);
    trace_state.delete();
  endtask

  task automatic check_released();
    check(cb.m_tvalid && cb.m_tready && cb.m_tlast, $sformatf(
          "cycle %0d: the held TLAST beat did not leave with the released beat", cb.cycle));
  endtask

  // A beat with the pending synchronized write, a held TLAST beat, or both, at
  // the edges the script asks for. The APB access takes two edges from its
  // setup and the beat one from its valid, so each side waits for its own
  // start. The side that finishes first releases its bus, so that neither the
  // beat nor the write is taken twice while the other side waits.
  task automatic send_beat(input logic [S_TUSER_W-1:0] tuser, input logic tlast,
                           input logic [S_TDATA_W-1:0] tdata);
    int write_wait;
    int beat_wait;
    longint access_edge;
    longint beat_edge;
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    bit release_last;
    release_last = sync_release;
    sync_release = 1'b0;
    if (!sync_write) begin
      if (release_last) u_sink.hold_last = 1'b0;
      u_source.send(tuser, tlast, tdata);
      last_beat_edge = longint'(cb.cycle);
      if (release_last) check_released();
      return;
    end
    sync_write = 1'b0;
    write_wait = sync_offset < -1 ? -sync_offset - 1 : 0;
    beat_wait  = sync_offset > -1 ? sync_offset + 1 : 0;
    fork
      begin
        if (write_wait > 0) begin
          u_apb.release_bus();
          repeat (write_wait) @(cb);
        end
        if (sync_read) begin
          u_apb.read(sync_addr, rdata, error);
          access_edge = longint'(cb.cycle);
          check((rdata & sync_mask) == sync_data && int'(error) == sync_error, $sformatf(
                "cycle %0d: synchronized read %h, %0d edges before the beat, read %h with PSLVERR %0d, expected %h",
                cb.cycle,
                sync_addr,
                sync_offset + 2,
                rdata,
                error,
                sync_data
                ));
        end else begin
          u_apb.write(sync_addr, sync_data, sync_strb, error);
          access_edge = longint'(cb.cycle);
          check(int'(error) == sync_error, $sformatf(
                "cycle %0d: synchronized write %h %h gave PSLVERR %0d",
                cb.cycle,
                sync_addr,
                sync_data,
                error
                ));
        end
        if (sync_offset > 0) u_apb.release_bus();
      end
      begin
        if (beat_wait > 0) begin
          u_source.release_bus();
          repeat (beat_wait) @(cb);
        end
        if (release_last) u_sink.hold_last = 1'b0;
        u_source.send(tuser, tlast, tdata);
        beat_edge = longint'(cb.cycle);
        last_beat_edge = beat_edge;
        if (release_last) check_released();
        if (sync_offset < 0) u_source.release_bus();
      end
    join
    check(beat_edge - access_edge == longint'(sync_offset), $sformatf(
          "cycle %0d: synchronized beat came %0d edges after its write, not %0d",
          cb.cycle,
          beat_edge - access_edge,
          sync_offset
          ));
  endtask

  // An APB write with a reset that starts in its setup phase, so that the
  // access waits for PREADY through the reset, or in its access phase, so
  // that the reset meets the edge that completes it. In the second case the
  // bus stays in its access phase through the reset, and the next command
  // ends that phase before PREADY can rise again. Releasing the bus here as
  // well would put two nonblocking writes from different tasks into one
  // time step, whose order Verilator does not keep.
  task automatic do_apbwreset(input string line);
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [3:0] strb;
    int expected_error;
    int cycles;
    string phase;
    logic error;
    if (field_count(
            line
        ) != 7 || $sscanf(
            line, "%*s %h %h %h %d %s %d", addr, data, strb, expected_error, phase, cycles
        ) != 6 || (phase != "setup" && phase != "access") || cycles < 1) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    u_scoreboard.script_reset();
    fork
      u_apb.write(addr, data, strb, error);
      begin
        if (phase == "access") @(cb);
        do_reset(cycles);
      end
    join
    check(int'(error) == expected_error, $sformatf(
          "cycle %0d: %s gave PSLVERR %0d", cb.cycle, line, error));
  endtask

  // A read that meets a reset. PRDATA and PSLVERR must stay low from the
  // first reset edge to the first edge sampled high.
  task automatic do_apbrreset(input string line);
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] mask;
    logic [APB_DATA_W-1:0] rdata;
    int expected_error;
    int cycles;
    string phase;
    logic error;
    if (field_count(
            line
        ) != 7 || $sscanf(
            line, "%*s %h %h %h %d %s %d", addr, data, mask, expected_error, phase, cycles
        ) != 6 || (phase != "setup" && phase != "access") || cycles < 1) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    u_scoreboard.script_reset();
    fork
      begin
        u_apb.read(addr, rdata, error);

        // A read that completed on the first reset edge leaves the bus, so that
        // the first edge sampled high finds no access phase to take again.
        if (phase == "access") u_apb.release_bus();
      end
      begin
        if (phase == "access") @(cb);
        rst_n <= 1'b0;
        @(cb);
        repeat (cycles - 1) begin
          @(cb);
          check(cb.prdata == '0 && !cb.pslverr, $sformatf(
                "cycle %0d: PRDATA %h and PSLVERR %0d in reset", cb.cycle, cb.prdata, cb.pslverr));
        end
        rst_n <= 1'b1;
        @(cb);
        check(cb.prdata == '0 && !cb.pslverr, $sformatf(
              "cycle %0d: PRDATA %h and PSLVERR %0d in reset", cb.cycle, cb.prdata, cb.pslverr));
      end
    join
    check((rdata & mask) == data && int'(error) == expected_error, $sformatf(
          "cycle %0d: %s read %h with PSLVERR %0d", cb.cycle, line, rdata, error));
  endtask

  task automatic do_irq(input string line);
    int value;
    if (field_count(line) != 2 || $sscanf(line, "%*s %d", value) != 1) begin
      check(1'b0, $sformatf("cannot parse '%s'", line));
      return;
    end
    @(cb);
    check(int'(cb.irq) == value, $sformatf(
          "cycle %0d: o_irq is %0d, expected %0d", cb.cycle, cb.irq, value));
  endtask

  task automatic run_script(input string path);
    int fd;
    int line_number;
    bit ended;
    bit first;
    string line;
    string command;
    string tuser_text;
    string tlast_text;
    string tdata_text;
    int count;
    logic [S_TUSER_W-1:0] tuser;
    logic [S_TDATA_W-1:0] tdata;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(1'b0, $sformatf("cannot open %s", path));
      return;
    end

    line_number = 0;
    ended = 1'b0;
    first = 1'b1;
    while (!ended && next_line(
        fd, line_number, line, command
    )) begin
      script_line = line_number;

      if (hold_pending && command != "BEAT") begin
        check(1'b0, $sformatf(
              "line %0d: '%s' before the beat held through the reset", line_number, line));
        hold_pending = 1'b0;
        u_dut.u_tb_sva.hold_through_reset = 1'b0;
      end

      if (first && command != "RESET") begin
        $display("NOTE script does not start with RESET, applying 8 reset cycles");
        u_source.release_bus();
        u_apb.release_bus();
        do_reset(8);
      end
      first = 1'b0;

      // Idle the buses that this command does not use
      if (command != "BEAT") u_source.release_bus();
      if (command != "APBW" && command != "APBR" && command != "POLL" && command != "APBWRESET" &&
          command != "APBRRESET" &&
          command != "TRACE" && !(command == "BEAT" && sync_write))
        u_apb.release_bus();

      case (command)
        "RESET": begin
          if (field_count(line) != 2 || $sscanf(line, "%*s %d", count) != 1 || count < 1)
            check(1'b0, $sformatf("line %0d: cannot parse '%s'", line_number, line));
          else begin
            u_scoreboard.script_reset();
            do_reset(count);
          end
        end
        "BEAT": begin
          if (field_count(
                  line
              ) != 4 || $sscanf(
                  line, "%*s %s %s %s", tuser_text, tlast_text, tdata_text
              ) != 3 || !is_hex(
                  tuser_text, (S_TUSER_W + 3) / 4
              ) || (tlast_text != "0" && tlast_text != "1") || !is_hex(
                  tdata_text, S_TDATA_W / 4
              )) begin
            check(1'b0, $sformatf("line %0d: cannot parse '%s'", line_number, line));
          end else begin
            void'($sscanf(tuser_text, "%h", tuser));
            void'($sscanf(tdata_text, "%h", tdata));
            if (hold_pending) send_through_reset(tuser, tlast_text == "1", tdata);
            else send_beat(tuser, tlast_text == "1", tdata);
          end
        end
        "IDLE": begin
          if (field_count(line) != 2 || $sscanf(line, "%*s %d", count) != 1)
            check(1'b0, $sformatf("line %0d: cannot parse '%s'", line_number, line));
          else repeat (count) @(cb);
        end
        "SINK": begin
          if (field_count(line) != 2 || $sscanf(line, "%*s %d", count) != 1)
            check(1'b0, $sformatf("line %0d: cannot parse '%s'", line_number, line));
          else u_sink.set_percent(count);
        end
        "APBW": do_apbw(line);
        "APBR": do_apbr(line);
        "POLL": do_poll(line);
        "WAITOUT": do_waitout(line);
        "LATSTART": begin
          if (field_count(line) != 1)
            check(1'b0, $sformatf("line %0d: cannot parse '%s'", line_number, line));
          else u_source.arm_mark();
        end
        "LATCHECK": do_latcheck(line);
        "IRQ": do_irq(line);
        "SYNCLAST": do_synclast(line);
        "APBWRESET": do_apbwreset(line);
        "APBRRESET": do_apbrreset(line);
        "RESETHOLD": do_resethold(line);
        "APBWSYNC": do_apbwsync(line);
        "APBRSYNC": do_apbrsync(line);
        "TRACE": do_trace(line);
        "TRACECHECK": do_tracecheck(line);
        "END": begin
          if (field_count(line) != 1)
            check(1'b0, $sformatf("line %0d: cannot parse '%s'", line_number, line));
          ended = 1'b1;
        end
        default: check(1'b0, $sformatf("line %0d: unknown command '%s'", line_number, line));
      endcase
    end
    $fclose(fd);

    if (sync_write || sync_release || hold_pending)
      check(1'b0, $sformatf("%s ends before its synchronized beat", path));
    if (!ended) begin
      check(1'b0, $sformatf("%s has no END", path));
      return;
    end
    while (!u_scoreboard.all_required_received()) @(cb);
    repeat (16) @(cb);
  endtask

  // Main
  task automatic run_case();
    string case_dir;
    string dump_path;
    int unsigned seed;
    bit loaded;

    if (!$value$plusargs("case=%s", case_dir)) begin
      check(1'b0, "no +case=<dir>");
      return;
    end
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog));
    u_source.set_seed(seed);
    u_sink.set_seed(seed);
    u_apb.set_seed(seed);
    if ($value$plusargs("dump=%s", dump_path)) u_scoreboard.open_dump(dump_path);

    $display("case %s, seed %0d, EXCISION_EN %0d, NUM_BANKS %0d, watchdog %0d", case_dir, seed,
             EXCISION_EN, NUM_BANKS, watchdog);
    u_scoreboard.load({case_dir, "/expected.txt"}, loaded);
    if (!loaded) begin
      check(1'b0, "expected packets not loaded");
      return;
    end
    $display("%0d expected packets", u_scoreboard.packet_required.size());

    run_script({case_dir, "/script.txt"});
  endtask

  initial begin
    run_case();
    finish_run();
  end

endmodule
