// Replay tests of tb_fwd: the replay bound at the ports, and long runs of duplicates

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


  // ------------------------------------------------------------------------------------------
  // long replays of duplicates from neighbor A, with bursts of CRC errors
  // ------------------------------------------------------------------------------------------
  // Every flit carries the ACK and a credit count, so news waits at most for the next flit. A
  // flit takes one slot, the skip sets sent while a chosen flit is read at most one more, and
  // the skip interval adds one skip set, so flit starts on a port are at most 9 beats apart.
  localparam int DUP_GAP_BEATS = 9;
  localparam int DUP_GAP_BINS = 32;
  localparam int DUP_ACK_LAG = 100;
  localparam int DUP_WAIT = 20000;
  localparam int DUP_LISTED = 4;
  localparam int DUP_QUIET_MIN = 16;
  localparam int DUP_CYCLES = 4;
  localparam int DUP_RUN_MIN = 40;
  localparam int DUP_RUN_MAX = 96;
  localparam int DUP_BURST_MAX = 8;

  bit dup_on = 1'b0;
  bit dup_watch = 1'b0;

  // our own receiver at each retimer port, for the counts the retimer must report
  bit [7:0] dup_expect[2];
  bit dup_nak_state[2];
  longint dup_naks[2];
  longint dup_duplicates[2];
  longint dup_crc_fail[2];
  longint dup_gaps[2];
  longint dup_unclean[2];

  // new flits not yet named by an ACK toward their sender
  bit [7:0] dup_ack_seq[2][$];
  real dup_ack_arrive[2][$];
  int dup_ack_worst[2];

  // flits leaving each port
  real dup_last_start[2];
  int dup_gap_hist[2][DUP_GAP_BINS];
  int dup_gap_worst[2];
  int dup_gap_over[2];
  bit [7:0] dup_last_ack[2];
  bit [7:0] dup_last_count[2][4];
  longint dup_news[2];
  longint dup_since_news[2];
  longint dup_news_wait[2];

  // Quiet windows: everything A sent before its replay has reached B and A sends only
  // duplicates, so nothing toward B is queued and only skip sets of the interval may go out.
  bit dup_quiet = 1'b0;
  real dup_quiet_since;
  int dup_quiet_windows = 0;
  longint dup_quiet_flits = 0;
  int dup_quiet_interval = 0;
  int dup_quiet_extra = 0;

  function automatic void dup_request_nak(int port);
    if (dup_nak_state[port]) return;
    dup_nak_state[port] = 1'b1;
    dup_naks[port]++;
  endfunction

  // The receive rules of the hop protocol for flits that are either clean or fail only the
  // CRC, which is all this test sends. Stack and credit checks are left to the harness.
  function automatic void dup_take_in(int port, tb_port_mon::flit_rec_t rec);
    bit [7:0] distance;
    if (!dup_on) return;
    if (!rs_clean(rec.flit)) begin
      dup_unclean[port]++;
      return;
    end
    if (!flit_crc_ok(rec.flit)) begin
      dup_crc_fail[port]++;
      dup_request_nak(port);
      return;
    end
    distance = rec.flit[11:4] - dup_expect[port];
    if (rec.flit[1:0] == TYPE_NOP) begin
      if (distance == 0) dup_nak_state[port] = 1'b0;
      else if (distance < 8'd128) dup_request_nak(port);
      return;
    end
    if (rec.flit[1:0] != TYPE_PAYLOAD) return;
    if (distance >= 8'd128) begin
      dup_duplicates[port]++;
      return;
    end
    if (distance != 0) begin
      dup_gaps[port]++;
      dup_request_nak(port);
      return;
    end
    dup_expect[port]++;
    dup_nak_state[port] = 1'b0;
    dup_ack_seq[port].push_back(rec.flit[11:4]);
    dup_ack_arrive[port].push_back(rec.time_first);
  endfunction

  function automatic void dup_take_out(int port, tb_port_mon::flit_rec_t rec);
    real start;
    int gap;
    int delay;
    bit [1:0] stack;
    bit news;
    if (!dup_on) return;
    start = slot_begin(rec, mon_out[port].width);

    // distance from the flit before
    if (dup_watch && dup_last_start[port] > down_time[port]) begin
      gap = int'((start - dup_last_start[port]) / beat_time(mon_out[port].width));
      dup_gap_hist[port][(gap>=DUP_GAP_BINS)?DUP_GAP_BINS-1 : gap]++;
      if (gap > dup_gap_worst[port]) dup_gap_worst[port] = gap;
      if (gap > DUP_GAP_BEATS) begin
        dup_gap_over[port]++;
        if (dup_gap_over[port] <= DUP_LISTED)
          check(1'b0, $sformatf(
                "port %s started a flit %0d beats after the one before (bound %0d)%0s",
                port_name(port), gap, DUP_GAP_BEATS,
                (dup_quiet && port == 1) ? ", A sending duplicates" : ""));
      end
    end
    dup_last_start[port] = start;
    if (dup_quiet && port == 1 && start > dup_quiet_since) dup_quiet_flits++;

    // ACK and credit news
    stack = rec.flit[22:21];
    news = rec.flit[19:12] != dup_last_ack[port] || rec.flit[30:23] != dup_last_count[port][stack];
    dup_last_ack[port] = rec.flit[19:12];
    dup_last_count[port][stack] = rec.flit[30:23];
    if (dup_watch) begin
      if (news) begin
        dup_news[port]++;
        dup_since_news[port] = 0;
      end else begin
        dup_since_news[port]++;
        if (dup_since_news[port] > dup_news_wait[port]) dup_news_wait[port] = dup_since_news[port];
      end
    end

    // new flits of the neighbor that this ACK names
    while (dup_ack_seq[port].size() > 0 && 8'(rec.flit[19:12] - dup_ack_seq[port][0]) < 8'd128)
    begin
      delay = cycles_between(dup_ack_arrive[port][0], start);
      if (dup_watch && delay > dup_ack_worst[port]) dup_ack_worst[port] = delay;
      void'(dup_ack_seq[port].pop_front());
      void'(dup_ack_arrive[port].pop_front());
    end
  endfunction

  function automatic void dup_tx_skip(int port, real at);
    if (!dup_quiet || port != 1 || at <= dup_quiet_since) return;
    if (interval_skip[5] == at) begin
      dup_quiet_interval++;
      return;
    end
    dup_quiet_extra++;
    if (dup_quiet_extra <= DUP_LISTED)
      check(1'b0, $sformatf(
            "skip set toward B outside the skip interval while nothing was queued toward B and A sent only duplicates (%0d cycles into the quiet window)",
            cycles_between(dup_quiet_since, at)));
  endfunction

  // the retimer's counters against our own receiver, read once at the end of the run
  function automatic void dup_check_counters(input bit [31:0] counters[2][COUNTERS]);
    for (int p = 0; p < 2; p++) begin
      check(counters[p][CNT_DUPLICATES] == 32'(dup_duplicates[p]), $sformatf(
            "DUPLICATES of port %s is %0d, expected %0d", port_name(p),
            counters[p][CNT_DUPLICATES], dup_duplicates[p]));
      check(counters[p][CNT_CRC_FAIL] == 32'(dup_crc_fail[p]), $sformatf(
            "CRC_FAIL of port %s is %0d, expected %0d", port_name(p), counters[p][CNT_CRC_FAIL],
            dup_crc_fail[p]));
      check(counters[p][CNT_NAK_SENT] == 32'(dup_naks[p]), $sformatf(
            "NAK_SENT of port %s is %0d, expected %0d", port_name(p), counters[p][CNT_NAK_SENT],
            dup_naks[p]));
      check(counters[p][CNT_NAK_SENT] == 32'(links[p].naks_received), $sformatf(
            "NAK_SENT of port %s is %0d, neighbor received %0d NAKs", port_name(p),
            counters[p][CNT_NAK_SENT], links[p].naks_received));
      check(counters[p][CNT_TIMEOUTS] == 0 && counters[p][CNT_REPLAYS] == 0, $sformatf(
            "port %s replayed %0d times, %0d on its timer, with no NAK from its neighbor",
            port_name(p), counters[p][CNT_REPLAYS], counters[p][CNT_TIMEOUTS]));
    end
  endfunction

  initial begin
    for (int p = 0; p < 2; p++) begin
      dup_expect[p] = 8'd0;
      dup_nak_state[p] = 1'b0;
      dup_naks[p] = 0;
      dup_duplicates[p] = 0;
      dup_crc_fail[p] = 0;
      dup_gaps[p] = 0;
      dup_unclean[p] = 0;
      dup_ack_worst[p] = 0;
      dup_last_start[p] = -1.0e9;
      dup_gap_worst[p] = 0;
      dup_gap_over[p] = 0;
      dup_last_ack[p] = 8'd255;
      dup_news[p] = 0;
      dup_since_news[p] = 0;
      dup_news_wait[p] = 0;
      for (int s = 0; s < 4; s++) dup_last_count[p][s] = 8'd0;
      for (int k = 0; k < DUP_GAP_BINS; k++) dup_gap_hist[p][k] = 0;
    end
    #(1ns);
    dup_on = test == "dup_replay";
  end

  class dup_tests;
    static function automatic longint from_a();
      longint total;
      total = 0;
      for (int s = 0; s < NUM_STACKS; s++) total += sb.outstanding(0, s);
      return total;
    endfunction

    // no replay running at A and, once the NAK of a burst has come back, none due
    static task automatic settle();
      repeat ((DUP_ACK_LAG + 40) * rply_slot(0)) @(posedge clk);
      for (int t = 0; t < DUP_WAIT && la.replay_next < la.next_seq; t++) @(posedge clk);
    endtask

    // A sends its last count flits again, all of them held by the retimer already. A burst of
    // CRC errors, if any, hits the replayed flits from number burst_at on.
    static task automatic dup_round(input int count, input int burst, input int burst_at,
                                    output longint replayed);
      longint first;
      longint flowing;
      bit injected;
      int waited;
      replayed = 0;

      waited = 0;
      while (waited < DUP_WAIT && !(la.unacked() >= longint'(count) && la.replay_next == la.next_seq))
      begin
        @(posedge clk);
        waited++;
      end
      check(waited < DUP_WAIT, $sformatf("neighbor A held only %0d flits, %0d needed", la.unacked(),
                                         count));
      if (waited >= DUP_WAIT) return;

      flowing = sb.delivered[1][0] + sb.delivered[1][1] + sb.delivered[1][2] + sb.delivered[1][3];
      replayed = la.go_back(count);
      first = la.replay_next;
      injected = burst == 0;
      $display("%0t dup_replay: neighbor A goes back %0d flits to seq %0d%0s", $realtime, replayed,
               first & 255, injected ? "" : $sformatf(
               ", CRC errors on %0d of them from number %0d", burst, burst_at));
      while (la.replay_next < la.next_seq) begin
        if (!injected && la.replay_next - first >= longint'(burst_at)) begin
          crc_burst(burst);
          injected = 1'b1;
        end
        if (!dup_quiet && from_a() == 0) begin
          dup_quiet = 1'b1;
          dup_quiet_since = $realtime;
          dup_quiet_windows++;
        end
        @(posedge clk);
      end
      dup_quiet = 1'b0;
      check(sb.delivered[1][0] + sb.delivered[1][1] + sb.delivered[1][2] + sb.delivered[1][3] >
            flowing, "nothing from B delivered at A while A sent duplicates");
      settle();
    endtask

    // CRC errors on the next burst flits that A sends, new or replayed
    static task automatic crc_burst(input int burst);
      bit [2047:0] mask;
      mask = '0;
      mask[8*CRC_BYTE] = 1'b1;
      u_nbr_a.inject(u_nbr_a.MATCH_PAYLOAD, 0, burst, mask, '0);
    endtask

    // Both neighbors saturate. A takes its ACKs late, so that it holds about DUP_ACK_LAG flits
    // the retimer has acknowledged. Each cycle has A go back over several tens of them twice,
    // the second time with a burst of CRC errors inside the replay, and then sends a burst of
    // CRC errors on new flits. The NAKs of the bursts reach A late as well, so A sends new
    // flits behind the dropped one for a while and then replays from there. The first cycle
    // puts the bursts at the first replayed flit and at flit 40 of 96, the others at random.
    static task automatic run_dup_replay();
      longint replayed;
      longint total;
      int count;
      int burst;
      int burst_at;
      int burst_total;
      int burst_on_duplicates;
      int runs;
      int windows;
      set_saturate(1'b1);
      wait_delivered(300);
      la.ack_lag = DUP_ACK_LAG;
      dup_watch = 1'b1;
      total = 0;
      burst_total = 0;
      burst_on_duplicates = 0;
      runs = 0;

      for (int cycle = 0; cycle < DUP_CYCLES; cycle++) begin
        // duplicates alone
        count = (cycle == 0) ? 48 : DUP_RUN_MIN + prng_below(rng, DUP_RUN_MAX - DUP_RUN_MIN + 1);
        dup_round(count, 0, 0, replayed);
        total += replayed;
        runs++;

        // CRC errors among the duplicates
        count = (cycle == 0) ? 64 : DUP_RUN_MIN + prng_below(rng, DUP_RUN_MAX - DUP_RUN_MIN + 1);
        burst = (cycle == 0) ? 6 : 1 + prng_below(rng, DUP_BURST_MAX);
        burst_at = (cycle == 0) ? 0 : prng_below(rng, count - burst + 1);
        dup_round(count, burst, burst_at, replayed);
        total += replayed;
        burst_total += burst;
        burst_on_duplicates += burst;
        runs++;
        if (cycle == 0) begin
          dup_round(96, 5, 40, replayed);
          total += replayed;
          burst_total += 5;
          burst_on_duplicates += 5;
          runs++;
        end

        // CRC errors on new flits
        burst = (cycle == 0) ? 8 : 1 + prng_below(rng, DUP_BURST_MAX);
        crc_burst(burst);
        burst_total += burst;
        $display("%0t dup_replay: CRC errors on %0d new flits from A", $realtime, burst);
        settle();
      end

      windows = dup_quiet_windows;
      dup_watch = 1'b0;
      drain();

      // figures
      $display("dup_replay: A went back over %0d flits in %0d runs, %0d flits with CRC errors",
               total, runs, burst_total);
      for (int p = 0; p < 2; p++) begin
        $display("dup_replay: port %s received %0d duplicates, %0d CRC failures, %0d gaps, %0d NAKs expected",
                 port_name(p), dup_duplicates[p], dup_crc_fail[p], dup_gaps[p], dup_naks[p]);
        $display("dup_replay: port %s, flit starts at most %0d beats apart (bound %0d), histogram%s",
                 port_name(p), dup_gap_worst[p], DUP_GAP_BEATS, dup_histogram(p));
        $display("dup_replay: port %s, %0d flits with ACK or credit news, at most %0d flits in a row without, ACK of a new flit on the wire at most %0d cycles after it arrived",
                 port_name(p), dup_news[p], dup_news_wait[p], dup_ack_worst[p]);
      end
      $display("dup_replay: %0d quiet windows toward B, %0d flits, %0d skip sets of the interval, %0d other skip sets",
               windows, dup_quiet_flits, dup_quiet_interval, dup_quiet_extra);

      // checks
      check(la.timeouts == 0 && lb.timeouts == 0, $sformatf(
            "replay timeouts at neighbor A %0d and B %0d", la.timeouts, lb.timeouts));
      for (int p = 0; p < 2; p++) begin
        check(dup_gap_over[p] == 0, $sformatf(
              "%0d flits on port %s started more than %0d beats after the one before",
              dup_gap_over[p], port_name(p), DUP_GAP_BEATS));
        check(dup_unclean[p] == 0, $sformatf(
              "%0d flits with RS errors arrived at port %s, so the expected counts do not hold",
              dup_unclean[p], port_name(p)));
      end
      check(dup_crc_fail[0] == longint'(burst_total) && dup_crc_fail[1] == 0, $sformatf(
            "%0d and %0d flits failed their CRC at ports A and B, %0d injected at A",
            dup_crc_fail[0], dup_crc_fail[1], burst_total));
      check(dup_duplicates[0] >= total - longint'(burst_on_duplicates), $sformatf(
            "only %0d duplicates arrived at port A after going back %0d flits", dup_duplicates[0],
            total));
      check(windows == runs && dup_quiet_flits >= longint'(runs * DUP_QUIET_MIN), $sformatf(
            "%0d quiet windows toward B with %0d flits, %0d windows of %0d flits each expected",
            windows, dup_quiet_flits, runs, DUP_QUIET_MIN));
      check(dup_quiet_extra == 0, $sformatf(
            "%0d skip sets toward B outside the skip interval with nothing queued toward B",
            dup_quiet_extra));
    endtask

    static function automatic string dup_histogram(int port);
      string line;
      line = "";
      for (int k = 0; k < DUP_GAP_BINS; k++)
      if (dup_gap_hist[port][k] > 0) line = {line, $sformatf(" %0d:%0d", k, dup_gap_hist[port][k])};
      return line;
    endfunction
  endclass

  task automatic run_replay_group(input string name, output bit found);
    found = 1'b1;
    case (name)
      "replay_phase": run_replay_phase();
      "dup_replay": dup_tests::run_dup_replay();
      default: found = 1'b0;
    endcase
  endtask
