// Pointer, FIFO and skip checks for mrt_rxeb.
module mrt_rxeb_chk #(
    parameter int EB_DEPTH = 8,
    parameter int PTR_W = 4,
    parameter int TAG_W = 3,
    parameter int TAG_SKIP = 2,
    parameter int BEAT_W = 512,
    parameter int LOW = 2,
    parameter int HIGH = 2
) (
    input logic              rx_clk,
    input logic              clk,
    input logic              rxeb_wr_rst_n,
    input logic              rxeb_rd_rst_n,
    input logic              rxeb_wr_valid,
    input logic              rxeb_wr_full_s0,
    input logic              rxeb_wr_accept_s0,
    input logic              rxeb_wr_overflow,
    input logic              rxeb_wr_ovf_toggle,
    input logic [ PTR_W-1:0] rxeb_wr_ptr,
    input logic [ PTR_W-1:0] rxeb_wr_gray,
    input logic [ PTR_W-1:0] rxeb_rd_ptr,
    input logic [ PTR_W-1:0] rxeb_rd_rel_a_gray,
    input logic [ PTR_W-1:0] rxeb_rd_rel_b_gray,
    input logic [ PTR_W-1:0] rxeb_rd_rel_a,
    input logic [ PTR_W-1:0] rxeb_rd_rel_b,
    input logic              rxeb_rd_promise,
    input logic [ PTR_W-1:0] rxeb_rd_fill_s0,
    input logic [ PTR_W-1:0] rxeb_rd_step_s0,
    input logic              rxeb_rd_head_skip_s0,
    input logic              rxeb_rd_delete_s0,
    input logic              rxeb_rd_insert_s0,
    input logic              rxeb_rd_underflow_s0,
    input logic              rxeb_rd_run,
    input logic              rxeb_rd_enable,
    input logic              rxeb_rd_half_q,
    input logic              rxeb_rd_valid,
    input logic [ TAG_W-1:0] rxeb_rd_tag,
    input logic [BEAT_W-1:0] rxeb_rd_data,
    input logic              rxeb_underflow,
    input logic              rxeb_overflow,
    input logic              rxeb_skip_deleted,
    input logic              rxeb_skip_inserted,
    input logic [       4:0] rxeb_fill
);

  localparam int IDX_W = TAG_SKIP;
  localparam int QUIET_CYCLES = EB_DEPTH + 8;

  initial begin
    a_depth_supported :
    assert (EB_DEPTH == 4 || EB_DEPTH == 8 || EB_DEPTH == 16)
    else $fatal(1, "mrt_rxeb: EB_DEPTH %0d not supported", EB_DEPTH);
  end

  // true occupancy, read across the domains (simulation and proof only)
  logic [PTR_W-1:0] occupancy;
  assign occupancy = rxeb_wr_ptr - rxeb_rd_ptr;

  // gray pointers
  a_wr_gray_one_bit :
  assert property (@(posedge rx_clk) disable iff (!rxeb_wr_rst_n) $countones(
      rxeb_wr_gray ^ $past(rxeb_wr_gray)
  ) <= 1);

  a_wr_gray_encodes_ptr :
  assert property (@(posedge rx_clk) disable iff (!rxeb_wr_rst_n)
      rxeb_wr_gray == (rxeb_wr_ptr ^ (rxeb_wr_ptr >> 1)));

  a_rd_rel_a_gray_one_bit :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n) $countones(
      rxeb_rd_rel_a_gray ^ $past(rxeb_rd_rel_a_gray)
  ) <= 1);

  a_rd_rel_b_gray_one_bit :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n) $countones(
      rxeb_rd_rel_b_gray ^ $past(rxeb_rd_rel_b_gray)
  ) <= 1);

  a_rd_rel_gray_encodes :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_rel_a_gray == (rxeb_rd_rel_a ^ (rxeb_rd_rel_a >> 1)) &&
      rxeb_rd_rel_b_gray == (rxeb_rd_rel_b ^ (rxeb_rd_rel_b >> 1)));

  // released beats are the read beats plus at most the one promised
  a_rd_release_tracks_reads :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      PTR_W'(rxeb_rd_rel_a + rxeb_rd_rel_b) == PTR_W'(rxeb_rd_ptr + PTR_W'(rxeb_rd_promise)));

  a_rd_promise_kept :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_promise |-> rxeb_rd_step_s0 != '0);

  // write side
  a_wr_no_accept_when_full :
  assert property (@(posedge rx_clk) disable iff (!rxeb_wr_rst_n)
      !(rxeb_wr_accept_s0 && rxeb_wr_full_s0));

  a_wr_no_overwrite :
  assert property (@(posedge rx_clk) disable iff (!rxeb_wr_rst_n || !rxeb_rd_rst_n)
      rxeb_wr_accept_s0 |-> occupancy < PTR_W'(EB_DEPTH));

  a_wr_overflow_flagged :
  assert property (@(posedge rx_clk) disable iff (!rxeb_wr_rst_n)
      (rxeb_wr_valid && rxeb_wr_full_s0) |=> rxeb_wr_overflow);

  a_wr_overflow_only_when_full :
  assert property (@(posedge rx_clk) disable iff (!rxeb_wr_rst_n) rxeb_wr_overflow |-> $past(
      rxeb_wr_valid && rxeb_wr_full_s0
  ));

  // read side
  a_rd_fill_in_range :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n) rxeb_rd_fill_s0 <= PTR_W'(EB_DEPTH));

  a_rd_no_read_when_empty :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n) rxeb_rd_step_s0 <= rxeb_rd_fill_s0);

  a_rd_reads_written_beats :
  assert property (@(posedge clk) disable iff (!rxeb_wr_rst_n || !rxeb_rd_rst_n)
      rxeb_rd_step_s0 <= occupancy);

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rxeb_wr_rst_n || !rxeb_rd_rst_n)
      occupancy <= PTR_W'(EB_DEPTH));

  a_underflow_only_running :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_underflow_s0 |-> rxeb_rd_run);

  a_half_rate_output :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n) (rxeb_rd_half_q && $past(
      rxeb_rd_half_q
  ) && $past(
      rxeb_rd_valid
  )) |-> !rxeb_rd_valid);

  // skip decisions
  a_delete_only_skip :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_delete_s0 |-> rxeb_rd_head_skip_s0);

  a_insert_only_skip :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_insert_s0 |-> rxeb_rd_head_skip_s0);

  a_delete_above_high :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_skip_deleted |-> (rxeb_fill > 5'(HIGH) && rxeb_rd_valid));

  a_insert_below_low :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_skip_inserted |-> (rxeb_fill < 5'(LOW) && rxeb_rd_valid && rxeb_rd_tag[TAG_SKIP]));

  // output stream bookkeeping
  logic              ovf_toggle_seen;
  logic [       7:0] quiet_count;
  logic              order_known;
  logic [ IDX_W-1:0] last_index;
  logic              repeat_due;
  logic [BEAT_W-1:0] repeat_data;

  always_ff @(posedge clk or negedge rxeb_rd_rst_n) begin
    if (!rxeb_rd_rst_n) begin
      ovf_toggle_seen <= 1'b0;
      quiet_count <= '0;
      order_known <= 1'b0;
      last_index <= '0;
      repeat_due <= 1'b0;
      repeat_data <= '0;
    end else begin
      ovf_toggle_seen <= rxeb_wr_ovf_toggle;
      if (rxeb_wr_ovf_toggle != ovf_toggle_seen || rxeb_overflow) begin
        quiet_count <= 8'(QUIET_CYCLES);
      end else if (quiet_count != 0) begin
        quiet_count <= quiet_count - 1'b1;
      end

      if (rxeb_underflow || !rxeb_rd_enable || quiet_count != 0 ||
          rxeb_wr_ovf_toggle != ovf_toggle_seen || rxeb_overflow) begin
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
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      (rxeb_rd_valid && !rxeb_rd_tag[TAG_SKIP] && order_known && quiet_count == 0)
      |-> rxeb_rd_tag[IDX_W-1:0] == last_index + 1'b1);

  a_insert_repeats_skip :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      (rxeb_rd_valid && repeat_due)
      |-> (rxeb_rd_tag[TAG_SKIP] && rxeb_rd_data == repeat_data && !rxeb_skip_inserted));

endmodule

bind mrt_rxeb mrt_rxeb_chk #(
    .EB_DEPTH(EB_DEPTH),
    .PTR_W   (RXEB_PTR_W),
    .TAG_W   (MRT_TAG_W),
    .TAG_SKIP(MRT_TAG_SKIP),
    .BEAT_W  (MRT_BEAT_W),
    .LOW     (int'(RXEB_LOW)),
    .HIGH    (int'(RXEB_HIGH))
) u_mrt_rxeb_chk (
    .rx_clk              (rx_clk),
    .clk                 (clk),
    .rxeb_wr_rst_n       (rxeb_wr_rst_n),
    .rxeb_rd_rst_n       (rxeb_rd_rst_n),
    .rxeb_wr_valid       (rxeb_wr_valid),
    .rxeb_wr_full_s0     (rxeb_wr_full_s0),
    .rxeb_wr_accept_s0   (rxeb_wr_accept_s0),
    .rxeb_wr_overflow    (rxeb_wr_overflow),
    .rxeb_wr_ovf_toggle  (rxeb_wr_ovf_toggle),
    .rxeb_wr_ptr         (rxeb_wr_ptr),
    .rxeb_wr_gray        (rxeb_wr_gray),
    .rxeb_rd_ptr         (rxeb_rd_ptr),
    .rxeb_rd_rel_a_gray  (rxeb_rd_rel_a_gray),
    .rxeb_rd_rel_b_gray  (rxeb_rd_rel_b_gray),
    .rxeb_rd_rel_a       (rxeb_rd_rel_a),
    .rxeb_rd_rel_b       (rxeb_rd_rel_b),
    .rxeb_rd_promise     (rxeb_rd_promise),
    .rxeb_rd_fill_s0     (rxeb_rd_fill_s0),
    .rxeb_rd_step_s0     (rxeb_rd_step_s0),
    .rxeb_rd_head_skip_s0(rxeb_rd_head_skip_s0),
    .rxeb_rd_delete_s0   (rxeb_rd_delete_s0),
    .rxeb_rd_insert_s0   (rxeb_rd_insert_s0),
    .rxeb_rd_underflow_s0(rxeb_rd_underflow_s0),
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
