`timescale 1ns / 1fs

// draws of every model instance, for the testbenches to report and check
package mrt_sync_model_pkg;
  longint unsigned resolved_old = 0;
  longint unsigned resolved_new = 0;
endpackage

// Testbench model of mrt_sync whose first stage takes a bit that changes
// within WINDOW_PS of its sampling edge at the old or the new value at random.
module mrt_sync #(
    parameter                  WIDTH         = 1,
    parameter                  STAGES        = 2,
    parameter      [WIDTH-1:0] RESET_VALUE   = {WIDTH{1'b0}},
    parameter                  FIRST_ON_FALL = 0,
    parameter real             WINDOW_PS     = 20.0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  logic    [WIDTH-1:0] sync_stage   [STAGES];
  logic    [WIDTH-1:0] first_next;
  logic    [WIDTH-1:0] d_seen;
  logic    [WIDTH-1:0] d_before;
  realtime             d_changed    [ WIDTH];
  realtime             first_edge;
  realtime             window;
  logic                clk_seen;
  logic    [     63:0] random_state;

  assign q = sync_stage[STAGES-1];

  function automatic logic coin();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 7);
    random_state = random_state ^ (random_state << 17);
    return random_state[32];
  endfunction

  function automatic logic [63:0] path_hash(input string path);
    logic [63:0] hash;
    hash = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < path.len(); i++) hash = (hash ^ 64'(path[i])) * 64'h0000_0100_0000_01B3;
    return hash;
  endfunction

  initial begin
    int    seed;
    string path;
    real   window_ps;
    logic  sample_edge;
    // own generator, so that a run repeats and the testbench's draws stay as they were
    if (!$value$plusargs("sync_seed=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    path = $sformatf("%m");
    random_state = path_hash(path) ^ {32'h5EED_0000, seed};
    if (random_state == 0) random_state = 64'd1;
    if (!$value$plusargs("sync_window_ps=%f", window_ps)) window_ps = WINDOW_PS;
    window = window_ps * 1ps;
    first_edge = -1.0e6;
    foreach (d_changed[bit_index]) d_changed[bit_index] = -1.0e6;
    d_seen = d;
    d_before = d;
    clk_seen = clk;
    first_next = RESET_VALUE;
    foreach (sync_stage[stage]) sync_stage[stage] = RESET_VALUE;

    // A change in the same time step as the edge counts as inside the window,
    // so a pointer launched by a clock edge that meets the sampling edge
    // flickers from cycle to cycle.
    forever begin
      @(clk or rst_n or d);

      // input change just after the first-stage edge
      if (d !== d_seen) begin
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (d[bit_index] !== d_seen[bit_index]) begin
            d_before[bit_index]  = d_seen[bit_index];
            d_changed[bit_index] = $realtime;
            if (rst_n && $realtime - first_edge < window) begin
              if (coin()) begin
                first_next[bit_index] = d[bit_index];
                mrt_sync_model_pkg::resolved_new++;
              end else begin
                mrt_sync_model_pkg::resolved_old++;
              end
            end
          end
        end
        d_seen = d;
        sync_stage[0] <= first_next;
      end

      // stages
      if (!rst_n) begin
        first_next = RESET_VALUE;
        foreach (sync_stage[stage]) sync_stage[stage] <= RESET_VALUE;
      end else if (clk !== clk_seen) begin
        sample_edge = (FIRST_ON_FALL != 0) ? (clk === 1'b0) : (clk === 1'b1);
        if (clk === 1'b1) begin
          for (int stage = STAGES - 1; stage > 0; stage--) sync_stage[stage] <= sync_stage[stage-1];
        end
        if (sample_edge) begin
          first_next = d;
          for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
            if ($realtime - d_changed[bit_index] < window) begin
              if (coin()) begin
                first_next[bit_index] = d_before[bit_index];
                mrt_sync_model_pkg::resolved_old++;
              end else begin
                mrt_sync_model_pkg::resolved_new++;
              end
            end
          end
          first_edge = $realtime;
          sync_stage[0] <= first_next;
        end
      end
      clk_seen = clk;
    end
  end

endmodule
