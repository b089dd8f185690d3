// Port assertions bound into tce_top
/* verilator lint_off PROCASSINIT */
// Testbench state takes its declared start value before any process runs.
module tce_tb_sva
  import tce_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_s_axis_tvalid,
    input logic [ S_TDATA_W-1:0] i_s_axis_tdata,
    input logic [ S_TUSER_W-1:0] i_s_axis_tuser,
    input logic                  i_s_axis_tlast,
    input logic                  o_s_axis_tready,
    input logic                  o_m_axis_tvalid,
    input logic [ M_TDATA_W-1:0] o_m_axis_tdata,
    input logic [ M_TUSER_W-1:0] o_m_axis_tuser,
    input logic                  o_m_axis_tlast,
    input logic                  i_m_axis_tready,
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic [APB_DATA_W-1:0] i_apb_pwdata,
    input logic [APB_DATA_W-1:0] o_apb_prdata,
    input logic                  o_apb_pready,
    input logic                  o_apb_pslverr,
    input logic                  o_irq
);

  int unsigned failures = 0;

  // Start checking once a first edge has given $past a value
  int unsigned edges = 0;
  logic armed;

  always @(posedge i_clk) if (edges < 2) edges <= edges + 1;
  assign armed = edges >= 2;

  function automatic void fail(input string name);
    failures++;
    if (failures <= 20) $display("FAIL assertion %s at %0t", name, $time);
  endfunction

  // Output stream
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!armed)
      o_m_axis_tvalid && !i_m_axis_tready && i_rst_n |=>
      o_m_axis_tvalid && $stable(
      o_m_axis_tdata
  ) && $stable(
      o_m_axis_tuser
  ) && $stable(
      o_m_axis_tlast
  ))
  else fail("a_out_hold");

  a_out_reset :
  assert property (@(posedge i_clk) disable iff (!armed) !i_rst_n |=> !o_m_axis_tvalid)
  else fail("a_out_reset");

  // Input stream
  a_in_ready_reset :
  assert property (@(posedge i_clk) disable iff (!armed) !i_rst_n |=> !o_s_axis_tready)
  else fail("a_in_ready_reset");

  a_in_ready_run :
  assert property (@(posedge i_clk) disable iff (!armed) i_rst_n |=> o_s_axis_tready || !i_rst_n)
  else fail("a_in_ready_run");

  a_in_quiet_reset :
  assert property (@(posedge i_clk) disable iff (!armed) !i_rst_n |-> !i_s_axis_tvalid)
  else fail("a_in_quiet_reset");

  a_in_hold :
  assert property (@(posedge i_clk) disable iff (!armed)
      i_s_axis_tvalid && !o_s_axis_tready && i_rst_n |=>
      i_s_axis_tvalid && $stable(
      i_s_axis_tdata
  ) && $stable(
      i_s_axis_tuser
  ) && $stable(
      i_s_axis_tlast
  ))
  else fail("a_in_hold");

  // APB
  a_apb_ready_reset :
  assert property (@(posedge i_clk) disable iff (!armed) !i_rst_n |=> !o_apb_pready)
  else fail("a_apb_ready_reset");

  a_apb_ready_run :
  assert property (@(posedge i_clk) disable iff (!armed) i_rst_n |=> o_apb_pready || !i_rst_n)
  else fail("a_apb_ready_run");

  a_apb_error :
  assert property (@(posedge i_clk) disable iff (!armed)
      o_apb_pslverr |-> i_apb_psel && i_apb_penable && o_apb_pready)
  else fail("a_apb_error");

  a_apb_rdata_zero :
  assert property (@(posedge i_clk) disable iff (!armed)
      !(i_apb_psel && !i_apb_pwrite) |-> o_apb_prdata == '0)
  else fail("a_apb_rdata_zero");

  a_apb_enable :
  assert property (@(posedge i_clk) disable iff (!armed) i_apb_penable |-> i_apb_psel)
  else fail("a_apb_enable");

  a_apb_setup :
  assert property (@(posedge i_clk) disable iff (!armed)
      i_apb_psel && !i_apb_penable |=>
      i_apb_psel && i_apb_penable && $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && $stable(
      i_apb_pwdata
  ))
  else fail("a_apb_setup");

  // Interrupt
  a_irq_reset :
  assert property (@(posedge i_clk) disable iff (!armed) !i_rst_n |=> !o_irq)
  else fail("a_irq_reset");

endmodule
