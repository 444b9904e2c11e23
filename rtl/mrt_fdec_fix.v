// Correction path of mrt_fdec. It takes the syndromes of a flit that failed
// the RS check and finds, for each of the two codewords, up to two symbol
// errors with the Peterson equations, a table root of the locator quadratic
// and a direct solve for the values. Everything runs in the log domain with
// table lookups and mod-255 adders, one lookup or adder per stage, and the
// result leaves FIX_LATENCY cycles after the start as a packed byte list.
// A count of zero with fdec_fix_valid means the flit cannot be corrected.
module mrt_fdec_fix (
    clk,
    rst_n,
    fdec_fix_start,
    fdec_fix_syndromes,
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
  localparam SYN_W = MRT_SYN_W;
  localparam [SYM_W-1:0] GF_POLY_LOW = 8'h1D;
  localparam [SYM_W-1:0] LOG_ONE_ALIAS = 8'd255;
  localparam FIX_W = MRT_FIX_W;
  localparam FIX_COUNT_W = MRT_FIX_COUNT_W;
  localparam CW_COUNT_W = 2;
  localparam PAIR_W = 2 * SYM_W;
  localparam TAB_ENTRIES = 256;
  localparam QUAD_W = 1 + 3 * SYM_W;
  localparam FIX_LATENCY = 8;

  input wire clk;
  input wire rst_n;
  input wire fdec_fix_start;
  input wire [SYN_W-1:0] fdec_fix_syndromes;
  output reg fdec_fix_valid;
  output reg [FIX_W-1:0] fdec_fix_bytes;
  output reg [FIX_W-1:0] fdec_fix_values;
  output reg [FIX_COUNT_W-1:0] fdec_fix_count;

  // GF(2^8) arithmetic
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

  function [SYM_W-1:0] gf_log;
    input [SYM_W-1:0] value;
    begin
      gf_log = MRT_GF_LOG[SYM_W*value+:SYM_W];
    end
  endfunction

  function [SYM_W-1:0] gf_exp;
    input [SYM_W-1:0] power;
    begin
      gf_exp = MRT_GF_EXP[SYM_W*power+:SYM_W];
    end
  endfunction

  // Logs are added mod 255 with an end-around carry and never normalized, so
  // 255 stands for alpha^0 as well as 0. The exp and quadratic tables carry
  // that alias, and only the degree check below has to fold it.
  function [SYM_W-1:0] log_add;
    input [SYM_W-1:0] left;
    input [SYM_W-1:0] right;
    reg [SYM_W:0] sum;
    begin
      sum = {1'b0, left} + {1'b0, right};
      log_add = sum[SYM_W-1:0] + {{(SYM_W - 1) {1'b0}}, sum[SYM_W]};
    end
  endfunction

  function [SYM_W-1:0] log_sub;
    input [SYM_W-1:0] left;
    input [SYM_W-1:0] right;
    begin
      log_sub = log_add(left, ~right);
    end
  endfunction

  function [SYM_W-1:0] log_degree;
    input [SYM_W-1:0] power;
    begin
      log_degree = (power == LOG_ONE_ALIAS) ? {SYM_W{1'b0}} : power;
    end
  endfunction

  // symbol 127 - degree of codeword cw is flit byte 254 - 2 * degree + cw
  function [SYM_W-1:0] degree_byte;
    input [SYM_W-1:0] power;
    input cw;
    reg [SYM_W-1:0] degree;
    begin
      degree = log_degree(power);
      degree_byte = ~(degree << 1) ^ {{(SYM_W - 1) {1'b0}}, ~cw};
    end
  endfunction

  // shortened code, only degrees 0 to 127 exist
  function degree_ok;
    input [SYM_W-1:0] power;
    reg [SYM_W-1:0] degree;
    begin
      degree = log_degree(power);
      degree_ok = ~degree[SYM_W-1];
    end
  endfunction

  // z^2 + z = c, indexed by log c: {solvable, log z0, log z1, z1}. The two
  // roots differ by 1, so z0 is taken as the one with bit 0 clear.
  function [TAB_ENTRIES*QUAD_W-1:0] quad_table;
    input integer entries;
    integer root;
    reg [SYM_W-1:0] image;
    reg [SYM_W-1:0] image_log;
    reg [SYM_W-1:0] other;
    reg [QUAD_W-1:0] entry;
    begin
      quad_table = {(TAB_ENTRIES * QUAD_W) {1'b0}};
      for (root = 2; root < entries; root = root + 2) begin
        image = gf_mul(root[SYM_W-1:0], root[SYM_W-1:0]) ^ root[SYM_W-1:0];
        other = root[SYM_W-1:0] ^ 8'd1;
        image_log = gf_log(image);
        entry = {1'b1, gf_log(root[SYM_W-1:0]), gf_log(other), other};
        quad_table[QUAD_W*image_log+:QUAD_W] = entry;
        if (image_log == 0) quad_table[QUAD_W*LOG_ONE_ALIAS+:QUAD_W] = entry;
      end
    end
  endfunction

  localparam [TAB_ENTRIES*QUAD_W-1:0] QUAD_TAB = quad_table(TAB_ENTRIES);

  // start pipeline
  reg [FIX_LATENCY-2:0] fdec_run;
  reg [      SYN_W-1:0] fdec_syn_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_run <= {(FIX_LATENCY - 1) {1'b0}};
    end else begin
      fdec_run <= {fdec_run[FIX_LATENCY-3:0], fdec_fix_start};
    end
  end

  always @(posedge clk) begin
    if (fdec_fix_start) fdec_syn_s1 <= fdec_fix_syndromes;
  end

  // per codeword solve
  wire [ CODEWORDS-1:0] fdec_cw_ok;
  wire [CW_COUNT_W-1:0] fdec_cw_count [0:CODEWORDS-1];
  wire [    PAIR_W-1:0] fdec_cw_bytes [0:CODEWORDS-1];
  wire [    PAIR_W-1:0] fdec_cw_values[0:CODEWORDS-1];

  genvar cw;
  generate
    for (cw = 0; cw < CODEWORDS; cw = cw + 1) begin : g_cw
      wire [SYM_W-1:0] fdec_syn0 = fdec_syn_s1[SYM_W*(SYNDROMES*cw+0)+:SYM_W];
      wire [SYM_W-1:0] fdec_syn1 = fdec_syn_s1[SYM_W*(SYNDROMES*cw+1)+:SYM_W];
      wire [SYM_W-1:0] fdec_syn2 = fdec_syn_s1[SYM_W*(SYNDROMES*cw+2)+:SYM_W];
      wire [SYM_W-1:0] fdec_syn3 = fdec_syn_s1[SYM_W*(SYNDROMES*cw+3)+:SYM_W];

      // stage 2, Peterson determinant and numerators
      reg  [SYM_W-1:0] fdec_det_s2;
      reg  [SYM_W-1:0] fdec_num1_s2;
      reg  [SYM_W-1:0] fdec_num2_s2;
      reg  [SYM_W-1:0] fdec_s0_s2;
      reg  [SYM_W-1:0] fdec_s1_s2;
      reg              fdec_zero_s2;

      always @(posedge clk) begin
        fdec_det_s2  <= gf_mul(fdec_syn0, fdec_syn2) ^ gf_mul(fdec_syn1, fdec_syn1);
        fdec_num1_s2 <= gf_mul(fdec_syn0, fdec_syn3) ^ gf_mul(fdec_syn1, fdec_syn2);
        fdec_num2_s2 <= gf_mul(fdec_syn1, fdec_syn3) ^ gf_mul(fdec_syn2, fdec_syn2);
        fdec_s0_s2   <= fdec_syn0;
        fdec_s1_s2   <= fdec_syn1;
        fdec_zero_s2 <= ~|{fdec_syn0, fdec_syn1, fdec_syn2, fdec_syn3};
      end

      // stage 3, logs and error count
      reg [SYM_W-1:0] fdec_det_log_s3;
      reg [SYM_W-1:0] fdec_num1_log_s3;
      reg [SYM_W-1:0] fdec_num2_log_s3;
      reg [SYM_W-1:0] fdec_s0_log_s3;
      reg [SYM_W-1:0] fdec_s1_log_s3;
      reg [SYM_W-1:0] fdec_s0_s3;
      reg             fdec_s1_zero_s3;
      reg             fdec_zero_s3;
      reg             fdec_single_s3;
      reg             fdec_double_s3;

      always @(posedge clk) begin
        fdec_det_log_s3 <= gf_log(fdec_det_s2);
        fdec_num1_log_s3 <= gf_log(fdec_num1_s2);
        fdec_num2_log_s3 <= gf_log(fdec_num2_s2);
        fdec_s0_log_s3 <= gf_log(fdec_s0_s2);
        fdec_s1_log_s3 <= gf_log(fdec_s1_s2);
        fdec_s0_s3 <= fdec_s0_s2;
        fdec_s1_zero_s3 <= ~|fdec_s1_s2;
        fdec_zero_s3 <= fdec_zero_s2;
        fdec_single_s3   <= ~|{fdec_det_s2, fdec_num1_s2, fdec_num2_s2} & (|fdec_s0_s2) & (|fdec_s1_s2);
        fdec_double_s3 <= (|fdec_det_s2) & (|fdec_num1_s2) & (|fdec_num2_s2);
      end

      // stage 4, locator coefficients and the single error position
      reg [SYM_W-1:0] fdec_sig1_log_s4;
      reg [SYM_W-1:0] fdec_sig2_log_s4;
      reg [SYM_W-1:0] fdec_single_log_s4;
      reg [SYM_W-1:0] fdec_s1_log_s4;
      reg [SYM_W-1:0] fdec_s0_s4;
      reg             fdec_s1_zero_s4;
      reg             fdec_zero_s4;
      reg             fdec_single_s4;
      reg             fdec_double_s4;

      always @(posedge clk) begin
        fdec_sig1_log_s4   <= log_sub(fdec_num1_log_s3, fdec_det_log_s3);
        fdec_sig2_log_s4   <= log_sub(fdec_num2_log_s3, fdec_det_log_s3);
        fdec_single_log_s4 <= log_sub(fdec_s1_log_s3, fdec_s0_log_s3);
        fdec_s1_log_s4     <= fdec_s1_log_s3;
        fdec_s0_s4         <= fdec_s0_s3;
        fdec_s1_zero_s4    <= fdec_s1_zero_s3;
        fdec_zero_s4       <= fdec_zero_s3;
        fdec_single_s4     <= fdec_single_s3;
        fdec_double_s4     <= fdec_double_s3;
      end

      // stage 5, X = sig1 * z turns the locator into z^2 + z = sig2 / sig1^2
      reg [SYM_W-1:0] fdec_quad_log_s5;
      reg [SYM_W-1:0] fdec_ratio_log_s5;
      reg [SYM_W-1:0] fdec_sig1_log_s5;
      reg [SYM_W-1:0] fdec_single_log_s5;
      reg [SYM_W-1:0] fdec_s0_s5;
      reg             fdec_s1_zero_s5;
      reg             fdec_zero_s5;
      reg             fdec_single_s5;
      reg             fdec_double_s5;

      always @(posedge clk) begin
        fdec_quad_log_s5 <= log_sub(
            fdec_sig2_log_s4, {fdec_sig1_log_s4[SYM_W-2:0], fdec_sig1_log_s4[SYM_W-1]}
        );
        fdec_ratio_log_s5 <= log_sub(fdec_s1_log_s4, fdec_sig1_log_s4);
        fdec_sig1_log_s5 <= fdec_sig1_log_s4;
        fdec_single_log_s5 <= fdec_single_log_s4;
        fdec_s0_s5 <= fdec_s0_s4;
        fdec_s1_zero_s5 <= fdec_s1_zero_s4;
        fdec_zero_s5 <= fdec_zero_s4;
        fdec_single_s5 <= fdec_single_s4;
        fdec_double_s5 <= fdec_double_s4;
      end

      // stage 6, quadratic roots and S1 / sig1
      reg             fdec_roots_s6;
      reg [SYM_W-1:0] fdec_z0_log_s6;
      reg [SYM_W-1:0] fdec_z1_log_s6;
      reg [SYM_W-1:0] fdec_z1_s6;
      reg [SYM_W-1:0] fdec_ratio_s6;
      reg [SYM_W-1:0] fdec_sig1_log_s6;
      reg [SYM_W-1:0] fdec_single_log_s6;
      reg [SYM_W-1:0] fdec_s0_s6;
      reg             fdec_zero_s6;
      reg             fdec_single_s6;
      reg             fdec_double_s6;

      always @(posedge clk) begin
        {fdec_roots_s6, fdec_z0_log_s6, fdec_z1_log_s6, fdec_z1_s6} <= QUAD_TAB[QUAD_W*fdec_quad_log_s5+:QUAD_W];
        fdec_ratio_s6 <= fdec_s1_zero_s5 ? {SYM_W{1'b0}} : gf_exp(fdec_ratio_log_s5);
        fdec_sig1_log_s6 <= fdec_sig1_log_s5;
        fdec_single_log_s6 <= fdec_single_log_s5;
        fdec_s0_s6 <= fdec_s0_s5;
        fdec_zero_s6 <= fdec_zero_s5;
        fdec_single_s6 <= fdec_single_s5;
        fdec_double_s6 <= fdec_double_s5;
      end

      // stage 7, locators and values, Y1 = S0 * z1 + S1 / sig1 and Y2 = S0 + Y1
      reg [SYM_W-1:0] fdec_x1_log_s7;
      reg [SYM_W-1:0] fdec_x2_log_s7;
      reg [SYM_W-1:0] fdec_y1_s7;
      reg [SYM_W-1:0] fdec_single_log_s7;
      reg [SYM_W-1:0] fdec_s0_s7;
      reg             fdec_roots_s7;
      reg             fdec_zero_s7;
      reg             fdec_single_s7;
      reg             fdec_double_s7;

      always @(posedge clk) begin
        fdec_x1_log_s7     <= log_add(fdec_sig1_log_s6, fdec_z0_log_s6);
        fdec_x2_log_s7     <= log_add(fdec_sig1_log_s6, fdec_z1_log_s6);
        fdec_y1_s7         <= gf_mul(fdec_s0_s6, fdec_z1_s6) ^ fdec_ratio_s6;
        fdec_single_log_s7 <= fdec_single_log_s6;
        fdec_s0_s7         <= fdec_s0_s6;
        fdec_roots_s7      <= fdec_roots_s6;
        fdec_zero_s7       <= fdec_zero_s6;
        fdec_single_s7     <= fdec_single_s6;
        fdec_double_s7     <= fdec_double_s6;
      end

      // result of this codeword
      wire fdec_single_in_range = degree_ok(fdec_single_log_s7);
      wire fdec_x1_in_range = degree_ok(fdec_x1_log_s7);
      wire fdec_x2_in_range = degree_ok(fdec_x2_log_s7);
      wire fdec_single_ok = fdec_single_s7 & fdec_single_in_range;
      wire fdec_double_ok = fdec_double_s7 & fdec_roots_s7 & fdec_x1_in_range & fdec_x2_in_range;

      wire [SYM_W-1:0] fdec_single_byte = degree_byte(fdec_single_log_s7, cw);
      wire [SYM_W-1:0] fdec_x1_byte = degree_byte(fdec_x1_log_s7, cw);
      wire [SYM_W-1:0] fdec_x2_byte = degree_byte(fdec_x2_log_s7, cw);
      wire [SYM_W-1:0] fdec_y2 = fdec_s0_s7 ^ fdec_y1_s7;

      assign fdec_cw_ok[cw] = fdec_zero_s7 | fdec_single_ok | fdec_double_ok;
      assign fdec_cw_count[cw] = fdec_zero_s7 ? 2'd0 : (fdec_single_s7 ? 2'd1 : 2'd2);
      assign fdec_cw_bytes[cw] = fdec_zero_s7 ? {PAIR_W{1'b0}} :
          (fdec_single_s7 ? {{SYM_W{1'b0}}, fdec_single_byte} : {fdec_x2_byte, fdec_x1_byte});
      assign fdec_cw_values[cw] = fdec_zero_s7 ? {PAIR_W{1'b0}} :
          (fdec_single_s7 ? {{SYM_W{1'b0}}, fdec_s0_s7} : {fdec_y2, fdec_y1_s7});
    end
  endgenerate

  // pack codeword 0 then codeword 1
  wire                   fdec_all_ok;
  wire [      FIX_W-1:0] fdec_packed_bytes;
  wire [      FIX_W-1:0] fdec_packed_values;
  wire [FIX_COUNT_W-1:0] fdec_total;

  assign fdec_all_ok = &fdec_cw_ok;
  assign fdec_packed_bytes = {{PAIR_W{1'b0}}, fdec_cw_bytes[0]} |
      ({{PAIR_W{1'b0}}, fdec_cw_bytes[1]} << (SYM_W * fdec_cw_count[0]));
  assign fdec_packed_values = {{PAIR_W{1'b0}}, fdec_cw_values[0]} |
      ({{PAIR_W{1'b0}}, fdec_cw_values[1]} << (SYM_W * fdec_cw_count[0]));
  assign fdec_total = {1'b0, fdec_cw_count[0]} + {1'b0, fdec_cw_count[1]};

  // stage 8, result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_fix_valid  <= 1'b0;
      fdec_fix_bytes  <= {FIX_W{1'b0}};
      fdec_fix_values <= {FIX_W{1'b0}};
      fdec_fix_count  <= {FIX_COUNT_W{1'b0}};
    end else begin
      fdec_fix_valid <= fdec_run[FIX_LATENCY-2];
      if (fdec_run[FIX_LATENCY-2] && fdec_all_ok) begin
        fdec_fix_bytes  <= fdec_packed_bytes;
        fdec_fix_values <= fdec_packed_values;
        fdec_fix_count  <= fdec_total;
      end else begin
        fdec_fix_bytes  <= {FIX_W{1'b0}};
        fdec_fix_values <= {FIX_W{1'b0}};
        fdec_fix_count  <= {FIX_COUNT_W{1'b0}};
      end
    end
  end

endmodule
