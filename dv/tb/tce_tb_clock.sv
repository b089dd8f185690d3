// Testbench clock and cycle count
module tce_tb_clock (
    output logic        o_clk,
    output logic [63:0] o_cycle
);

  initial begin
    o_clk   = 1'b0;
    o_cycle = '0;
    forever #5 o_clk = ~o_clk;
  end

  always @(posedge o_clk) o_cycle <= o_cycle + 1;

endmodule
