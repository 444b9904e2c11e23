// Forwarding tests of mrt_top between two full link partners, with latency, throughput and
// replay figures measured at the ports.
`timescale 1ns / 1fs
module tb_fwd #(
    parameter int NUM_STACKS = 4,
    parameter int SFB_DEPTH  = 64,
    parameter int RPLY_DEPTH = 64,
    parameter int EB_DEPTH   = 8
);
  import tb_pkg::*;
  /* verilator lint_off UNUSEDSIGNAL */  // small int arguments, and irq is covered by tb_top

  // registers
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_SKIP_INTERVAL = 12'h00C;
  localparam bit [11:0] REG_COUNTERS = 12'h100;
  localparam bit [11:0] REG_COUNTER_STRIDE = 12'h040;
  localparam bit [31:0] ID_VALUE = 32'h4D52_5401;

  // per-hop counters
  localparam int CNT_CRC_FAIL = 1;
  localparam int CNT_UNCORRECTABLE = 2;
  localparam int CNT_NAK_SENT = 3;
  localparam int CNT_TIMEOUTS = 6;
  localparam int CNT_RETRAINS = 7;
  localparam int CNT_DUPLICATES = 8;
  localparam int CNT_PROTO_ERR = 9;
  localparam int CNT_FLITS_RX = 10;
  localparam int CNT_DROPPED = 15;
  localparam int COUNTERS = 16;
  localparam string COUNTER_NAMES[COUNTERS] = '{
      "CORRECTED",
      "CRC_FAIL",
      "UNCORRECTABLE",
      "NAK_SENT",
      "NAK_RCVD",
      "REPLAYS",
      "TIMEOUTS",
      "RETRAINS",
      "DUPLICATES",
      "PROTO_ERR",
      "FLITS_RX",
      "FLITS_TX",
      "SKIP_DEL",
      "SKIP_INS",
      "EB_ERR",
      "DROPPED"
  };

  // targets
  localparam int LATENCY_CLEAN = 24;
  localparam int LATENCY_SKIP = 28;
  localparam int REPLAY_BOUND_16 = 26;
  localparam int REPLAY_BOUND_8 = 32;
  localparam real THROUGHPUT_MIN = 0.97;
  localparam int REPLAY_TIMEOUT_DEFAULT = 1024;

  // over-limit flits listed one by one in a run, over all latency checks, the rest only counted
  localparam int LATENCY_LISTED = 10;

  // ------------------------------------------------------------------------------------------
  // device, neighbors, channels, clocks and APB
  // ------------------------------------------------------------------------------------------
  `include "tb_harness.svh"

  // ------------------------------------------------------------------------------------------
  // run options and results
  // ------------------------------------------------------------------------------------------
  string test;
  int seed;
  int flits;
  longint watchdog;
  int rtt_a;
  int rtt_b;
  int measure;
  int errors = 0;
  longint cycles;
  bit [63:0] rng;

  tb_refmodel sb;
  tb_nbr_link la;
  tb_nbr_link lb;
  tb_nbr_link links[2];
  tb_port_mon mon_in[2];
  tb_port_mon mon_out[2];
  tb_deskew deskew[2];

  // ------------------------------------------------------------------------------------------
  // resets and watchdog
  // ------------------------------------------------------------------------------------------
  // Resets fall just after time zero so every asynchronous reset sees an edge.
  // A reset net that starts low still gives none, so the checkers wait until
  // every domain has clocked in reset.
  initial begin
    $assertoff;
    #(0.1ns);
    rst_n = 1'b0;
    a_rx_rst_n = 1'b0;
    b_rx_rst_n = 1'b0;
    repeat (8) @(posedge clk);
    $asserton;
  end

  initial cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (watchdog > 0 && cycles > watchdog) begin
      $display("FAIL tb_fwd %s: watchdog after %0d cycles, neighbor states %0d and %0d", test,
               cycles, u_nbr_a.state, u_nbr_b.state);
      if (la != null) la.report();
      if (lb != null) lb.report();
      $fatal(1);
    end
  end

  // link down in the retimer, queue toward the hop discarded
  always @(posedge clk) begin
    if (sb != null && rst_n) begin
      if (u_dut.a_port_txbuf_flush) begin
        $display("%0t retimer link down of hop A, queue toward A discarded", $realtime);
        sb.hop_flushed(0);
      end
      if (u_dut.b_port_txbuf_flush) begin
        $display("%0t retimer link down of hop B, queue toward B discarded", $realtime);
        sb.hop_flushed(1);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // checks and counters
  // ------------------------------------------------------------------------------------------
  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("FAIL tb_fwd %s: %s at %0t", test, what, $realtime);
    end
  endfunction

  int latency_failures = 0;

  function automatic void latency_fail(input string what);
    latency_failures++;
    if (latency_failures <= LATENCY_LISTED) check(1'b0, what);
  endfunction

  function automatic string latency_listed(input int over);
    return $sformatf(
        "%0d flits over their latency limit (%0d latency failures in the run, the first %0d listed above)",
        over, latency_failures, (latency_failures < LATENCY_LISTED) ? latency_failures : LATENCY_LISTED);
  endfunction

  // counters are cleared on read, so the tests read them once at the end
  task automatic read_counter(input int port, input int index, output bit [31:0] value);
    apb_read(REG_COUNTERS + REG_COUNTER_STRIDE * 12'(port) + 12'(4 * index), value);
  endtask

  task automatic read_counters(input int port, output bit [31:0] values[COUNTERS]);
    for (int i = 0; i < COUNTERS; i++)
      apb_read(REG_COUNTERS + REG_COUNTER_STRIDE * 12'(port) + 12'(4 * i), values[i]);
  endtask

  // ------------------------------------------------------------------------------------------
  // port decoders: what the retimer sends, and what it receives once lane skew is undone
  // ------------------------------------------------------------------------------------------
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (mon_out[0] != null) begin
      mon_out[0].sample(a_tx_data, a_tx_idle, $realtime - PERIOD);
      mon_out[1].sample(b_tx_data, b_tx_idle, $realtime - PERIOD);
      for (int p = 0; p < 2; p++) begin
        if (mon_out[p].last_skip_time != harness_skip_seen[p]) begin
          harness_skip_seen[p] = mon_out[p].last_skip_time;
          tx_skip(4 + p, harness_skip_seen[p], mon_out[p].flit_count);
          rply_tx_event(p, harness_skip_seen[p], 1'b1, 1'b0);
          dup_tx_skip(p, harness_skip_seen[p]);
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always @(posedge a_rx_clk) begin
    if (mon_in[0] != null) begin
      deskew[0].set_used(~nbr_a_tx_idle);
      mon_in[0].sample(deskew[0].push(a_rx_data), nbr_a_tx_idle, $realtime);
    end
  end

  always @(posedge b_rx_clk) begin
    if (mon_in[1] != null) begin
      deskew[1].set_used(~nbr_b_tx_idle);
      mon_in[1].sample(deskew[1].push(b_rx_data), nbr_b_tx_idle, $realtime);
    end
  end

  // ------------------------------------------------------------------------------------------
  // port measurements
  // ------------------------------------------------------------------------------------------
  typedef struct {
    real at;
    bit [7:0] named;
    bit required;
  } nak_check_t;

  // arrivals at the retimer of payload flits not yet forwarded, by tag
  real arrive_time[longint];
  bit arrive_skip[longint];
  bit forwarded[longint];

  // latency in cycles: clean, and meeting a skip set
  int lat_hist[2][64];
  int lat_count[2];
  int lat_worst[2];
  int lat_over = 0;
  bit check_latency;
  int clean_limit = LATENCY_CLEAN;
  int tx_skip_interval = 1024;
  real harness_skip_seen[2];

  // replay after NAK
  nak_check_t nak_pending[2][$];
  bit [7:0] out_high[2];
  bit out_high_valid[2];
  real down_time[2];
  int replay_worst[2];
  int replay_checked[2];
  int replay_bad[2];
  real replay_last[2];
  int replay_restarts[2];

  // throughput
  bit measuring;
  longint meas_slots[2];
  longint meas_payload[2];
  longint meas_replay[2];
  longint out_bad[2];

  function automatic string port_name(int port);
    return (port == 0) ? "A" : "B";
  endfunction

  function automatic longint tag_key(bit [2047:0] flit);
    return (longint'(flit[8*tb_refmodel::TAG_PORT_BYTE+:2]) << 40) |
        (longint'(flit[8*tb_refmodel::TAG_STACK_BYTE+:2]) << 32) |
        longint'(flit[8*tb_refmodel::TAG_INDEX_BYTE+:32]);
  endfunction

  function automatic int cycles_between(real from, real upto);
    return int'($ceil((upto - from) / PERIOD - 0.001));
  endfunction

  function automatic int replay_bound(int port);
    return (mon_in[port].width == 8) ? REPLAY_BOUND_8 : REPLAY_BOUND_16;
  endfunction

  // The flit checks are class methods, so that Verilator emits them once and not once per port.
  class port_checks;
    static function automatic void take_in(int port, tb_port_mon::flit_rec_t rec);
      nak_check_t entry;
      bit good;
      dup_take_in(port, rec);
      good = rs_clean(rec.flit) && flit_crc_ok(rec.flit);
      if (ct_watch) ct_take_in(port, rec, good);
      if (!good && !(rs_clean(rec.flit) && flit_nullified(rec.flit))) return;
      if (good && rec.flit[1:0] == TYPE_PAYLOAD) begin
        arrive_time[tag_key(rec.flit)] = rec.time_first;
        arrive_skip[tag_key(rec.flit)] = rec.skip_near;
      end
      if (rec.flit[20]) begin
        entry.at = rec.time_first;
        entry.named = rec.flit[19:12];
        entry.required = out_high_valid[port] && 8'(out_high[port] - entry.named) != 0 &&
            8'(out_high[port] - entry.named) < 8'd128;
        nak_pending[port].push_back(entry);
      end
    endfunction

    static function automatic void take_out(int port, tb_port_mon::flit_rec_t rec);
      longint key;
      int latency;
      int kind;
      bit [7:0] seq;
      rply_tx_event(port, slot_begin(rec, mon_out[port].width), 1'b0, rec.flit[1:0] == TYPE_PAYLOAD);
      if (rec.flit == rs_fill(rec.flit) && flit_nullified(rec.flit)) begin
        ct_take_null(port, rec);
        return;
      end
      dup_take_out(port, rec);
      if (rec.flit != rs_fill(rec.flit) || !flit_crc_ok(rec.flit)) begin
        out_bad[port]++;
        if (out_bad[port] <= 4 && !retrain_planted(port, rec.flit))
          check(1'b0, $sformatf(
                "port %s sent a flit with wrong %s (header %h)",
                port_name(
                    port
                ),
                flit_crc_ok(
                    rec.flit
                ) ? "RS parity" : "CRC",
                rec.flit[31:0]
                ));
        return;
      end
      if (measuring) meas_slots[port]++;
      if (rec.flit[1:0] != TYPE_PAYLOAD) return;
      seq = rec.flit[11:4];
      if (measuring) meas_payload[port]++;
      if (ct_watch) ct_check_seq(port, seq, 1'b0, rec.flit[31:0]);

      // replay after NAK
      for (int k = 0; k < nak_pending[port].size(); k++) begin
        if (rec.time_first > nak_pending[port][k].at && seq == nak_pending[port][k].named + 8'd1)
        begin
          latency = cycles_between(nak_pending[port][k].at, rec.time_first);
          if (nak_pending[port][k].required && down_time[port] < nak_pending[port][k].at) begin
            rply_note(port, nak_pending[port][k].at, slot_begin(rec, mon_out[port].width), latency);
            replay_checked[port]++;
            if (replay_last[port] > nak_pending[port][k].at) replay_restarts[port]++;
            if (latency > replay_worst[port]) replay_worst[port] = latency;
            if (latency > replay_bound(port)) begin
              replay_bad[port]++;
              if (replay_bad[port] <= 4)
                check(1'b0, $sformatf(
                      "port %s: seq %0d replayed %0d cycles after the NAK flit arrived (bound %0d)",
                      port_name(
                          port
                      ),
                      seq,
                      latency,
                      replay_bound(
                          port
                      )
                      ));
            end
          end
          nak_pending[port].delete(k);
          k--;
        end
      end
      if (!out_high_valid[port] || (8'(seq - out_high[port]) != 0 && 8'(seq - out_high[port]) < 8'd128))
      begin
        out_high[port] = seq;
        out_high_valid[port] = 1'b1;
      end else begin
        replay_last[port] = rec.time_first;
        if (measuring) meas_replay[port]++;
      end

      // latency of the first transmission
      key = tag_key(rec.flit);
      if (forwarded.exists(key)) begin
        if (ct_watch && !ct_again_time.exists(key)) ct_again_time[key] = rec.time_first;
        return;
      end
      forwarded[key] = 1'b1;
      if (ct_watch) ct_take_first(port, rec);
      if (!arrive_time.exists(key)) return;
      latency = cycles_between(arrive_time[key], rec.time_first);
      kind = 0;
      if (arrive_skip[key] || interval_skip[4+port] >= arrive_time[key]) kind = 1;
      arrive_time.delete(key);
      arrive_skip.delete(key);
      lat_count[kind]++;
      if (latency > lat_worst[kind]) lat_worst[kind] = latency;
      lat_hist[kind][(latency>63)?63 : (latency<0?0 : latency)]++;
      if (check_latency && latency > ((kind == 0) ? clean_limit : LATENCY_SKIP)) begin
        lat_over++;
        latency_fail($sformatf("forwarding latency %0d cycles %0s port %s (limit %0d)", latency,
                               (kind == 0) ? "to" : "with a skip set to", port_name(port),
                               (kind == 0) ? clean_limit : LATENCY_SKIP));
      end
    endfunction

    // pending NAKs whose replay never came
    static function automatic void expire_naks(int port);
      while (nak_pending[port].size() > 0 && $realtime - nak_pending[port][0].at > real'(replay_bound(
          port
      ) + 16) * PERIOD) begin
        if (nak_pending[port][0].required && down_time[port] < nak_pending[port][0].at) begin
          replay_checked[port]++;
          replay_bad[port]++;
          if (replay_bad[port] <= 4)
            check(1'b0, $sformatf(
                  "port %s: no replay after the NAK naming %0d",
                  port_name(
                      port
                  ),
                  nak_pending[port][0].named
                  ));
        end
        void'(nak_pending[port].pop_front());
      end
    endfunction
  endclass

  /* verilator lint_off BLKSEQ */  // measurement state, read by the tests
  always @(posedge clk) begin
    if (mon_out[0] != null) begin
      if (u_nbr_a.state != ST_ACTIVE) down_time[0] = $realtime;
      if (u_nbr_b.state != ST_ACTIVE) down_time[1] = $realtime;
      for (int p = 0; p < 2; p++) begin
        while (mon_in[p].flits.size() > 0) port_checks::take_in(p, mon_in[p].flits.pop_front());
        while (mon_out[p].flits.size() > 0) port_checks::take_out(p, mon_out[p].flits.pop_front());
        port_checks::expire_naks(p);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // The slot phase of a clean flit is taken from the transmit slot grid of its port (see
  // slot_phase), over both ports together. The latency tests have the neighbors send skip sets
  // after their flits (gap_skips_on), which spreads the arrivals over every phase whether the
  // neighbor's clock is slower or faster than clk.
  function automatic void report_latency();
    string line;
    string names[2];
    bit [3:0] phases;
    names = '{"clean", "skip set"};
    for (int k = 0; k < 2; k++) begin
      if (lat_count[k] == 0) continue;
      line   = "";
      phases = '0;
      for (int c = 0; c < 64; c++) begin
        if (lat_hist[k][c] > 0) begin
          line = {line, $sformatf(" %0d:%0d", c, lat_hist[k][c])};
        end
      end
      if (k == 0) phases = land_phases_met();
      $display("latency %s: %0d flits, worst %0d cycles, %0d of 4 slot phases, histogram%s",
               names[k], lat_count[k], lat_worst[k], popcount18({14'd0, phases}), line);
      if (check_latency && k == 0)
        check(phases == 4'hF, $sformatf(
              "clean flits met only %0d of 4 slot phases", popcount18({14'd0, phases})));
    end
    if (check_latency)
      check(lat_over == 0, latency_listed(lat_over));
  endfunction

  // ------------------------------------------------------------------------------------------
  // test helpers
  // ------------------------------------------------------------------------------------------
  task automatic wait_active();
    while (!(u_nbr_a.state == ST_ACTIVE && u_nbr_b.state == ST_ACTIVE)) @(posedge clk);
  endtask

  task automatic wait_delivered(input int count);
    while (sb.delivered_all() < longint'(count)) @(posedge clk);
  endtask

  task automatic wait_delivered_from(input int port, input int count);
    longint total;
    do begin
      @(posedge clk);
      total = 0;
      for (int s = 0; s < NUM_STACKS; s++) total += sb.delivered[port][s];
    end while (total < longint'(count));
  endtask

  task automatic set_saturate(input bit on);
    la.saturate = on;
    lb.saturate = on;
  endtask

  task automatic stop_traffic();
    for (int s = 0; s < 4; s++) begin
      la.send_limit[s] = la.tag_index[s] + la.pending[s];
      lb.send_limit[s] = lb.tag_index[s] + lb.pending[s];
      la.rate[s] = 0;
      lb.rate[s] = 0;
    end
    set_saturate(1'b0);
  endtask

  // Steps that most tests take run in one copy here, behind module tasks of the same names.
  class test_steps;
    static task automatic drain();
      stop_traffic();
      for (int s = 0; s < 4; s++) begin
        la.stall[s] = 1'b0;
        lb.stall[s] = 1'b0;
      end
      while (!(la.idle() && lb.idle() && sb.outstanding_all() == 0)) @(posedge clk);
      repeat (400) @(posedge clk);
      sb.final_check("drain");
    endtask

    static task automatic measure_throughput(input int count);
      real share[2];
      measuring = 1'b1;
      while (meas_slots[0] < longint'(count) || meas_slots[1] < longint'(count)) @(posedge clk);
      measuring = 1'b0;
      for (int p = 0; p < 2; p++) begin
        share[p] = real'(meas_payload[p]) / real'(meas_slots[p]);
        $display(
            "throughput port %s: %0d of %0d transmit flit slots carry payload (%0.2f %%), %0d replayed",
            port_name(p), meas_payload[p], meas_slots[p], 100.0 * share[p], meas_replay[p]);
      end
      if (u_nbr_a.width8 || u_nbr_b.width8) return;
      check(share[0] >= THROUGHPUT_MIN && share[1] >= THROUGHPUT_MIN, $sformatf(
            "throughput %0.2f %% and %0.2f %%, target %0.0f %%",
            100.0 * share[0],
            100.0 * share[1],
            100.0 * THROUGHPUT_MIN
            ));
    endtask
  endclass

  task automatic drain();
    test_steps::drain();
  endtask

  task automatic measure_throughput(input int count);
    test_steps::measure_throughput(count);
  endtask

  // ------------------------------------------------------------------------------------------
  // scenarios
  // ------------------------------------------------------------------------------------------
  class forwarding_tests;
    // four stacks both ways, saturating
    static task automatic run_flow();
      set_saturate(1'b1);
      wait_delivered(flits / 8);
      measure_throughput(measure);
      wait_delivered(flits);
      drain();
      for (int p = 0; p < 2; p++)
        for (int s = 0; s < NUM_STACKS; s++)
          check(sb.delivered[p][s] > 0, $sformatf("nothing delivered from port %0d stack %0d", p, s));
    endtask

    // neighbor B grants nothing more on stack 1, the other stacks must keep flowing
    static task automatic run_stall();
      longint held;
      int share;
      int allowed;
      lb.stall[1] = 1'b1;
      set_saturate(1'b1);
      wait_delivered_from(0, flits / 2);
      held = sb.delivered[0][1];
      repeat (2000) @(posedge clk);
      check(sb.delivered[0][1] == held, "stack 1 kept arriving without credit");
      check(held <= longint'(lb.buffer_size[1]), $sformatf(
            "stack 1 delivered %0d with %0d credits", held, lb.buffer_size[1]));
      share   = flits / (4 * NUM_STACKS);
      allowed = lb.buffer_size[1] + 4 + sb.pool_cap[1];
      for (int s = 0; s < NUM_STACKS; s++)
        if (s != 1)
          check(sb.delivered[0][s] > longint'(share), $sformatf(
                "stack %0d held up behind the stalled stack (%0d delivered)", s, sb.delivered[0][s]));
      check(la.credit_used[1] <= longint'(allowed), $sformatf(
            "neighbor A could send %0d on the stalled stack", la.credit_used[1]));
      $display("stall: stack 1 held at %0d delivered, %0d sent by A; others %0d %0d %0d", held,
               la.tag_index[1], sb.delivered[0][0], sb.delivered[0][2], sb.delivered[0][3]);
      lb.stall[1] = 1'b0;
      wait_delivered(flits);
      drain();
    endtask

    // B loses seq 250 and the flit carrying its NAK, so the retimer replays on its timer from 250
    // across the wrap, and B then loses the replayed 253, whose NAK restarts the replay
    static task automatic run_nak_wrap();
      lb.drop_arrival_of(250, 1);
      lb.drop_arrival_of(253, 2);
      lb.lose_naks = 1;
      set_saturate(1'b1);
      while (lb.expect_seq < 300) @(posedge clk);
      wait_delivered(flits);
      drain();
      check(lb.arrivals[250] >= 2 && lb.arrivals[253] >= 3, $sformatf(
            "arrivals at B of 250 and 253: %0d and %0d", lb.arrivals[250], lb.arrivals[253]));
      check(lb.arrivals[258] >= 2, "the replay did not reach past the wrap");
      check(replay_checked[1] >= 1, "no NAK with a replay measured at port B");
      check(replay_restarts[1] >= 1, "no NAK arrived while port B was replaying");
    endtask

    // B's acknowledgments stop, so the retimer replays on its timer
    static task automatic run_timeout();
      set_saturate(1'b1);
      wait_delivered(flits / 4);
      lb.ack_freeze = 1'b1;
      repeat (3 * REPLAY_TIMEOUT_DEFAULT) @(posedge clk);
      lb.ack_freeze = 1'b0;
      wait_delivered(flits);
      drain();
      check(lb.duplicates > 0, "no duplicate at B, so no replay on the timer");
    endtask

    // a bad NOP on an idle hop, a little traffic, then a bad payload flit: the second error must
    // get its own NAK, because the good NOPs in between cleared the NAK state
    static task automatic run_fresh_nak();
      longint naks_start;
      repeat (1000) @(posedge clk);
      naks_start  = la.naks_received;
      la.bad_nops = 1;
      repeat (1000) @(posedge clk);
      check(la.naks_received == naks_start + 1, $sformatf(
            "NAKs after the bad NOP: %0d", la.naks_received - naks_start));
      la.min_gap = 20;
      la.add_payloads(2, 10);
      repeat (2000) @(posedge clk);
      la.bad_payloads = 1;
      la.add_payloads(0, 5);
      repeat (2000) @(posedge clk);
      check(la.naks_received == naks_start + 2, $sformatf(
            "NAKs after the bad payload flit: %0d", la.naks_received - naks_start));
      drain();
      check(sb.delivered[0][2] == 10 && sb.delivered[0][0] == 5, "low traffic delivered");
    endtask

    // both neighbors limit themselves to 48 unacknowledged flits
    static task automatic run_window48();
      la.window  = 48;
      lb.window  = 48;
      la.ack_lag = 60;
      lb.ack_lag = 60;
      set_saturate(1'b1);
      wait_delivered(flits);
      drain();
      check(la.next_seq > 4 * 256 && lb.next_seq > 4 * 256, "fewer than four sequence wraps");
      check(la.most_unacked == 48 && lb.most_unacked == 48, "the window of 48 never filled");
      $display("window48: largest unacknowledged %0d at A and %0d at B", la.most_unacked,
               lb.most_unacked);
    endtask

    // A hears no acknowledgment, runs to 127 unacknowledged and replays all of them on its timer,
    // so the retimer must see every one of them as a duplicate
    static task automatic run_deaf127();
      la.replay_timeout = 400;
      set_saturate(1'b1);
      wait_delivered(flits / 4);
      la.ack_deaf = 1'b1;
      while (la.timeouts < 2) @(posedge clk);
      la.ack_deaf = 1'b0;
      wait_delivered(flits);
      drain();
      check(la.most_unacked == 127, $sformatf("largest unacknowledged at A %0d", la.most_unacked));
    endtask

    // a burst wipes a skip set from neighbor A on an idle hop, and the hop must come back
    static task automatic run_skip_burst();
      longint skips;
      int retrains;
      repeat (2000) @(posedge clk);
      retrains = u_nbr_a.retrains;
      skips = u_nbr_a.tx_skips;
      @(negedge nclk_a);
      while (u_nbr_a.tx_skips == skips) @(negedge nclk_a);
      u_ch_a_rx.burst(0, 18, 32 + 96);
      $display("%0t burst over the skip set from neighbor A", $realtime);
      repeat (200) @(posedge clk);
      while (u_nbr_a.state == ST_ACTIVE && cycles < watchdog - 100000) @(posedge clk);
      $display("%0t neighbor A left ACTIVE", $realtime);
      wait_active();
      $display("%0t hop A ACTIVE again", $realtime);
      check(u_nbr_a.retrains > retrains, "hop A did not retrain");
      check(la.clears == 1, "hop A lost its link-layer state");
      set_saturate(1'b1);
      wait_delivered(flits);
      drain();
    endtask

    // rst_n under traffic, then an APB access whose setup phase is the first cycle after it.
    // The neighbors restart their sideband sequence numbers with the reset, as the retimer does.
    static task automatic run_reset();
      int completed;
      set_saturate(1'b1);
      wait_delivered(flits / 4);
      @(negedge clk);
      rst_n = 1'b0;
      u_nbr_a.sb_restart();
      u_nbr_b.sb_restart();
      repeat (20) @(negedge clk);
      #(PERIOD / 4.0);
      rst_n = 1'b1;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = REG_ID;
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
      check(prdata == ID_VALUE && !pslverr, $sformatf("ID read as 0x%08h after reset", prdata));
      @(posedge clk);
      #(PERIOD / 4.0);
      psel = 1'b0;
      penable = 1'b0;
      while (la.clears < 2 || lb.clears < 2) @(posedge clk);
      wait_active();
      $display("%0t both hops ACTIVE again after reset", $realtime);
      wait_delivered(int'(sb.delivered_all()) + flits);
      drain();
      $display("reset: %0d flits lost with the reset, %0d delivered", sb.lost_all(),
               sb.delivered_all());
    endtask

    // random rates, stalls and delays with credit backpressure
    static task automatic run_random();
      longint target;
      for (int s = 0; s < NUM_STACKS; s++) begin
        la.rate[s] = 50 + prng_below(rng, 300);
        lb.rate[s] = 50 + prng_below(rng, 300);
        la.buffer_size[s] = 2 + prng_below(rng, 30);
        lb.buffer_size[s] = 2 + prng_below(rng, 30);
      end
      la.drain_delay = prng_below(rng, 20);
      lb.drain_delay = prng_below(rng, 60);
      target = longint'(flits);
      while (sb.delivered_all() < target) begin
        repeat (200 + prng_below(rng, 2000)) @(posedge clk);
        for (int s = 0; s < NUM_STACKS; s++) begin
          la.stall[s] = prng_below(rng, 4) == 0;
          lb.stall[s] = prng_below(rng, 4) == 0;
        end
        la.saturate = prng_below(rng, 3) == 0;
        lb.saturate = prng_below(rng, 3) == 0;
      end
      drain();
    endtask

    // latency at low load, every flit alone in the queues
    static task automatic run_latency();
      // credits and acknowledgments settle naks_start the first flit, so every queue is empty
      repeat (1000) @(posedge clk);
      check_latency = 1'b1;
      land_check_latency = 1'b1;
      gap_skips_on(1'b1);
      la.min_gap = 9;
      lb.min_gap = 9;
      for (int s = 0; s < NUM_STACKS; s++) begin
        la.rate[s] = 25;
        lb.rate[s] = 25;
      end
      wait_delivered(flits);
      drain();
      report_land_latency();
      check(land_over == 0, {"by slot phase, ", latency_listed(land_over)});
      check(lat_count[0] > flits / 2, "too few clean flits measured");
    endtask

    // bit errors and bursts on hop A
    static task automatic run_errors();
      watch_corrections();
      set_saturate(1'b1);
      wait_delivered(flits);
      drain();
      check_corrections();
      check(u_ch_a_rx.bit_errors + u_ch_a_tx.bit_errors > 0, "no bit error was injected");
    endtask

    static task automatic run_forwarding_group(input string name, output bit found);
      found = 1'b1;
      case (name)
        "flow": run_flow();
        "stall": run_stall();
        "nak_wrap": run_nak_wrap();
        "timeout": run_timeout();
        "fresh_nak": run_fresh_nak();
        "window48": run_window48();
        "deaf127": run_deaf127();
        "skip_burst": run_skip_burst();
        "reset": run_reset();
        "random": run_random();
        "latency": run_latency();
        "errors": run_errors();
        default: found = 1'b0;
      endcase
    endtask
  endclass

  // ------------------------------------------------------------------------------------------
  // main
  // test groups kept in their own files
  `include "tb_fwd_fix.svh"
  `include "tb_fwd_retrain.svh"
  `include "tb_fwd_lp.svh"
  `include "tb_fwd_land.svh"
  `include "tb_fwd_proto.svh"
  `include "tb_fwd_frame.svh"
  `include "tb_fwd_replay.svh"
  `include "tb_fwd_null.svh"
  `include "tb_fwd_ct.svh"
  `include "tb_fwd_cfg.svh"
  `include "tb_fwd_mixed.svh"

  // ------------------------------------------------------------------------------------------
  // test dispatch
  // ------------------------------------------------------------------------------------------
  // The tests of a group are static methods of its class (forwarding_tests, fix_tests and so
  // on), because Verilator inlines a module task at every call but emits a class method once.
  // Inlined, the tests made coroutines of up to 192,000 lines. scripts/run_tests.sh compiles
  // the methods of the *_tests classes without optimization. Each group runs from its own
  // initial block, started once setup is done.
  localparam int TEST_GROUPS = 13;
  bit test_start = 1'b0;
  bit test_found = 1'b0;
  int test_groups_done = 0;

  task automatic end_test_group(input bit found);
    test_found |= found;
    test_groups_done++;
  endtask

  initial begin
    bit found;
    wait (test_start);
    forwarding_tests::run_forwarding_group(test, found);
    end_test_group(found);
  end

  initial begin
    bit found;
    wait (test_start);
    fix_tests::run_fix_group(test, found);
    end_test_group(found);
  end

  initial begin
    bit found;
    wait (test_start);
    retrain_tests::run_retrain_group(test, found);
    end_test_group(found);
  end

  initial begin
    bit found;
    wait (test_start);
    lp_tests::run_lp_group(test, found);
    end_test_group(found);
  end

  initial begin
    bit found;
    wait (test_start);
    land_tests::run_land_group(test, found);
    end_test_group(found);
  end

  initial begin
    bit found;
    wait (test_start);
    proto_tests::run_proto_group(test, found);
    end_test_group(found);
  end

  initial begin
    bit found;
    wait (test_start);
    frame_tests::run_frame_group(test, found);
    end_test_group(found);
  end

  initial begin
    bit found;
    wait (test_start);
    run_replay_group(test, found);
    end_test_group(found);
  end

  initial begin
    bit found;
    wait (test_start);
    null_tests::run_null_group(test, found);
    end_test_group(found);
  end

  initial begin
    bit found;
    wait (test_start);
    ct_tests::run_ct_group(test, found);
    end_test_group(found);
  end

  initial begin
    bit found;
    wait (test_start);
    ct_fault_tests::run_ct_fault_group(test, found);
    end_test_group(found);
  end

  initial begin
    bit found;
    wait (test_start);
    cfg_tests::run_cfg_group(test, found);
    end_test_group(found);
  end

  initial begin
    bit found;
    wait (test_start);
    skip_tests::run_skip_group(test, found);
    end_test_group(found);
  end

  // ------------------------------------------------------------------------------------------
  initial begin
    bit [31:0] counters[2][COUNTERS];
    bit [31:0] word;
    string line;
    int pool;
    int skip;

    $timeformat(-9, 1, " ns", 0);
    if (!$value$plusargs("test=%s", test)) test = "flow";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("flits=%d", flits)) flits = 4000;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    if (!$value$plusargs("rtt_a=%d", rtt_a)) rtt_a = 12;
    if (!$value$plusargs("rtt_b=%d", rtt_b)) rtt_b = 35;
    if (!$value$plusargs("measure=%d", measure)) measure = flits / 4;
    rng = prng_seed(seed, "tb_fwd");

    sb = new("ref", NUM_STACKS);
    sb.credit_check = 1'b1;
    sb.sfb_depth = SFB_DEPTH;
    pool = (SFB_DEPTH - 4 * NUM_STACKS) / 2;
    for (int s = 0; s < 4; s++) sb.pool_cap[s] = pool;
    la = new("nbr_a", NUM_STACKS, 0, seed);
    lb = new("nbr_b", NUM_STACKS, 1, seed);
    links = '{la, lb};
    foreach (links[p]) begin
      links[p].sb = sb;
      links[p].peer_window = (RPLY_DEPTH < 127) ? RPLY_DEPTH : 127;
      links[p].replay_timeout = 256;
      mon_in[p] = new({"in_", port_name(p)});
      mon_out[p] = new({"out_", port_name(p)});
      harness_skip_seen[p] = mon_out[p].last_skip_time;
      deskew[p] = new();
      down_time[p] = 0.0;
      out_high_valid[p] = 1'b0;
      replay_worst[p] = 0;
      replay_checked[p] = 0;
      replay_bad[p] = 0;
      replay_last[p] = -1.0;
      replay_restarts[p] = 0;
      meas_slots[p] = 0;
      meas_payload[p] = 0;
      meas_replay[p] = 0;
      out_bad[p] = 0;
    end
    la.verbose   = $test$plusargs("verbose");
    lb.verbose   = la.verbose;
    la.ack_delay = rtt_a;
    lb.ack_delay = rtt_b;
    u_nbr_a.link = la;
    u_nbr_b.link = lb;
    for (int k = 0; k < 2; k++) begin
      lat_count[k] = 0;
      lat_worst[k] = 0;
      for (int c = 0; c < 64; c++) lat_hist[k][c] = 0;
    end
    check_latency = 1'b0;
    measuring = 1'b0;

    #(1ns);
    for (int lane = 0; lane < 18; lane++) begin
      deskew[0].delay[lane] = u_ch_a_rx.delay[lane];
      deskew[0].route[lane] = u_ch_a_rx.route[lane];
      deskew[1].delay[lane] = u_ch_b_rx.delay[lane];
      deskew[1].route[lane] = u_ch_b_rx.route[lane];
    end
    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    a_rx_rst_n = 1'b1;
    b_rx_rst_n = 1'b1;
    nbr_rst_n = 1'b1;
    apb_read(REG_ID, word);
    check(word == ID_VALUE, $sformatf("ID 0x%08h", word));
    if ($value$plusargs("skip=%d", skip)) begin
      apb_write(REG_SKIP_INTERVAL, skip);
      tx_skip_interval = (skip < 256) ? 256 : (skip > 4096) ? 4096 : skip;
    end
    wait_active();
    $display("%0t both hops ACTIVE after %0d cycles, widths %0d and %0d", $realtime, cycles,
             u_nbr_a.width8 ? 8 : 16, u_nbr_b.width8 ? 8 : 16);

    test_start = 1'b1;
    wait (test_groups_done == TEST_GROUPS);
    check(test_found, "unknown test");

    // counters, read once
    read_counters(0, counters[0]);
    read_counters(1, counters[1]);
    for (int p = 0; p < 2; p++) begin
      line = "";
      for (int i = 0; i < COUNTERS; i++)
      if (counters[p][i] != 0)
        line = {line, $sformatf(" %s %0d", COUNTER_NAMES[i], counters[p][i])};
      $display("port %s counters:%s", port_name(p), line);
    end
    if (test != "reset" && !lp_state_cleared && !retrain_clears_hop(test)) begin
      check(la.clears == 1 && lb.clears == 1, "a hop lost its link-layer state");
      for (int p = 0; p < 2; p++) begin
        check(counters[p][CNT_PROTO_ERR] == 0, $sformatf(
              "PROTO_ERR %0d at port %s", counters[p][CNT_PROTO_ERR], port_name(p)));
        check(counters[p][CNT_DROPPED] == 0, "flits dropped");
        check(
            counters[p][CNT_FLITS_RX] == 32'(sb.delivered[p][0] + sb.delivered[p][1] +
                                               sb.delivered[p][2] + sb.delivered[p][3]),
            $sformatf("FLITS_RX %0d at port %s", counters[p][CNT_FLITS_RX], port_name(p)));
      end
      check(sb.lost_all() == 0, "flits lost");
    end
    // nothing was corrupted in these tests, so the retimer has no reason to NAK
    if (test == "flow" || test == "stall" || test == "window48" || test == "deaf127" ||
        test == "timeout" || test == "random" || test == "latency") begin
      for (int p = 0; p < 2; p++)
      check(
          counters[p][CNT_NAK_SENT] == 0 && counters[p][CNT_CRC_FAIL] == 0 &&
                counters[p][CNT_UNCORRECTABLE] == 0,
          $sformatf("port %s sent %0d NAKs on a clean hop", port_name(p), counters[p][CNT_NAK_SENT]
          ));
    end
    if (test == "timeout") check(counters[1][CNT_TIMEOUTS] >= 1, "TIMEOUTS of port B");
    if (test == "fresh_nak")
      check(
          counters[0][CNT_NAK_SENT] == 32'(la.naks_received), $sformatf(
          "NAK_SENT of port A %0d, neighbor A saw %0d", counters[0][CNT_NAK_SENT], la.naks_received
          ));
    if (test == "deaf127")
      check(counters[0][CNT_DUPLICATES] >= 127, $sformatf(
            "DUPLICATES of port A %0d", counters[0][CNT_DUPLICATES]));
    if (test == "skip_burst") check(counters[0][CNT_RETRAINS] >= 1, "RETRAINS of port A");
    if (test == "dup_replay") dup_check_counters(counters);

    // figures
    report_latency();
    report_phase_worst();
    report_offset_steps();
    for (int p = 0; p < 2; p++)
    if (replay_checked[p] > 0)
      $display(
          "replay at port %s: %0d NAKs, %0d during a replay, worst %0d cycles (bound %0d)",
          port_name(
              p
          ),
          replay_checked[p],
          replay_restarts[p],
          replay_worst[p],
          replay_bound(
              p
          )
      );
    la.report();
    lb.report();
    sb.report();
    errors += sb.errors + la.errors + lb.errors;
    if (errors == 0) begin
      $display("PASS tb_fwd %s", test);
      $finish;
    end else begin
      $display("FAIL tb_fwd %s: %0d errors", test, errors);
      $fatal(1);
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
