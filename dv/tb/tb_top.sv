// Link-up, register access and reset tests of mrt_top against behavioral neighbors.
`timescale 1ns / 1fs
module tb_top #(
    parameter int NUM_STACKS = 4,
    parameter int SFB_DEPTH  = 64,
    parameter int RPLY_DEPTH = 64,
    parameter int EB_DEPTH   = 8
);
  import tb_pkg::*;
  /* verilator lint_off UNUSEDSIGNAL */  // register words are read whole and checked by field

  // registers
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_PARAM = 12'h004;
  localparam bit [11:0] REG_SKIP_INTERVAL = 12'h00C;
  localparam bit [11:0] REG_LP_CFG = 12'h020;
  localparam bit [11:0] REG_A_STATUS = 12'h040;
  localparam bit [11:0] REG_A_RX_LANES = 12'h044;
  localparam bit [11:0] REG_A_TX_LANES = 12'h048;
  localparam bit [11:0] REG_B_OFFSET = 12'h010;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h080;
  localparam bit [11:0] REG_ERRLOG_CODE = 12'h08C;
  localparam bit [11:0] REG_UNMAPPED = 12'h0FC;
  localparam bit [11:0] REG_A_COUNTERS = 12'h100;
  localparam bit [11:0] REG_B_COUNTERS = 12'h140;
  localparam bit [31:0] ID_VALUE = 32'h4D52_5401;

  // per-hop counters
  localparam int CNT_CRC_FAIL = 1;
  localparam int CNT_UNCORRECTABLE = 2;
  localparam int CNT_RETRAINS = 7;
  localparam int CNT_PROTO_ERR = 9;
  localparam int CNT_SKIP_DEL = 12;
  localparam int CNT_SKIP_INS = 13;
  localparam int CNT_EB_ERR = 14;

  // IRQ_STATUS bits of port A, port B at the next bit
  localparam int IRQ_RETRAIN = 2;
  localparam int IRQ_SIDEBAND = 12;
  // a front end reset may cut a flit: retrain, CRC or uncorrectable, elastic buffer error
  localparam bit [31:0] RX_RESET_IRQS = 32'h0000_0144;
  localparam bit [7:0] LOG_CRC = 8'h01;
  localparam bit [7:0] LOG_UNCORRECTABLE = 8'h02;
  localparam bit [7:0] LOG_EB_OVER = 8'h09;
  localparam bit [7:0] LOG_EB_UNDER = 8'h0A;
  localparam bit [7:0] LOG_LANE_LOSS = 8'h0B;
  localparam bit [7:0] LOG_SB_CRC = 8'h0D;

  `include "tb_harness.svh"

  int errors;
  longint cycles;
  int timeout_cycles;
  string test_name;
  bit monitor_lanes;
  bit watch_a_active;
  bit watch_b_active;
  int lane_errors;

  initial begin
    errors = 0;
    cycles = 0;
    timeout_cycles = 200000;
    monitor_lanes = 1'b0;
    watch_a_active = 1'b0;
    watch_b_active = 1'b0;
    lane_errors = 0;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > longint'(timeout_cycles)) begin
      $display("FAIL tb_top %s: watchdog after %0d cycles, neighbor states %0d and %0d", test_name,
               cycles, u_nbr_a.state, u_nbr_b.state);
      $fatal(1);
    end
  end

  // ------------------------------------------------------------------
  // checks
  // ------------------------------------------------------------------
  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR %t %s", $realtime, what);
    end
  endtask

  task automatic finish();
    if (errors == 0) begin
      $display("PASS tb_top %s", test_name);
      $finish;
    end else begin
      $display("FAIL tb_top %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  endtask

  task automatic check_reset_outputs(input string when);
    check(a_tx_idle == '1 && b_tx_idle == '1, {"tx lanes not idle in reset, ", when});
    check(a_tx_data == '0 && b_tx_data == '0, {"tx data not zero in reset, ", when});
    check(!a_sb_tx_clk && !a_sb_tx_data && !b_sb_tx_clk && !b_sb_tx_data, {
          "sideband outputs not low in reset, ", when});
    check(!pready && !irq, {"pready or irq high in reset, ", when});
  endtask

  // status words of both ports
  task automatic read_status(output bit [31:0] status_a, output bit [31:0] status_b);
    apb_read(REG_A_STATUS, status_a);
    apb_read(REG_A_STATUS + REG_B_OFFSET, status_b);
  endtask

  task automatic wait_both_active();
    bit [31:0] status_a;
    bit [31:0] status_b;
    forever begin
      read_status(status_a, status_b);
      if (status_a[3:0] == 4'(ST_ACTIVE) && status_b[3:0] == 4'(ST_ACTIVE) &&
          u_nbr_a.state == ST_ACTIVE && u_nbr_b.state == ST_ACTIVE)
        break;
      repeat (64) @(posedge clk);
    end
    $display("%t both hops ACTIVE after %0d cycles", $realtime, cycles);
  endtask

  // lanes of one port against what its neighbor reported and the channel routing
  task automatic check_port_lanes(input string port, input bit [11:0] base, input int width,
                                  input bit [17:0] nbr_sent_mask, input bit [17:0] nbr_peer_mask,
                                  input int route[18]);
    bit [31:0] status;
    bit [31:0] rx_lanes;
    bit [31:0] tx_lanes;
    bit [17:0] expected_rx;
    apb_read(base, status);
    apb_read(base + (REG_A_RX_LANES - REG_A_STATUS), rx_lanes);
    apb_read(base + (REG_A_TX_LANES - REG_A_STATUS), tx_lanes);
    check(status[4] == (width == 8), $sformatf(
          "port %s STATUS 0x%08h, expected width %0d", port, status, width));
    check(status[5], $sformatf("port %s STATUS 0x%08h without kept while active", port, status));
    check(tx_lanes[17:0] == lowest_lanes(nbr_sent_mask, width), $sformatf(
          "port %s TX_LANES 0x%05h, neighbor reported good lanes 0x%05h",
          port,
          tx_lanes,
          nbr_sent_mask
          ));
    expected_rx = '0;
    for (int t = 0; t < 18; t++) if (nbr_peer_mask[t]) expected_rx[route[t]] = 1'b1;
    check(rx_lanes[17:0] == expected_rx, $sformatf(
          "port %s RX_LANES 0x%05h, expected 0x%05h from the lanes it reported",
          port,
          rx_lanes,
          expected_rx
          ));
  endtask

  task automatic check_lanes(input int width_a, input int width_b);
    check(u_nbr_a.width8 == (width_a == 8), "width seen by neighbor A");
    check(u_nbr_b.width8 == (width_b == 8), "width seen by neighbor B");
    check_port_lanes("A", REG_A_STATUS, width_a, u_nbr_a.sent_mask, u_nbr_a.peer_mask,
                     u_ch_a_rx.route);
    check_port_lanes("B", REG_A_STATUS + REG_B_OFFSET, width_b, u_nbr_b.sent_mask,
                     u_nbr_b.peer_mask, u_ch_b_rx.route);
  endtask

  // unused transmit lanes idle with zero data while the hop is active
  function automatic int idle_mismatch(input bit [575:0] data, input bit [17:0] idle,
                                       input bit [17:0] used);
    int n;
    n = 0;
    if (idle != ~used) n++;
    for (int p = 0; p < 18; p++) if (!used[p] && data[32*p+:32] != 0) n++;
    return n;
  endfunction

  /* verilator lint_off BLKSEQ */  // monitors share the error counters with the test tasks
  always @(negedge clk) begin
    int n;
    if (monitor_lanes) begin
      n = idle_mismatch(a_tx_data, a_tx_idle,
                        lowest_lanes(u_nbr_a.sent_mask, u_nbr_a.width8 ? 8 : 16));
      n += idle_mismatch(
          b_tx_data, b_tx_idle, lowest_lanes(u_nbr_b.sent_mask, u_nbr_b.width8 ? 8 : 16)
      );
      if (n > 0) begin
        lane_errors++;
        if (lane_errors <= 4)
          $display("ERROR %t unused transmit lanes not idle or not zero", $realtime);
      end
    end
    if (watch_a_active && u_nbr_a.state != ST_ACTIVE) begin
      errors++;
      watch_a_active = 1'b0;
      $display("ERROR %t neighbor A left ACTIVE", $realtime);
    end
    if (watch_b_active && u_nbr_b.state != ST_ACTIVE) begin
      errors++;
      watch_b_active = 1'b0;
      $display("ERROR %t neighbor B left ACTIVE", $realtime);
    end
  end
  /* verilator lint_on BLKSEQ */

  // wait for count flits at both neighbors, with no bad flit among them
  task automatic run_traffic(input int count);
    longint good_a;
    longint good_b;
    longint bad_a;
    longint bad_b;
    good_a = u_nbr_a.rx_good;
    good_b = u_nbr_b.rx_good;
    bad_a = u_nbr_a.rx_bad;
    bad_b = u_nbr_b.rx_bad;
    monitor_lanes = 1'b1;
    watch_a_active = 1'b1;
    watch_b_active = 1'b1;
    while (u_nbr_a.rx_good < good_a + longint'(count) || u_nbr_b.rx_good < good_b + longint'(count))
      @(posedge clk);
    monitor_lanes  = 1'b0;
    watch_a_active = 1'b0;
    watch_b_active = 1'b0;
    check(u_nbr_a.rx_bad == bad_a, $sformatf("neighbor A saw %0d bad flits", u_nbr_a.rx_bad - bad_a
          ));
    check(u_nbr_b.rx_bad == bad_b, $sformatf("neighbor B saw %0d bad flits", u_nbr_b.rx_bad - bad_b
          ));
    $display("%t %0d flits received by each neighbor", $realtime, count);
  endtask

  // a front end reset may cut a flit, so its port may count it as bad
  task automatic check_counters(input string port, input bit [11:0] base,
                                input bit front_end_reset);
    bit [31:0] value;
    apb_read(base + 12'(4 * CNT_CRC_FAIL), value);
    check(front_end_reset || value == 0, $sformatf("port %s CRC_FAIL %0d", port, value));
    apb_read(base + 12'(4 * CNT_UNCORRECTABLE), value);
    check(front_end_reset || value == 0, $sformatf("port %s UNCORRECTABLE %0d", port, value));
    apb_read(base + 12'(4 * CNT_PROTO_ERR), value);
    check(value == 0, $sformatf("port %s PROTO_ERR %0d", port, value));
    apb_read(base + 12'(4 * CNT_EB_ERR), value);
    check(front_end_reset || value == 0, $sformatf("port %s EB_ERR %0d", port, value));
    apb_read(base + 12'(4 * CNT_RETRAINS), value);
    check(front_end_reset ? value >= 1 : value == 0, $sformatf("port %s RETRAINS %0d", port, value
          ));
    apb_read(base + 12'(4 * CNT_SKIP_DEL), value);
    $display("port %s: skip sets deleted %0d", port, value);
    apb_read(base + 12'(4 * CNT_SKIP_INS), value);
    $display("port %s: skip sets inserted %0d", port, value);
  endtask

  task automatic check_neighbors(input int skip_interval);
    check(u_nbr_a.protocol_errors == 0 && u_nbr_b.protocol_errors == 0,
          "neighbors saw protocol errors");
    check(u_nbr_a.sb_crc_errors == 0 && u_nbr_b.sb_crc_errors == 0, $sformatf(
          "sideband CRC errors at the neighbors, %0d and %0d",
          u_nbr_a.sb_crc_errors,
          u_nbr_b.sb_crc_errors
          ));
    check(u_nbr_a.rx_skips > 0 && u_nbr_b.rx_skips > 0, "no skip set from the retimer");
    // a flit already chosen when the interval expires may still go first
    check(
        u_nbr_a.rx_skip_gap_max <= skip_interval + 4 && u_nbr_b.rx_skip_gap_max <= skip_interval + 4,
        $sformatf(
        "skip sets %0d and %0d beats apart, interval %0d",
        u_nbr_a.rx_skip_gap_max,
        u_nbr_b.rx_skip_gap_max,
        skip_interval
        ));
    check(lane_errors == 0, $sformatf("%0d cycles with wrong idle lanes", lane_errors));
    $display(
        "neighbor A: good %0d bad %0d skips %0d retrains %0d; B: good %0d bad %0d skips %0d retrains %0d",
        u_nbr_a.rx_good, u_nbr_a.rx_bad, u_nbr_a.rx_skips, u_nbr_a.retrains, u_nbr_b.rx_good,
        u_nbr_b.rx_bad, u_nbr_b.rx_skips, u_nbr_b.retrains);
  endtask

  // ------------------------------------------------------------------
  // tests
  // ------------------------------------------------------------------
  task automatic test_sideband_registers();
    bit [31:0] data;
    bit [31:0] data_b;
    bit err;
    bit err_b;
    bit [31:0] param;
    bit [47:0] body;
    int found;

    param = {3'd0, 5'(EB_DEPTH), 8'(RPLY_DEPTH), 8'(SFB_DEPTH), 5'd0, 3'(NUM_STACKS)};
    u_nbr_a.reg_read(REG_ID, data, err);
    check(data == ID_VALUE && !err, $sformatf("ID over sideband A: 0x%08h err %0d", data, err));
    u_nbr_b.reg_read(REG_PARAM, data, err);
    check(data == param && !err, $sformatf("PARAM over sideband B: 0x%08h err %0d", data, err));

    u_nbr_a.reg_write(REG_LP_CFG, 32'h0000_1234, err);
    check(!err, "LP_CFG write over sideband A answered with error");
    u_nbr_b.reg_read(REG_LP_CFG, data, err);
    check(data == 32'h0000_1234 && !err, $sformatf("LP_CFG over sideband B: 0x%08h", data));
    apb_read(REG_LP_CFG, data);
    check(data == 32'h0000_1234, $sformatf("LP_CFG over APB: 0x%08h", data));

    u_nbr_b.reg_write(REG_SKIP_INTERVAL, 32'd100, err);
    u_nbr_a.reg_read(REG_SKIP_INTERVAL, data, err);
    check(data == 32'd256 && !err, $sformatf("SKIP_INTERVAL written 100 reads %0d", data));

    u_nbr_a.reg_read(REG_UNMAPPED, data, err);
    check(data == 0 && err, $sformatf("unmapped read over sideband: 0x%08h err %0d", data, err));
    u_nbr_b.reg_write(REG_ID, 32'd0, err);
    check(err, "write to ID over sideband not answered with error");
    apb_read(REG_ID, data);
    check(data == ID_VALUE, "ID changed by a write");

    // both sidebands at once
    fork
      u_nbr_a.reg_read(REG_ID, data, err);
      u_nbr_b.reg_read(REG_ID, data_b, err_b);
    join
    check(data == ID_VALUE && data_b == ID_VALUE && !err && !err_b, "concurrent sideband reads");

    // FWD passes to the other neighbor unchanged
    body = 48'hA5C3_0123_4567;
    u_nbr_a.sb_send(SB_FWD, body);
    u_nbr_b.sb_send(SB_FWD, ~body);
    repeat (4000) @(posedge clk);
    found = 0;
    foreach (u_nbr_b.sb_log[i])
      if (u_nbr_b.sb_log[i].opcode == SB_FWD && u_nbr_b.sb_log[i].body == body) found++;
    check(found == 1, $sformatf("FWD from A arrived %0d times at B", found));
    found = 0;
    foreach (u_nbr_a.sb_log[i])
      if (u_nbr_a.sb_log[i].opcode == SB_FWD && u_nbr_a.sb_log[i].body == ~body) found++;
    check(found == 1, $sformatf("FWD from B arrived %0d times at A", found));
  endtask

  task automatic test_core_reset(input int flits);
    int clears_a;
    int clears_b;
    run_traffic(flits);
    clears_a = u_nbr_a.clears;
    clears_b = u_nbr_b.clears;

    // the neighbors keep running, SB_SYNC brings the sidebands back into step
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    check_reset_outputs("rst_n under traffic");
    repeat (8) @(negedge clk);

    // APB setup phase in the first cycle after rst_n rises: carried out at the third edge,
    // completed with pready high at the fourth
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = REG_ID;
    @(negedge clk);
    penable = 1'b1;
    check(!pready, "pready high after the first edge");
    @(negedge clk);
    check(!pready, "pready high after the second edge");
    @(negedge clk);
    check(pready, "access after reset not completing on the fourth edge");
    check(prdata == ID_VALUE && !pslverr, $sformatf("ID read after reset 0x%08h", prdata));
    while (!pready) @(negedge clk);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    wait_both_active();
    check(u_nbr_a.clears == clears_a + 1 && u_nbr_b.clears == clears_b + 1,
          "neighbors did not clear link state after rst_n");
    check(!u_nbr_a.last_peer_kept && !u_nbr_b.last_peer_kept, "retimer sent kept = 1 after rst_n");
    run_traffic(flits);
  endtask

  task automatic test_rx_reset(input bit port_b, input int flits);
    int retrains;
    int clears;
    longint other_good;
    bit [31:0] status;
    bit [31:0] status_other;
    bit seen_retrain;
    bit [11:0] base;

    run_traffic(flits);
    retrains = port_b ? u_nbr_b.retrains : u_nbr_a.retrains;
    clears = port_b ? u_nbr_b.clears : u_nbr_a.clears;
    other_good = port_b ? u_nbr_a.rx_good : u_nbr_b.rx_good;
    base = port_b ? REG_A_STATUS + REG_B_OFFSET : REG_A_STATUS;

    if (port_b) begin
      watch_a_active = 1'b1;
      @(negedge b_rx_clk);
      b_rx_rst_n = 1'b0;
      repeat (10) @(negedge b_rx_clk);
      b_rx_rst_n = 1'b1;
    end else begin
      watch_b_active = 1'b1;
      @(negedge a_rx_clk);
      a_rx_rst_n = 1'b0;
      repeat (10) @(negedge a_rx_clk);
      a_rx_rst_n = 1'b1;
    end

    // the reset hop retrains, the other one keeps running
    seen_retrain = 1'b0;
    forever begin
      apb_read(base, status);
      apb_read(port_b ? REG_A_STATUS : REG_A_STATUS + REG_B_OFFSET, status_other);
      check(status_other[3:0] == 4'(ST_ACTIVE), $sformatf(
            "other hop in state %0d", status_other[3:0]));
      if (status[3:0] == 4'(ST_RETRAIN)) seen_retrain = 1'b1;
      if (status[3:0] == 4'(ST_ACTIVE) && (port_b ? u_nbr_b.retrains : u_nbr_a.retrains) > retrains &&
          (port_b ? u_nbr_b.state : u_nbr_a.state) == ST_ACTIVE)
        break;
      repeat (32) @(posedge clk);
    end
    watch_a_active = 1'b0;
    watch_b_active = 1'b0;
    $display("%t hop %s active again", $realtime, port_b ? "B" : "A");
    check(seen_retrain, "STATUS never read RETRAIN during the retrain");
    check(status[5], $sformatf("STATUS 0x%08h without kept after the retrain", status));
    check((port_b ? u_nbr_b.clears : u_nbr_a.clears) == clears,
          "link state cleared by the retrain");
    check(port_b ? u_nbr_b.last_peer_kept : u_nbr_a.last_peer_kept, "retimer sent kept = 0");
    check((port_b ? u_nbr_a.rx_good : u_nbr_b.rx_good) > other_good,
          "the other hop stopped while this one retrained");
    run_traffic(flits);
    apb_read(REG_IRQ_STATUS, status);
    check(status[IRQ_RETRAIN+int'(port_b)], $sformatf("IRQ_STATUS 0x%08h without retrain", status));
  endtask

  initial begin
    bit [31:0] data;
    bit [31:0] param;
    int flits;
    int skip;
    int width_a;
    int width_b;
    bit [31:0] irq_allowed;
    bit sb_errors;

    // Resets fall just before the first clock edge. A reset net that starts low
    // gives no edge, so flops behind it hold random values until their first
    // clock. The checkers wait until every domain has clocked in reset.
    $assertoff;
    #(0.1ns);
    rst_n = 1'b0;
    a_rx_rst_n = 1'b0;
    b_rx_rst_n = 1'b0;
    $timeformat(-9, 1, " ns", 0);
    if (!$value$plusargs("test=%s", test_name)) test_name = "linkup";
    if (!$value$plusargs("flits=%d", flits)) flits = 3000;
    if (!$value$plusargs("skip=%d", skip)) skip = 0;
    if (!$value$plusargs("width_a=%d", width_a)) width_a = 16;
    if (!$value$plusargs("width_b=%d", width_b)) width_b = 16;
    void'($value$plusargs("timeout=%d", timeout_cycles));
    sb_errors = $test$plusargs("expect_sb_errors");

    repeat (8) @(posedge clk);
    $asserton;
    check_reset_outputs("power-on");
    @(negedge clk);
    rst_n = 1'b1;
    a_rx_rst_n = 1'b1;
    b_rx_rst_n = 1'b1;
    nbr_rst_n = 1'b1;

    apb_read(REG_ID, data);
    check(data == ID_VALUE, $sformatf("ID 0x%08h", data));
    param = {3'd0, 5'(EB_DEPTH), 8'(RPLY_DEPTH), 8'(SFB_DEPTH), 5'd0, 3'(NUM_STACKS)};
    apb_read(REG_PARAM, data);
    check(data == param, $sformatf("PARAM 0x%08h, expected 0x%08h", data, param));
    if (skip > 0) apb_write(REG_SKIP_INTERVAL, skip);

    wait_both_active();
    check_lanes(width_a, width_b);

    // no link down is reported by a port that held no state
    irq_allowed = 32'h0;
    if (sb_errors) irq_allowed |= 32'h3 << IRQ_SIDEBAND;
    case (test_name)
      "linkup": run_traffic(flits);
      "sbreg": begin
        if (sb_errors) begin
          u_nbr_a.sb_corrupt(2);
          u_nbr_b.sb_corrupt(2);
        end
        test_sideband_registers();
        run_traffic(flits);
      end
      "reset":  test_core_reset(flits);
      "rx_reset_a": begin
        test_rx_reset(1'b0, flits);
        irq_allowed |= RX_RESET_IRQS << 0;
      end
      "rx_reset_b": begin
        test_rx_reset(1'b1, flits);
        irq_allowed |= RX_RESET_IRQS << 1;
      end
      default:  check(0, {"unknown test ", test_name});
    endcase

    check_neighbors((skip > 0) ? skip : 1024);
    check_counters("A", REG_A_COUNTERS, test_name == "rx_reset_a");
    check_counters("B", REG_B_COUNTERS, test_name == "rx_reset_b");
    apb_read(REG_IRQ_STATUS, data);
    check((data & ~irq_allowed) == 0, $sformatf("IRQ_STATUS 0x%08h", data));
    apb_read(REG_ERRLOG_CODE, data);
    if (sb_errors) begin
      check(data[31] && data[7:0] == LOG_SB_CRC, $sformatf(
            "sideband errors injected, ERRLOG_CODE 0x%08h", data));
      check(u_nbr_a.sb_naks > 0 && u_nbr_b.sb_naks > 0, $sformatf(
            "SB_NAK received %0d and %0d for %0d and %0d corrupted messages",
            u_nbr_a.sb_naks,
            u_nbr_b.sb_naks,
            u_nbr_a.sb_corrupted,
            u_nbr_b.sb_corrupted
            ));
    end else if (test_name == "rx_reset_a" || test_name == "rx_reset_b") begin
      check(
          !data[31] || (data[8] == (test_name == "rx_reset_b") && data[7:0] inside {
            LOG_CRC, LOG_UNCORRECTABLE, LOG_EB_OVER, LOG_EB_UNDER, LOG_LANE_LOSS}),
          $sformatf("error logged after a front end reset: ERRLOG_CODE 0x%08h", data));
    end else begin
      check(!data[31], $sformatf("error logged: ERRLOG_CODE 0x%08h", data));
    end
    finish();
  end

endmodule
