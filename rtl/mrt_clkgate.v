// Clock gate: the ASAP7 integrated cell in synthesis, a flop model otherwise.
module mrt_clkgate (
    input  wire clk,
    input  wire rst_n,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef MRT_ASAP7_MACROS

  // the library cell has no reset, its latch follows en while clk is low
  /* verilator lint_off UNUSEDSIGNAL */
  wire clkgate_unused_rst_n = rst_n;
  /* verilator lint_on UNUSEDSIGNAL */

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

`else

  // The enable is taken at the falling edge instead of through a latch, so
  // it must settle before that edge. That holds for enables driven from
  // rising-edge flops.
  reg clkgate_en_q;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clkgate_en_q <= 1'b0;
    end else begin
      clkgate_en_q <= en | test_en;
    end
  end

  assign gclk = clk & clkgate_en_q;

`endif

endmodule
