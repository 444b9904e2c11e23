// Formal harness for mrt_rxeb: two drifting clocks stepped by one formal clock.
module mrt_rxeb_fv #(
    parameter EB_DEPTH = 8,
    parameter HALF = 0,
    parameter PAUSE = 0
) (
    input wire fclk,
    input wire fast_choice,
    input wire slip_now,
    input wire skip_choice,
    input wire enable_choice,
    input wire writer_choice,
    input wire hold_choice
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SKIP_INTERVAL = 9;
  localparam SLIP_GAP = 2 * SKIP_INTERVAL;
  localparam GAP_W = 7;
  localparam COUNT_W = 5;
  localparam RESET_STEPS = 4;
  localparam RESET_W = 3;
  localparam SEQ_W = 3;
  localparam IDX_W = MRT_TAG_SKIP;
  localparam ADDR_W = $clog2(EB_DEPTH);
  localparam PTR_W = ADDR_W + 2;
  localparam STALL_LIMIT = 6;
  localparam [MRT_TAG_W-1:0] TAG_SKIP_BEAT = 1 << MRT_TAG_SKIP;
  localparam [IDX_W-1:0] LAST_INDEX = IDX_W'(MRT_BEATS - 1);
  localparam [4:0] LOW = 3;
  localparam [4:0] HIGH = 5;
  localparam signed [ADDR_W+3:0] EST_LOW = (ADDR_W + 4)'(LOW);
  localparam signed [ADDR_W+3:0] EST_HIGH = (ADDR_W + 4)'(HIGH);
  localparam QUIET_CYCLES = 12;
  localparam QUIET_W = 4;
  localparam RUN_W = 2;

  // ---------------------------------------------------------------------
  // clocks and resets, stepped by fclk
  // ---------------------------------------------------------------------
  // Both clocks toggle on every formal step, so their edges fall together
  // or half a cycle apart. A slip holds one of them, always the same one,
  // for a step. Slips are SLIP_GAP steps apart at least, which keeps the
  // drift between two skip beats to half a beat. With PAUSE set there are
  // no slips, since drift made those tasks several times slower. Instead
  // rx_clk may stand still while the writer is stopped, so the writer comes
  // back at either phase.
  reg                clk_q;
  reg                rx_clk_q;
  reg                drift_fast;
  reg  [  GAP_W-1:0] slip_wait;
  /* verilator lint_off SYNCASYNCNET */  // the resets are decoded from a step counter
  reg  [RESET_W-1:0] reset_count;
  /* verilator lint_on SYNCASYNCNET */
  wire               slip;
  wire               rx_hold;
  wire               clk;
  wire               rx_clk;
  wire               rst_n;
  wire               rx_rst_n;

  // rx_clk_q starts free, so the edges start together or apart, and the
  // drift direction is chosen once in the first step
  initial begin
    clk_q = 1'b0;
    slip_wait = 0;
    reset_count = 0;
  end

  assign slip = (PAUSE == 0) && slip_now && (slip_wait == SLIP_GAP[GAP_W-1:0]);

  always @(posedge fclk) begin
    clk_q <= (slip && drift_fast) ? clk_q : ~clk_q;
    rx_clk_q <= ((slip && !drift_fast) || rx_hold) ? rx_clk_q : ~rx_clk_q;
    if (reset_count == 0) begin
      drift_fast <= fast_choice;
    end
    if (slip) begin
      slip_wait <= 0;
    end else if (slip_wait != SLIP_GAP[GAP_W-1:0]) begin
      slip_wait <= slip_wait + 1'b1;
    end
    if (reset_count != RESET_STEPS[RESET_W-1:0]) begin
      reset_count <= reset_count + 1'b1;
    end
  end

  assign clk = clk_q;
  assign rx_clk = rx_clk_q;
  assign rst_n = (reset_count == RESET_STEPS[RESET_W-1:0]);
  assign rx_rst_n = rst_n;

  // ---------------------------------------------------------------------
  // pauses: the read side is enabled and disabled at will, and the writer
  // stops only while reading is disabled
  // ---------------------------------------------------------------------
  // A pause lasts at least QUIET_CYCLES from the last write before either
  // the writer or reading starts again, the time the specification gives
  // the catch-up. Link-up and wake take far longer than that. The enable
  // may not rise in the step in which the writer stops, which the port
  // never does and which would leave reading enabled behind a stopped
  // writer.
  reg                wr_run;
  reg                wr_fresh;
  reg                wr_paused;
  reg  [  RUN_W-1:0] wr_run_count;
  reg                rd_enable_q;
  reg  [  PTR_W-1:0] quiet_ptr;
  reg  [QUIET_W-1:0] quiet_count;
  wire               rd_enable;
  wire               rd_enable_next;
  wire               wr_stopping;
  wire               pause_over;

  assign rd_enable = (PAUSE == 0) || rd_enable_q;
  assign wr_stopping = wr_run && !writer_choice && !rd_enable;
  assign rd_enable_next = enable_choice && (pause_over || (wr_run && !wr_stopping));
  assign pause_over = (quiet_count == QUIET_CYCLES[QUIET_W-1:0]) && u_dut.rxeb_wr_ptr == quiet_ptr;
  assign rx_hold = (PAUSE != 0) && hold_choice && !wr_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_enable_q <= 1'b0;
    end else begin
      rd_enable_q <= rd_enable_next;
    end
  end

  always @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      wr_run <= 1'b1;
    end else if (PAUSE != 0 && wr_stopping) begin
      wr_run <= 1'b0;
    end else if (PAUSE != 0 && !wr_run && writer_choice && pause_over) begin
      wr_run <= 1'b1;
    end
  end

  // cycles the write pointer has stood still, as the checker counts them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_ptr   <= 0;
      quiet_count <= 0;
    end else begin
      quiet_ptr <= u_dut.rxeb_wr_ptr;
      if (u_dut.rxeb_wr_ptr != quiet_ptr) begin
        quiet_count <= 0;
      end else if (quiet_count != QUIET_CYCLES[QUIET_W-1:0]) begin
        quiet_count <= quiet_count + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // beat stream: flits of four beats, a skip beat between flits at least
  // every SKIP_INTERVAL beats, data carries the flit number and the writer
  // run
  // ---------------------------------------------------------------------
  reg  [     SEQ_W-1:0] wr_seq;
  reg  [     IDX_W-1:0] wr_index;
  reg                   wr_skip_next;
  reg  [   COUNT_W-1:0] wr_since_skip;
  reg                   wr_phase;
  wire                  wr_valid;
  wire [ MRT_TAG_W-1:0] wr_tag;
  wire [MRT_BEAT_W-1:0] wr_data;
  wire                  wr_skip_due;

  assign wr_valid = rx_rst_n && (PAUSE == 0 || wr_run) && (HALF == 0 || wr_phase);
  assign wr_tag = wr_skip_next ? TAG_SKIP_BEAT : {1'b0, wr_index};
  assign wr_data = {
    {(MRT_BEAT_W - SEQ_W - PTR_W - RUN_W) {1'b0}},
    wr_run_count,
    u_dut.rxeb_wr_ptr,
    wr_skip_next ? wr_seq - 1'b1 : wr_seq
  };
  assign wr_skip_due = (wr_since_skip >= SKIP_INTERVAL - MRT_BEATS - 1);

  always @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      wr_seq <= 0;
      wr_index <= 0;
      wr_skip_next <= 1'b0;
      wr_since_skip <= 0;
      wr_phase <= 1'b0;
    end else begin
      wr_phase <= ~wr_phase;
      if (wr_valid) begin
        if (wr_skip_next) begin
          wr_skip_next  <= 1'b0;
          wr_since_skip <= 0;
        end else begin
          wr_since_skip <= wr_since_skip + 1'b1;
          wr_index <= wr_index + 1'b1;
          if (wr_index == LAST_INDEX) begin
            wr_seq <= wr_seq + 1'b1;
            wr_skip_next <= skip_choice || wr_skip_due;
          end
        end
      end
    end
  end

  // writer runs, counted at each stop, and the first beat of a run
  always @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      wr_run_count <= 0;
      wr_fresh <= 1'b0;
      wr_paused <= 1'b0;
    end else if (wr_stopping) begin
      wr_run_count <= wr_run_count + 1'b1;
      wr_fresh <= 1'b1;
    end else if (wr_valid && wr_fresh) begin
      wr_fresh  <= 1'b0;
      wr_paused <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // design
  // ---------------------------------------------------------------------
  wire                  rxeb_rd_valid;
  wire [ MRT_TAG_W-1:0] rxeb_rd_tag;
  /* verilator lint_off UNUSEDSIGNAL */  // only the flit number is checked
  wire [MRT_BEAT_W-1:0] rxeb_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  rxeb_underflow;
  wire                  rxeb_overflow;
  wire                  rxeb_skip_deleted;
  wire                  rxeb_skip_inserted;
  wire [           4:0] rxeb_fill;

  mrt_rxeb #(
      .EB_DEPTH(EB_DEPTH)
  ) u_dut (
      .rx_clk            (rx_clk),
      .rx_rst_n          (rx_rst_n),
      .rxeb_wr_valid     (wr_valid),
      .rxeb_wr_tag       (wr_tag),
      .rxeb_wr_data      (wr_data),
      .clk               (clk),
      .rst_n             (rst_n),
      .rxeb_rd_enable    (rd_enable),
      .rxeb_rd_half      (HALF != 0),
      .rxeb_rd_valid     (rxeb_rd_valid),
      .rxeb_rd_tag       (rxeb_rd_tag),
      .rxeb_rd_data      (rxeb_rd_data),
      .rxeb_underflow    (rxeb_underflow),
      .rxeb_overflow     (rxeb_overflow),
      .rxeb_skip_deleted (rxeb_skip_deleted),
      .rxeb_skip_inserted(rxeb_skip_inserted),
      .rxeb_fill         (rxeb_fill)
  );

  // ---------------------------------------------------------------------
  // read window, in formal steps of half a period
  // ---------------------------------------------------------------------
  // Every beat carries the write pointer it is stored at. A read sees the writes of the steps
  // before its own, so a beat that arrives with the count of the pointer it
  // was read at came at least one step after its write. A read in the same
  // step as the next write to its slot is refused on its own. Together that
  // is the window of half a period on either side.
  reg               clk_prev;
  reg               rx_clk_prev;
  reg  [ PTR_W-1:0] wr_ptr_prev;
  reg               take_prev;
  reg               delete_prev;
  reg  [ PTR_W-1:0] rd_ptr_prev;
  reg  [ PTR_W-1:0] read_index;
  reg               read_error;
  wire              clk_rise;
  wire              writing;
  wire [ADDR_W-1:0] write_slot;
  wire              read_step;
  wire [ADDR_W-1:0] head_slot;
  wire              read_clash;

  initial begin
    clk_prev = 1'b0;
    rx_clk_prev = 1'b0;
    wr_ptr_prev = 0;
    take_prev = 1'b0;
    delete_prev = 1'b0;
    rd_ptr_prev = 0;
  end

  always @(posedge fclk) begin
    clk_prev <= clk;
    rx_clk_prev <= rx_clk;
    wr_ptr_prev <= u_dut.rxeb_wr_ptr;
    take_prev <= u_dut.rxeb_rd_take_s0 && u_dut.rxeb_rd_rst_n;
    delete_prev <= u_dut.rxeb_rd_delete_s0;
    rd_ptr_prev <= u_dut.rxeb_rd_ptr;
  end

  assign clk_rise = clk && !clk_prev;
  assign writing = rx_clk && !rx_clk_prev && u_dut.rxeb_wr_ptr != wr_ptr_prev;
  assign write_slot = wr_ptr_prev[ADDR_W-1:0];
  assign read_step = clk_rise && take_prev;
  assign head_slot = rd_ptr_prev[ADDR_W-1:0];
  assign read_clash = read_step && writing &&
      (write_slot == head_slot || (delete_prev && write_slot == head_slot + 1'b1));

  // the pointer each delivered beat was read at
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index <= 0;
      read_error <= 1'b0;
    end else begin
      read_index <= u_dut.rxeb_rd_delete_s0 ? u_dut.rxeb_rd_ptr + 1'b1 : u_dut.rxeb_rd_ptr;
      read_error <= u_dut.rxeb_rd_underflow_s0 || u_dut.rxeb_rd_overflow_s0;
    end
  end

  // ---------------------------------------------------------------------
  // output stream, checked in the clk domain
  // ---------------------------------------------------------------------
  reg              started;
  reg  [SEQ_W-1:0] expect_seq;
  reg  [IDX_W-1:0] expect_index;
  reg              last_skip;
  reg              last_inserted;
  reg              last_repeat;
  reg  [      2:0] stall;
  reg              bad_order;
  reg              bad_skip;
  reg              bad_stall;

  wire             out_skip;
  wire [SEQ_W-1:0] out_seq;
  wire [IDX_W-1:0] out_index;

  assign out_skip  = rxeb_rd_tag[MRT_TAG_SKIP];
  assign out_seq   = rxeb_rd_data[SEQ_W-1:0];
  assign out_index = rxeb_rd_tag[IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      expect_seq <= 0;
      expect_index <= 0;
      last_skip <= 1'b0;
      last_inserted <= 1'b0;
      last_repeat <= 1'b0;
      stall <= 0;
      bad_order <= 1'b0;
      bad_skip <= 1'b0;
      bad_stall <= 1'b0;
    end else begin
      if (rxeb_rd_valid) begin
        stall <= 0;
        last_skip <= out_skip;
        last_inserted <= rxeb_skip_inserted;
        last_repeat <= out_skip && last_skip;
        if (out_skip) begin
          // a skip sits between flits, after the flit it was sent behind,
          // and is seen twice only when it was held
          if (started && (expect_index != 0 || out_seq != expect_seq - 1'b1)) begin
            bad_skip <= 1'b1;
          end
          if (last_skip && (!last_inserted || last_repeat)) begin
            bad_skip <= 1'b1;
          end
        end else begin
          started <= 1'b1;
          if (started && (out_seq != expect_seq || out_index != expect_index)) begin
            bad_order <= 1'b1;
          end
          expect_index <= out_index + 1'b1;
          expect_seq   <= (out_index == LAST_INDEX) ? out_seq + 1'b1 : out_seq;
        end
        if (last_inserted && !out_skip) begin
          bad_skip <= 1'b1;
        end
      end else if (started && stall != STALL_LIMIT[2:0]) begin
        stall <= stall + 1'b1;
      end
      if (started && stall == STALL_LIMIT[2:0]) begin
        bad_stall <= 1'b1;
      end

      // a new active period starts a new stream
      if (!rd_enable) begin
        started <= 1'b0;
        last_skip <= 1'b0;
        last_inserted <= 1'b0;
        last_repeat <= 1'b0;
        stall <= 0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // writer run of every delivered beat, and the catch-up in a pause
  // ---------------------------------------------------------------------
  // Within one writer run a beat is written in every write cycle, so the
  // window checks above keep the age of a beat of the present run inside
  // the safe window. A beat of an earlier run is older than the pause and
  // is caught here. The read register loads the beat and read_run at the
  // same clk edge. Two bits are enough, since no more than three stops fit
  // in the depth.
  wire signed [ADDR_W+3:0] est;
  reg         [ RUN_W-1:0] read_run;
  reg                      reading;
  reg                      catchup_due;
  reg         [ PTR_W-1:0] catchup_ptr;
  reg                      dropped;
  reg                      resumed_early;
  reg                      read_before;
  reg                      late_catchup;
  wire        [ RUN_W-1:0] out_run;
  wire                     delivered;

  assign est = u_dut.rxeb_rd_est_s0;
  assign out_run = rxeb_rd_data[SEQ_W+PTR_W+:RUN_W];
  assign delivered = rxeb_rd_valid && !read_error;

  // reading mirrors the run state of the read side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_run <= 0;
      reading <= 1'b0;
      catchup_due <= 1'b0;
      catchup_ptr <= 0;
      dropped <= 1'b0;
      resumed_early <= 1'b0;
      read_before <= 1'b0;
      late_catchup <= 1'b0;
    end else begin
      read_run <= wr_run_count;
      if (!rd_enable || u_dut.rxeb_rd_underflow_s0 || u_dut.rxeb_rd_overflow_s0) begin
        reading <= 1'b0;
      end else if (u_dut.rxeb_rd_take_s0) begin
        reading <= 1'b1;
      end

      // Disabled, with the fill inside the band, the head moves only on
      // the drop of the catch-up. A stopped writer makes it a beat from
      // before the pause.
      catchup_due <= !rd_enable && !wr_run && est >= EST_LOW && est < EST_HIGH;
      catchup_ptr <= u_dut.rxeb_rd_ptr;
      if (catchup_due && u_dut.rxeb_rd_ptr == catchup_ptr + 1'b1) begin
        dropped <= 1'b1;
      end
      if (!rd_enable_q && rd_enable_next) begin
        resumed_early <= wr_fresh;
      end
      if (delivered && !wr_paused) begin
        read_before <= 1'b1;
      end

      // a stopped read side is below the band once the pointer stands still
      if (quiet_count == QUIET_CYCLES[QUIET_W-1:0] && (!rd_enable || !reading) && est >= EST_LOW) begin
        late_catchup <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // properties
  // ---------------------------------------------------------------------

  always @* begin
    if (rst_n) begin
      assert (!rxeb_overflow);
      assert (!rxeb_underflow);
      assert (!bad_order);
      assert (!bad_skip);
      assert (!bad_stall);
      assert (!read_clash);
      assert (!rxeb_rd_valid || read_error || rxeb_rd_data[SEQ_W+:PTR_W] == read_index);
      assert (!rxeb_skip_deleted || rxeb_fill >= HIGH);
      assert (!rxeb_skip_deleted || (rxeb_rd_valid && !out_skip && out_index == 0));
      assert (!rxeb_skip_inserted || (rxeb_fill < LOW && rxeb_rd_valid && out_skip));
    end
  end

  // no beat from an earlier writer run, and the head at the pointer in a
  // pause
  always @* begin
    if (PAUSE != 0 && rst_n) begin
      assert (!delivered || out_run == read_run);
      assert (!late_catchup);
    end
  end

  // the skip decisions and both edges of the band are reached
  always @* begin
    if (PAUSE == 0 && rst_n) begin
      cover (started && rxeb_skip_deleted);
      cover (started && rxeb_skip_inserted);
      cover (started && u_dut.rxeb_rd_take_s0 && est == LOW - 1);
      cover (started && u_dut.rxeb_rd_take_s0 && est == HIGH);
    end
  end

  // a read after a wake that followed a drop, with reading resumed before
  // and after the first new write, and with reads before the pause
  always @* begin
    if (PAUSE != 0 && rst_n) begin
      cover (dropped && wr_paused && delivered && resumed_early);
      cover (dropped && wr_paused && delivered && !resumed_early);
      cover (read_before && dropped && wr_paused && delivered);
    end
  end

endmodule
