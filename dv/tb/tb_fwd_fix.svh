// Correction path tests of tb_fwd

  localparam int LATENCY_CORRECTED = 36;
  localparam bit [11:0] REG_LANE_COUNTERS = 12'h200;
  localparam bit [11:0] REG_LANE_STRIDE = 12'h080;
  localparam int CNT_CORRECTED = 0;
  localparam int CNT_NAK_RCVD = 4;
  localparam int CNT_REPLAYS = 5;

  // decoder verdicts
  localparam int RS_CLEAN = 0;
  localparam int RS_FIXED = 1;
  localparam int RS_FAILED = 2;

  // latency classes beyond the harness's clean and skip set
  localparam int LAT_CORRECTED = 2;
  localparam int LAT_BEHIND = 3;
  localparam int LAT_CLASSES = 4;

  // ------------------------------------------------------------------------------------------
  // independent RS decoder, two symbol errors per codeword
  // ------------------------------------------------------------------------------------------
  class rs_decoder;
    static function automatic bit [7:0] gf_div(input bit [7:0] a, input bit [7:0] b);
      if (a == 0) return 8'd0;
      return gf_exp[(int'(gf_log[a]) + 255 - int'(gf_log[b])) % 255];
    endfunction

    // change to apply to codeword c of a received flit, and the symbols it touches
    static function automatic int rs_decode(input bit [2047:0] flit, input int c,
                                            output bit [2047:0] change, output int symbols);
      bit [31:0] syndromes;
      bit [7:0] s0, s1, s2, s3;
      bit [7:0] det, sigma1, sigma2, x, x1, x2, y1, y2;
      int found[$];
      build_tables();
      change = '0;
      symbols = 0;
      syndromes = rs_syndromes(flit, c);
      if (syndromes == 0) return RS_CLEAN;
      {s3, s2, s1, s0} = syndromes;
      det = gf_mul(s1, s1) ^ gf_mul(s0, s2);

      // one error: S(i+1) = X S(i)
      if (det == 0) begin
        if (s0 == 0 || s1 == 0) return RS_FAILED;
        x = gf_div(s1, s0);
        if (gf_mul(s1, x) != s2 || gf_mul(s2, x) != s3 || gf_log[x] > 127) return RS_FAILED;
        change[8*(2*(127-int'(gf_log[x]))+c)+:8] = s0;
        symbols = 1;
        return RS_FIXED;
      end

      // two errors: locators are the roots of X^2 + sigma1 X + sigma2 inside the shortened code
      sigma1 = gf_div(gf_mul(s1, s2) ^ gf_mul(s0, s3), det);
      sigma2 = gf_div(gf_mul(s1, s3) ^ gf_mul(s2, s2), det);
      for (int degree = 0; degree < 128; degree++) begin
        x = gf_exp[degree];
        if ((gf_mul(x, x) ^ gf_mul(sigma1, x) ^ sigma2) == 0) found.push_back(degree);
      end
      if (found.size() != 2) return RS_FAILED;
      x1 = gf_exp[found[0]];
      x2 = gf_exp[found[1]];
      y2 = gf_div(s1 ^ gf_mul(s0, x1), x1 ^ x2);
      y1 = s0 ^ y2;
      if (y1 == 0 || y2 == 0) return RS_FAILED;
      change[8*(2*(127-found[0])+c)+:8] = y1;
      change[8*(2*(127-found[1])+c)+:8] = y2;
      if (rs_syndromes(flit ^ change, c) != 0) begin
        change = '0;
        return RS_FAILED;
      end
      symbols = 2;
      return RS_FIXED;
    endfunction

    // whole flit: RS_FAILED if either codeword fails, and the change over both
    static function automatic int flit_decode(input bit [2047:0] flit, output bit [2047:0] change,
                                              output int symbols);
      bit [2047:0] part;
      int count;
      int verdict;
      int result;
      change  = '0;
      symbols = 0;
      result  = RS_CLEAN;
      for (int c = 0; c < 2; c++) begin
        verdict = rs_decode(flit, c, part, count);
        if (verdict == RS_FAILED) result = RS_FAILED;
        else if (verdict == RS_FIXED && result == RS_CLEAN) result = RS_FIXED;
        change ^= part;
        symbols += count;
      end
      if (result == RS_FAILED) begin
        change  = '0;
        symbols = 0;
      end
      return result;
    endfunction
  endclass

  function automatic int flit_decode(input bit [2047:0] flit, output bit [2047:0] change,
                                     output int symbols);
    return rs_decoder::flit_decode(flit, change, symbols);
  endfunction

  // ------------------------------------------------------------------------------------------
  // own port decoders, so the harness's measurements stay as they are
  // ------------------------------------------------------------------------------------------
  typedef struct {
    real arrive;
    real leave;
    bit payload;
  } mark_t;

  tb_port_mon fix_in[2];
  tb_port_mon fix_out[2];
  tb_deskew fix_deskew[2];
  bit fix_watch = 1'b0;

  // expected counts at each receiving port since the last baseline
  longint exp_corrected[2];
  longint exp_lane[2][18];
  longint exp_uncorrectable[2];
  longint exp_crc_fail[2];
  longint exp_fixed_flits[2];
  real baseline[2];
  real last_error[2];
  real bad_arrivals[2][$];
  longint channel_base[2][18];

  // NAKs the retimer sent, each matched to a bad flit that arrived before it
  longint naks_out[2];
  longint naks_unexplained[2];

  // latency by class
  real fix_arrive[2][longint];
  int fix_arrive_class[2][longint];
  bit fix_gone[longint];
  mark_t marks[2][$];
  int fix_hist[LAT_CLASSES][64];
  int fix_phase_count[LAT_CLASSES][4];
  int fix_phase_min[LAT_CLASSES][4];
  int fix_phase_max[LAT_CLASSES][4];
  real fix_skip_seen[2];
  int fix_count[LAT_CLASSES];
  int fix_worst[LAT_CLASSES];
  int fix_over = 0;
  bit fix_check_latency = 1'b0;
  longint corrected_payload_in[2];
  longint corrected_payload_out[2];

  // first flit to arrive after a backlog behind a correction has left, per source port
  real backlog_left[2];
  bit backlog_open[2];
  int return_count;
  int return_min;
  int return_max;
  int return_gap_min;
  int return_gap_max;

  function automatic longint channel_errors(int port, int lane);
    return (port == 0) ? u_ch_a_rx.lane_bit_errors[lane] : u_ch_b_rx.lane_bit_errors[lane];
  endfunction

  function automatic void fix_reset_expect(int port);
    exp_corrected[port] = 0;
    exp_uncorrectable[port] = 0;
    exp_crc_fail[port] = 0;
    exp_fixed_flits[port] = 0;
    for (int lane = 0; lane < 18; lane++) begin
      exp_lane[port][lane] = 0;
    end
    naks_out[port] = 0;
    bad_arrivals[port].delete();
    for (int lane = 0; lane < 18; lane++) channel_base[port][lane] = channel_errors(port, lane);
    baseline[port] = $realtime;
  endfunction

  // decoder checks of each flit
  class fix_checks;
    // receive lane under byte b of a flit at port p
    static function automatic int byte_lane(int port, int b);
      int logical;
      logical = (b % 64) / 4;
      if (fix_in[port].width == 8) logical = logical % 8;
      return fix_deskew[port].route[fix_in[port].lane_of[logical]];
    endfunction

    static function automatic void fix_take_in(int port, tb_port_mon::flit_rec_t rec);
      bit [2047:0] change;
      bit [2047:0] fixed;
      int symbols;
      int verdict;
      bit good;
      longint key;
      int lane;
      mark_t mark;
      verdict = flit_decode(rec.flit, change, symbols);
      fixed = rec.flit ^ change;
      good = verdict != RS_FAILED && flit_crc_ok(fixed);
      if (verdict != RS_CLEAN || !good) last_error[port] = rec.time_first;

      // latency classes: corrected flits and those arriving while one is inside are marked
      if (good && fixed[1:0] == TYPE_PAYLOAD) begin
        key = tag_key(fixed);
        if (!fix_gone.exists(key) && !fix_arrive[port].exists(key)) begin
          fix_arrive[port][key] = rec.time_first;
          fix_arrive_class[port][key] = (verdict == RS_FIXED) ? LAT_CORRECTED :
              (rec.skip_near ? 1 : 0);
          if (verdict == RS_FIXED || waits_behind(port, rec.time_first)) begin
            mark.arrive = rec.time_first;
            mark.leave = -1.0;
            mark.payload = 1'b1;
            marks[port].push_back(mark);
          end
        end
      end else if (good && verdict == RS_FIXED) begin
        mark.arrive = rec.time_first;
        mark.leave = rec.time_first + real'(LATENCY_CORRECTED) * PERIOD;
        mark.payload = 1'b0;
        marks[port].push_back(mark);
      end

      // what the retimer must count
      if (rec.time_first <= baseline[port]) return;
      if (verdict == RS_FAILED) begin
        exp_uncorrectable[port]++;
        bad_arrivals[port].push_back(rec.time_first);
        return;
      end
      if (!good) begin
        exp_crc_fail[port]++;
        bad_arrivals[port].push_back(rec.time_first);
        return;
      end
      if (verdict == RS_FIXED) begin
        exp_fixed_flits[port]++;
        exp_corrected[port] += symbols;
        if (fixed[1:0] == TYPE_PAYLOAD) corrected_payload_in[port]++;
        for (int b = 0; b < 256; b++)
        if (change[8*b+:8] != 0) begin
          lane = byte_lane(port, b);
          exp_lane[port][lane]++;
        end
      end
    endfunction

    // a flit that arrived while a corrected flit, or one waiting behind it, was still inside
    static function automatic bit waits_behind(int port, real arrive);
      real leaves;
      foreach (marks[port][k]) begin
        // a duplicate is dropped and never leaves
        leaves = marks[port][k].leave;
        if (leaves < 0.0) leaves = marks[port][k].arrive + real'(2 * LATENCY_CORRECTED) * PERIOD;
        if (marks[port][k].arrive < arrive && leaves > arrive) return 1'b1;
      end
      return 1'b0;
    endfunction

    // arrival of the oldest flit ahead that this one waits behind, for messages
    static function automatic real behind_since(int port, real arrive);
      foreach (marks[port][k]) if (marks[port][k].arrive < arrive) return marks[port][k].arrive;
      return arrive;
    endfunction

    static function automatic void fix_take_out(int port, tb_port_mon::flit_rec_t rec);
      longint key;
      int from;
      int kind;
      int latency;
      real arrive;
      int arrive_class;
      bit after_backlog;
      int gap;
      int phase;
      int limit;

      // NAKs on the wire, each needs a bad arrival at this port not yet used
      if (rec.flit[20] && rec.flit[31:0] != 0) begin
        naks_out[port]++;
        if (bad_arrivals[port].size() > 0 && bad_arrivals[port][0] < rec.time_first)
          void'(bad_arrivals[port].pop_front());
        else if (rec.time_first > baseline[port]) begin
          naks_unexplained[port]++;
          if (naks_unexplained[port] <= 4)
            check(1'b0, $sformatf(
                  "port %s sent a NAK naming %0d with no bad flit received before it",
                  port_name(port), rec.flit[19:12]));
        end
      end
      slot_start(2 + port, slot_begin(rec, fix_out[port].width));
      if (rec.flit[1:0] != TYPE_PAYLOAD) return;

      // a nullified cut-through copy is not the flit's departure
      if (rec.flit == rs_fill(rec.flit) && flit_nullified(rec.flit)) return;
      key  = tag_key(rec.flit);
      from = 1 - port;
      if (fix_gone.exists(key) || !fix_arrive[from].exists(key)) return;
      fix_gone[key] = 1'b1;
      latency = cycles_between(fix_arrive[from][key], rec.time_first);
      kind = fix_arrive_class[from][key];
      if (kind == 0 && interval_skip[2+port] >= fix_arrive[from][key]) kind = 1;
      if (kind != LAT_CORRECTED && waits_behind(from, fix_arrive[from][key])) kind = LAT_BEHIND;
      if (kind == LAT_CORRECTED) corrected_payload_out[from]++;

      // The chain of waiting flits goes on through this one. A flit marked on arrival only
      // because the flit ahead had not been seen leaving yet is closed at once.
      foreach (marks[from][k])
      if (marks[from][k].payload && marks[from][k].arrive == fix_arrive[from][key])
        marks[from][k].leave = (kind >= LAT_CORRECTED) ? rec.time_first : marks[from][k].arrive;
      while (marks[from].size() > 0 && marks[from][0].leave >= 0.0 &&
             $realtime - marks[from][0].leave > 200.0 * PERIOD)
        void'(marks[from].pop_front());

      arrive = fix_arrive[from][key];
      arrive_class = fix_arrive_class[from][key];
      after_backlog = 1'b0;
      gap = 0;
      if (kind >= LAT_CORRECTED) begin
        backlog_open[from] = 1'b1;
        if (rec.time_first > backlog_left[from]) backlog_left[from] = rec.time_first;
      end else if (backlog_open[from] && arrive > backlog_left[from]) begin
        backlog_open[from] = 1'b0;
        after_backlog = 1'b1;
        gap = cycles_between(backlog_left[from], arrive);
        if (return_count == 0 || latency < return_min) return_min = latency;
        if (return_count == 0 || gap < return_gap_min) return_gap_min = gap;
        if (latency > return_max) return_max = latency;
        if (gap > return_gap_max) return_gap_max = gap;
        return_count++;
      end
      fix_arrive[from].delete(key);
      fix_arrive_class[from].delete(key);
      phase = slot_phase(2 + port, arrive, fix_out[port].width);
      if (fix_phase_count[kind][phase] == 0 || latency < fix_phase_min[kind][phase])
        fix_phase_min[kind][phase] = latency;
      if (latency > fix_phase_max[kind][phase]) fix_phase_max[kind][phase] = latency;
      fix_phase_count[kind][phase]++;
      fix_count[kind]++;
      if (latency > fix_worst[kind]) fix_worst[kind] = latency;
      fix_hist[kind][(latency>63)?63 : (latency<0?0 : latency)]++;
      if (!fix_check_latency) return;
      limit = (kind >= LAT_CORRECTED) ? LATENCY_CORRECTED : (kind == 1) ? LATENCY_SKIP : LATENCY_CLEAN;
      phase_note(port, kind, phase, latency, limit);
      if (latency <= limit) return;
      fix_over++;
      if (kind >= LAT_CORRECTED)
        latency_fail($sformatf(
              "%0s flit (stack %0d) forwarded to port %s after %0d cycles (limit %0d), %0d cycles after the corrected flit arrived%0s%0s",
              (kind == LAT_CORRECTED) ? "corrected" : "waiting", rec.flit[3:2], port_name(port),
              latency, LATENCY_CORRECTED,
              cycles_between(behind_since(from, arrive), arrive),
              (arrive_class == 1) ? ", skip set on receive" : "",
              (interval_skip[2+port] >= arrive) ? ", skip set on transmit" : ""));
      else if (kind == 0)
        latency_fail($sformatf(
              "clean flit forwarded to port %s after %0d cycles (limit %0d)%0s", port_name(port),
              latency, LATENCY_CLEAN, after_backlog ? $sformatf(
              ", arrived %0d cycles after the backlog behind a correction left", gap) : ""));
      else
        latency_fail($sformatf(
              "flit meeting a skip set forwarded to port %s after %0d cycles (limit %0d)%0s",
              port_name(port), latency, LATENCY_SKIP, after_backlog ? $sformatf(
              ", arrived %0d cycles after the backlog behind a correction left", gap) : ""));
    endfunction
  endclass

  always @(posedge clk) begin
    if (fix_watch) begin
      fix_out[0].sample(a_tx_data, a_tx_idle, $realtime - PERIOD);
      fix_out[1].sample(b_tx_data, b_tx_idle, $realtime - PERIOD);
    end
  end

  always @(posedge a_rx_clk) begin
    if (fix_watch) begin
      fix_deskew[0].set_used(~nbr_a_tx_idle);
      fix_in[0].sample(fix_deskew[0].push(a_rx_data), nbr_a_tx_idle, $realtime);
    end
  end

  always @(posedge b_rx_clk) begin
    if (fix_watch) begin
      fix_deskew[1].set_used(~nbr_b_tx_idle);
      fix_in[1].sample(fix_deskew[1].push(b_rx_data), nbr_b_tx_idle, $realtime);
    end
  end

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    tb_port_mon::flit_rec_t rec;
    if (fix_watch) begin
      for (int p = 0; p < 2; p++) begin
        if (fix_out[p].last_skip_time != fix_skip_seen[p]) begin
          fix_skip_seen[p] = fix_out[p].last_skip_time;
          tx_skip(2 + p, fix_skip_seen[p], fix_out[p].flit_count);
        end
        while (fix_in[p].flits.size() > 0) begin
          rec = fix_in[p].flits.pop_front();
          fix_checks::fix_take_in(p, rec);
        end
      end
      for (int p = 0; p < 2; p++)
      while (fix_out[p].flits.size() > 0)
        fix_checks::fix_take_out(p, fix_out[p].flits.pop_front());
    end
  end
  /* verilator lint_on BLKSEQ */

  // decoders start before link-up, so they see the first SDS
  initial begin
    for (int p = 0; p < 2; p++) begin
      fix_in[p] = new({"fix_in_", port_name(p)});
      fix_out[p] = new({"fix_out_", port_name(p)});
      fix_deskew[p] = new();
      fix_reset_expect(p);
      last_error[p] = -1.0e9;
      naks_unexplained[p] = 0;
      corrected_payload_in[p] = 0;
      corrected_payload_out[p] = 0;
      backlog_left[p] = -1.0e9;
      backlog_open[p] = 1'b0;
      fix_skip_seen[p] = fix_out[p].last_skip_time;
    end
    return_count = 0;
    return_min = 0;
    return_max = 0;
    return_gap_min = 0;
    return_gap_max = 0;
    for (int k = 0; k < LAT_CLASSES; k++) begin
      fix_count[k] = 0;
      fix_worst[k] = 0;
      for (int phase = 0; phase < 4; phase++) begin
        fix_phase_count[k][phase] = 0;
        fix_phase_min[k][phase] = 0;
        fix_phase_max[k][phase] = 0;
      end
      for (int c = 0; c < 64; c++) fix_hist[k][c] = 0;
    end
    #(1ns);
    for (int lane = 0; lane < 18; lane++) begin
      fix_deskew[0].delay[lane] = u_ch_a_rx.delay[lane];
      fix_deskew[0].route[lane] = u_ch_a_rx.route[lane];
      fix_deskew[1].delay[lane] = u_ch_b_rx.delay[lane];
      fix_deskew[1].route[lane] = u_ch_b_rx.route[lane];
    end
    if (test == "errors" || test == "ct_ber" || test.substr(0, 3) == "fix_" ||
        test == "marginal_lane" || test == "ct_fix_latency")
      fix_watch = 1'b1;
  end

  // per-hop counters of the correction path, then the lane counters
  localparam int QUIET_COUNTERS = 4;
  localparam int QUIET_INDEX[QUIET_COUNTERS] = '{
      CNT_CORRECTED, CNT_UNCORRECTABLE, CNT_CRC_FAIL, CNT_NAK_SENT
  };

  // the correction counters of a port on clean hops
  task automatic check_quiet_counters(input int port);
    bit [31:0] value;
    foreach (QUIET_INDEX[i]) begin
      read_counter(port, QUIET_INDEX[i], value);
      check(value == 0, $sformatf("%s of port %s is %0d on a clean hop",
                                  COUNTER_NAMES[QUIET_INDEX[i]], port_name(port), value));
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // error patterns
  // ------------------------------------------------------------------------------------------
  // n errors of random nonzero value in codeword c, at bytes drawn from [first, last]
  function automatic bit [2047:0] symbol_errors(int c, int n, int first, int last);
    bit [2047:0] mask;
    int b;
    mask = '0;
    for (int k = 0; k < n; k++) begin
      do begin
        b = first + prng_below(rng, last - first + 1);
      end while (b % 2 != c || mask[8*b+:8] != 0);
      mask[8*b+:8] = 8'(1 + prng_below(rng, 255));
    end
    return mask;
  endfunction

  function automatic int mask_symbols(bit [2047:0] mask);
    int n;
    n = 0;
    for (int b = 0; b < 256; b++) if (mask[8*b+:8] != 0) n++;
    return n;
  endfunction

  task automatic set_rates(input int rate);
    for (int s = 0; s < NUM_STACKS; s++) begin
      la.rate[s] = rate;
      lb.rate[s] = rate;
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // counters and tests
  // ------------------------------------------------------------------------------------------
  class fix_tests;
    static task automatic read_lanes(input int port, output bit [31:0] values[18]);
      for (int lane = 0; lane < 18; lane++)
        apb_read(REG_LANE_COUNTERS + REG_LANE_STRIDE * 12'(port) + 12'(4 * lane), values[lane]);
    endtask

    // Counters are cleared on read, and a flit is counted up to LATENCY_CORRECTED cycles after
    // it arrived, so a read only gives a clean cut while no flit with errors is in flight. We
    // read again, adding up, leaves a read window was quiet.
    static task automatic read_quiet(input int port, output longint values[QUIET_COUNTERS],
                                     output longint lane_values[18]);
      bit [31:0] value;
      bit [31:0] lane_read[18];
      real start;
      int tries;
      for (int i = 0; i < QUIET_COUNTERS; i++) values[i] = 0;
      for (int lane = 0; lane < 18; lane++) lane_values[lane] = 0;
      tries = 0;
      do begin
        while ($realtime - last_error[port] < real'(2 * LATENCY_CORRECTED) * PERIOD) @(posedge clk);
        start = $realtime;
        for (int i = 0; i < QUIET_COUNTERS; i++) begin
          read_counter(port, QUIET_INDEX[i], value);
          values[i] += longint'(value);
        end
        read_lanes(port, lane_read);
        for (int lane = 0; lane < 18; lane++) lane_values[lane] += longint'(lane_read[lane]);
        tries++;
      end while (last_error[port] > start - real'(2 * LATENCY_CORRECTED) * PERIOD && tries < 50);
      check(tries < 50, $sformatf("no quiet window to read the counters of port %s",
                                  port_name(port)));
    endtask

    // clear the counters and start counting what the retimer must see
    static task automatic baseline_counts();
      longint unused_values[QUIET_COUNTERS];
      longint unused_lanes[18];
      for (int p = 0; p < 2; p++) begin
        read_quiet(p, unused_values, unused_lanes);
        fix_reset_expect(p);
      end
    endtask

    // symbols count only in flits that pass the CRC, so a miscorrection adds nothing
    static task automatic check_counts(input int port, input bit exact_lanes);
      longint values[QUIET_COUNTERS];
      longint lanes[18];
      string line;
      read_quiet(port, values, lanes);
      check(values[0] == exp_corrected[port], $sformatf(
            "CORRECTED of port %s is %0d, expected %0d", port_name(port), values[0],
            exp_corrected[port]));
      line = "";
      for (int lane = 0; lane < 18; lane++) begin
        if (lanes[lane] != 0 || exp_lane[port][lane] != 0)
          line = {line, $sformatf(" %0d:%0d/%0d", lane, lanes[lane], exp_lane[port][lane])};
        // in the bit error runs every corrected symbol needs a channel error on its lane
        if (test == "errors" || test == "ct_ber")
          check(exp_lane[port][lane] <= channel_errors(port, lane) - channel_base[port][lane],
              $sformatf("testbench places %0d corrected symbols on lane %0d of port %s, which had %0d bit errors",
                        exp_lane[port][lane], lane, port_name(port),
                        channel_errors(port, lane) - channel_base[port][lane]));
        if (exact_lanes)
          check(lanes[lane] == exp_lane[port][lane], $sformatf(
                "lane counter %0d of port %s is %0d, expected %0d", lane, port_name(port),
                lanes[lane], exp_lane[port][lane]));
        else
          check(lanes[lane] >= exp_lane[port][lane], $sformatf(
                "lane counter %0d of port %s is %0d, at least %0d expected", lane,
                port_name(port), lanes[lane], exp_lane[port][lane]));
      end
      $display("port %s: CORRECTED %0d, expected %0d, %0d flits fixed, lanes read/expected:%s",
               port_name(port), values[0], exp_corrected[port], exp_fixed_flits[port], line);
      check(values[1] == exp_uncorrectable[port], $sformatf(
            "UNCORRECTABLE of port %s is %0d, expected %0d", port_name(port), values[1],
            exp_uncorrectable[port]));
      check(values[2] == exp_crc_fail[port], $sformatf(
            "CRC_FAIL of port %s is %0d, expected %0d", port_name(port), values[2],
            exp_crc_fail[port]));
      check(values[3] <= exp_uncorrectable[port] + exp_crc_fail[port], $sformatf(
            "NAK_SENT of port %s is %0d with %0d bad flits", port_name(port), values[3],
            exp_uncorrectable[port] + exp_crc_fail[port]));
      $display("port %s: %0d uncorrectable, %0d CRC failures, NAK_SENT %0d, %0d NAKs on the wire",
               port_name(port), exp_uncorrectable[port], exp_crc_fail[port], values[3],
               naks_out[port]);
    endtask

    static function automatic void report_fix_latency();
      string line;
      string names[LAT_CLASSES];
      bit [3:0] phases;
      names = '{"clean", "skip set", "corrected", "behind a correction"};
      for (int k = 0; k < LAT_CLASSES; k++) begin
        if (fix_count[k] == 0) continue;
        line   = "";
        phases = '0;
        for (int c = 0; c < 64; c++)
        if (fix_hist[k][c] > 0) line = {line, $sformatf(" %0d:%0d", c, fix_hist[k][c])};
        $display("correction path latency, %0s: %0d flits, worst %0d cycles, histogram%s", names[k],
                 fix_count[k], fix_worst[k], line);
        for (int phase = 0; phase < 4; phase++) begin
          if (fix_phase_count[k][phase] > 0) phases[phase] = 1'b1;
          $display("correction path latency, %0s, slot phase %0d: %0d flits, %0d to %0d cycles",
                   names[k], phase, fix_phase_count[k][phase], fix_phase_min[k][phase],
                   fix_phase_max[k][phase]);
        end
        if (fix_check_latency && (k == 0 || k == LAT_CORRECTED))
          check(phases == 4'hF, $sformatf(
                "%s flits met only %0d of 4 slot phases", names[k], popcount18({14'd0, phases})));
      end
      if (fix_check_latency)
        check(fix_over == 0, {"correction path, ", latency_listed(fix_over)});
    endfunction

    // one flit from a neighbor with these errors, then wait leaves it has gone
    static task automatic inject_wait(input int port, input int match, input int stack,
                                      input bit [2047:0] before_parity,
                                      input bit [2047:0] after_parity);
      longint start;
      if (port == 0) begin
        start = u_nbr_a.injected_flits;
        u_nbr_a.inject(match, stack, 1, before_parity, after_parity);
        while (u_nbr_a.injected_flits == start) @(posedge clk);
      end else begin
        start = u_nbr_b.injected_flits;
        u_nbr_b.inject(match, stack, 1, before_parity, after_parity);
        while (u_nbr_b.injected_flits == start) @(posedge clk);
      end
    endtask

    // no NAK, no replay, and every flit with corrected symbols forwarded
    static task automatic check_no_nak();
      bit [31:0] value;
      for (int p = 0; p < 2; p++) begin
        read_counter(p, CNT_REPLAYS, value);
        check(value == 0, $sformatf("port %s started %0d replays", port_name(p), value));
        check(naks_out[p] == 0, $sformatf("%0d NAKs seen leaving port %s", naks_out[p],
                                          port_name(p)));
        check(corrected_payload_out[p] == corrected_payload_in[p], $sformatf(
              "%0d payload flits corrected at port %s, %0d forwarded", corrected_payload_in[p],
              port_name(p), corrected_payload_out[p]));
      end
      check(la.naks_received == 0 && lb.naks_received == 0, $sformatf(
            "neighbors received %0d and %0d NAKs", la.naks_received, lb.naks_received));
      check(la.sent_replay == 0 && lb.sent_replay == 0, $sformatf(
            "neighbors replayed %0d and %0d flits", la.sent_replay, lb.sent_replay));
    endtask

    // one and two symbol errors per codeword in every part of the flit, from both neighbors
    static task automatic run_fix_place();
      int first[4];
      int last[4];
      bit [2047:0] mask;
      int injected[2];
      int n;
      first = '{0, 4, CRC_BYTE, PARITY_BYTE};
      last  = '{3, CRC_BYTE - 1, PARITY_BYTE - 1, 255};
      injected = '{0, 0};
      baseline_counts();
      set_rates(120);
      for (int round = 0; round < 3; round++) begin
        for (int p = 0; p < 2; p++) begin
          // both codewords in one region
          for (int region = 0; region < 4; region++) begin
            for (n = 1; n <= 2; n++) begin
              mask = symbol_errors(0, n, first[region], last[region]) |
                  symbol_errors(1, n, first[region], last[region]);
              injected[p] += mask_symbols(mask);
              inject_wait(p, u_nbr_a.MATCH_PAYLOAD, 0, '0, mask);
              repeat (20 + prng_below(rng, 60)) @(posedge clk);
            end
          end
          // one codeword only, and two regions at once
          for (int c = 0; c < 2; c++) begin
            mask = symbol_errors(c, 2, 0, 255);
            injected[p] += mask_symbols(mask);
            inject_wait(p, u_nbr_a.MATCH_PAYLOAD, 0, '0, mask);
            repeat (20 + prng_below(rng, 60)) @(posedge clk);
          end
          mask = symbol_errors(0, 1, 0, 3) | symbol_errors(0, 1, PARITY_BYTE, 255) |
              symbol_errors(1, 1, 4, CRC_BYTE - 1) | symbol_errors(1, 1, CRC_BYTE, PARITY_BYTE - 1);
          injected[p] += mask_symbols(mask);
          inject_wait(p, u_nbr_a.MATCH_PAYLOAD, 0, '0, mask);
          // a NOP's header
          mask = symbol_errors(0, 2, 0, 255) | symbol_errors(1, 1, 0, 3);
          injected[p] += mask_symbols(mask);
          inject_wait(p, u_nbr_a.MATCH_NOP, 0, '0, mask);
          repeat (20 + prng_below(rng, 60)) @(posedge clk);
        end
      end
      wait_delivered(flits);
      drain();
      for (int p = 0; p < 2; p++) begin
        check(exp_corrected[p] == longint'(injected[p]), $sformatf(
              "port %s: %0d symbols injected, decoder expects %0d corrected", port_name(p),
              injected[p], exp_corrected[p]));
        check_counts(p, 1'b1);
      end
      check_no_nak();
    endtask

    static function automatic bit nothing_pending(tb_nbr_link link);
      for (int s = 0; s < NUM_STACKS; s++) if (link.pending[s] > 0) return 1'b0;
      return 1'b1;
    endfunction

    // Bursts of back-to-back flits on every stack, every second one led by a corrected flit,
    // with a NOP after each flit in every fourth burst. Single flits follow each burst, the
    // first at a random distance and the others further apart than the corrected limit, so
    // the first of them to arrive once the backlog has left waits behind nothing. The
    // neighbors send skip sets after the last flit of a burst and after each single one, so
    // the next flit arrives at any slot phase.
    // With the hops at different widths, the neighbor on the 16-lane hop sends at most one
    // flit per 8-lane slot. A burst at its full rate would queue for the 8-lane hop by 4 cycles
    // more with every flit, however fast the retimer is, and the limits are for empty queues.
    static task automatic run_fix_latency();
      int bursts;
      int slot;
      int pace[2];
      bit [2047:0] mask;
      if (!$value$plusargs("bursts=%d", bursts)) bursts = 200;
      slot = (u_nbr_a.width8 || u_nbr_b.width8) ? 8 : 4;
      pace[0] = (!u_nbr_a.width8 && u_nbr_b.width8) ? 2 : 1;
      pace[1] = (!u_nbr_b.width8 && u_nbr_a.width8) ? 2 : 1;
      set_rates(0);
      repeat (1000) @(posedge clk);
      fix_check_latency = 1'b1;
      for (int k = 0; k < bursts; k++) begin
        for (int p = 0; p < 2; p++) begin
          if (k % 2 == 1) begin
            mask = symbol_errors(0, 1 + prng_below(rng, 2), 0, 255) |
                symbol_errors(1, 1 + prng_below(rng, 2), 0, 255);
            if (p == 0) u_nbr_a.inject(u_nbr_a.MATCH_PAYLOAD, 0, 1, '0, mask);
            else u_nbr_b.inject(u_nbr_a.MATCH_PAYLOAD, 0, 1, '0, mask);
          end
          links[p].min_gap = pace[p] * ((k % 4 == 3) ? 2 : 1) - 1;
          for (int s = 0; s < NUM_STACKS; s++) links[p].add_payloads(s, 2);
        end
        repeat (8) @(posedge clk);
        while (!(nothing_pending(la) && nothing_pending(lb))) @(posedge clk);
        gap_skips_on(1'b1);
        repeat ((2 + prng_below(rng, 12)) * slot) @(posedge clk);
        for (int t = 0; t < 3; t++) begin
          for (int p = 0; p < 2; p++) links[p].add_payloads(prng_below(rng, NUM_STACKS), 1);
          repeat ((LATENCY_CORRECTED / slot + 3 + prng_below(rng, 3)) * slot) @(posedge clk);
        end
        while (!(la.idle() && lb.idle() && sb.outstanding_all() == 0)) @(posedge clk);
        repeat (300 + prng_below(rng, 200)) @(posedge clk);
        gap_skips_on(1'b0);
      end
      drain();
      report_fix_latency();
      check(fix_count[LAT_CORRECTED] >= bursts - 2, $sformatf(
            "only %0d corrected flits measured", fix_count[LAT_CORRECTED]));
      check(fix_count[LAT_BEHIND] >= 4 * bursts, $sformatf(
            "only %0d flits measured behind a correction", fix_count[LAT_BEHIND]));
      $display("return after a correction: %0d flits arriving %0d to %0d cycles after the backlog left, forwarded after %0d to %0d cycles",
               return_count, return_gap_min, return_gap_max, return_min, return_max);
      check(return_count >= bursts - 2, $sformatf(
            "only %0d flits measured after a backlog behind a correction had left", return_count));
      check_no_nak();
    endtask

    // the ACK and NAK fields of a flit from neighbor B arrive corrected
    static task automatic run_fix_ack();
      longint start;
      longint first;
      longint named;
      longint dups;
      bit [31:0] value;
      bit [2047:0] mask;
      int bad;
      baseline_counts();
      set_rates(0);
      repeat (500) @(posedge clk);

      // NAK: B loses one flit and its NAK comes with errors on ack and nak
      start = lb.expect_seq;
      lb.drop_arrival_of(start + 5, 1);
      mask = symbol_errors(0, 1, 2, 2) | symbol_errors(1, 1, 1, 1) |
          symbol_errors(0, 1, 4, 255) | symbol_errors(1, 1, 4, 255);
      u_nbr_b.inject(u_nbr_a.MATCH_NAK, 0, 1, '0, mask);
      for (int s = 0; s < NUM_STACKS; s++) la.add_payloads(s, 3);
      while (!(la.idle() && sb.outstanding_all() == 0)) @(posedge clk);
      repeat (500) @(posedge clk);
      check(u_nbr_b.inject_queue.size() == 0, "neighbor B sent no NAK");
      check(lb.arrivals[start+5] == 2, $sformatf("seq %0d arrived %0d times at B", start + 5,
                                                  lb.arrivals[start+5]));
      check(lb.arrivals[start+4] == 1, $sformatf("seq %0d arrived %0d times at B", start + 4,
                                                  lb.arrivals[start+4]));
      check(lb.duplicates == 0, $sformatf("%0d duplicates at B", lb.duplicates));
      check(lb.naks_received == 0, "the retimer NAKed the flit carrying the NAK");
      read_counter(1, CNT_NAK_RCVD, value);
      check(value == 1, $sformatf("NAK_RCVD of port B is %0d", value));
      read_counter(1, CNT_TIMEOUTS, value);
      check(value == 0, $sformatf("TIMEOUTS of port B is %0d", value));

      // ACK: B holds its acknowledgment, names the middle of the retimer's ring in one corrected
      // flit, and sends only CRC failures for longer than the replay timeout. The retimer must
      // then replay exactly the flits after the one named.
      lb.ack_freeze = 1'b1;
      first = lb.expect_seq;
      for (int s = 0; s < NUM_STACKS; s++) la.add_payloads(s, 3);
      while (!(lb.expect_seq == first + 3 * NUM_STACKS && lb.shown.ack == lb.expect_seq - 1))
        @(posedge clk);
      named = lb.expect_seq - 1;
      mask = symbol_errors(0, 1, 2, 2) | symbol_errors(1, 1, 1, 1) |
          symbol_errors(0, 1, 4, 255) | symbol_errors(1, 1, 4, 255);
      bad = 400;
      u_nbr_b.inject(u_nbr_a.MATCH_NEW_ACK, 0, 1, '0, mask);
      u_nbr_b.inject(u_nbr_a.MATCH_ANY, 0, bad, {2047'd0, 1'b1} << (8 * CRC_BYTE), '0);
      dups = lb.duplicates;
      start = u_nbr_b.injected_flits;
      lb.ack_freeze = 1'b0;
      while (u_nbr_b.injected_flits == start) @(posedge clk);
      lb.ack_freeze = 1'b1;
      for (int s = 0; s < NUM_STACKS; s++) la.add_payloads(s, 3);
      while (u_nbr_b.inject_queue.size() > 0) @(posedge clk);
      for (longint seq = first; seq <= named; seq++)
        check(lb.arrivals[seq] == 1, $sformatf("acknowledged seq %0d arrived %0d times at B", seq,
                                                lb.arrivals[seq]));
      check(lb.arrivals.exists(named + 1) && lb.arrivals[named+1] >= 2, $sformatf(
            "seq %0d after the one acknowledged was not replayed", named + 1));
      check(lb.duplicates - dups >= 3 * NUM_STACKS, $sformatf(
            "%0d duplicates at B from the replay", lb.duplicates - dups));
      $display("fix_ack: ACK named %0d, B saw %0d duplicates", named & 255, lb.duplicates - dups);
      lb.ack_freeze = 1'b0;
      drain();
      read_counter(1, CNT_TIMEOUTS, value);
      check(value >= 1, "port B replayed without its timer expiring");
      check(exp_crc_fail[1] == longint'(bad), $sformatf("%0d CRC failures seen arriving at port B",
                                                        exp_crc_fail[1]));
      check_counts(1, 1'b1);
      check_counts(0, 1'b1);
    endtask

    // a credit count from neighbor B arrives corrected, followed by CRC failures only
    static task automatic run_fix_credit();
      longint held;
      longint waiting;
      longint unused;
      longint reserve_cap;
      longint start;
      int bad;
      bit [2047:0] mask;
      bit [31:0] header;
      baseline_counts();
      set_rates(0);
      repeat (500) @(posedge clk);
      lb.stall[1] = 1'b1;
      la.add_payloads(1, longint'(lb.buffer_size[1]) + 8);
      while (lb.committed[1] < longint'(lb.buffer_size[1])) @(posedge clk);
      repeat (400) @(posedge clk);
      held = lb.committed[1];
      check(held == longint'(lb.buffer_size[1]), $sformatf(
            "B committed %0d on stack 1 with %0d credits", held, lb.buffer_size[1]));

      // What the retimer holds of stack 1 is what it granted to A. The idle stacks may keep their
      // pool share as granted credit, so only the reserve of 4 is certain, up to the cap.
      waiting = sb.outstanding(0, 1);
      reserve_cap = 4 + ((sb.pool_cap[1] < SFB_DEPTH - 4 * NUM_STACKS) ? sb.pool_cap[1] :
          SFB_DEPTH - 4 * NUM_STACKS);
      unused = 0;
      for (int s = 0; s < NUM_STACKS; s++) unused += la.credit_limit[s] - la.credit_used[s];
      check(la.tag_index[1] == held + waiting, $sformatf(
            "neighbor A sent %0d on stack 1, B committed %0d, %0d outstanding", la.tag_index[1],
            held, waiting));
      check(waiting >= 4 && waiting <= 8 && waiting <= reserve_cap, $sformatf(
            "retimer holds %0d of stack 1 (reserve 4, cap %0d, 8 offered)", waiting, reserve_cap));
      check(la.pending[1] == 0 || la.credit_used[1] == la.credit_limit[1], $sformatf(
            "neighbor A holds %0d unused credits of stack 1 with %0d flits pending",
            la.credit_limit[1] - la.credit_used[1], la.pending[1]));
      check(waiting + unused <= longint'(SFB_DEPTH), $sformatf(
            "retimer holds %0d of stack 1 and A %0d unused credits (SFB_DEPTH %0d)", waiting,
            unused, SFB_DEPTH));
      $display("fix_credit: retimer holds %0d of stack 1, A has %0d pending and %0d unused credits",
               waiting, la.pending[1], unused);

      // B grants the stack again, and the first header carrying the new count is corrected. The
      // ring toward B is empty then, so a wrong correction of the ACK bits in byte 2 would show as
      // PROTO_ERR.
      mask = symbol_errors(0, 1, 2, 2) | symbol_errors(1, 1, 3, 3) |
          symbol_errors(0, 1, 4, 255) | symbol_errors(1, 1, 4, 255);
      bad = 100;
      u_nbr_b.inject(u_nbr_a.MATCH_NEW_CREDIT, 1, 1, '0, mask);
      u_nbr_b.inject(u_nbr_a.MATCH_ANY, 0, bad, {2047'd0, 1'b1} << (8 * CRC_BYTE), '0);
      start = u_nbr_b.injected_flits;
      lb.stall[1] = 1'b0;
      while (u_nbr_b.injected_flits == start) @(posedge clk);
      header = u_nbr_b.injected_last[31:0] ^ mask[31:0];
      $display("fix_credit: header 0x%08h sent as 0x%08h, credit stack %0d count %0d",
               header, u_nbr_b.injected_last[31:0], header[22:21], header[30:23]);
      check(header[22:21] == 2'd1 && header[30:23] == 8'(held + longint'(lb.buffer_size[1])),
            $sformatf("corrected header grants stack %0d count %0d, expected stack 1 count %0d",
                      header[22:21], header[30:23], 8'(held + longint'(lb.buffer_size[1]))));

      // The new count allows far more than the retimer holds, so every held flit must reach B
      // while B sends only CRC failures.
      while (u_nbr_b.inject_queue.size() > 0) @(posedge clk);
      check(lb.committed[1] == held + waiting, $sformatf(
            "B committed %0d of the %0d held on stack 1 while its only new credit was in the corrected flit",
            lb.committed[1] - held, waiting));
      drain();
      check(exp_crc_fail[1] == longint'(bad), $sformatf("%0d CRC failures seen arriving at port B",
                                                        exp_crc_fail[1]));
      check_counts(1, 1'b1);
      check_counts(0, 1'b1);
    endtask

    // patterns from a file, spread over payload flits of both neighbors
    static task automatic inject_file(input string file, input int stride);
      bit [2047:0] patterns[32];
      for (int k = 0; k < 32; k++) patterns[k] = '0;
      $readmemh(file, patterns);
      for (int k = 0; k < 16 * stride; k += stride) begin
        check(patterns[k] != 0, $sformatf("pattern %0d of %s missing", k, file));
        inject_wait((k / stride / 2) % 2, u_nbr_a.MATCH_PAYLOAD, 0, '0, patterns[k]);
        wait_delivered(int'(sb.delivered_all()) + 20);
        repeat (200) @(posedge clk);
      end
    endtask

    // three symbol errors in one codeword: NAK and replay
    static task automatic run_fix_three();
      baseline_counts();
      set_rates(100);
      repeat (500) @(posedge clk);
      inject_file("dv/tests/cases/rs_three_errors.hex", 1);
      wait_delivered(flits);
      drain();
      for (int p = 0; p < 2; p++) begin
        check(exp_uncorrectable[p] == 8, $sformatf(
              "decoder finds %0d uncorrectable flits at port %s", exp_uncorrectable[p],
              port_name(p)));
        check_counts(p, 1'b1);
      end
      check(la.naks_received == 8 && lb.naks_received == 8, $sformatf(
            "neighbors received %0d and %0d NAKs", la.naks_received, lb.naks_received));
    endtask

    // errors that a two-error decoder turns into another codeword: the CRC must catch them
    static task automatic run_fix_miscorrect();
      bit [2047:0] pairs[32];
      bit [2047:0] change;
      int symbols;
      $readmemh("dv/tests/cases/rs_miscorrect.hex", pairs);
      for (int k = 0; k < 32; k += 2)
        check(flit_decode(pairs[k], change, symbols) == RS_FIXED && (pairs[k] ^ change) == pairs[k+1],
              $sformatf("testbench decoder disagrees with reedsolo on pattern %0d", k / 2));
      baseline_counts();
      set_rates(100);
      repeat (500) @(posedge clk);
      for (int k = 0; k < 32; k += 2) begin
        inject_wait((k / 4) % 2, u_nbr_a.MATCH_PAYLOAD, 0, '0, pairs[k]);
        wait_delivered(int'(sb.delivered_all()) + 20);
        repeat (200) @(posedge clk);
      end
      wait_delivered(flits);
      drain();
      for (int p = 0; p < 2; p++) begin
        check(exp_crc_fail[p] == 8, $sformatf("decoder finds %0d miscorrections at port %s",
                                              exp_crc_fail[p], port_name(p)));
        check_counts(p, 1'b1);
      end
      check(la.naks_received == 8 && lb.naks_received == 8, $sformatf(
            "neighbors received %0d and %0d NAKs", la.naks_received, lb.naks_received));
    endtask

    // bit error runs: start counting once both hops are up
    static task automatic watch_corrections();
      baseline_counts();
    endtask

    static task automatic check_corrections();
      bit exact;
      exact = u_nbr_a.retrains == 0 && u_nbr_b.retrains == 0;
      if (!exact) $display("hops retrained, so lane counters also hold lane test words");
      for (int p = 0; p < 2; p++) check_counts(p, exact);
      check(exp_corrected[0] > 0, "no symbol error reached port A in a correctable flit");
      for (int lane = 0; lane < 18; lane++)
      if (u_ch_a_rx.lane_bit_errors[lane] > 0)
        $display("channel a_rx lane %0d: %0d bit errors", lane, u_ch_a_rx.lane_bit_errors[lane]);
    endtask

    static task automatic run_fix_group(input string name, output bit found);
      found = 1'b1;
      case (name)
        "fix_place": run_fix_place();
        "fix_latency": run_fix_latency();
        "fix_ack": run_fix_ack();
        "fix_credit": run_fix_credit();
        "fix_three": run_fix_three();
        "fix_miscorrect": run_fix_miscorrect();
        default: found = 1'b0;
      endcase
    endtask
  endclass

  // counter checks for the other groups
  task automatic baseline_counts();
    fix_tests::baseline_counts();
  endtask

  task automatic check_counts(input int port, input bit exact_lanes);
    fix_tests::check_counts(port, exact_lanes);
  endtask

  task automatic watch_corrections();
    fix_tests::watch_corrections();
  endtask

  task automatic check_corrections();
    fix_tests::check_corrections();
  endtask
