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
  localparam int CORE_RELEASE_EDGES = 3;
  localparam logic [MRT_TAG_W-1:0] TAG_SKIP_BEAT = MRT_TAG_W'(1 << MRT_TAG_SKIP);

  // watermarks as specified for each depth
  localparam int SPEC_LOW = (EB_DEPTH >= 8) ? 3 : 2;
  localparam int SPEC_HIGH = (EB_DEPTH >= 8) ? 3 : 2;

  // run options
  real   ppm;
  int    interval;
  int    seed;
  int    beats;
  int    half;
  string mode;
  string config_name;
  int    errors;

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("FAIL tb_rxeb %s: %s at %0t", config_name, what, $realtime);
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
  realtime rx_start;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // edges placed from absolute time so that rounding to 1 fs does not add up
  /* verilator lint_off ZERODLY */  // delays computed from the offset at run time
  initial begin
    longint edge_count;
    rx_clk = 1'b0;
    edge_count = 0;
    wait (rx_period > 0.0);
    #(rx_start);
    forever begin
      rx_clk = ~rx_clk;
      edge_count++;
      #(rx_start + edge_count * rx_period / 2.0 - $realtime);
    end
  end
  /* verilator lint_on ZERODLY */

  // ---------------------------------------------------------------------
  // device under test
  // ---------------------------------------------------------------------
  logic                  rxeb_wr_valid;
  logic [ MRT_TAG_W-1:0] rxeb_wr_tag;
  logic [MRT_BEAT_W-1:0] rxeb_wr_data;
  logic                  rxeb_wr_overflow;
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

  // ---------------------------------------------------------------------
  // beat stream
  // ---------------------------------------------------------------------
  typedef struct {
    logic [SERIAL_W-1:0]  serial;
    logic [MRT_TAG_W-1:0] tag;
    realtime              written;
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

  logic [SERIAL_W-1:0] next_serial;
  int                  beat_index;
  int                  since_skip;
  logic                skip_next;
  logic                writing;
  int                  core_release_edges;
  logic                await_first_write;
  logic                await_first_read;
  logic [SERIAL_W-1:0] first_serial;
  int                  restarts_checked;

  // drive the next beat half a cycle ahead of the edge that takes it
  initial begin
    logic half_phase;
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
      if (send) begin
        if (skip_next) begin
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

  // The write side leaves reset with rx_rst_n but follows rst_n through a
  // two-flop synchronizer, so after rst_n it writes from the third edge on.
  initial begin
    forever begin
      @(posedge rx_clk);
      if (rxeb_wr_valid && rx_rst_n && rst_n && core_release_edges >= CORE_RELEASE_EDGES - 1) begin
        queue_expected.push_back('{serial: rxeb_wr_data[SERIAL_W-1:0], tag: rxeb_wr_tag,
                                 written: $realtime});
        if (await_first_write) begin
          first_serial = rxeb_wr_data[SERIAL_W-1:0];
          await_first_write = 1'b0;
          await_first_read = 1'b1;
        end
      end
      if (!rst_n) core_release_edges = 0;
      else if (core_release_edges < CORE_RELEASE_EDGES) core_release_edges++;
    end
  end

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
  int                  resync_left;
  realtime             latency_min;
  realtime             latency_max;
  logic                last_valid;
  beat_t               last_beat;
  logic                last_was_repeat;
  logic                last_inserted;
  logic    [IDX_W-1:0] last_flit_index;
  logic                checking;

  initial begin
    int stall_cycles;
    stall_cycles = 0;
    forever begin
      @(negedge clk);
      if (checking) begin
        if (rxeb_overflow) fail("overflow pulse in the clk domain");
        if (rxeb_underflow) fail("underflow");
        if (rxeb_rd_valid) begin
          stall_cycles = 0;
          check_beat();
        end else if (rxeb_rd_enable && rst_n && rx_rst_n) begin
          stall_cycles++;
          if (stall_cycles == STALL_LIMIT) fail("no beat delivered for 200 cycles");
        end
      end
    end
  end

  initial begin
    forever begin
      @(posedge rx_clk);
      if (checking && rxeb_wr_overflow) fail("overflow pulse in the rx domain");
    end
  end

  task automatic check_beat();
    logic    [SERIAL_W-1:0] serial;
    logic                   is_skip;
    int                     deleted_here;
    realtime                latency;
    serial  = rxeb_rd_data[SERIAL_W-1:0];
    is_skip = rxeb_rd_tag[MRT_TAG_SKIP];
    if (rxeb_rd_data !== beat_data(serial, rxeb_rd_tag)) begin
      fail($sformatf("beat %0d data corrupted", serial));
    end

    // a skip delivered again right after itself
    if (is_skip && last_valid && last_beat.serial == serial) begin
      if (!last_beat.tag[MRT_TAG_SKIP] || last_was_repeat) fail("beat repeated");
      if (!last_inserted) fail("skip repeated without rxeb_skip_inserted");
      if (rxeb_skip_inserted || rxeb_skip_deleted) fail("skip flags on the repeated skip");
      inserted_seen++;
      last_was_repeat = 1'b1;
      last_inserted   = 1'b0;
      return;
    end
    if (last_inserted) fail("rxeb_skip_inserted without a repeated skip");

    // the first beat written after a reset is the first one delivered
    if (await_first_read) begin
      if (serial != first_serial) begin
        fail($sformatf("first beat after reset is %0d, written first was %0d", serial, first_serial
             ));
      end
      await_first_read = 1'b0;
      restarts_checked++;
    end

    // after a discard, pick up wherever the buffer resumes
    while (resync_left > 0 && queue_expected.size() > 0 && queue_expected[0].serial != serial) begin
      void'(queue_expected.pop_front());
      resync_left--;
    end
    resync_left  = 0;

    // skips stepped over before this beat
    deleted_here = 0;
    while (queue_expected.size() > 0 && queue_expected[0].serial != serial &&
           queue_expected[0].tag[MRT_TAG_SKIP]) begin
      void'(queue_expected.pop_front());
      deleted_here++;
    end
    if (deleted_here > 1) fail("two skips deleted before one beat");
    if (deleted_here == 1 && !rxeb_skip_deleted) fail("skip missing without rxeb_skip_deleted");
    if (deleted_here == 0 && rxeb_skip_deleted) fail("rxeb_skip_deleted but no skip missing");
    if (deleted_here == 1 && rxeb_fill <= 5'(SPEC_HIGH)) begin
      fail($sformatf("skip deleted at fill %0d", rxeb_fill));
    end
    deleted_seen += deleted_here;

    if (queue_expected.size() == 0) begin
      fail($sformatf("beat %0d delivered but never written", serial));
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
        if (rxeb_fill >= 5'(SPEC_LOW)) fail($sformatf("skip inserted at fill %0d", rxeb_fill));
      end else if (rxeb_fill < 5'(SPEC_LOW) || rxeb_fill > 5'(SPEC_HIGH)) begin
        fail($sformatf("skip passed once at fill %0d", rxeb_fill));
      end
      if (last_valid && !last_beat.tag[MRT_TAG_SKIP] && last_flit_index == IDX_W'(LAST_INDEX)) begin
        if (rxeb_fill == 5'(SPEC_LOW) && !rxeb_skip_inserted) corner_at_low++;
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
  // disturbances in the middle of traffic
  // ---------------------------------------------------------------------
  task automatic flush_expected();
    queue_expected.delete();
    last_valid = 1'b0;
    last_inserted = 1'b0;
    await_first_write = 1'b1;
    await_first_read = 1'b0;
  endtask

  /* verilator lint_off ZERODLY */  // random placement between clock edges
  task automatic reset_receive_side(input int cycles);
    @(negedge rx_clk);
    #($urandom_range(900, 100) * 1ps);
    rx_rst_n = 1'b0;
    flush_expected();
    repeat (cycles) @(negedge rx_clk);
    // released between edges, so the next edge is the first one out of reset
    rx_rst_n = 1'b1;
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
    // whatever the buffer still holds when reading resumes is delivered
    resync_left = queue_expected.size();
    rxeb_rd_enable = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // run
  // ---------------------------------------------------------------------
  initial begin
    ppm = 0.0;
    interval = 1024;
    seed = 1;
    beats = 100000;
    half = 0;
    mode = "normal";
    errors = 0;
    rst_n = 1'b0;
    rx_rst_n = 1'b0;
    rx_period = 0.0;
    rxeb_wr_valid = 1'b0;
    rxeb_wr_tag = '0;
    rxeb_wr_data = '0;
    rxeb_rd_enable = 1'b0;
    next_serial = 1;
    beat_index = 0;
    since_skip = 0;
    skip_next = 1'b0;
    writing = 1'b0;
    core_release_edges = 0;
    await_first_write = 1'b0;
    await_first_read = 1'b0;
    first_serial = '0;
    restarts_checked = 0;
    delivered = 0;
    deleted_seen = 0;
    inserted_seen = 0;
    deleted_flagged = 0;
    inserted_flagged = 0;
    corner_at_low = 0;
    corner_below_low = 0;
    resync_left = 0;
    latency_min = 1.0e9;
    latency_max = 0.0;
    last_valid = 1'b0;
    last_was_repeat = 1'b0;
    last_inserted = 1'b0;
    last_flit_index = '0;
    checking = 1'b0;

    void'($value$plusargs("ppm=%f", ppm));
    void'($value$plusargs("interval=%d", interval));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("beats=%d", beats));
    void'($value$plusargs("half=%d", half));
    void'($value$plusargs("mode=%s", mode));
    config_name = $sformatf(
        "depth=%0d ppm=%0.1f interval=%0d half=%0d mode=%s seed=%0d",
        EB_DEPTH,
        ppm,
        interval,
        half,
        mode,
        seed
    );
    void'($urandom(seed));
    rxeb_rd_half = (half != 0);

    // rx_clk runs (1 + ppm) times as fast as clk and starts at a random phase
    rx_start = $urandom_range(999_999) * 1.0e-6 * CLK_PERIOD;
    rx_period = CLK_PERIOD / (1.0 + ppm * 1.0e-6);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge rx_clk);
    rx_rst_n = 1'b1;
    repeat (4) @(negedge clk);
    rxeb_rd_enable = 1'b1;
    checking = 1'b1;
    @(negedge rx_clk);
    writing = 1'b1;

    if (mode == "normal" || mode == "corner" || mode == "gap") begin
      wait (delivered >= beats);
    end else if (mode == "rxreset" || mode == "corereset") begin
      for (int round = 0; round < 4; round++) begin
        wait (delivered >= (round + 1) * beats / 5);
        if (mode == "rxreset") reset_receive_side($urandom_range(20, 3));
        else reset_core_side($urandom_range(20, 3));
      end
      wait (delivered >= beats);
      if (restarts_checked != 4) fail($sformatf("%0d of 4 restarts checked", restarts_checked));
    end else if (mode == "enable") begin
      for (int round = 0; round < 4; round++) begin
        wait (delivered >= (round + 1) * beats / 5);
        pause_reading($urandom_range(40, 1));
      end
      wait (delivered >= beats);
    end else begin
      fail($sformatf("unknown mode %s", mode));
    end

    repeat (4) @(negedge clk);
    if (deleted_seen != deleted_flagged) fail("skip deletions and rxeb_skip_deleted disagree");
    if (inserted_seen != inserted_flagged) fail("skip repeats and rxeb_skip_inserted disagree");
    if (ppm > 0.0 && deleted_seen == 0) fail("no skip deleted at a positive offset");
    if (ppm < 0.0 && inserted_seen == 0) fail("no skip inserted at a negative offset");
    if ((mode == "corner" || mode == "gap") && (corner_at_low == 0 || corner_below_low == 0)) begin
      fail($sformatf(
           "corner missed: skip after a closing beat at the low watermark %0d times, below it %0d times",
           corner_at_low,
           corner_below_low
           ));
    end
    $display(
        "INFO tb_rxeb %s: %0d beats, %0d skips deleted, %0d inserted, latency %0.2f to %0.2f cycles, corner %0d/%0d",
        config_name, delivered, deleted_seen, inserted_seen, latency_min / CLK_PERIOD,
        latency_max / CLK_PERIOD, corner_at_low, corner_below_low);
    if (errors == 0) begin
      $display("PASS tb_rxeb %s", config_name);
      $finish;
    end else begin
      $display("FAIL tb_rxeb %s: %0d errors", config_name, errors);
      $fatal(1);
    end
  end

endmodule
