// One direction of a hop: 18 lanes with bit delay, routing, dead lanes, bit errors and bursts.
`timescale 1ns / 1fs
module tb_channel #(
    parameter string NAME = "ch"
) (
    input  logic         clk,
    input  logic [575:0] tx_data,
    /* verilator lint_off UNUSEDSIGNAL */  // idle lanes already carry zero data
    input  logic [ 17:0] tx_idle,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [575:0] rx_data,
    output logic [ 17:0] rx_detect
);
  import tb_pkg::*;
  /* verilator lint_off BLKSEQ */  // behavioral model, state kept in blocking variables
  /* verilator lint_off UNUSEDSIGNAL */  // generator state passed inout, lane indices use low bits

  localparam int LANES = 18;
  localparam int HIST_BITS = 128;
  localparam int MAX_DELAY = 95;
  localparam int NEWEST = HIST_BITS - LANE_BITS;

  // configuration (tasks below or plusargs prefixed with NAME)
  int delay[LANES];  // bits, by transmit lane
  int route[LANES];  // receive lane of each transmit lane
  bit [17:0] dead;  // by receive lane
  int dead_mode;  // 0 stuck at 0, 1 stuck at 1, 2 random
  real bit_error_rate;
  int burst_period;
  int burst_lanes;
  int burst_bits;
  bit [17:0] garbage;  // by receive lane, random data with detect still up
  real lane_rate[LANES];  // extra bit error rate of one receive lane

  // statistics
  longint bit_errors;
  longint lane_bit_errors[LANES];
  int bursts;

  bit [63:0] rng;
  bit [127:0] history[LANES];
  longint error_gap;
  int burst_left[LANES];
  int burst_timer;
  longint lane_gap[LANES];

  assign rx_detect = ~dead;

  // geometric gap to the next bit error
  function automatic longint draw_gap_at(input real rate);
    real uniform;
    if (rate <= 0.0) return 64'h7FFF_FFFF_FFFF_FFFF;
    if (rate >= 1.0) return 0;
    uniform = (real'(prng(rng)) + 1.0) / 4294967296.0;
    return longint'($floor($ln(uniform) / $ln(1.0 - rate)));
  endfunction

  function automatic longint draw_gap();
    return draw_gap_at(bit_error_rate);
  endfunction

  // setup tasks
  task automatic set_delay(input int lane, input int bits);
    delay[lane] = (bits < 0) ? 0 : (bits > MAX_DELAY) ? MAX_DELAY : bits;
  endtask

  task automatic set_skew(input string profile);
    int value;
    for (int lane = 0; lane < LANES; lane++) begin
      if (profile == "max") begin
        // spread over the full range in a scrambled order, both ends present
        value = ((lane * 7) % LANES) * MAX_DELAY / (LANES - 1);
      end else if (profile == "rand") begin
        value = prng_below(rng, MAX_DELAY + 1);
      end else begin
        value = profile.atoi();
      end
      set_delay(lane, value);
    end
  endtask

  task automatic set_route(input string profile);
    int order[LANES];
    int swap_with;
    int held;
    for (int lane = 0; lane < LANES; lane++) order[lane] = lane;
    if (profile == "rev") begin
      for (int lane = 0; lane < LANES; lane++) order[lane] = LANES - 1 - lane;
    end else if (profile == "rand") begin
      for (int lane = LANES - 1; lane > 0; lane--) begin
        swap_with = prng_below(rng, lane + 1);
        held = order[lane];
        order[lane] = order[swap_with];
        order[swap_with] = held;
      end
    end
    for (int lane = 0; lane < LANES; lane++) route[lane] = order[lane];
  endtask

  task automatic set_dead(input bit [17:0] mask, input int mode);
    dead = mask;
    dead_mode = mode;
  endtask

  task automatic set_bit_error_rate(input real rate);
    bit_error_rate = rate;
    error_gap = draw_gap();
  endtask

  // lane faults that can come and go in mid-traffic
  task automatic set_garbage(input bit [17:0] mask);
    garbage = mask;
  endtask

  task automatic set_lane_error_rate(input int lane, input real rate);
    lane_rate[lane] = rate;
    lane_gap[lane]  = draw_gap_at(rate);
  endtask

  // corrupt every bit with probability one half for the given time on consecutive receive lanes
  task automatic burst(input int first_lane, input int lanes, input int bits);
    for (int k = 0; k < lanes; k++) burst_left[(first_lane+k)%LANES] = bits;
    bursts++;
  endtask

  task automatic set_bursts(input int period, input int lanes, input int bits);
    burst_period = period;
    burst_lanes  = lanes;
    burst_bits   = bits;
    burst_timer  = period;
  endtask

  initial begin
    int seed;
    int value;
    string text;
    real rate;
    bit [17:0] mask;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = prng_seed(seed, NAME);
    for (int lane = 0; lane < LANES; lane++) begin
      delay[lane] = 0;
      route[lane] = lane;
      history[lane] = '0;
      burst_left[lane] = 0;
      lane_bit_errors[lane] = 0;
      lane_rate[lane] = 0.0;
      lane_gap[lane] = draw_gap_at(0.0);
    end
    dead = '0;
    garbage = '0;
    dead_mode = 0;
    bit_error_rate = 0.0;
    error_gap = draw_gap();
    burst_period = 0;
    burst_lanes = 0;
    burst_bits = 0;
    burst_timer = 0;
    bit_errors = 0;
    bursts = 0;
    rx_data = '0;

    if ($value$plusargs({NAME, "_skew=%s"}, text)) set_skew(text);
    if ($value$plusargs({NAME, "_route=%s"}, text)) set_route(text);
    if ($value$plusargs({NAME, "_dead_mode=%d"}, value)) dead_mode = value;
    if ($value$plusargs({NAME, "_dead=%h"}, mask)) dead = mask;
    if ($value$plusargs({NAME, "_ber=%f"}, rate)) set_bit_error_rate(rate);
    if ($value$plusargs({NAME, "_burst=%s"}, text)) begin
      // period,lanes,bits
      int fields[3];
      int field;
      field  = 0;
      fields = '{0, 0, 0};
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] == ",") field++;
        else if (field < 3) fields[field] = fields[field] * 10 + int'(text[i]) - int'("0");
      end
      set_bursts(fields[0], fields[1], fields[2]);
    end
  end

  always @(posedge clk) begin
    bit [575:0] word;
    bit [31:0] lane_word;
    bit [31:0] noise;
    longint position;
    int bit_index;
    int count;

    // delay and route
    word = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      history[lane] = {tx_data[LANE_BITS*lane+:LANE_BITS], history[lane][HIST_BITS-1:LANE_BITS]};
      lane_word = history[lane][NEWEST-delay[lane]+:LANE_BITS];
      word[LANE_BITS*route[lane]+:LANE_BITS] = lane_word;
    end

    // dead lanes
    for (int lane = 0; lane < LANES; lane++) begin
      if (dead[lane]) begin
        case (dead_mode)
          0: lane_word = '0;
          1: lane_word = '1;
          default: lane_word = prng(rng);
        endcase
        word[LANE_BITS*lane+:LANE_BITS] = lane_word;
      end
    end

    // garbage lanes and marginal lanes
    for (int lane = 0; lane < LANES; lane++) begin
      if (garbage[lane]) word[LANE_BITS*lane+:LANE_BITS] = prng(rng);
      if (lane_rate[lane] > 0.0) begin
        position = lane_gap[lane];
        while (position < longint'(LANE_BITS)) begin
          word[LANE_BITS*lane+int'(position)] = ~word[LANE_BITS*lane+int'(position)];
          bit_errors++;
          lane_bit_errors[lane]++;
          position = position + 1 + draw_gap_at(lane_rate[lane]);
        end
        lane_gap[lane] = position - longint'(LANE_BITS);
      end
    end

    // bursts
    if (burst_period > 0) begin
      burst_timer--;
      if (burst_timer <= 0) begin
        burst(prng_below(rng, LANES), burst_lanes, burst_bits);
        burst_timer = burst_period;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (burst_left[lane] > 0) begin
        count = (burst_left[lane] < LANE_BITS) ? burst_left[lane] : LANE_BITS;
        noise = prng(rng);
        if (count < LANE_BITS) noise = noise & ((32'd1 << count) - 32'd1);
        word[LANE_BITS*lane+:LANE_BITS] ^= noise;
        burst_left[lane] -= count;
      end
    end

    // random bit errors
    position = error_gap;
    while (position < longint'(PHY_BITS)) begin
      bit_index = int'(position);
      word[bit_index] = ~word[bit_index];
      bit_errors++;
      lane_bit_errors[bit_index/LANE_BITS]++;
      position = position + 1 + draw_gap();
    end
    error_gap = position - longint'(PHY_BITS);

    rx_data <= word;
  end

endmodule
