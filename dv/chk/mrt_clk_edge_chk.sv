// Outputs that may move only at a rising edge of clk, for the unit checkers.
module mrt_clk_edge_chk #(
    parameter int    WIDTH = 1,
    parameter string WHAT  = "output"
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] watched
);

  // A change is compared with the time of the last rising edge, which is
  // taken in the same time step before any flop of the edge updates. Only
  // rst_n may move the outputs in between.
  realtime clk_last_rise = 0.0;
  bit      edges_watched = 1'b0;

  always @(posedge clk) begin
    clk_last_rise = $realtime;
    if (rst_n) edges_watched <= 1'b1;
  end

  always @(watched) begin
    if (edges_watched && rst_n) begin
      a_on_clk_edge :
      assert ($realtime == clk_last_rise)
      else
        $error("%0s changed %0.3f ns after the rising edge of clk", WHAT,
               $realtime - clk_last_rise);
    end
  end

endmodule
