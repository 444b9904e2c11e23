// Latency and replay runs of tb_fwd for the hops at different widths

  localparam int MET_ROUNDS = 96;
  localparam int MET_RX_MIN = 24;
  localparam int MET_TX_MIN = 16;
  localparam int MET_BOTH_MIN = 8;
  localparam int MET_WAIT = 20000;
  localparam int MET_LEAD_CYCLES = 36;

  // replays after drops at random, NAKs needed per port and at each cycle of its slot
  localparam int MET_REPLAY_ROUNDS = 64;
  localparam int MET_REPLAY_CYCLE_MIN = 2;

  // classes of a first transmission
  localparam int MET_NONE = 0;
  localparam int MET_RX = 1;
  localparam int MET_TX = 2;
  localparam int MET_BOTH = 3;
  localparam int MET_CLASSES = 4;

  // own port decoders
  tb_port_mon met_in[2];
  tb_port_mon met_out[2];
  tb_deskew met_deskew[2];
  bit met_watch = 1'b0;

  // arrivals of payload flits by tag, and whether a skip set came just ahead of one
  real met_arrive[longint];
  bit met_rx_skip[longint];
  bit met_left[longint];

  // first transmissions by transmit port and class
  int met_count[2][MET_CLASSES];
  int met_best[2][MET_CLASSES];
  int met_worst[2][MET_CLASSES];

  // drops aimed at a skip set of the interval on each transmit port
  int met_aimed[2];

  class met_checks;
    static function automatic void met_take_in(int port, tb_port_mon::flit_rec_t rec);
      longint key;
      if (!rs_clean(rec.flit) || !flit_crc_ok(rec.flit) || rec.flit[1:0] != TYPE_PAYLOAD) return;
      key = tag_key(rec.flit);
      if (met_left.exists(key) || met_arrive.exists(key)) return;
      met_arrive[key]  = rec.time_first;
      met_rx_skip[key] = rec.skip_near;
    endfunction

    // The harness keeps the skip sets of the interval on grid 4 + port, from the same wires.
    static function automatic void met_take_out(int port, tb_port_mon::flit_rec_t rec);
      longint key;
      int latency;
      int kind;
      if (rec.flit[1:0] != TYPE_PAYLOAD || rec.flit != rs_fill(rec.flit) || !flit_crc_ok(rec.flit))
        return;
      key = tag_key(rec.flit);
      if (met_left.exists(key) || !met_arrive.exists(key)) return;
      met_left[key] = 1'b1;
      latency = cycles_between(met_arrive[key], rec.time_first);
      kind = (met_rx_skip[key] ? MET_RX : MET_NONE) |
          ((interval_skip[4+port] >= met_arrive[key]) ? MET_TX : MET_NONE);
      met_arrive.delete(key);
      met_rx_skip.delete(key);
      if (met_count[port][kind] == 0 || latency < met_best[port][kind]) met_best[port][kind] = latency;
      if (latency > met_worst[port][kind]) met_worst[port][kind] = latency;
      met_count[port][kind]++;
    endfunction
  endclass

  always @(posedge a_rx_clk) begin
    if (met_watch) begin
      met_deskew[0].set_used(~nbr_a_tx_idle);
      met_in[0].sample(met_deskew[0].push(a_rx_data), nbr_a_tx_idle, $realtime);
    end
  end

  always @(posedge b_rx_clk) begin
    if (met_watch) begin
      met_deskew[1].set_used(~nbr_b_tx_idle);
      met_in[1].sample(met_deskew[1].push(b_rx_data), nbr_b_tx_idle, $realtime);
    end
  end

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (met_watch) begin
      met_out[0].sample(a_tx_data, a_tx_idle, $realtime - PERIOD);
      met_out[1].sample(b_tx_data, b_tx_idle, $realtime - PERIOD);
      for (int p = 0; p < 2; p++)
      while (met_in[p].flits.size() > 0) met_checks::met_take_in(p, met_in[p].flits.pop_front());
      for (int p = 0; p < 2; p++)
      while (met_out[p].flits.size() > 0) met_checks::met_take_out(p, met_out[p].flits.pop_front());
    end
  end
  /* verilator lint_on BLKSEQ */

  // decoders start before link-up, so they see the first SDS
  initial begin
    for (int p = 0; p < 2; p++) begin
      met_in[p] = new({"met_in_", port_name(p)});
      met_out[p] = new({"met_out_", port_name(p)});
      met_deskew[p] = new();
      met_aimed[p] = 0;
      for (int k = 0; k < MET_CLASSES; k++) begin
        met_count[p][k] = 0;
        met_best[p][k] = 0;
        met_worst[p][k] = 0;
      end
    end
    #(1ns);
    for (int lane = 0; lane < 18; lane++) begin
      met_deskew[0].delay[lane] = u_ch_a_rx.delay[lane];
      met_deskew[0].route[lane] = u_ch_a_rx.route[lane];
      met_deskew[1].delay[lane] = u_ch_b_rx.delay[lane];
      met_deskew[1].route[lane] = u_ch_b_rx.route[lane];
    end
    if (test == "skip_met") begin
      met_watch  = 1'b1;
      land_watch = 1'b1;
    end
  end

  class skip_tests;
    // Waits until the next skip set of the interval on port is lead of its flit slots away, as
    // rply_aim does, so that a flit sent now by the other neighbor lands shortly before it.
    static task automatic met_aim(input int port, output bit found);
      int slot;
      int lead;
      int interval_flits;
      int limit;
      longint due;
      slot = (mon_out[port].width == 8) ? 8 : 4;
      interval_flits = (tx_skip_interval + 3) / 4;
      lead = 1 + prng_below(rng, MET_LEAD_CYCLES / slot);
      limit = 3 * interval_flits * slot + MET_WAIT;
      found = 1'b0;
      for (int waited = 0; waited < limit && !found; waited++) begin
        @(negedge clk);
        if (skip_beats[4+port] != interval_beats[4+port]) continue;
        due   = interval_beats[4+port] / 4 + longint'(interval_flits - lead);
        found = mon_out[port].flit_count == due;
      end
    endtask

    // One payload flit from neighbor from, behind one or two skip sets of its own (kind bit 0)
    // or timed against the next skip set of the interval on the far port (kind bit 1).
    static task automatic met_send(input int from, input int kind);
      bit found;
      if (kind[1]) begin
        met_aim(1 - from, found);
        check(found, $sformatf("no skip set of the interval at port %s to aim a flit at",
                               port_name(1 - from)));
        met_aimed[1-from]++;
      end
      if (kind[0]) shift_nbr_grid(from, 1 + prng_below(rng, 2));
      links[from].add_payloads(prng_below(rng, NUM_STACKS), 1);
    endtask

    static function automatic string met_line(int port, int kind);
      if (met_count[port][kind] == 0) return "none";
      return $sformatf("%0d flits, %0d to %0d cycles", met_count[port][kind], met_best[port][kind],
                       met_worst[port][kind]);
    endfunction

    // Single flits both ways with the queues empty. Rounds take turns: a flit behind skip sets
    // from its neighbor, a flit timed against the retimer's skip set of the interval (SKIP_INTERVAL
    // 256 from +skip) and a flit with both. With +ct the rounds run with CT_CTRL = 3.
    static task automatic run_skip_met();
      int rounds;
      int slot;
      longint since;
      bit cut;
      bit [31:0] good;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = MET_ROUNDS;
      cut = $test$plusargs("ct");
      slot = (u_nbr_a.width8 || u_nbr_b.width8) ? 8 : 4;
      set_rates(0);
      if (cut) begin
        null_tests::nl_check_offer("link-up");
        phase_mode = 1;
        ct_tests::ct_write(2'b11);
      end
      repeat (1000) @(posedge clk);
      clean_limit = LATENCY_CLEAN;
      land_over = 0;
      land_check_latency = 1'b1;

      for (int round = 0; round < rounds; round++) begin
        fork
          met_send(0, 1 + round % 3);
          met_send(1, 1 + round % 3);
        join
        since = cycles;
        while (!(fix_tests::nothing_pending(la) && fix_tests::nothing_pending(lb) &&
                 sb.outstanding_all() == 0) && cycles - since < MET_WAIT)
          @(posedge clk);
        check(cycles - since < MET_WAIT, $sformatf("round %0d: flits not delivered within %0d cycles",
                                                   round, MET_WAIT));
        repeat (prng_below(rng, 4 * slot)) @(posedge clk);
      end
      drain();
      land_check_latency = 1'b0;

      // figures and counts
      for (int p = 0; p < 2; p++) begin
        $display("skip_met: port %s at %0d lanes from %0d lanes, no skip set %s, skip set on receive %s, on transmit %s, on both %s, %0d flits aimed at a skip set of the interval",
                 port_name(p), mon_out[p].width, mon_in[1-p].width, met_line(p, MET_NONE),
                 met_line(p, MET_RX), met_line(p, MET_TX), met_line(p, MET_BOTH), met_aimed[p]);
        check(met_count[p][MET_RX] + met_count[p][MET_BOTH] >= MET_RX_MIN, $sformatf(
              "%0d flits to port %s met a skip set on receive", met_count[p][MET_RX] +
              met_count[p][MET_BOTH], port_name(p)));
        check(met_count[p][MET_TX] + met_count[p][MET_BOTH] >= MET_TX_MIN, $sformatf(
              "%0d flits to port %s met a skip set on transmit", met_count[p][MET_TX] +
              met_count[p][MET_BOTH], port_name(p)));
        check(met_count[p][MET_BOTH] >= MET_BOTH_MIN, $sformatf(
              "%0d flits to port %s met a skip set on receive and on transmit",
              met_count[p][MET_BOTH], port_name(p)));
        for (int k = MET_RX; k < MET_CLASSES; k++)
          check(met_worst[p][k] <= LATENCY_SKIP, $sformatf(
                "a flit meeting a skip set took %0d cycles to port %s (limit %0d)", met_worst[p][k],
                port_name(p), LATENCY_SKIP));
        check(met_worst[p][MET_NONE] <= LATENCY_CLEAN, $sformatf(
              "a clean flit took %0d cycles to port %s (limit %0d)", met_worst[p][MET_NONE],
              port_name(p), LATENCY_CLEAN));
        check_quiet_counters(p);
      end
      report_land_latency();
      check(land_over == 0, latency_listed(land_over));

      if (!cut) return;
      for (int p = 0; p < 2; p++) begin
        check(ct_nulls_total[p] == 0, $sformatf(
              "port %s nullified %0d flits on clean hops", port_name(p), ct_nulls_total[p]));
        ct_fault_tests::ct_read_loose(p, "skip_met", 0, 0, good);
        check(good > 0, $sformatf("%s_CT_GOOD is 0", port_name(p)));
      end
      ct_tests::ct_check_neighbors("skip_met");
      ct_tests::ct_check_nullified_in();
    endtask

    // Both neighbors saturate and drop a flit of the retimer now and then, as in the random
    // rounds of replay_phase. With the hops at different widths the port fed by the 8-lane hop
    // has free slots, and NAKs meet it between flits as well as in mid-payload. The aimed rounds
    // of replay_phase are left out, because that port sends hold skip sets so often that a skip
    // set of the interval can't be predicted there.
    static task automatic run_replay_mixed();
      int rounds;
      int cycles_in;
      bit done_a;
      bit done_b;
      bit [31:0] value;
      bit [31:0] nak_rcvd[2];
      bit [31:0] timeouts[2];
      if (!$value$plusargs("rounds=%d", rounds)) rounds = MET_REPLAY_ROUNDS;
      for (int p = 0; p < 2; p++) begin
        read_counter(p, CNT_NAK_RCVD, value);
        read_counter(p, CNT_TIMEOUTS, value);
      end
      set_saturate(1'b1);
      wait_delivered(400);
      rply_watch = 1'b1;
      repeat (200) @(posedge clk);

      for (int round = 0; round < rounds; round++) begin
        fork
          rply_round(0, 1'b0, done_a);
          rply_round(1, 1'b0, done_b);
        join
        if (!(done_a && done_b)) break;
        repeat (prng_below(rng, 8 * rply_slot(0) * LAND_PHASES)) @(posedge clk);
      end
      drain();
      report_replay_phase();

      for (int p = 0; p < 2; p++) begin
        read_counter(p, CNT_NAK_RCVD, nak_rcvd[p]);
        read_counter(p, CNT_TIMEOUTS, timeouts[p]);
        check(nak_rcvd[p] == 32'(links[p].naks_sent), $sformatf(
              "NAK_RCVD of port %s is %0d, neighbor sent %0d NAKs", port_name(p), nak_rcvd[p],
              links[p].naks_sent));
        check(timeouts[p] == 0, $sformatf("TIMEOUTS of port %s is %0d", port_name(p), timeouts[p]));
        check(replay_checked[p] >= rounds, $sformatf("%0d replays timed at port %s in %0d rounds",
                                                     replay_checked[p], port_name(p), rounds));
        check(replay_bad[p] == 0, $sformatf("%0d replays at port %s over the bound of %0d cycles",
                                            replay_bad[p], port_name(p), replay_bound(p)));
        for (int phase = 0; phase < rply_slot(p); phase++) begin
          cycles_in = rply_count[p][0][phase] + rply_count[p][1][phase];
          check(cycles_in >= MET_REPLAY_CYCLE_MIN, $sformatf(
                "%0d NAKs in mid-payload at cycle %0d of the slot of port %s", cycles_in, phase,
                port_name(p)));
        end
      end
    endtask

    static task automatic run_skip_group(input string name, output bit found);
      found = 1'b1;
      case (name)
        "skip_met": run_skip_met();
        "replay_mixed": run_replay_mixed();
        default: found = 1'b0;
      endcase
    endtask
  endclass
