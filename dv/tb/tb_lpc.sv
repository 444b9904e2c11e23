// Low-power coordination unit against the LP handshake of the specification.
module tb_lpc;
  timeunit 1ns; timeprecision 1ps;

  /* verilator lint_off BLKSEQ */  // monitors keep their state in blocking variables

  localparam logic [3:0] LP_REQ = 4'd0;
  localparam logic [3:0] LP_GRANT = 4'd1;
  localparam logic [3:0] LP_DECLINE = 4'd2;
  localparam logic [3:0] LP_CONFIRM = 4'd3;
  localparam logic [3:0] LP_ABORT = 4'd4;
  localparam logic [3:0] LP_ENTER = 4'd5;
  localparam logic [3:0] LP_CANCEL = 4'd6;
  localparam logic [3:0] LP_WAKE = 4'd7;
  localparam logic [3:0] ST_DOWN = 4'd0;
  localparam logic [3:0] ST_DETECT = 4'd1;
  localparam logic [3:0] ST_ACTIVE = 4'd5;
  localparam logic [3:0] ST_RETRAIN = 4'd6;
  localparam logic [3:0] ST_LOW_POWER = 4'd7;

  int unsigned seed = 1;
  int unsigned rng_state;
  int errors = 0;
  longint cycle = 0;

  function automatic int unsigned rand_below(input int unsigned bound);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state % bound;
  endfunction

  function automatic string kind_name(input logic [3:0] kind);
    case (kind)
      LP_REQ: return "REQ";
      LP_GRANT: return "GRANT";
      LP_DECLINE: return "DECLINE";
      LP_CONFIRM: return "CONFIRM";
      LP_ABORT: return "ABORT";
      LP_ENTER: return "ENTER";
      LP_CANCEL: return "CANCEL";
      default: return "WAKE";
    endcase
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  // clock and reset
  logic clk = 1'b0;
  /* verilator lint_off SYNCASYNCNET */  // the bound checker samples the reset in disable iff
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */

  always #1.111 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // stimulus
  logic        lp_en = 1'b1;
  logic [15:0] lp_timeout = 16'h0400;
  logic        wake = 1'b0;
  logic        rx_valid    [2] = '{1'b0, 1'b0};
  logic [ 3:0] rx_kind     [2] = '{4'd0, 4'd0};
  logic        tx_ready    [2] = '{1'b1, 1'b1};
  logic        commit      [2] = '{1'b0, 1'b0};
  logic        port_idle   [2] = '{1'b1, 1'b1};
  logic        hop_clear   [2] = '{1'b0, 1'b0};
  logic [ 3:0] state       [2] = '{ST_ACTIVE, ST_ACTIVE};
  logic        sfb_ab_empty = 1'b1;
  logic        sfb_ba_empty = 1'b1;
  logic        stall_ready = 1'b0;
  logic        block_ready = 1'b0;

  logic        tx_valid    [2];
  logic [ 3:0] tx_kind     [2];
  logic        lpc_sleep;
  logic        lpc_wake;
  logic [ 2:0] lpc_status;

  mrt_lpc u_lpc (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_lp_en     (lp_en),
      .cfg_lp_timeout(lp_timeout),
      .cfg_wake      (wake),
      .a_lp_rx_valid (rx_valid[0]),
      .a_lp_rx_kind  (rx_kind[0]),
      .a_lp_tx_valid (tx_valid[0]),
      .a_lp_tx_kind  (tx_kind[0]),
      .a_lp_tx_ready (tx_ready[0] && tx_valid[0]),
      .a_commit      (commit[0]),
      .a_port_idle   (port_idle[0]),
      .a_hop_clear   (hop_clear[0]),
      .a_state       (state[0]),
      .b_lp_rx_valid (rx_valid[1]),
      .b_lp_rx_kind  (rx_kind[1]),
      .b_lp_tx_valid (tx_valid[1]),
      .b_lp_tx_kind  (tx_kind[1]),
      .b_lp_tx_ready (tx_ready[1] && tx_valid[1]),
      .b_commit      (commit[1]),
      .b_port_idle   (port_idle[1]),
      .b_hop_clear   (hop_clear[1]),
      .b_state       (state[1]),
      .sfb_ab_empty  (sfb_ab_empty),
      .sfb_ba_empty  (sfb_ba_empty),
      .lpc_sleep     (lpc_sleep),
      .lpc_wake      (lpc_wake),
      .lpc_status    (lpc_status)
  );

  // messages taken by each port, sleep and wake pulses
  logic [3:0] sent[2][$];
  longint sent_cycle[2][$];
  int n_sleep = 0;
  int n_wake = 0;

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (rst_n && tx_valid[p] && tx_ready[p]) begin
        sent[p].push_back(tx_kind[p]);
        sent_cycle[p].push_back(cycle);
      end
    end
    if (rst_n && lpc_sleep) n_sleep++;
    if (rst_n && lpc_wake) n_wake++;
  end

  // the ports take a message at once, or after a random stall
  always @(negedge clk) begin
    for (int p = 0; p < 2; p++)
    tx_ready[p] = block_ready ? 1'b0 : stall_ready ? (rand_below(4) == 0) : 1'b1;
  end

  // the trn units follow sleep and wake like mrt_trn; the outputs are random
  // until the first clock edge in reset, so they are ignored in reset
  logic follow_trn = 1'b1;

  always @(posedge clk) begin
    if (follow_trn && rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (lpc_sleep && state[p] == ST_ACTIVE) state[p] <= ST_LOW_POWER;
        else if (lpc_wake && state[p] == ST_LOW_POWER) state[p] <= ST_RETRAIN;
      end
    end
  end

  // ---------------------------------------------------------------------
  // helpers
  // ---------------------------------------------------------------------
  task automatic send(input int p, input logic [3:0] kind);
    @(negedge clk);
    rx_valid[p] = 1'b1;
    rx_kind[p]  = kind;
    @(negedge clk);
    rx_valid[p] = 1'b0;
  endtask

  task automatic send_both(input logic [3:0] kind);
    @(negedge clk);
    rx_valid = '{1'b1, 1'b1};
    rx_kind  = '{kind, kind};
    @(negedge clk);
    rx_valid = '{1'b0, 1'b0};
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // wait up to limit cycles for the next message to port p
  task automatic expect_msg(input string label, input int p, input logic [3:0] kind,
                            input int limit);
    longint start = cycle;
    while (sent[p].size() == 0 && cycle - start < limit) @(posedge clk);
    if (sent[p].size() == 0) begin
      fail($sformatf("%s: no message to %s, expected %s", label, p ? "B" : "A", kind_name(kind)));
      return;
    end
    if (sent[p][0] != kind)
      fail($sformatf("%s: %s sent to %s, expected %s", label, kind_name(sent[p][0]), p ? "B" : "A",
                     kind_name(kind)));
    void'(sent[p].pop_front());
    void'(sent_cycle[p].pop_front());
    @(negedge clk);
  endtask

  task automatic expect_none(input string label, input int cycles);
    idle(cycles);
    for (int p = 0; p < 2; p++) begin
      if (sent[p].size() != 0) begin
        fail($sformatf("%s: unexpected %s to %s", label, kind_name(sent[p][0]), p ? "B" : "A"));
        sent[p].delete();
        sent_cycle[p].delete();
      end
    end
  endtask

  task automatic expect_status(input string label, input logic [2:0] status);
    if (lpc_status != status)
      fail($sformatf("%s: LP_STATUS %b, expected %b", label, lpc_status, status));
  endtask

  task automatic quiet();
    sfb_ab_empty = 1'b1;
    sfb_ba_empty = 1'b1;
    port_idle = '{1'b1, 1'b1};
    state = '{ST_ACTIVE, ST_ACTIVE};
  endtask

  // both ask, both confirm, entry, then a wake from the chosen source
  task automatic enter(input string label, input int first);
    int sleeps = n_sleep;
    send(first, LP_REQ);
    expect_none({label, " first request held"}, 40);
    expect_status({label, " pending"}, first ? 3'b100 : 3'b010);
    send(1 - first, LP_REQ);
    expect_msg(label, 0, LP_GRANT, 20);
    expect_msg(label, 1, LP_GRANT, 20);
    expect_status({label, " granted"}, 3'b000);
    send(1 - first, LP_CONFIRM);
    expect_none({label, " one answer"}, 30);
    send(first, LP_CONFIRM);
    expect_msg(label, 0, LP_ENTER, 20);
    expect_msg(label, 1, LP_ENTER, 20);
    idle(2);
    if (n_sleep != sleeps + 1) fail($sformatf("%s: %0d sleep pulses", label, n_sleep - sleeps));
    if (state[0] != ST_LOW_POWER || state[1] != ST_LOW_POWER) fail({label, ": ports not asleep"});
    expect_status({label, " low power"}, 3'b001);
  endtask

  task automatic wake_up(input string label);
    expect_msg(label, 0, LP_WAKE, 20);
    expect_msg(label, 1, LP_WAKE, 20);
    idle(2);
    expect_status({label, " awake"}, 3'b000);
    if (state[0] == ST_LOW_POWER || state[1] == ST_LOW_POWER) fail({label, ": a port still asleep"});
    idle(20);
    quiet();
  endtask

  // ---------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------
  task automatic test_orders();
    enter("A first", 0);
    expect_none("low power, quiet", 200);
    send(1, LP_WAKE);
    wake_up("wake from B");

    enter("B first", 1);
    send(0, LP_REQ);
    expect_none("request in low power", 50);
    @(negedge clk);
    wake = 1'b1;
    @(negedge clk);
    wake = 1'b0;
    wake_up("CTRL.WAKE");

    // both in one cycle
    send_both(LP_REQ);
    expect_msg("same cycle", 0, LP_GRANT, 20);
    expect_msg("same cycle", 1, LP_GRANT, 20);
    send_both(LP_CONFIRM);
    expect_msg("same cycle", 0, LP_ENTER, 20);
    expect_msg("same cycle", 1, LP_ENTER, 20);
    send(0, LP_WAKE);
    wake_up("wake from A");
  endtask

  task automatic test_timeout();
    longint start;
    for (int t = 0; t < 3; t++) begin
      lp_timeout = (t == 0) ? 16'd3 : (t == 1) ? 16'd0 : 16'd40;
      idle(2);
      send(t % 2, LP_REQ);
      start = cycle;
      expect_msg($sformatf("timeout %0d", lp_timeout), t % 2, LP_DECLINE, 16 * lp_timeout + 10);
      if (cycle - start < 16 * lp_timeout || cycle - start > 16 * lp_timeout + 6)
        fail($sformatf("timeout %0d: declined after %0d cycles", lp_timeout, cycle - start));
      expect_status("after timeout", 3'b000);
      expect_none("after timeout", 20);
    end
    lp_timeout = 16'h0400;
  endtask

  task automatic test_payload();
    send(0, LP_REQ);
    idle(30);
    @(negedge clk);
    commit[0] = 1'b1;
    @(negedge clk);
    commit[0] = 1'b0;
    expect_msg("payload from A", 0, LP_DECLINE, 6);
    expect_none("payload from A", 10);

    // payload from the other neighbor leaves the request waiting
    send(1, LP_REQ);
    @(negedge clk);
    commit[0] = 1'b1;
    @(negedge clk);
    commit[0] = 1'b0;
    expect_none("payload from A, B waits", 30);
    expect_status("B still pending", 3'b100);
    send(0, LP_REQ);
    expect_msg("B then A", 0, LP_GRANT, 20);
    expect_msg("B then A", 1, LP_GRANT, 20);
    send_both(LP_ABORT);
    expect_msg("both abort", 0, LP_CANCEL, 20);
    expect_msg("both abort", 1, LP_CANCEL, 20);
    expect_none("after cancel", 20);
  endtask

  // every part of the empty check declines both
  task automatic test_not_quiet();
    for (int k = 0; k < 7; k++) begin
      quiet();
      case (k)
        0: sfb_ab_empty = 1'b0;
        1: sfb_ba_empty = 1'b0;
        2: port_idle[0] = 1'b0;
        3: port_idle[1] = 1'b0;
        4: state[0] = ST_RETRAIN;
        5: state[1] = ST_DOWN;
        default: state[0] = ST_DETECT;
      endcase
      send(k % 2, LP_REQ);
      idle(5);
      send(1 - k % 2, LP_REQ);
      expect_msg($sformatf("not quiet %0d", k), 0, LP_DECLINE, 20);
      expect_msg($sformatf("not quiet %0d", k), 1, LP_DECLINE, 20);
      expect_status("declined", 3'b000);
    end
    quiet();
    expect_none("not quiet", 20);
  endtask

  task automatic test_disabled();
    int sleeps = n_sleep;
    lp_en = 1'b0;
    send(0, LP_REQ);
    expect_msg("LP_EN clear", 0, LP_DECLINE, 6);
    send_both(LP_REQ);
    expect_msg("LP_EN clear, both", 0, LP_DECLINE, 6);
    expect_msg("LP_EN clear, both", 1, LP_DECLINE, 6);
    lp_en = 1'b1;
    send(1, LP_REQ);
    idle(10);
    lp_en = 1'b0;
    expect_msg("LP_EN cleared while pending", 1, LP_DECLINE, 6);
    lp_en = 1'b1;

    // cleared after the grant: cancel once both answered
    send_both(LP_REQ);
    expect_msg("cleared after grant", 0, LP_GRANT, 20);
    expect_msg("cleared after grant", 1, LP_GRANT, 20);
    lp_en = 1'b0;
    send_both(LP_CONFIRM);
    expect_msg("cleared after grant", 0, LP_CANCEL, 20);
    expect_msg("cleared after grant", 1, LP_CANCEL, 20);
    lp_en = 1'b1;
    if (n_sleep != sleeps) fail("disabled: sleep pulse");
    expect_none("disabled", 20);
  endtask

  task automatic test_second_check();
    int sleeps = n_sleep;

    // the model's case: a flit shows up in sfb_ab between grant and answers
    send(0, LP_REQ);
    send(1, LP_REQ);
    expect_msg("second check", 0, LP_GRANT, 20);
    expect_msg("second check", 1, LP_GRANT, 20);
    sfb_ab_empty = 1'b0;
    send(0, LP_CONFIRM);
    send(1, LP_CONFIRM);
    expect_msg("second check", 0, LP_CANCEL, 20);
    expect_msg("second check", 1, LP_CANCEL, 20);
    if (n_sleep != sleeps) fail("second check: ports put to sleep with a flit held");
    quiet();

    // one abort: the cancel waits for the other answer
    send_both(LP_REQ);
    expect_msg("one abort", 0, LP_GRANT, 20);
    expect_msg("one abort", 1, LP_GRANT, 20);
    send(1, LP_ABORT);
    expect_none("one abort, waiting for A", 100);
    send(0, LP_CONFIRM);
    expect_msg("one abort", 0, LP_CANCEL, 20);
    expect_msg("one abort", 1, LP_CANCEL, 20);

    // a hop cleared while granted counts as an abort of its neighbor
    send_both(LP_REQ);
    expect_msg("hop clear", 0, LP_GRANT, 20);
    expect_msg("hop clear", 1, LP_GRANT, 20);
    @(negedge clk);
    hop_clear[0] = 1'b1;
    @(negedge clk);
    hop_clear[0] = 1'b0;
    send(1, LP_CONFIRM);
    expect_msg("hop clear", 0, LP_CANCEL, 20);
    expect_msg("hop clear", 1, LP_CANCEL, 20);
    send(0, LP_CONFIRM);
    expect_none("late answer ignored", 30);
    if (n_sleep != sleeps) fail("second check: sleep pulse");
  endtask

  task automatic test_wake_sources();
    // a hop that leaves low power by itself wakes the other one
    for (int p = 0; p < 2; p++) begin
      enter($sformatf("leave %0d", p), p);
      idle(50);
      state[p] = ST_DETECT;
      wake_up($sformatf("hop %0d left low power", p));
    end

    // a wake while LP_ENTER still waits for its port goes out behind it
    stall_ready = 1'b1;
    send_both(LP_REQ);
    expect_msg("stalled", 0, LP_GRANT, 100);
    expect_msg("stalled", 1, LP_GRANT, 100);
    block_ready = 1'b1;
    send_both(LP_CONFIRM);
    idle(3);
    if (state[0] != ST_LOW_POWER || state[1] != ST_LOW_POWER) fail("stalled: ports not asleep");
    @(negedge clk);
    wake = 1'b1;
    @(negedge clk);
    wake = 1'b0;
    idle(3);
    block_ready = 1'b0;
    expect_msg("stalled", 0, LP_ENTER, 100);
    expect_msg("stalled", 1, LP_ENTER, 100);
    expect_msg("stalled", 0, LP_WAKE, 100);
    expect_msg("stalled", 1, LP_WAKE, 100);
    stall_ready = 1'b0;
    idle(5);
    quiet();

    // WAKE, CONFIRM and ABORT outside their state change nothing
    send(0, LP_WAKE);
    send(1, LP_CONFIRM);
    send(0, LP_ABORT);
    @(negedge clk);
    wake = 1'b1;
    @(negedge clk);
    wake = 1'b0;
    expect_none("stray messages", 50);
    expect_status("stray messages", 3'b000);
  endtask

  // the core reset during low power and during a grant clears everything
  task automatic test_reset();
    int wakes;
    enter("before reset", 0);
    @(negedge clk);
    rst_n = 1'b0;
    follow_trn = 1'b0;
    state = '{ST_DOWN, ST_DOWN};
    idle(3);
    expect_status("in reset", 3'b000);
    rst_n = 1'b1;
    wakes = n_wake;
    expect_none("after reset", 100);
    if (n_wake != wakes) fail("reset: wake pulse after reset");
    follow_trn = 1'b1;
    quiet();
    send(0, LP_REQ);
    expect_status("pending before reset", 3'b010);
    @(negedge clk);
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    expect_status("after reset", 3'b000);
    send(1, LP_REQ);
    expect_none("old request gone", 50);
    expect_status("B alone", 3'b100);
    lp_timeout = 16'd0;
    expect_msg("B alone", 1, LP_DECLINE, 10);
    lp_timeout = 16'h0400;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h1F2E_3D4C ^ seed;
    idle(4);
    rst_n = 1'b1;
    idle(4);
    expect_status("after reset", 3'b000);
    $display("INFO cycle %0d: test_orders", cycle);
    test_orders();
    $display("INFO cycle %0d: test_timeout", cycle);
    test_timeout();
    $display("INFO cycle %0d: test_payload", cycle);
    test_payload();
    $display("INFO cycle %0d: test_not_quiet", cycle);
    test_not_quiet();
    $display("INFO cycle %0d: test_disabled", cycle);
    test_disabled();
    $display("INFO cycle %0d: test_second_check", cycle);
    test_second_check();
    $display("INFO cycle %0d: test_wake_sources", cycle);
    test_wake_sources();
    $display("INFO cycle %0d: test_reset", cycle);
    test_reset();
    idle(10);
    if (errors == 0) begin
      $display("PASS tb_lpc seed %0d at cycle %0d", seed, cycle);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_lpc: %0d errors", errors);
    end
  end

  initial begin
    #1ms;
    $fatal(1, "FAIL tb_lpc: watchdog");
  end

endmodule
