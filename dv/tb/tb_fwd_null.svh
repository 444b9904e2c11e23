// Nullified flits from the neighbors and the NULL_OK exchange, tests of tb_fwd

// registers
localparam bit [11:0] NL_CTRL = 12'h008;
localparam bit [11:0] NL_RETRAIN_CFG = 12'h014;
localparam bit [11:0] NL_ERRLOG_CODE = 12'h08C;
localparam bit [11:0] NL_STATUS[2] = '{12'h040, 12'h050};
localparam bit [11:0] NL_NULLIFIED[2] = '{12'h180, 12'h190};
localparam bit [31:0] NL_CTRL_B_RETRAIN = 32'h0000_0203;
localparam bit [31:0] NL_RETRAIN_CFG_DEFAULT = 32'h1000_0408;
localparam bit [31:0] NL_RETRAIN_CFG_IDLE256 = 32'h0100_0408;
localparam int NL_IDLE_SLOTS = 256;
localparam int NL_RESERVED_COUNT = 20;
localparam int NL_STATUS_NULL_OK = 6;
localparam int NL_CNT_NAK_RCVD = 4;
localparam int NL_CNT_REPLAYS = 5;

// waits in cycles
localparam int NL_QUIET = 500;
localparam int NL_SETTLE = 400;
localparam int NL_REPLAY_WAIT = 4000;
localparam int NL_RETRAIN_WAIT = 200000;

