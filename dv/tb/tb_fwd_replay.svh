// Replay bound at the ports, tests of tb_fwd

  localparam int RPLY_PHASE_MIN = 8;
  localparam int RPLY_SKIP_MIN = 2;
  localparam int RPLY_ROUNDS_MIN = 200;
  localparam int RPLY_ATTEMPTS = 1000;
  localparam int RPLY_WAIT = 4000;
  localparam int RPLY_EVENTS = 64;
  localparam int RPLY_ROWS = 2;
  localparam int RPLY_PAST = 48;
  localparam int RPLY_AIM_INTERVALS = 3;

  // starts of flits and skip sets on x_tx_data of each port
  typedef struct {
    real start;
    bit skip;
    bit payload;
  } rply_event_t;

  rply_event_t rply_events[2][$];
  bit rply_watch = 1'b0;

  // Replays by port, by the NAK word's cycle in the transmit slot, and by whether the retimer
  // sent a skip set between the NAK word and the replayed flit (row 1) or not (row 0). Those
  // include the skip sets it may send while it reads the first flit of a replay, so the ones
  // of an expired skip interval, by the testbench's count of flit beats, are counted apart.
  int rply_count[2][RPLY_ROWS][8];
  int rply_min[2][RPLY_ROWS][8];
  int rply_max[2][RPLY_ROWS][8];
  int rply_idle[2];
  int rply_idle_worst[2];
  int rply_interval[2][8];
  int rply_interval_worst[2][8];
  int rply_two_skips[2];

  // aimed drops, and the shortest time from an aimed drop to its NAK word (negative until seen)
  int rply_aimed[2];
  int rply_aimed_hits[2];
  real rply_delay[2];
  real rply_nak_at[2];

  function automatic int rply_slot(int port);
    return (mon_out[port].width == 8) ? 8 : 4;
  endfunction

  function automatic void rply_tx_event(int port, real start, bit skip, bit payload);
    rply_event_t event_rec;
    if (!rply_watch) return;
    event_rec.start = start;
    event_rec.skip = skip;
    event_rec.payload = payload;
    rply_events[port].push_back(event_rec);
    if (rply_events[port].size() > RPLY_EVENTS) void'(rply_events[port].pop_front());
  endfunction

  // A NAK word is placed on the slot grid of the last transmit event before it. After a skip
  // set the grid restarts one beat later, so a NAK word inside a skip set counts in the last
  // cycles of the slot before. Flits are recorded when complete and skip sets at once, so the
  // events are searched by time, not by their order.
  function automatic void rply_note(int port, real nak_at, real replay_at, int latency);
    int last;
    int last_flit;
    int row;
    int phase;
    int slot;
    int cycles_in;
    real base;
    bit payload;
    int skipped;
    if (!rply_watch) return;
    rply_nak_at[port] = nak_at;
    skipped = 0;
    last = -1;
    last_flit = -1;
    row = 0;
    foreach (rply_events[port][k]) begin
      if (rply_events[port][k].start <= nak_at) begin
        if (last < 0 || rply_events[port][k].start > rply_events[port][last].start) last = k;
        if (!rply_events[port][k].skip && (last_flit < 0 ||
            rply_events[port][k].start > rply_events[port][last_flit].start))
          last_flit = k;
      end else if (rply_events[port][k].skip && rply_events[port][k].start < replay_at) begin
        skipped++;
      end
    end
    payload = last_flit >= 0 && rply_events[port][last_flit].payload;
    if (last < 0 || !payload) begin
      rply_idle[port]++;
      if (latency > rply_idle_worst[port]) rply_idle_worst[port] = latency;
      return;
    end
    slot = rply_slot(port);
    base = rply_events[port][last].start;
    if (rply_events[port][last].skip) base += beat_time(mon_out[port].width);
    row = (skipped > 0) ? 1 : 0;
    cycles_in = int'($floor((nak_at - base) / PERIOD));
    phase = ((cycles_in % slot) + slot) % slot;
    if (rply_count[port][row][phase] == 0 || latency < rply_min[port][row][phase])
      rply_min[port][row][phase] = latency;
    if (latency > rply_max[port][row][phase]) rply_max[port][row][phase] = latency;
    rply_count[port][row][phase]++;
    if (skipped > 1) rply_two_skips[port]++;
    if (interval_skip[4+port] > nak_at && interval_skip[4+port] < replay_at) begin
      rply_interval[port][phase]++;
      if (latency > rply_interval_worst[port][phase]) rply_interval_worst[port][phase] = latency;
    end
    if ($test$plusargs("replay_trace"))
      $display("%0t replay at port %s: NAK word at cycle %0d of the slot, %0s, %0d cycles",
               $realtime, port_name(port), phase, row ? "skip set sent" : "no skip set", latency);
  endfunction

  // Both ports are one design, so the replays with a skip set are counted over both. At 8
  // lanes one port can go hundreds of rounds without one at a given cycle.
  function automatic int rply_skip_count(int phase);
    return rply_count[0][1][phase] + rply_count[1][1][phase];
  endfunction

  function automatic int rply_interval_count(int phase);
    return rply_interval[0][phase] + rply_interval[1][phase];
  endfunction

  function automatic int rply_interval_total(int port);
    int total;
    total = 0;
    for (int phase = 0; phase < 8; phase++) total += rply_interval[port][phase];
    return total;
  endfunction

  function automatic bit rply_swept(int port);
    for (int phase = 0; phase < rply_slot(port); phase++)
    if (rply_count[port][0][phase] + rply_count[port][1][phase] < RPLY_PHASE_MIN ||
        rply_skip_count(phase) < RPLY_SKIP_MIN || rply_interval_count(phase) < RPLY_SKIP_MIN)
      return 1'b0;
    return 1'b1;
  endfunction

  function automatic void report_replay_phase();
    string names[RPLY_ROWS];
    names = '{"no skip set", "skip set sent"};
    for (int p = 0; p < 2; p++) begin
      for (int row = 0; row < RPLY_ROWS; row++)
      for (int phase = 0; phase < rply_slot(p); phase++)
      $display("replay at port %s at %0d lanes, NAK word at cycle %0d of the slot, %0s: %0d NAKs, %0d to %0d cycles (bound %0d)",
               port_name(p), mon_out[p].width, phase, names[row], rply_count[p][row][phase],
               rply_min[p][row][phase], rply_max[p][row][phase], replay_bound(p));
      for (int phase = 0; phase < rply_slot(p); phase++)
      $display("replay at port %s at %0d lanes, NAK word at cycle %0d of the slot, skip interval expired: %0d NAKs, worst %0d cycles",
               port_name(p), mon_out[p].width, phase, rply_interval[p][phase],
               rply_interval_worst[p][phase]);
      $display("replay at port %s, two or more skip sets between NAK and replay: %0d NAKs",
               port_name(p), rply_two_skips[p]);
      $display("replay at port %s, NAK with no payload on the wire: %0d NAKs, worst %0d cycles",
               port_name(p), rply_idle[p], rply_idle_worst[p]);
      $display("replay at port %s, drops aimed at a skip set of the interval: %0d, %0d met it",
               port_name(p), rply_aimed[p], rply_aimed_hits[p]);
    end
  endfunction

  initial begin
    for (int p = 0; p < 2; p++) begin
      rply_idle[p] = 0;
      rply_idle_worst[p] = 0;
      rply_two_skips[p] = 0;
      rply_aimed[p] = 0;
      rply_aimed_hits[p] = 0;
      rply_delay[p] = -1.0;
      rply_nak_at[p] = 0.0;
      for (int phase = 0; phase < 8; phase++) begin
        rply_interval[p][phase] = 0;
        rply_interval_worst[p][phase] = 0;
        for (int row = 0; row < RPLY_ROWS; row++) begin
          rply_count[p][row][phase] = 0;
          rply_min[p][row][phase] = 0;
          rply_max[p][row][phase] = 0;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // tests
  // ------------------------------------------------------------------------------------------
  task automatic shift_nbr_grid(input int port, input int beats);
    if (port == 0) u_nbr_a.add_lead_skips(beats);
    else u_nbr_b.add_lead_skips(beats);
  endtask

  // An aimed drop has its NAK word reach the retimer shortly before a skip set of the interval.
  // We aim only from a skip set of the interval with no other skip set after it, because the
  // next one then comes SKIP_INTERVAL flit beats later whether or not the retimer restarts its
  // count at the skip sets of a replay. The lead in flits covers the drop-to-NAK time of the
  // earlier aimed drops plus a random part of up to the replay bound.
  task automatic rply_aim(input int port, output longint target, output real decided,
                          output bit found);
    int slot;
    int lead;
    int interval_flits;
    int limit;
    longint due;
    slot = rply_slot(port);
    interval_flits = (tx_skip_interval + 3) / 4;
    lead = prng_below(rng, (replay_bound(port) + slot - 1) / slot + 1);
    if (rply_delay[port] >= 0.0) lead += int'($ceil(rply_delay[port] / (real'(slot) * PERIOD)));
    if (lead < 1) lead = 1;
    if (lead >= interval_flits) lead = interval_flits - 1;
    limit  = RPLY_AIM_INTERVALS * interval_flits * slot + RPLY_WAIT;
    found  = 1'b0;
    target = 0;

    // read at the falling edge, after the monitors of the rising edge have run
    for (int waited = 0; waited < limit && !found; waited++) begin
      @(negedge clk);
      if (skip_beats[4+port] != interval_beats[4+port]) continue;
      due   = interval_beats[4+port] / 4 + longint'(interval_flits - lead);
      found = mon_out[port].flit_count == due;
    end
    decided = $realtime;
    if (!found) return;

    // next new flit on the wire
    target = links[port].expect_seq +
        longint'(8'(out_high[port] + 8'd1 - 8'(links[port].expect_seq)));
    if ($test$plusargs("replay_trace"))
      $display("%0t replay at port %s: drop of seq %0d aimed %0d flits ahead of the skip set",
               $realtime, port_name(port), target, lead);
  endtask

  // One drop at one port, and the wait until the neighbor is past it
  task automatic rply_round(input int port, input bit aim, output bit done);
    int checked;
    int hits_before;
    int waited;
    longint target;
    real decided;
    real delay;

    done = 1'b0;
    checked = replay_checked[port];
    hits_before = rply_interval_total(port);
    shift_nbr_grid(port, prng_below(rng, LAND_PHASES));
    if (aim) begin
      rply_aim(port, target, decided, done);
      check(done, $sformatf("no skip set of the interval at port %s to aim a drop at",
                            port_name(port)));
      if (!done) return;
      done = 1'b0;
      rply_aimed[port]++;
    end else begin
      target = links[port].expect_seq + 2;
    end
    links[port].drop_arrival_of(target, links[port].arrivals.exists(target) ?
                                links[port].arrivals[target] + 1 : 1);

    waited = 0;
    while (waited < RPLY_WAIT && replay_checked[port] == checked) begin
      @(posedge clk);
      waited++;
    end
    check(waited < RPLY_WAIT, $sformatf(
          "no replay measured at port %s within %0d cycles of dropping a flit at the neighbor",
          port_name(port), RPLY_WAIT));
    if (waited >= RPLY_WAIT) return;
    if (aim) begin
      delay = rply_nak_at[port] - decided;
      if (rply_delay[port] < 0.0 || delay < rply_delay[port]) rply_delay[port] = delay;
      if (rply_interval_total(port) > hits_before) rply_aimed_hits[port]++;
    end

    // the replay has gone past the dropped flit, so the next NAK finds no replay running
    waited = 0;
    while (waited < RPLY_WAIT && links[port].expect_seq <= target + RPLY_PAST) begin
      @(posedge clk);
      waited++;
    end
    check(waited < RPLY_WAIT, $sformatf("neighbor %s did not get past the flit it dropped",
                                        port_name(port)));
    done = waited < RPLY_WAIT;
  endtask

  // Both neighbors saturate, and each drops a flit of the retimer now and then, so that its NAK
  // meets the retimer in mid-payload. Skip sets from the neighbor move its slot grid against the
  // retimer's by whole beats and the clock offset by the fractions, so the NAK word walks over
  // every cycle of the transmit slot. Every second round aims the drops at the retimer's skip
  // sets of the interval (SKIP_INTERVAL 256), which a NAK at any cycle otherwise meets only by
  // chance, and the others drop at random.
  task automatic run_replay_phase();
    int attempts;
    bit aim;
    bit done_a;
    bit done_b;
    bit [31:0] value;
    bit [31:0] nak_rcvd[2];
    bit [31:0] timeouts[2];
    bit swept[2];

    for (int p = 0; p < 2; p++) begin
      read_counter(p, CNT_NAK_RCVD, value);
      read_counter(p, CNT_TIMEOUTS, value);
    end
    set_saturate(1'b1);
    wait_delivered(400);
    rply_watch = 1'b1;
    repeat (200) @(posedge clk);

    attempts = 0;
    swept = '{1'b0, 1'b0};
    while (!(swept[0] && swept[1]) && attempts < RPLY_ATTEMPTS) begin
      attempts++;
      aim = attempts % 2 == 0;
      done_a = swept[0];
      done_b = swept[1];
      fork
        if (!swept[0]) rply_round(0, aim, done_a);
        if (!swept[1]) rply_round(1, aim, done_b);
      join
      if (!(done_a && done_b)) break;
      repeat (prng_below(rng, 8 * rply_slot(0) * LAND_PHASES)) @(posedge clk);
      for (int p = 0; p < 2; p++) swept[p] = attempts >= RPLY_ROUNDS_MIN && rply_swept(p);
    end
    $display("%0t replay_phase: %0d rounds of drops, neighbors sent %0d and %0d NAKs", $realtime,
             attempts, la.naks_sent, lb.naks_sent);
    drain();
    report_replay_phase();

    for (int p = 0; p < 2; p++) begin
      read_counter(p, CNT_NAK_RCVD, nak_rcvd[p]);
      read_counter(p, CNT_TIMEOUTS, timeouts[p]);
      check(nak_rcvd[p] == 32'(links[p].naks_sent), $sformatf(
            "NAK_RCVD of port %s is %0d, neighbor sent %0d NAKs", port_name(p), nak_rcvd[p],
            links[p].naks_sent));
      check(timeouts[p] == 0, $sformatf("TIMEOUTS of port %s is %0d", port_name(p), timeouts[p]));
      check(replay_bad[p] == 0, $sformatf("%0d replays at port %s over the bound of %0d cycles",
                                          replay_bad[p], port_name(p), replay_bound(p)));
      for (int phase = 0; phase < rply_slot(p); phase++) begin
        check(rply_count[p][0][phase] + rply_count[p][1][phase] >= RPLY_PHASE_MIN, $sformatf(
              "%0d NAKs at cycle %0d of the slot of port %s", rply_count[p][0][phase] +
              rply_count[p][1][phase], phase, port_name(p)));
      end
    end
    for (int phase = 0; phase < rply_slot(0); phase++) begin
      check(rply_skip_count(phase) >= RPLY_SKIP_MIN, $sformatf(
            "%0d NAKs at cycle %0d of the slot with a skip set before the replay",
            rply_skip_count(phase), phase));
      check(rply_interval_count(phase) >= RPLY_SKIP_MIN, $sformatf(
            "%0d NAKs at cycle %0d of the slot with a skip set of the interval before the replay",
            rply_interval_count(phase), phase));
    end
  endtask

  task automatic run_replay_group(input string name, output bit found);
    found = 1'b1;
    case (name)
      "replay_phase": run_replay_phase();
      default: found = 1'b0;
    endcase
  endtask
