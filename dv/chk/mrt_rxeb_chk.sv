// Pointer, lap, FIFO and skip checks for mrt_rxeb.
module mrt_rxeb_chk #(
    parameter int EB_DEPTH = 8,
    parameter int ADDR_W = 3,
    parameter int PTR_W = 5,
    parameter int LAP_W = 2,
    parameter int TAG_W = 3,
    parameter int TAG_SKIP = 2,
    parameter int BEAT_W = 512,
    parameter int FILL_W = 5,
    parameter int LOW = 3,
    parameter int HIGH = 3
) (
    input logic                      rx_clk,
    input logic                      clk,
    input logic                      rxeb_wr_rst_n,
    input logic                      rxeb_rd_rst_n,
    input logic                      rxeb_wr_valid,
    input logic                      rxeb_wr_overflow,
    input logic [         PTR_W-1:0] rxeb_wr_ptr,
    input logic [         PTR_W-1:0] rxeb_wr_gray,
    input logic [EB_DEPTH*LAP_W-1:0] rxeb_mem_lap,
    input logic [         PTR_W-1:0] rxeb_rd_ptr,
    input logic [         PTR_W-1:0] rxeb_rd_fill_s0,
    input logic [         PTR_W-1:0] rxeb_rd_step_s0,
    input logic                      rxeb_rd_head_skip_s0,
    input logic                      rxeb_rd_take_s0,
    input logic                      rxeb_rd_delete_s0,
    input logic                      rxeb_rd_insert_s0,
    input logic                      rxeb_rd_underflow_s0,
    input logic                      rxeb_rd_overflow_s0,
    input logic                      rxeb_rd_run,
    input logic                      rxeb_rd_enable,
    input logic                      rxeb_rd_half_q,
    input logic                      rxeb_rd_valid,
    input logic [         TAG_W-1:0] rxeb_rd_tag,
    input logic [        BEAT_W-1:0] rxeb_rd_data,
    input logic                      rxeb_underflow,
    input logic                      rxeb_overflow,
    input logic                      rxeb_skip_deleted,
    input logic                      rxeb_skip_inserted,
    input logic [        FILL_W-1:0] rxeb_fill
);

  localparam int IDX_W = TAG_SKIP;

  initial begin
    a_depth_supported :
    assert (EB_DEPTH == 4 || EB_DEPTH == 8 || EB_DEPTH == 16)
    else $fatal(1, "mrt_rxeb: EB_DEPTH %0d not supported", EB_DEPTH);
  end

  // beats written and not yet read, across the domains (simulation and proof only)
  logic signed [PTR_W-1:0] occupancy;
  logic signed [PTR_W-1:0] fill;
  assign occupancy = rxeb_wr_ptr - rxeb_rd_ptr;
  assign fill = rxeb_rd_fill_s0;

  // the beat taken at the head, or the one behind a deleted skip
  logic signed [PTR_W-1:0] read_depth;
  assign read_depth = PTR_W'(rxeb_rd_delete_s0 ? 2 : 1);

  // gray write pointer
  a_wr_gray_one_bit :
  assert property (@(posedge rx_clk) disable iff (!rxeb_wr_rst_n) $countones(
      rxeb_wr_gray ^ $past(rxeb_wr_gray)
  ) <= 1);

  a_wr_gray_encodes_ptr :
  assert property (@(posedge rx_clk) disable iff (!rxeb_wr_rst_n)
      rxeb_wr_gray == (rxeb_wr_ptr ^ (rxeb_wr_ptr >> 1)));

  // the slot just written carries the lap of its pointer
  a_wr_lap_stored :
  assert property (@(posedge rx_clk) disable iff (!rxeb_wr_rst_n)
      rxeb_wr_valid |=> rxeb_mem_lap[$past(
      rxeb_wr_ptr[ADDR_W-1:0]
  )*LAP_W+:LAP_W] == $past(
      rxeb_wr_ptr[PTR_W-1:ADDR_W]
  ));

  // exact detection: a beat is taken only if it was written and not yet overwritten
  a_rd_take_written :
  assert property (@(posedge clk) disable iff (!rxeb_wr_rst_n || !rxeb_rd_rst_n)
      rxeb_rd_take_s0 |-> occupancy >= read_depth);

  a_rd_take_not_overwritten :
  assert property (@(posedge clk) disable iff (!rxeb_wr_rst_n || !rxeb_rd_rst_n)
      rxeb_rd_take_s0 |-> occupancy <= PTR_W'(EB_DEPTH));

  a_rd_underflow_exact :
  assert property (@(posedge clk) disable iff (!rxeb_wr_rst_n || !rxeb_rd_rst_n)
      rxeb_rd_underflow_s0 |-> occupancy <= 0);

  a_rd_overflow_exact :
  assert property (@(posedge clk) disable iff (!rxeb_wr_rst_n || !rxeb_rd_rst_n)
      rxeb_rd_overflow_s0 |-> occupancy > PTR_W'(EB_DEPTH));

  a_rd_one_verdict :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      $onehot0({rxeb_rd_take_s0, rxeb_rd_underflow_s0, rxeb_rd_overflow_s0}));

  a_rd_step_bounded :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_step_s0 <= PTR_W'(2) && (rxeb_rd_step_s0 == PTR_W'(2)) == rxeb_rd_delete_s0);

  a_underflow_only_running :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_underflow_s0 |-> rxeb_rd_run);

  a_half_rate_output :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n) (rxeb_rd_half_q && $past(
      rxeb_rd_half_q
  ) && $past(
      rxeb_rd_valid
  )) |-> !rxeb_rd_valid);

  // watermarks
  a_delete_only_skip :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_delete_s0 |-> rxeb_rd_head_skip_s0 && fill > PTR_W'(HIGH));

  a_insert_only_skip :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_insert_s0 |-> rxeb_rd_head_skip_s0 && fill < PTR_W'(LOW));

  a_delete_above_high :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_skip_deleted |-> (rxeb_fill > FILL_W'(HIGH) && rxeb_rd_valid));

  a_insert_below_low :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_skip_inserted |-> (rxeb_fill < FILL_W'(LOW) && rxeb_rd_valid && rxeb_rd_tag[TAG_SKIP]));

  a_overflow_registered :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_overflow == $past(rxeb_rd_overflow_s0));

  // output stream bookkeeping
  logic              order_known;
  logic [ IDX_W-1:0] last_index;
  logic              repeat_due;
  logic [BEAT_W-1:0] repeat_data;

  always_ff @(posedge clk or negedge rxeb_rd_rst_n) begin
    if (!rxeb_rd_rst_n) begin
      order_known <= 1'b0;
      last_index <= '0;
      repeat_due <= 1'b0;
      repeat_data <= '0;
    end else begin
      if (rxeb_underflow || rxeb_overflow || !rxeb_rd_enable) begin
        order_known <= 1'b0;
      end else if (rxeb_rd_valid && !rxeb_rd_tag[TAG_SKIP]) begin
        order_known <= 1'b1;
        last_index  <= rxeb_rd_tag[IDX_W-1:0];
      end

      if (!rxeb_rd_enable) begin
        repeat_due <= 1'b0;
      end else if (rxeb_skip_inserted) begin
        repeat_due  <= 1'b1;
        repeat_data <= rxeb_rd_data;
      end else if (rxeb_rd_valid) begin
        repeat_due <= 1'b0;
      end
    end
  end

  a_flit_beats_in_order :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n || !rxeb_wr_rst_n)
      (rxeb_rd_valid && !rxeb_rd_tag[TAG_SKIP] && order_known)
      |-> rxeb_rd_tag[IDX_W-1:0] == last_index + 1'b1);

  a_insert_repeats_skip :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      (rxeb_rd_valid && repeat_due)
      |-> (rxeb_rd_tag[TAG_SKIP] && rxeb_rd_data == repeat_data && !rxeb_skip_inserted));

  // the write side reports every overflow found by the read side
  a_wr_overflow_follows :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n || !rxeb_wr_rst_n)
      rxeb_rd_overflow_s0 |-> ##[1:8] $rose(
      rxeb_wr_overflow
  ) || rxeb_wr_overflow);

