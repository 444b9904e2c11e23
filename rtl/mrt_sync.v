// Flop synchronizer for level signals entering the clk domain. Bits are
// synchronized independently, so a multi-bit d must be gray coded or held
// stable until the far side has sampled it (use mrt_cdc_bus for data).
module mrt_sync #(
    parameter             WIDTH       = 1,
    parameter             STAGES      = 2,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  // On tapeout the chain is swapped for the library synchronizer cell,
  // which keeps the first flop out of the timing graph.
  reg     [WIDTH-1:0] sync_stage[0:STAGES-1];
  integer             stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        sync_stage[stage] <= RESET_VALUE;
      end
    end else begin
      sync_stage[0] <= d;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        sync_stage[stage] <= sync_stage[stage-1];
      end
    end
  end

  assign q = sync_stage[STAGES-1];

endmodule
