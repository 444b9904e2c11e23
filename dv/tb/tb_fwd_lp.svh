// Low-power idle and sideband report tests of tb_fwd

  // registers
  localparam bit [11:0] LP_REG_CTRL = 12'h008;
  localparam bit [11:0] LP_REG_REPLAY_TIMEOUT = 12'h010;
  localparam bit [11:0] LP_REG_CFG = 12'h020;
  localparam bit [11:0] LP_REG_A_STATUS = 12'h040;
  localparam bit [11:0] LP_REG_B_STATUS = 12'h050;
  localparam bit [11:0] LP_REG_STATUS = 12'h060;
  localparam bit [11:0] LP_REG_IRQ_STATUS = 12'h080;
  localparam bit [11:0] LP_REG_IRQ_ENABLE = 12'h084;
  localparam bit [11:0] LP_REG_IRQ_DEST = 12'h088;
  localparam bit [11:0] LP_REG_ERRLOG_CODE = 12'h08C;
  localparam bit [11:0] LP_REG_ERRLOG_DETAIL = 12'h090;
  localparam bit [11:0] LP_REG_A_RETRAINS = 12'h11C;
  localparam bit [11:0] LP_REG_B_RETRAINS = 12'h15C;
  localparam bit [11:0] LP_REG_A_FLITS_TX = 12'h12C;
  localparam bit [11:0] LP_REG_B_FLITS_TX = 12'h16C;

  // register values
  localparam bit [31:0] LP_CTRL_DEFAULT = 32'h0000_0003;
  localparam bit [31:0] LP_CTRL_ENABLED = 32'h0000_0013;
  localparam bit [31:0] LP_CTRL_WAKE = 32'h0000_1013;
  localparam bit [31:0] LP_CFG_DEFAULT = 32'h0000_0400;
  localparam bit [31:0] LP_CFG_LONGEST = 32'h0000_FFFF;
  localparam bit [31:0] LP_LOW_POWER = 32'h1;
  localparam bit [31:0] LP_A_PENDING = 32'h2;
  localparam bit [31:0] LP_B_PENDING = 32'h4;
  localparam bit [31:0] LP_LOG_VALID = 32'h8000_0000;
  localparam int LP_IRQ_RETRAIN = 2;  // retrain of port A, port B at the next bit
  localparam int LP_IRQ_CRC = 6;  // CRC failure of port A, port B at the next bit
  localparam bit [7:0] LP_LOG_CRC = 8'h01;

  // sideband timing
  localparam int SB_MESSAGE_CYCLES = 256;
  localparam int SB_SLACK_CYCLES = 64;  // synchronizers and queueing on top of the bit times

  // Waits for an answer that the specification does not time. They only keep a broken
  // handshake from running into the watchdog.
  localparam int LP_ANSWER_WAIT = 20000;

  // concurrent register access sweeps
  localparam int SB_KIND_WRITES = 0;
  localparam int SB_KIND_SB_READ = 1;
  localparam int SB_KIND_APB_READ = 2;
  localparam int SB_SWEEP_FIRST = 236;
  localparam int SB_SWEEP_LAST = 292;

  // ------------------------------------------------------------------------------------------
  // state
  // ------------------------------------------------------------------------------------------
  bit lp_state_cleared = 1'b0;  // the test clears both hops on purpose (rst_n)
  bit lp_watch_idle = 1'b0;
  bit lp_watch_busy = 1'b0;
  int lp_idle_faults = 0;
  int lp_busy_faults = 0;
  int lp_base[2][8];
  realtime lp_sb_start[2][$];
  int lp_sb_low[2] = '{8, 8};
  bit lp_sb_prev[2] = '{1'b0, 1'b0};

  // ------------------------------------------------------------------------------------------
  // monitors
  // ------------------------------------------------------------------------------------------
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (lp_watch_idle &&
        !(a_tx_idle == '1 && b_tx_idle == '1 && a_tx_data == '0 && b_tx_data == '0)) begin
      lp_idle_faults++;
      if (lp_idle_faults <= 4)
        check(1'b0, $sformatf(
              "lanes not in electrical idle in LOW_POWER (a_tx_idle %05h, b_tx_idle %05h)",
              a_tx_idle,
              b_tx_idle
              ));
    end
    if (lp_watch_busy && a_tx_idle == '1 && b_tx_idle == '1) begin
      lp_busy_faults++;
      if (lp_busy_faults <= 4) check(1'b0, "every lane of both ports idle while a flit is held");
    end
  end

  // start of every message the retimer sends on each sideband
  always @(posedge clk) begin
    bit clock_now[2];
    clock_now = '{a_sb_tx_clk, b_sb_tx_clk};
    for (int p = 0; p < 2; p++) begin
      if (clock_now[p] && !lp_sb_prev[p] && lp_sb_low[p] >= 8) lp_sb_start[p].push_back($realtime);
      lp_sb_low[p]  = clock_now[p] ? 0 : lp_sb_low[p] + 1;
      lp_sb_prev[p] = clock_now[p];
    end
  end
  /* verilator lint_on BLKSEQ */

  // low-power and sideband tests
  class lp_tests;
    // ------------------------------------------------------------------------------------------
    // neighbor access by port number
    // ------------------------------------------------------------------------------------------
    static function automatic string lp_kind_name(input bit [3:0] kind);
      case (kind)
        LP_REQ: return "LP_REQ";
        LP_GRANT: return "LP_GRANT";
        LP_DECLINE: return "LP_DECLINE";
        LP_CONFIRM: return "LP_CONFIRM";
        LP_ABORT: return "LP_ABORT";
        LP_ENTER: return "LP_ENTER";
        LP_CANCEL: return "LP_CANCEL";
        LP_WAKE: return "LP_WAKE";
        default: return $sformatf("LP kind %0d", kind);
      endcase
    endfunction

    static function automatic int lp_seen(input int port, input bit [3:0] kind);
      return (port == 0) ? u_nbr_a.lp_count(kind) : u_nbr_b.lp_count(kind);
    endfunction

    static function automatic void lp_mark_counts();
      for (int p = 0; p < 2; p++) for (int k = 0; k < 8; k++) lp_base[p][k] = lp_seen(p, 4'(k));
    endfunction

    static function automatic int lp_new(input int port, input bit [3:0] kind);
      return lp_seen(port, kind) - lp_base[port][kind];
    endfunction

    static function automatic int lp_new_any(input int port);
      int total;
      total = 0;
      for (int k = 0; k < 8; k++) total += lp_new(port, 4'(k));
      return total;
    endfunction

    static function automatic longint lp_rx_good(input int port);
      return (port == 0) ? u_nbr_a.rx_good : u_nbr_b.rx_good;
    endfunction

    static function automatic int lp_nbr_state(input int port);
      return (port == 0) ? u_nbr_a.state : u_nbr_b.state;
    endfunction

    // start time of the newest message of an opcode (and LP kind) that a neighbor put on the wire
    static function automatic realtime lp_sent_at(input int port, input bit [3:0] opcode,
                                                  input bit [3:0] kind);
      realtime at;
      at = -1.0;
      if (port == 0) begin
        foreach (u_nbr_a.sb_tx_log[i])
        if (u_nbr_a.sb_tx_log[i].opcode == opcode &&
            (opcode != SB_LP || u_nbr_a.sb_tx_log[i].body[3:0] == kind))
          at = u_nbr_a.sb_tx_log[i].at;
      end else begin
        foreach (u_nbr_b.sb_tx_log[i])
        if (u_nbr_b.sb_tx_log[i].opcode == opcode &&
            (opcode != SB_LP || u_nbr_b.sb_tx_log[i].body[3:0] == kind))
          at = u_nbr_b.sb_tx_log[i].at;
      end
      return at;
    endfunction

    // arrival time of the newest LP message of a kind
    static function automatic realtime lp_received_at(input int port, input bit [3:0] kind);
      realtime at;
      at = -1.0;
      if (port == 0) begin
        foreach (u_nbr_a.sb_log[i])
        if (u_nbr_a.sb_log[i].opcode == SB_LP && u_nbr_a.sb_log[i].body[3:0] == kind)
          at = u_nbr_a.sb_log[i].at;
      end else begin
        foreach (u_nbr_b.sb_log[i])
        if (u_nbr_b.sb_log[i].opcode == SB_LP && u_nbr_b.sb_log[i].body[3:0] == kind)
          at = u_nbr_b.sb_log[i].at;
      end
      return at;
    endfunction

    static task automatic lp_ask(input int port);
      if (port == 0) u_nbr_a.lp_request();
      else u_nbr_b.lp_request();
    endtask

    static task automatic lp_await(input int port, input bit [3:0] kind, input int count);
      int waited;
      waited = 0;
      while (lp_new(port, kind) < count && waited < LP_ANSWER_WAIT) begin
        @(posedge clk);
        waited++;
      end
      check(lp_new(port, kind) >= count, $sformatf(
            "neighbor %s received %0d %s, expected %0d", port_name(port), lp_new(port, kind),
            lp_kind_name(kind), count));
    endtask

    // ------------------------------------------------------------------------------------------
    // registers and traffic
    // ------------------------------------------------------------------------------------------
    static task automatic lp_expect_reg(input bit [11:0] addr, input bit [31:0] want,
                                        input string what);
      bit [31:0] value;
      apb_read(addr, value);
      check(value == want, $sformatf(
            "register 0x%03h reads 0x%08h, expected 0x%08h %s", addr, value, want, what));
    endtask

    static task automatic lp_wait_status(input bit [31:0] want, input string what);
      bit [31:0] value;
      int waited;
      waited = 0;
      forever begin
        apb_read(LP_REG_STATUS, value);
        if (value == want || waited >= LP_ANSWER_WAIT) break;
        repeat (16) @(posedge clk);
        waited += 20;
      end
      check(value == want, $sformatf("LP_STATUS 0x%08h, expected 0x%08h %s", value, want, what));
    endtask

    static task automatic lp_check_low_power(input string what);
      bit [31:0] value;
      lp_expect_reg(LP_REG_STATUS, LP_LOW_POWER, what);
      apb_read(LP_REG_A_STATUS, value);
      check(value[3:0] == 4'(ST_LOW_POWER) && value[5], $sformatf(
            "A_STATUS 0x%08h %s", value, what));
      apb_read(LP_REG_B_STATUS, value);
      check(value[3:0] == 4'(ST_LOW_POWER) && value[5], $sformatf(
            "B_STATUS 0x%08h %s", value, what));
      check(u_nbr_a.state == ST_LOW_POWER && u_nbr_b.state == ST_LOW_POWER, $sformatf(
            "neighbors in states %0d and %0d %s", u_nbr_a.state, u_nbr_b.state, what));
    endtask

    static task automatic lp_check_active(input string what);
      bit [31:0] value;
      int waited;
      waited = 0;
      do begin
        apb_read(LP_REG_A_STATUS, value);
        if (value[3:0] == 4'(ST_ACTIVE)) apb_read(LP_REG_B_STATUS, value);
        if (value[3:0] == 4'(ST_ACTIVE)) break;
        repeat (16) @(posedge clk);
        waited += 20;
      end while (waited < LP_ANSWER_WAIT);
      check(value[3:0] == 4'(ST_ACTIVE) && value[5], $sformatf("STATUS 0x%08h %s", value, what));
    endtask

    // both neighbors send on every stack until count more flits are delivered, then drain
    static task automatic lp_traffic(input int count);
      for (int s = 0; s < 4; s++) begin
        la.send_limit[s] = -1;
        lb.send_limit[s] = -1;
      end
      set_saturate(1'b1);
      wait_delivered(int'(sb.delivered_all()) + count);
      drain();
    endtask

    // APB access that must complete in its first access cycle. The setup phase is the clock cycle
    // in which the task is called, so the caller must not be at a rising edge.
    static task automatic lp_apb(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                                 output bit [31:0] rdata, output bit err);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = addr;
      pwdata = wdata;
      pstrb = 4'hF;
      @(posedge clk);
      #(PERIOD / 4.0);
      penable = 1'b1;
      @(negedge clk);
      check(pready, $sformatf("APB access to 0x%03h not ready in its first access cycle", addr));
      while (!pready) @(negedge clk);
      rdata = prdata;
      err   = pslverr;
      @(posedge clk);
      #(PERIOD / 4.0);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    endtask

    // ------------------------------------------------------------------------------------------
    // handshake steps
    // ------------------------------------------------------------------------------------------
    // first asks, its request must stay pending with NOPs flowing, then the other asks and both
    // hops must go to LOW_POWER. First 2 has both ask in the same cycle.
    static task automatic lp_enter(input int first);
      int second;
      int waited;
      longint good;
      lp_mark_counts();
      if (first == 2) begin
        @(posedge clk);
        lp_ask(0);
        lp_ask(1);
        first  = 0;
        second = 1;
      end else begin
        second = 1 - first;
        lp_ask(first);
        lp_wait_status((first == 0) ? LP_A_PENDING : LP_B_PENDING, "with one request pending");
        good = lp_rx_good(first);
        repeat (2000) @(posedge clk);
        check(lp_rx_good(first) > good + 200, "NOPs stopped while the request was pending");
        check(lp_new_any(first) == 0, "the first request was answered before the second came");
        lp_expect_reg(LP_REG_STATUS, (first == 0) ? LP_A_PENDING : LP_B_PENDING, "while pending");
        lp_ask(second);
      end
      // every lane is idle before the first LP_ENTER has finished on the wire
      waited = 0;
      while (lp_new(0, LP_ENTER) + lp_new(1, LP_ENTER) == 0 && waited < LP_ANSWER_WAIT) begin
        @(posedge clk);
        waited++;
      end
      lp_watch_idle = 1'b1;
      lp_await(first, LP_ENTER, 1);
      lp_await(second, LP_ENTER, 1);
      for (int p = 0; p < 2; p++) begin
        check(lp_new(p, LP_GRANT) == 1 && lp_new_any(p) == 2, $sformatf(
              "neighbor %s received %0d grants and %0d LP messages in all", port_name(p), lp_new(
              p, LP_GRANT), lp_new_any(p)));
      end
      repeat (200) @(posedge clk);
      lp_check_low_power("after LP_ENTER");
      $display("%0t both hops in LOW_POWER, %s asked first", $realtime, port_name(first));
    endtask

    // source 0 and 1 are the neighbors, 2 is an APB write of CTRL.WAKE, 3 both neighbors at once,
    // 4 a sideband write of CTRL.WAKE from B, 5 neighbor A training again without LP_WAKE
    static task automatic lp_wake(input int source);
      int clears[2];
      int ups[2];
      string names[6];
      bit err;
      int detect_wakes[2];
      bit [31:0] value;
      names = '{"neighbor A", "neighbor B", "CTRL.WAKE", "both neighbors", "CTRL.WAKE by sideband",
                "TRN_DETECT from A"};
      clears = '{la.clears, lb.clears};
      detect_wakes = '{u_nbr_a.lp_detect_wakes, u_nbr_b.lp_detect_wakes};
      ups = '{u_nbr_a.link_ups, u_nbr_b.link_ups};
      lp_mark_counts();
      lp_watch_idle = 1'b0;
      case (source)
        0: u_nbr_a.lp_wake();
        1: u_nbr_b.lp_wake();
        2: begin
          apb_write(LP_REG_CTRL, LP_CTRL_WAKE);
          apb_read(LP_REG_A_STATUS, value);
          check(value[3:0] == 4'(ST_RETRAIN), $sformatf("A_STATUS 0x%08h after CTRL.WAKE", value));
          apb_read(LP_REG_B_STATUS, value);
          check(value[3:0] == 4'(ST_RETRAIN), $sformatf("B_STATUS 0x%08h after CTRL.WAKE", value));
        end
        5: u_nbr_a.lp_leave();
        4: begin
          u_nbr_b.reg_write(LP_REG_CTRL, LP_CTRL_WAKE, err);
          check(!err, "sideband write of CTRL.WAKE answered with an error");
        end
        default: begin
          @(posedge clk);
          u_nbr_a.lp_wake();
          u_nbr_b.lp_wake();
        end
      endcase
      wait_active();
      lp_await(0, LP_WAKE, 1);
      lp_await(1, LP_WAKE, 1);
      $display("%0t both hops ACTIVE after a wake from %s", $realtime, names[source]);
      repeat (2000) @(posedge clk);
      for (int p = 0; p < 2; p++)
      check(lp_new(p, LP_WAKE) == 1 && lp_new_any(p) == 1, $sformatf(
            "neighbor %s received %0d LP_WAKE and %0d LP messages in all for one wake", port_name(
            p), lp_new(p, LP_WAKE), lp_new_any(p)));
      // LP_WAKE goes out ahead of TRN_DETECT to every neighbor that did not start the wake
      for (int p = 0; p < 2; p++)
      if (source == 2 || source == 4 || (source != 3 && source != p))
        check((p == 0 ? u_nbr_a.lp_detect_wakes : u_nbr_b.lp_detect_wakes) == detect_wakes[p],
              $sformatf("neighbor %s received TRN_DETECT before LP_WAKE", port_name(p)));
      check(u_nbr_a.link_ups == ups[0] + 1 && u_nbr_b.link_ups == ups[1] + 1, $sformatf(
            "link-ups after one wake: %0d at A, %0d at B", u_nbr_a.link_ups - ups[0],
            u_nbr_b.link_ups - ups[1]));
      check(u_nbr_a.last_peer_kept && u_nbr_b.last_peer_kept, "retimer trained with kept 0 after a wake");
      check(la.clears == clears[0] && lb.clears == clears[1], "a wake cleared link-layer state");
      lp_expect_reg(LP_REG_CTRL, LP_CTRL_ENABLED, "after the wake");
      lp_wait_status(0, "after the wake");
      lp_check_active("after the wake");
    endtask

    // ------------------------------------------------------------------------------------------
    // low-power tests
    // ------------------------------------------------------------------------------------------
    // both orders, ending in low power
    static task automatic run_lp_order(input int first);
      int retrains[2];
      bit [31:0] status[2];
      bit err[2];
      apb_write(LP_REG_CTRL, LP_CTRL_ENABLED);
      lp_traffic(flits);

      // CTRL.WAKE outside LOW_POWER does nothing
      retrains = '{u_nbr_a.retrains, u_nbr_b.retrains};
      lp_mark_counts();
      apb_write(LP_REG_CTRL, LP_CTRL_WAKE);
      repeat (2000) @(posedge clk);
      check(lp_new_any(0) == 0 && lp_new_any(1) == 0, "LP message after CTRL.WAKE while ACTIVE");
      check(u_nbr_a.retrains == retrains[0] && u_nbr_b.retrains == retrains[1] &&
            u_nbr_a.state == ST_ACTIVE && u_nbr_b.state == ST_ACTIVE,
            "CTRL.WAKE while ACTIVE disturbed a hop");
      lp_expect_reg(LP_REG_CTRL, LP_CTRL_ENABLED, "after CTRL.WAKE");

      lp_enter(first);
      repeat (5000) @(posedge clk);
      lp_check_low_power("5000 cycles after entry");

      // the sidebands stay up
      fork
        u_nbr_a.reg_read(LP_REG_STATUS, status[0], err[0]);
        u_nbr_b.reg_read(LP_REG_STATUS, status[1], err[1]);
      join
      check(status[0] == LP_LOW_POWER && status[1] == LP_LOW_POWER && !err[0] && !err[1], $sformatf(
            "LP_STATUS read over the sidebands in LOW_POWER as 0x%08h and 0x%08h", status[0],
            status[1]));
      lp_watch_idle = 1'b0;
    endtask

    static task automatic run_lp_timeout(input int first);
      int units;
      int elapsed;
      realtime asked;
      if (!$value$plusargs("lp_timeout=%d", units)) units = 64;
      apb_write(LP_REG_CTRL, LP_CTRL_ENABLED);
      if (units >= 0) begin
        apb_write(LP_REG_CFG, 32'(units));
      end else begin
        lp_expect_reg(LP_REG_CFG, LP_CFG_DEFAULT, "after reset");
        units = int'(LP_CFG_DEFAULT);
      end
      lp_traffic(flits);
      lp_mark_counts();
      lp_ask(first);
      // a timeout of 0 declines at once, so the request shows as pending for a cycle at most
      if (units > 0)
        lp_wait_status((first == 0) ? LP_A_PENDING : LP_B_PENDING, "with one request pending");
      do @(posedge clk); while (lp_sent_at(first, SB_LP, LP_REQ) < 0.0);
      asked = lp_sent_at(first, SB_LP, LP_REQ);
      lp_await(first, LP_DECLINE, 1);

      // from the end of the request on the wire to the end of the decline
      elapsed = cycles_between(asked + SB_MESSAGE_CYCLES * PERIOD, lp_received_at(first, LP_DECLINE));
      $display("decline %0d cycles after the request, timeout %0d cycles", elapsed, units * 16);
      check(elapsed >= units * 16 - 16 + SB_MESSAGE_CYCLES, $sformatf(
            "declined %0d cycles after the request, before the timeout of %0d", elapsed, units * 16));
      check(elapsed <= units * 16 + 16 + 2 * SB_MESSAGE_CYCLES + SB_SLACK_CYCLES, $sformatf(
            "declined %0d cycles after the request, timeout %0d", elapsed, units * 16));
      check(lp_new_any(first) == 1, "more than the decline reached the requester");
      check(lp_new_any(1 - first) == 0, "the other neighbor received an LP message");
      lp_wait_status(0, "after the decline");

      // the declined request is gone, so the other one is now the first
      apb_write(LP_REG_CFG, LP_CFG_DEFAULT);
      lp_enter(1 - first);
      lp_wake(2);
      lp_traffic(flits / 4);
    endtask

    // the waiting neighbor sends a payload flit
    static task automatic run_lp_payload(input int first);
      longint delivered;
      apb_write(LP_REG_CTRL, LP_CTRL_ENABLED);
      apb_write(LP_REG_CFG, LP_CFG_LONGEST);
      lp_traffic(flits);
      lp_mark_counts();
      lp_ask(first);
      lp_wait_status((first == 0) ? LP_A_PENDING : LP_B_PENDING, "with one request pending");

      // payload from the neighbor that has not asked declines nothing
      delivered = 0;
      for (int s = 0; s < NUM_STACKS; s++) delivered += sb.delivered[1-first][s];
      links[1-first].add_payloads(0, 20);
      wait_delivered_from(1 - first, int'(delivered) + 20);
      repeat (500) @(posedge clk);
      check(lp_new_any(0) == 0 && lp_new_any(1) == 0, "LP message after payload from the other side");
      lp_expect_reg(LP_REG_STATUS, (first == 0) ? LP_A_PENDING : LP_B_PENDING,
                    "after payload from the other side");

      delivered = sb.delivered[first][1];
      links[first].add_payloads(1, 1);
      lp_await(first, LP_DECLINE, 1);
      check(lp_new_any(first) == 1 && lp_new_any(1 - first) == 0, "LP messages besides the decline");
      lp_wait_status(0, "after the decline");
      drain();
      check(sb.delivered[first][1] == delivered + 1, "the payload flit was not forwarded");
      lp_traffic(flits / 4);
    endtask

    // B loses a flit and the NAK for it, so port B holds a replay on its timer while both ask
    static task automatic run_lp_replay();
      longint dropped;
      longint injected;
      apb_write(LP_REG_CTRL, LP_CTRL_ENABLED);
      apb_write(LP_REG_REPLAY_TIMEOUT, 32'd8000);
      lp_traffic(flits);
      lp_mark_counts();
      dropped = lb.expect_seq;
      injected = lb.injected;
      lb.drop_arrival_of(dropped, 1);
      lb.lose_naks = 1;
      la.add_payloads(0, 4);
      while (lb.injected < injected + 2) @(posedge clk);
      lp_ask(0);
      lp_wait_status(LP_A_PENDING, "with one request pending");
      lp_ask(1);
      lp_await(0, LP_DECLINE, 1);
      lp_await(1, LP_DECLINE, 1);
      check(lb.expect_seq == dropped, "the replay was over before both requests were answered");
      check(lp_new(0, LP_GRANT) == 0 && lp_new(1, LP_GRANT) == 0, "granted with a replay pending");
      lp_wait_status(0, "after the decline");
      drain();
      check(lb.arrivals[dropped] >= 2, "the dropped flit was never replayed");

      // empty now, so the next requests are granted
      lp_enter(1);
      lp_wake(2);
      lp_traffic(flits / 2);
    endtask

    // B asks, then A. A sends a payload flit once the retimer has started its answer to B, so
    // the flit crosses the grant to A. With the confirmation forced, A confirms anyway and B holds
    // its acknowledgment, so the retimer meets the flit at its second check (the model's trace of
    // a flit in flight at the grant, which honest neighbors cannot produce at the ports, because a
    // sideband message takes far longer than a flit).
    static task automatic run_lp_cross(input bit forced);
      realtime asked;
      int starts;
      int waited;
      longint delivered;
      apb_write(LP_REG_CTRL, LP_CTRL_ENABLED);
      lp_traffic(flits);
      lp_mark_counts();
      lp_ask(1);
      lp_wait_status(LP_B_PENDING, "with B pending");
      lp_ask(0);
      do @(posedge clk); while (lp_sent_at(0, SB_LP, LP_REQ) < 0.0);
      asked = lp_sent_at(0, SB_LP, LP_REQ);
      while ($realtime < asked + SB_MESSAGE_CYCLES * PERIOD) @(posedge clk);
      starts = lp_sb_start[1].size();
      waited = 0;
      while (lp_sb_start[1].size() == starts && waited < LP_ANSWER_WAIT) begin
        @(posedge clk);
        waited++;
      end
      check(lp_sb_start[1].size() > starts, "no message to B after the second request");

      if (forced) begin
        u_nbr_a.lp_confirm_forced = 1'b1;
        lb.ack_freeze = 1'b1;
      end
      delivered = sb.delivered[0][1];
      la.add_payloads(1, 1);
      lp_watch_busy = 1'b1;
      lp_await(0, LP_CANCEL, 1);
      lp_await(1, LP_CANCEL, 1);
      check(lp_new(0, LP_GRANT) == 1 && lp_new(1, LP_GRANT) == 1, "the flit did not cross a grant");
      check(forced ? u_nbr_a.lp_confirms > 0 : u_nbr_a.lp_aborts > 0,
            "neighbor A did not answer as intended");
      repeat (3000) @(posedge clk);
      check(lp_new(0, LP_ENTER) == 0 && lp_new(1, LP_ENTER) == 0, "LP_ENTER with the flit held");
      lp_expect_reg(LP_REG_STATUS, 0, "after the cancel");
      lb.ack_freeze = 1'b0;
      u_nbr_a.lp_confirm_forced = 1'b0;
      drain();
      lp_watch_busy = 1'b0;
      check(sb.delivered[0][1] == delivered + 1, "the crossing flit was not forwarded");
      lp_traffic(flits / 4);
    endtask

    // a NOP toward the retimer fails its CRC on an idle hop, and the good NOPs after it must clear
    // the NAK state, so low power is granted and a payload flit lost after the wake gets a NAK
    static task automatic run_lp_nop();
      longint naks;
      apb_write(LP_REG_CTRL, LP_CTRL_ENABLED);
      lp_traffic(flits);
      naks = la.naks_received;
      la.bad_nops = 1;
      repeat (1000) @(posedge clk);
      check(la.naks_received == naks + 1, $sformatf(
            "NAKs after the bad NOP: %0d", la.naks_received - naks));
      lp_enter(0);
      lp_wake(0);
      la.bad_payloads = 1;
      la.add_payloads(0, 3);
      repeat (2000) @(posedge clk);
      check(la.naks_received == naks + 2, $sformatf(
            "NAKs after the bad payload flit: %0d", la.naks_received - naks));
      drain();
    endtask

    // a second low-power period follows, woken by both neighbors at once
    static task automatic run_lp_wake(input int source);
      apb_write(LP_REG_CTRL, LP_CTRL_ENABLED);
      lp_traffic(flits);
      lp_enter((source == 1) ? 0 : 1);
      repeat (3000) @(posedge clk);
      lp_wake(source);
      lp_traffic(flits);
      lp_enter((source == 1) ? 1 : 0);
      lp_wake(3);
      lp_traffic(flits / 2);
      lp_expect_reg(LP_REG_ERRLOG_CODE, 0, "after clean low-power periods");

      // each wake is a retrain of both hops
      lp_expect_reg(LP_REG_IRQ_STATUS, 32'h1 << LP_IRQ_RETRAIN | 32'h2 << LP_IRQ_RETRAIN,
                    "after clean low-power periods");
      lp_expect_reg(LP_REG_A_RETRAINS, 2, "after two wakes");
      lp_expect_reg(LP_REG_B_RETRAINS, 2, "after two wakes");
    endtask

    // LP_EN cleared while a request is pending declines it at once, then the other neighbor asks
    static task automatic run_lp_en_cleared(input int first);
      apb_write(LP_REG_CTRL, LP_CTRL_ENABLED);
      apb_write(LP_REG_CFG, LP_CFG_LONGEST);
      lp_traffic(flits);
      lp_mark_counts();
      lp_ask(first);
      lp_wait_status((first == 0) ? LP_A_PENDING : LP_B_PENDING, "with one request pending");
      apb_write(LP_REG_CTRL, LP_CTRL_DEFAULT);
      lp_await(first, LP_DECLINE, 1);
      lp_expect_reg(LP_REG_STATUS, 0, "after LP_EN was cleared");
      lp_ask(1 - first);
      lp_await(1 - first, LP_DECLINE, 1);
      repeat (2000) @(posedge clk);
      check(lp_new_any(0) == 1 && lp_new_any(1) == 1, "LP messages besides one decline each");
      lp_expect_reg(LP_REG_STATUS, 0, "after LP_EN was cleared");
      lp_traffic(flits / 4);
    endtask

    // A's request is pending when a front end reset retrains hop A, and B asks during the retrain
    static task automatic run_lp_retrain();
      bit [31:0] value;
      int waited;
      apb_write(LP_REG_CTRL, LP_CTRL_ENABLED);
      lp_traffic(flits);
      lp_mark_counts();
      lp_ask(0);
      lp_wait_status(LP_A_PENDING, "with A pending");
      @(negedge a_rx_clk);
      a_rx_rst_n = 1'b0;
      repeat (10) @(negedge a_rx_clk);
      a_rx_rst_n = 1'b1;
      waited = 0;
      do begin
        apb_read(LP_REG_A_STATUS, value);
        waited += 4;
      end while (value[3:0] != 4'(ST_RETRAIN) && waited < LP_ANSWER_WAIT);
      check(value[3:0] == 4'(ST_RETRAIN), $sformatf("A_STATUS 0x%08h after the front end reset", value));
      lp_ask(1);
      lp_await(0, LP_DECLINE, 1);
      lp_await(1, LP_DECLINE, 1);
      check(lp_new(0, LP_GRANT) == 0 && lp_new(1, LP_GRANT) == 0, "granted during a retrain");
      wait_active();
      lp_check_active("after the retrain");
      lp_wait_status(0, "after the decline");
      lp_traffic(flits / 2);
      lp_enter(1);
      lp_wake(2);
      lp_traffic(flits / 2);
    endtask

    // kind 0 rst_n, 1 a_rx_rst_n, 2 b_rx_rst_n
    static task automatic run_lp_reset(input int kind);
      bit [31:0] value;
      bit err;
      int completed;
      apb_write(LP_REG_CTRL, LP_CTRL_ENABLED);
      lp_traffic(flits);
      lp_enter(0);
      repeat (2000) @(posedge clk);

      if (kind == 0) begin
        // everything is cleared, and both hops come up fresh
        lp_watch_idle = 1'b0;
        lp_state_cleared = 1'b1;
        lp_mark_counts();
        @(negedge clk);
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        check(a_tx_idle == '1 && b_tx_idle == '1 && a_tx_data == '0 && b_tx_data == '0,
              "transmit lanes in reset");
        check(!a_sb_tx_clk && !a_sb_tx_data && !b_sb_tx_clk && !b_sb_tx_data && !pready && !irq,
              "sideband, pready or irq high in reset");
        repeat (18) @(negedge clk);
        #(PERIOD / 4.0);
        rst_n = 1'b1;
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = LP_REG_STATUS;
        @(posedge clk);
        #(PERIOD / 4.0);
        penable = 1'b1;
        @(negedge clk);
        check(!pready, "APB access would complete on the second edge after reset");
        @(negedge clk);
        completed = 3;
        while (!pready && completed < 100) begin
          @(negedge clk);
          completed++;
        end
        check(completed == 4, $sformatf(
              "APB access completed on edge %0d after reset, not the fourth", completed));
        check(prdata == 0 && !pslverr, $sformatf("LP_STATUS 0x%08h after reset", prdata));
        @(posedge clk);
        #(PERIOD / 4.0);
        psel = 1'b0;
        penable = 1'b0;
        while (la.clears < 2 || lb.clears < 2) @(posedge clk);
        wait_active();
        $display("%0t both hops ACTIVE again after rst_n", $realtime);
        check(!u_nbr_a.last_peer_kept && !u_nbr_b.last_peer_kept, "retimer sent kept 1 after rst_n");
        check(lp_new_any(0) == 0 && lp_new_any(1) == 0, "LP message after rst_n in LOW_POWER");
        lp_expect_reg(LP_REG_CTRL, LP_CTRL_DEFAULT, "after rst_n");
        lp_expect_reg(LP_REG_STATUS, 0, "after rst_n");
        lp_check_active("after rst_n");
        lp_traffic(flits);
        check(sb.lost_all() == 0, "flits lost, though none were held in low power");
        return;
      end

      // A receive front end reset retrains only an ACTIVE hop, so the retimer stays in LOW_POWER.
      if (kind == 1) begin
        @(negedge a_rx_clk);
        a_rx_rst_n = 1'b0;
        repeat (10) @(negedge a_rx_clk);
        a_rx_rst_n = 1'b1;
      end else begin
        @(negedge b_rx_clk);
        b_rx_rst_n = 1'b0;
        repeat (10) @(negedge b_rx_clk);
        b_rx_rst_n = 1'b1;
      end
      lp_apb(1'b0, LP_REG_STATUS, 32'd0, value, err);
      check(value == LP_LOW_POWER && !err, $sformatf(
            "LP_STATUS 0x%08h in the first cycle after the front end reset", value));
      repeat (5000) @(posedge clk);
      lp_check_low_power("after a front end reset");
      check(lp_new_any(0) == 2 && lp_new_any(1) == 2, "LP messages after a front end reset");
      lp_wake(2);
      lp_traffic(flits);
    endtask

    static task automatic run_lp_disabled();
      lp_expect_reg(LP_REG_CTRL, LP_CTRL_DEFAULT, "after reset");
      apb_write(LP_REG_CFG, LP_CFG_LONGEST);
      lp_traffic(flits);
      lp_watch_busy = 1'b1;
      lp_mark_counts();
      lp_ask(0);
      lp_await(0, LP_DECLINE, 1);
      lp_ask(1);
      lp_await(1, LP_DECLINE, 1);
      lp_ask(0);
      lp_ask(1);
      lp_await(0, LP_DECLINE, 2);
      lp_await(1, LP_DECLINE, 2);
      repeat (2000) @(posedge clk);
      for (int p = 0; p < 2; p++)
      check(lp_new_any(p) == 2, $sformatf(
            "neighbor %s received %0d LP messages besides two declines", port_name(p), lp_new_any(
            p) - 2));
      lp_expect_reg(LP_REG_STATUS, 0, "with LP_EN clear");
      lp_watch_busy = 1'b0;
      lp_traffic(flits / 4);
    endtask

    // ------------------------------------------------------------------------------------------
    // sideband reports
    // ------------------------------------------------------------------------------------------
    static function automatic int sb_reports(input int port);
      return (port == 0) ? u_nbr_a.err_rpt_log.size() : u_nbr_b.err_rpt_log.size();
    endfunction

    static function automatic int sb_irqs(input int port);
      return (port == 0) ? u_nbr_a.irq_log.size() : u_nbr_b.irq_log.size();
    endfunction

    static function automatic bit [47:0] sb_report_body(input int port, input int index);
      return (port == 0) ? u_nbr_a.err_rpt_log[index].body : u_nbr_b.err_rpt_log[index].body;
    endfunction

    static function automatic bit sb_irq_level(input int port, input int index);
      return (port == 0) ? u_nbr_a.irq_log[index].body[0] : u_nbr_b.irq_log[index].body[0];
    endfunction

    // every neighbor selected in dest gets exactly the IRQ messages listed, the others none
    static task automatic sb_expect_irqs(input int previous[2], input bit [2:0] dest,
                                         input bit level, input string what);
      int waited;
      waited = 0;
      while (waited < 3000 && !((!dest[1] || sb_irqs(0) > previous[0]) &&
                                (!dest[2] || sb_irqs(1) > previous[1]))) begin
        @(posedge clk);
        waited++;
      end
      repeat (1000) @(posedge clk);
      for (int p = 0; p < 2; p++) begin
        if (dest[1+p]) begin
          check(sb_irqs(p) == previous[p] + 1 && sb_irq_level(p, sb_irqs(p) - 1) == level, $sformatf(
                "neighbor %s: %0d IRQ messages %s, expected one with level %0d", port_name(p),
                sb_irqs(p) - previous[p], what, level));
        end else begin
          check(sb_irqs(p) == previous[p], $sformatf(
                "neighbor %s: IRQ message %s though not selected", port_name(p), what));
        end
      end
    endtask

    // a CRC failure on a payload flit from neighbor `port`, and the header it carried
    static task automatic sb_bad_flit(input int port, output bit [31:0] header);
      int sent;
      sent = links[port].tx_log.size();
      links[port].bad_payloads = 1;
      links[port].add_payloads(2, 1);
      header = '0;
      while (links[port].bad_payloads > 0) @(posedge clk);
      for (int i = sent; i < links[port].tx_log.size(); i++)
      if (links[port].tx_log[i][1:0] == TYPE_PAYLOAD) begin
        header = links[port].tx_log[i][31:0];
        break;
      end
    endtask

    static task automatic sb_expect_report(input int previous[2], input bit [2:0] dest,
                                           input int port, input bit [31:0] header,
                                           input string what);
      bit [47:0] body;
      int waited;
      waited = 0;
      while (waited < 3000 && !((!dest[1] || sb_reports(0) > previous[0]) &&
                                (!dest[2] || sb_reports(1) > previous[1]))) begin
        @(posedge clk);
        waited++;
      end
      repeat (1000) @(posedge clk);
      for (int p = 0; p < 2; p++) begin
        if (!dest[1+p]) begin
          check(sb_reports(p) == previous[p], $sformatf(
                "neighbor %s: ERR_RPT %s though not selected", port_name(p), what));
          continue;
        end
        check(sb_reports(p) == previous[p] + 1, $sformatf(
              "neighbor %s: %0d ERR_RPT %s, expected one", port_name(p), sb_reports(p) - previous[p],
              what));
        if (sb_reports(p) == 0) continue;
        body = sb_report_body(p, sb_reports(p) - 1);
        check(body[7:0] == LP_LOG_CRC && body[8] == port[0] && body[47:16] == header, $sformatf(
              "neighbor %s: ERR_RPT body 0x%012h %s, expected code %0d port %0d detail 0x%08h",
              port_name(p), body, what, LP_LOG_CRC, port, header));
      end
    endtask

    static task automatic sb_expect_log(input int port, input bit [31:0] header);
      bit [31:0] value;
      apb_read(LP_REG_ERRLOG_CODE, value);
      check(value == (LP_LOG_VALID | (32'(port) << 8) | 32'(LP_LOG_CRC)), $sformatf(
            "ERRLOG_CODE 0x%08h after a CRC failure on port %s", value, port_name(port)));
      lp_expect_reg(LP_REG_ERRLOG_DETAIL, header, "after a CRC failure");
    endtask

    static function automatic void sb_counts(output int reports[2], output int irqs[2]);
      reports = '{sb_reports(0), sb_reports(1)};
      irqs = '{sb_irqs(0), sb_irqs(1)};
    endfunction

    static task automatic run_sb_reports();
      int reports[2];
      int irqs[2];
      bit [31:0] header;
      la.record_tx = 1'b1;
      lb.record_tx = 1'b1;
      lp_traffic(flits / 2);
      lp_expect_reg(LP_REG_IRQ_STATUS, 0, "after link-up");
      lp_expect_reg(LP_REG_IRQ_DEST, 32'h1, "after reset");
      check(sb_reports(0) + sb_reports(1) + sb_irqs(0) + sb_irqs(1) == 0,
            "report or IRQ messages before any error");

      // logged error to both neighbors and the pin
      sb_counts(reports, irqs);
      apb_write(LP_REG_IRQ_DEST, 32'h7);
      apb_write(LP_REG_IRQ_ENABLE, 32'h1 << LP_IRQ_CRC);
      repeat (1000) @(posedge clk);
      check(sb_irqs(0) == irqs[0] && sb_irqs(1) == irqs[1], "IRQ message without a level change");
      sb_bad_flit(0, header);
      sb_expect_report(reports, 3'b111, 0, header, "for a CRC failure on port A");
      sb_expect_irqs(irqs, 3'b111, 1'b1, "for a CRC failure on port A");
      check(irq, "irq low with an enabled status bit and the pin selected");
      sb_expect_log(0, header);

      // clearing the status drops the level, the log stays
      sb_counts(reports, irqs);
      apb_write(LP_REG_IRQ_STATUS, 32'h1 << LP_IRQ_CRC);
      check(!irq, "irq still high after the status bit was cleared");
      sb_expect_irqs(irqs, 3'b111, 1'b0, "after clearing IRQ_STATUS");

      // a failure while the log is full is not reported
      sb_counts(reports, irqs);
      sb_bad_flit(0, header);
      sb_expect_irqs(irqs, 3'b111, 1'b1, "for a second CRC failure");
      check(sb_reports(0) == reports[0] && sb_reports(1) == reports[1],
            "ERR_RPT for an error that found the log full");

      // messages follow the level whatever the pin does
      apb_write(LP_REG_IRQ_DEST, 32'h6);
      check(!irq, "irq high with the pin deselected");
      sb_counts(reports, irqs);
      apb_write(LP_REG_IRQ_ENABLE, 32'h0);
      sb_expect_irqs(irqs, 3'b110, 1'b0, "after IRQ_ENABLE was cleared");
      sb_counts(reports, irqs);
      apb_write(LP_REG_IRQ_ENABLE, 32'h1 << LP_IRQ_CRC);
      sb_expect_irqs(irqs, 3'b110, 1'b1, "after IRQ_ENABLE was set");

      // only A selected, then B is selected with its last level out of date
      apb_write(LP_REG_IRQ_DEST, 32'h2);
      sb_counts(reports, irqs);
      apb_write(LP_REG_IRQ_ENABLE, 32'h0);
      sb_expect_irqs(irqs, 3'b010, 1'b0, "with only A selected");
      sb_counts(reports, irqs);
      apb_write(LP_REG_IRQ_DEST, 32'h4);
      sb_expect_irqs(irqs, 3'b100, 1'b0, "when B is selected after missing a change");

      // a logged error of port B to B and the pin
      apb_write(LP_REG_IRQ_STATUS, 32'h3FFF);
      apb_write(LP_REG_ERRLOG_CODE, LP_LOG_VALID);
      lp_expect_reg(LP_REG_ERRLOG_CODE, 0, "after clearing the log");
      lp_expect_reg(LP_REG_ERRLOG_DETAIL, 0, "after clearing the log");
      apb_write(LP_REG_IRQ_DEST, 32'h5);
      apb_write(LP_REG_IRQ_ENABLE, 32'h1 << (LP_IRQ_CRC + 1));
      sb_counts(reports, irqs);
      sb_bad_flit(1, header);
      sb_expect_report(reports, 3'b101, 1, header, "for a CRC failure on port B");
      sb_expect_irqs(irqs, 3'b101, 1'b1, "for a CRC failure on port B");
      check(irq, "irq low after a CRC failure on port B");
      sb_expect_log(1, header);
      sb_counts(reports, irqs);
      apb_write(LP_REG_IRQ_STATUS, 32'h1 << (LP_IRQ_CRC + 1));
      check(!irq, "irq high after clearing the port B status bit");
      sb_expect_irqs(irqs, 3'b101, 1'b0, "after clearing the port B status bit");

      // levels alternate at each neighbor
      for (int p = 0; p < 2; p++)
      for (int i = 1; i < sb_irqs(p); i++)
      check(sb_irq_level(p, i) != sb_irq_level(p, i - 1), $sformatf(
            "neighbor %s received IRQ level %0d twice in a row", port_name(p), sb_irq_level(p, i)));
      lp_traffic(flits / 4);
    endtask

    // ------------------------------------------------------------------------------------------
    // concurrent register requests
    // ------------------------------------------------------------------------------------------
    // Neighbor A's request to LP_CFG meets an APB access `offset` cycles after the request started
    // on the wire. The ports cannot show in which cycle the request is served, so the sweep only
    // shows a single order for every offset, the same in all three kinds, with both orders seen.
    // The csr checker asserts APB first within the cycle itself.
    static task automatic sb_trial(input int kind, input int offset, output bit apb_first);
      bit [31:0] initial_value;
      bit [31:0] apb_value;
      bit [31:0] sb_value;
      bit [31:0] sb_data;
      bit [31:0] apb_data;
      bit [31:0] final_value;
      bit sb_err;
      bit apb_err;
      int logged;
      initial_value = 32'h0111;
      apb_value = 32'h0AAA;
      sb_value = 32'h0555;
      apb_first = 1'b0;
      apb_write(LP_REG_CFG, initial_value);
      repeat (600) @(posedge clk);
      logged = u_nbr_a.sb_tx_log.size();
      fork
        begin
          if (kind == SB_KIND_SB_READ) u_nbr_a.reg_read(LP_REG_CFG, sb_data, sb_err);
          else u_nbr_a.reg_write(LP_REG_CFG, sb_value, sb_err);
        end
        begin
          forever begin
            @(posedge clk);
            if (u_nbr_a.sb_tx_log.size() > logged) begin
              if (u_nbr_a.sb_tx_log[logged].opcode inside {SB_REG_RD, SB_REG_WR}) break;
              logged++;
            end
          end
          repeat (offset) @(posedge clk);
          @(negedge clk);
          lp_apb(kind != SB_KIND_APB_READ, LP_REG_CFG, apb_value, apb_data, apb_err);
        end
      join
      apb_read(LP_REG_CFG, final_value);
      check(!sb_err && !apb_err, $sformatf("error on concurrent access at offset %0d", offset));
      case (kind)
        SB_KIND_WRITES: begin
          apb_first = (final_value == sb_value);
          check(final_value == sb_value || final_value == apb_value, $sformatf(
                "LP_CFG 0x%08h after two writes at offset %0d", final_value, offset));
        end
        SB_KIND_SB_READ: begin
          apb_first = (sb_data == apb_value);
          check((sb_data == apb_value || sb_data == initial_value) && final_value == apb_value,
                $sformatf("sideband read 0x%08h, LP_CFG 0x%08h at offset %0d", sb_data,
                          final_value, offset));
        end
        default: begin
          apb_first = (apb_data == initial_value);
          check((apb_data == sb_value || apb_data == initial_value) && final_value == sb_value,
                $sformatf("APB read 0x%08h, LP_CFG 0x%08h at offset %0d", apb_data, final_value,
                          offset));
        end
      endcase
    endtask

    // A and B write LP_CFG, B's request starting `offset` cycles after A's; true if B's lands last
    static task automatic sb_pair_trial(input int offset, output bit b_last);
      bit [31:0] value;
      bit err_a;
      bit err_b;
      apb_write(LP_REG_CFG, 32'h0111);
      repeat (600) @(posedge clk);
      @(posedge clk);
      fork
        begin
          if (offset < 0) repeat (-offset) @(posedge clk);
          u_nbr_a.reg_write(LP_REG_CFG, 32'h0555, err_a);
        end
        begin
          if (offset > 0) repeat (offset) @(posedge clk);
          u_nbr_b.reg_write(LP_REG_CFG, 32'h0333, err_b);
        end
      join
      apb_read(LP_REG_CFG, value);
      check(!err_a && !err_b && (value == 32'h0555 || value == 32'h0333), $sformatf(
            "LP_CFG 0x%08h after two sideband writes at offset %0d", value, offset));
      b_last = (value == 32'h0333);
    endtask

    static function automatic int sb_boundary(input bit first[SB_SWEEP_LAST+1], input string what);
      int boundary;
      boundary = -1;
      for (int d = SB_SWEEP_FIRST; d <= SB_SWEEP_LAST; d++) begin
        if (first[d] && d > SB_SWEEP_FIRST && !first[d-1])
          check(1'b0, $sformatf("%s: order changes back at offset %0d", what, d));
        if (first[d]) boundary = d;
      end
      check(first[SB_SWEEP_FIRST] && !first[SB_SWEEP_LAST], $sformatf(
            "%s: the sweep did not see both orders", what));
      return boundary;
    endfunction

    static task automatic run_sb_concurrent();
      bit first[3][SB_SWEEP_LAST+1];
      int boundary[3];
      bit b_last[9];
      string names[3];
      names = '{"two writes", "sideband read", "APB read"};
      for (int kind = 0; kind < 3; kind++) begin
        for (int d = SB_SWEEP_FIRST; d <= SB_SWEEP_LAST; d++) sb_trial(kind, d, first[kind][d]);
        boundary[kind] = sb_boundary(first[kind], names[kind]);
        $display("%s: APB first up to offset %0d", names[kind], boundary[kind]);
      end
      check(boundary[0] == boundary[1] && boundary[1] == boundary[2], $sformatf(
            "the order changes at offsets %0d, %0d and %0d", boundary[0], boundary[1], boundary[2]));

      // Both sideband receivers sample in the same clk cycle at offset 0, so A is served first.
      for (int d = -4; d <= 4; d++) sb_pair_trial(d, b_last[d+4]);
      for (int d = -4; d <= 4; d++) $display("sideband B %0d cycles after A: B last %0d", d, b_last[d+4]);
      for (int d = -3; d <= 4; d++)
      check(!(b_last[d+3] && !b_last[d+4]), $sformatf("order of A and B changes back at %0d", d));
      check(b_last[4], "sideband A and B in the same cycle, B not served last");
      check(!b_last[0] && b_last[8], "the pair sweep did not see both orders");
      lp_traffic(flits / 4);
    endtask

    // Saturating traffic while both neighbors read and write their own port's FLITS_TX. Writes are
    // refused, and reads that meet an increment must lose no count, so the reads add up.
    static task automatic run_sb_counter_race();
      longint total[2];
      bit [31:0] value;
      bit err[2];
      bit [31:0] data[2];
      for (int s = 0; s < 4; s++) begin
        la.send_limit[s] = -1;
        lb.send_limit[s] = -1;
      end
      total = '{0, 0};
      set_saturate(1'b1);
      wait_delivered(flits / 8);
      for (int i = 0; i < 40; i++) begin
        fork
          u_nbr_a.reg_write(LP_REG_A_FLITS_TX, 32'h0, err[0]);
          u_nbr_b.reg_write(LP_REG_B_FLITS_TX, 32'hFFFF_FFFF, err[1]);
        join
        check(err[0] && err[1], "sideband write to a counter accepted");
        fork
          u_nbr_a.reg_read(LP_REG_A_FLITS_TX, data[0], err[0]);
          u_nbr_b.reg_read(LP_REG_B_FLITS_TX, data[1], err[1]);
        join
        check(!err[0] && !err[1], "sideband counter read answered with an error");
        total[0] += longint'(data[0]);
        total[1] += longint'(data[1]);
        repeat (prng_below(rng, 16)) @(posedge clk);
      end
      wait_delivered(flits);
      drain();
      apb_read(LP_REG_A_FLITS_TX, value);
      total[0] += longint'(value);
      apb_read(LP_REG_B_FLITS_TX, value);
      total[1] += longint'(value);
      for (int p = 0; p < 2; p++) begin
        longint forwarded_total;
        forwarded_total = 0;
        for (int s = 0; s < NUM_STACKS; s++) forwarded_total += sb.delivered[1-p][s];
        check(total[p] == forwarded_total, $sformatf(
              "FLITS_TX of port %s adds up to %0d, %0d flits were sent", port_name(p), total[p],
              forwarded_total));
      end
    endtask

    // ------------------------------------------------------------------------------------------
    // dispatch
    // ------------------------------------------------------------------------------------------
    static task automatic run_lp_group(input string name, output bit found);
      string side;
      int first;
      if (!$value$plusargs("lp_first=%s", side)) side = "a";
      first = (side == "b") ? 1 : (side == "both") ? 2 : 0;
      found = 1'b1;
      case (name)
        "lp_order": run_lp_order(first);
        "lp_timeout": run_lp_timeout(first);
        "lp_payload": run_lp_payload(first);
        "lp_replay": run_lp_replay();
        "lp_cross": run_lp_cross(1'b0);
        "lp_flit_at_grant": run_lp_cross(1'b1);
        "lp_nop": run_lp_nop();
        "lp_wake_a": run_lp_wake(0);
        "lp_wake_b": run_lp_wake(1);
        "lp_wake_reg": run_lp_wake(2);
        "lp_wake_sb": run_lp_wake(4);
        "lp_wake_detect": run_lp_wake(5);
        "lp_reset": run_lp_reset(0);
        "lp_reset_a_rx": run_lp_reset(1);
        "lp_reset_b_rx": run_lp_reset(2);
        "lp_disabled": run_lp_disabled();
        "lp_en_cleared": run_lp_en_cleared(first);
        "lp_retrain": run_lp_retrain();
        "sb_reports": run_sb_reports();
        "sb_concurrent": run_sb_concurrent();
        "sb_counter_race": run_sb_counter_race();
        default: found = 1'b0;
      endcase
      if (found)
        check(u_nbr_a.protocol_errors == 0 && u_nbr_b.protocol_errors == 0, $sformatf(
              "neighbors saw %0d and %0d protocol errors (LP messages out of step among them)",
              u_nbr_a.protocol_errors, u_nbr_b.protocol_errors));
    endtask
  endclass
