// Resets and clock crossings of mrt_rxln. Both crossings run back to back
// through mrt_cdc_bus, so the far side is refreshed every few cycles and a
// test start pulse travels as a toggle. The done of a window comes back with
// the start toggle that opened it, and only the done of the latest start is
// passed on to training. Either reset clears the front end and
// both crossings. The core reset clears both sides at once, while a receive
// reset reaches the clk side through a synchronizer, two or three clk cycles
// after the receive side.
module mrt_rxln_cross (
    clk,
    rst_n,
    rx_clk,
    rx_rst_n,
    trn_rx_mode,
    trn_rx_width8,
    trn_rx_map,
    trn_rx_test_start,
    cross_rx_rst_n,
    cross_mode_rx,
    cross_width8_rx,
    cross_map_rx,
    cross_test_start_rx,
    cross_start_tgl_rx,
    cross_lost_rx,
    cross_active_rx,
    cross_deskewed_rx,
    cross_done_tgl_rx,
    cross_done_tag_rx,
    cross_errors_rx,
    cross_good_rx,
    cross_id_rx,
    cross_locked_rx,
    rxln_lane_locked,
    rxln_lane_id,
    rxln_test_done,
    rxln_lane_good,
    rxln_lane_errors,
    rxln_deskewed,
    rxln_active,
    rxln_align_lost,
    rxln_rx_reset
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, only some used here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MAP_W = MRT_LANES * MRT_LANE_IDX_W;
  localparam ID_ALL_W = MRT_PHYS_LANES * MRT_LANE_IDX_W;
  localparam ERR_W = 11;
  localparam ERR_ALL_W = MRT_PHYS_LANES * ERR_W;
  localparam LANE_INFO_W = ERR_ALL_W + MRT_PHYS_LANES + ID_ALL_W + MRT_PHYS_LANES;
  localparam CFG_W = 1 + 1 + MAP_W + 2;
  localparam STATUS_W = 5 + LANE_INFO_W;
  localparam DONE_BIT = LANE_INFO_W;
  localparam DESKEWED_BIT = LANE_INFO_W + 1;
  localparam ACTIVE_BIT = LANE_INFO_W + 2;
  localparam LOST_BIT = LANE_INFO_W + 3;
  localparam DONE_TAG_BIT = LANE_INFO_W + 4;

  localparam [MRT_LANE_MODE_W-1:0] MODE_OFF = 2'd0;
  localparam [MRT_LANE_MODE_W-1:0] MODE_DATA = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire rx_clk;
  input wire rx_rst_n;
  input wire [MRT_LANE_MODE_W-1:0] trn_rx_mode;
  input wire trn_rx_width8;
  input wire [MAP_W-1:0] trn_rx_map;
  input wire trn_rx_test_start;
  output wire cross_rx_rst_n;
  output reg [MRT_LANE_MODE_W-1:0] cross_mode_rx;
  output reg cross_width8_rx;
  output reg [MAP_W-1:0] cross_map_rx;
  output reg cross_test_start_rx;
  output reg cross_start_tgl_rx;
  input wire cross_lost_rx;
  input wire cross_active_rx;
  input wire cross_deskewed_rx;
  input wire cross_done_tgl_rx;
  input wire cross_done_tag_rx;
  input wire [ERR_ALL_W-1:0] cross_errors_rx;
  input wire [MRT_PHYS_LANES-1:0] cross_good_rx;
  input wire [ID_ALL_W-1:0] cross_id_rx;
  input wire [MRT_PHYS_LANES-1:0] cross_locked_rx;
  output reg [MRT_PHYS_LANES-1:0] rxln_lane_locked;
  output reg [ID_ALL_W-1:0] rxln_lane_id;
  output reg rxln_test_done;
  output reg [MRT_PHYS_LANES-1:0] rxln_lane_good;
  output reg [ERR_ALL_W-1:0] rxln_lane_errors;
  output reg rxln_deskewed;
  output reg rxln_active;
  output reg rxln_align_lost;
  output wire rxln_rx_reset;

  // resets
  wire cross_any_rst_n;
  wire cross_core_rst_n;

  assign cross_any_rst_n = rst_n & rx_rst_n;

  mrt_rst_sync u_rst_rx (
      .clk      (rx_clk),
      .rst_n_in (cross_any_rst_n),
      .rst_n_out(cross_rx_rst_n)
  );

  // The clk side takes the receive reset through a plain synchronizer, so
  // that it asserts on a clk edge like the core reset of mrt_trn, which
  // reads these flops.
  mrt_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_rx_reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_rst_n),
      .q    (cross_core_rst_n)
  );

  // Training gets its own copy of the receive reset, one stage longer, so
  // that it sees the front end out of reset no earlier than the clk side.
  wire cross_rx_run;

  mrt_sync #(
      .WIDTH      (1),
      .STAGES     (3),
      .RESET_VALUE(1'b0)
  ) u_rx_run_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_rst_n),
      .q    (cross_rx_run)
  );

  assign rxln_rx_reset = ~cross_rx_run;

  // configuration into the receive clock
  reg              cross_start_tgl_q;
  wire [CFG_W-1:0] cross_cfg_src;
  wire             cross_cfg_busy;
  wire [CFG_W-1:0] cross_cfg_dst;
  wire             cross_cfg_valid;

  always @(posedge clk or negedge cross_core_rst_n) begin
    if (!cross_core_rst_n) begin
      cross_start_tgl_q <= 1'b0;
    end else if (trn_rx_test_start) begin
      cross_start_tgl_q <= ~cross_start_tgl_q;
    end
  end

  assign cross_cfg_src = {cross_start_tgl_q, trn_rx_width8, trn_rx_map, trn_rx_mode};

  mrt_cdc_bus #(
      .WIDTH(CFG_W)
  ) u_cfg_cdc (
      .src_clk  (clk),
      .src_rst_n(cross_core_rst_n),
      .src_data (cross_cfg_src),
      .src_valid(!cross_cfg_busy),
      .src_busy (cross_cfg_busy),
      .dst_clk  (rx_clk),
      .dst_rst_n(cross_rx_rst_n),
      .dst_data (cross_cfg_dst),
      .dst_valid(cross_cfg_valid)
  );

  always @(posedge rx_clk or negedge cross_rx_rst_n) begin
    if (!cross_rx_rst_n) begin
      cross_mode_rx       <= MODE_OFF;
      cross_width8_rx     <= 1'b0;
      cross_map_rx        <= {MAP_W{1'b0}};
      cross_start_tgl_rx  <= 1'b0;
      cross_test_start_rx <= 1'b0;
    end else begin
      cross_test_start_rx <= 1'b0;
      if (cross_cfg_valid) begin
        {cross_start_tgl_rx, cross_width8_rx, cross_map_rx, cross_mode_rx} <= cross_cfg_dst;
        cross_test_start_rx <= cross_cfg_dst[CFG_W-1] ^ cross_start_tgl_rx;
      end
    end
  end

  // status back to clk
  wire [STATUS_W-1:0] cross_status_src;
  wire                cross_status_busy;
  wire [STATUS_W-1:0] cross_status_dst;
  wire                cross_status_valid;

  assign cross_status_src = {
    cross_done_tag_rx,
    cross_lost_rx,
    cross_active_rx,
    cross_deskewed_rx,
    cross_done_tgl_rx,
    cross_errors_rx,
    cross_good_rx,
    cross_id_rx,
    cross_locked_rx
  };

  mrt_cdc_bus #(
      .WIDTH(STATUS_W)
  ) u_status_cdc (
      .src_clk  (rx_clk),
      .src_rst_n(cross_rx_rst_n),
      .src_data (cross_status_src),
      .src_valid(!cross_status_busy),
      .src_busy (cross_status_busy),
      .dst_clk  (clk),
      .dst_rst_n(cross_core_rst_n),
      .dst_data (cross_status_dst),
      .dst_valid(cross_status_valid)
  );

  reg  cross_done_tgl_q;
  wire cross_trn_data;
  wire cross_start_tgl_next;

  assign cross_trn_data = (trn_rx_mode == MODE_DATA);
  assign cross_start_tgl_next = cross_start_tgl_q ^ trn_rx_test_start;

  // The data mode flags are dropped as soon as training leaves data mode. A
  // front end reset leaves rxln_align_lost set until then.
  always @(posedge clk or negedge cross_core_rst_n) begin
    if (!cross_core_rst_n) begin
      rxln_lane_locked <= {MRT_PHYS_LANES{1'b0}};
      rxln_lane_id     <= {ID_ALL_W{1'b0}};
      rxln_lane_good   <= {MRT_PHYS_LANES{1'b0}};
      rxln_lane_errors <= {ERR_ALL_W{1'b0}};
      cross_done_tgl_q <= 1'b0;
      rxln_test_done   <= 1'b0;
      rxln_deskewed    <= 1'b0;
      rxln_active      <= 1'b0;
      rxln_align_lost  <= 1'b1;
    end else begin
      rxln_test_done <= 1'b0;
      if (cross_status_valid) begin
        {rxln_lane_errors, rxln_lane_good, rxln_lane_id, rxln_lane_locked} <=
            cross_status_dst[LANE_INFO_W-1:0];
        cross_done_tgl_q <= cross_status_dst[DONE_BIT];
        // A done of an older window is dropped, also against a start in this
        // cycle. One tag bit is enough because mrt_trn leaves at least 256
        // cycles between starts, far longer than both crossings take.
        rxln_test_done <= (cross_status_dst[DONE_BIT] ^ cross_done_tgl_q) &&
            (cross_status_dst[DONE_TAG_BIT] == cross_start_tgl_next);
      end
      if (!cross_trn_data) begin
        rxln_deskewed   <= 1'b0;
        rxln_active     <= 1'b0;
        rxln_align_lost <= 1'b0;
      end else if (cross_status_valid) begin
        rxln_deskewed <= cross_status_dst[DESKEWED_BIT];
        rxln_active   <= cross_status_dst[ACTIVE_BIT];
        if (cross_status_dst[LOST_BIT]) begin
          rxln_align_lost <= 1'b1;
        end
      end
    end
  end

endmodule
