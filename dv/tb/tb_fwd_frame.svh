// Flit framing tests of tb_fwd: elastic buffer errors, garbage and lost words on the lanes

  // registers
  localparam bit [11:0] FRAME_CTRL = 12'h008;
  localparam bit [11:0] FRAME_STATUS[2] = '{12'h040, 12'h050};
  localparam bit [11:0] FRAME_IRQ_STATUS = 12'h080;
  localparam bit [11:0] FRAME_IRQ_ENABLE = 12'h084;
  localparam bit [11:0] FRAME_ERRLOG_CODE = 12'h08C;
  localparam bit [11:0] FRAME_ERRLOG_DETAIL = 12'h090;
  localparam bit [31:0] FRAME_CTRL_ENABLED = 32'h0000_0003;
  localparam bit [31:0] FRAME_LOG_VALID = 32'h8000_0000;
  localparam bit [31:0] FRAME_IRQ_ALL = 32'h0000_3FFF;
  localparam int FRAME_RETRAIN_BIT = 8;  // CTRL.A_RETRAIN, B at the next bit

  // IRQ_STATUS bits of port A, port B at the next bit
  localparam int FRAME_IRQ_RETRAIN = 2;
  localparam int FRAME_IRQ_PROTO = 4;
  localparam int FRAME_IRQ_CRC = 6;
  localparam int FRAME_IRQ_EB = 8;

  // log codes
  localparam bit [7:0] FRAME_LOG_CRC = 8'h01;
  localparam bit [7:0] FRAME_LOG_RS = 8'h02;
  localparam bit [7:0] FRAME_LOG_OVERFLOW = 8'h09;
  localparam bit [7:0] FRAME_LOG_UNDERFLOW = 8'h0A;
  localparam bit [7:0] FRAME_LOG_EARLY = 8'h0F;

  // counters not named in tb_fwd.sv
  localparam int FRAME_CNT_CORRECTED = 0;
  localparam int FRAME_CNT_EB_ERR = 14;

  // counters a test clears at its start, all but the flit counts and DROPPED that the final
  // checks of tb_fwd.sv compare with the reference model
  localparam int FRAME_CLEARED[11] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 14};

  // channel faults at a chosen word of a neighbor's stream
  localparam int HIT_NONE = 0;
  localparam int HIT_HEADER = 1;  // beat 0 of a payload flit
  localparam int HIT_CLOSE = 2;  // last word of beat 3 of a payload flit
  localparam int HIT_BEFORE_SKIP = 3;  // last word ahead of a skip set
  localparam int HIT_AFTER_SKIP = 4;  // first word behind a skip set
  localparam int HIT_SKIP_LANES = 5;  // a quarter of the lanes of a skip set
  localparam int HIT_HEADER_LANE = 6;  // the header word on logical lane 0 only
  localparam int HIT_RUN = 7;  // beats 2 and 3 of a payload flit and beat 0 of the next
  localparam int HIT_DROP = 8;  // one word lost on every lane

  // cycles for a broken flit to be decided, NAKed and replayed
  localparam int FRAME_SETTLE = 300;
  localparam int FRAME_HIT_WAIT = 20000;

  // ------------------------------------------------------------------------------------------
  // receive decoders: what each port must make of the words at its pins
  // ------------------------------------------------------------------------------------------
  tb_port_mon frame_in[2];
  tb_deskew frame_deskew[2];
  bit frame_watch = 1'b0;

  // counts since frame_expect_reset, and the first bad flit since frame_event_mark
  longint frame_uncorrectable[2];
  longint frame_crc_fail[2];
  longint frame_corrected[2];
  longint frame_bad_total[2];
  real frame_last_good[2];
  bit frame_first_seen[2];
  bit [7:0] frame_first_code[2];
  bit [31:0] frame_first_header[2];

  function automatic void frame_expect_reset(input int port);
    frame_uncorrectable[port] = 0;
    frame_crc_fail[port] = 0;
    frame_corrected[port] = 0;
  endfunction

  function automatic void frame_event_mark(input int port);
    frame_first_seen[port] = 1'b0;
  endfunction

  // framing checks of each flit
  class frame_checks;
    // A failed RS check is logged with the header as received, a CRC failure with the corrected one.
    static function automatic void frame_take_in(input int port, input tb_port_mon::flit_rec_t rec);
      bit [2047:0] change;
      bit [2047:0] fixed;
      int symbols;
      int verdict;
      bit [7:0] code;
      bit [31:0] header;
      verdict = flit_decode(rec.flit, change, symbols);
      fixed = rec.flit ^ change;
      if (verdict == RS_FAILED) begin
        frame_uncorrectable[port]++;
        code   = FRAME_LOG_RS;
        header = rec.flit[31:0];
      end else if (!flit_crc_ok(fixed)) begin
        frame_crc_fail[port]++;
        code   = FRAME_LOG_CRC;
        header = fixed[31:0];
      end else begin
        frame_corrected[port] += symbols;
        frame_last_good[port] = rec.time_first;
        return;
      end
      frame_bad_total[port]++;
      if (!frame_first_seen[port]) begin
        frame_first_seen[port]   = 1'b1;
        frame_first_code[port]   = code;
        frame_first_header[port] = header;
      end
    endfunction
  endclass

  always @(posedge a_rx_clk) begin
    if (frame_watch) begin
      frame_deskew[0].set_used(~nbr_a_tx_idle);
      frame_in[0].sample(frame_deskew[0].push(a_rx_data), nbr_a_tx_idle, $realtime);
    end
  end

  always @(posedge b_rx_clk) begin
    if (frame_watch) begin
      frame_deskew[1].set_used(~nbr_b_tx_idle);
      frame_in[1].sample(frame_deskew[1].push(b_rx_data), nbr_b_tx_idle, $realtime);
    end
  end

  always @(posedge clk) begin
    if (frame_watch)
      for (int p = 0; p < 2; p++)
        while (frame_in[p].flits.size() > 0)
          frame_checks::frame_take_in(p, frame_in[p].flits.pop_front());
  end

  // decoders start before link-up, so they see the first SDS
  initial begin
    for (int p = 0; p < 2; p++) begin
      frame_in[p] = new({"frame_in_", port_name(p)});
      frame_deskew[p] = new();
      frame_expect_reset(p);
      frame_event_mark(p);
      frame_bad_total[p] = 0;
      frame_last_good[p] = 0.0;
    end
    #(1ns);
    for (int lane = 0; lane < 18; lane++) begin
      frame_deskew[0].delay[lane] = u_ch_a_rx.delay[lane];
      frame_deskew[0].route[lane] = u_ch_a_rx.route[lane];
      frame_deskew[1].delay[lane] = u_ch_b_rx.delay[lane];
      frame_deskew[1].route[lane] = u_ch_b_rx.route[lane];
    end
    if (test.substr(0, 5) == "frame_") frame_watch = 1'b1;
  end

  // ------------------------------------------------------------------------------------------
  // neighbor and channel by port number
  // ------------------------------------------------------------------------------------------

  function automatic bit frame_width8(input int port);
    return (port == 0) ? u_nbr_a.width8 : u_nbr_b.width8;
  endfunction

  function automatic int frame_delay(input int port, input int lane);
    return (port == 0) ? u_ch_a_rx.delay[lane] : u_ch_b_rx.delay[lane];
  endfunction

  task automatic frame_set_delay(input int port, input int lane, input int bits);
    if (port == 0) u_ch_a_rx.set_delay(lane, bits);
    else u_ch_b_rx.set_delay(lane, bits);
  endtask

  task automatic frame_set_garbage(input int port, input bit [17:0] mask);
    if (port == 0) u_ch_a_rx.set_garbage(mask);
    else u_ch_b_rx.set_garbage(mask);
  endtask

  // receive lanes under a set of the neighbor's logical lanes
  function automatic bit [17:0] frame_rx_lanes(input int port, input bit [15:0] logical);
    bit [17:0] mask;
    int lane;
    mask = '0;
    for (int l = 0; l < (frame_width8(port) ? 8 : 16); l++) begin
      if (!logical[l]) continue;
      lane = (port == 0) ? u_nbr_a.tx_map[l] : u_nbr_b.tx_map[l];
      mask[(port == 0) ? u_ch_a_rx.route[lane] : u_ch_b_rx.route[lane]] = 1'b1;
    end
    return mask;
  endfunction

  // ------------------------------------------------------------------------------------------
  // the word each neighbor put on its lanes at its last edge, which the channel takes next
  // ------------------------------------------------------------------------------------------
  typedef struct {
    bit data;  // a flit beat
    bit skip;
    int index;
    bit second;  // second word of a beat at 8 lanes
    bit payload;
    bit skip_next;  // the next word is a skip set
    bit skip_far;  // no skip set for the next few flits
  } frame_word_t;

  frame_word_t frame_words[2][4];  // newest first

  function automatic frame_word_t frame_word_now(input int port);
    frame_word_t word;
    bit [31:0] lane_word;
    int beat;
    bit half;
    bit active;
    word.data = 1'b0;
    word.skip = 1'b0;
    word.index = 0;
    word.second = 1'b0;
    word.payload = 1'b0;
    word.skip_next = 1'b0;
    word.skip_far = 1'b0;
    if (port == 0) begin
      active = u_nbr_a.state == ST_ACTIVE && u_nbr_a.tx_phase == u_nbr_a.TXP_DATA;
      lane_word = nbr_a_tx_data[32*u_nbr_a.tx_map[0]+:32];
      beat = u_nbr_a.tx_beat;
      half = u_nbr_a.tx_half;
      word.payload = u_nbr_a.tx_flit[1:0] == TYPE_PAYLOAD;
      word.skip_next = beat == 0 && u_nbr_a.skip_count >= u_nbr_a.skip_interval;
      word.skip_far = u_nbr_a.skip_count + 16 < u_nbr_a.skip_interval;
    end else begin
      active = u_nbr_b.state == ST_ACTIVE && u_nbr_b.tx_phase == u_nbr_b.TXP_DATA;
      lane_word = nbr_b_tx_data[32*u_nbr_b.tx_map[0]+:32];
      beat = u_nbr_b.tx_beat;
      half = u_nbr_b.tx_half;
      word.payload = u_nbr_b.tx_flit[1:0] == TYPE_PAYLOAD;
      word.skip_next = beat == 0 && u_nbr_b.skip_count >= u_nbr_b.skip_interval;
      word.skip_far = u_nbr_b.skip_count + 16 < u_nbr_b.skip_interval;
    end
    if (!active || lane_word == SDS_WORD) return word;

    // at 8 lanes the half flag has already turned over for the word that follows
    word.second = frame_width8(port) && !half;
    if (lane_word == SKIP_WORD) begin
      word.skip = 1'b1;
      return word;
    end
    word.data  = 1'b1;
    word.index = (beat + 3) % 4;
    return word;
  endfunction

  // one fault request per port
  int hit_kind[2] = '{HIT_NONE, HIT_NONE};
  int hit_index[2];  // beat index of the word to lose, for HIT_DROP
  int hit_left[2] = '{0, 0};
  bit [17:0] hit_mask[2];
  longint hit_done[2] = '{0, 0};
  bit hit_on = 1'b0;

  function automatic bit hit_matches(input int port, input frame_word_t word);
    bit last_word;
    int lost;
    last_word = word.second == frame_width8(port);
    case (hit_kind[port])
      HIT_HEADER, HIT_HEADER_LANE: return word.data && word.index == 0 && !word.second &&
          word.payload;
      HIT_CLOSE: return word.data && word.index == 3 && last_word && word.payload;
      HIT_BEFORE_SKIP: return word.data && word.index == 3 && last_word && word.skip_next;
      HIT_AFTER_SKIP: return word.data && word.index == 0 && !word.second &&
          frame_words[port][1].skip;
      HIT_SKIP_LANES: return word.skip && !word.second;
      HIT_RUN: return word.data && word.index == 2 && !word.second && word.payload && word.skip_far;
      HIT_DROP: begin
        // the channel skips the word it would have sent next, delay/32 words back
        lost = frame_delay(port, 0) / 32;
        if (lost < 1 || lost > 3) return 1'b0;
        return frame_words[port][lost].data && frame_words[port][lost].index == hit_index[port] &&
            !frame_width8(port);
      end
      default: return 1'b0;
    endcase
  endfunction

  // Garbage set at a neighbor's falling edge covers the word the channel takes at its next
  // rising edge, which is the word the neighbor put out at its last rising edge.
  task automatic hit_step(input int port);
    frame_word_t word;
    int words;
    for (int k = 3; k > 0; k--) frame_words[port][k] = frame_words[port][k-1];
    word = frame_word_now(port);
    frame_words[port][0] = word;

    if (hit_left[port] == 0 && hit_kind[port] != HIT_NONE && hit_matches(port, word)) begin
      words = 1;
      case (hit_kind[port])
        HIT_HEADER_LANE: hit_mask[port] = frame_rx_lanes(port, 16'h0001);
        HIT_SKIP_LANES:
        hit_mask[port] = frame_rx_lanes(port, frame_width8(port) ? 16'h0024 : 16'h4842);
        HIT_RUN: begin
          hit_mask[port] = frame_rx_lanes(port, 16'hFFFF);
          words = frame_width8(port) ? 6 : 3;
        end
        HIT_DROP: begin
          for (int lane = 0; lane < 18; lane++)
            frame_set_delay(port, lane, frame_delay(port, lane) - 32);
          words = 0;
        end
        default: hit_mask[port] = frame_rx_lanes(port, 16'hFFFF);
      endcase
      hit_left[port] = words;
      hit_kind[port] = HIT_NONE;
      hit_done[port]++;
    end

    if (hit_left[port] > 0) begin
      frame_set_garbage(port, hit_mask[port]);
      hit_left[port]--;
    end else begin
      frame_set_garbage(port, '0);
    end
  endtask

  always @(negedge nclk_a) if (hit_on) hit_step(0);
  always @(negedge nclk_b) if (hit_on) hit_step(1);

  // ------------------------------------------------------------------------------------------
  // clock offset of one neighbor, and the beats its buffer had to absorb
  // ------------------------------------------------------------------------------------------
  bit swing_on = 1'b0;
  int swing_port;
  longint swing_end;
  real swing_back;
  bit count_on = 1'b0;
  longint count_words;
  longint count_cycles;

  always @(posedge clk) begin
    if (count_on) count_cycles++;
    if (swing_on && cycles >= swing_end) begin
      ppm_offset[swing_port] = swing_back;
      swing_on = 1'b0;
      $display("%0t neighbor %s clock back at %0.0f ppm", $realtime, port_name(swing_port),
               swing_back);
    end
  end

  always @(posedge a_rx_clk) if (count_on && swing_port == 0) count_words++;
  always @(posedge b_rx_clk) if (count_on && swing_port == 1) count_words++;

  // ------------------------------------------------------------------------------------------
  // a correction now and then from both neighbors
  // ------------------------------------------------------------------------------------------
  bit fix_now_and_then = 1'b0;
  localparam int FIX_GAP = 700;

  always @(posedge clk) begin
    bit [2047:0] mask;
    if (fix_now_and_then && cycles % FIX_GAP == 0) begin
      mask = symbol_errors(0, 1 + prng_below(rng, 2), 4, CRC_BYTE - 1) |
          symbol_errors(1, 1 + prng_below(rng, 2), 0, 255);
      if (u_nbr_a.inject_queue.size() == 0) u_nbr_a.inject(u_nbr_a.MATCH_PAYLOAD, 0, 1, '0, mask);
      if (u_nbr_b.inject_queue.size() == 0) u_nbr_b.inject(u_nbr_b.MATCH_PAYLOAD, 0, 1, '0, mask);
    end
  end

  // ------------------------------------------------------------------------------------------
  // elastic buffer errors: one neighbor's clock far off for a while, then back within the limit
  // ------------------------------------------------------------------------------------------
  typedef struct {
    int events;
    int windows;  // irq windows with exactly one buffer error
    int early;  // too-early closing beats counted in those windows
    int early_logged;
    int naks;
    longint eb_err;
    longint proto_err;
    longint nak_sent;
  } eb_tally_t;

  // framing tests
  class frame_tests;
    static function automatic int frame_nbr_retrains(input int port);
      return (port == 0) ? u_nbr_a.retrains : u_nbr_b.retrains;
    endfunction

    static function automatic longint frame_nbr_skips(input int port);
      return (port == 0) ? u_nbr_a.tx_skips : u_nbr_b.tx_skips;
    endfunction

    static function automatic int frame_skip_interval(input int port);
      return (port == 0) ? u_nbr_a.skip_interval : u_nbr_b.skip_interval;
    endfunction

    static task automatic frame_hit(input int port, input int kind, input int index);
      longint done;
      longint start;
      done = hit_done[port];
      start = cycles;
      hit_index[port] = index;
      hit_kind[port] = kind;
      hit_on = 1'b1;
      while (hit_done[port] == done && cycles - start < FRAME_HIT_WAIT) @(posedge clk);
      check(hit_done[port] > done, $sformatf("fault %0d found no word to hit on port %s", kind,
                                             port_name(port)));
      hit_kind[port] = HIT_NONE;
    endtask

    // ------------------------------------------------------------------------------------------
    // register helpers
    // ------------------------------------------------------------------------------------------
    static task automatic frame_read(input int port, input int index, inout longint total);
      bit [31:0] value;
      read_counter(port, index, value);
      total += longint'(value);
    endtask

    // status, log and every counter but the flit counts cleared
    static task automatic frame_prepare();
      bit [31:0] value;
      apb_write(FRAME_IRQ_STATUS, FRAME_IRQ_ALL);
      apb_write(FRAME_ERRLOG_CODE, FRAME_LOG_VALID);
      for (int p = 0; p < 2; p++) foreach (FRAME_CLEARED[i]) read_counter(p, FRAME_CLEARED[i], value);
    endtask

    // A W1C of the log set up in the cycle that irq rose, so that it acts at the next rising edge.
    static task automatic clear_log_now();
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = FRAME_ERRLOG_CODE;
      pwdata = FRAME_LOG_VALID;
      pstrb = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      while (!pready) @(negedge clk);
      check(!pslverr, "W1C of ERRLOG_CODE answered with PSLVERR");
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    endtask

    static function automatic bit [31:0] log_word(input int port, input bit [7:0] code);
      return FRAME_LOG_VALID | (32'(port) << 8) | 32'(code);
    endfunction

    static task automatic check_log(input string what, input bit [31:0] code,
                                    input bit [31:0] detail);
      bit [31:0] seen_code;
      bit [31:0] seen_detail;
      apb_read(FRAME_ERRLOG_CODE, seen_code);
      apb_read(FRAME_ERRLOG_DETAIL, seen_detail);
      check(seen_code == code && seen_detail == detail, $sformatf(
            "%s: ERRLOG_CODE 0x%08h DETAIL 0x%08h, expected 0x%08h and 0x%08h", what, seen_code,
            seen_detail, code, detail));
    endtask

    // One window per buffer error that raises irq. From the second on the log is cleared one
    // cycle after irq rose. The skip beat of the error leaves the buffer ahead of any closing
    // beat behind the restart, so a too-early closing beat is decided after that clear and must
    // be the first entry of the log.
    static task automatic eb_window(input int port, input bit first, input bit late,
                                    input bit [7:0] eb_code, inout eb_tally_t tally);
      bit [31:0] code;
      bit [31:0] detail;
      bit [31:0] status;
      longint eb_err;
      longint proto_err;
      longint nak_sent;
      if (!first) clear_log_now();
      repeat (FRAME_SETTLE) @(posedge clk);
      apb_read(FRAME_ERRLOG_CODE, code);
      apb_read(FRAME_ERRLOG_DETAIL, detail);
      eb_err = 0;
      proto_err = 0;
      nak_sent = 0;
      frame_read(port, FRAME_CNT_EB_ERR, eb_err);
      frame_read(port, CNT_PROTO_ERR, proto_err);
      frame_read(port, CNT_NAK_SENT, nak_sent);
      apb_read(FRAME_IRQ_STATUS, status);
      apb_write(FRAME_IRQ_STATUS, FRAME_IRQ_ALL);
      apb_write(FRAME_ERRLOG_CODE, FRAME_LOG_VALID);
      $display("%0t buffer error window %0d of port %s: EB_ERR %0d PROTO_ERR %0d NAK_SENT %0d, log 0x%08h",
               $realtime, tally.events, port_name(port), eb_err, proto_err, nak_sent, code);
      if (late) $display("%0t irq rose during the window before, so the log was cleared late", $realtime);
      tally.events++;
      tally.eb_err += eb_err;
      tally.proto_err += proto_err;
      tally.nak_sent += nak_sent;

      if (first)
        check(code == log_word(port, eb_code) && detail == 0, $sformatf(
              "first log entry 0x%08h detail 0x%08h, expected the buffer error 0x%08h", code,
              detail, log_word(port, eb_code)));
      check(status[FRAME_IRQ_EB+port] && !status[FRAME_IRQ_CRC+port] &&
                !status[FRAME_IRQ_RETRAIN+port], $sformatf(
            "IRQ_STATUS 0x%04h after a buffer error of port %s", status, port_name(port)));
      check(eb_err >= 1, "irq rose without an elastic buffer error counted");

      // after the restart the beats are in order again, so at most one closing beat of a window
      // comes too early, and the port sends at most one NAK for it
      if (eb_err != 1) return;
      tally.windows++;
      check(proto_err <= 1 && nak_sent <= 1, $sformatf(
            "port %s counted %0d protocol errors and %0d NAKs after one buffer error",
            port_name(port), proto_err, nak_sent));
      if (proto_err == 1) begin
        tally.early++;
        check(nak_sent == 1, $sformatf("too-early closing beat at port %s without a NAK",
                                       port_name(port)));
        check(status[FRAME_IRQ_PROTO+port], $sformatf(
              "IRQ_STATUS 0x%04h without the protocol error of port %s", status, port_name(port)));
        if (!first && !late) begin
          check(code == log_word(port, FRAME_LOG_EARLY) && detail == 0, $sformatf(
                "log 0x%08h detail 0x%08h after a too-early closing beat, expected 0x%08h",
                code, detail, log_word(port, FRAME_LOG_EARLY)));
          if (code == log_word(port, FRAME_LOG_EARLY)) tally.early_logged++;
        end
      end else if (!first && !late) begin
        check(code[7:0] != FRAME_LOG_EARLY, $sformatf(
              "log 0x%08h holds a too-early closing beat that PROTO_ERR did not count", code));
      end
      if (nak_sent == 1) tally.naks++;
    endtask

    static task automatic run_frame_eb();
      int port;
      int other;
      int swing;
      int ppm;
      int back;
      int rate;
      int per_beat;
      int grace;
      int fill_beats;
      int dropped_most;
      bit overflow;
      real window;
      bit first;
      bit late;
      longint stop;
      longint beats;
      longint skips;
      longint skips_start;
      longint low;
      longint high;
      longint naks_start;
      longint timeouts_start;
      int retrains_start[2];
      longint after;
      longint values[2][16];
      bit [31:0] word;
      eb_tally_t tally;

      if (!$value$plusargs("frame_port=%d", port)) port = 0;
      if (!$value$plusargs("swing=%d", swing)) swing = 12000;
      if (!$value$plusargs("swing_ppm=%d", ppm)) ppm = 10000;
      if (!$value$plusargs("rate=%d", rate)) rate = 60;
      other = 1 - port;
      overflow = ppm > 0;
      back = overflow ? 250 : -250;
      per_beat = frame_width8(port) ? 2 : 1;
      grace = 2 * (frame_skip_interval(port) + 4) * per_beat;
      tally = '{0, 0, 0, 0, 0, 0, 0, 0};

      set_rates(rate);
      wait_delivered(flits / 8);
      frame_prepare();
      apb_write(FRAME_IRQ_ENABLE, 32'h1 << (FRAME_IRQ_EB + port));
      for (int p = 0; p < 2; p++) begin
        frame_expect_reset(p);
        retrains_start[p] = frame_nbr_retrains(p);
      end
      naks_start = links[port].naks_received;
      timeouts_start = links[port].timeouts;
      fix_now_and_then = 1'b1;

      // far off for swing cycles, then back within the limit of the table
      skips_start = frame_nbr_skips(port);
      count_words = 0;
      count_cycles = 0;
      swing_port = port;
      swing_back = real'(back);
      swing_end = cycles + longint'(swing);
      count_on = 1'b1;
      ppm_offset[port] = real'(ppm);
      swing_on = 1'b1;
      $display("%0t neighbor %s clock at %0d ppm for %0d cycles", $realtime, port_name(port), ppm,
               swing);
      stop = cycles + longint'(swing + grace);
      first = 1'b1;
      while (cycles < stop) begin
        // an error during the reads of the last window raised irq before we could clear the log
        late = irq;
        while (!irq && cycles < stop) @(negedge clk);
        if (!irq) break;
        eb_window(port, first, late, overflow ? FRAME_LOG_OVERFLOW : FRAME_LOG_UNDERFLOW, tally);
        first = 1'b0;
      end
      count_on = 1'b0;
      skips = frame_nbr_skips(port) - skips_start;
      frame_read(port, FRAME_CNT_EB_ERR, tally.eb_err);
      frame_read(port, CNT_PROTO_ERR, tally.proto_err);
      frame_read(port, CNT_NAK_SENT, tally.nak_sent);
      $display("%0t %0d buffer errors at port %s in %0d windows, %0d of them alone: %0d too-early closing beats (%0d logged as such), %0d NAKs",
               $realtime, tally.eb_err, port_name(port), tally.events, tally.windows, tally.early,
               tally.early_logged, tally.naks);

      // The fill at which the buffer restarts depends on pointer samples we cannot see, so the
      // count of errors is only bounded by the beats it had to absorb. An overflow drops from
      // 2 x EB_DEPTH - 1 half beats or more to the set distance, 5 at most, and never more than
      // EB_DEPTH + 1 beats. An underflow waits from a fill of 0 or less to 3, which takes 1 to 4
      // beats. A skip set absorbs one beat and the fill itself up to EB_DEPTH.
      beats = (count_words - count_cycles) / longint'(per_beat);
      if (!overflow) beats = -beats;
      fill_beats = EB_DEPTH;
      dropped_most = overflow ? EB_DEPTH + 1 : 4;
      low = (beats - skips - longint'(fill_beats)) / longint'(dropped_most);
      high = overflow ? beats / longint'(EB_DEPTH - 3 > 0 ? EB_DEPTH - 3 : 1) + 1 : beats + 1;
      if (low < 1) low = 1;
      $display("buffer of port %s had %0d beats to absorb with %0d skip sets, errors bounded to %0d..%0d",
               port_name(port), beats, skips, low, high);
      check(tally.eb_err >= low && tally.eb_err <= high, $sformatf(
            "EB_ERR of port %s is %0d, expected %0d to %0d", port_name(port), tally.eb_err, low,
            high));

      // The fill peaks at the read that finds a skip set at the head, where a deletion takes it
      // back by a beat. When the drift over a skip period exceeds that beat by less than the
      // drift of eight reads, the fill first reaches the overflow mark within the last eight
      // reads up to such a skip set, and the restart drops the skip set with the flit beats
      // around it. Whenever the head was the skip set or a beat 0, fewer than three flit beats
      // are then left ahead of the next closing beat, which comes too early. That is about one
      // restart in four, so a dozen without one means the count is missing.
      window = real'(frame_skip_interval(port) + 1) - 1.0e6 / real'(ppm);
      if (overflow && window > 0.0 && window <= 8.0 && tally.windows >= 12)
        check(tally.early >= 1, $sformatf(
              "no too-early closing beat counted in %0d restarts near a skip set at port %s",
              tally.windows, port_name(port)));

      // An underflow delivers a skip beat and then waits, so it drops no beat and no closing
      // beat can come early. An overflow drops beats once, so at most one per error.
      if (overflow)
        check(tally.proto_err <= tally.eb_err, $sformatf(
              "PROTO_ERR of port %s is %0d with %0d overflows", port_name(port), tally.proto_err,
              tally.eb_err));
      else
        check(tally.proto_err == 0, $sformatf(
              "PROTO_ERR of port %s is %0d after underflows only", port_name(port),
              tally.proto_err));
      check(tally.nak_sent <= tally.eb_err, $sformatf(
            "NAK_SENT of port %s is %0d with %0d buffer errors", port_name(port), tally.nak_sent,
            tally.eb_err));

      // back within the limit: no further error
      after = 0;
      wait_delivered(flits);
      fix_now_and_then = 1'b0;
      drain();
      frame_read(port, FRAME_CNT_EB_ERR, after);
      check(after == 0, $sformatf("%0d buffer errors at port %s after the clock came back", after,
                                  port_name(port)));

      // Every flit the buffer broke was NAKed, so the neighbor never had to wait for its timer.
      for (int p = 0; p < 2; p++) for (int i = 0; i < 16; i++) values[p][i] = 0;
      for (int p = 0; p < 2; p++)
        foreach (FRAME_CLEARED[i]) frame_read(p, FRAME_CLEARED[i], values[p][FRAME_CLEARED[i]]);
      tally.nak_sent += values[port][CNT_NAK_SENT];
      tally.proto_err += values[port][CNT_PROTO_ERR];
      check(links[port].naks_received - naks_start == tally.nak_sent, $sformatf(
            "neighbor %s received %0d NAKs, NAK_SENT %0d", port_name(port),
            links[port].naks_received - naks_start, tally.nak_sent));
      check(links[port].timeouts == timeouts_start, $sformatf(
            "neighbor %s fell back on its replay timer %0d times", port_name(port),
            links[port].timeouts - timeouts_start));
      check(values[other][CNT_NAK_SENT] == 0 && values[other][CNT_PROTO_ERR] == 0 &&
                values[other][FRAME_CNT_EB_ERR] == 0, $sformatf(
            "port %s: NAK_SENT %0d PROTO_ERR %0d EB_ERR %0d", port_name(other),
            values[other][CNT_NAK_SENT], values[other][CNT_PROTO_ERR],
            values[other][FRAME_CNT_EB_ERR]));

      // a broken flit is counted nowhere or as a protocol error, never as a CRC or RS failure
      for (int p = 0; p < 2; p++) begin
        check(values[p][CNT_CRC_FAIL] == 0 && values[p][CNT_UNCORRECTABLE] == 0, $sformatf(
              "port %s: CRC_FAIL %0d UNCORRECTABLE %0d", port_name(p), values[p][CNT_CRC_FAIL],
              values[p][CNT_UNCORRECTABLE]));
        check(values[p][CNT_RETRAINS] == 0 && frame_nbr_retrains(p) == retrains_start[p],
              $sformatf("hop %s retrained", port_name(p)));
      end

      // Corrections in flits the buffer broke are not counted. A restart touches at most four
      // flits of four corrected symbols each.
      check(values[other][FRAME_CNT_CORRECTED] == frame_corrected[other], $sformatf(
            "CORRECTED of port %s is %0d, expected %0d", port_name(other),
            values[other][FRAME_CNT_CORRECTED], frame_corrected[other]));
      low = frame_corrected[port] - 16 * tally.eb_err;
      check(values[port][FRAME_CNT_CORRECTED] <= frame_corrected[port] &&
                values[port][FRAME_CNT_CORRECTED] >= low, $sformatf(
            "CORRECTED of port %s is %0d, expected %0d to %0d", port_name(port),
            values[port][FRAME_CNT_CORRECTED], low, frame_corrected[port]));
      check(frame_corrected[port] > 0 && frame_corrected[other] > 0,
            "no correction reached the retimer");
      apb_read(FRAME_STATUS[port], word);
      check(word[3:0] == 4'(ST_ACTIVE), $sformatf("STATUS of port %s 0x%08h", port_name(port),
                                                   word));
      $display("port %s: EB_ERR %0d PROTO_ERR %0d NAK_SENT %0d CORRECTED %0d of %0d at the pins",
               port_name(port), tally.eb_err, tally.proto_err, tally.nak_sent,
               values[port][FRAME_CNT_CORRECTED], frame_corrected[port]);
      apb_write(FRAME_IRQ_ENABLE, 32'h0);
    endtask

    // ------------------------------------------------------------------------------------------
    // garbage words on the lanes of one port
    // ------------------------------------------------------------------------------------------
    static task automatic run_frame_garbage();
      int port;
      int other;
      int kinds[$];
      int bad;
      int nak_events;
      longint bad_before;
      longint corrected_before;
      longint naks_start;
      longint timeouts_start;
      longint values[2][16];
      bit [31:0] status;
      string names[9];
      string name;
      names = '{"none", "header beat", "closing word", "word ahead of a skip set",
                "word behind a skip set", "quarter of a skip set", "header lane word",
                "beats 2, 3 and 0", "lost word"};
      if (!$value$plusargs("frame_port=%d", port)) port = 0;
      other = 1 - port;
      kinds = '{HIT_HEADER, HIT_CLOSE, HIT_BEFORE_SKIP, HIT_AFTER_SKIP, HIT_SKIP_LANES,
                HIT_HEADER_LANE, HIT_RUN, HIT_HEADER, HIT_CLOSE, HIT_BEFORE_SKIP};

      set_rates(100);
      wait_delivered(flits / 8);
      frame_prepare();
      for (int p = 0; p < 2; p++) frame_expect_reset(p);
      naks_start = links[port].naks_received;
      timeouts_start = links[port].timeouts;
      nak_events = 0;

      foreach (kinds[k]) begin
        bad_before = frame_bad_total[port];
        corrected_before = frame_corrected[port];
        frame_event_mark(port);
        apb_write(FRAME_ERRLOG_CODE, FRAME_LOG_VALID);
        frame_hit(port, kinds[k], 0);
        repeat (FRAME_SETTLE) @(posedge clk);
        bad = int'(frame_bad_total[port] - bad_before);
        $display("%0t garbage on the %s at port %s: %0d bad flits, %0d symbols corrected",
                 $realtime, names[kinds[k]], port_name(port), bad,
                 frame_corrected[port] - corrected_before);

        // The first bad flit is logged, with its header as the check that failed saw it. The
        // name goes through a variable. Passed straight from the array to this coroutine call,
        // its string temporary made the run abort in free() as the call returned (gcc 12).
        name = names[kinds[k]];
        if (bad > 0) begin
          nak_events++;
          check_log(name, log_word(port, frame_first_code[port]), frame_first_header[port]);
        end else begin
          check_log(name, 32'd0, 32'd0);
        end

        // A skip set is still recognised on 12 of 16 lanes (6 of 8), and a lane word holds two
        // bytes of each codeword, so neither breaks a flit. Random data on every lane does.
        if (kinds[k] == HIT_SKIP_LANES || kinds[k] == HIT_HEADER_LANE)
          check(bad == 0, $sformatf("%s broke %0d flits", names[kinds[k]], bad));
        else check(bad > 0, $sformatf("%s left every flit good", names[kinds[k]]));
        if (kinds[k] == HIT_HEADER_LANE)
          check(frame_corrected[port] > corrected_before, "header lane word needed no correction");
        repeat (FRAME_SETTLE) @(posedge clk);
      end

      apb_read(FRAME_IRQ_STATUS, status);
      wait_delivered(flits);
      drain();
      for (int p = 0; p < 2; p++) for (int i = 0; i < 16; i++) values[p][i] = 0;
      for (int p = 0; p < 2; p++)
        foreach (FRAME_CLEARED[i]) frame_read(p, FRAME_CLEARED[i], values[p][FRAME_CLEARED[i]]);

      // counts from the decoder at the pins, one NAK for each fault that broke a flit
      for (int p = 0; p < 2; p++) begin
        check(values[p][FRAME_CNT_CORRECTED] == frame_corrected[p] &&
                  values[p][CNT_UNCORRECTABLE] == frame_uncorrectable[p] &&
                  values[p][CNT_CRC_FAIL] == frame_crc_fail[p], $sformatf(
              "port %s: CORRECTED %0d UNCORRECTABLE %0d CRC_FAIL %0d, expected %0d %0d %0d",
              port_name(p), values[p][FRAME_CNT_CORRECTED], values[p][CNT_UNCORRECTABLE],
              values[p][CNT_CRC_FAIL], frame_corrected[p], frame_uncorrectable[p],
              frame_crc_fail[p]));
        check(values[p][CNT_PROTO_ERR] == 0 && values[p][FRAME_CNT_EB_ERR] == 0 &&
                  values[p][CNT_RETRAINS] == 0, $sformatf(
              "port %s: PROTO_ERR %0d EB_ERR %0d RETRAINS %0d", port_name(p),
              values[p][CNT_PROTO_ERR], values[p][FRAME_CNT_EB_ERR], values[p][CNT_RETRAINS]));
      end
      check(values[port][CNT_NAK_SENT] == longint'(nak_events) &&
                links[port].naks_received - naks_start == longint'(nak_events), $sformatf(
            "port %s: NAK_SENT %0d, neighbor received %0d, %0d faults broke flits",
            port_name(port), values[port][CNT_NAK_SENT], links[port].naks_received - naks_start,
            nak_events));
      check(values[other][CNT_NAK_SENT] == 0, $sformatf("port %s sent %0d NAKs", port_name(other),
                                                        values[other][CNT_NAK_SENT]));
      check(links[port].timeouts == timeouts_start, $sformatf(
            "neighbor %s fell back on its replay timer %0d times", port_name(port),
            links[port].timeouts - timeouts_start));
      check(status[FRAME_IRQ_CRC+port] && !status[FRAME_IRQ_PROTO+port] &&
                !status[FRAME_IRQ_EB+port] && !status[FRAME_IRQ_CRC+other], $sformatf(
            "IRQ_STATUS 0x%04h after garbage on port %s", status, port_name(port)));
      $display("port %s: %0d uncorrectable, %0d CRC failures, %0d symbols corrected, %0d NAKs",
               port_name(port), frame_uncorrectable[port], frame_crc_fail[port],
               frame_corrected[port], nak_events);
    endtask

    // ------------------------------------------------------------------------------------------
    // words lost on every lane at once, as an elastic buffer restart ahead of the retimer does
    // ------------------------------------------------------------------------------------------
    // The receive front end numbers the beats itself, so a lost word moves the flit grid and the
    // descrambler by one beat and gives no too-early closing beat. The flits are garbage until
    // the next skip set, which the port no longer sees where a flit may start. It takes it as a
    // flit beat, and that beat puts the grid and the descrambler back in step.
    static task automatic run_frame_word_drop();
      int port;
      int other;
      int events;
      int index[$];
      longint bad_before;
      longint skips_at;
      longint start;
      longint naks_start;
      real lost_at;
      longint values[2][16];
      bit [31:0] status;
      if (!$value$plusargs("frame_port=%d", port)) port = 0;
      other = 1 - port;
      index = '{1, 3};
      for (int lane = 0; lane < 18; lane++)
        check(frame_delay(port, lane) == 32 * index.size(), $sformatf(
              "lane %0d of port %s has a delay of %0d bits, the run needs %0d on every lane", lane,
              port_name(port), frame_delay(port, lane), 32 * index.size()));

      set_rates(120);
      wait_delivered(flits / 8);
      frame_prepare();
      for (int p = 0; p < 2; p++) frame_expect_reset(p);
      naks_start = links[port].naks_received;
      events = 0;

      foreach (index[k]) begin
        bad_before = frame_bad_total[port];
        frame_event_mark(port);
        apb_write(FRAME_ERRLOG_CODE, FRAME_LOG_VALID);
        frame_hit(port, HIT_DROP, index[k]);
        lost_at = $realtime;
        skips_at = frame_nbr_skips(port);
        start = cycles;
        while (frame_last_good[port] < lost_at && cycles - start < 4 * 1028) @(posedge clk);
        check(frame_last_good[port] > lost_at, $sformatf(
              "decoder of port %s found no good flit %0d cycles after the lost word",
              port_name(port), cycles - start));
        check(frame_nbr_skips(port) > skips_at, "good flits again before the next skip set");
        $display("%0t lost word at beat %0d on port %s: %0d bad flits, good again after %0d cycles",
                 $realtime, index[k], port_name(port), frame_bad_total[port] - bad_before,
                 cycles - start);
        repeat (3 * FRAME_SETTLE) @(posedge clk);
        if (frame_bad_total[port] > bad_before) begin
          events++;
          check_log("lost word", log_word(port, frame_first_code[port]), frame_first_header[port]);
        end
      end

      apb_read(FRAME_IRQ_STATUS, status);
      wait_delivered(flits);
      drain();
      for (int p = 0; p < 2; p++) for (int i = 0; i < 16; i++) values[p][i] = 0;
      for (int p = 0; p < 2; p++)
        foreach (FRAME_CLEARED[i]) frame_read(p, FRAME_CLEARED[i], values[p][FRAME_CLEARED[i]]);
      check(events == index.size(), $sformatf("%0d of %0d lost words broke a flit", events,
                                              index.size()));
      for (int p = 0; p < 2; p++) begin
        check(values[p][FRAME_CNT_CORRECTED] == frame_corrected[p] &&
                  values[p][CNT_UNCORRECTABLE] == frame_uncorrectable[p] &&
                  values[p][CNT_CRC_FAIL] == frame_crc_fail[p], $sformatf(
              "port %s: CORRECTED %0d UNCORRECTABLE %0d CRC_FAIL %0d, expected %0d %0d %0d",
              port_name(p), values[p][FRAME_CNT_CORRECTED], values[p][CNT_UNCORRECTABLE],
              values[p][CNT_CRC_FAIL], frame_corrected[p], frame_uncorrectable[p],
              frame_crc_fail[p]));
        check(values[p][CNT_PROTO_ERR] == 0 && values[p][FRAME_CNT_EB_ERR] == 0 &&
                  values[p][CNT_RETRAINS] == 0, $sformatf(
              "port %s: PROTO_ERR %0d EB_ERR %0d RETRAINS %0d", port_name(p),
              values[p][CNT_PROTO_ERR], values[p][FRAME_CNT_EB_ERR], values[p][CNT_RETRAINS]));
      end

      // no good flit arrives between the lost word and the skip set, so NAK state holds
      check(values[port][CNT_NAK_SENT] == longint'(events) &&
                links[port].naks_received - naks_start == longint'(events), $sformatf(
            "port %s: NAK_SENT %0d, neighbor received %0d, after %0d lost words", port_name(port),
            values[port][CNT_NAK_SENT], links[port].naks_received - naks_start, events));
      check(status[FRAME_IRQ_CRC+port] && !status[FRAME_IRQ_PROTO+port] &&
                !status[FRAME_IRQ_EB+port], $sformatf(
            "IRQ_STATUS 0x%04h after lost words on port %s", status, port_name(port)));
      check(u_nbr_a.retrains == 0 && u_nbr_b.retrains == 0, "a hop retrained");
      $display("port %s: %0d uncorrectable and %0d CRC failures from %0d lost words",
               port_name(port), frame_uncorrectable[port], frame_crc_fail[port], events);
    endtask

    // ------------------------------------------------------------------------------------------
    // the first beats of an active period
    // ------------------------------------------------------------------------------------------
    // Neighbor A holds its payload, so everything it sends after a retrain is a NOP naming E.
    // The first beat the port delivers may sit anywhere in a flit, and the neighbor sends 0 to 3
    // skip sets ahead of its first flit to move it. The first closing beat always ends a flit,
    // and one before the first beat 0 is dropped without a NAK, so the port must count nothing.
    static task automatic run_frame_active_start();
      int count;
      longint start;
      longint values[16];
      longint naks_start;
      longint proto_err;
      longint nak_sent;
      bit [31:0] code;
      if (!$value$plusargs("retrains=%d", count)) count = 6;
      lb.saturate = 1'b1;
      wait_delivered(flits / 8);
      la.sending = 1'b0;
      while (la.unacked() != 0) @(posedge clk);
      frame_prepare();
      naks_start = la.naks_received;

      for (int k = 0; k < count; k++) begin
        u_nbr_a.sds_skips = k % 4;
        repeat (100 + prng_below(rng, 400)) @(posedge clk);
        apb_write(FRAME_CTRL, FRAME_CTRL_ENABLED | (32'h1 << FRAME_RETRAIN_BIT));
        start = cycles;
        while (u_nbr_a.state == ST_ACTIVE && cycles - start < 20000) @(posedge clk);
        while (u_nbr_a.state != ST_ACTIVE && cycles - start < 100000) @(posedge clk);
        check(u_nbr_a.state == ST_ACTIVE, $sformatf("hop A not back %0d cycles after retrain %0d",
                                                     cycles - start, k));
        repeat (2000) @(posedge clk);
        proto_err = 0;
        nak_sent = 0;
        frame_read(0, CNT_PROTO_ERR, proto_err);
        frame_read(0, CNT_NAK_SENT, nak_sent);
        $display("%0t retrain %0d of hop A with %0d skip sets ahead of the first flit: PROTO_ERR %0d NAK_SENT %0d",
                 $realtime, k, k % 4, proto_err, nak_sent);
        check(proto_err == 0 && nak_sent == 0, $sformatf(
              "port A counted %0d protocol errors and sent %0d NAKs after retrain %0d", proto_err,
              nak_sent, k));
      end

      u_nbr_a.sds_skips = 0;
      la.sending = 1'b1;
      wait_delivered(flits);
      drain();
      for (int i = 0; i < 16; i++) values[i] = 0;
      foreach (FRAME_CLEARED[i]) frame_read(0, FRAME_CLEARED[i], values[FRAME_CLEARED[i]]);
      check(values[CNT_RETRAINS] == longint'(count) && u_nbr_a.retrains == count, $sformatf(
            "RETRAINS of port A %0d, neighbor A retrained %0d times, %0d asked", values[CNT_RETRAINS],
            u_nbr_a.retrains, count));
      check(values[FRAME_CNT_EB_ERR] == 0 && values[CNT_CRC_FAIL] == 0 &&
                values[CNT_UNCORRECTABLE] == 0, $sformatf(
            "port A: EB_ERR %0d CRC_FAIL %0d UNCORRECTABLE %0d", values[FRAME_CNT_EB_ERR],
            values[CNT_CRC_FAIL], values[CNT_UNCORRECTABLE]));
      check(la.naks_received == naks_start, $sformatf("neighbor A received %0d NAKs",
                                                      la.naks_received - naks_start));
      apb_read(FRAME_ERRLOG_CODE, code);
      check(code == 0, $sformatf("ERRLOG_CODE 0x%08h after retrains alone", code));
    endtask

    static task automatic run_frame_group(input string name, output bit found);
      found = 1'b1;
      case (name)
        "frame_eb": run_frame_eb();
        "frame_garbage": run_frame_garbage();
        "frame_word_drop": run_frame_word_drop();
        "frame_active_start": run_frame_active_start();
        default: found = 1'b0;
      endcase
    endtask
  endclass
