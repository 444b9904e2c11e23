// Check of a corrected flit in mrt_lrx. In the cycle the correction result
// leaves mrt_fdec_fix, we patch the header of the waiting flit and update its
// received CRC difference with the error pattern, one constant column table
// per byte position and error bit, so the flit is never read again. After a
// corrected flit is accepted, its symbols go out one per cycle with the beat
// lane that carried them, for the per-lane counters.
module mrt_lrx_fix (
    clk,
    rst_n,
    fdec_fix_valid,
    fdec_fix_bytes,
    fdec_fix_values,
    fdec_fix_count,
    lrx_fix_hdr,
    lrx_fix_diff,
    lrx_fix_done_s11,
    lrx_fix_rs_ok_s11,
    lrx_fix_crc_ok_s11,
    lrx_fix_hdr_s11,
    lrx_fix_bytes_s11,
    lrx_fix_values_s11,
    lrx_fix_count_s11,
    lrx_fix_accept,
    lrx_fix_lane_valid,
    lrx_fix_lane
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CRC_W = MRT_CRC_W;
  localparam SYM_W = MRT_SYM_W;
  localparam SLOTS = MRT_FIX_SLOTS;
  localparam POS_W = MRT_BYTE_IDX_W;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam TAB_W = MRT_FLIT_BYTES * CRC_W;
  localparam HDR_BYTES = MRT_HDR_W / SYM_W;
  localparam LANE_LSB = 2;

  input wire clk;
  input wire rst_n;
  input wire fdec_fix_valid;
  input wire [MRT_FIX_W-1:0] fdec_fix_bytes;
  input wire [MRT_FIX_W-1:0] fdec_fix_values;
  input wire [MRT_FIX_COUNT_W-1:0] fdec_fix_count;
  input wire [MRT_HDR_W-1:0] lrx_fix_hdr;
  input wire [CRC_W-1:0] lrx_fix_diff;
  output reg lrx_fix_done_s11;
  output reg lrx_fix_rs_ok_s11;
  output reg lrx_fix_crc_ok_s11;
  output reg [MRT_HDR_W-1:0] lrx_fix_hdr_s11;
  output reg [MRT_FIX_W-1:0] lrx_fix_bytes_s11;
  output reg [MRT_FIX_W-1:0] lrx_fix_values_s11;
  output reg [MRT_FIX_COUNT_W-1:0] lrx_fix_count_s11;
  input wire lrx_fix_accept;
  output reg lrx_fix_lane_valid;
  output reg [MRT_BEAT_LANE_W-1:0] lrx_fix_lane;

  `include "mrt_crc_fn.vh"

  // Column of bit k of every byte position. Message bit i of the 1,952 CRC
  // bits leaves POLY shifted by the 1,951 - i zero bits behind it, a CRC
  // field bit flips itself, and a parity byte leaves the CRC alone.
  function [TAB_W-1:0] fix_columns;
    input integer bit_index;
    integer position;
    reg [CRC_W-1:0] column;
    begin
      fix_columns = {TAB_W{1'b0}};
      column = zero_run(CRC_POLY, SYM_W - 1 - bit_index);
      for (position = MRT_CRC_BYTE - 1; position >= 0; position = position - 1) begin
        fix_columns[CRC_W*position+:CRC_W] = column;
        column = zero_run(column, SYM_W);
      end
      for (position = MRT_CRC_BYTE; position < MRT_PARITY_BYTE; position = position + 1) begin
        fix_columns[CRC_W*position+:CRC_W] =
            {{(CRC_W - 1) {1'b0}}, 1'b1} << (SYM_W * (position - MRT_CRC_BYTE) + bit_index);
      end
    end
  endfunction

  // CRC change of each error slot
  wire [CRC_W-1:0] lrx_fix_term[0:SLOTS-1];

  genvar slot;
  genvar bit_index;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [POS_W-1:0] lrx_fix_pos = fdec_fix_bytes[POS_W*slot+:POS_W];
      wire [SYM_W-1:0] lrx_fix_value = fdec_fix_values[SYM_W*slot+:SYM_W];
      wire [CRC_W-1:0] lrx_fix_part[0:SYM_W];

      assign lrx_fix_part[0] = {CRC_W{1'b0}};

      for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin : g_bit
        localparam [TAB_W-1:0] COLUMNS = fix_columns(bit_index);
        assign lrx_fix_part[bit_index+1] = lrx_fix_part[bit_index] ^
            ({CRC_W{lrx_fix_value[bit_index]}} & COLUMNS[CRC_W*lrx_fix_pos+:CRC_W]);
      end

      assign lrx_fix_term[slot] = lrx_fix_part[SYM_W];
    end
  endgenerate

  // header patch and CRC update
  reg     [MRT_HDR_W-1:0] lrx_fix_patch;
  reg     [    CRC_W-1:0] lrx_fix_sum;
  integer                 slot_index;
  integer                 hdr_byte;

  always @* begin
    lrx_fix_patch = {MRT_HDR_W{1'b0}};
    lrx_fix_sum   = lrx_fix_diff;
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      lrx_fix_sum = lrx_fix_sum ^ lrx_fix_term[slot_index];
      for (hdr_byte = 0; hdr_byte < HDR_BYTES; hdr_byte = hdr_byte + 1) begin
        if (fdec_fix_bytes[POS_W*slot_index+:POS_W] == hdr_byte[POS_W-1:0]) begin
          lrx_fix_patch[SYM_W*hdr_byte+:SYM_W] = lrx_fix_patch[SYM_W*hdr_byte+:SYM_W] ^
              fdec_fix_values[SYM_W*slot_index+:SYM_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_fix_done_s11   <= 1'b0;
      lrx_fix_rs_ok_s11  <= 1'b0;
      lrx_fix_crc_ok_s11 <= 1'b0;
      lrx_fix_hdr_s11    <= {MRT_HDR_W{1'b0}};
      lrx_fix_bytes_s11  <= {MRT_FIX_W{1'b0}};
      lrx_fix_values_s11 <= {MRT_FIX_W{1'b0}};
      lrx_fix_count_s11  <= {MRT_FIX_COUNT_W{1'b0}};
    end else begin
      lrx_fix_done_s11 <= fdec_fix_valid;
      if (fdec_fix_valid) begin
        lrx_fix_rs_ok_s11  <= (fdec_fix_count != {MRT_FIX_COUNT_W{1'b0}});
        lrx_fix_crc_ok_s11 <= ~|lrx_fix_sum;
        lrx_fix_hdr_s11    <= lrx_fix_hdr ^ lrx_fix_patch;
        lrx_fix_bytes_s11  <= fdec_fix_bytes;
        lrx_fix_values_s11 <= fdec_fix_values;
        lrx_fix_count_s11  <= fdec_fix_count;
      end
    end
  end

  // corrected symbols to their lanes, one per cycle
  // Accepted corrections are at least four cycles apart, so the list is
  // always empty when the next one loads.
  reg [      MRT_FIX_W-1:0] lrx_lane_bytes;
  reg [MRT_FIX_COUNT_W-1:0] lrx_lane_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_lane_bytes     <= {MRT_FIX_W{1'b0}};
      lrx_lane_left      <= {MRT_FIX_COUNT_W{1'b0}};
      lrx_fix_lane_valid <= 1'b0;
      lrx_fix_lane       <= {MRT_BEAT_LANE_W{1'b0}};
    end else begin
      lrx_fix_lane_valid <= 1'b0;
      if (lrx_fix_accept) begin
        lrx_fix_lane_valid <= 1'b1;
        lrx_fix_lane       <= lrx_fix_bytes_s11[LANE_LSB+:MRT_BEAT_LANE_W];
        lrx_lane_bytes     <= lrx_fix_bytes_s11 >> POS_W;
        lrx_lane_left      <= lrx_fix_count_s11 - 1'b1;
      end else if (lrx_lane_left != {MRT_FIX_COUNT_W{1'b0}}) begin
        lrx_fix_lane_valid <= 1'b1;
        lrx_fix_lane       <= lrx_lane_bytes[LANE_LSB+:MRT_BEAT_LANE_W];
        lrx_lane_bytes     <= lrx_lane_bytes >> POS_W;
        lrx_lane_left      <= lrx_lane_left - 1'b1;
      end
    end
  end

endmodule
