// Latch-based clock gate, a simulation stand-in for the library ICG cell.
module mrt_clkgate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  reg clkgate_en_latch;

  // transparent while clk is low, so en may only change gclk at a rising edge
  /* verilator lint_off LATCH */  // the enable latch is the point of the cell
  always @(clk or en or test_en) begin
    if (!clk) begin
      clkgate_en_latch = en | test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & clkgate_en_latch;

endmodule
