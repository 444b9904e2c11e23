// Sideband transmitter. A loaded 56-bit payload goes out bit 0 first at clk/4,
// two cycles of clock low then two high per bit, with data changing as the
// clock falls. The CRC-8 is built serially while the payload bits leave and
// follows as bits 56 to 63. After a message both wires stay low for the gap
// before the next load is taken.
module mrt_sb_txphy (
    clk,
    rst_n,
    load_valid,
    load_payload,
    load_ready,
    sb_tx_clk,
    sb_tx_data
);

  // only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mrt_sb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PHASE_LOW_FIRST = 2'd0;
  localparam PHASE_RISE = 2'd1;
  localparam PHASE_LAST = 2'd3;
  localparam integer LAST_PAYLOAD_INDEX = MRT_SB_PAYLOAD_BITS - 1;
  localparam integer LAST_INDEX = MRT_SB_MSG_BITS - 1;
  localparam [MRT_SB_BIT_IDX_W-1:0] LAST_PAYLOAD_BIT = LAST_PAYLOAD_INDEX[MRT_SB_BIT_IDX_W-1:0];
  localparam [MRT_SB_BIT_IDX_W-1:0] LAST_BIT = LAST_INDEX[MRT_SB_BIT_IDX_W-1:0];
  localparam [MRT_SB_GAP_W-1:0] GAP_DONE = MRT_SB_GAP_CYCLES;

  input wire clk;
  input wire rst_n;
  input wire load_valid;
  input wire [MRT_SB_PAYLOAD_BITS-1:0] load_payload;
  output wire load_ready;
  output reg sb_tx_clk;
  output reg sb_tx_data;

  reg                         sbtx_busy;
  reg  [  MRT_SB_PHASE_W-1:0] sbtx_phase;
  reg  [MRT_SB_BIT_IDX_W-1:0] sbtx_bit;
  reg  [    MRT_SB_GAP_W-1:0] sbtx_gap;
  reg  [ MRT_SB_MSG_BITS-1:0] sbtx_shift;
  reg  [    MRT_SB_CRC_W-1:0] sbtx_crc;

  wire                        sbtx_load;
  wire                        sbtx_bit_end;
  wire                        sbtx_crc_feedback;
  wire [    MRT_SB_CRC_W-1:0] sbtx_crc_next;
  wire                        sbtx_next_data;

  assign load_ready = !sbtx_busy && (sbtx_gap == GAP_DONE);
  assign sbtx_load = load_valid && load_ready;
  assign sbtx_bit_end = sbtx_busy && (sbtx_phase == PHASE_LAST);

  // serial CRC over the payload bits
  assign sbtx_crc_feedback = sbtx_crc[MRT_SB_CRC_W-1] ^ sbtx_shift[0];
  assign sbtx_crc_next = {sbtx_crc[MRT_SB_CRC_W-2:0], 1'b0} ^
      (sbtx_crc_feedback ? MRT_SB_CRC_POLY : {MRT_SB_CRC_W{1'b0}});

  // the first CRC bit follows payload bit 55
  assign sbtx_next_data = (sbtx_bit == LAST_PAYLOAD_BIT) ? sbtx_crc_next[0] : sbtx_shift[1];

  // bit sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbtx_busy  <= 1'b0;
      sbtx_phase <= PHASE_LOW_FIRST;
      sbtx_bit   <= 6'd0;
      sbtx_gap   <= 6'd0;
      sbtx_crc   <= {MRT_SB_CRC_W{1'b0}};
    end else if (sbtx_load) begin
      sbtx_busy  <= 1'b1;
      sbtx_phase <= PHASE_LOW_FIRST;
      sbtx_bit   <= 6'd0;
      sbtx_crc   <= {MRT_SB_CRC_W{1'b0}};
    end else if (sbtx_busy) begin
      sbtx_phase <= sbtx_phase + 2'd1;
      if (sbtx_bit_end) begin
        if (sbtx_bit <= LAST_PAYLOAD_BIT) begin
          sbtx_crc <= sbtx_crc_next;
        end
        if (sbtx_bit == LAST_BIT) begin
          sbtx_busy <= 1'b0;
          sbtx_gap  <= 6'd0;
        end else begin
          sbtx_bit <= sbtx_bit + 6'd1;
        end
      end
    end else if (sbtx_gap != GAP_DONE) begin
      sbtx_gap <= sbtx_gap + 6'd1;
    end
  end

  // payload shifter, the CRC is dropped in behind bit 55
  always @(posedge clk) begin
    if (sbtx_load) begin
      sbtx_shift <= {{MRT_SB_CRC_W{1'b0}}, load_payload};
    end else if (sbtx_bit_end) begin
      sbtx_shift <= {1'b0, sbtx_shift[MRT_SB_MSG_BITS-1:1]};
      if (sbtx_bit == LAST_PAYLOAD_BIT) begin
        sbtx_shift[MRT_SB_CRC_W-1:0] <= sbtx_crc_next;
      end
    end
  end

  // wires
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_tx_clk  <= 1'b0;
      sb_tx_data <= 1'b0;
    end else if (sbtx_load) begin
      sb_tx_data <= load_payload[0];
    end else if (sbtx_busy) begin
      if (sbtx_phase == PHASE_RISE) begin
        sb_tx_clk <= 1'b1;
      end
      if (sbtx_bit_end) begin
        sb_tx_clk  <= 1'b0;
        sb_tx_data <= (sbtx_bit == LAST_BIT) ? 1'b0 : sbtx_next_data;
      end
    end
  end

endmodule
