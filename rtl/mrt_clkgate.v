// Clock gate: the ASAP7 integrated cell in synthesis, a latch model otherwise.
module mrt_clkgate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef MRT_ASAP7_MACROS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

`else

  // The latch is transparent while clk is low, as in the library cell, so
  // an enable that falls in the low phase (an asynchronous reset of the flop
  // that drives it) stops the next pulse. make elab accepts this latch only.
  reg clkgate_en_latch;

  /* verilator lint_off LATCH */
  always @(clk or en or test_en) begin
    if (!clk) begin
      clkgate_en_latch = en | test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & clkgate_en_latch;

`endif

endmodule
