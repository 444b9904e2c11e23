// Sideband receiver. Both wires are oversampled through mrt_sync and the data
// bit is taken at each rising edge of the synchronized clock. After 64 bits
// the message is handed up with its CRC-8 verdict. The receiver only starts
// once the clock has been low for the gap time after reset, and a message
// still incomplete when the clock has been low that long is dropped.
module mrt_sb_rxphy (
    clk,
    rst_n,
    sb_rx_clk,
    sb_rx_data,
    msg_valid,
    msg_payload,
    msg_crc_ok
);

  // only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mrt_sb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WIRES = 2;
  localparam integer LAST_PAYLOAD_INDEX = MRT_SB_PAYLOAD_BITS - 1;
  localparam integer LAST_INDEX = MRT_SB_MSG_BITS - 1;
  localparam [MRT_SB_BIT_IDX_W-1:0] LAST_PAYLOAD_BIT = LAST_PAYLOAD_INDEX[MRT_SB_BIT_IDX_W-1:0];
  localparam [MRT_SB_BIT_IDX_W-1:0] LAST_BIT = LAST_INDEX[MRT_SB_BIT_IDX_W-1:0];
  localparam [MRT_SB_GAP_W-1:0] GAP_DONE = MRT_SB_GAP_CYCLES;

  input wire clk;
  input wire rst_n;
  input wire sb_rx_clk;
  input wire sb_rx_data;
  output reg msg_valid;
  output reg [MRT_SB_PAYLOAD_BITS-1:0] msg_payload;
  output reg msg_crc_ok;

  wire [           WIRES-1:0] sbrx_wires_s;
  wire                        sbrx_clk_s;
  wire                        sbrx_data_s;
  reg                         sbrx_clk_prev;
  reg  [    MRT_SB_GAP_W-1:0] sbrx_low_count;
  reg                         sbrx_armed;
  reg  [MRT_SB_BIT_IDX_W-1:0] sbrx_bit;
  reg  [ MRT_SB_MSG_BITS-2:0] sbrx_shift;
  reg  [    MRT_SB_CRC_W-1:0] sbrx_crc;

  wire                        sbrx_rise;
  wire                        sbrx_idle;
  wire                        sbrx_take;
  wire [    MRT_SB_CRC_W-1:0] sbrx_crc_base;
  wire                        sbrx_crc_feedback;
  wire [    MRT_SB_CRC_W-1:0] sbrx_crc_next;
  wire [ MRT_SB_MSG_BITS-1:0] sbrx_message;

  mrt_sync #(
      .WIDTH      (2),
      .STAGES     (2),
      .RESET_VALUE(2'b00)
  ) u_wire_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({sb_rx_data, sb_rx_clk}),
      .q    (sbrx_wires_s)
  );

  assign sbrx_clk_s  = sbrx_wires_s[0];
  assign sbrx_data_s = sbrx_wires_s[1];

  // edges and idle time
  assign sbrx_rise   = sbrx_clk_s && !sbrx_clk_prev;
  assign sbrx_idle   = !sbrx_clk_s && (sbrx_low_count == GAP_DONE - 6'd1);
  assign sbrx_take   = sbrx_rise && sbrx_armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbrx_clk_prev  <= 1'b0;
      sbrx_low_count <= 6'd0;
      sbrx_armed     <= 1'b0;
    end else begin
      sbrx_clk_prev <= sbrx_clk_s;
      if (sbrx_clk_s) begin
        sbrx_low_count <= 6'd0;
      end else if (sbrx_low_count != GAP_DONE) begin
        sbrx_low_count <= sbrx_low_count + 6'd1;
      end
      if (sbrx_idle) begin
        sbrx_armed <= 1'b1;
      end
    end
  end

  // serial CRC over bits 0 to 55
  assign sbrx_crc_base = (sbrx_bit == 6'd0) ? {MRT_SB_CRC_W{1'b0}} : sbrx_crc;
  assign sbrx_crc_feedback = sbrx_crc_base[MRT_SB_CRC_W-1] ^ sbrx_data_s;
  assign sbrx_crc_next = {sbrx_crc_base[MRT_SB_CRC_W-2:0], 1'b0} ^
      (sbrx_crc_feedback ? MRT_SB_CRC_POLY : {MRT_SB_CRC_W{1'b0}});
  assign sbrx_message = {sbrx_data_s, sbrx_shift};

  // bit count, partial messages dropped at idle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbrx_bit <= 6'd0;
      sbrx_crc <= {MRT_SB_CRC_W{1'b0}};
    end else if (sbrx_take) begin
      sbrx_bit <= sbrx_bit + 6'd1;
      if (sbrx_bit <= LAST_PAYLOAD_BIT) begin
        sbrx_crc <= sbrx_crc_next;
      end
    end else if (sbrx_idle) begin
      sbrx_bit <= 6'd0;
    end
  end

  always @(posedge clk) begin
    if (sbrx_take) begin
      sbrx_shift <= sbrx_message[MRT_SB_MSG_BITS-1:1];
    end
  end

  // complete message
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid <= 1'b0;
    end else begin
      msg_valid <= sbrx_take && (sbrx_bit == LAST_BIT);
    end
  end

  always @(posedge clk) begin
    if (sbrx_take && (sbrx_bit == LAST_BIT)) begin
      msg_payload <= sbrx_message[MRT_SB_PAYLOAD_LSB+:MRT_SB_PAYLOAD_BITS];
      msg_crc_ok  <= (sbrx_message[MRT_SB_CRC_LSB+:MRT_SB_CRC_W] == sbrx_crc);
    end
  end

endmodule
