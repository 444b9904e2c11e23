// One Horner step of the two interleaved RS(128,124) encoders. The flit is
// taken as four 32-symbol chunks per codeword, so the remainder after a beat
// is rs_acc * x^32 + chunk(x) mod g(x), with rs_acc zero for beat 0. After
// beat 3 (parity bytes masked to zero by the caller) rs_parity holds bytes
// 248 to 255 in flit order. Both maps are constant GF(2) matrices, so every
// output bit is one XOR tree.
module mrt_ftx_rs (
    rs_beat,
    rs_acc,
    rs_parity
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, only some used here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "mrt_rs_tab.vh"

  localparam SYM_W = 8;
  localparam SYM_BIT_W = 3;
  localparam RS_PARITY_BYTES = 8;
  localparam RS_PARITY_W = SYM_W * RS_PARITY_BYTES;
  localparam RS_CHUNK_SYMBOLS = 32;
  localparam RS_NSYM = 4;
  localparam REM_W = SYM_W * RS_NSYM;
  localparam [SYM_W-1:0] GF_POLY_LOW = 8'h1D;

  input wire [MRT_BEAT_W-1:0] rs_beat;
  input wire [RS_PARITY_W-1:0] rs_acc;
  output wire [RS_PARITY_W-1:0] rs_parity;

  function [SYM_W-1:0] gf_times_alpha;
    input [SYM_W-1:0] value;
    begin
      gf_times_alpha = {value[6:0], 1'b0} ^ (value[7] ? GF_POLY_LOW : 8'h00);
    end
  endfunction

  function [SYM_W-1:0] gf_mul;
    input [SYM_W-1:0] left;
    input [SYM_W-1:0] right;
    integer bit_index;
    reg [SYM_W-1:0] shifted;
    reg [SYM_W-1:0] product;
    begin
      shifted = left;
      product = 8'h00;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        if (right[bit_index]) begin
          product = product ^ shifted;
        end
        shifted = gf_times_alpha(shifted);
      end
      gf_mul = product;
    end
  endfunction

  // multiply by x modulo g(x), coefficient of x^k in bits 8k+7:8k
  function [REM_W-1:0] rs_times_x;
    input [REM_W-1:0] rem;
    reg [SYM_W-1:0] top;
    begin
      top = rem[31:24];
      rs_times_x = {rem[23:0], 8'h00} ^ {gf_mul(top, MRT_RS_GEN_3), gf_mul(top, MRT_RS_GEN_2),
                                         gf_mul(top, MRT_RS_GEN_1), gf_mul(top, MRT_RS_GEN_0)};
    end
  endfunction

  // Parity byte q belongs to codeword q mod 2 and is the coefficient of
  // x^(3 - q/2), because the highest-degree parity symbol is sent first.
  function [MRT_BEAT_W-1:0] rs_beat_mask;
    input integer parity_bit;
    integer codeword;
    integer coef;
    reg [SYM_BIT_W-1:0] out_bit;
    integer degree;
    integer beat_byte;
    integer bit_index;
    reg [REM_W-1:0] rem;
    reg [SYM_W-1:0] term;
    begin
      codeword = (parity_bit / 8) % 2;
      coef = RS_NSYM - 1 - (parity_bit / 16);
      out_bit = parity_bit[2:0];
      rs_beat_mask = {MRT_BEAT_W{1'b0}};
      rem = 32'h0000_0001;
      for (degree = 0; degree < RS_CHUNK_SYMBOLS; degree = degree + 1) begin
        term = rem[8*coef+:8];
        beat_byte = 2 * (RS_CHUNK_SYMBOLS - 1 - degree) + codeword;
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          rs_beat_mask[8*beat_byte+bit_index] = term[out_bit];
          term = gf_times_alpha(term);
        end
        rem = rs_times_x(rem);
      end
    end
  endfunction

  function [RS_PARITY_W-1:0] rs_acc_mask;
    input integer parity_bit;
    integer codeword;
    integer coef;
    reg [SYM_BIT_W-1:0] out_bit;
    integer in_coef;
    integer in_byte;
    integer bit_index;
    reg [REM_W-1:0] rem;
    reg [SYM_W-1:0] term;
    begin
      codeword = (parity_bit / 8) % 2;
      coef = RS_NSYM - 1 - (parity_bit / 16);
      out_bit = parity_bit[2:0];
      rs_acc_mask = {RS_PARITY_W{1'b0}};
      rem = 32'h0000_0001;
      for (in_coef = 0; in_coef < RS_CHUNK_SYMBOLS; in_coef = in_coef + 1) begin
        rem = rs_times_x(rem);
      end
      for (in_coef = 0; in_coef < RS_NSYM; in_coef = in_coef + 1) begin
        term = rem[8*coef+:8];
        in_byte = 2 * (RS_NSYM - 1 - in_coef) + codeword;
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          rs_acc_mask[8*in_byte+bit_index] = term[out_bit];
          term = gf_times_alpha(term);
        end
        rem = rs_times_x(rem);
      end
    end
  endfunction

  genvar parity_bit;
  generate
    for (parity_bit = 0; parity_bit < RS_PARITY_W; parity_bit = parity_bit + 1) begin : g_bit
      localparam [MRT_BEAT_W-1:0] BEAT_MASK = rs_beat_mask(parity_bit);
      localparam [RS_PARITY_W-1:0] ACC_MASK = rs_acc_mask(parity_bit);
      assign rs_parity[parity_bit] = (^(rs_beat & BEAT_MASK)) ^ (^(rs_acc & ACC_MASK));
    end
  endgenerate

endmodule