class null_tests;
  static function automatic int null_ok_sent(input int port);
    return (port == 0) ? int'(u_nbr_a.null_ok) : int'(u_nbr_b.null_ok);
  endfunction

  static function automatic longint nullified_seen(input int port);
    return (port == 0) ? u_nbr_a.rx_nullified : u_nbr_b.rx_nullified;
  endfunction

  // state ACTIVE, and NULL_OK as the neighbor last sent it
  static task automatic nl_check_status(input int port, input string when);
    bit [31:0] word;
    apb_read(NL_STATUS[port], word);
    $display("%0t %s: %s_STATUS 0x%08h", $realtime, when, port_name(port), word);
    check(word[3:0] == 4'(ST_ACTIVE), $sformatf(
          "%s: %s_STATUS state %0d, not ACTIVE", when, port_name(port), word[3:0]));
    check(int'(word[NL_STATUS_NULL_OK]) == null_ok_sent(port), $sformatf(
          "%s: %s_STATUS.NULL_OK reads %0d, neighbor %s sent %0d",
          when,
          port_name(
              port
          ),
          word[NL_STATUS_NULL_OK],
          port_name(
              port
          ),
          null_ok_sent(
              port
          )
          ));
  endtask

  // the retimer always offers NULL_OK 1
  static task automatic nl_check_offer(input string when);
    for (int p = 0; p < 2; p++)
      check(links[p].peer_null_ok, $sformatf(
            "%s: the retimer sent NULL_OK 0 to neighbor %s", when, port_name(p)));
  endtask

  static task automatic nl_retrain_b(input bit from_retimer, input string when);
    int ups;
    longint since;
    string origin;
    ups = u_nbr_b.link_ups;
    since = cycles;
    origin = from_retimer ? "retimer" : "neighbor";
    $display("%0t %s: retrain of hop B from the %s", $realtime, when, origin);
    if (from_retimer) apb_write(NL_CTRL, NL_CTRL_B_RETRAIN);
    else u_nbr_b.retrain();
    while (u_nbr_b.link_ups == ups && cycles - since < NL_RETRAIN_WAIT) @(posedge clk);
    check(u_nbr_b.link_ups > ups, $sformatf("%s: hop B did not come back", when));
    wait_active();
    repeat (NL_SETTLE) @(posedge clk);
  endtask

  // ------------------------------------------------------------------------------------------
  // nullified payload flits among ordinary traffic, from the neighbors set by plusargs
  // ------------------------------------------------------------------------------------------
  // The retimer must drop every one without a NAK and count it at the receiving port. The
  // nullified copies carry the tag of the flit sent after them, so a copy that got through
  // shows up in the reference model as a flit early or twice, and in DUPLICATES.
  static task automatic run_null_flow();
    bit [31:0] word;
    bit [31:0] values[2][COUNTERS];
    check(la.nullify_percent + lb.nullify_percent > 0, "neither neighbor nullifies flits");
    nl_check_offer("link-up");
    set_saturate(1'b1);
    wait_delivered(flits);
    drain();

    for (int p = 0; p < 2; p++) begin
      apb_read(NL_NULLIFIED[p], word);
      read_counter(p, CNT_CRC_FAIL, values[p][CNT_CRC_FAIL]);
      read_counter(p, CNT_NAK_SENT, values[p][CNT_NAK_SENT]);
      read_counter(p, CNT_DUPLICATES, values[p][CNT_DUPLICATES]);
      $display("port %s: %0d nullified flits sent by the neighbor, %s_NULLIFIED %0d",
               port_name(p), links[p].sent_null, port_name(p), word);
      if (links[p].nullify_percent > 0)
        check(links[p].sent_null > 0, $sformatf("neighbor %s nullified no flit", port_name(p)));
      check(word == 32'(links[p].sent_null), $sformatf(
            "%s_NULLIFIED %0d, neighbor %s sent %0d nullified flits",
            port_name(
                p
            ),
            word,
            port_name(
                p
            ),
            links[p].sent_null
            ));
      check(values[p][CNT_CRC_FAIL] == 0 && values[p][CNT_NAK_SENT] == 0, $sformatf(
            "port %s: CRC_FAIL %0d, NAK_SENT %0d on a clean hop",
            port_name(
                p
            ),
            values[p][CNT_CRC_FAIL],
            values[p][CNT_NAK_SENT]
            ));
      check(values[p][CNT_DUPLICATES] == 0, $sformatf(
            "port %s: DUPLICATES %0d", port_name(p), values[p][CNT_DUPLICATES]));
      check(links[p].naks_received == 0, $sformatf(
            "neighbor %s received %0d NAKs", port_name(p), links[p].naks_received));
      check(nullified_seen(p) == 0, $sformatf(
            "neighbor %s received %0d nullified flits from the retimer in store-and-forward mode",
            port_name(
                p
            ),
            nullified_seen(
                p
            )
            ));
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // a NAK that rides in a nullified flit
  // ------------------------------------------------------------------------------------------
  // Neighbor A drops one flit from the retimer and sends its NAK in a nullified flit, a NOP on
  // an idle hop in the first round and a payload flit under load in the second. The retimer
  // must take the NAK and replay within the bound checked at the ports, and never through its
  // replay timer, which would take REPLAY_TIMEOUT (1,024 cycles).
  static task automatic run_null_nak();
    bit [31:0] word;
    bit [31:0] timeouts;
    bit [31:0] naks_in;
    longint seq;
    longint since;
    longint nulls;
    longint naks_at_a;
    longint timeouts_at_a;
    int checked;
    int late;
    string carrier;
    nl_check_offer("link-up");
    lb.saturate = 1'b1;
    for (int round = 0; round < 2; round++) begin
      la.saturate = (round == 1);
      repeat (NL_QUIET) @(posedge clk);
      read_counter(0, CNT_TIMEOUTS, word);
      read_counter(0, NL_CNT_NAK_RCVD, word);
      nulls = la.sent_null_naks;
      naks_at_a = la.naks_received;
      timeouts_at_a = la.timeouts;
      checked = replay_checked[0];
      late = replay_bad[0];
      seq = la.expect_seq + 8;
      la.drop_arrival_of(seq, 1);
      la.null_naks = 1;
      $display("%0t round %0d: neighbor A drops seq %0d and nullifies the flit with its NAK",
               $realtime, round, seq);

      since = cycles;
      while (!(la.arrivals.exists(seq) && la.arrivals[seq] >= 2) && cycles - since < NL_REPLAY_WAIT)
        @(posedge clk);
      check(la.arrivals.exists(seq) && la.arrivals[seq] >= 2, $sformatf(
            "round %0d: seq %0d not replayed to neighbor A within %0d cycles",
            round,
            seq,
            NL_REPLAY_WAIT
            ));
      $display("%0t round %0d: seq %0d back at neighbor A %0d cycles after the drop was set",
               $realtime, round, seq, cycles - since);
      repeat (NL_SETTLE) @(posedge clk);

      check(la.sent_null_naks == nulls + 1, $sformatf(
            "round %0d: neighbor A sent %0d NAKs in nullified flits, expected 1",
            round,
            la.sent_null_naks - nulls
            ));
      check(la.null_naks == 0, $sformatf("round %0d: the NAK was never sent", round));
      if (la.sent_null_naks > nulls) begin
        carrier = (la.null_nak_header[1:0] == TYPE_NOP) ? "NOP" : "payload";
        $display("round %0d: the NAK rode in a nullified %s flit (header %h)", round, carrier,
                 la.null_nak_header);
        check(la.null_nak_header[1:0] == ((round == 0) ? TYPE_NOP : TYPE_PAYLOAD), $sformatf(
              "round %0d: the NAK rode in a flit of type %0d", round, la.null_nak_header[1:0]));
      end
      read_counter(0, CNT_TIMEOUTS, timeouts);
      read_counter(0, NL_CNT_NAK_RCVD, naks_in);
      $display("round %0d: port A TIMEOUTS %0d, NAK_RCVD %0d", round, timeouts, naks_in);
      check(timeouts == 0, $sformatf(
            "round %0d: the retimer replayed toward A on its timer (TIMEOUTS %0d)", round, timeouts
            ));
      check(naks_in == 1, $sformatf(
            "round %0d: NAK_RCVD of port A %0d, expected 1", round, naks_in));
      check(replay_checked[0] == checked + 1 && replay_bad[0] == late, $sformatf(
            "round %0d: %0d replays measured at port A after the NAK, %0d late",
            round,
            replay_checked[0] - checked,
            replay_bad[0] - late
            ));
      check(la.naks_received == naks_at_a, $sformatf(
            "round %0d: the retimer sent %0d NAKs to neighbor A",
            round,
            la.naks_received - naks_at_a
            ));
      check(la.timeouts == timeouts_at_a, $sformatf(
            "round %0d: neighbor A replayed on its timer", round));
    end
    drain();
  endtask

  // ------------------------------------------------------------------------------------------
  // NULL_OK in both directions, and changed by the neighbor at a retrain
  // ------------------------------------------------------------------------------------------
  // Neighbor B starts with the NULL_OK of its plusarg, offers the other value at a retrain
  // asked by the retimer, and its first value again at one of its own. A neighbor that sent
  // NULL_OK 0 fails any nullified flit it receives.
  static task automatic run_null_ok_status();
    bit first;
    first = u_nbr_b.null_ok;
    repeat (NL_SETTLE) @(posedge clk);
    nl_check_offer("link-up");
    for (int p = 0; p < 2; p++) nl_check_status(p, "link-up");
    set_saturate(1'b1);
    wait_delivered(flits / 3);

    u_nbr_b.set_null_ok(!first);
    nl_retrain_b(1'b1, "first retrain");
    nl_check_offer("first retrain");
    for (int p = 0; p < 2; p++) nl_check_status(p, "first retrain");
    wait_delivered(2 * flits / 3);

    u_nbr_b.set_null_ok(first);
    nl_retrain_b(1'b0, "second retrain");
    nl_check_offer("second retrain");
    for (int p = 0; p < 2; p++) nl_check_status(p, "second retrain");
    wait_delivered(flits);
    drain();
    for (int p = 0; p < 2; p++)
      check(nullified_seen(p) == 0, $sformatf(
            "neighbor %s received %0d nullified flits from the retimer in store-and-forward mode",
            port_name(
                p
            ),
            nullified_seen(
                p
            )
            ));
  endtask

  // ------------------------------------------------------------------------------------------
  // nothing but nullified flits from neighbor A for four times IDLE_LIMIT
  // ------------------------------------------------------------------------------------------
  // With every payload flit nullified, A sends nothing else while it has a flit to send, so
  // the retimer sees no good flit at all and must still not retrain on IDLE_LIMIT (256 slots).
  // Neighbor B sends light traffic toward A meanwhile.
  static task automatic run_null_idle();
    bit [31:0] word;
    longint sent_before[3];
    int retrains;
    int downs;
    nl_check_offer("link-up");
    apb_write(NL_RETRAIN_CFG, NL_RETRAIN_CFG_IDLE256);
    read_counter(0, CNT_RETRAINS, word);
    read_counter(0, CNT_TIMEOUTS, word);
    for (int s = 0; s < NUM_STACKS; s++) lb.rate[s] = 100;
    repeat (NL_QUIET) @(posedge clk);

    sent_before = '{la.sent_new, la.sent_replay, la.sent_nop};
    retrains = u_nbr_a.retrains;
    downs = la.downs;
    la.nullify_percent = 100;
    la.saturate = 1'b1;
    repeat (4 * NL_IDLE_SLOTS * 4) @(posedge clk);
    la.saturate = 1'b0;
    la.nullify_percent = 0;
    check(la.sent_new == sent_before[0] && la.sent_replay == sent_before[1] &&
              la.sent_nop == sent_before[2], $sformatf(
          "neighbor A sent %0d new, %0d replayed and %0d NOP flits that were not nullified",
          la.sent_new - sent_before[0],
          la.sent_replay - sent_before[1],
          la.sent_nop - sent_before[2]
          ));
    $display("%0t neighbor A sent %0d nullified flits in a row", $realtime, la.sent_null);
    repeat (NL_SETTLE) @(posedge clk);

    read_counter(0, CNT_RETRAINS, word);
    check(word == 0 && u_nbr_a.retrains == retrains && la.downs == downs, $sformatf(
          "hop A retrained with only nullified flits arriving (RETRAINS %0d)", word));

    // the ACKs toward A came in those flits alone
    read_counter(0, CNT_TIMEOUTS, word);
    check(word == 0, $sformatf("port A: TIMEOUTS %0d with the ACKs in nullified flits", word));
    apb_read(NL_NULLIFIED[0], word);
    check(word == 32'(la.sent_null), $sformatf(
          "A_NULLIFIED %0d, neighbor A sent %0d nullified flits", word, la.sent_null));
    apb_write(NL_RETRAIN_CFG, NL_RETRAIN_CFG_DEFAULT);
    la.add_payloads(0, 50);
    drain();
  endtask

  // ------------------------------------------------------------------------------------------
  // nullified flits of a reserved type with every field wrong
  // ------------------------------------------------------------------------------------------
  // Neighbor A sends 20 of them among light traffic both ways. Each has the NAK bit set, an ACK
  // 100 past the one last sent and a credit count of the last stack 100 higher. Taken, they
  // would start a replay, log a protocol error or let the retimer overrun A's buffer.
  static task automatic run_null_reserved();
    bit [31:0] word;
    bit [31:0] naks_in;
    bit [31:0] replays;
    nl_check_offer("link-up");
    for (int s = 0; s < NUM_STACKS; s++) begin
      la.rate[s] = 320 / NUM_STACKS;
      lb.rate[s] = 320 / NUM_STACKS;
    end
    wait_delivered(flits / 4);
    apb_write(NL_ERRLOG_CODE, 32'h8000_0000);
    read_counter(0, NL_CNT_NAK_RCVD, word);
    read_counter(0, NL_CNT_REPLAYS, word);
    apb_read(NL_NULLIFIED[0], word);

    la.null_reserved = NL_RESERVED_COUNT;
    while (la.null_reserved > 0) @(posedge clk);
    wait_delivered(flits / 2);

    read_counter(0, NL_CNT_NAK_RCVD, naks_in);
    read_counter(0, NL_CNT_REPLAYS, replays);
    check(naks_in == 0 && replays == 0, $sformatf(
          "port A: NAK_RCVD %0d, REPLAYS %0d after nullified flits of type 3", naks_in, replays));
    apb_read(NL_ERRLOG_CODE, word);
    check(word == 0, $sformatf("ERRLOG_CODE 0x%08h after nullified flits of type 3", word));
    apb_read(NL_NULLIFIED[0], word);
    check(word == NL_RESERVED_COUNT, $sformatf(
          "A_NULLIFIED %0d, neighbor A sent %0d nullified flits of type 3", word,
          NL_RESERVED_COUNT));
    check(la.sent_null_reserved == NL_RESERVED_COUNT, $sformatf(
          "neighbor A sent %0d nullified flits of type 3", la.sent_null_reserved));
    check(la.naks_received == 0, $sformatf(
          "neighbor A received %0d NAKs", la.naks_received));
    wait_delivered(flits);
    drain();
  endtask

  static task automatic run_null_group(input string name, output bit found);
    found = 1'b1;
    case (name)
      "null_flow": run_null_flow();
      "null_nak": run_null_nak();
      "null_idle": run_null_idle();
      "null_reserved": run_null_reserved();
      "null_ok_status": run_null_ok_status();
      default: found = 1'b0;
    endcase
  endtask
endclass
