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
localparam int NL_ROUNDS = 8;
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
  // The neighbor of the port drops one flit from the retimer and sends its NAK in a nullified
  // flit, a NOP on an idle hop in the first round and a payload flit under load in the second.
  // The retimer must take the NAK and replay within the bound checked at the ports, and never
  // through its replay timer, which would take REPLAY_TIMEOUT (1,024 cycles).
  static task automatic run_null_nak(input int port);
    bit [31:0] word;
    bit [31:0] timeouts;
    bit [31:0] naks_in;
    longint seq;
    longint since;
    longint nulls;
    longint naks_at;
    longint timeouts_at;
    int checked;
    int late;
    string carrier;
    string name;
    tb_nbr_link link;
    tb_nbr_link other;
    link = links[port];
    other = links[1-port];
    name = port_name(port);
    nl_check_offer("link-up");
    other.saturate = 1'b1;
    for (int round = 0; round < 2; round++) begin
      link.saturate = (round == 1);
      repeat (NL_QUIET) @(posedge clk);
      read_counter(port, CNT_TIMEOUTS, word);
      read_counter(port, NL_CNT_NAK_RCVD, word);
      nulls = link.sent_null_naks;
      naks_at = link.naks_received;
      timeouts_at = link.timeouts;
      checked = replay_checked[port];
      late = replay_bad[port];
      seq = link.expect_seq + 8;
      link.drop_arrival_of(seq, 1);
      link.null_naks = 1;
      $display("%0t round %0d: neighbor %s drops seq %0d and nullifies the flit with its NAK",
               $realtime, round, name, seq);

      since = cycles;
      while (!(link.arrivals.exists(seq) && link.arrivals[seq] >= 2) &&
             cycles - since < NL_REPLAY_WAIT)
        @(posedge clk);
      check(link.arrivals.exists(seq) && link.arrivals[seq] >= 2, $sformatf(
            "round %0d: seq %0d not replayed to neighbor %s within %0d cycles",
            round,
            seq,
            name,
            NL_REPLAY_WAIT
            ));
      $display("%0t round %0d: seq %0d back at neighbor %s %0d cycles after the drop was set",
               $realtime, round, seq, name, cycles - since);
      repeat (NL_SETTLE) @(posedge clk);

      check(link.sent_null_naks == nulls + 1, $sformatf(
            "round %0d: neighbor %s sent %0d NAKs in nullified flits, expected 1",
            round,
            name,
            link.sent_null_naks - nulls
            ));
      check(link.null_naks == 0, $sformatf("round %0d: the NAK was never sent", round));
      if (link.sent_null_naks > nulls) begin
        carrier = (link.null_nak_header[1:0] == TYPE_NOP) ? "NOP" : "payload";
        $display("round %0d: the NAK rode in a nullified %s flit (header %h)", round, carrier,
                 link.null_nak_header);
        check(link.null_nak_header[1:0] == ((round == 0) ? TYPE_NOP : TYPE_PAYLOAD), $sformatf(
              "round %0d: the NAK rode in a flit of type %0d", round, link.null_nak_header[1:0]));
      end
      read_counter(port, CNT_TIMEOUTS, timeouts);
      read_counter(port, NL_CNT_NAK_RCVD, naks_in);
      $display("round %0d: port %s TIMEOUTS %0d, NAK_RCVD %0d", round, name, timeouts, naks_in);
      check(timeouts == 0, $sformatf(
            "round %0d: the retimer replayed toward %s on its timer (TIMEOUTS %0d)",
            round,
            name,
            timeouts
            ));
      check(naks_in == 1, $sformatf(
            "round %0d: NAK_RCVD of port %s %0d, expected 1", round, name, naks_in));
      check(replay_checked[port] == checked + 1 && replay_bad[port] == late, $sformatf(
            "round %0d: %0d replays measured at port %s after the NAK, %0d late",
            round,
            replay_checked[port] - checked,
            name,
            replay_bad[port] - late
            ));
      check(link.naks_received == naks_at, $sformatf(
            "round %0d: the retimer sent %0d NAKs to neighbor %s",
            round,
            link.naks_received - naks_at,
            name
            ));
      check(link.timeouts == timeouts_at, $sformatf(
            "round %0d: neighbor %s replayed on its timer", round, name));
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

  // reads the counters of one port that a round checks, which clears them
  static task automatic nl_port_counts(input int port, output bit [31:0] nullified,
                                       output bit [31:0] crc_fail, output bit [31:0] naks_out,
                                       output bit [31:0] proto, output bit [31:0] duplicates);
    apb_read(NL_NULLIFIED[port], nullified);
    read_counter(port, CNT_CRC_FAIL, crc_fail);
    read_counter(port, CNT_NAK_SENT, naks_out);
    read_counter(port, CNT_PROTO_ERR, proto);
    read_counter(port, CNT_DUPLICATES, duplicates);
  endtask

  // waits until the neighbor has sent count more new flits and everything is acknowledged
  static task automatic nl_wait_sent(input tb_nbr_link link, input longint count);
    longint since;
    since = cycles;
    while (!(link.sent_new >= count && link.idle()) && cycles - since < NL_REPLAY_WAIT)
      @(posedge clk);
    check(link.sent_new >= count && link.idle(), $sformatf(
          "%s did not get its flits acknowledged within %0d cycles", link.name, NL_REPLAY_WAIT));
    repeat (NL_SETTLE) @(posedge clk);
  endtask

  // ------------------------------------------------------------------------------------------
  // a nullified flit and then a CRC error from the same neighbor
  // ------------------------------------------------------------------------------------------
  // The neighbor nullifies its next payload flit and sends it again at once with a bad CRC, on
  // an idle hop, port A and B in turn. Only the second is an error, so the port must count one
  // CRC_FAIL and send one NAK. A port that took the nullified flit for a CRC error would count
  // two, and its NAK state would swallow the NAK of the real error.
  static task automatic run_null_then_crc();
    bit [31:0] nullified;
    bit [31:0] crc_fail;
    bit [31:0] naks_out;
    bit [31:0] proto;
    bit [31:0] duplicates;
    longint naks_at;
    longint timeouts_at;
    longint nulls_at;
    int port;
    tb_nbr_link link;
    nl_check_offer("link-up");
    for (int p = 0; p < 2; p++) nl_port_counts(p, nullified, crc_fail, naks_out, proto, duplicates);
    for (int round = 0; round < NL_ROUNDS; round++) begin
      port = round % 2;
      link = links[port];
      repeat (NL_QUIET) @(posedge clk);
      naks_at = link.naks_received;
      timeouts_at = link.timeouts;
      nulls_at = link.sent_null;
      link.null_payloads = 1;
      link.bad_payloads = 1;
      link.add_payloads(round % NUM_STACKS, 1);
      nl_wait_sent(link, link.sent_new + 1);

      nl_port_counts(port, nullified, crc_fail, naks_out, proto, duplicates);
      $display("%0t round %0d: port %s NULLIFIED %0d CRC_FAIL %0d NAK_SENT %0d", $realtime, round,
               port_name(port), nullified, crc_fail, naks_out);
      check(link.sent_null == nulls_at + 1 && link.null_payloads == 0, $sformatf(
            "round %0d: neighbor %s sent %0d nullified flits, expected 1", round, port_name(port),
            link.sent_null - nulls_at));
      check(nullified == 1 && crc_fail == 1 && naks_out == 1, $sformatf(
            "round %0d: port %s NULLIFIED %0d, CRC_FAIL %0d, NAK_SENT %0d, expected 1 each", round,
            port_name(port), nullified, crc_fail, naks_out));
      check(link.naks_received == naks_at + 1, $sformatf(
            "round %0d: neighbor %s received %0d NAKs, expected 1", round, port_name(port),
            link.naks_received - naks_at));
      check(link.timeouts == timeouts_at, $sformatf(
            "round %0d: neighbor %s replayed on its timer", round, port_name(port)));
    end
    drain();
  endtask

  // ------------------------------------------------------------------------------------------
  // a nullified payload flit, then a NOP and the payload flit with its sequence number
  // ------------------------------------------------------------------------------------------
  // The neighbor sends payload flit n, a nullified copy of the next flit with seq n + 1, one NOP
  // (seq n + 1) and then payload flit n + 1, on an idle hop, port A and B in turn. A port that
  // let the nullified flit advance E would take the NOP as behind E and drop n + 1 as a
  // duplicate.
  static task automatic run_null_seq();
    bit [31:0] nullified;
    bit [31:0] crc_fail;
    bit [31:0] naks_out;
    bit [31:0] proto;
    bit [31:0] duplicates;
    bit [31:0] word;
    longint naks_at;
    longint timeouts_at;
    longint nulls_at;
    int port;
    tb_nbr_link link;
    nl_check_offer("link-up");
    for (int p = 0; p < 2; p++) nl_port_counts(p, nullified, crc_fail, naks_out, proto, duplicates);
    apb_write(NL_ERRLOG_CODE, 32'h8000_0000);
    for (int round = 0; round < NL_ROUNDS; round++) begin
      port = round % 2;
      link = links[port];
      repeat (NL_QUIET) @(posedge clk);
      naks_at = link.naks_received;
      timeouts_at = link.timeouts;
      nulls_at = link.sent_null;
      link.null_after = 1;
      link.null_payloads = 1;
      link.null_gap = 1;
      link.add_payloads(round % NUM_STACKS, 2);
      nl_wait_sent(link, link.sent_new + 2);
      link.null_gap = 0;

      nl_port_counts(port, nullified, crc_fail, naks_out, proto, duplicates);
      $display("%0t round %0d: port %s NULLIFIED %0d NAK_SENT %0d PROTO_ERR %0d DUPLICATES %0d",
               $realtime, round, port_name(port), nullified, naks_out, proto, duplicates);
      check(link.sent_null == nulls_at + 1 && link.null_payloads == 0, $sformatf(
            "round %0d: neighbor %s sent %0d nullified flits, expected 1", round, port_name(port),
            link.sent_null - nulls_at));
      check(nullified == 1, $sformatf(
            "round %0d: %s_NULLIFIED %0d, expected 1", round, port_name(port), nullified));
      check(crc_fail == 0 && naks_out == 0 && proto == 0 && duplicates == 0, $sformatf(
            "round %0d: port %s CRC_FAIL %0d, NAK_SENT %0d, PROTO_ERR %0d, DUPLICATES %0d", round,
            port_name(port), crc_fail, naks_out, proto, duplicates));
      check(link.naks_received == naks_at && link.timeouts == timeouts_at, $sformatf(
            "round %0d: neighbor %s received %0d NAKs and replayed %0d times on its timer", round,
            port_name(port), link.naks_received - naks_at, link.timeouts - timeouts_at));
    end
    apb_read(NL_ERRLOG_CODE, word);
    check(word == 0, $sformatf("ERRLOG_CODE 0x%08h after the nullified flits", word));
    drain();
  endtask

  static task automatic run_null_group(input string name, output bit found);
    found = 1'b1;
    case (name)
      "null_flow": run_null_flow();
      "null_nak": run_null_nak(0);
      "null_nak_b": run_null_nak(1);
      "null_then_crc": run_null_then_crc();
      "null_seq": run_null_seq();
      "null_idle": run_null_idle();
      "null_reserved": run_null_reserved();
      "null_ok_status": run_null_ok_status();
      default: found = 1'b0;
    endcase
  endtask
endclass
