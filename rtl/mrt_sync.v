// Flop synchronizer for level signals entering the clk domain. Bits are
// synchronized independently, so a multi-bit d must be gray coded or held
// stable until the far side has sampled it (use mrt_cdc_bus for data).
module mrt_sync #(
    parameter             WIDTH         = 1,
    parameter             STAGES        = 2,
    parameter [WIDTH-1:0] RESET_VALUE   = {WIDTH{1'b0}},
    parameter             FIRST_ON_FALL = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  // On tapeout the chain is swapped for the library synchronizer cell,
  // which keeps the first flop out of the timing graph.
  reg     [WIDTH-1:0] sync_first;
  reg     [WIDTH-1:0] sync_stage [1:STAGES-1];
  integer             stage;

  // first stage, on the falling edge if asked
  generate
    if (FIRST_ON_FALL != 0) begin : g_first_fall
      always @(negedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sync_first <= RESET_VALUE;
        end else begin
          sync_first <= d;
        end
      end
    end else begin : g_first_rise
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sync_first <= RESET_VALUE;
        end else begin
          sync_first <= d;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        sync_stage[stage] <= RESET_VALUE;
      end
    end else begin
      sync_stage[1] <= sync_first;
      for (stage = 2; stage < STAGES; stage = stage + 1) begin
        sync_stage[stage] <= sync_stage[stage-1];
      end
    end
  end

  assign q = sync_stage[STAGES-1];

endmodule
