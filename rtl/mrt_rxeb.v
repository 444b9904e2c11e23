// Receive elastic buffer: tagged beats cross from rx_clk to clk in a flop array.
//
// The write side publishes a gray write pointer, and the read side, which
// takes every skip decision, estimates the fill from its synchronized copy.
// After a start wait for the nominal fill it reads one beat per slot,
// stepping over a skip beat at the head above the high watermark and
// delivering it twice below the low one. Freed slots go back to the write
// side as the sum of two gray counters, so a deletion that frees two beats in
// one cycle still moves each code by one bit, and a beat that must be read in
// the next cycle is freed one cycle early.
module mrt_rxeb #(
    parameter EB_DEPTH = 8
) (
    rx_clk,
    rx_rst_n,
    rxeb_wr_valid,
    rxeb_wr_tag,
    rxeb_wr_data,
    rxeb_wr_overflow,
    clk,
    rst_n,
    rxeb_rd_enable,
    rxeb_rd_half,
    rxeb_rd_valid,
    rxeb_rd_tag,
    rxeb_rd_data,
    rxeb_underflow,
    rxeb_overflow,
    rxeb_skip_deleted,
    rxeb_skip_inserted,
    rxeb_fill
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RXEB_FILL_W = 5;
  localparam RXEB_ADDR_W = $clog2(EB_DEPTH);
  localparam RXEB_PTR_W = RXEB_ADDR_W + 1;
  localparam RXEB_SYNC_STAGES = 2;

  // Depth 16 keeps the marks of depth 8. A low mark of 3 leaves one beat
  // between the lowest fill and an underflow, and every beat of fill above it
  // costs a cycle of latency, so the extra slots only add overflow margin.
  localparam [RXEB_PTR_W-1:0] RXEB_NOMINAL = (EB_DEPTH >= 8) ? 3 : 2;
  localparam [RXEB_PTR_W-1:0] RXEB_LOW = RXEB_NOMINAL;
  localparam [RXEB_PTR_W-1:0] RXEB_HIGH = RXEB_NOMINAL;

  localparam [RXEB_PTR_W-1:0] RXEB_FULL_XOR = {1'b1, {RXEB_ADDR_W{1'b0}}};
  localparam [RXEB_PTR_W-1:0] RXEB_STEP_0 = 0;
  localparam [RXEB_PTR_W-1:0] RXEB_STEP_1 = 1;
  localparam [RXEB_PTR_W-1:0] RXEB_STEP_2 = 2;
  localparam [RXEB_ADDR_W-1:0] RXEB_ADDR_STEP_1 = 1;
  localparam [RXEB_ADDR_W-1:0] RXEB_ADDR_STEP_2 = 2;

  // write side, rx_clk
  input wire rx_clk;
  input wire rx_rst_n;
  input wire rxeb_wr_valid;
  input wire [MRT_TAG_W-1:0] rxeb_wr_tag;
  input wire [MRT_BEAT_W-1:0] rxeb_wr_data;
  output reg rxeb_wr_overflow;

  // read side, clk
  input wire clk;
  input wire rst_n;
  input wire rxeb_rd_enable;
  input wire rxeb_rd_half;
  output reg rxeb_rd_valid;
  output reg [MRT_TAG_W-1:0] rxeb_rd_tag;
  output reg [MRT_BEAT_W-1:0] rxeb_rd_data;
  output reg rxeb_underflow;
  output reg rxeb_overflow;
  output reg rxeb_skip_deleted;
  output reg rxeb_skip_inserted;
  output reg [RXEB_FILL_W-1:0] rxeb_fill;

  function [RXEB_PTR_W-1:0] rxeb_gray2bin;
    input [RXEB_PTR_W-1:0] gray;
    integer bit_index;
    begin
      rxeb_gray2bin[RXEB_PTR_W-1] = gray[RXEB_PTR_W-1];
      for (bit_index = RXEB_PTR_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
        rxeb_gray2bin[bit_index] = rxeb_gray2bin[bit_index+1] ^ gray[bit_index];
      end
    end
  endfunction

  // beat storage, written on rx_clk and read on clk behind the pointers
  reg  [ MRT_TAG_W-1:0] rxeb_mem_tag       [0:EB_DEPTH-1];
  reg  [MRT_BEAT_W-1:0] rxeb_mem_data      [0:EB_DEPTH-1];

  // pointers crossing between the sides
  reg  [RXEB_PTR_W-1:0] rxeb_wr_gray;
  reg  [RXEB_PTR_W-1:0] rxeb_rd_rel_a_gray;
  reg  [RXEB_PTR_W-1:0] rxeb_rd_rel_b_gray;

  // resets, each side also held by the other side's reset
  wire                  rxeb_wr_core_rst_n;
  wire                  rxeb_rd_rx_rst_n;
  /* verilator lint_off SYNCASYNCNET */  // the bound checker samples the resets in disable iff
  wire                  rxeb_wr_rst_n;
  wire                  rxeb_rd_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  mrt_rst_sync u_wr_core_rst_sync (
      .clk      (rx_clk),
      .rst_n_in (rst_n),
      .rst_n_out(rxeb_wr_core_rst_n)
  );

  mrt_rst_sync u_rd_rx_rst_sync (
      .clk      (clk),
      .rst_n_in (rx_rst_n),
      .rst_n_out(rxeb_rd_rx_rst_n)
  );

  assign rxeb_wr_rst_n = rx_rst_n & rxeb_wr_core_rst_n;
  assign rxeb_rd_rst_n = rst_n & rxeb_rd_rx_rst_n;

  // ---------------------------------------------------------------------
  // write side, rx_clk
  // ---------------------------------------------------------------------
  reg  [RXEB_PTR_W-1:0] rxeb_wr_ptr;
  reg                   rxeb_wr_ovf_toggle;
  wire [RXEB_PTR_W-1:0] rxeb_wr_rel_a_sync;
  wire [RXEB_PTR_W-1:0] rxeb_wr_rel_b_sync;
  wire [RXEB_PTR_W-1:0] rxeb_wr_rptr_s0;
  wire                  rxeb_wr_full_s0;
  wire                  rxeb_wr_accept_s0;
  wire [RXEB_PTR_W-1:0] rxeb_wr_ptr_next;

  mrt_sync #(
      .WIDTH (RXEB_PTR_W),
      .STAGES(RXEB_SYNC_STAGES)
  ) u_wr_rel_a_sync (
      .clk  (rx_clk),
      .rst_n(rxeb_wr_rst_n),
      .d    (rxeb_rd_rel_a_gray),
      .q    (rxeb_wr_rel_a_sync)
  );

  mrt_sync #(
      .WIDTH (RXEB_PTR_W),
      .STAGES(RXEB_SYNC_STAGES)
  ) u_wr_rel_b_sync (
      .clk  (rx_clk),
      .rst_n(rxeb_wr_rst_n),
      .d    (rxeb_rd_rel_b_gray),
      .q    (rxeb_wr_rel_b_sync)
  );

  // Each counter is sampled at or behind its true value, so the sum never
  // runs ahead of the beats the read side has released.
  assign rxeb_wr_rptr_s0   = rxeb_gray2bin(rxeb_wr_rel_a_sync) + rxeb_gray2bin(rxeb_wr_rel_b_sync);
  assign rxeb_wr_full_s0   = ((rxeb_wr_ptr ^ rxeb_wr_rptr_s0) == RXEB_FULL_XOR);
  assign rxeb_wr_accept_s0 = rxeb_wr_valid & ~rxeb_wr_full_s0;
  assign rxeb_wr_ptr_next  = rxeb_wr_ptr + RXEB_STEP_1;

  always @(posedge rx_clk or negedge rxeb_wr_rst_n) begin
    if (!rxeb_wr_rst_n) begin
      rxeb_wr_ptr <= {RXEB_PTR_W{1'b0}};
      rxeb_wr_gray <= {RXEB_PTR_W{1'b0}};
      rxeb_wr_overflow <= 1'b0;
      rxeb_wr_ovf_toggle <= 1'b0;
    end else begin
      rxeb_wr_overflow <= rxeb_wr_valid & rxeb_wr_full_s0;
      if (rxeb_wr_valid & rxeb_wr_full_s0) begin
        rxeb_wr_ovf_toggle <= ~rxeb_wr_ovf_toggle;
      end
      if (rxeb_wr_accept_s0) begin
        rxeb_wr_ptr  <= rxeb_wr_ptr_next;
        rxeb_wr_gray <= rxeb_wr_ptr_next ^ (rxeb_wr_ptr_next >> 1);
      end
    end
  end

  always @(posedge rx_clk) begin
    if (rxeb_wr_accept_s0) begin
      rxeb_mem_tag[rxeb_wr_ptr[RXEB_ADDR_W-1:0]]  <= rxeb_wr_tag;
      rxeb_mem_data[rxeb_wr_ptr[RXEB_ADDR_W-1:0]] <= rxeb_wr_data;
    end
  end

  // ---------------------------------------------------------------------
  // read side, clk
  // ---------------------------------------------------------------------
  reg  [RXEB_PTR_W-1:0] rxeb_rd_ptr;
  reg                   rxeb_rd_run;
  reg                   rxeb_rd_held;
  reg                   rxeb_rd_phase;
  reg                   rxeb_rd_half_q;
  reg                   rxeb_rd_ovf_seen;
  reg  [RXEB_PTR_W-1:0] rxeb_rd_rel_a;
  reg  [RXEB_PTR_W-1:0] rxeb_rd_rel_b;
  reg                   rxeb_rd_promise;
  wire [RXEB_PTR_W-1:0] rxeb_rd_wgray_sync;
  wire                  rxeb_rd_ovf_sync;

  mrt_sync #(
      .WIDTH (RXEB_PTR_W),
      .STAGES(RXEB_SYNC_STAGES)
  ) u_rd_wptr_sync (
      .clk  (clk),
      .rst_n(rxeb_rd_rst_n),
      .d    (rxeb_wr_gray),
      .q    (rxeb_rd_wgray_sync)
  );

  mrt_sync #(
      .WIDTH (1),
      .STAGES(RXEB_SYNC_STAGES)
  ) u_rd_ovf_sync (
      .clk  (clk),
      .rst_n(rxeb_rd_rst_n),
      .d    (rxeb_wr_ovf_toggle),
      .q    (rxeb_rd_ovf_sync)
  );

  // fill estimate and head of the buffer
  wire [ RXEB_PTR_W-1:0] rxeb_rd_wptr_s0;
  wire [ RXEB_PTR_W-1:0] rxeb_rd_fill_s0;
  wire [RXEB_ADDR_W-1:0] rxeb_rd_head_addr_s0;
  wire [RXEB_ADDR_W-1:0] rxeb_rd_next_addr_s0;
  wire [RXEB_ADDR_W-1:0] rxeb_rd_third_addr_s0;
  wire                   rxeb_rd_head_skip_s0;
  wire                   rxeb_rd_slot_s0;
  wire                   rxeb_rd_go_s0;
  wire                   rxeb_rd_empty_s0;

  assign rxeb_rd_wptr_s0 = rxeb_gray2bin(rxeb_rd_wgray_sync);
  assign rxeb_rd_fill_s0 = rxeb_rd_wptr_s0 - rxeb_rd_ptr;
  assign rxeb_rd_head_addr_s0 = rxeb_rd_ptr[RXEB_ADDR_W-1:0];
  assign rxeb_rd_next_addr_s0 = rxeb_rd_head_addr_s0 + RXEB_ADDR_STEP_1;
  assign rxeb_rd_third_addr_s0 = rxeb_rd_head_addr_s0 + RXEB_ADDR_STEP_2;
  assign rxeb_rd_head_skip_s0 = rxeb_mem_tag[rxeb_rd_head_addr_s0][MRT_TAG_SKIP];
  assign rxeb_rd_slot_s0 = ~rxeb_rd_half_q | rxeb_rd_phase;
  assign rxeb_rd_go_s0 = rxeb_rd_run | (rxeb_rd_fill_s0 >= RXEB_NOMINAL);
  assign rxeb_rd_empty_s0 = (rxeb_rd_fill_s0 == {RXEB_PTR_W{1'b0}});

  // read decision
  reg                  rxeb_rd_take_s0;
  reg                  rxeb_rd_delete_s0;
  reg                  rxeb_rd_insert_s0;
  reg                  rxeb_rd_underflow_s0;
  reg [RXEB_PTR_W-1:0] rxeb_rd_step_s0;

  always @* begin
    rxeb_rd_take_s0 = 1'b0;
    rxeb_rd_delete_s0 = 1'b0;
    rxeb_rd_insert_s0 = 1'b0;
    rxeb_rd_underflow_s0 = 1'b0;
    rxeb_rd_step_s0 = RXEB_STEP_0;

    if (!rxeb_rd_enable) begin
      // drain whatever arrives, two beats a cycle at most
      if (rxeb_rd_fill_s0 > RXEB_STEP_2) begin
        rxeb_rd_step_s0 = RXEB_STEP_2;
      end else begin
        rxeb_rd_step_s0 = rxeb_rd_fill_s0;
      end
    end else if (rxeb_rd_slot_s0 && rxeb_rd_go_s0) begin
      if (rxeb_rd_empty_s0) begin
        rxeb_rd_underflow_s0 = 1'b1;
      end else if (rxeb_rd_head_skip_s0 && !rxeb_rd_held && rxeb_rd_fill_s0 > RXEB_HIGH) begin
        rxeb_rd_take_s0   = 1'b1;
        rxeb_rd_delete_s0 = 1'b1;
        rxeb_rd_step_s0   = RXEB_STEP_2;
      end else if (rxeb_rd_head_skip_s0 && !rxeb_rd_held && rxeb_rd_fill_s0 < RXEB_LOW) begin
        rxeb_rd_take_s0   = 1'b1;
        rxeb_rd_insert_s0 = 1'b1;
      end else begin
        rxeb_rd_take_s0 = 1'b1;
        rxeb_rd_step_s0 = RXEB_STEP_1;
      end
    end
  end

  // The beat at the head next cycle is released now if that cycle must read
  // it: reading runs at full rate, the beat is already visible, and it is no
  // skip that the next cycle could hold. The write side then sees the slot
  // free one cycle earlier, which is still no earlier than the read itself,
  // because the crossing takes two rx_clk edges. The release may grow by at
  // most two a cycle, one on each counter.
  reg                   rxeb_rd_promise_s0;
  reg                   rxeb_rd_next_skip_s0;
  wire [RXEB_PTR_W-1:0] rxeb_rd_next_fill_s0;
  wire [RXEB_PTR_W-1:0] rxeb_rd_ptr_next;
  wire [RXEB_PTR_W-1:0] rxeb_rd_rel_step_s0;
  wire [RXEB_PTR_W-1:0] rxeb_rd_rel_a_next;
  wire [RXEB_PTR_W-1:0] rxeb_rd_rel_b_next;

  assign rxeb_rd_next_fill_s0 = rxeb_rd_fill_s0 - rxeb_rd_step_s0;

  always @* begin
    case (rxeb_rd_step_s0)
      RXEB_STEP_1: rxeb_rd_next_skip_s0 = rxeb_mem_tag[rxeb_rd_next_addr_s0][MRT_TAG_SKIP];
      RXEB_STEP_2: rxeb_rd_next_skip_s0 = rxeb_mem_tag[rxeb_rd_third_addr_s0][MRT_TAG_SKIP];
      default: rxeb_rd_next_skip_s0 = 1'b1;
    endcase

    rxeb_rd_promise_s0 = 1'b0;
    if (rxeb_rd_enable && rxeb_rd_run && !rxeb_rd_half_q) begin
      if (rxeb_rd_insert_s0) begin
        // a held skip goes out once more next cycle whatever the fill
        rxeb_rd_promise_s0 = 1'b1;
      end else if (rxeb_rd_step_s0 == RXEB_STEP_1 ||
                   (rxeb_rd_step_s0 == RXEB_STEP_2 && rxeb_rd_promise)) begin
        rxeb_rd_promise_s0 = (rxeb_rd_next_fill_s0 != RXEB_STEP_0) &&
            (!rxeb_rd_next_skip_s0 || rxeb_rd_next_fill_s0 >= RXEB_LOW);
      end
    end
  end

  assign rxeb_rd_ptr_next = rxeb_rd_ptr + rxeb_rd_step_s0;
  assign rxeb_rd_rel_step_s0 = rxeb_rd_step_s0 + {{(RXEB_PTR_W - 1) {1'b0}}, rxeb_rd_promise_s0} -
      {{(RXEB_PTR_W - 1) {1'b0}}, rxeb_rd_promise};
  assign rxeb_rd_rel_a_next = rxeb_rd_rel_a + {{(RXEB_PTR_W - 1) {1'b0}},
                                               (rxeb_rd_rel_step_s0 != RXEB_STEP_0)};
  assign rxeb_rd_rel_b_next = rxeb_rd_rel_b + {{(RXEB_PTR_W - 1) {1'b0}},
                                               (rxeb_rd_rel_step_s0 == RXEB_STEP_2)};

  always @(posedge clk or negedge rxeb_rd_rst_n) begin
    if (!rxeb_rd_rst_n) begin
      rxeb_rd_ptr <= {RXEB_PTR_W{1'b0}};
      rxeb_rd_promise <= 1'b0;
      rxeb_rd_rel_a <= {RXEB_PTR_W{1'b0}};
      rxeb_rd_rel_b <= {RXEB_PTR_W{1'b0}};
      rxeb_rd_rel_a_gray <= {RXEB_PTR_W{1'b0}};
      rxeb_rd_rel_b_gray <= {RXEB_PTR_W{1'b0}};
      rxeb_rd_run <= 1'b0;
      rxeb_rd_held <= 1'b0;
      rxeb_rd_phase <= 1'b0;
      rxeb_rd_half_q <= 1'b0;
      rxeb_rd_ovf_seen <= 1'b0;
    end else begin
      rxeb_rd_ptr <= rxeb_rd_ptr_next;
      rxeb_rd_promise <= rxeb_rd_promise_s0;
      rxeb_rd_rel_a <= rxeb_rd_rel_a_next;
      rxeb_rd_rel_b <= rxeb_rd_rel_b_next;
      rxeb_rd_rel_a_gray <= rxeb_rd_rel_a_next ^ (rxeb_rd_rel_a_next >> 1);
      rxeb_rd_rel_b_gray <= rxeb_rd_rel_b_next ^ (rxeb_rd_rel_b_next >> 1);
      rxeb_rd_phase <= ~rxeb_rd_phase;
      rxeb_rd_ovf_seen <= rxeb_rd_ovf_sync;
      // the rate only changes between runs, so a promise is never broken
      if (!rxeb_rd_run) begin
        rxeb_rd_half_q <= rxeb_rd_half;
      end
      if (!rxeb_rd_enable || rxeb_rd_underflow_s0) begin
        rxeb_rd_run <= 1'b0;
      end else if (rxeb_rd_take_s0) begin
        rxeb_rd_run <= 1'b1;
      end
      if (!rxeb_rd_enable) begin
        rxeb_rd_held <= 1'b0;
      end else if (rxeb_rd_take_s0) begin
        rxeb_rd_held <= rxeb_rd_insert_s0;
      end
    end
  end

  // output register
  always @(posedge clk or negedge rxeb_rd_rst_n) begin
    if (!rxeb_rd_rst_n) begin
      rxeb_rd_valid <= 1'b0;
      rxeb_rd_tag <= {MRT_TAG_W{1'b0}};
      rxeb_underflow <= 1'b0;
      rxeb_overflow <= 1'b0;
      rxeb_skip_deleted <= 1'b0;
      rxeb_skip_inserted <= 1'b0;
      rxeb_fill <= {RXEB_FILL_W{1'b0}};
    end else begin
      rxeb_rd_valid <= rxeb_rd_take_s0;
      if (rxeb_rd_take_s0) begin
        rxeb_rd_tag <= rxeb_rd_delete_s0 ? rxeb_mem_tag[rxeb_rd_next_addr_s0] :
            rxeb_mem_tag[rxeb_rd_head_addr_s0];
      end
      rxeb_underflow <= rxeb_rd_underflow_s0;
      rxeb_overflow <= rxeb_rd_ovf_sync ^ rxeb_rd_ovf_seen;
      rxeb_skip_deleted <= rxeb_rd_delete_s0;
      rxeb_skip_inserted <= rxeb_rd_insert_s0;
      rxeb_fill <= {{(RXEB_FILL_W - RXEB_PTR_W) {1'b0}}, rxeb_rd_fill_s0};
    end
  end

  always @(posedge clk) begin
    if (rxeb_rd_take_s0) begin
      rxeb_rd_data <= rxeb_rd_delete_s0 ? rxeb_mem_data[rxeb_rd_next_addr_s0] :
          rxeb_mem_data[rxeb_rd_head_addr_s0];
    end
  end

endmodule
