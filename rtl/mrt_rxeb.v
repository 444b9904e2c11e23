// Receive elastic buffer: tagged beats cross from rx_clk to clk in a flop array.
//
// The write side never stalls. It stores each beat with the lap of its write
// pointer and publishes a gray write pointer. The read side estimates the
// fill as its synchronized view of that pointer plus the beats the
// synchronizer still hides, takes every skip decision from that estimate,
// and reads slots before their write is visible to it. The lap stored with
// a slot tells exactly whether the beat read is the expected one, an older
// one (underflow) or a newer one (overflow).
module mrt_rxeb #(
    parameter EB_DEPTH = 8
) (
    rx_clk,
    rx_rst_n,
    rxeb_wr_valid,
    rxeb_wr_tag,
    rxeb_wr_data,
    rxeb_wr_overflow,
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

  localparam RXEB_ADDR_W = $clog2(EB_DEPTH);
  localparam RXEB_PTR_W = RXEB_ADDR_W + MRT_EB_LAP_W;
  localparam RXEB_SYNC_STAGES = 2;

  // Fill targets, in beats held at the moment of the read. The synchronizer
  // hides two beats at 16 lanes and one at 8 lanes, and a delivery can only
  // start once the head beat is visible.
  localparam [RXEB_PTR_W-1:0] RXEB_NOMINAL = (EB_DEPTH >= 8) ? 3 : 2;
  localparam [RXEB_PTR_W-1:0] RXEB_LOW = RXEB_NOMINAL;
  localparam [RXEB_PTR_W-1:0] RXEB_HIGH = RXEB_NOMINAL;
  localparam [RXEB_PTR_W-1:0] RXEB_HIDDEN_FULL = 2;
  localparam [RXEB_PTR_W-1:0] RXEB_HIDDEN_HALF = 1;
  localparam [RXEB_PTR_W-1:0] RXEB_START_FULL = (RXEB_NOMINAL > 3) ? RXEB_NOMINAL : 3;
  localparam [RXEB_PTR_W-1:0] RXEB_START_HALF = (RXEB_NOMINAL > 2) ? RXEB_NOMINAL : 2;

  localparam [RXEB_PTR_W-1:0] RXEB_STEP_0 = 0;
  localparam [RXEB_PTR_W-1:0] RXEB_STEP_1 = 1;
  localparam [RXEB_PTR_W-1:0] RXEB_STEP_2 = 2;
  localparam [MRT_EB_LAP_W-1:0] RXEB_LAP_SAME = 0;
  localparam [MRT_EB_LAP_W-1:0] RXEB_LAP_OLDER = {MRT_EB_LAP_W{1'b1}};

  // write side, rx_clk
  input wire rx_clk;
  input wire rx_rst_n;
  input wire rxeb_wr_valid;
  input wire [MRT_TAG_W-1:0] rxeb_wr_tag;
  input wire [MRT_BEAT_W-1:0] rxeb_wr_data;
  output reg rxeb_wr_overflow;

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
  output reg [MRT_EB_FILL_W-1:0] rxeb_fill;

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

  function [MRT_EB_LAP_W-1:0] rxeb_lap_at;
    input [EB_DEPTH*MRT_EB_LAP_W-1:0] laps;
    input [RXEB_ADDR_W-1:0] addr;
    integer slot;
    begin
      rxeb_lap_at = {MRT_EB_LAP_W{1'b0}};
      for (slot = 0; slot < EB_DEPTH; slot = slot + 1) begin
        if (addr == slot[RXEB_ADDR_W-1:0]) begin
          rxeb_lap_at = laps[slot*MRT_EB_LAP_W+:MRT_EB_LAP_W];
        end
      end
    end
  endfunction

  // beat storage, written on rx_clk and read on clk
  reg  [            MRT_TAG_W-1:0] rxeb_mem_tag       [0:EB_DEPTH-1];
  reg  [           MRT_BEAT_W-1:0] rxeb_mem_data      [0:EB_DEPTH-1];
  reg  [EB_DEPTH*MRT_EB_LAP_W-1:0] rxeb_mem_lap;

  // crossings
  reg  [           RXEB_PTR_W-1:0] rxeb_wr_gray;
  reg                              rxeb_rd_ovf_toggle;

  // resets, each side also held by the other side's reset
  wire                             rxeb_wr_core_rst_n;
  wire                             rxeb_rd_rx_rst_n;
  /* verilator lint_off SYNCASYNCNET */  // the bound checker samples the resets in disable iff
  wire                             rxeb_wr_rst_n;
  wire                             rxeb_rd_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  mrt_rst_sync u_wr_core_rst_sync (
      .clk      (rx_clk),
      .rst_n_in (rst_n),
      .rst_n_out(rxeb_wr_core_rst_n)
  );

  mrt_rst_sync u_rd_rx_rst_sync (
      .clk      (clk),
      .rst_n_in (rx_rst_n),
      .rst_n_out(rxeb_rd_rx_rst_n)
  );

  assign rxeb_wr_rst_n = rx_rst_n & rxeb_wr_core_rst_n;
  assign rxeb_rd_rst_n = rst_n & rxeb_rd_rx_rst_n;

  // ---------------------------------------------------------------------
  // write side, rx_clk
  // ---------------------------------------------------------------------
  reg     [  RXEB_PTR_W-1:0] rxeb_wr_ptr;
  reg                        rxeb_wr_ovf_seen;
  wire                       rxeb_wr_ovf_sync;
  wire    [ RXEB_ADDR_W-1:0] rxeb_wr_addr_s0;
  wire    [MRT_EB_LAP_W-1:0] rxeb_wr_lap_s0;
  wire    [  RXEB_PTR_W-1:0] rxeb_wr_ptr_next;
  integer                    wr_slot;

  mrt_sync #(
      .WIDTH (1),
      .STAGES(RXEB_SYNC_STAGES)
  ) u_wr_ovf_sync (
      .clk  (rx_clk),
      .rst_n(rxeb_wr_rst_n),
      .d    (rxeb_rd_ovf_toggle),
      .q    (rxeb_wr_ovf_sync)
  );

  assign rxeb_wr_addr_s0  = rxeb_wr_ptr[RXEB_ADDR_W-1:0];
  assign rxeb_wr_lap_s0   = rxeb_wr_ptr[RXEB_PTR_W-1:RXEB_ADDR_W];
  assign rxeb_wr_ptr_next = rxeb_wr_ptr + RXEB_STEP_1;

  // Slots reset to the lap before the first one, so a slot not yet written
  // reads as older than any beat the read side can expect.
  always @(posedge rx_clk or negedge rxeb_wr_rst_n) begin
    if (!rxeb_wr_rst_n) begin
      rxeb_wr_ptr <= {RXEB_PTR_W{1'b0}};
      rxeb_wr_gray <= {RXEB_PTR_W{1'b0}};
      rxeb_mem_lap <= {EB_DEPTH{RXEB_LAP_OLDER}};
      rxeb_wr_ovf_seen <= 1'b0;
      rxeb_wr_overflow <= 1'b0;
    end else begin
      if (rxeb_wr_valid) begin
        rxeb_wr_ptr  <= rxeb_wr_ptr_next;
        rxeb_wr_gray <= rxeb_wr_ptr_next ^ (rxeb_wr_ptr_next >> 1);
      end
      for (wr_slot = 0; wr_slot < EB_DEPTH; wr_slot = wr_slot + 1) begin
        if (rxeb_wr_valid && rxeb_wr_addr_s0 == wr_slot[RXEB_ADDR_W-1:0]) begin
          rxeb_mem_lap[wr_slot*MRT_EB_LAP_W+:MRT_EB_LAP_W] <= rxeb_wr_lap_s0;
        end
      end
      rxeb_wr_ovf_seen <= rxeb_wr_ovf_sync;
      rxeb_wr_overflow <= rxeb_wr_ovf_sync ^ rxeb_wr_ovf_seen;
    end
  end

  always @(posedge rx_clk) begin
    if (rxeb_wr_valid) begin
      rxeb_mem_tag[rxeb_wr_addr_s0]  <= rxeb_wr_tag;
      rxeb_mem_data[rxeb_wr_addr_s0] <= rxeb_wr_data;
    end
  end

  // ---------------------------------------------------------------------
  // read side, clk
  // ---------------------------------------------------------------------
  reg  [RXEB_PTR_W-1:0] rxeb_rd_ptr;
  reg                   rxeb_rd_run;
  reg                   rxeb_rd_held;
  reg                   rxeb_rd_phase;
  reg                   rxeb_rd_half_q;
  wire [RXEB_PTR_W-1:0] rxeb_rd_wgray_sync;

  mrt_sync #(
      .WIDTH (RXEB_PTR_W),
      .STAGES(RXEB_SYNC_STAGES)
  ) u_rd_wptr_sync (
      .clk  (clk),
      .rst_n(rxeb_rd_rst_n),
      .d    (rxeb_wr_gray),
      .q    (rxeb_rd_wgray_sync)
  );

  // fill estimate, a signed count
  wire [              RXEB_PTR_W-1:0] rxeb_rd_wptr_s0;
  wire [              RXEB_PTR_W-1:0] rxeb_rd_hidden_s0;
  wire [              RXEB_PTR_W-1:0] rxeb_rd_start_s0;
  wire [              RXEB_PTR_W-1:0] rxeb_rd_fill_s0;
  wire                                rxeb_rd_fill_neg_s0;
  /* verilator lint_off UNUSEDSIGNAL */  // zero extension, the field takes the low bits
  wire [MRT_EB_FILL_W+RXEB_PTR_W-1:0] rxeb_rd_fill_wide_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                rxeb_rd_above_high_s0;
  wire                                rxeb_rd_below_low_s0;
  wire                                rxeb_rd_at_start_s0;

  assign rxeb_rd_wptr_s0 = rxeb_gray2bin(rxeb_rd_wgray_sync);
  assign rxeb_rd_hidden_s0 = rxeb_rd_half_q ? RXEB_HIDDEN_HALF : RXEB_HIDDEN_FULL;
  assign rxeb_rd_start_s0 = rxeb_rd_half_q ? RXEB_START_HALF : RXEB_START_FULL;
  assign rxeb_rd_fill_s0 = rxeb_rd_wptr_s0 - rxeb_rd_ptr + rxeb_rd_hidden_s0;
  assign rxeb_rd_fill_neg_s0 = rxeb_rd_fill_s0[RXEB_PTR_W-1];
  assign rxeb_rd_fill_wide_s0 = {{MRT_EB_FILL_W{1'b0}}, rxeb_rd_fill_s0};
  assign rxeb_rd_above_high_s0 = !rxeb_rd_fill_neg_s0 && rxeb_rd_fill_s0 > RXEB_HIGH;
  assign rxeb_rd_below_low_s0 = rxeb_rd_fill_neg_s0 || rxeb_rd_fill_s0 < RXEB_LOW;
  assign rxeb_rd_at_start_s0 = !rxeb_rd_fill_neg_s0 && rxeb_rd_fill_s0 >= rxeb_rd_start_s0;

  // head of the buffer and the lap found in its slots
  wire [  RXEB_PTR_W-1:0] rxeb_rd_next_ptr_s0;
  wire [ RXEB_ADDR_W-1:0] rxeb_rd_head_addr_s0;
  wire [ RXEB_ADDR_W-1:0] rxeb_rd_next_addr_s0;
  wire [MRT_EB_LAP_W-1:0] rxeb_rd_head_lap_diff_s0;
  wire [MRT_EB_LAP_W-1:0] rxeb_rd_next_lap_diff_s0;
  wire                    rxeb_rd_head_older_s0;
  wire                    rxeb_rd_head_same_s0;
  wire                    rxeb_rd_next_same_s0;
  wire                    rxeb_rd_head_skip_s0;
  wire                    rxeb_rd_slot_s0;
  wire                    rxeb_rd_go_s0;

  assign rxeb_rd_next_ptr_s0 = rxeb_rd_ptr + RXEB_STEP_1;
  assign rxeb_rd_head_addr_s0 = rxeb_rd_ptr[RXEB_ADDR_W-1:0];
  assign rxeb_rd_next_addr_s0 = rxeb_rd_next_ptr_s0[RXEB_ADDR_W-1:0];
  assign rxeb_rd_head_lap_diff_s0 = rxeb_lap_at(
      rxeb_mem_lap, rxeb_rd_head_addr_s0
  ) - rxeb_rd_ptr[RXEB_PTR_W-1:RXEB_ADDR_W];
  assign rxeb_rd_next_lap_diff_s0 = rxeb_lap_at(
      rxeb_mem_lap, rxeb_rd_next_addr_s0
  ) - rxeb_rd_next_ptr_s0[RXEB_PTR_W-1:RXEB_ADDR_W];
  assign rxeb_rd_head_older_s0 = (rxeb_rd_head_lap_diff_s0 == RXEB_LAP_OLDER);
  assign rxeb_rd_head_same_s0 = (rxeb_rd_head_lap_diff_s0 == RXEB_LAP_SAME);
  assign rxeb_rd_next_same_s0 = (rxeb_rd_next_lap_diff_s0 == RXEB_LAP_SAME);
  assign rxeb_rd_head_skip_s0 = rxeb_mem_tag[rxeb_rd_head_addr_s0][MRT_TAG_SKIP];
  assign rxeb_rd_slot_s0 = ~rxeb_rd_half_q | rxeb_rd_phase;
  assign rxeb_rd_go_s0 = rxeb_rd_run | rxeb_rd_at_start_s0;

  // read decision
  reg                  rxeb_rd_take_s0;
  reg                  rxeb_rd_delete_s0;
  reg                  rxeb_rd_insert_s0;
  reg                  rxeb_rd_underflow_s0;
  reg                  rxeb_rd_overflow_s0;
  reg                  rxeb_rd_resync_s0;
  reg [RXEB_PTR_W-1:0] rxeb_rd_step_s0;

  always @* begin
    rxeb_rd_take_s0 = 1'b0;
    rxeb_rd_delete_s0 = 1'b0;
    rxeb_rd_insert_s0 = 1'b0;
    rxeb_rd_underflow_s0 = 1'b0;
    rxeb_rd_overflow_s0 = 1'b0;
    rxeb_rd_resync_s0 = 1'b0;
    rxeb_rd_step_s0 = RXEB_STEP_0;

    if (!rxeb_rd_enable) begin
      rxeb_rd_resync_s0 = 1'b1;
    end else if (rxeb_rd_slot_s0 && rxeb_rd_go_s0) begin
      if (rxeb_rd_head_older_s0) begin
        // the head beat is late, so it is read again once visible
        rxeb_rd_underflow_s0 = 1'b1;
      end else if (!rxeb_rd_head_same_s0) begin
        rxeb_rd_overflow_s0 = 1'b1;
        rxeb_rd_resync_s0   = 1'b1;
      end else if (rxeb_rd_head_skip_s0 && !rxeb_rd_held && rxeb_rd_above_high_s0 &&
                   rxeb_rd_next_same_s0) begin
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

  always @(posedge clk or negedge rxeb_rd_rst_n) begin
    if (!rxeb_rd_rst_n) begin
      rxeb_rd_ptr <= {RXEB_PTR_W{1'b0}};
      rxeb_rd_run <= 1'b0;
      rxeb_rd_held <= 1'b0;
      rxeb_rd_phase <= 1'b0;
      rxeb_rd_half_q <= 1'b0;
      rxeb_rd_ovf_toggle <= 1'b0;
    end else begin
      // an overflow or a pause drops whatever the buffer holds
      if (rxeb_rd_resync_s0) begin
        rxeb_rd_ptr <= rxeb_rd_wptr_s0;
      end else begin
        rxeb_rd_ptr <= rxeb_rd_ptr + rxeb_rd_step_s0;
      end
      rxeb_rd_phase <= ~rxeb_rd_phase;
      rxeb_rd_ovf_toggle <= rxeb_rd_ovf_toggle ^ rxeb_rd_overflow_s0;
      if (!rxeb_rd_run) begin
        rxeb_rd_half_q <= rxeb_rd_half;
      end
      if (!rxeb_rd_enable || rxeb_rd_underflow_s0 || rxeb_rd_overflow_s0) begin
        rxeb_rd_run <= 1'b0;
      end else if (rxeb_rd_take_s0) begin
        rxeb_rd_run <= 1'b1;
      end
      if (!rxeb_rd_enable || rxeb_rd_overflow_s0) begin
        rxeb_rd_held <= 1'b0;
      end else if (rxeb_rd_take_s0) begin
        rxeb_rd_held <= rxeb_rd_insert_s0;
      end
    end
  end

  // output register
  always @(posedge clk or negedge rxeb_rd_rst_n) begin
    if (!rxeb_rd_rst_n) begin
      rxeb_rd_valid <= 1'b0;
      rxeb_rd_tag <= {MRT_TAG_W{1'b0}};
      rxeb_underflow <= 1'b0;
      rxeb_overflow <= 1'b0;
      rxeb_skip_deleted <= 1'b0;
      rxeb_skip_inserted <= 1'b0;
      rxeb_fill <= {MRT_EB_FILL_W{1'b0}};
    end else begin
      rxeb_rd_valid <= rxeb_rd_take_s0;
      if (rxeb_rd_take_s0) begin
        rxeb_rd_tag <= rxeb_rd_delete_s0 ? rxeb_mem_tag[rxeb_rd_next_addr_s0] :
            rxeb_mem_tag[rxeb_rd_head_addr_s0];
      end
      rxeb_underflow <= rxeb_rd_underflow_s0;
      rxeb_overflow <= rxeb_rd_overflow_s0;
      rxeb_skip_deleted <= rxeb_rd_delete_s0;
      rxeb_skip_inserted <= rxeb_rd_insert_s0;
      // a negative estimate reads as an empty buffer
      if (rxeb_rd_fill_neg_s0) begin
        rxeb_fill <= {MRT_EB_FILL_W{1'b0}};
      end else begin
        rxeb_fill <= rxeb_rd_fill_wide_s0[MRT_EB_FILL_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rxeb_rd_take_s0) begin
      rxeb_rd_data <= rxeb_rd_delete_s0 ? rxeb_mem_data[rxeb_rd_next_addr_s0] :
          rxeb_mem_data[rxeb_rd_head_addr_s0];
    end
  end

endmodule
