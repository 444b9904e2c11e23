`timescale 1ns / 1fs
// Two full link partners back to back through behavioral neighbors and channels, checking the
// partners, the scoreboard and the lane decoders used by the top-level tests.
module tb_link_self;
  import tb_pkg::*;

  `include "tb_self_pair.svh"

  int errors = 0;
  longint cycles;
  longint watchdog;
  int seed;
  int flits;
  string test;

  tb_refmodel sb;
  tb_nbr_link l1;
  tb_nbr_link l2;
  tb_port_mon mon_tx;
  tb_port_mon mon_rx;
  tb_deskew deskew;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("FAIL tb_link_self %s: %s", test, what);
    end
  endtask

  task automatic finish();
    l1.report();
    l2.report();
    sb.report();
    errors += sb.errors;
    if (errors == 0 && l1.errors == 0 && l2.errors == 0) begin
      $display("PASS tb_link_self %s", test);
      $finish;
    end else begin
      $display("FAIL tb_link_self %s: %0d errors", test, errors + l1.errors + l2.errors);
      $fatal(1);
    end
  endtask

  initial cycles = 0;

  always @(posedge clk1) begin
    cycles <= cycles + 1;
    if (watchdog > 0 && cycles > watchdog) begin
      $display("FAIL tb_link_self %s: watchdog after %0d cycles, states %0d and %0d", test, cycles,
               u_n1.state, u_n2.state);
      l1.report();
      l2.report();
      $fatal(1);
    end
  end

  // decoders on the words n1 sends, before and after the channel
  always @(posedge clk1) if (mon_tx != null) mon_tx.sample(data_12, idle_12, $realtime - half1 * 2);

  always @(posedge fwd1) begin
    if (deskew != null) begin
      deskew.set_used(~idle_12);
      mon_rx.sample(deskew.push(wire_12), idle_12, $realtime);
    end
  end

  // ------------------------------------------------------------------------------------------
  // helpers
  // ------------------------------------------------------------------------------------------
  task automatic wait_active();
    while (!(u_n1.state == ST_ACTIVE && u_n2.state == ST_ACTIVE)) @(posedge clk1);
  endtask

  task automatic wait_delivered(input int count);
    while (sb.delivered_all() < longint'(count)) @(posedge clk1);
  endtask

  task automatic stop_traffic();
    for (int s = 0; s < 4; s++) begin
      l1.send_limit[s] = l1.tag_index[s] + l1.pending[s];
      l2.send_limit[s] = l2.tag_index[s] + l2.pending[s];
    end
    l1.saturate = 1'b0;
    l2.saturate = 1'b0;
  endtask

  task automatic drain();
    stop_traffic();
    while (!(l1.idle() && l2.idle() && sb.outstanding_all() == 0)) @(posedge clk1);
    repeat (200) @(posedge clk1);
    sb.final_check("drain");
  endtask

  task automatic saturate_both();
    l1.saturate = 1'b1;
    l2.saturate = 1'b1;
  endtask

  // the decoders against the flits n1 sent
  task automatic check_decoders();
    int  count;
    int  mismatch;
    real lag_time;
    real expected_lag;
    count = (mon_tx.flits.size() < l1.tx_log.size()) ? mon_tx.flits.size() : l1.tx_log.size();
    check(count > 100 && l1.tx_log.size() - count <= 2, $sformatf(
          "transmit decoder found %0d flits of %0d sent", mon_tx.flits.size(), l1.tx_log.size()));
    mismatch = 0;
    for (int i = 0; i < count; i++) if (mon_tx.flits[i].flit != rs_fill(l1.tx_log[i])) mismatch++;
    check(mismatch == 0, $sformatf("transmit decoder: %0d of %0d flits differ", mismatch, count));

    count = (mon_rx.flits.size() < mon_tx.flits.size()) ? mon_rx.flits.size() : mon_tx.flits.size();
    check(count > 100 && mon_tx.flits.size() - count <= 2, $sformatf(
          "receive decoder found %0d flits of %0d", mon_rx.flits.size(), mon_tx.flits.size()));
    mismatch = 0;
    expected_lag = real'(1 + deskew.lag) * 2.0 * half1 + PHASE;
    for (int i = 0; i < count; i++) begin
      lag_time = mon_rx.flits[i].time_first - mon_tx.flits[i].time_first;
      if (mon_rx.flits[i].flit != mon_tx.flits[i].flit) mismatch++;
      else if (lag_time < expected_lag - 0.01 || lag_time > expected_lag + 0.01) begin
        mismatch++;
        if (mismatch < 4)
          $display(
              "receive decoder: flit %0d complete %0.3f ns after launch, expected %0.3f ns",
              i,
              lag_time,
              expected_lag
          );
      end
    end
    check(mismatch == 0, $sformatf(
          "receive decoder: %0d of %0d flits differ or are mistimed", mismatch, count));
    $display("decoders: %0d flits, %0d skip sets, channel lag %0d words", count, mon_tx.skip_count,
             deskew.lag);
  endtask

  // ------------------------------------------------------------------------------------------
  // scenarios
  // ------------------------------------------------------------------------------------------
  task automatic run_traffic();
    int bursts;
    saturate_both();
    wait_delivered(flits);
    drain();
    bursts = u_ch12.bursts + u_ch21.bursts;
    check(
        l1.naks_received + l2.naks_received == 0 || l1.injected + l2.injected > 0 ||
              u_ch12.bit_errors + u_ch21.bit_errors > 0 || bursts > 0,
        "NAKs without any injected error");
  endtask

  task automatic run_errors();
    saturate_both();
    wait_delivered(flits);
    drain();
    check(l1.naks_received > 0 && l2.naks_received > 0, "errors injected but no NAK seen");
    check(l1.naks_sent == l2.naks_received && l2.naks_sent == l1.naks_received,
          "NAKs sent and received differ (only if a NAK flit was itself corrupted)");
  endtask

  task automatic run_window48();
    l1.window = 48;
    l2.peer_window = 48;
    l2.ack_delay = 60;
    saturate_both();
    wait_delivered(flits);
    drain();
    check(l1.most_unacked == 48, $sformatf(
          "largest unacknowledged %0d, expected the window 48", l1.most_unacked));
    check(l1.next_seq > 4 * 256, "fewer than four sequence wraps");
  endtask

  // n2 loses seq 250 and the flit carrying its NAK, so n1 replays on its timer from 250, across
  // the wrap; n2 then loses the replayed 253 and its fresh NAK restarts the replay
  task automatic run_nak_wrap();
    l2.drop_arrival_of(250, 1);
    l2.drop_arrival_of(253, 2);
    l2.lose_naks = 1;
    saturate_both();
    wait_delivered(flits);
    drain();
    check(l2.arrivals[250] >= 2 && l2.arrivals[253] >= 3, $sformatf(
          "arrivals of 250 and 253: %0d and %0d", l2.arrivals[250], l2.arrivals[253]));
    check(l2.arrivals[260] >= 2, "the replay did not reach past the wrap");
    check(l1.timeouts >= 1, "no replay timeout after the lost NAK");
    check(l1.naks_in_replay >= 1, "no NAK arrived during a replay");
  endtask

  // n2 stops acknowledging for a while, so n1 replays on its timer
  task automatic run_timeout();
    l1.replay_timeout = 300;
    saturate_both();
    wait_delivered(flits / 4);
    l2.ack_freeze = 1'b1;
    repeat (4 * 700) @(posedge clk1);
    l2.ack_freeze = 1'b0;
    wait_delivered(flits);
    drain();
    check(l1.timeouts >= 1, "no replay timeout");
    check(l2.duplicates > 0, "replay after the timeout brought no duplicate");
  endtask

  // n1 hears no acknowledgment, fills its window of 127 and replays all of it
  task automatic run_deaf127();
    l1.replay_timeout = 600;
    l2.buffer_size = '{64, 64, 64, 64};
    saturate_both();
    wait_delivered(flits / 4);
    l1.ack_deaf = 1'b1;
    while (l1.timeouts < 2) @(posedge clk1);
    l1.ack_deaf = 1'b0;
    wait_delivered(flits);
    drain();
    check(l1.most_unacked == 127, $sformatf("largest unacknowledged %0d", l1.most_unacked));
    check(l2.duplicates >= 127, $sformatf("duplicates %0d", l2.duplicates));
  endtask

  // a bad NOP on an idle hop, a little traffic, then a bad payload flit: two NAKs
  task automatic run_fresh_nak();
    repeat (2000) @(posedge clk1);
    l1.bad_nops = 1;
    repeat (2000) @(posedge clk1);
    check(l1.naks_received == 1, $sformatf("NAKs after the bad NOP: %0d", l1.naks_received));
    l1.add_payloads(2, 10);
    repeat (2000) @(posedge clk1);
    l1.bad_payloads = 1;
    l1.add_payloads(0, 5);
    repeat (2000) @(posedge clk1);
    check(l1.naks_received == 2, $sformatf("NAKs after the bad payload: %0d", l1.naks_received));
    drain();
    check(sb.delivered[0][2] == 10 && sb.delivered[0][0] == 5, "low traffic delivered");
  endtask

  // stack 1 gets no credit from n2 while the others flow
  task automatic run_stall();
    int eighth;
    l2.stall[1] = 1'b1;
    saturate_both();
    wait_delivered(flits);
    check(sb.delivered[0][1] <= longint'(l2.buffer_size[1]), $sformatf(
          "stalled stack delivered %0d", sb.delivered[0][1]));
    eighth = flits / 8;
    check(sb.delivered[0][0] > longint'(eighth) && sb.delivered[0][3] > longint'(eighth),
          "other stacks held up by the stalled one");
    l2.stall[1] = 1'b0;
    drain();
  endtask

  task automatic run_retrain();
    saturate_both();
    wait_delivered(flits / 2);
    u_n1.retrain();
    repeat (100) @(posedge clk1);
    wait_active();
    wait_delivered(flits);
    drain();
    check(l1.clears == 1 && l2.clears == 1, "link state not kept through the retrain");
    check(l1.ups == 2 && l2.ups == 2, "link-ups");
  endtask

  function automatic bit [2047:0] stack3_flit(input int index);
    bit [2047:0] flit;
    flit = tb_refmodel::make_payload(1, 3, index);
    flit[31:0] = make_hdr(TYPE_PAYLOAD, 2'd3, 8'(index), 8'd0, 1'b0, 2'd0, 8'd0);
    return flit_set_crc(flit);
  endfunction

  // the scoreboard must flag each kind of damage it is there to catch
  task automatic run_selfcheck();
    tb_refmodel model;
    tb_refmodel down;
    bit [2047:0] flit[6];
    int expected;
    model = new("mutant");
    model.print_limit = 0;
    for (int i = 0; i < 6; i++) begin
      model.sent(0, 1, i);
      flit[i] = tb_refmodel::make_payload(0, 1, i);
      flit[i][31:0] = make_hdr(TYPE_PAYLOAD, 2'd1, 8'(i), 8'd0, 1'b0, 2'd0, 8'd0);
      flit[i] = flit_set_crc(flit[i]);
    end
    model.received(1, flit[0]);
    check(model.errors == 0, "a good flit was flagged");
    expected = 0;

    model.received(1, flit[2]);  // 1 skipped
    expected++;
    check(model.errors == expected, "reordering not caught");
    model.received(1, flit[2]);  // repeated
    expected++;
    check(model.errors == expected, "duplicate not caught");

    flit[3][8*100] = ~flit[3][8*100];
    flit[3] = flit_set_crc(flit[3]);
    model.received(1, flit[3]);
    expected++;
    check(model.errors == expected, "payload change not caught");

    flit[4][3:2] = 2'd2;
    flit[4] = flit_set_crc(flit[4]);
    model.received(1, flit[4]);
    expected++;
    check(model.errors == expected, "stack change not caught");

    flit[5][8*CRC_BYTE] = ~flit[5][8*CRC_BYTE];
    model.received(1, flit[5]);
    expected++;
    check(model.errors == expected, "wrong CRC not caught");

    model.received(0, flit[0]);
    expected++;
    check(model.errors == expected, "flit returned to its sender not caught");

    model.sent(1, 0, 0);
    model.final_check("end");
    expected++;
    check(model.errors == expected, "missing flit not caught");

    model.credit_check = 1'b1;
    for (int k = 1; k <= 28; k++) model.credit_update(0, 2, longint'(k));
    check(model.errors == expected, "credits within the stack limit flagged");
    model.credit_update(0, 2, 29);
    expected++;
    check(model.errors == expected, "credits beyond 4 + POOL_CAP not caught");

    // A link down of hop 0 gives back only the flits of port 1 committed before it. The first
    // later commit at the far end tells how many, and the grants in between are checked then.
    down = new("link down");
    down.print_limit = 0;
    down.credit_check = 1'b1;
    for (int i = 0; i < 10; i++) down.sent(1, 3, i);
    down.credit_update(1, 3, 10);
    for (int i = 0; i < 4; i++) begin
      down.received(0, stack3_flit(i));
      down.ack_sent(0, 3);
    end
    down.credit_update(1, 3, 30);
    down.hop_down(0);
    down.hop_flushed(0);
    down.credit_update(1, 3, 35);
    down.link_cleared(0);
    #(2us);
    down.received(0, stack3_flit(7));
    check(down.errors == 0, "grants within the limit after a link down flagged");
    down.ack_sent(0, 3);
    down.hop_flushed(0);
    down.credit_update(1, 3, 37);
    check(down.errors == 0, "grants flagged before the link down was settled");
    down.link_cleared(0);
    #(2us);
    down.received(0, stack3_flit(8));
    check(down.errors == 1, "one credit over the limit after a link down not caught");
    expected += down.errors;
    $display("selfcheck: %0d injected faults caught", expected);
  endtask

  // partners that break the rules must be caught by the other end
  task automatic run_mutants();
    tb_refmodel quiet;
    quiet = new("mutant");
    quiet.print_limit = 0;
    l1.sb = quiet;
    l2.sb = quiet;
    l1.credit_blind = 1'b1;
    l2.buffer_size = '{2, 2, 2, 2};
    l2.peer_window = 16;
    l2.ack_delay = 40;
    saturate_both();
    repeat (3000) @(posedge clk1);
    $display("mutants: %0d faults reported", quiet.errors);
    check(quiet.errors > 0 && l2.errors > 0, "payload without credit not caught");
    check(l1.errors == 0, "the rule-abiding end was flagged");
    l2.errors = 0;
  endtask

  initial begin
    $timeformat(-9, 1, " ns", 0);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("flits=%d", flits)) flits = 3000;
    if (!$value$plusargs("test=%s", test)) test = "traffic";
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;

    sb = new("ref");
    l1 = new("l1", 4, 0, seed);
    l2 = new("l2", 4, 1, seed);
    l1.sb = sb;
    l2.sb = sb;
    l1.ack_delay = 12;
    l2.ack_delay = 12;
    l1.record_tx = 1'b1;
    u_n1.link = l1;
    u_n2.link = l2;
    mon_tx = new("mon_tx");
    mon_rx = new("mon_rx");
    deskew = new();
    for (int lane = 0; lane < 18; lane++) begin
      deskew.delay[lane] = u_ch12.delay[lane];
      deskew.route[lane] = u_ch12.route[lane];
    end
    if (test == "selfcheck") begin
      run_selfcheck();
      finish();
    end
    repeat (10) @(posedge clk1);
    rst_n = 1'b1;
    wait_active();
    $display("%0t both ACTIVE after %0d cycles", $realtime, cycles);

    case (test)
      "traffic": run_traffic();
      "errors": run_errors();
      "window48": run_window48();
      "nak_wrap": run_nak_wrap();
      "timeout": run_timeout();
      "deaf127": run_deaf127();
      "fresh_nak": run_fresh_nak();
      "stall": run_stall();
      "retrain": run_retrain();
      "mutants": run_mutants();
      default: check(1'b0, "unknown test");
    endcase

    check(u_n1.protocol_errors == 0 && u_n2.protocol_errors == 0, "neighbor protocol errors");
    check(l1.clears == 1 && l2.clears == 1 || test == "retrain", "unexpected link down");
    if (test != "fresh_nak" && test != "mutants")
      check(sb.delivered_all() >= longint'(flits), "too few flits delivered");
    check(sb.lost_all() == 0, "flits lost");
    if (test == "traffic") check_decoders();
    finish();
  end

endmodule
