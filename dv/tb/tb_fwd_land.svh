// Landing storage tests of tb_fwd

  localparam int LAND_PHASES = 4;
  localparam int LAND_PHASE_MIN = 20;
  localparam int LAND_SKIP_PHASE_MIN = 3;
  localparam int LAND_BOUNDS = 64;
  localparam int LAND_RESERVE = 4;
  localparam int LAND_KINDS = 6;
  localparam int LAND_WAIT = 100000;

  // arrival classes
  localparam int LAND_CLEAN = 0;
  localparam int LAND_SKIP = 1;
  localparam int LAND_FIXED = 2;

  // what the retimer may do on hop B in land_header: one NAK per planned drop, one timer
  // replay for the NAK that B loses
  localparam int LAND_NAKS = 4;
  localparam int LAND_TIMEOUTS = 1;

  // ------------------------------------------------------------------------------------------
  // own port decoders
  // ------------------------------------------------------------------------------------------
  tb_port_mon land_in[2];
  tb_port_mon land_out[2];
  tb_deskew land_deskew[2];
  bit land_watch = 1'b0;
  real land_skip_seen[2];

  // Slot starts of each transmit port, flits and skip sets, newest last. Grids 0 and 1 are
  // those of the decoders here, 2 and 3 those of the correction tests, 4 and 5 the harness's.
  localparam int LAND_GRIDS = 6;
  real slot_bounds[LAND_GRIDS][$];

  // The transmitter sends skip sets while a chosen flit is read, and those are part of the
  // flit's own wait. Only a skip set that closes at least SKIP_INTERVAL flit beats since the
  // last skip set, or since the last such one, counts as a skip set a flit meets.
  real interval_skip[LAND_GRIDS];
  longint skip_beats[LAND_GRIDS];
  longint interval_beats[LAND_GRIDS];

  // arrivals of payload flits not yet forwarded, by tag
  real land_arrive[2][longint];
  int land_arrive_class[2][longint];
  bit land_left[longint];
  bit land_fixed[longint];

  // latency of first transmissions by transmit port, clean by slot phase and with a skip set
  int land_count[2][LAND_PHASES];
  int land_min[2][LAND_PHASES];
  int land_max[2][LAND_PHASES];
  int land_skip_count[2];
  int land_skip_min[2];
  int land_skip_max[2];
  int land_over;
  bit land_check_latency = 1'b0;

  // spacing of first arrivals of payload flits at each receive port while latency is checked
  localparam int LAND_GAPS = 256;
  real land_last_arrival[2];
  int land_gaps[2][LAND_GAPS];

  // payload copies leaving each port, first transmissions and replays
  longint land_copies[2];
  longint land_copies_bad[2];
  longint land_fixed_copies[2];
  longint land_fixed_bad[2];

  function automatic real beat_time(int width);
    return (width == 8) ? 2.0 * PERIOD : PERIOD;
  endfunction

  function automatic void slot_start(int grid, real at);
    slot_bounds[grid].push_back(at);
    if (slot_bounds[grid].size() > LAND_BOUNDS) void'(slot_bounds[grid].pop_front());
  endfunction

  function automatic void tx_skip(int grid, real at, longint flits_sent);
    longint beats;
    beats = 4 * flits_sent;
    if (beats - skip_beats[grid] >= longint'(tx_skip_interval) ||
        beats - interval_beats[grid] >= longint'(tx_skip_interval)) begin
      interval_skip[grid]  = at;
      interval_beats[grid] = beats;
    end
    skip_beats[grid] = beats;
    slot_start(grid, at);
  endfunction

  // Phase 3 arrives in the last beat time before a slot starts on the transmit port, phase 0 in
  // the first beat time after one.
  function automatic int slot_phase(int grid, real arrive, int width);
    real next;
    int ahead;
    next = arrive + 100.0 * PERIOD;
    foreach (slot_bounds[grid][k])
    if (slot_bounds[grid][k] > arrive && slot_bounds[grid][k] < next) next = slot_bounds[grid][k];
    ahead = int'($floor((next - arrive) / beat_time(width)));
    return (ahead >= LAND_PHASES) ? 0 : LAND_PHASES - 1 - ahead;
  endfunction

  // The decoder dates a flit at 8 lanes by the second word of its first beat, and a skip set by
  // its first word.
  function automatic real slot_begin(tb_port_mon::flit_rec_t rec, int width);
    return (width == 8) ? rec.time_first - PERIOD : rec.time_first;
  endfunction

  function automatic int clip_gap(int gap);
    return (gap < 0) ? 0 : (gap >= LAND_GAPS) ? LAND_GAPS - 1 : gap;
  endfunction

  function automatic void report_land_spacing();
    int total;
    int seen;
    int least;
    int most;
    int middle;
    for (int p = 0; p < 2; p++) begin
      total = 0;
      foreach (land_gaps[p][gap]) total += land_gaps[p][gap];
      if (total == 0) continue;
      seen = 0;
      least = -1;
      middle = -1;
      for (int gap = 0; gap < LAND_GAPS; gap++) begin
        if (land_gaps[p][gap] == 0) continue;
        if (least < 0) least = gap;
        most = gap;
        seen += land_gaps[p][gap];
        if (middle < 0 && 2 * seen >= total) middle = gap;
      end
      $display("arrivals at port %s at %0d lanes: %0d payload flits, %0d to %0d cycles apart, median %0d, %0d of them %0d or more",
               port_name(p), land_in[p].width, total + 1, least, most, middle,
               land_gaps[p][LAND_GAPS-1], LAND_GAPS - 1);
    end
  endfunction

  // landing checks of each flit
  class land_checks;
    static function automatic void land_take_in(int port, tb_port_mon::flit_rec_t rec);
      bit [2047:0] change;
      bit [2047:0] fixed;
      int symbols;
      int verdict;
      longint key;
      verdict = rs_clean(rec.flit) ? RS_CLEAN : flit_decode(rec.flit, change, symbols);
      fixed = (verdict == RS_FIXED) ? rec.flit ^ change : rec.flit;
      if (verdict == RS_FAILED || !flit_crc_ok(fixed) || fixed[1:0] != TYPE_PAYLOAD) return;
      key = tag_key(fixed);
      if (verdict == RS_FIXED) land_fixed[key] = 1'b1;
      if (land_left.exists(key) || land_arrive[port].exists(key)) return;
      if (land_check_latency && land_last_arrival[port] > 0.0)
        land_gaps[port][clip_gap(cycles_between(land_last_arrival[port], rec.time_first))]++;
      land_last_arrival[port] = rec.time_first;
      land_arrive[port][key] = rec.time_first;
      land_arrive_class[port][key] = (verdict == RS_FIXED) ? LAND_FIXED :
          (rec.skip_near ? LAND_SKIP : LAND_CLEAN);
    endfunction

    // Stack and payload of every copy must be those of its tag. A wrong CRC or parity is
    // reported by the harness for every flit, so here it is only counted.
    static function automatic void land_check_copy(int port, bit [2047:0] flit);
      bit [7:0] mark;
      int source;
      int stack;
      int index;
      bit same;
      bit sealed;
      mark = flit[8*tb_refmodel::TAG_PORT_BYTE+:8];
      source = int'(mark[1:0]);
      stack = int'(flit[8*tb_refmodel::TAG_STACK_BYTE+:8]);
      index = int'(flit[8*tb_refmodel::TAG_INDEX_BYTE+:32]);
      same = (mark & 8'hFC) == tb_refmodel::TAG_MARK && source == 1 - port &&
          stack < NUM_STACKS && int'(flit[3:2]) == stack &&
          tb_refmodel::payload_equal(flit, tb_refmodel::make_payload(source, stack, index));
      sealed = flit_crc_ok(flit) && rs_fill(flit) == flit;
      land_copies[port]++;
      if (land_fixed.exists(tag_key(flit))) begin
        land_fixed_copies[port]++;
        if (!same || !sealed) land_fixed_bad[port]++;
      end
      if (same) return;
      land_copies_bad[port]++;
      if (land_copies_bad[port] <= 4)
        check(1'b0, $sformatf(
              "port %s sent stack %0d index %0d of port %0d on stack %0d with a changed payload or tag (header %h)",
              port_name(port), stack, index, source, flit[3:2], flit[31:0]));
    endfunction

    static function automatic void land_take_out(int port, tb_port_mon::flit_rec_t rec);
      longint key;
      int from;
      int latency;
      int kind;
      int phase;
      real arrive;

      slot_start(port, slot_begin(rec, land_out[port].width));
      if (rec.flit[1:0] != TYPE_PAYLOAD || flit_nullified(rec.flit)) return;
      land_check_copy(port, rec.flit);

      // first transmissions
      key  = tag_key(rec.flit);
      from = 1 - port;
      if (land_left.exists(key) || !land_arrive[from].exists(key)) return;
      land_left[key] = 1'b1;
      arrive = land_arrive[from][key];
      kind = land_arrive_class[from][key];
      land_arrive[from].delete(key);
      land_arrive_class[from].delete(key);
      if (kind == LAND_FIXED) return;
      if (interval_skip[port] >= arrive) kind = LAND_SKIP;
      latency = cycles_between(arrive, rec.time_first);
      phase = slot_phase(port, arrive, land_out[port].width);
      if (kind == LAND_SKIP) begin
        if (land_skip_count[port] == 0 || latency < land_skip_min[port]) land_skip_min[port] = latency;
        if (latency > land_skip_max[port]) land_skip_max[port] = latency;
        land_skip_count[port]++;
      end else begin
        if (land_count[port][phase] == 0 || latency < land_min[port][phase])
          land_min[port][phase] = latency;
        if (latency > land_max[port][phase]) land_max[port][phase] = latency;
        land_count[port][phase]++;
      end
      if (!land_check_latency) return;
      phase_note(port, kind, phase, latency, (kind == LAND_SKIP) ? LATENCY_SKIP : clean_limit);
      if ((kind == LAND_CLEAN && latency > clean_limit) ||
          (kind == LAND_SKIP && latency > LATENCY_SKIP)) begin
        land_over++;
        latency_fail($sformatf(
                     "%0s flit (stack %0d) forwarded to port %s at %0d lanes after %0d cycles (limit %0d), slot phase %0d",
                     (kind == LAND_SKIP) ? "skip set" : "clean", rec.flit[3:2], port_name(port),
                     land_out[port].width, latency,
                     (kind == LAND_SKIP) ? LATENCY_SKIP : clean_limit, phase));
      end
    endfunction
  endclass

  always @(posedge a_rx_clk) begin
    if (land_watch) begin
      land_deskew[0].set_used(~nbr_a_tx_idle);
      land_in[0].sample(land_deskew[0].push(a_rx_data), nbr_a_tx_idle, $realtime);
    end
  end

  always @(posedge b_rx_clk) begin
    if (land_watch) begin
      land_deskew[1].set_used(~nbr_b_tx_idle);
      land_in[1].sample(land_deskew[1].push(b_rx_data), nbr_b_tx_idle, $realtime);
    end
  end

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (land_watch) begin
      land_out[0].sample(a_tx_data, a_tx_idle, $realtime - PERIOD);
      land_out[1].sample(b_tx_data, b_tx_idle, $realtime - PERIOD);
      for (int p = 0; p < 2; p++) begin
        if (land_out[p].last_skip_time != land_skip_seen[p]) begin
          land_skip_seen[p] = land_out[p].last_skip_time;
          tx_skip(p, land_skip_seen[p], land_out[p].flit_count);
        end
        while (land_in[p].flits.size() > 0)
          land_checks::land_take_in(p, land_in[p].flits.pop_front());
      end
      for (int p = 0; p < 2; p++)
      while (land_out[p].flits.size() > 0)
        land_checks::land_take_out(p, land_out[p].flits.pop_front());
    end
  end
  /* verilator lint_on BLKSEQ */

  // decoders start before link-up, so they see the first SDS
  initial begin
    for (int grid = 0; grid < LAND_GRIDS; grid++) begin
      interval_skip[grid] = -1.0e9;
      skip_beats[grid] = 0;
      interval_beats[grid] = 0;
    end
    for (int p = 0; p < 2; p++) begin
      land_in[p] = new({"land_in_", port_name(p)});
      land_out[p] = new({"land_out_", port_name(p)});
      land_deskew[p] = new();
      land_skip_seen[p] = land_out[p].last_skip_time;
      land_skip_count[p] = 0;
      land_last_arrival[p] = -1.0;
      for (int gap = 0; gap < LAND_GAPS; gap++) land_gaps[p][gap] = 0;
      land_skip_min[p] = 0;
      land_skip_max[p] = 0;
      land_copies[p] = 0;
      land_copies_bad[p] = 0;
      land_fixed_copies[p] = 0;
      land_fixed_bad[p] = 0;
      for (int k = 0; k < LAND_PHASES; k++) begin
        land_count[p][k] = 0;
        land_min[p][k] = 0;
        land_max[p][k] = 0;
      end
    end
    land_over = 0;
    for (int mode = 0; mode < PHASE_MODES; mode++) phase_noted[mode] = 1'b0;
    for (int mode = 0; mode < PHASE_MODES; mode++)
    for (int p = 0; p < 2; p++)
    for (int k = 0; k < PHASE_CLASSES; k++) begin
      phase_limit[mode][p][k] = 0;
      for (int phase = 0; phase < LAND_PHASES; phase++) begin
        phase_flits[mode][p][k][phase] = 0;
        phase_best[mode][p][k][phase] = 0;
        phase_worst[mode][p][k][phase] = 0;
      end
    end
    #(1ns);
    for (int lane = 0; lane < 18; lane++) begin
      land_deskew[0].delay[lane] = u_ch_a_rx.delay[lane];
      land_deskew[0].route[lane] = u_ch_a_rx.route[lane];
      land_deskew[1].delay[lane] = u_ch_b_rx.delay[lane];
      land_deskew[1].route[lane] = u_ch_b_rx.route[lane];
    end
    if (test.substr(0, 4) == "land_" || test == "latency" || test == "ct_flow") land_watch = 1'b1;
    if (test == "land_header") fix_watch = 1'b1;
  end

  // Latency of first transmissions by mode, transmit port, class and slot phase, printed at
  // the end of the latency runs one line per mode, port and class. Classes 0 to 3 are those of
  // the correction tests (clean, skip set met, corrected, behind a correction), and the landing
  // tests fill the first two. The test sets phase_mode, 1 while its flits may be cut through.
  localparam int PHASE_CLASSES = 4;
  localparam int PHASE_MODES = 2;
  int phase_mode = 0;
  int phase_flits[PHASE_MODES][2][PHASE_CLASSES][LAND_PHASES];
  int phase_best[PHASE_MODES][2][PHASE_CLASSES][LAND_PHASES];
  int phase_worst[PHASE_MODES][2][PHASE_CLASSES][LAND_PHASES];
  int phase_limit[PHASE_MODES][2][PHASE_CLASSES];
  bit phase_noted[PHASE_MODES];

  // Receive clock offsets of land_offsets in ppm, a_rx_clk/b_rx_clk and optionally the cycles
  // of checked traffic, as in +ppm_steps=90/77:40000,-150/40 (+step_cycles by default)
  localparam int OFFSET_STEPS_MAX = 16;
  int step_ppm[OFFSET_STEPS_MAX][2];
  int step_length[OFFSET_STEPS_MAX];
  int offset_steps = 0;
  int offset_step = 0;
  int step_cycles = 20000;
  int step_flits[OFFSET_STEPS_MAX][2][PHASE_CLASSES][LAND_PHASES];
  int step_worst[OFFSET_STEPS_MAX][2][PHASE_CLASSES][LAND_PHASES];
  int step_over[OFFSET_STEPS_MAX][2][PHASE_CLASSES];

  function automatic void phase_note(int port, int kind, int phase, int latency, int limit);
    int mode;
    mode = phase_mode;
    if (offset_steps > 0) begin
      if (step_flits[offset_step][port][kind][phase] == 0 ||
          latency > step_worst[offset_step][port][kind][phase])
        step_worst[offset_step][port][kind][phase] = latency;
      step_flits[offset_step][port][kind][phase]++;
      if (latency > limit) step_over[offset_step][port][kind]++;
    end
    if (phase_flits[mode][port][kind][phase] == 0 || latency > phase_worst[mode][port][kind][phase])
      phase_worst[mode][port][kind][phase] = latency;
    if (phase_flits[mode][port][kind][phase] == 0 || latency < phase_best[mode][port][kind][phase])
      phase_best[mode][port][kind][phase] = latency;
    phase_flits[mode][port][kind][phase]++;
    if (limit > phase_limit[mode][port][kind]) phase_limit[mode][port][kind] = limit;
    phase_noted[mode] = 1'b1;
  endfunction

  // A class with no flit names the limit of the specification, or the goal in cut-through mode.
  function automatic void report_phase_worst();
    string modes[PHASE_MODES];
    string names[PHASE_CLASSES];
    int limits[PHASE_CLASSES];
    int limit;
    string line;
    modes  = '{"store-and-forward", "cut-through"};
    names  = '{"clean", "skip set met", "corrected", "behind a correction"};
    limits = '{LATENCY_CLEAN, LATENCY_SKIP, LATENCY_CORRECTED, LATENCY_CORRECTED};
    for (int mode = 0; mode < PHASE_MODES; mode++) begin
      if (!phase_noted[mode]) continue;
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < PHASE_CLASSES; k++) begin
          line = "";
          for (int phase = 0; phase < LAND_PHASES; phase++)
          if (phase_flits[mode][p][k][phase] == 0) line = {line, $sformatf(" %0d: none", phase)};
          else
            line = {
              line,
              $sformatf(
                  " %0d: %0d to %0d (%0d flits)",
                  phase,
                  phase_best[mode][p][k][phase],
                  phase_worst[mode][p][k][phase],
                  phase_flits[mode][p][k][phase]
              )
            };
          limit = phase_limit[mode][p][k];
          if (limit == 0) limit = (mode == 1 && k == 0) ? ct_limit(p) : limits[k];
          $display("latency by slot phase, %0s, port %s, %0d lanes, %0s, limit %0d, best to worst:%s",
                   modes[mode], port_name(p), mon_out[p].width, names[k], limit, line);
        end
      end
    end
  endfunction

  function automatic bit parse_offset_steps(input string text);
    string part;
    int start;
    int a;
    int b;
    int length;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i < text.len() && text[i] != ",") continue;
      part = text.substr(start, i - 1);
      start = i + 1;
      length = step_cycles;
      if (offset_steps == OFFSET_STEPS_MAX || $sscanf(part, "%d/%d:%d", a, b, length) < 2 ||
          length <= 0)
        return 1'b0;
      step_ppm[offset_steps] = '{a, b};
      step_length[offset_steps] = length;
      offset_steps++;
    end
    return offset_steps > 0;
  endfunction

  initial begin
    string text;
    for (int step = 0; step < OFFSET_STEPS_MAX; step++)
    for (int p = 0; p < 2; p++)
    for (int k = 0; k < PHASE_CLASSES; k++) begin
      step_over[step][p][k] = 0;
      for (int phase = 0; phase < LAND_PHASES; phase++) begin
        step_flits[step][p][k][phase] = 0;
        step_worst[step][p][k][phase] = 0;
      end
    end
    if ($value$plusargs("ppm_steps=%s", text)) begin
      void'($value$plusargs("step_cycles=%d", step_cycles));
      if (!parse_offset_steps(text)) begin
        check(1'b0, {"unreadable +ppm_steps=", text});
        offset_steps = 0;
      end else begin
        // after the harness has read +ppm_a and +ppm_b and before the receive clocks start, so
        // that the hops come up at the first step
        #(0.2ns);
        ppm_offset[0] = real'(step_ppm[0][0]);
        ppm_offset[1] = real'(step_ppm[0][1]);
      end
    end
  end

  // worst latency by slot phase in each offset step, with the flits over the limit
  function automatic void report_offset_steps();
    string names[PHASE_CLASSES];
    string line;
    names = '{"clean", "skip set met", "corrected", "behind a correction"};
    for (int step = 0; step < offset_steps; step++)
    for (int p = 0; p < 2; p++)
    for (int k = 0; k < PHASE_CLASSES; k++) begin
      line = "";
      for (int phase = 0; phase < LAND_PHASES; phase++)
      if (step_flits[step][p][k][phase] == 0) line = {line, $sformatf(" %0d: none", phase)};
      else
        line = {
          line,
          $sformatf(
              " %0d: %0d (%0d flits)",
              phase,
              step_worst[step][p][k][phase],
              step_flits[step][p][k][phase]
          )
        };
      if (line == " 0: none 1: none 2: none 3: none") continue;
      $display("offset step %0d (%0d/%0d ppm, %0d cycles), port %s, %0s, worst by slot phase:%s, %0d over the limit",
               step, step_ppm[step][0], step_ppm[step][1], step_length[step], port_name(p),
               names[k], line, step_over[step][p][k]);
    end
  endfunction

  function automatic bit [3:0] land_phases_met();
    bit [3:0] met = '0;
    for (int p = 0; p < 2; p++)
    for (int k = 0; k < LAND_PHASES; k++) if (land_count[p][k] > 0) met[k] = 1'b1;
    return met;
  endfunction

  function automatic void report_land_latency();
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < LAND_PHASES; k++)
      $display("latency to port %s at %0d lanes, clean, slot phase %0d: %0d flits, %0d to %0d cycles",
               port_name(p), land_out[p].width, k, land_count[p][k], land_min[p][k],
               land_max[p][k]);
      $display("latency to port %s at %0d lanes, skip set met: %0d flits, %0d to %0d cycles",
               port_name(p), land_out[p].width, land_skip_count[p], land_skip_min[p],
               land_skip_max[p]);
    end
  endfunction

  // After each payload flit the neighbors send 0 to 3 skip sets, which the next flit at least
  // min_gap slots behind never meets. Without them every flit arrives at the slot phase that
  // the latency of the flit before left, and some phases are never reached.
  task automatic gap_skips_on(input bit on);
    u_nbr_a.gap_skips = on ? LAND_PHASES - 1 : 0;
    u_nbr_b.gap_skips = on ? LAND_PHASES - 1 : 0;
  endtask

  // landing tests
  class land_tests;
    // ------------------------------------------------------------------------------------------
    // stimulus
    // ------------------------------------------------------------------------------------------
    // Symbol errors at the header. Byte 2 always hits the ACK bits it carries (19:16).
    static function automatic bit [2047:0] header_errors(int kind);
      bit [2047:0] mask;
      case (kind)
        0: mask = symbol_errors(0, 1, 0, 0) | symbol_errors(0, 1, 2, 2);
        1: mask = symbol_errors(1, 1, 1, 1) | symbol_errors(1, 1, 3, 3);
        2: mask = symbol_errors(1, 1, 1, 1) | symbol_errors(1, 1, 4, 255);
        3: mask = symbol_errors(1, 1, 3, 3) | symbol_errors(1, 1, 4, 255) | symbol_errors(0, 1, 2, 2);
        4:
        mask = symbol_errors(0, 1, 0, 0) | symbol_errors(0, 1, 2, 2) | symbol_errors(1, 1, 1, 1) |
            symbol_errors(1, 1, 3, 3);
        default:
        mask = symbol_errors(0, 1, 2, 2) | symbol_errors(0, 1, CRC_BYTE, CRC_BYTE + 3) |
            symbol_errors(1, 1, 1, 1) | symbol_errors(1, 1, CRC_BYTE, CRC_BYTE + 3);
      endcase
      if (mask[23:16] != 0 && mask[19:16] == 0) mask[16] = 1'b1;
      return mask;
    endfunction

    static function automatic int land_slot();
      return (u_nbr_a.width8 || u_nbr_b.width8) ? 8 : 4;
    endfunction

    static function automatic string land_state(int stack);
      return $sformatf(
          "stack %0d: A has %0d pending and %0d unacknowledged, B committed %0d of %0d granted, %0d outstanding",
          stack, la.pending[stack], la.unacked(), lb.committed[stack], lb.granted[stack],
          sb.outstanding(0, stack));
    endfunction

    // everything delivered, and B's acknowledgment back at the retimer
    static task automatic land_quiet();
      for (int t = 0; t < LAND_WAIT && !(la.idle() && lb.idle() && sb.outstanding_all() == 0); t++)
        @(posedge clk);
      check(la.idle() && lb.idle() && sb.outstanding_all() == 0, $sformatf(
            "traffic still under way after %0d cycles, %0d flits outstanding", LAND_WAIT,
            sb.outstanding_all()));
      repeat (2 * rtt_b * land_slot()) @(posedge clk);
    endtask

    // A has sent every flit of the stack and the retimer has acknowledged them
    static task automatic land_taken(input int stack);
      for (int t = 0; t < LAND_WAIT && !(la.pending[stack] == 0 && la.unacked() == 0); t++)
        @(posedge clk);
      check(la.pending[stack] == 0 && la.unacked() == 0, {"A's flits not taken, ", land_state(stack)});
    endtask

    // payload flits of one stack from A, each with its own symbol errors or none
    static task automatic land_send(input int stack, input bit [2047:0] masks[$],
                                    inout int symbols);
      foreach (masks[k]) begin
        u_nbr_a.inject(u_nbr_a.MATCH_PAYLOAD, 0, 1, '0, masks[k]);
        symbols += mask_symbols(masks[k]);
      end
      la.add_payloads(stack, longint'(masks.size()));
    endtask

    // ------------------------------------------------------------------------------------------
    // tests
    // ------------------------------------------------------------------------------------------
    // Corrected headers from A forwarded to B from the landing slot, from the RAM behind a
    // backlog of their stack, and again from the buffer after B lost them.
    static task automatic run_land_header();
      bit [2047:0] masks[$];
      bit [2047:0] clean;
      bit [31:0] value;
      bit [31:0] nak_rcvd;
      bit [31:0] replays;
      bit [31:0] timeouts;
      longint start;
      longint held;
      longint rx_bad_start;
      longint copies[3];
      int symbols;
      int stack;
      int other;

      read_counter(0, CNT_REPLAYS, value);
      read_counter(1, CNT_NAK_RCVD, value);
      read_counter(1, CNT_REPLAYS, value);
      read_counter(1, CNT_TIMEOUTS, value);
      baseline_counts();
      set_rates(0);
      rx_bad_start = u_nbr_b.rx_bad;
      symbols = 0;
      clean = '0;
      repeat (500) @(posedge clk);

      // alone, every queue empty
      for (int k = 0; k < 2 * LAND_KINDS; k++) begin
        masks = {header_errors(k % LAND_KINDS)};
        land_send(k % NUM_STACKS, masks, symbols);
        land_quiet();
      end
      copies[0] = land_fixed_copies[1];
      $display("%0t land_header: %0d corrected flits sent alone", $realtime, 2 * LAND_KINDS);

      // Behind a backlog of their own stack, which B grants no more. A clean flit waits at the
      // head and three corrected ones behind it, which the reserve of the stack always admits.
      stack = 1 % NUM_STACKS;
      other = 2 % NUM_STACKS;
      for (int round = 0; round < 2; round++) begin
        lb.stall[stack] = 1'b1;
        la.add_payloads(stack, lb.granted[stack] - lb.committed[stack] + 1);
        land_taken(stack);
        for (int t = 0; t < LAND_WAIT && lb.committed[stack] < lb.granted[stack]; t++)
          @(posedge clk);
        repeat (20 * land_slot()) @(posedge clk);
        held = lb.committed[stack];
        check(held == lb.granted[stack] && sb.outstanding(0, stack) == 1, {
              "no clean flit alone at the head, ", land_state(stack)});
        masks.delete();
        for (int k = 0; k < LAND_RESERVE - 1; k++) masks.push_back(header_errors(3 * round + k));
        land_send(stack, masks, symbols);
        land_taken(stack);

        // another stack passes alone meanwhile
        if (other != stack) begin
          masks = {header_errors(prng_below(rng, LAND_KINDS))};
          land_send(other, masks, symbols);
          for (int t = 0; t < LAND_WAIT && sb.outstanding(0, other) > 0; t++) @(posedge clk);
          check(sb.outstanding(0, other) == 0, {"stack passing alone held, ", land_state(other)});
        end
        check(lb.committed[stack] == held && sb.outstanding(0, stack) == LAND_RESERVE, {
              "backlog not held as planned, ", land_state(stack)});
        repeat (100 * land_slot()) @(posedge clk);
        lb.stall[stack] = 1'b0;
        land_quiet();
      end
      copies[1] = land_fixed_copies[1] - copies[0];
      $display("%0t land_header: %0d corrected flits behind a backlog on stack %0d", $realtime,
               2 * (LAND_RESERVE - 1), stack);

      // B drops the first copy of a corrected flit and NAKs it
      stack = 0;
      start = lb.expect_seq;
      lb.drop_arrival_of(start, 1);
      masks = {header_errors(prng_below(rng, LAND_KINDS))};
      land_send(stack, masks, symbols);
      land_quiet();
      check(lb.arrivals[start] == 2, $sformatf("corrected seq %0d reached B %0d times, 2 expected",
                                               start, lb.arrivals[start]));

      // the same, with three clean flits behind it, all replayed
      stack = 3 % NUM_STACKS;
      start = lb.expect_seq;
      lb.drop_arrival_of(start, 1);
      masks = {header_errors(prng_below(rng, LAND_KINDS)), clean, clean, clean};
      land_send(stack, masks, symbols);
      land_quiet();
      check(lb.arrivals[start] == 2, $sformatf("corrected seq %0d reached B %0d times, 2 expected",
                                               start, lb.arrivals[start]));

      // B drops the clean flit ahead once and the corrected one at its replay, so the corrected
      // flit goes out three times
      stack = 1 % NUM_STACKS;
      start = lb.expect_seq;
      lb.drop_arrival_of(start, 1);
      lb.drop_arrival_of(start + 1, 2);
      masks = {clean, header_errors(prng_below(rng, LAND_KINDS)), clean};
      land_send(stack, masks, symbols);
      land_quiet();
      check(lb.arrivals[start+1] == 3, $sformatf(
            "corrected seq %0d reached B %0d times, 3 expected", start + 1, lb.arrivals[start+1]));

      // B drops it and its NAK is lost on the way, so the retimer replays on its timer
      stack = 2 % NUM_STACKS;
      start = lb.expect_seq;
      lb.drop_arrival_of(start, 1);
      lb.lose_naks = 1;
      masks = {header_errors(prng_below(rng, LAND_KINDS))};
      land_send(stack, masks, symbols);
      land_quiet();
      check(lb.arrivals[start] == 2, $sformatf("corrected seq %0d reached B %0d times, 2 expected",
                                               start, lb.arrivals[start]));
      copies[2] = land_fixed_copies[1] - copies[0] - copies[1];
      $display("%0t land_header: 4 replay cases done", $realtime);

      // counts at both ports
      check(exp_corrected[0] == longint'(symbols), $sformatf(
            "%0d symbols injected at neighbor A, decoder expects %0d corrected", symbols,
            exp_corrected[0]));
      check_counts(0, 1'b1);
      check_counts(1, 1'b1);
      read_counter(1, CNT_NAK_RCVD, nak_rcvd);
      read_counter(1, CNT_REPLAYS, replays);
      read_counter(1, CNT_TIMEOUTS, timeouts);
      check(nak_rcvd <= LAND_NAKS, $sformatf("NAK_RCVD of port B is %0d, B was made to NAK %0d times",
                                             nak_rcvd, LAND_NAKS));
      check(replays <= LAND_NAKS + LAND_TIMEOUTS && timeouts <= LAND_TIMEOUTS, $sformatf(
            "port B started %0d replays with %0d timeouts, at most %0d and %0d caused", replays,
            timeouts, LAND_NAKS + LAND_TIMEOUTS, LAND_TIMEOUTS));
      check(u_nbr_b.rx_bad == rx_bad_start, $sformatf(
            "neighbor B received %0d flits failing its RS or CRC check", u_nbr_b.rx_bad - rx_bad_start));
      read_counter(0, CNT_REPLAYS, value);
      check(value == 0 && naks_out[0] == 0 && la.naks_received == 0, $sformatf(
            "retimer NAKed A: %0d NAKs on the wire, %0d at A, %0d replays of port A", naks_out[0],
            la.naks_received, value));
      check(corrected_payload_out[0] == corrected_payload_in[0], $sformatf(
            "%0d payload flits corrected at port A, %0d forwarded", corrected_payload_in[0],
            corrected_payload_out[0]));
      check(land_fixed_bad[1] == 0, $sformatf("%0d copies of corrected flits went out wrong on port B",
                                              land_fixed_bad[1]));
      $display("land_header: %0d symbols corrected at port A, %0d copies of corrected flits on port B (%0d alone, %0d after a backlog, %0d in the replay cases), %0d payload copies checked",
               symbols, land_fixed_copies[1], copies[0], copies[1], copies[2], land_copies[1]);
      $display("land_header: port B NAK_RCVD %0d, REPLAYS %0d, TIMEOUTS %0d, and B sent %0d NAKs and saw %0d duplicates",
               nak_rcvd, replays, timeouts, lb.naks_sent, lb.duplicates);
      drain();
    endtask

    // clean flits at low load, each slot phase, at the width the neighbors force
    static task automatic run_land_phase();
      repeat (1000) @(posedge clk);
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
      report_land_spacing();
      check(land_over == 0, latency_listed(land_over));
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < LAND_PHASES; k++)
        check(land_count[p][k] >= LAND_PHASE_MIN, $sformatf(
              "%0d clean flits measured at slot phase %0d of port %s", land_count[p][k], k,
              port_name(p)));
        check_quiet_counters(p);
      end
    endtask

    // retrain of one hop over CTRL, back when its STATUS reads ACTIVE again
    static task automatic land_retrain(input int port);
      bit [31:0] word;
      bit left;
      longint start;
      apb_write(RT_CTRL, (port == 0) ? 32'h0000_0103 : 32'h0000_0203);
      left  = 1'b0;
      start = cycles;
      while (cycles - start < LAND_WAIT) begin
        apb_read(RT_STATUS[port], word);
        if (word[3:0] != 4'(ST_ACTIVE)) left = 1'b1;
        else if (left) break;
      end
      check(left && word[3:0] == 4'(ST_ACTIVE), $sformatf(
            "port %s not retrained and ACTIVE again within %0d cycles", port_name(port), LAND_WAIT));
      wait_active();
    endtask

    // The neighbor of the 8-lane hop sends single flits, one every 9 of its slots with 0 to 3
    // skip sets after each, and the other neighbor sends at low load.
    static task automatic land_offsets_traffic(input bit on);
      for (int p = 0; p < 2; p++) begin
        if ((p == 0) ? u_nbr_a.width8 : u_nbr_b.width8) begin
          links[p].min_gap = 8;
          links[p].saturate = on;
        end else begin
          links[p].min_gap = 9;
          for (int s = 0; s < NUM_STACKS; s++) links[p].rate[s] = on ? 25 : 0;
        end
      end
    endtask

    static task automatic run_land_offsets();
      int narrow;
      bit retrain;
      retrain = $test$plusargs("step_retrain");
      check(offset_steps > 0, "land_offsets needs +ppm_steps");
      narrow = u_nbr_b.width8 ? 1 : 0;
      check(u_nbr_a.width8 != u_nbr_b.width8, "land_offsets needs one hop at 8 lanes");
      repeat (1000) @(posedge clk);
      gap_skips_on(1'b1);
      for (int step = 0; step < offset_steps; step++) begin
        offset_step = step;
        ppm_offset[0] = real'(step_ppm[step][0]);
        ppm_offset[1] = real'(step_ppm[step][1]);

        // With +step_retrain the hop at 8 lanes trains again at the new offsets, once every
        // flit has left, so the step starts from its own deskew and elastic buffer start.
        if (step > 0 && retrain) begin
          land_offsets_traffic(1'b0);
          while (!(la.idle() && lb.idle() && sb.outstanding_all() == 0)) @(posedge clk);
          repeat (200) @(posedge clk);
          land_check_latency = 1'b0;
          land_retrain(narrow);
          repeat (300) @(posedge clk);
          for (int p = 0; p < 2; p++) land_last_arrival[p] = -1.0;
        end
        $display("%0t offset step %0d: a_rx_clk %0d ppm, b_rx_clk %0d ppm, %0d cycles", $realtime,
                 step, step_ppm[step][0], step_ppm[step][1], step_length[step]);
        land_check_latency = 1'b1;
        land_offsets_traffic(1'b1);
        repeat (step_length[step]) @(posedge clk);
      end
      drain();
      report_land_latency();
      report_land_spacing();
      check(land_over == 0, latency_listed(land_over));
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < LAND_PHASES; k++) begin
          check(land_count[p][k] >= LAND_PHASE_MIN, $sformatf(
                "%0d clean flits measured at slot phase %0d of port %s", land_count[p][k], k,
                port_name(p)));
          if (p != narrow)
            check(phase_flits[0][p][LAND_SKIP][k] >= LAND_SKIP_PHASE_MIN, $sformatf(
                  "%0d flits meeting a skip set measured at slot phase %0d of port %s",
                  phase_flits[0][p][LAND_SKIP][k], k, port_name(p)));
        end
        check_quiet_counters(p);
      end
    endtask

    static task automatic run_land_group(input string name, output bit found);
      found = 1'b1;
      case (name)
        "land_header": run_land_header();
        "land_phase": run_land_phase();
        "land_offsets": run_land_offsets();
        default: found = 1'b0;
      endcase
    endtask
  endclass
