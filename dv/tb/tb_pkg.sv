// Testbench reference models: flit CRC and Reed-Solomon, line coding, sideband framing.
`timescale 1ns / 1fs
/* verilator lint_off UNUSEDPARAM */  // constants shared by several testbenches
package tb_pkg;

  // geometry
  localparam int PHYS_LANES = 18;
  localparam int LOGICAL_LANES = 16;
  localparam int LANE_BITS = 32;
  localparam int PHY_BITS = 576;
  localparam int BEAT_BITS = 512;
  localparam int FLIT_BITS = 2048;
  localparam int CRC_BYTE = 244;
  localparam int PARITY_BYTE = 248;

  // link states as reported in STATUS
  localparam int ST_DOWN = 0;
  localparam int ST_DETECT = 1;
  localparam int ST_LANE_TEST = 2;
  localparam int ST_CONFIG = 3;
  localparam int ST_ALIGN = 4;
  localparam int ST_ACTIVE = 5;
  localparam int ST_RETRAIN = 6;
  localparam int ST_LOW_POWER = 7;

  // line patterns
  localparam bit [31:0] TS_MARKER = 32'hB3C7_0F2D;
  localparam bit [31:0] SKIP_WORD = 32'h8E3B_55C1;
  localparam bit [31:0] SDS_WORD = 32'hD2F0_961E;
  localparam int TS_WORDS = 8;
  localparam int MATCH_MIN_16 = 12;
  localparam int MATCH_MIN_8 = 6;

  // header types
  localparam bit [1:0] TYPE_NOP = 2'd0;
  localparam bit [1:0] TYPE_PAYLOAD = 2'd1;

  // sideband opcodes and training kinds
  localparam bit [3:0] SB_ACK = 4'h0;
  localparam bit [3:0] SB_NAK = 4'h1;
  localparam bit [3:0] SB_REG_RD = 4'h2;
  localparam bit [3:0] SB_REG_WR = 4'h3;
  localparam bit [3:0] SB_REG_CPL = 4'h4;
  localparam bit [3:0] SB_TRN = 4'h5;
  localparam bit [3:0] SB_LP = 4'h6;
  localparam bit [3:0] SB_FWD = 4'h7;
  localparam bit [3:0] SB_ERR_RPT = 4'h8;
  localparam bit [3:0] SB_IRQ = 4'h9;
  localparam bit [3:0] SB_SYNC = 4'hA;
  localparam bit [3:0] TRN_DETECT = 4'd0;
  localparam bit [3:0] TRN_LANES = 4'd1;
  localparam bit [3:0] TRN_ALIGNED = 4'd2;
  localparam bit [3:0] TRN_DOWN = 4'd3;
  localparam bit [3:0] LP_REQ = 4'd0;
  localparam bit [3:0] LP_GRANT = 4'd1;
  localparam bit [3:0] LP_DECLINE = 4'd2;
  localparam bit [3:0] LP_CONFIRM = 4'd3;
  localparam bit [3:0] LP_ABORT = 4'd4;
  localparam bit [3:0] LP_ENTER = 4'd5;
  localparam bit [3:0] LP_CANCEL = 4'd6;
  localparam bit [3:0] LP_WAKE = 4'd7;

  // training set word idx on physical transmit lane
  function automatic bit [31:0] ts_word(input int idx, input bit [7:0] lane);
    bit [7:0] id;
    id = lane;
    case (idx)
      0: return TS_MARKER;
      1: return {16'hC35A, ~id, id};
      2: return 32'h5A5A_0FF0;
      3: return 32'h4B4B_1EE1;
      4: return 32'h7878_2DD2;
      5: return 32'h6969_3CC3;
      6: return 32'h1E1E_4BB4;
      default: return 32'h0F0F_5AA5;
    endcase
  endfunction

  // lane number carried by TS word 1, or -1 if the word is not well formed
  function automatic int ts_lane_id(input bit [31:0] word);
    if (word[31:16] != 16'hC35A || word[15:8] != ~word[7:0]) return -1;
    return int'(word[7:0]);
  endfunction

  // scrambler
  function automatic bit [22:0] scr_seed(input int lane);
    case (lane)
      0: return 23'h651715;
      1: return 23'h3462A9;
      2: return 23'h134785;
      3: return 23'h24BD72;
      4: return 23'h5E5BCE;
      5: return 23'h0760D7;
      6: return 23'h36BB4D;
      7: return 23'h5E5703;
      8: return 23'h1C22BE;
      9: return 23'h764403;
      10: return 23'h74133C;
      11: return 23'h05A8C2;
      12: return 23'h435943;
      13: return 23'h4D5E0C;
      14: return 23'h7C6BB0;
      default: return 23'h69078F;
    endcase
  endfunction

  // 32 keystream bits, earliest in bit 0, and the state advanced past them
  function automatic bit [31:0] scr_word(inout bit [22:0] state);
    bit [31:0] keys;
    for (int i = 0; i < 32; i++) begin
      keys[i] = state[22];
      state   = {state[21:0], state[22] ^ state[17]};
    end
    return keys;
  endfunction

  // header
  function automatic bit [31:0] make_hdr(input bit [1:0] kind, input bit [1:0] stack,
                                         input bit [7:0] seq, input bit [7:0] ack, input bit nak,
                                         input bit [1:0] cr_stack, input bit [7:0] cr_count);
    return {1'b0, cr_count, cr_stack, nak, ack, seq, stack, kind};
  endfunction

  function automatic bit [7:0] flit_byte(input bit [FLIT_BITS-1:0] flit, input int idx);
    return flit[8*idx+:8];
  endfunction

  // lookup tables, built on first use
  bit [31:0] crc_table[256];
  bit [7:0] gf_exp[512];
  bit [7:0] gf_log[256];
  bit [7:0] rs_gen[5];
  bit tables_ready = 1'b0;

  function automatic void build_tables();
    bit [31:0] crc;
    bit [ 8:0] x;
    bit [ 7:0] poly[5];
    if (tables_ready) return;

    for (int b = 0; b < 256; b++) begin
      crc = 32'(b);
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      crc_table[b] = crc;
    end

    // GF(2^8) over 0x11D, generator 2
    x = 9'd1;
    for (int i = 0; i < 255; i++) begin
      gf_exp[i] = x[7:0];
      gf_log[x[7:0]] = 8'(i);
      x = x << 1;
      if (x[8]) x = x ^ 9'h11D;
    end
    for (int i = 255; i < 512; i++) gf_exp[i] = gf_exp[i-255];
    gf_log[0] = 8'd0;

    // g(x) = (x + a^0)(x + a^1)(x + a^2)(x + a^3), highest degree first
    poly = '{8'd1, 8'd0, 8'd0, 8'd0, 8'd0};
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j >= 1; j--) poly[j] = poly[j] ^ gf_mul_raw(poly[j-1], gf_exp[i]);
    end
    rs_gen = poly;
    tables_ready = 1'b1;
  endfunction

  function automatic bit [7:0] gf_mul_raw(input bit [7:0] a, input bit [7:0] b);
    if (a == 0 || b == 0) return 8'd0;
    return gf_exp[int'(gf_log[a])+int'(gf_log[b])];
  endfunction

  function automatic bit [7:0] gf_mul(input bit [7:0] a, input bit [7:0] b);
    build_tables();
    return gf_mul_raw(a, b);
  endfunction

  // CRC-32 as zlib computes it, over bytes 0 to 243
  function automatic bit [31:0] crc32_flit(input bit [FLIT_BITS-1:0] flit);
    bit [31:0] crc;
    build_tables();
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < CRC_BYTE; i++) crc = (crc >> 8) ^ crc_table[crc[7:0]^flit[8*i+:8]];
    return ~crc;
  endfunction

  function automatic bit [FLIT_BITS-1:0] flit_set_crc(input bit [FLIT_BITS-1:0] flit);
    flit[8*CRC_BYTE+:32] = crc32_flit(flit);
    return flit;
  endfunction

  function automatic bit flit_crc_ok(input bit [FLIT_BITS-1:0] flit);
    return flit[8*CRC_BYTE+:32] == crc32_flit(flit);
  endfunction

  // nullified flit: CRC field is the complement of the CRC of bytes 0 to 243
  function automatic bit [FLIT_BITS-1:0] flit_set_null(input bit [FLIT_BITS-1:0] flit);
    flit[8*CRC_BYTE+:32] = ~crc32_flit(flit);
    return flit;
  endfunction

  function automatic bit flit_nullified(input bit [FLIT_BITS-1:0] flit);
    return flit[8*CRC_BYTE+:32] == ~crc32_flit(flit);
  endfunction

  // RS(128,124): codeword c is flit bytes c, c+2, ..., c+254, symbol 0 highest degree
  function automatic bit [FLIT_BITS-1:0] rs_fill(input bit [FLIT_BITS-1:0] flit);
    bit [7:0] work [128];
    bit [7:0] coef;
    build_tables();
    for (int c = 0; c < 2; c++) begin
      for (int j = 0; j < 128; j++) work[j] = (j < 124) ? flit[8*(2*j+c)+:8] : 8'd0;
      for (int i = 0; i < 124; i++) begin
        coef = work[i];
        if (coef != 0) for (int k = 1; k < 5; k++) work[i+k] ^= gf_mul_raw(rs_gen[k], coef);
      end
      for (int j = 124; j < 128; j++) flit[8*(2*j+c)+:8] = work[j];
    end
    return flit;
  endfunction

  // syndromes S0..S3 of codeword c, S0 in bits 7:0
  function automatic bit [31:0] rs_syndromes(input bit [FLIT_BITS-1:0] flit, input int c);
    bit [31:0] result;
    bit [ 7:0] acc;
    build_tables();
    for (int i = 0; i < 4; i++) begin
      acc = 8'd0;
      for (int j = 0; j < 128; j++) acc = gf_mul_raw(acc, gf_exp[i]) ^ flit[8*(2*j+c)+:8];
      result[8*i+:8] = acc;
    end
    return result;
  endfunction

  function automatic bit rs_clean(input bit [FLIT_BITS-1:0] flit);
    return rs_syndromes(flit, 0) == 0 && rs_syndromes(flit, 1) == 0;
  endfunction

  // header and payload to a wire-ready flit
  function automatic bit [FLIT_BITS-1:0] flit_seal(input bit [FLIT_BITS-1:0] flit);
    return rs_fill(flit_set_crc(flit));
  endfunction

  // sideband framing
  function automatic bit [7:0] sb_crc8(input bit [55:0] bits);
    bit [7:0] crc;
    bit fb;
    crc = 8'd0;
    for (int i = 0; i < 56; i++) begin
      fb  = crc[7] ^ bits[i];
      crc = {crc[6:0], 1'b0} ^ (fb ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  function automatic bit [63:0] sb_pack(input bit [3:0] opcode, input bit [3:0] seq,
                                        input bit [47:0] body);
    bit [55:0] head;
    head = {body, seq, opcode};
    return {sb_crc8(head), head};
  endfunction

  function automatic bit sb_crc_ok(input bit [63:0] msg);
    return msg[63:56] == sb_crc8(msg[55:0]);
  endfunction

  // xorshift64* generator, one state per user
  function automatic bit [31:0] prng(inout bit [63:0] state);
    if (state == 0) state = 64'h9E37_79B9_7F4A_7C15;
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic bit [63:0] prng_seed(input int seed, input string salt);
    bit [63:0] h;
    h = 64'hCBF2_9CE4_8422_2325 ^ 64'(seed);
    for (int i = 0; i < salt.len(); i++) h = (h ^ 64'(salt[i])) * 64'h0000_0100_0000_01B3;
    return h;
  endfunction

  // uniform in [0, n)
  function automatic int prng_below(inout bit [63:0] state, input int n);
    if (n <= 1) return 0;
    return int'(prng(state) % 32'(n));
  endfunction

  function automatic int popcount18(input bit [17:0] mask);
    int n;
    n = 0;
    for (int i = 0; i < 18; i++) n += int'(mask[i]);
    return n;
  endfunction

  // physical lane of the k-th lowest set bit, or -1
  function automatic int nth_lane(input bit [17:0] mask, input int k);
    int n;
    n = 0;
    for (int i = 0; i < 18; i++) begin
      if (mask[i]) begin
        if (n == k) return i;
        n++;
      end
    end
    return -1;
  endfunction

  function automatic bit [17:0] lowest_lanes(input bit [17:0] mask, input int count);
    bit [17:0] result;
    int n;
    result = '0;
    n = 0;
    for (int i = 0; i < 18; i++) begin
      if (mask[i] && n < count) begin
        result[i] = 1'b1;
        n++;
      end
    end
    return result;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
