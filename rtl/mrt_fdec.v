// Reed-Solomon syndromes of the two interleaved codewords of each received
// flit, accumulated beat by beat, and the per-flit verdict. Stage 1 reduces
// each flit beat to its contribution to the eight syndromes with constant
// XOR trees. Stage 2 folds that into the running syndromes (Horner over
// 32-symbol beats) and, on the closing beat, registers the verdict, so the
// verdict leaves two cycles after the closing beat. A well-formed flit with
// nonzero syndromes starts mrt_fdec_fix, whose result follows its verdict by
// exactly FIX_LATENCY cycles.
module mrt_fdec (
    clk,
    rst_n,
    rxeb_rd_valid,
    rxeb_rd_tag,
    rxeb_rd_data,
    fdec_verdict_valid,
    fdec_clean,
    fdec_fixable,
    fdec_syndromes,
    fdec_fix_valid,
    fdec_fix_bytes,
    fdec_fix_values,
    fdec_fix_count
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "mrt_rs_tab.vh"

  localparam SYM_W = MRT_SYM_W;
  localparam CODEWORDS = MRT_CODEWORDS;
  localparam SYNDROMES = MRT_SYNDROMES;
  localparam SYMS_PER_BEAT = MRT_BEAT_BYTES / CODEWORDS;
  localparam CW_BEAT_W = SYMS_PER_BEAT * SYM_W;
  localparam SYN_W = MRT_SYN_W;
  localparam GF_ORDER = 255;
  localparam [SYM_W-1:0] GF_POLY_LOW = 8'h1D;
  localparam IDX_W = MRT_BEAT_IDX_W;
  localparam [IDX_W-1:0] IDX_FIRST = 2'd0;
  localparam [IDX_W-1:0] IDX_CLOSE = 2'd3;
  localparam FIX_COUNT_W = MRT_FIX_COUNT_W;
  localparam FIX_W = MRT_FIX_W;

  input wire clk;
  input wire rst_n;
  input wire rxeb_rd_valid;
  input wire [MRT_TAG_W-1:0] rxeb_rd_tag;
  input wire [MRT_BEAT_W-1:0] rxeb_rd_data;
  output reg fdec_verdict_valid;
  output reg fdec_clean;
  output reg fdec_fixable;
  output reg [SYN_W-1:0] fdec_syndromes;
  output wire fdec_fix_valid;
  output wire [FIX_W-1:0] fdec_fix_bytes;
  output wire [FIX_W-1:0] fdec_fix_values;
  output wire [FIX_COUNT_W-1:0] fdec_fix_count;

  // GF(2^8) constants
  function [SYM_W-1:0] gf_mul;
    input [SYM_W-1:0] left;
    input [SYM_W-1:0] right;
    reg     [SYM_W-1:0] product;
    reg     [SYM_W-1:0] shifted;
    integer             bit_index;
    begin
      product = {SYM_W{1'b0}};
      shifted = left;
      for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
        if (right[bit_index]) product = product ^ shifted;
        shifted = {shifted[SYM_W-2:0], 1'b0} ^ (shifted[SYM_W-1] ? GF_POLY_LOW : {SYM_W{1'b0}});
      end
      gf_mul = product;
    end
  endfunction

  function [SYM_W-1:0] alpha_pow;
    input integer power;
    begin
      alpha_pow = MRT_GF_EXP[SYM_W*(power%GF_ORDER)+:SYM_W];
    end
  endfunction

  // input bits of x that feed bit out_bit of x * factor
  function [SYM_W-1:0] scale_mask;
    input [SYM_W-1:0] factor;
    input integer out_bit;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
        scale_mask[bit_index] = |(gf_mul(1 << bit_index, factor) & (1 << out_bit));
      end
    end
  endfunction

  // beat symbol m weighs alpha^(root * (31 - m)) inside the beat
  function [CW_BEAT_W-1:0] beat_mask;
    input integer root;
    input integer out_bit;
    integer sym;
    begin
      for (sym = 0; sym < SYMS_PER_BEAT; sym = sym + 1) begin
        beat_mask[SYM_W*sym+:SYM_W] =
            scale_mask(alpha_pow(root * (SYMS_PER_BEAT - 1 - sym)), out_bit);
      end
    end
  endfunction

  // beat decode
  wire             fdec_flit_beat;
  wire [IDX_W-1:0] fdec_beat_idx;

  assign fdec_flit_beat = rxeb_rd_valid & ~rxeb_rd_tag[MRT_TAG_SKIP];
  assign fdec_beat_idx  = rxeb_rd_tag[IDX_W-1:0];

  // stage 1, beat contribution
  wire [SYN_W-1:0] fdec_part;
  reg  [SYN_W-1:0] fdec_part_s1;
  reg              fdec_beat_s1;
  reg              fdec_first_s1;
  reg              fdec_close_s1;
  reg              fdec_formed_s1;

  // Framing as mrt_lrx sees it (beats 0, 1, 2 and 3 in a row without a skip
  // beat), so only a flit that can be kept waits for a correction. Such
  // flits close at least four beats apart.
  reg  [IDX_W-1:0] fdec_frame_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_frame_run <= {IDX_W{1'b0}};
    end else if (rxeb_rd_valid) begin
      if (fdec_flit_beat && (fdec_beat_idx == IDX_FIRST)) begin
        fdec_frame_run <= 2'd1;
      end else if (fdec_flit_beat && (fdec_beat_idx != IDX_CLOSE) &&
                   (fdec_beat_idx == fdec_frame_run)) begin
        fdec_frame_run <= fdec_frame_run + 1'b1;
      end else begin
        fdec_frame_run <= {IDX_W{1'b0}};
      end
    end
  end

  genvar cw, root, out_bit, sym;
  generate
    for (cw = 0; cw < CODEWORDS; cw = cw + 1) begin : g_cw
      wire [CW_BEAT_W-1:0] fdec_cw_beat;

      for (sym = 0; sym < SYMS_PER_BEAT; sym = sym + 1) begin : g_sym
        assign fdec_cw_beat[SYM_W*sym+:SYM_W] = rxeb_rd_data[SYM_W*(CODEWORDS*sym+cw)+:SYM_W];
      end

      for (root = 0; root < SYNDROMES; root = root + 1) begin : g_root
        for (out_bit = 0; out_bit < SYM_W; out_bit = out_bit + 1) begin : g_bit
          localparam [CW_BEAT_W-1:0] MASK = beat_mask(root, out_bit);
          assign fdec_part[SYM_W*(SYNDROMES*cw+root)+out_bit] = ^(fdec_cw_beat & MASK);
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_part_s1   <= {SYN_W{1'b0}};
      fdec_beat_s1   <= 1'b0;
      fdec_first_s1  <= 1'b0;
      fdec_close_s1  <= 1'b0;
      fdec_formed_s1 <= 1'b0;
    end else begin
      fdec_beat_s1   <= fdec_flit_beat;
      fdec_first_s1  <= fdec_flit_beat & (fdec_beat_idx == IDX_FIRST);
      fdec_close_s1  <= fdec_flit_beat & (fdec_beat_idx == IDX_CLOSE);
      fdec_formed_s1 <= (fdec_frame_run == IDX_CLOSE);
      if (fdec_flit_beat) fdec_part_s1 <= fdec_part;
    end
  end

  // stage 2, accumulate
  // A flit that starts without beat 0 still accumulates into whatever is held,
  // so its closing beat gets a verdict. mrt_lrx drops such a flit anyway.
  reg  [SYN_W-1:0] fdec_acc_s2;
  wire [SYN_W-1:0] fdec_acc_scaled;
  wire [SYN_W-1:0] fdec_acc_next;

  generate
    for (cw = 0; cw < CODEWORDS; cw = cw + 1) begin : g_acc_cw
      for (root = 0; root < SYNDROMES; root = root + 1) begin : g_acc_root
        for (out_bit = 0; out_bit < SYM_W; out_bit = out_bit + 1) begin : g_acc_bit
          localparam [SYM_W-1:0] MASK = scale_mask(alpha_pow(root * SYMS_PER_BEAT), out_bit);
          assign fdec_acc_scaled[SYM_W*(SYNDROMES*cw+root)+out_bit] =
              ^(fdec_acc_s2[SYM_W*(SYNDROMES*cw+root)+:SYM_W] & MASK);
        end
      end
    end
  endgenerate

  assign fdec_acc_next = fdec_first_s1 ? fdec_part_s1 : (fdec_acc_scaled ^ fdec_part_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_acc_s2 <= {SYN_W{1'b0}};
    end else if (fdec_beat_s1) begin
      fdec_acc_s2 <= fdec_acc_next;
    end
  end

  // verdict
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_verdict_valid <= 1'b0;
      fdec_clean         <= 1'b0;
      fdec_fixable       <= 1'b0;
      fdec_syndromes     <= {SYN_W{1'b0}};
    end else begin
      fdec_verdict_valid <= fdec_close_s1;
      if (fdec_close_s1) begin
        fdec_clean     <= ~|fdec_acc_next;
        fdec_fixable   <= (|fdec_acc_next) & fdec_formed_s1;
        fdec_syndromes <= fdec_acc_next;
      end
    end
  end

  // correction path
  mrt_fdec_fix u_fix (
      .clk               (clk),
      .rst_n             (rst_n),
      .fdec_fix_start    (fdec_verdict_valid & fdec_fixable),
      .fdec_fix_syndromes(fdec_syndromes),
      .fdec_fix_valid    (fdec_fix_valid),
      .fdec_fix_bytes    (fdec_fix_bytes),
      .fdec_fix_values   (fdec_fix_values),
      .fdec_fix_count    (fdec_fix_count)
  );

endmodule
