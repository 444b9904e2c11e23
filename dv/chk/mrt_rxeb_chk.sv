// Read age, pointer, skip and error checks for mrt_rxeb.
module mrt_rxeb_chk #(
    parameter int EB_DEPTH = 8,
    parameter int ADDR_W = 3,
    parameter int PTR_W = 5,
    parameter int EST_W = 7,
    parameter int TAG_W = 3,
    parameter int TAG_SKIP = 2,
    parameter int BEAT_W = 512,
    parameter int UNDER = 1,
    parameter int LOW = 3,
    parameter int HIGH = 5,
    parameter int OVER = 15
) (
    input logic              rx_clk,
    input logic              clk,
    input logic              rst_n,
    input logic              rx_rst_n,
    input logic              rxeb_wr_rst_n,
    input logic              rxeb_rd_rst_n,
    input logic              rxeb_wr_valid,
    input logic [ PTR_W-1:0] rxeb_wr_ptr,
    input logic [ PTR_W-1:0] rxeb_wr_gray,
    input logic [ PTR_W-1:0] rxeb_rd_ptr,
    input logic [ EST_W-1:0] rxeb_rd_est_s0,
    input logic              rxeb_rd_take_s0,
    input logic              rxeb_rd_delete_s0,
    input logic              rxeb_rd_insert_s0,
    input logic              rxeb_rd_underflow_s0,
    input logic              rxeb_rd_overflow_s0,
    input logic              rxeb_rd_head_skip_s0,
    input logic              rxeb_rd_early_skip_s0,
    input logic              rxeb_rd_slot_s0,
    input logic              rxeb_rd_held,
    input logic              rxeb_rd_run,
    input logic              rxeb_rd_settled,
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
  localparam int LAST_INDEX = (1 << IDX_W) - 1;

  // The read register may take a slot from half a clk period after its write
  // to a tenth of a write period before the write that replaces it, with the
  // path bounds of the constraints inside that window.
  localparam real AGE_MIN = 0.5;
  localparam real AGE_GUARD = 0.1;

  // A read exactly on the edge of the window is allowed, and the testbench
  // places clock edges to the femtosecond, so the comparisons leave a
  // thousandth of a period for rounding.
  localparam real AGE_ROUNDING = 0.001;

  // Longest write pointer path to the first synchronizer stage, in clk periods
  localparam real POINTER_DELAY_MAX = 0.135;

  // The testbench synchronizer model may take a pointer change up to its
  // window after the sampling edge, where silicon has the clock-to-output
  // delay of the pointer flop. We widen the pointer delay and the low edge
  // of the age window by that window so that the model's early captures
  // are not taken for design faults.
  real sync_window;
  real sync_window_ps;

  initial begin
    if (!$value$plusargs("sync_window_ps=%f", sync_window_ps)) sync_window_ps = 20.0;
  end

  initial begin
    a_depth_supported :
    assert (EB_DEPTH == 4 || EB_DEPTH == 8 || EB_DEPTH == 16)
    else $fatal(1, "mrt_rxeb: EB_DEPTH %0d not supported", EB_DEPTH);
  end

  logic signed [EST_W-1:0] est;
  assign est = $signed(rxeb_rd_est_s0);

  // ---------------------------------------------------------------------
  // clock periods, each measured on its own edges
  // ---------------------------------------------------------------------
  realtime clk_last_rise;
  realtime clk_period;
  realtime rx_last_rise;
  realtime rx_period;

  initial begin
    clk_last_rise = 0.0;
    clk_period = 0.0;
    rx_last_rise = 0.0;
    rx_period = 0.0;
  end

  always @(posedge clk) begin
    if (clk_last_rise > 0.0) clk_period = $realtime - clk_last_rise;
    clk_last_rise = $realtime;
    if (clk_period > 0.0) sync_window = sync_window_ps * 1ps / clk_period;
  end

  always @(posedge rx_clk) begin
    if (rx_last_rise > 0.0) rx_period = $realtime - rx_last_rise;
    rx_last_rise = $realtime;
  end

  // ---------------------------------------------------------------------
  // slot stamps from the write pointer
  // ---------------------------------------------------------------------
  realtime              slot_written [EB_DEPTH];
  logic    [ PTR_W-1:0] slot_index   [EB_DEPTH];
  logic    [EB_DEPTH-1:0] slot_valid;
  realtime              write_spacing;
  realtime              last_write;
  realtime              last_gap;
  int unsigned          wipe_count;
  int unsigned          wipe_seen;

  initial begin
    slot_valid = '0;
    wipe_count = 0;
    wipe_seen = 0;
    write_spacing = 0.0;
    last_write = 0.0;
    last_gap = 0.0;
  end

  // A write that follows an empty beat time marks a gap, after which the
  // fill counts fewer beats than the age would give.
  always @(posedge rx_clk) begin
    if (!rxeb_wr_rst_n) begin
      slot_valid <= '0;
      wipe_count <= wipe_count + 1;
      last_write = 0.0;
    end else if (rxeb_wr_valid) begin
      slot_written[rxeb_wr_ptr[ADDR_W-1:0]] <= $realtime;
      slot_index[rxeb_wr_ptr[ADDR_W-1:0]] <= rxeb_wr_ptr;
      slot_valid[rxeb_wr_ptr[ADDR_W-1:0]] <= 1'b1;
      if (last_write > 0.0) begin
        write_spacing = $realtime - last_write;
        if (write_spacing > rx_period * (rxeb_rd_half_q ? 2.5 : 1.5)) last_gap = $realtime;
      end
      last_write = $realtime;
    end
  end

  // Fill the estimate should give for a head beat of the given age in clk
  // periods, counted in beats written by the times the pointer samples
  // stand for. The samples sit 2 and 1.5 cycles before the read at 16
  // lanes and 2 and 3 cycles before it at 8 lanes.
  function automatic int fill_for_age(input real age);
    real beat;
    beat = rx_period / clk_period;
    if (rxeb_rd_half_q) begin
      return $rtoi($floor((age - 2.0) / (2.0 * beat))) + $rtoi($floor((age - 3.0) / (2.0 * beat))) + 3;
    end
    return $rtoi($floor((age - 2.0) / beat)) + $rtoi($floor((age - 1.5) / beat)) + 4;
  endfunction

  // ---------------------------------------------------------------------
  // age of every read
  // ---------------------------------------------------------------------
  // A slot is read at the clk edge that ends a cycle with take set, the
  // head always and the next slot too on a deletion. The skip tag that
  // decides a deletion was taken a cycle earlier, so on a deletion the head
  // must also have been in the window one clk period before the read.
  task automatic check_read(input logic [PTR_W-1:0] index, input string what,
                            input real lead = 0.0);
    logic    [ADDR_W-1:0] slot;
    realtime              age;
    real                  age_clk;
    real                  age_rx;
    real                  span;
    slot = index[ADDR_W-1:0];
    if (!slot_valid[slot] || slot_index[slot] != index) begin
      $error("mrt_rxeb: %s read of beat %0d finds beat %0d in slot %0d", what, index,
             slot_index[slot], slot);
      return;
    end
    if (clk_period == 0.0 || rx_period == 0.0) return;
    age = $realtime - lead * clk_period - slot_written[slot];
    age_clk = age / clk_period;
    age_rx = age / rx_period;
    // the slot is written again after EB_DEPTH beats, 1 or 2 write periods each
    span = EB_DEPTH * (rxeb_rd_half_q ? 2.0 : 1.0);
    a_read_age_min :
    assert (age_clk >= AGE_MIN - sync_window - AGE_ROUNDING)
    else $error("mrt_rxeb: %s read of beat %0d %0.3f clk periods after its write", what, index,
                age_clk);
    a_read_age_max :
    assert (age_rx <= span - AGE_GUARD + AGE_ROUNDING)
    else $error("mrt_rxeb: %s read of beat %0d %0.3f rx_clk periods after its write, %0.1f allowed",
                what, index, age_rx, span - AGE_GUARD);
  endtask

  // The estimate must match the age of the head beat within the pointer
  // delay, so that a start or a skip decision on a stale or wrong sample
  // shows up here. A write gap since the head's write only lowers the fill.
  task automatic check_fill(input logic [PTR_W-1:0] index);
    logic [ADDR_W-1:0] slot;
    real               age;
    int                fill_low;
    int                fill_high;
    slot = index[ADDR_W-1:0];
    if (!slot_valid[slot] || slot_index[slot] != index) return;
    if (clk_period == 0.0 || rx_period == 0.0) return;
    age = ($realtime - slot_written[slot]) / clk_period;
    fill_low = fill_for_age(age - POINTER_DELAY_MAX - sync_window - AGE_ROUNDING);
    fill_high = fill_for_age(age + sync_window + AGE_ROUNDING);
    a_fill_below_age :
    assert (int'(est) <= fill_high)
    else $error("mrt_rxeb: fill %0d for beat %0d at %0.3f clk periods old, %0d at most", est, index,
                age, fill_high);
    a_fill_above_age :
    assert (int'(est) >= fill_low || last_gap > slot_written[slot])
    else $error("mrt_rxeb: fill %0d for beat %0d at %0.3f clk periods old, %0d at least", est, index,
                age, fill_low);
  endtask

  // A receive reset shorter than a clk period can clear the write side and
  // the records with it while the read side still reads once more, at the
  // edge on which its own reset falls. Reads are therefore checked only once
  // the read side has been in reset since the last clear of the records.
  always @(posedge clk) begin
    if (!rxeb_rd_rst_n) wipe_seen = wipe_count;
    if (rxeb_rd_rst_n && rxeb_wr_rst_n && rxeb_rd_take_s0 && wipe_seen == wipe_count) begin
      check_read(rxeb_rd_ptr, "head");
      check_fill(rxeb_rd_ptr);
      if (rxeb_rd_delete_s0) begin
        check_read(PTR_W'(rxeb_rd_ptr + 1'b1), "next");
        check_read(rxeb_rd_ptr, "early head tag", 1.0);
      end
    end
  end

  // ---------------------------------------------------------------------
  // pointers
  // ---------------------------------------------------------------------
  a_wr_gray_one_bit :
  assert property (@(posedge rx_clk) disable iff (!rxeb_wr_rst_n) $countones(
      rxeb_wr_gray ^ $past(rxeb_wr_gray)
  ) <= 1);

  a_wr_gray_encodes_ptr :
  assert property (@(posedge rx_clk) disable iff (!rxeb_wr_rst_n)
      rxeb_wr_gray == (rxeb_wr_ptr ^ (rxeb_wr_ptr >> 1)));

  a_rd_no_read_stopped_or_disabled :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      (rxeb_rd_take_s0 && !rxeb_rd_run) |-> (rxeb_rd_enable && est >= LOW && est < HIGH));

  // Once the write pointer has stood still for QUIET_CYCLES, a stopped read
  // side must sit below the band, so that no start can take a beat written
  // before the pause. The pointer takes up to 3 cycles to reach the samples,
  // the read side 5 more to call the writer idle, and the head up to 2 more
  // to catch up with it.
  localparam int QUIET_CYCLES = 12;

  logic [PTR_W-1:0] quiet_ptr;
  int               quiet_count;

  always_ff @(posedge clk or negedge rxeb_rd_rst_n) begin
    if (!rxeb_rd_rst_n) begin
      quiet_ptr   <= '0;
      quiet_count <= 0;
    end else begin
      quiet_ptr <= rxeb_wr_ptr;
      if (!rxeb_rd_settled || !rxeb_wr_rst_n || rxeb_wr_ptr != quiet_ptr) quiet_count <= 0;
      else if (quiet_count < QUIET_CYCLES) quiet_count <= quiet_count + 1;
    end
  end

  a_rd_stopped_below_band_in_pause :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      (quiet_count == QUIET_CYCLES && (!rxeb_rd_run || !rxeb_rd_enable)) |-> est < LOW);

  a_half_rate_output :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n) (rxeb_rd_half_q && $past(
      rxeb_rd_half_q
  ) && $past(
      rxeb_rd_valid
  )) |-> !rxeb_rd_valid);

  // ---------------------------------------------------------------------
  // skip decisions and errors against the estimate
  // ---------------------------------------------------------------------
  a_delete_above_high :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_delete_s0 |-> (rxeb_rd_head_skip_s0 && !rxeb_rd_held && est >= HIGH && est < OVER));

  // The early tag must agree with the head's tag at every read that could
  // delete, so that the deletions fall on the same reads as with the tag
  // read at the read.
  a_early_skip_matches_head :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      (rxeb_rd_run && rxeb_rd_enable && rxeb_rd_slot_s0 && !rxeb_rd_held && est >= HIGH &&
       est < OVER) |-> rxeb_rd_early_skip_s0 == rxeb_rd_head_skip_s0);

  a_insert_below_low :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_insert_s0 |-> (rxeb_rd_head_skip_s0 && !rxeb_rd_held && est < LOW && est >= UNDER));

  a_underflow_flag :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_underflow_s0 |-> (rxeb_rd_run && est < UNDER));

  a_overflow_flag :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_overflow_s0 |-> (rxeb_rd_run && est >= OVER));

  a_no_read_outside_marks :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_take_s0 |-> (est >= UNDER && est < OVER));

  a_error_is_marked :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      (rxeb_underflow || rxeb_overflow) |-> (rxeb_rd_valid && rxeb_rd_tag[TAG_SKIP]));

  logic [4:0] fill_expected;

  always_ff @(posedge clk or negedge rxeb_rd_rst_n) begin
    if (!rxeb_rd_rst_n) fill_expected <= '0;
    else fill_expected <= (est < 0) ? 5'd0 : (est > 31) ? 5'd31 : 5'(est);
  end

  a_fill_reported :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n) rxeb_fill == fill_expected);

  // ---------------------------------------------------------------------
  // output stream
  // ---------------------------------------------------------------------
  logic              order_known;
  logic [ IDX_W-1:0] last_index;
  logic              last_was_close;
  logic              repeat_due;
  logic [BEAT_W-1:0] repeat_data;

  always_ff @(posedge clk or negedge rxeb_rd_rst_n) begin
    if (!rxeb_rd_rst_n) begin
      order_known <= 1'b0;
      last_index <= '0;
      last_was_close <= 1'b0;
      repeat_due <= 1'b0;
      repeat_data <= '0;
    end else begin
      if (rxeb_underflow || rxeb_overflow || !rxeb_rd_enable || !rxeb_rd_run) begin
        order_known <= 1'b0;
      end else if (rxeb_rd_valid && !rxeb_rd_tag[TAG_SKIP]) begin
        order_known <= 1'b1;
        last_index  <= rxeb_rd_tag[IDX_W-1:0];
      end

      if (rxeb_rd_valid) begin
        last_was_close <= !rxeb_rd_tag[TAG_SKIP] && rxeb_rd_tag[IDX_W-1:0] == IDX_W'(LAST_INDEX);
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
      (rxeb_rd_valid && !rxeb_rd_tag[TAG_SKIP] && order_known && rxeb_rd_run)
      |-> rxeb_rd_tag[IDX_W-1:0] == last_index + 1'b1);

  // MRT_TAG_EARLY_CLOSE is free for mrt_port only while every skip beat
  // leaves here with index 0.
  a_skip_index_zero :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_valid && rxeb_rd_tag[TAG_SKIP] |-> rxeb_rd_tag[IDX_W-1:0] == '0);

  a_insert_repeats_skip :
  assert property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      (rxeb_rd_valid && repeat_due)
      |-> (rxeb_rd_tag[TAG_SKIP] && rxeb_rd_data == repeat_data && !rxeb_skip_inserted));

  // ---------------------------------------------------------------------
  // receive reset seen from the read side
  // ---------------------------------------------------------------------
  // mrt_fdec, mrt_lrx and mrt_sfb take only rst_n, so every read-side output
  // may move only at a rising edge of clk, a receive reset included. Only
  // the core reset, which holds the readers too, may clear them in between.
  mrt_clk_edge_chk #(
      .WIDTH($bits({rxeb_rd_valid, rxeb_rd_tag, rxeb_rd_data, rxeb_underflow, rxeb_overflow,
                    rxeb_skip_deleted, rxeb_skip_inserted, rxeb_fill})),
      .WHAT ("mrt_rxeb: read-side output")
  ) u_rd_out_on_clk_edge (
      .clk    (clk),
      .rst_n  (rst_n),
      .watched({
        rxeb_rd_valid,
        rxeb_rd_tag,
        rxeb_rd_data,
        rxeb_underflow,
        rxeb_overflow,
        rxeb_skip_deleted,
        rxeb_skip_inserted,
        rxeb_fill
      })
  );

  // The read side is in reset from the third rising edge of clk after
  // rx_rst_n falls, and until then it flags no error on a write pointer that
  // the write side's reset has cleared. Flags out at an edge come from
  // pointer samples of the edge before, so only a reset that was already seen
  // two edges before the flags counts.
  int rx_reset_edges = 0;
  int wr_reset_edges = 0;

  always @(posedge clk) begin
    rx_reset_edges = rx_rst_n ? 0 : rx_reset_edges + 1;
    wr_reset_edges = rxeb_wr_rst_n ? 0 : wr_reset_edges + 1;
    if (rst_n && rxeb_rd_rst_n && wr_reset_edges >= 3) begin
      a_no_error_on_write_reset :
      assert (!rxeb_underflow && !rxeb_overflow)
      else $error("mrt_rxeb: %0s flagged on the cleared write pointer",
                  rxeb_overflow ? "overflow" : "underflow");
    end
  end

  always @(negedge clk) begin
    if (rst_n && rx_reset_edges >= 3) begin
      a_rd_reset_after_rx_reset :
      assert (!rxeb_rd_rst_n && !rxeb_rd_valid && rxeb_fill == 5'd0)
      else $error("mrt_rxeb: read side not cleared %0d rising edges after rx_rst_n fell",
                  rx_reset_edges);
    end
  end

  // ---------------------------------------------------------------------
  // coverage
  // ---------------------------------------------------------------------
  cp_eb_delete :
  cover property (@(posedge clk) disable iff (!rxeb_rd_rst_n) rxeb_skip_deleted);

  cp_eb_insert :
  cover property (@(posedge clk) disable iff (!rxeb_rd_rst_n) rxeb_skip_inserted);

  cp_eb_skip_after_last_low :
  cover property (@(posedge clk) disable iff (!rxeb_rd_rst_n)
      rxeb_rd_valid && rxeb_rd_tag[TAG_SKIP] && !rxeb_overflow && !rxeb_underflow &&
      !rxeb_skip_deleted && last_was_close && rxeb_fill == 5'(LOW));

  cp_eb_overflow :
  cover property (@(posedge clk) disable iff (!rxeb_rd_rst_n) rxeb_overflow);

  cp_eb_underflow :
  cover property (@(posedge clk) disable iff (!rxeb_rd_rst_n) rxeb_underflow);

endmodule

bind mrt_rxeb mrt_rxeb_chk #(
    .EB_DEPTH(EB_DEPTH),
    .ADDR_W  (RXEB_ADDR_W),
    .PTR_W   (RXEB_PTR_W),
    .EST_W   (RXEB_EST_W),
    .TAG_W   (MRT_TAG_W),
    .TAG_SKIP(MRT_TAG_SKIP),
    .BEAT_W  (MRT_BEAT_W),
    .UNDER   (int'(RXEB_UNDER)),
    .LOW     (int'(RXEB_LOW)),
    .HIGH    (int'(RXEB_HIGH)),
    .OVER    (int'(RXEB_OVER))
) u_mrt_rxeb_chk (
    .rx_clk               (rx_clk),
    .clk                  (clk),
    .rst_n                (rst_n),
    .rx_rst_n             (rx_rst_n),
    .rxeb_wr_rst_n        (rxeb_wr_rst_n),
    .rxeb_rd_rst_n        (rxeb_rd_rst_n),
    .rxeb_wr_valid        (rxeb_wr_valid),
    .rxeb_wr_ptr          (rxeb_wr_ptr),
    .rxeb_wr_gray         (rxeb_wr_gray),
    .rxeb_rd_ptr          (rxeb_rd_ptr),
    .rxeb_rd_est_s0       (rxeb_rd_est_s0),
    .rxeb_rd_take_s0      (rxeb_rd_take_s0),
    .rxeb_rd_delete_s0    (rxeb_rd_delete_s0),
    .rxeb_rd_insert_s0    (rxeb_rd_insert_s0),
    .rxeb_rd_underflow_s0 (rxeb_rd_underflow_s0),
    .rxeb_rd_overflow_s0  (rxeb_rd_overflow_s0),
    .rxeb_rd_head_skip_s0 (rxeb_rd_head_skip_s0),
    .rxeb_rd_early_skip_s0(rxeb_rd_early_skip_s0),
    .rxeb_rd_slot_s0      (rxeb_rd_slot_s0),
    .rxeb_rd_held         (rxeb_rd_held),
    .rxeb_rd_run          (rxeb_rd_run),
    .rxeb_rd_settled      (rxeb_rd_settled),
    .rxeb_rd_enable       (rxeb_rd_enable),
    .rxeb_rd_half_q       (rxeb_rd_half_q),
    .rxeb_rd_valid        (rxeb_rd_valid),
    .rxeb_rd_tag          (rxeb_rd_tag),
    .rxeb_rd_data         (rxeb_rd_data),
    .rxeb_underflow       (rxeb_underflow),
    .rxeb_overflow        (rxeb_overflow),
    .rxeb_skip_deleted    (rxeb_skip_deleted),
    .rxeb_skip_inserted   (rxeb_skip_inserted),
    .rxeb_fill            (rxeb_fill)
);
