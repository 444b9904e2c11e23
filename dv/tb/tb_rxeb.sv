`timescale 1ns / 1fs

// Elastic buffer testbench: a beat stream across a clock offset, checked beat by beat.
module tb_rxeb;

  parameter int EB_DEPTH = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam realtime CLK_PERIOD = 2.222ns;
  localparam int SERIAL_W = 32;
  localparam int IDX_W = MRT_TAG_SKIP;
  localparam int LAST_INDEX = MRT_BEATS - 1;
  localparam int STALL_LIMIT = 200;
  localparam int WAKE_PAUSE = 300;
  localparam int WAKE_LEAD = 4;
  localparam int WAKE_OFFSET_MIN = -6;
  localparam int WAKE_OFFSET_MAX = 8;
  localparam int WAKE_OFFSETS = WAKE_OFFSET_MAX - WAKE_OFFSET_MIN + 1;
  localparam int WAKE_ROUNDS = 2 * WAKE_OFFSETS;
  localparam logic [MRT_TAG_W-1:0] TAG_SKIP_BEAT = MRT_TAG_W'(1 << MRT_TAG_SKIP);

  // largest offset the buffer absorbs at a skip interval of N beats is 900,000 / N ppm
  localparam real OFFSET_BUDGET = 900_000.0;

  // run options
  real   ppm;
  int    interval;
  int    seed;
  int    beats;
  int    half;
  int    segments;
  real   phase_first;
  string mode;
  string reset_place;
  int    resets;
  string expect_flags;
  string config_name;
  int    errors;

  // Watermarks and first edges after a reset as specified. Plusargs override
  // them so that a change of the specification only touches the run list.
  int    low_mark;
  int    high_mark;
  int    rx_reset_first_edge;
  int    core_reset_first_edge;
  real   start_age_min;
  real   start_age_max;
  real   sync_window_ps;

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("FAIL tb_rxeb %s: %s at %0.3f ns", config_name, what, $realtime);
    if (errors == 100) begin
      $display("FAIL tb_rxeb %s: stopped after 100 errors", config_name);
      $fatal(1);
    end
  endtask

  // ---------------------------------------------------------------------
  // clocks and resets
  // ---------------------------------------------------------------------
  logic    clk;
  logic    rx_clk;
  logic    rst_n;
  logic    rx_rst_n;
  realtime rx_period;
  realtime rx_anchor;
  logic    rx_run;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // Edges are placed from an anchor in absolute time so that rounding to
  // 1 fs does not add up. Clearing rx_run stops the clock low, and a new
  // anchor starts it again with a rising edge there.
  /* verilator lint_off ZERODLY */  // delays computed from the offset at run time
  initial begin
    longint edge_count;
    rx_clk = 1'b0;
    forever begin
      wait (rx_run);
      edge_count = 0;
      #(rx_anchor - $realtime);
      while (rx_run || rx_clk) begin
        rx_clk = ~rx_clk;
        edge_count++;
        #(rx_anchor + edge_count * rx_period / 2.0 - $realtime);
      end
    end
  end
  /* verilator lint_on ZERODLY */

  // ---------------------------------------------------------------------
  // device under test
  // ---------------------------------------------------------------------
  logic                  rxeb_wr_valid;
  logic [ MRT_TAG_W-1:0] rxeb_wr_tag;
  logic [MRT_BEAT_W-1:0] rxeb_wr_data;
  logic                  rxeb_rd_enable;
  logic                  rxeb_rd_half;
  logic                  rxeb_rd_valid;
  logic [ MRT_TAG_W-1:0] rxeb_rd_tag;
  logic [MRT_BEAT_W-1:0] rxeb_rd_data;
  logic                  rxeb_underflow;
  logic                  rxeb_overflow;
  logic                  rxeb_skip_deleted;
  logic                  rxeb_skip_inserted;
  logic [           4:0] rxeb_fill;

  // rxeb_wr_overflow is left open, since the read-side flags carry every error
  /* verilator lint_off PINMISSING */
  mrt_rxeb #(
      .EB_DEPTH(EB_DEPTH)
  ) u_dut (
      .rx_clk            (rx_clk),
      .rx_rst_n          (rx_rst_n),
      .rxeb_wr_valid     (rxeb_wr_valid),
      .rxeb_wr_tag       (rxeb_wr_tag),
      .rxeb_wr_data      (rxeb_wr_data),
      .clk               (clk),
      .rst_n             (rst_n),
      .rxeb_rd_enable    (rxeb_rd_enable),
      .rxeb_rd_half      (rxeb_rd_half),
      .rxeb_rd_valid     (rxeb_rd_valid),
      .rxeb_rd_tag       (rxeb_rd_tag),
      .rxeb_rd_data      (rxeb_rd_data),
      .rxeb_underflow    (rxeb_underflow),
      .rxeb_overflow     (rxeb_overflow),
      .rxeb_skip_deleted (rxeb_skip_deleted),
      .rxeb_skip_inserted(rxeb_skip_inserted),
      .rxeb_fill         (rxeb_fill)
  );
  /* verilator lint_on PINMISSING */

  // ---------------------------------------------------------------------
  // beat stream
  // ---------------------------------------------------------------------
  typedef struct {
    logic [SERIAL_W-1:0]  serial;
    logic [MRT_TAG_W-1:0] tag;
    realtime              written;
    logic                 after_gap;
  } beat_t;

  beat_t queue_expected[$];

  function automatic logic [MRT_BEAT_W-1:0] beat_data(input logic [SERIAL_W-1:0] serial,
                                                      input logic [MRT_TAG_W-1:0] tag);
    logic [MRT_BEAT_W-1:0] data;
    logic [31:0] word;
    word = serial * 32'h9E37_79B9 ^ {29'd0, tag};
    for (int w = 0; w < MRT_BEAT_W / 32; w++) begin
      data[w*32+:32] = word;
      word = {word[30:0], word[31] ^ word[21] ^ word[1] ^ word[0]};
    end
    data[SERIAL_W-1:0] = serial;
    return data;
  endfunction

  logic    [SERIAL_W-1:0] next_serial;
  int                     beat_index;
  int                     since_skip;
  logic                   skip_next;
  logic                   writing;
  logic                   half_phase;
  int                     rx_release_edges;
  int                     core_release_edges;
  logic                   await_first_write;
  logic                   await_first_read;
  logic                   await_resume;
  logic                   wr_after_gap;
  int                     restarts_checked;
  int                     start_dropped;
  logic                   wake_watch;
  realtime                wake_first_write;
  int                     wake_offset_seen   [WAKE_OFFSETS];

  // drive the next beat half a cycle ahead of the edge that takes it
  initial begin
    logic gap_taken;
    logic skip_second;
    logic send;
    half_phase  = 1'b0;
    gap_taken   = 1'b0;
    skip_second = 1'b0;
    forever begin
      @(negedge rx_clk);
      half_phase = ~half_phase;
      send = writing && (half == 0 || half_phase);
      // in gap mode a beat time is sometimes left empty just ahead of a
      // skip set, so the set meets a fill one below where it would be
      if (send && skip_next && mode == "gap" && !gap_taken && $urandom_range(1) == 1) begin
        gap_taken = 1'b1;
        send = 1'b0;
      end
      rxeb_wr_valid = send;
      wr_after_gap  = 1'b0;
      if (send) begin
        if (skip_next) begin
          wr_after_gap = gap_taken;
          rxeb_wr_tag  = TAG_SKIP_BEAT;
          rxeb_wr_data = beat_data(next_serial, TAG_SKIP_BEAT);
          // now and then a second skip set follows the first
          skip_next    = !skip_second && $urandom_range(7) == 0;
          skip_second  = skip_next;
          gap_taken    = 1'b0;
          since_skip   = 1;
        end else begin
          rxeb_wr_tag  = MRT_TAG_W'(beat_index);
          rxeb_wr_data = beat_data(next_serial, MRT_TAG_W'(beat_index));
          since_skip++;
          if (beat_index == LAST_INDEX) begin
            beat_index  = 0;
            // the sender puts a skip set at the first flit boundary after
            // the interval has run out
            skip_next   = (since_skip >= interval - 1);
            skip_second = 1'b0;
          end else begin
            beat_index++;
          end
        end
        next_serial++;
      end
    end
  end

  // Beats the buffer must take. The write side counts rx_clk edges from the
  // release of rx_rst_n, and from rst_n through its own synchronizer.
  initial begin
    forever begin
      @(posedge rx_clk);
      if (rx_rst_n && rx_release_edges < rx_reset_first_edge) rx_release_edges++;
      if (rst_n && core_release_edges < core_reset_first_edge) core_release_edges++;
      if (rxeb_wr_valid && rx_release_edges >= rx_reset_first_edge &&
          core_release_edges >= core_reset_first_edge) begin
        queue_expected.push_back('{serial: rxeb_wr_data[SERIAL_W-1:0], tag: rxeb_wr_tag,
                                 written: $realtime, after_gap: wr_after_gap});
        if (wake_watch) begin
          wake_watch = 1'b0;
          wake_first_write = $realtime;
        end
        if (await_first_write) begin
          await_first_write = 1'b0;
          await_first_read  = 1'b1;
        end
      end
    end
  end

  always @(negedge rx_rst_n) rx_release_edges = 0;
  always @(negedge rst_n) core_release_edges = 0;

  // ---------------------------------------------------------------------
  // scoreboard
  // ---------------------------------------------------------------------
  int                  delivered;
  int                  deleted_seen;
  int                  inserted_seen;
  int                  deleted_flagged;
  int                  inserted_flagged;
  int                  corner_at_low;
  int                  corner_below_low;
  realtime             latency_min;
  realtime             latency_max;
  logic                last_valid;
  beat_t               last_beat;
  logic                last_was_repeat;
  logic                last_inserted;
  logic    [IDX_W-1:0] last_flit_index;
  logic                checking;
  longint              cycle;
  longint              last_flag_cycle;
  int                  flag_reach;
  int                  overflow_flags;
  int                  underflow_flags;
  int                  bad_beats;
  int                  repeats_cut;
  int                  rx_reset_edges;
  int                  rd_cleared_at      [5];

  always @(posedge clk) rx_reset_edges = rx_rst_n ? 0 : rx_reset_edges + 1;

  // rising edge of the receive reset on which the read side was cleared
  always @(negedge u_dut.rxeb_rd_rst_n) begin
    if (rst_n && !rx_rst_n) rd_cleared_at[(rx_reset_edges > 4) ? 4 : rx_reset_edges]++;
  end

  // A wrong beat must come with a flag or within flag_reach cycles after one.
  function automatic logic flag_covers();
    return last_flag_cycle >= 0 && cycle - last_flag_cycle <= longint'(flag_reach);
  endfunction

  initial begin
    int stall_cycles;
    stall_cycles = 0;
    forever begin
      @(negedge clk);
      if (checking) begin
        cycle++;
        if (rxeb_overflow || rxeb_underflow) begin
          if (rxeb_overflow) overflow_flags++;
          if (rxeb_underflow) underflow_flags++;
          last_flag_cycle = cycle;
          if (expect_flags == "clean") begin
            if (rxeb_overflow) fail($sformatf("overflow flag at fill %0d", rxeb_fill));
            else fail($sformatf("underflow flag at fill %0d", rxeb_fill));
          end
        end
        if (rxeb_rd_valid) begin
          stall_cycles = 0;
          check_beat();
        end else if (rxeb_rd_enable && rst_n && rx_rst_n) begin
          stall_cycles++;
          if (stall_cycles == STALL_LIMIT) fail("no beat delivered for 200 cycles");
        end
        // the core side holds the buffer empty from the third rising edge of a receive reset
        if (rx_reset_edges >= 3 && rxeb_fill != 0) begin
          fail($sformatf("fill %0d %0d rising edges into a receive reset", rxeb_fill,
                         rx_reset_edges));
        end
      end
    end
  end

  // take a beat that breaks the order, after a flag
  task automatic take_flagged(input logic [SERIAL_W-1:0] serial);
    int position;
    bad_beats++;
    if (last_inserted) repeats_cut++;
    position = -1;
    foreach (queue_expected[index]) begin
      if (queue_expected[index].serial == serial) begin
        position = index;
        break;
      end
    end
    // a beat from an old lap or a repeat is dropped here, a later one resumes the order
    if (position >= 0) begin
      repeat (position) void'(queue_expected.pop_front());
      last_beat  = queue_expected.pop_front();
      last_valid = 1'b1;
    end else begin
      last_valid = 1'b0;
    end
    last_was_repeat = 1'b0;
    last_inserted   = 1'b0;
    delivered++;
  endtask

  // A start (reset or delivery resumed) puts the head at the set distance
  // behind the write pointer, so the beats ahead of it may go without a flag.
  // The first beat out must then be at a fill of 3 or 4, which is an age of
  // 1.5 to 2.6 cycles at 16 lanes and 3 to 5.1 cycles at 8 lanes.
  task automatic check_start(input logic [SERIAL_W-1:0] serial);
    int      position;
    realtime age;
    position = -1;
    foreach (queue_expected[index]) begin
      if (queue_expected[index].serial == serial) begin
        position = index;
        break;
      end
    end
    if (position < 0) begin
      fail($sformatf("first beat %0d after a start was never taken", serial));
      return;
    end

    age = $realtime - CLK_PERIOD / 2 - queue_expected[position].written;
    if (age < start_age_min * CLK_PERIOD || age > start_age_max * CLK_PERIOD) begin
      fail($sformatf(
           "first beat %0d after a start (%0d dropped) is %0.3f cycles old",
           serial,
           position,
           age / CLK_PERIOD
           ));
    end
    start_dropped += position;
    repeat (position) void'(queue_expected.pop_front());
  endtask

  task automatic check_beat();
    logic    [SERIAL_W-1:0] serial;
    logic                   is_skip;
    int                     deleted_here;
    realtime                latency;
    serial  = rxeb_rd_data[SERIAL_W-1:0];
    is_skip = rxeb_rd_tag[MRT_TAG_SKIP];
    if (rxeb_rd_data !== beat_data(serial, rxeb_rd_tag)) begin
      if (flag_covers()) begin
        take_flagged(serial);
        return;
      end
      fail($sformatf("beat %0d data corrupted", serial));
    end

    // a skip delivered again right after itself
    if (is_skip && last_valid && last_beat.serial == serial) begin
      if (!last_beat.tag[MRT_TAG_SKIP] || last_was_repeat || !last_inserted) begin
        if (flag_covers()) begin
          take_flagged(serial);
          return;
        end
      end
      if (!last_beat.tag[MRT_TAG_SKIP] || last_was_repeat) fail("beat repeated");
      if (!last_inserted) fail("skip repeated without rxeb_skip_inserted");
      if (rxeb_skip_inserted || rxeb_skip_deleted) fail("skip flags on the repeated skip");
      inserted_seen++;
      last_was_repeat = 1'b1;
      last_inserted   = 1'b0;
      return;
    end
    if (last_inserted) fail("rxeb_skip_inserted without a repeated skip");

    // first beat after a reset or a pause
    if (await_first_read || await_resume) begin
      check_start(serial);
      if (await_first_read) restarts_checked++;
      await_first_read = 1'b0;
      await_resume = 1'b0;
    end

    // a flit beat out of order, or a skip missing without its deletion
    deleted_here = 0;
    while (deleted_here < queue_expected.size() && queue_expected[deleted_here].serial != serial &&
           queue_expected[deleted_here].tag[MRT_TAG_SKIP]) begin
      deleted_here++;
    end
    if (deleted_here == queue_expected.size() || queue_expected[deleted_here].serial != serial ||
        deleted_here > 1 || (deleted_here == 1 && !rxeb_skip_deleted)) begin
      if (flag_covers()) begin
        take_flagged(serial);
        return;
      end
    end

    // skips stepped over before this beat
    repeat (deleted_here) void'(queue_expected.pop_front());
    if (deleted_here > 1) fail("two skips deleted before one beat");
    if (deleted_here == 1 && !rxeb_skip_deleted) fail("skip missing without rxeb_skip_deleted");
    if (deleted_here == 0 && rxeb_skip_deleted) fail("rxeb_skip_deleted but no skip missing");
    if (deleted_here == 1 && rxeb_fill <= 5'(high_mark)) begin
      fail($sformatf("skip deleted at fill %0d", rxeb_fill));
    end
    deleted_seen += deleted_here;

    if (queue_expected.size() == 0) begin
      fail($sformatf("beat %0d delivered but never taken", serial));
      return;
    end
    if (queue_expected[0].serial != serial) begin
      fail($sformatf(
           "expected beat %0d (tag %0d), got %0d (tag %0d)",
           queue_expected[0].serial,
           queue_expected[0].tag,
           serial,
           rxeb_rd_tag
           ));
      // resynchronize so that one slip is reported once
      while (queue_expected.size() > 0 && queue_expected[0].serial != serial) begin
        void'(queue_expected.pop_front());
      end
      if (queue_expected.size() == 0) return;
    end
    if (queue_expected[0].tag != rxeb_rd_tag) fail("tag changed");

    // watermark rules seen from the ports, for skips that met the decision
    if (is_skip && !rxeb_skip_deleted) begin
      if (rxeb_skip_inserted) begin
        if (rxeb_fill >= 5'(low_mark)) fail($sformatf("skip inserted at fill %0d", rxeb_fill));
      end else if (rxeb_fill < 5'(low_mark) || rxeb_fill > 5'(high_mark)) begin
        fail($sformatf("skip passed once at fill %0d", rxeb_fill));
      end
      // a gap ahead of a skip set takes a beat off a fill of 3 or 4
      if (queue_expected[0].after_gap && !rxeb_skip_inserted) begin
        fail($sformatf("skip after a gap passed once at fill %0d", rxeb_fill));
      end
      if (last_valid && !last_beat.tag[MRT_TAG_SKIP] && last_flit_index == IDX_W'(LAST_INDEX)) begin
        if (rxeb_fill == 5'(low_mark) && !rxeb_skip_inserted) corner_at_low++;
        if (rxeb_skip_inserted) corner_below_low++;
      end
    end else begin
      last_flit_index = rxeb_rd_tag[IDX_W-1:0];
    end

    latency = $realtime - CLK_PERIOD / 2 - queue_expected[0].written;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;

    last_beat = queue_expected.pop_front();
    last_valid = 1'b1;
    last_was_repeat = 1'b0;
    last_inserted = rxeb_skip_inserted;
    if (rxeb_skip_inserted) inserted_flagged++;
    if (rxeb_skip_deleted) deleted_flagged++;
    delivered++;
  endtask

  // ---------------------------------------------------------------------
  // starts, resets and pauses in the middle of traffic
  // ---------------------------------------------------------------------
  task automatic flush_expected();
    queue_expected.delete();
    last_valid = 1'b0;
    last_inserted = 1'b0;
    await_first_write = 1'b1;
    await_first_read = 1'b0;
    await_resume = 1'b0;
  endtask

  // Start the receive clock with its rising edge the given fraction of a
  // period after a rising edge of clk, then leave both resets and start
  // the stream as at power-up.
  task automatic start_at_phase(input real phase);
    realtime next_rise;
    next_rise = ($floor($realtime / CLK_PERIOD - 0.5) + 3.5) * CLK_PERIOD;
    rx_anchor = next_rise + phase * CLK_PERIOD;
    rx_run = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge rx_clk);
    rx_rst_n = 1'b1;
    repeat (4) @(negedge clk);
    rxeb_rd_enable = 1'b1;
    checking = 1'b1;
    @(negedge rx_clk);
    writing = 1'b1;
  endtask

  // stop the stream, reset both sides, stop the receive clock and start again
  task automatic restart_at_phase(input real phase);
    @(posedge rx_clk);
    writing = 1'b0;
    repeat (2) @(negedge clk);
    checking = 1'b0;

    // an announced repeat may fall after checking stops
    if (last_inserted) repeats_cut++;
    rxeb_rd_enable = 1'b0;
    rst_n = 1'b0;
    rx_rst_n = 1'b0;
    flush_expected();
    rx_run = 1'b0;
    repeat (4) @(negedge clk);
    start_at_phase(phase);
  endtask

  // The read side runs on until it is cleared at one of the first three rising
  // edges of clk, and what it delivers until then must be the stream in order.
  // The beats written before the reset are dropped after the third edge.
  task automatic drop_written_before(input realtime reset_time);
    while (queue_expected.size() > 0 && queue_expected[0].written < reset_time) begin
      void'(queue_expected.pop_front());
    end
    if (last_inserted) repeats_cut++;
    last_valid = 1'b0;
    last_inserted = 1'b0;
  endtask

  /* verilator lint_off ZERODLY */  // random placement between clock edges
  // With +reset_place=edge the reset falls within 25 ps of a rising or
  // falling edge of clk, inside the window of the synchronizers.
  task automatic reset_receive_side(input int cycles);
    realtime reset_time;
    if (reset_place == "edge") begin
      if ($urandom_range(1)) @(posedge clk);
      else @(negedge clk);
      #(CLK_PERIOD / 2 - 25ps + $urandom_range(50_000) * 1fs);
    end else begin
      @(negedge rx_clk);
      #($urandom_range(900, 100) * 1ps);
    end
    rx_rst_n = 1'b0;
    reset_time = $realtime;
    await_first_write = 1'b1;
    await_first_read = 1'b0;
    await_resume = 1'b0;
    fork
      begin
        repeat (3) @(posedge clk);
        drop_written_before(reset_time);
      end
      begin
        repeat (cycles) @(negedge rx_clk);
        // released between edges, so the next edge is the first one out of reset
        rx_rst_n = 1'b1;
      end
    join
  endtask

  task automatic reset_core_side(input int cycles);
    @(negedge clk);
    #($urandom_range(900, 100) * 1ps);
    rst_n = 1'b0;
    flush_expected();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask
  /* verilator lint_on ZERODLY */

  task automatic pause_reading(input int cycles);
    @(negedge clk);
    rxeb_rd_enable = 1'b0;
    last_valid = 1'b0;
    last_inserted = 1'b0;
    repeat (cycles) @(negedge clk);
    await_resume   = 1'b1;
    rxeb_rd_enable = 1'b1;
  endtask

  // Low-power pause: reading stops first, then the writer and its clock. The
  // clock comes back at a random phase, and reading resumes the given number
  // of cycles after the first new write (before it when negative). Each
  // offset is measured from the write, so a bad placement fails the run.
  task automatic pause_and_wake(input int offset);
    real     phase;
    realtime enable_time;
    int      measured;
    @(negedge clk);
    rxeb_rd_enable = 1'b0;
    if (last_inserted) repeats_cut++;
    last_valid = 1'b0;
    last_inserted = 1'b0;
    repeat ($urandom_range(20, 2)) @(negedge clk);
    @(posedge rx_clk);
    writing = 1'b0;
    rx_run  = 1'b0;
    repeat (WAKE_PAUSE) @(negedge clk);

    // the first write comes a period after the first rising edge
    phase = $urandom_range(999, 1) * 1.0e-3;
    rx_anchor = $realtime + CLK_PERIOD / 2 + (WAKE_LEAD + phase) * CLK_PERIOD;
    half_phase = 1'b0;
    wake_watch = 1'b1;
    writing = 1'b1;
    rx_run = 1'b1;
    repeat (WAKE_LEAD + 2 + offset) @(negedge clk);
    await_resume   = 1'b1;
    rxeb_rd_enable = 1'b1;
    enable_time    = $realtime;

    wait (!wake_watch);
    measured = $rtoi($floor((enable_time - wake_first_write) / CLK_PERIOD + 0.5));
    if (measured != offset) begin
      fail($sformatf("wake placed %0d cycles from the first write, %0d asked", measured, offset));
    end else begin
      wake_offset_seen[offset-WAKE_OFFSET_MIN]++;
    end
  endtask

  function automatic real wrap(input real phase);
    return phase - $floor(phase);
  endfunction

  // ---------------------------------------------------------------------
  // run
  // ---------------------------------------------------------------------
  initial begin
    real   phase;
    real   offset_limit;
    string phases_text;
    ppm = 0.0;
    interval = 1024;
    seed = 1;
    beats = 100000;
    half = 0;
    segments = 1;
    phase_first = -1.0;
    mode = "normal";
    reset_place = "rx";
    resets = 8;
    expect_flags = "";
    errors = 0;
    low_mark = 3;
    high_mark = 4;
    rx_reset_first_edge = 1;
    core_reset_first_edge = 3;
    rst_n = 1'b0;
    rx_rst_n = 1'b0;
    rx_period = CLK_PERIOD;
    rx_anchor = 0.0;
    rx_run = 1'b0;
    rxeb_wr_valid = 1'b0;
    rxeb_wr_tag = '0;
    rxeb_wr_data = '0;
    rxeb_rd_enable = 1'b0;
    next_serial = 1;
    beat_index = 0;
    since_skip = 0;
    skip_next = 1'b0;
    writing = 1'b0;
    wake_watch = 1'b0;
    wake_first_write = 0.0;
    foreach (wake_offset_seen[offset]) wake_offset_seen[offset] = 0;
    rx_release_edges = 0;
    core_release_edges = 0;
    await_first_write = 1'b1;
    await_first_read = 1'b0;
    await_resume = 1'b0;
    wr_after_gap = 1'b0;
    restarts_checked = 0;
    start_dropped = 0;
    delivered = 0;
    deleted_seen = 0;
    inserted_seen = 0;
    deleted_flagged = 0;
    inserted_flagged = 0;
    corner_at_low = 0;
    corner_below_low = 0;
    latency_min = 1.0e9;
    latency_max = 0.0;
    last_valid = 1'b0;
    last_was_repeat = 1'b0;
    last_inserted = 1'b0;
    last_flit_index = '0;
    checking = 1'b0;
    cycle = 0;
    last_flag_cycle = -1;
    overflow_flags = 0;
    underflow_flags = 0;
    bad_beats = 0;
    repeats_cut = 0;
    rx_reset_edges = 0;
    rd_cleared_at = '{0, 0, 0, 0, 0};

    void'($value$plusargs("ppm=%f", ppm));
    void'($value$plusargs("interval=%d", interval));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("beats=%d", beats));
    void'($value$plusargs("half=%d", half));
    void'($value$plusargs("segments=%d", segments));
    void'($value$plusargs("phase=%f", phase_first));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("reset_place=%s", reset_place));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("expect=%s", expect_flags));
    void'($value$plusargs("low_mark=%d", low_mark));
    void'($value$plusargs("high_mark=%d", high_mark));
    void'($value$plusargs("rx_reset_first_edge=%d", rx_reset_first_edge));
    void'($value$plusargs("core_reset_first_edge=%d", core_reset_first_edge));
    void'($urandom(seed));

    // within the specified offset no flag may show, past it every wrong beat needs one
    offset_limit = OFFSET_BUDGET / real'(interval);
    if (expect_flags == "")
      expect_flags = (ppm <= offset_limit && -ppm <= offset_limit) ? "clean" : "any";
    flag_reach = 2 * EB_DEPTH * ((half != 0) ? 2 : 1) + 8;
    if (mode == "hold") segments = 2;
    if (segments < 1) segments = 1;
    if (segments > 1 && (mode == "rxreset" || mode == "corereset" || mode == "enable" ||
                         mode == "wake")) begin
      fail($sformatf("mode %s runs in one segment", mode));
      segments = 1;
    end
    if (phase_first < 0.0) phase_first = $urandom_range(999_999) * 1.0e-6;

    config_name = $sformatf(
        "depth=%0d ppm=%0.1f interval=%0d half=%0d mode=%s expect=%s seed=%0d",
        EB_DEPTH,
        ppm,
        interval,
        half,
        mode,
        expect_flags,
        seed
    );
    rxeb_rd_half = (half != 0);
    // A pointer that changes inside the resolution window of the synchronizer
    // model may be taken at either value, so the start band is widened by it.
    if (!$value$plusargs("sync_window_ps=%f", sync_window_ps)) sync_window_ps = 20.0;
    start_age_min = ((half != 0) ? 3.0 : 1.5) - sync_window_ps * 1ps / CLK_PERIOD;
    start_age_max = ((half != 0) ? 5.1 : 2.6) + sync_window_ps * 1ps / CLK_PERIOD;
    rx_period = CLK_PERIOD / (1.0 + ppm * 1.0e-6);
    if (expect_flags != "clean" && expect_flags != "any" && expect_flags != "flagged") begin
      fail({"unknown expectation ", expect_flags});
    end

    // The hold run keeps 0 ppm with the receive edge within 10 ps of the
    // rising edge of clk for half the run and of the falling edge for the
    // other half, so whichever edge a synchronizer samples on, the write
    // pointer changes in its resolution window at every write.
    phases_text = "";
    for (int segment = 0; segment < segments; segment++) begin
      if (mode == "hold") begin
        phase = wrap(
            0.5 * segment + $urandom_range(20_000) * 1.0e-3 * 1ps / CLK_PERIOD - 10ps / CLK_PERIOD);
      end else begin
        phase = wrap(phase_first + real'(segment) / real'(segments));
      end
      phases_text = {phases_text, $sformatf(" %0.4f", phase)};
      if (segment == 0) start_at_phase(phase);
      else restart_at_phase(phase);

      if (mode == "normal" || mode == "corner" || mode == "gap" || mode == "hold") begin
        wait (delivered >= (segment + 1) * beats / segments);
      end else if (mode == "rxreset" || mode == "corereset") begin
        for (int round = 0; round < resets; round++) begin
          wait (delivered >= (round + 1) * beats / (resets + 1));
          if (mode == "rxreset") reset_receive_side($urandom_range(20, 3));
          else reset_core_side($urandom_range(20, 3));
        end
        wait (delivered >= beats);
      end else if (mode == "enable") begin
        for (int round = 0; round < 4; round++) begin
          wait (delivered >= (round + 1) * beats / 5);
          pause_reading($urandom_range(40, 1));
        end
        wait (delivered >= beats);
      end else if (mode == "wake") begin
        for (int round = 0; round < WAKE_ROUNDS; round++) begin
          wait (delivered >= (round + 1) * beats / (WAKE_ROUNDS + 1));
          pause_and_wake(WAKE_OFFSET_MIN + round % WAKE_OFFSETS);
        end
        wait (delivered >= beats);
      end else begin
        fail($sformatf("unknown mode %s", mode));
        break;
      end
    end

    repeat (4) @(negedge clk);
    if (deleted_seen != deleted_flagged) fail("skip deletions and rxeb_skip_deleted disagree");
    // a flagged read or the end of a segment may take the place of an announced repeat
    if (inserted_seen + repeats_cut != inserted_flagged) begin
      fail($sformatf(
           "%0d skip repeats and %0d cut short, but rxeb_skip_inserted %0d times",
           inserted_seen,
           repeats_cut,
           inserted_flagged
           ));
    end
    if (ppm > 0.0 && deleted_seen == 0) fail("no skip deleted at a positive offset");
    if (ppm < 0.0 && inserted_seen == 0) fail("no skip inserted at a negative offset");
    if (restarts_checked != segments + ((mode == "rxreset" || mode == "corereset") ? resets : 0)) begin
      fail($sformatf("%0d starts and restarts checked", restarts_checked));
    end
    if (expect_flags == "flagged" && ppm > 0.0 && overflow_flags == 0)
      fail("never flagged an overflow");
    if (expect_flags == "flagged" && ppm < 0.0 && underflow_flags == 0) begin
      fail("never flagged an underflow");
    end
    // A gap takes the fill from 3 or 4 to 1 or 2, so the gap runs only see
    // the skip set below the low watermark.
    if (mode == "gap" && corner_below_low == 0) fail("no skip inserted after a closing beat");
    if (mode == "corner" && (corner_at_low == 0 || corner_below_low == 0)) begin
      fail($sformatf(
           "corner missed: skip after a closing beat at the low watermark %0d times, below it %0d times",
           corner_at_low,
           corner_below_low
           ));
    end
    if (mode == "wake") begin
      foreach (wake_offset_seen[offset]) begin
        if (wake_offset_seen[offset] == 0) begin
          fail($sformatf("no wake at offset %0d", offset + WAKE_OFFSET_MIN));
        end
      end
    end
    if (mode == "hold" && mrt_sync_model_pkg::resolved_old + mrt_sync_model_pkg::resolved_new < beats / 4) begin
      fail("write pointer not held in a synchronizer window");
    end
    $display(
        "INFO tb_rxeb %s: %0d beats, %0d skips deleted, %0d inserted, latency %0.2f to %0.2f cycles, corner %0d/%0d, %0d dropped at starts",
        config_name, delivered, deleted_seen, inserted_seen, latency_min / CLK_PERIOD,
        latency_max / CLK_PERIOD, corner_at_low, corner_below_low, start_dropped);
    if (mode == "rxreset") begin
      $display(
          "INFO tb_rxeb %s: read side cleared between edges %0d times, on rising edge 1 of the receive reset %0d times, 2 %0d times, 3 %0d times, later %0d times",
          config_name, rd_cleared_at[0], rd_cleared_at[1], rd_cleared_at[2], rd_cleared_at[3],
          rd_cleared_at[4]);
      if (rd_cleared_at[0] + rd_cleared_at[4] != 0) begin
        fail("read side cleared between clk edges or after the third rising edge");
      end
    end
    $display(
        "INFO tb_rxeb %s: phases%s, %0d overflow and %0d underflow flags, %0d beats out of order, synchronizer draws %0d old %0d new",
        config_name, phases_text, overflow_flags, underflow_flags, bad_beats,
        mrt_sync_model_pkg::resolved_old, mrt_sync_model_pkg::resolved_new);
    if (errors == 0) begin
      $display("PASS tb_rxeb %s", config_name);
      $finish;
    end else begin
      $display("FAIL tb_rxeb %s: %0d errors", config_name, errors);
      $fatal(1);
    end
  end

endmodule
