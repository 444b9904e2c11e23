// Replay bound at the ports, tests of tb_fwd

  localparam int RPLY_PHASE_MIN = 8;
  localparam int RPLY_SKIP_MIN = 2;
  localparam int RPLY_ROUNDS_MIN = 200;
  localparam int RPLY_ATTEMPTS = 1000;
  localparam int RPLY_WAIT = 4000;
  localparam int RPLY_EVENTS = 64;
  localparam int RPLY_ROWS = 2;
  localparam int RPLY_PAST = 48;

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
  int rply_interval[2];
  int rply_interval_worst[2];
  int rply_two_skips[2];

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
      rply_interval[port]++;
      if (latency > rply_interval_worst[port]) rply_interval_worst[port] = latency;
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

  function automatic bit rply_swept(int port);
    for (int phase = 0; phase < rply_slot(port); phase++)
    if (rply_count[port][0][phase] + rply_count[port][1][phase] < RPLY_PHASE_MIN ||
        rply_skip_count(phase) < RPLY_SKIP_MIN)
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
      $display("replay at port %s, two or more skip sets between NAK and replay: %0d NAKs",
               port_name(p), rply_two_skips[p]);
      $display("replay at port %s, skip interval expired between NAK and replay: %0d NAKs, worst %0d cycles",
               port_name(p), rply_interval[p], rply_interval_worst[p]);
      $display("replay at port %s, NAK with no payload on the wire: %0d NAKs, worst %0d cycles",
               port_name(p), rply_idle[p], rply_idle_worst[p]);
    end
  endfunction

  initial begin
    for (int p = 0; p < 2; p++) begin
      rply_idle[p] = 0;
      rply_idle_worst[p] = 0;
      rply_interval[p] = 0;
      rply_interval_worst[p] = 0;
      rply_two_skips[p] = 0;
      for (int row = 0; row < RPLY_ROWS; row++)
      for (int phase = 0; phase < 8; phase++) begin
        rply_count[p][row][phase] = 0;
        rply_min[p][row][phase] = 0;
        rply_max[p][row][phase] = 0;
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

  // Both neighbors saturate, and each drops a flit of the retimer now and then, so that its NAK
  // meets the retimer in mid-payload. Skip sets from the neighbor move its slot grid against the
  // retimer's by whole beats and the clock offset by the fractions, so the NAK word walks over
  // every cycle of the transmit slot. SKIP_INTERVAL 256 adds skip sets of the interval to those
  // the retimer sends at a replay.
  task automatic run_replay_phase();
    int attempts;
    int waited;
    longint checked[2];
    longint target[2];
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
      for (int p = 0; p < 2; p++) begin
        checked[p] = replay_checked[p];
        if (swept[p]) continue;
        shift_nbr_grid(p, prng_below(rng, LAND_PHASES));
        target[p] = links[p].expect_seq + 2;
        links[p].drop_arrival_of(target[p], links[p].arrivals.exists(target[p]) ?
                                 links[p].arrivals[target[p]] + 1 : 1);
      end
      waited = 0;
      while (waited < RPLY_WAIT && !((swept[0] || replay_checked[0] > checked[0]) &&
                                    (swept[1] || replay_checked[1] > checked[1]))) begin
        @(posedge clk);
        waited++;
      end
      check(waited < RPLY_WAIT, $sformatf(
            "no replay measured within %0d cycles of dropping a flit at the neighbors",
            RPLY_WAIT));
      if (waited >= RPLY_WAIT) break;

      // the replay has gone past the dropped flit, so the next NAK finds no replay running
      waited = 0;
      while (waited < RPLY_WAIT && !((swept[0] || la.expect_seq > target[0] + RPLY_PAST) &&
                                    (swept[1] || lb.expect_seq > target[1] + RPLY_PAST))) begin
        @(posedge clk);
        waited++;
      end
      check(waited < RPLY_WAIT, "the neighbors did not get past the flits they dropped");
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
    for (int phase = 0; phase < rply_slot(0); phase++)
      check(rply_skip_count(phase) >= RPLY_SKIP_MIN, $sformatf(
            "%0d NAKs at cycle %0d of the slot with a skip set before the replay",
            rply_skip_count(phase), phase));
  endtask

  task automatic run_replay_group(input string name, output bit found);
    found = 1'b1;
    case (name)
      "replay_phase": run_replay_phase();
      default: found = 1'b0;
    endcase
  endtask
