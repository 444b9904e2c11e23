// Saturating event counter that clears on read. An increment in the clearing
// cycle is counted after the clear.
module mrt_csr_cnt #(
    parameter INC_W = 1
) (
    clk,
    rst_n,
    cnt_clear,
    cnt_inc,
    cnt_inc_one,
    cnt_value
);

  /* verilator lint_off UNUSEDPARAM */  // shared register definitions, most unused here
  `include "mrt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cnt_clear;
  input wire [INC_W-1:0] cnt_inc;
  input wire cnt_inc_one;
  output wire [MRT_CNT_W-1:0] cnt_value;

  reg  [MRT_CNT_W-1:0] cnt_value_q;
  wire [  MRT_CNT_W:0] cnt_sum;
  wire [      INC_W:0] cnt_step;
  reg  [MRT_CNT_W-1:0] cnt_value_d;

  assign cnt_sum  = {1'b0, cnt_value_q} + {{(MRT_CNT_W - INC_W) {1'b0}}, cnt_inc} + {{MRT_CNT_W{1'b0}}, cnt_inc_one};
  assign cnt_step = {1'b0, cnt_inc} + {{INC_W{1'b0}}, cnt_inc_one};

  // the clear selects at the last mux, so it stays off the adder path
  always @* begin
    if (cnt_clear) begin
      cnt_value_d = {{(MRT_CNT_W - INC_W - 1) {1'b0}}, cnt_step};
    end else if (cnt_sum[MRT_CNT_W]) begin
      cnt_value_d = {MRT_CNT_W{1'b1}};
    end else begin
      cnt_value_d = cnt_sum[MRT_CNT_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_value_q <= {MRT_CNT_W{1'b0}};
    end else begin
      cnt_value_q <= cnt_value_d;
    end
  end

  assign cnt_value = cnt_value_q;

endmodule
