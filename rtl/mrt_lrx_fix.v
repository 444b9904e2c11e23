// Check of a corrected flit in mrt_lrx. In the cycle the correction result
// leaves mrt_fdec_fix, we patch the header of the waiting flit and update its
// received CRC difference with the error pattern, so the flit is never read
// again. Each error slot looks up the weight of its byte position in one
// constant table and multiplies it by the error byte, and the sum of the
// slots is reduced once. A sum of all ones is the complement case, a
// nullified flit after correction. After a corrected flit is accepted, its symbols go
// out one per cycle with the beat lane that carried them, for the per-lane
// counters.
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
    lrx_fix_crc_null_s11,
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
  localparam LOW_W = SYM_W - 1;
  localparam PROD_W = CRC_W + LOW_W;
  localparam FOLD_W = LOW_W * CRC_W;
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
  output reg lrx_fix_crc_null_s11;
  output reg [MRT_HDR_W-1:0] lrx_fix_hdr_s11;
  output reg [MRT_FIX_W-1:0] lrx_fix_bytes_s11;
  output reg [MRT_FIX_W-1:0] lrx_fix_values_s11;
  output reg [MRT_FIX_COUNT_W-1:0] lrx_fix_count_s11;
  input wire lrx_fix_accept;
  output reg lrx_fix_lane_valid;
  output reg [MRT_BEAT_LANE_W-1:0] lrx_fix_lane;

  `include "mrt_crc_fn.vh"

  // Weight of each byte position, the CRC change of its bit 7 alone. Bit k of
  // the byte changes the CRC by the weight advanced 7 - k zero steps. The last
  // message byte weighs POLY and each earlier one is 8 steps further on, a CRC
  // byte flips its own bits and a parity byte leaves the CRC alone.
  function [TAB_W-1:0] fix_weights;
    input [CRC_W-1:0] last_weight;
    integer position;
    reg [CRC_W-1:0] weight;
    begin
      fix_weights = {TAB_W{1'b0}};
      weight = last_weight;
      for (position = MRT_CRC_BYTE - 1; position >= 0; position = position - 1) begin
        fix_weights[CRC_W*position+:CRC_W] = weight;
        weight = zero_run(weight, SYM_W);
      end
      for (position = MRT_CRC_BYTE; position < MRT_PARITY_BYTE; position = position + 1) begin
        fix_weights[CRC_W*position+:CRC_W] =
            {{(CRC_W - 1) {1'b0}}, 1'b1} << (SYM_W * (position - MRT_CRC_BYTE) + SYM_W - 1);
      end
    end
  endfunction

  // A product bit below the register end stands for the POLY multiple that
  // the remaining zero steps would fold in.
  function [FOLD_W-1:0] fix_fold_columns;
    input [CRC_W-1:0] first_column;
    integer low_bit;
    reg [CRC_W-1:0] column;
    begin
      column = first_column;
      for (low_bit = LOW_W - 1; low_bit >= 0; low_bit = low_bit - 1) begin
        fix_fold_columns[CRC_W*low_bit+:CRC_W] = column;
        column = zero_step(column);
      end
    end
  endfunction

  localparam [TAB_W-1:0] WEIGHTS = fix_weights(CRC_POLY);
  localparam [FOLD_W-1:0] FOLD_COLUMNS = fix_fold_columns(CRC_POLY);

  // carry-less product of each error byte and its weight
  wire [PROD_W-1:0] lrx_fix_product[0:SLOTS-1];

  genvar slot;
  genvar bit_index;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [POS_W-1:0] lrx_fix_pos = fdec_fix_bytes[POS_W*slot+:POS_W];
      wire [SYM_W-1:0] lrx_fix_value = fdec_fix_values[SYM_W*slot+:SYM_W];
      wire [CRC_W-1:0] lrx_fix_weight = WEIGHTS[CRC_W*lrx_fix_pos+:CRC_W];
      wire [PROD_W-1:0] lrx_fix_part[0:SYM_W];

      assign lrx_fix_part[0] = {PROD_W{1'b0}};

      for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin : g_bit
        assign lrx_fix_part[bit_index+1] = lrx_fix_part[bit_index] ^
            ({PROD_W{lrx_fix_value[bit_index]}} & ({{LOW_W{1'b0}}, lrx_fix_weight} << bit_index));
      end

      assign lrx_fix_product[slot] = lrx_fix_part[SYM_W];
    end
  endgenerate

  // header patch, and the CRC sum reduced once
  reg     [MRT_HDR_W-1:0] lrx_fix_patch;
  reg     [   PROD_W-1:0] lrx_fix_wide;
  reg     [    CRC_W-1:0] lrx_fix_sum;
  integer                 slot_index;
  integer                 hdr_byte;
  integer                 low_index;

  always @* begin
    lrx_fix_patch = {MRT_HDR_W{1'b0}};
    lrx_fix_wide  = {lrx_fix_diff, {LOW_W{1'b0}}};
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      lrx_fix_wide = lrx_fix_wide ^ lrx_fix_product[slot_index];
      for (hdr_byte = 0; hdr_byte < HDR_BYTES; hdr_byte = hdr_byte + 1) begin
        if (fdec_fix_bytes[POS_W*slot_index+:POS_W] == hdr_byte[POS_W-1:0]) begin
          lrx_fix_patch[SYM_W*hdr_byte+:SYM_W] = lrx_fix_patch[SYM_W*hdr_byte+:SYM_W] ^
              fdec_fix_values[SYM_W*slot_index+:SYM_W];
        end
      end
    end

    lrx_fix_sum = lrx_fix_wide[PROD_W-1:LOW_W];
    for (low_index = 0; low_index < LOW_W; low_index = low_index + 1) begin
      lrx_fix_sum = lrx_fix_sum ^
          ({CRC_W{lrx_fix_wide[low_index]}} & FOLD_COLUMNS[CRC_W*low_index+:CRC_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_fix_done_s11   <= 1'b0;
      lrx_fix_rs_ok_s11  <= 1'b0;
      lrx_fix_crc_ok_s11 <= 1'b0;
      lrx_fix_crc_null_s11 <= 1'b0;
      lrx_fix_hdr_s11    <= {MRT_HDR_W{1'b0}};
      lrx_fix_bytes_s11  <= {MRT_FIX_W{1'b0}};
      lrx_fix_values_s11 <= {MRT_FIX_W{1'b0}};
      lrx_fix_count_s11  <= {MRT_FIX_COUNT_W{1'b0}};
    end else begin
      lrx_fix_done_s11 <= fdec_fix_valid;
      if (fdec_fix_valid) begin
        lrx_fix_rs_ok_s11  <= (fdec_fix_count != {MRT_FIX_COUNT_W{1'b0}});
        lrx_fix_crc_ok_s11 <= ~|lrx_fix_sum;
        lrx_fix_crc_null_s11 <= &lrx_fix_sum;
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
