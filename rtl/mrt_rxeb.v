// Receive elastic buffer: tagged beats cross from rx_clk to clk in a flop array.
//
// The write side stores every beat in the next slot and publishes a gray
// write pointer, without looking at the read side. The read side starts a set
// distance behind that pointer and then reads one slot per read cycle without
// checking each read. It samples the pointer on both clk edges, which gives
// the age of the head beat in half beats, and uses that estimate to delete or
// repeat skip beats and to catch an overflow or underflow before a wrong beat
// is delivered.
module mrt_rxeb #(
    parameter EB_DEPTH = 8
) (
    rx_clk,
    rx_rst_n,
    rxeb_wr_valid,
    rxeb_wr_tag,
    rxeb_wr_data,
    clk,
    rst_n,
    rxeb_rd_enable,
    rxeb_rd_half,
    rxeb_rd_valid,
    rxeb_rd_tag,
    rxeb_rd_data,
    rxeb_underflow,
    rxeb_overflow,
    rxeb_skip_deleted,
    rxeb_skip_inserted,
    rxeb_fill
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RXEB_FILL_W = 5;
  localparam RXEB_ADDR_W = $clog2(EB_DEPTH);
  localparam RXEB_PTR_W = RXEB_ADDR_W + 2;
  localparam RXEB_EST_W = RXEB_PTR_W + 2;
  localparam RXEB_SYNC_STAGES = 2;
  localparam RXEB_SETTLE_W = 3;
  localparam RXEB_QUIET_W = 3;

  // Fill estimate in half beats, the age of the head beat at its read less
  // the pointer path delay, rounded down. The marks are the same at every
  // depth and rate, and only the overflow mark moves with the depth.
  localparam [RXEB_EST_W-1:0] RXEB_UNDER = 1;
  localparam [RXEB_EST_W-1:0] RXEB_LOW = 3;
  localparam [RXEB_EST_W-1:0] RXEB_HIGH = 5;
  localparam [RXEB_EST_W-1:0] RXEB_OVER = {3'b000, {(RXEB_ADDR_W + 1) {1'b1}}};
  localparam [RXEB_FILL_W-1:0] RXEB_FILL_MAX = {RXEB_FILL_W{1'b1}};

  // A running writer moves the rising-edge sample at least every third
  // cycle, so four still cycles mean it has stopped or left a gap.
  localparam [RXEB_QUIET_W-1:0] RXEB_QUIET_IDLE = 4;

  // The two pointer samples stand 1.5 and 2 cycles before the read at 16
  // lanes and 2 and 3 cycles at 8 lanes, which these offsets take out.
  localparam [RXEB_EST_W-1:0] RXEB_EST_OFFSET_FULL = 2;
  localparam [RXEB_EST_W-1:0] RXEB_EST_OFFSET_HALF = 1;

  localparam [RXEB_PTR_W-1:0] RXEB_STEP_0 = 0;
  localparam [RXEB_PTR_W-1:0] RXEB_STEP_1 = 1;
  localparam [RXEB_PTR_W-1:0] RXEB_STEP_2 = 2;
  localparam RXEB_AHEAD = 3;
  localparam [RXEB_ADDR_W-1:0] RXEB_ADDR_STEP_1 = 1;
  localparam [RXEB_ADDR_W-1:0] RXEB_ADDR_STEP_2 = 2;
  localparam [MRT_TAG_W-1:0] RXEB_TAG_MARK = 1 << MRT_TAG_SKIP;

  // write side, rx_clk
  input wire rx_clk;
  input wire rx_rst_n;
  input wire rxeb_wr_valid;
  input wire [MRT_TAG_W-1:0] rxeb_wr_tag;
  input wire [MRT_BEAT_W-1:0] rxeb_wr_data;

  // read side, clk
  input wire clk;
  input wire rst_n;
  input wire rxeb_rd_enable;
  input wire rxeb_rd_half;
  output reg rxeb_rd_valid;
  output reg [MRT_TAG_W-1:0] rxeb_rd_tag;
  output reg [MRT_BEAT_W-1:0] rxeb_rd_data;
  output reg rxeb_underflow;
  output reg rxeb_overflow;
  output reg rxeb_skip_deleted;
  output reg rxeb_skip_inserted;
  output reg [RXEB_FILL_W-1:0] rxeb_fill;

  function [RXEB_PTR_W-1:0] rxeb_gray2bin;
    input [RXEB_PTR_W-1:0] gray;
    integer bit_index;
    begin
      rxeb_gray2bin[RXEB_PTR_W-1] = gray[RXEB_PTR_W-1];
      for (bit_index = RXEB_PTR_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
        rxeb_gray2bin[bit_index] = rxeb_gray2bin[bit_index+1] ^ gray[bit_index];
      end
    end
  endfunction

  // pointer distance as a signed half-beat count
  function [RXEB_EST_W-1:0] rxeb_distance;
    input [RXEB_PTR_W-1:0] ahead;
    input [RXEB_PTR_W-1:0] behind;
    reg [RXEB_PTR_W-1:0] difference;
    begin
      difference = ahead - behind;
      rxeb_distance = {{2{difference[RXEB_PTR_W-1]}}, difference};
    end
  endfunction

  // beat storage, written on rx_clk and read on clk by age
  reg  [ MRT_TAG_W-1:0] rxeb_mem_tag       [0:EB_DEPTH-1];
  reg  [MRT_BEAT_W-1:0] rxeb_mem_data      [0:EB_DEPTH-1];

  // resets, each side also held by the other side's reset
  wire                  rxeb_wr_core_rst_n;
  wire                  rxeb_rd_rx_rst_n;
  /* verilator lint_off SYNCASYNCNET */  // the bound checker samples the resets in disable iff
  wire                  rxeb_wr_rst_n;
  wire                  rxeb_rd_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  mrt_rst_sync u_wr_core_rst_sync (
      .clk      (rx_clk),
      .rst_n_in (rst_n),
      .rst_n_out(rxeb_wr_core_rst_n)
  );

  // The receive reset reaches the read side through a plain synchronizer, so
  // it asserts on a clk edge. An asynchronous clear here would land in the
  // middle of a clk cycle while mrt_fdec, mrt_lrx and mrt_sfb, which only
  // take rst_n, go on sampling the read side.
  mrt_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_rx_reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_rst_n),
      .q    (rxeb_rd_rx_rst_n)
  );

  assign rxeb_wr_rst_n = rx_rst_n & rxeb_wr_core_rst_n;
  assign rxeb_rd_rst_n = rxeb_rd_rx_rst_n;

  // ---------------------------------------------------------------------
  // write side, rx_clk
  // ---------------------------------------------------------------------
  reg  [RXEB_PTR_W-1:0] rxeb_wr_ptr;
  reg  [RXEB_PTR_W-1:0] rxeb_wr_gray;
  wire [RXEB_PTR_W-1:0] rxeb_wr_ptr_next;

  assign rxeb_wr_ptr_next = rxeb_wr_ptr + RXEB_STEP_1;

  always @(posedge rx_clk or negedge rxeb_wr_rst_n) begin
    if (!rxeb_wr_rst_n) begin
      rxeb_wr_ptr  <= {RXEB_PTR_W{1'b0}};
      rxeb_wr_gray <= {RXEB_PTR_W{1'b0}};
    end else if (rxeb_wr_valid) begin
      rxeb_wr_ptr  <= rxeb_wr_ptr_next;
      rxeb_wr_gray <= rxeb_wr_ptr_next ^ (rxeb_wr_ptr_next >> 1);
    end
  end

  always @(posedge rx_clk) begin
    if (rxeb_wr_valid) begin
      rxeb_mem_tag[rxeb_wr_ptr[RXEB_ADDR_W-1:0]]  <= rxeb_wr_tag;
      rxeb_mem_data[rxeb_wr_ptr[RXEB_ADDR_W-1:0]] <= rxeb_wr_data;
    end
  end

  // ---------------------------------------------------------------------
  // read side, clk
  // ---------------------------------------------------------------------
  wire [RXEB_PTR_W-1:0] rxeb_rd_rise_gray;
  wire [RXEB_PTR_W-1:0] rxeb_rd_fall_gray;

  // The write pointer is the phase reference. Its path to both first stages
  // is bounded in the constraints, so the bins of the estimate sit at known
  // ages.
  mrt_sync #(
      .WIDTH (RXEB_PTR_W),
      .STAGES(RXEB_SYNC_STAGES)
  ) u_rd_rise_sync (
      .clk  (clk),
      .rst_n(rxeb_rd_rst_n),
      .d    (rxeb_wr_gray),
      .q    (rxeb_rd_rise_gray)
  );

  mrt_sync #(
      .WIDTH        (RXEB_PTR_W),
      .STAGES       (RXEB_SYNC_STAGES),
      .FIRST_ON_FALL(1)
  ) u_rd_fall_sync (
      .clk  (clk),
      .rst_n(rxeb_rd_rst_n),
      .d    (rxeb_wr_gray),
      .q    (rxeb_rd_fall_gray)
  );

  reg  [   RXEB_PTR_W-1:0] rxeb_rd_ptr;
  reg  [   RXEB_PTR_W-1:0] rxeb_rd_rise_prev;
  reg                      rxeb_rd_run;
  reg                      rxeb_rd_wait;
  reg                      rxeb_rd_held;
  reg                      rxeb_rd_half_q;
  reg  [RXEB_SETTLE_W-1:0] rxeb_rd_settle;
  wire                     rxeb_rd_settled;
  reg  [ RXEB_QUIET_W-1:0] rxeb_rd_quiet;
  wire                     rxeb_rd_idle;

  // The rising-edge synchronizer gives its first real sample a cycle after
  // the falling-edge one, and the older sample a cycle after that, so we
  // hold the read side until all three show the write pointer. A start on
  // a stale sample would sit a beat or more above the band.
  assign rxeb_rd_settled = rxeb_rd_settle[RXEB_SETTLE_W-1];
  assign rxeb_rd_idle = (rxeb_rd_quiet == RXEB_QUIET_IDLE);

  // fill estimate for the read at the next edge
  wire [RXEB_PTR_W-1:0] rxeb_rd_rise_s0;
  wire [RXEB_PTR_W-1:0] rxeb_rd_fall_s0;
  wire [RXEB_PTR_W-1:0] rxeb_rd_second_s0;
  wire [RXEB_EST_W-1:0] rxeb_rd_est_s0;
  wire                  rxeb_rd_under_s0;
  wire                  rxeb_rd_over_s0;
  wire                  rxeb_rd_below_low_s0;
  wire                  rxeb_rd_above_high_s0;

  assign rxeb_rd_rise_s0 = rxeb_gray2bin(rxeb_rd_rise_gray);
  assign rxeb_rd_fall_s0 = rxeb_gray2bin(rxeb_rd_fall_gray);
  assign rxeb_rd_second_s0 = rxeb_rd_half_q ? rxeb_rd_rise_prev : rxeb_rd_fall_s0;
  assign rxeb_rd_est_s0 = rxeb_distance(
      rxeb_rd_rise_s0, rxeb_rd_ptr
  ) + rxeb_distance(
      rxeb_rd_second_s0, rxeb_rd_ptr
  ) + (rxeb_rd_half_q ? RXEB_EST_OFFSET_HALF : RXEB_EST_OFFSET_FULL);

  assign rxeb_rd_under_s0 = $signed(rxeb_rd_est_s0) < $signed(RXEB_UNDER);
  assign rxeb_rd_over_s0 = $signed(rxeb_rd_est_s0) >= $signed(RXEB_OVER);
  assign rxeb_rd_below_low_s0 = $signed(rxeb_rd_est_s0) < $signed(RXEB_LOW);
  assign rxeb_rd_above_high_s0 = $signed(rxeb_rd_est_s0) >= $signed(RXEB_HIGH);

  // Restart at the beat after the last one the falling-edge sample shows at
  // 16 lanes, and at the last one the rising-edge sample shows at 8 lanes.
  // Either way the estimate is 3 or 4 in the next cycle.
  wire [RXEB_PTR_W-1:0] rxeb_rd_restart_s0;

  assign rxeb_rd_restart_s0 = rxeb_rd_half_q ? rxeb_rd_rise_s0 - RXEB_STEP_1 : rxeb_rd_fall_s0;

  // head of the buffer
  wire [RXEB_ADDR_W-1:0] rxeb_rd_head_addr_s0;
  wire [RXEB_ADDR_W-1:0] rxeb_rd_next_addr_s0;
  wire [RXEB_ADDR_W-1:0] rxeb_rd_after_addr_s0;
  wire                   rxeb_rd_head_skip_s0;
  reg  [ RXEB_AHEAD-1:0] rxeb_rd_ahead_skip;
  reg  [ RXEB_PTR_W-1:0] rxeb_rd_last_step;
  wire                   rxeb_rd_early_skip_s0;
  wire                   rxeb_rd_slot_s0;
  wire                   rxeb_rd_start_s0;

  assign rxeb_rd_head_addr_s0 = rxeb_rd_ptr[RXEB_ADDR_W-1:0];
  assign rxeb_rd_next_addr_s0 = rxeb_rd_head_addr_s0 + RXEB_ADDR_STEP_1;
  assign rxeb_rd_after_addr_s0 = rxeb_rd_head_addr_s0 + RXEB_ADDR_STEP_2;
  assign rxeb_rd_head_skip_s0 = rxeb_mem_tag[rxeb_rd_head_addr_s0][MRT_TAG_SKIP];

  // The deletion select steers all 512 data bits, so its skip tag comes from
  // flops and not from the storage. Each edge loads the tags of the head and
  // the two slots behind it, and the step taken at that edge picks the new
  // head's. A deletion needs a fill of 5, so that head was written at least
  // 1.5 cycles (4 at 8 lanes) before the load, and a tag loaded during its
  // write is never picked for one. Insertion runs down to a fill of 1, where
  // the head may not be written a cycle ahead, so it keeps the tag read at
  // the read. That tag steers only the pointer step.
  assign rxeb_rd_early_skip_s0 = (rxeb_rd_last_step == RXEB_STEP_2) ? rxeb_rd_ahead_skip[2] :
      (rxeb_rd_last_step == RXEB_STEP_1) ? rxeb_rd_ahead_skip[1] : rxeb_rd_ahead_skip[0];
  assign rxeb_rd_slot_s0 = rxeb_rd_run ? ~rxeb_rd_wait : 1'b1;
  assign rxeb_rd_start_s0 = ~rxeb_rd_below_low_s0 & ~rxeb_rd_above_high_s0;

  // read decision
  reg                  rxeb_rd_take_s0;
  reg                  rxeb_rd_delete_s0;
  reg                  rxeb_rd_insert_s0;
  reg                  rxeb_rd_underflow_s0;
  reg                  rxeb_rd_overflow_s0;
  reg                  rxeb_rd_restart_now_s0;
  reg [RXEB_PTR_W-1:0] rxeb_rd_step_s0;

  always @* begin
    rxeb_rd_take_s0 = 1'b0;
    rxeb_rd_delete_s0 = 1'b0;
    rxeb_rd_insert_s0 = 1'b0;
    rxeb_rd_underflow_s0 = 1'b0;
    rxeb_rd_overflow_s0 = 1'b0;
    rxeb_rd_restart_now_s0 = 1'b0;
    rxeb_rd_step_s0 = RXEB_STEP_0;

    if (!rxeb_rd_run || !rxeb_rd_enable) begin
      // stopped: follow the writer at the set distance, start inside it
      // A head parked in the band behind a writer that has stopped (low
      // power, retrain) would start on a beat from before the pause. While
      // disabled we drop such beats until the head meets the write pointer.
      if (rxeb_rd_settled && rxeb_rd_above_high_s0) begin
        rxeb_rd_restart_now_s0 = 1'b1;
      end else if (rxeb_rd_settled && rxeb_rd_enable && rxeb_rd_start_s0) begin
        rxeb_rd_take_s0 = 1'b1;
        rxeb_rd_step_s0 = RXEB_STEP_1;
      end else if (rxeb_rd_settled && rxeb_rd_idle && !rxeb_rd_below_low_s0) begin
        rxeb_rd_step_s0 = RXEB_STEP_1;
      end
    end else if (rxeb_rd_slot_s0) begin
      if (rxeb_rd_under_s0) begin
        rxeb_rd_underflow_s0 = 1'b1;
      end else if (rxeb_rd_over_s0) begin
        rxeb_rd_overflow_s0 = 1'b1;
      end else if (rxeb_rd_early_skip_s0 && !rxeb_rd_held && rxeb_rd_above_high_s0) begin
        rxeb_rd_take_s0   = 1'b1;
        rxeb_rd_delete_s0 = 1'b1;
        rxeb_rd_step_s0   = RXEB_STEP_2;
      end else if (rxeb_rd_head_skip_s0 && !rxeb_rd_held && rxeb_rd_below_low_s0) begin
        rxeb_rd_take_s0   = 1'b1;
        rxeb_rd_insert_s0 = 1'b1;
      end else begin
        rxeb_rd_take_s0 = 1'b1;
        rxeb_rd_step_s0 = RXEB_STEP_1;
      end
    end
  end

  wire rxeb_rd_error_s0;

  assign rxeb_rd_error_s0 = rxeb_rd_underflow_s0 | rxeb_rd_overflow_s0;

  always @(posedge clk or negedge rxeb_rd_rst_n) begin
    if (!rxeb_rd_rst_n) begin
      rxeb_rd_ptr <= {RXEB_PTR_W{1'b0}};
      rxeb_rd_rise_prev <= {RXEB_PTR_W{1'b0}};
      rxeb_rd_run <= 1'b0;
      rxeb_rd_wait <= 1'b0;
      rxeb_rd_held <= 1'b0;
      rxeb_rd_half_q <= 1'b0;
      rxeb_rd_settle <= {RXEB_SETTLE_W{1'b0}};
      rxeb_rd_quiet <= {RXEB_QUIET_W{1'b0}};
      rxeb_rd_ahead_skip <= {RXEB_AHEAD{1'b0}};
      rxeb_rd_last_step <= RXEB_STEP_0;
    end else begin
      rxeb_rd_settle <= {rxeb_rd_settle[RXEB_SETTLE_W-2:0], 1'b1};
      rxeb_rd_ahead_skip <= {
        rxeb_mem_tag[rxeb_rd_after_addr_s0][MRT_TAG_SKIP],
        rxeb_mem_tag[rxeb_rd_next_addr_s0][MRT_TAG_SKIP],
        rxeb_rd_head_skip_s0
      };
      rxeb_rd_last_step <= rxeb_rd_step_s0;
      rxeb_rd_rise_prev <= rxeb_rd_rise_s0;
      if (rxeb_rd_rise_s0 != rxeb_rd_rise_prev) begin
        rxeb_rd_quiet <= {RXEB_QUIET_W{1'b0}};
      end else if (!rxeb_rd_idle) begin
        rxeb_rd_quiet <= rxeb_rd_quiet + 1'b1;
      end
      if (rxeb_rd_restart_now_s0) begin
        rxeb_rd_ptr <= rxeb_rd_restart_s0;
      end else begin
        rxeb_rd_ptr <= rxeb_rd_ptr + rxeb_rd_step_s0;
      end

      // the rate only changes while stopped
      if (!rxeb_rd_run) begin
        rxeb_rd_half_q <= rxeb_rd_half;
      end
      if (!rxeb_rd_enable || rxeb_rd_error_s0) begin
        rxeb_rd_run <= 1'b0;
      end else if (rxeb_rd_take_s0) begin
        rxeb_rd_run <= 1'b1;
      end
      rxeb_rd_wait <= rxeb_rd_half_q & rxeb_rd_take_s0;
      if (!rxeb_rd_enable || rxeb_rd_error_s0) begin
        rxeb_rd_held <= 1'b0;
      end else if (rxeb_rd_take_s0) begin
        rxeb_rd_held <= rxeb_rd_insert_s0;
      end
    end
  end

  // reported fill, clamped to the status field
  reg [RXEB_FILL_W-1:0] rxeb_rd_fill_s0;

  always @* begin
    if ($signed(rxeb_rd_est_s0) < 0) begin
      rxeb_rd_fill_s0 = {RXEB_FILL_W{1'b0}};
    end else if (rxeb_rd_est_s0 > {{(RXEB_EST_W - RXEB_FILL_W) {1'b0}}, RXEB_FILL_MAX}) begin
      rxeb_rd_fill_s0 = RXEB_FILL_MAX;
    end else begin
      rxeb_rd_fill_s0 = rxeb_rd_est_s0[RXEB_FILL_W-1:0];
    end
  end

  // output register
  // An overflow or underflow goes out as a skip beat in place of the beat
  // that could be wrong, which breaks the flit at the link layer.
  always @(posedge clk or negedge rxeb_rd_rst_n) begin
    if (!rxeb_rd_rst_n) begin
      rxeb_rd_valid <= 1'b0;
      rxeb_rd_tag <= {MRT_TAG_W{1'b0}};
      rxeb_underflow <= 1'b0;
      rxeb_overflow <= 1'b0;
      rxeb_skip_deleted <= 1'b0;
      rxeb_skip_inserted <= 1'b0;
      rxeb_fill <= {RXEB_FILL_W{1'b0}};
    end else begin
      rxeb_rd_valid <= rxeb_rd_take_s0 | rxeb_rd_error_s0;
      if (rxeb_rd_error_s0) begin
        rxeb_rd_tag <= RXEB_TAG_MARK;
      end else if (rxeb_rd_take_s0) begin
        rxeb_rd_tag <= rxeb_rd_delete_s0 ? rxeb_mem_tag[rxeb_rd_next_addr_s0] :
            rxeb_mem_tag[rxeb_rd_head_addr_s0];
      end
      rxeb_underflow <= rxeb_rd_underflow_s0;
      rxeb_overflow <= rxeb_rd_overflow_s0;
      rxeb_skip_deleted <= rxeb_rd_delete_s0;
      rxeb_skip_inserted <= rxeb_rd_insert_s0;
      rxeb_fill <= rxeb_rd_fill_s0;
    end
  end

  always @(posedge clk) begin
    if (rxeb_rd_take_s0) begin
      rxeb_rd_data <= rxeb_rd_delete_s0 ? rxeb_mem_data[rxeb_rd_next_addr_s0] :
          rxeb_mem_data[rxeb_rd_head_addr_s0];
    end
  end

endmodule
