// CRC-32 check of received flits, one beat per cycle. Stage 1 reduces the beat
// to its contribution with zero start state (512 bits for beats 0 to 2, the
// 416 bits up to the CRC field for beat 3). Stage 2 folds it into the running
// remainder and, on the closing beat, compares the result with the received
// CRC, so lrx_crc_ok_s2 is valid two cycles after the closing beat. A CRC
// field equal to the complement of the computed CRC marks a nullified flit,
// and that compare runs beside the first one in the same stage. The
// difference of the two goes out as well, for the check of a corrected flit.
module mrt_lrx_crc (
    clk,
    rst_n,
    lrx_crc_beat,
    lrx_crc_first,
    lrx_crc_close,
    lrx_crc_data,
    lrx_crc_ok_s2,
    lrx_crc_null_s2,
    lrx_crc_diff_s2
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire lrx_crc_beat;
  input wire lrx_crc_first;
  input wire lrx_crc_close;
  input wire [MRT_BEAT_W-1:0] lrx_crc_data;
  output reg lrx_crc_ok_s2;
  output reg lrx_crc_null_s2;
  output reg [MRT_CRC_W-1:0] lrx_crc_diff_s2;

  localparam CRC_W = MRT_CRC_W;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam FULL_BITS = MRT_BEAT_W;
  localparam LAST_BITS = MRT_CRC_BEAT3_LSB;

  `include "mrt_crc_fn.vh"

  // Data bit i of an n-bit block with zero start state leaves POLY shifted
  // by the n-1-i zero bits behind it. Bits at or above n stay zero.
  function [FULL_BITS*CRC_W-1:0] data_columns;
    input integer bits;
    integer bit_index;
    reg [CRC_W-1:0] column;
    begin
      column = CRC_POLY;
      for (bit_index = FULL_BITS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (bit_index >= bits) begin
          data_columns[CRC_W*bit_index+:CRC_W] = {CRC_W{1'b0}};
        end else begin
          data_columns[CRC_W*bit_index+:CRC_W] = column;
          column = zero_step(column);
        end
      end
    end
  endfunction

  function [CRC_W*CRC_W-1:0] state_columns;
    input integer bits;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin
        state_columns[CRC_W*bit_index+:CRC_W] =
            zero_run({{(CRC_W - 1) {1'b0}}, 1'b1} << bit_index, bits);
      end
    end
  endfunction

  localparam [FULL_BITS*CRC_W-1:0] FULL_DATA_COLS = data_columns(FULL_BITS);
  localparam [FULL_BITS*CRC_W-1:0] LAST_DATA_COLS = data_columns(LAST_BITS);
  localparam [CRC_W*CRC_W-1:0] FULL_STATE_COLS = state_columns(FULL_BITS);
  localparam [CRC_W*CRC_W-1:0] LAST_STATE_COLS = state_columns(LAST_BITS);
  localparam [CRC_W-1:0] FIRST_STATE = zero_run(CRC_INIT, FULL_BITS);

  // parallel updates
  function [CRC_W-1:0] crc_data_full;
    input [FULL_BITS-1:0] data;
    integer bit_index;
    begin
      crc_data_full = {CRC_W{1'b0}};
      for (bit_index = 0; bit_index < FULL_BITS; bit_index = bit_index + 1) begin
        crc_data_full = crc_data_full ^ ({CRC_W{data[bit_index]}} & FULL_DATA_COLS[CRC_W*bit_index+:CRC_W]);
      end
    end
  endfunction

  function [CRC_W-1:0] crc_data_last;
    input [LAST_BITS-1:0] data;
    integer bit_index;
    begin
      crc_data_last = {CRC_W{1'b0}};
      for (bit_index = 0; bit_index < LAST_BITS; bit_index = bit_index + 1) begin
        crc_data_last = crc_data_last ^ ({CRC_W{data[bit_index]}} & LAST_DATA_COLS[CRC_W*bit_index+:CRC_W]);
      end
    end
  endfunction

  function [CRC_W-1:0] crc_state_full;
    input [CRC_W-1:0] state;
    integer bit_index;
    begin
      crc_state_full = {CRC_W{1'b0}};
      for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin
        crc_state_full = crc_state_full ^ ({CRC_W{state[bit_index]}} & FULL_STATE_COLS[CRC_W*bit_index+:CRC_W]);
      end
    end
  endfunction

  function [CRC_W-1:0] crc_state_last;
    input [CRC_W-1:0] state;
    integer bit_index;
    begin
      crc_state_last = {CRC_W{1'b0}};
      for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin
        crc_state_last = crc_state_last ^ ({CRC_W{state[bit_index]}} & LAST_STATE_COLS[CRC_W*bit_index+:CRC_W]);
      end
    end
  endfunction

  // stage 1, beat contribution
  reg  [CRC_W-1:0] lrx_crc_part_s1;
  reg  [CRC_W-1:0] lrx_crc_rx_s1;
  reg              lrx_crc_beat_s1;
  reg              lrx_crc_first_s1;
  reg              lrx_crc_close_s1;
  wire [CRC_W-1:0] lrx_crc_part;

  assign lrx_crc_part = lrx_crc_close ? crc_data_last(
      lrx_crc_data[LAST_BITS-1:0]
  ) : crc_data_full(
      lrx_crc_data
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_crc_part_s1  <= {CRC_W{1'b0}};
      lrx_crc_rx_s1    <= {CRC_W{1'b0}};
      lrx_crc_beat_s1  <= 1'b0;
      lrx_crc_first_s1 <= 1'b0;
      lrx_crc_close_s1 <= 1'b0;
    end else begin
      lrx_crc_beat_s1  <= lrx_crc_beat;
      lrx_crc_first_s1 <= lrx_crc_first;
      lrx_crc_close_s1 <= lrx_crc_close;
      if (lrx_crc_beat) lrx_crc_part_s1 <= lrx_crc_part;
      if (lrx_crc_close) lrx_crc_rx_s1 <= lrx_crc_data[MRT_CRC_BEAT3_LSB+:CRC_W];
    end
  end

  // stage 2, fold and compare
  // Like mrt_fdec, a flit without beat 0 folds into whatever is held. Such a
  // flit is malformed and dropped, so its CRC result does not matter.
  reg  [CRC_W-1:0] lrx_crc_acc_s2;
  wire [CRC_W-1:0] lrx_crc_final;

  assign lrx_crc_final = crc_state_last(lrx_crc_acc_s2) ^ lrx_crc_part_s1 ^ CRC_INIT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_crc_acc_s2  <= {CRC_W{1'b0}};
      lrx_crc_ok_s2   <= 1'b0;
      lrx_crc_null_s2 <= 1'b0;
      lrx_crc_diff_s2 <= {CRC_W{1'b0}};
    end else begin
      if (lrx_crc_beat_s1) begin
        lrx_crc_acc_s2 <= lrx_crc_part_s1 ^
            (lrx_crc_first_s1 ? FIRST_STATE : crc_state_full(lrx_crc_acc_s2));
      end
      if (lrx_crc_close_s1) begin
        lrx_crc_ok_s2   <= (lrx_crc_final == lrx_crc_rx_s1);
        lrx_crc_null_s2 <= (lrx_crc_final == ~lrx_crc_rx_s1);
        lrx_crc_diff_s2 <= lrx_crc_final ^ lrx_crc_rx_s1;
      end
    end
  end

endmodule