endmodule

bind mrt_rxeb mrt_rxeb_chk #(
    .EB_DEPTH(EB_DEPTH),
    .ADDR_W  (RXEB_ADDR_W),
    .PTR_W   (RXEB_PTR_W),
    .LAP_W   (MRT_EB_LAP_W),
    .TAG_W   (MRT_TAG_W),
    .TAG_SKIP(MRT_TAG_SKIP),
    .BEAT_W  (MRT_BEAT_W),
    .FILL_W  (MRT_EB_FILL_W),
    .LOW     (int'(RXEB_LOW)),
    .HIGH    (int'(RXEB_HIGH))
) u_mrt_rxeb_chk (
    .rx_clk              (rx_clk),
    .clk                 (clk),
    .rxeb_wr_rst_n       (rxeb_wr_rst_n),
    .rxeb_rd_rst_n       (rxeb_rd_rst_n),
    .rxeb_wr_valid       (rxeb_wr_valid),
    .rxeb_wr_overflow    (rxeb_wr_overflow),
    .rxeb_wr_ptr         (rxeb_wr_ptr),
    .rxeb_wr_gray        (rxeb_wr_gray),
    .rxeb_mem_lap        (rxeb_mem_lap),
    .rxeb_rd_ptr         (rxeb_rd_ptr),
    .rxeb_rd_fill_s0     (rxeb_rd_fill_s0),
    .rxeb_rd_step_s0     (rxeb_rd_step_s0),
    .rxeb_rd_head_skip_s0(rxeb_rd_head_skip_s0),
    .rxeb_rd_take_s0     (rxeb_rd_take_s0),
    .rxeb_rd_delete_s0   (rxeb_rd_delete_s0),
    .rxeb_rd_insert_s0   (rxeb_rd_insert_s0),
    .rxeb_rd_underflow_s0(rxeb_rd_underflow_s0),
    .rxeb_rd_overflow_s0 (rxeb_rd_overflow_s0),
    .rxeb_rd_run         (rxeb_rd_run),
    .rxeb_rd_enable      (rxeb_rd_enable),
    .rxeb_rd_half_q      (rxeb_rd_half_q),
    .rxeb_rd_valid       (rxeb_rd_valid),
    .rxeb_rd_tag         (rxeb_rd_tag),
    .rxeb_rd_data        (rxeb_rd_data),
    .rxeb_underflow      (rxeb_underflow),
    .rxeb_overflow       (rxeb_overflow),
    .rxeb_skip_deleted   (rxeb_skip_deleted),
    .rxeb_skip_inserted  (rxeb_skip_inserted),
    .rxeb_fill           (rxeb_fill)
);
