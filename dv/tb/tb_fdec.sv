// Self-checking testbench for mrt_fdec and mrt_fdec_fix against reedsolo vectors and references.
module tb_fdec;

  localparam int FLIT_W = 2048;
  localparam int BEAT_W = 512;
  localparam int BEATS = 4;
  localparam int VECTORS = 64;
  localparam int CODEWORDS = 2;
  localparam int SYMBOLS = 128;
  localparam int ROOTS = 4;
  localparam int SYN_W = CODEWORDS * ROOTS * 8;
  localparam int FLIT_BYTES = 256;
  localparam int FIX_SLOTS = 4;
  localparam int FIX_LATENCY = 8;
  localparam int MAX_ERRORS = 2;
  localparam logic [31:0] SKIP_WORD = 32'h8E3B_55C1;
  localparam int MAX_REPORTS = 20;

  // item kinds
  localparam int KIND_GOOD = 0;
  localparam int KIND_ERR = 1;
  localparam int KIND_CORRUPT = 2;
  localparam int KIND_RANDOM = 3;
  localparam int KIND_LONE_CLOSE = 4;
  localparam int KIND_NO_FIRST = 5;

  // what is known about a flit before it is sent
  localparam int TRUTH_CLEAN = 0;
  localparam int TRUTH_FIXABLE = 1;
  localparam int TRUTH_UNFIXABLE = 2;
  localparam int TRUTH_SEARCH = 3;

  // run options
  int unsigned seed = 1;
  int flits = 2000;
  int gap_pct = 30;
  int skip_pct = 10;
  int inner_pct = 0;
  int malformed_pct = 3;
  int reset_every = 0;
  int max_cycles = 0;
  string vector_dir = "dv/tests/cases";

  // dut
  logic clk;
  /* verilator lint_off SYNCASYNCNET */  // the bound checkers sample rst_n in disable iff
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  // a falling edge, so every asynchronous reset takes effect before the first clock
  initial begin
    rst_n = 1'b1;
    #0.25 rst_n = 1'b0;
  end
  logic rxeb_rd_valid = 1'b0;
  logic [2:0] rxeb_rd_tag = '0;
  logic [BEAT_W-1:0] rxeb_rd_data = '0;
  logic fdec_verdict_valid;
  logic fdec_clean;
  logic fdec_fixable;
  logic [SYN_W-1:0] fdec_syndromes;
  logic fdec_fix_valid;
  logic [31:0] fdec_fix_bytes;
  logic [31:0] fdec_fix_values;
  logic [2:0] fdec_fix_count;

  mrt_fdec u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rxeb_rd_valid     (rxeb_rd_valid),
      .rxeb_rd_tag       (rxeb_rd_tag),
      .rxeb_rd_data      (rxeb_rd_data),
      .fdec_verdict_valid(fdec_verdict_valid),
      .fdec_clean        (fdec_clean),
      .fdec_fixable      (fdec_fixable),
      .fdec_syndromes    (fdec_syndromes),
      .fdec_fix_valid    (fdec_fix_valid),
      .fdec_fix_bytes    (fdec_fix_bytes),
      .fdec_fix_values   (fdec_fix_values),
      .fdec_fix_count    (fdec_fix_count)
  );

  // correction results as mrt_fdec hands them on
  logic        fix_valid;
  logic [31:0] fix_bytes;
  logic [31:0] fix_values;
  logic [ 2:0] fix_count;

  assign fix_valid  = fdec_fix_valid;
  assign fix_bytes  = fdec_fix_bytes;
  assign fix_values = fdec_fix_values;
  assign fix_count  = fdec_fix_count;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int errors = 0;
  int cycle;

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("FAIL %s at cycle %0d", what, cycle);
  endtask

  // random numbers, xorshift so runs repeat on every simulator
  int unsigned rng_state;

  function automatic int unsigned next_rand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int below(input int unsigned limit);
    return int'(next_rand() % limit);
  endfunction

  function automatic bit chance(input int pct);
    return below(100) < pct;
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int word = 0; word < BEAT_W / 32; word++) beat[32*word+:32] = next_rand();
    return beat;
  endfunction

  function automatic logic [FLIT_W-1:0] random_flit();
    logic [FLIT_W-1:0] flit;
    for (int beat = 0; beat < BEATS; beat++) flit[BEAT_W*beat+:BEAT_W] = random_beat();
    return flit;
  endfunction

  // GF(2^8), shift and add
  function automatic logic [7:0] times_alpha(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1D : 8'h00);
  endfunction

  function automatic logic [7:0] ref_mul(input logic [7:0] left, input logic [7:0] right);
    logic [7:0] product = '0;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      product = times_alpha(product);
      if (right[bit_index]) product ^= left;
    end
    return product;
  endfunction

  // syndromes: Horner over the 128 symbols of each codeword, one symbol at a time
  function automatic logic [SYN_W-1:0] ref_syndromes(input logic [FLIT_W-1:0] flit);
    logic [SYN_W-1:0] result;
    for (int cw = 0; cw < CODEWORDS; cw++) begin
      logic [7:0] point = 8'h01;
      for (int root = 0; root < ROOTS; root++) begin
        logic [7:0] value = '0;
        for (int sym = 0; sym < SYMBOLS; sym++) begin
          value = ref_mul(value, point) ^ flit[8*(CODEWORDS*sym+cw)+:8];
        end
        result[8*(ROOTS*cw+root)+:8] = value;
        point = ref_mul(point, 8'h02);
      end
    end
    return result;
  endfunction

  // Correction reference: exhaustive search for one or two symbol errors in
  // each codeword. The code has distance 5, so a solution found is the only one.
  logic [7:0] locator[SYMBOLS][ROOTS];
  logic [7:0] inverse[256];

  function automatic void build_tables();
    for (int degree = 0; degree < SYMBOLS; degree++) begin
      logic [7:0] power = 8'h01;
      for (int step = 0; step < degree; step++) power = times_alpha(power);
      locator[degree][0] = 8'h01;
      for (int root = 1; root < ROOTS; root++) begin
        locator[degree][root] = ref_mul(locator[degree][root-1], power);
      end
    end
    inverse[0] = 8'h00;
    for (int value = 1; value < 256; value++) begin
      for (int other = 1; other < 256; other++) begin
        if (ref_mul(8'(value), 8'(other)) == 8'h01) inverse[value] = 8'(other);
      end
    end
  endfunction

  // flit byte of codeword cw at polynomial degree d
  function automatic int byte_at(input int cw, input int degree);
    return CODEWORDS * (SYMBOLS - 1 - degree) + cw;
  endfunction

  function automatic bit ref_decode(input logic [FLIT_W-1:0] flit, input logic [SYN_W-1:0] syn,
                                    output logic [FLIT_W-1:0] fixed);
    fixed = flit;
    for (int cw = 0; cw < CODEWORDS; cw++) begin
      logic [7:0] s[ROOTS];
      bit found;
      for (int root = 0; root < ROOTS; root++) s[root] = syn[8*(ROOTS*cw+root)+:8];
      found = (s[0] | s[1] | s[2] | s[3]) == 8'h00;
      for (int degree = 0; degree < SYMBOLS && !found; degree++) begin
        bit match = s[0] != 8'h00;
        for (int root = 1; root < ROOTS; root++) begin
          if (ref_mul(s[0], locator[degree][root]) != s[root]) match = 1'b0;
        end
        if (match) begin
          fixed[8*byte_at(cw, degree)+:8] ^= s[0];
          found = 1'b1;
        end
      end
      for (int first = 0; first < SYMBOLS && !found; first++) begin
        for (int second = first + 1; second < SYMBOLS && !found; second++) begin
          logic [7:0] value_first;
          logic [7:0] value_second;
          value_second = ref_mul(s[1] ^ ref_mul(s[0], locator[first][1]),
                                 inverse[locator[first][1]^locator[second][1]]);
          value_first = s[0] ^ value_second;
          if (value_first != 8'h00 && value_second != 8'h00 && (ref_mul(
                  value_first, locator[first][2]
              ) ^ ref_mul(
                  value_second, locator[second][2]
              )) == s[2] && (ref_mul(
                  value_first, locator[first][3]
              ) ^ ref_mul(
                  value_second, locator[second][3]
              )) == s[3]) begin
            fixed[8*byte_at(cw, first)+:8] ^= value_first;
            fixed[8*byte_at(cw, second)+:8] ^= value_second;
            found = 1'b1;
          end
        end
      end
      if (!found) return 1'b0;
    end
    return 1'b1;
  endfunction

  // vectors
  logic [FLIT_W-1:0] good_flits[VECTORS];
  logic [FLIT_W-1:0] err_flits [VECTORS];
  logic [FLIT_W-1:0] sent_flits[VECTORS];
  logic [       3:0] err_class [VECTORS];

  // expected verdicts and corrections, oldest first
  typedef struct {
    int kind;
    int index;
    bit check_value;
    bit want_clean;
    logic [SYN_W-1:0] syndromes;
    bit fix_ok;
    logic [FLIT_W-1:0] received;
    logic [FLIT_W-1:0] fixed;
    int start_cycle;
  } expect_t;

  expect_t expected[$];
  expect_t fix_expected[$];
  int verdicts;
  int checked_values;
  int fixes;
  int fixes_ok;
  int checked_fixes;
  int region_fixes;

  function automatic string kind_name(input int kind);
    case (kind)
      KIND_GOOD: return "good vector";
      KIND_ERR: return "error vector";
      KIND_CORRUPT: return "corrupted flit";
      KIND_RANDOM: return "random flit";
      KIND_LONE_CLOSE: return "lone closing beat";
      default: return "flit without beat 0";
    endcase
  endfunction

  // verdict monitor
  logic closing;
  logic [1:0] closing_delay;
  bit formed_delay[2];
  int frame_seen;

  assign closing = rxeb_rd_valid && !rxeb_rd_tag[2] && (rxeb_rd_tag[1:0] == 2'd3);

  // A closing beat is well formed when beats 0, 1 and 2 came right before it
  // among the delivered beats. Only such a flit may wait for a correction.
  function automatic int next_frame(input int seen);
    if (!rxeb_rd_valid) return seen;
    if (rxeb_rd_tag[2]) return 0;
    if (rxeb_rd_tag[1:0] == 2'd0) return 1;
    if (int'(rxeb_rd_tag[1:0]) == seen && seen != 3) return seen + 1;
    return 0;
  endfunction

  task automatic check_verdict();
    expect_t want;
    string   label;
    verdicts++;
    if (expected.size() == 0) begin
      fail("verdict with nothing expected");
      return;
    end
    want  = expected.pop_front();
    label = $sformatf("%s %0d", kind_name(want.kind), want.index);
    if (fdec_fixable !== (fdec_clean === 1'b0 && formed_delay[1])) begin
      fail($sformatf("%s fixable %b with clean %b", label, fdec_fixable, fdec_clean));
    end
    if (want.check_value) begin
      checked_values++;
      if (fdec_syndromes !== want.syndromes) begin
        fail($sformatf("%s syndromes %h, reference %h", label, fdec_syndromes, want.syndromes));
      end
      if (fdec_clean !== want.want_clean) begin
        fail($sformatf("%s clean %b, expected %b", label, fdec_clean, want.want_clean));
      end
    end
    if (fdec_fixable === 1'b1) begin
      want.start_cycle = cycle;
      fix_expected.push_back(want);
    end
  endtask

  task automatic check_fix();
    expect_t want;
    string label;
    logic [FLIT_W-1:0] result;
    int changed;
    fixes++;
    if (fix_count != 3'd0) fixes_ok++;
    if (fix_expected.size() == 0) begin
      fail("correction result with nothing started");
      return;
    end
    want  = fix_expected.pop_front();
    label = $sformatf("%s %0d", kind_name(want.kind), want.index);
    if (cycle - want.start_cycle != FIX_LATENCY) fail($sformatf("%s correction late", label));
    if (!want.check_value) return;
    checked_fixes++;
    if (!want.fix_ok) begin
      if (fix_count != 3'd0)
        fail($sformatf("%s corrected %0d bytes, expected none", label, fix_count));
      return;
    end
    result = want.received;
    for (int slot = 0; slot < FIX_SLOTS; slot++) begin
      if (slot < fix_count) result[8*fix_bytes[8*slot+:8]+:8] ^= fix_values[8*slot+:8];
    end
    changed = 0;
    for (int position = 0; position < FLIT_BYTES; position++) begin
      if (want.fixed[8*position+:8] != want.received[8*position+:8]) changed++;
    end
    if (result !== want.fixed || int'(fix_count) != changed) begin
      fail($sformatf(
           "%s correction of %0d bytes %h values %h, expected %0d bytes",
           label,
           fix_count,
           fix_bytes,
           fix_values,
           changed
           ));
    end
  endtask

  initial begin
    cycle = 0;
    verdicts = 0;
    checked_values = 0;
    fixes = 0;
    fixes_ok = 0;
    checked_fixes = 0;
    region_fixes = 0;
    closing_delay = '0;
    formed_delay = '{0, 0};
    frame_seen = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > max_cycles) begin
        $display("FAIL tb_fdec watchdog: %0d cycles", cycle);
        $fatal(1);
      end

      if (!rst_n) begin
        closing_delay = '0;
        frame_seen = 0;
        if (fdec_verdict_valid !== 1'b0 || fix_valid !== 1'b0) fail("output pulse during reset");
      end else begin
        if (fdec_verdict_valid !== closing_delay[1]) begin
          fail("verdict not two cycles after a closing beat");
        end
        if (fix_valid === 1'b1) check_fix();
        if (fdec_verdict_valid === 1'b1) check_verdict();
        formed_delay[1] = formed_delay[0];
        formed_delay[0] = closing && frame_seen == 3;
        closing_delay = {closing_delay[0], closing};
        frame_seen = next_frame(frame_seen);
      end

      if (fix_valid !== 1'b1 && (fix_count !== '0 || fix_bytes !== '0 || fix_values !== '0)) begin
        fail("mrt_fdec correction outputs not idle between results");
      end
    end
  end

  // driver
  task automatic drive_idle();
    rxeb_rd_valid <= 1'b0;
    rxeb_rd_tag   <= 3'(below(8));
    rxeb_rd_data  <= random_beat();
    @(posedge clk);
  endtask

  // Valid is driven in every cycle rather than cleared after the clock wait,
  // because Verilator can apply that clear after the next beat's assertion.
  task automatic drive_beat(input logic [2:0] tag, input logic [BEAT_W-1:0] data);
    rxeb_rd_valid <= 1'b1;
    rxeb_rd_tag   <= tag;
    rxeb_rd_data  <= data;
    @(posedge clk);
  endtask

  task automatic drive_skip();
    drive_beat({1'b1, 2'(below(4))}, {(BEAT_W / 32) {SKIP_WORD}});
  endtask

  task automatic drive_between(input int pct);
    while (chance(
        pct
    )) begin
      if (chance(skip_pct)) drive_skip();
      else drive_idle();
    end
  endtask

  task automatic drive_beats(input logic [FLIT_W-1:0] flit, input int first, input int last);
    for (int beat = first; beat <= last; beat++) begin
      if (beat != first) drive_between(inner_pct);
      drive_beat({1'b0, 2'(beat)}, flit[BEAT_W*beat+:BEAT_W]);
    end
  endtask

  // sent is the flit as it left the sender, used for TRUTH_FIXABLE
  task automatic send_checked(input int kind, input int index, input logic [FLIT_W-1:0] flit,
                              input logic [FLIT_W-1:0] sent, input int truth,
                              input bit cross_check);
    expect_t want;
    logic [FLIT_W-1:0] searched;
    bit search_ok;
    string label;
    label = $sformatf("%s %0d", kind_name(kind), index);
    want.kind = kind;
    want.index = index;
    want.check_value = 1'b1;
    want.syndromes = ref_syndromes(flit);
    want.received = flit;
    want.want_clean = want.syndromes == '0;
    if ((truth == TRUTH_CLEAN) != want.want_clean) begin
      fail($sformatf("syndrome reference disagrees with reedsolo on %s", label));
    end

    want.fix_ok = 1'b0;
    want.fixed  = flit;
    if (!want.want_clean && (truth == TRUTH_SEARCH || cross_check)) begin
      search_ok = ref_decode(flit, want.syndromes, searched);
      if (truth == TRUTH_SEARCH) begin
        want.fix_ok = search_ok;
        want.fixed  = searched;
      end else if (search_ok != (truth == TRUTH_FIXABLE) || (search_ok && searched != sent)) begin
        fail($sformatf("correction reference disagrees with reedsolo on %s", label));
      end
    end
    if (truth == TRUTH_FIXABLE) begin
      want.fix_ok = 1'b1;
      want.fixed  = sent;
    end

    expected.push_back(want);
    drive_beats(flit, 0, BEATS - 1);
  endtask

  task automatic send_unchecked(input int kind, input int first);
    expect_t want;
    want.kind = kind;
    want.index = 0;
    want.check_value = 1'b0;
    want.want_clean = 1'b0;
    want.syndromes = '0;
    want.fix_ok = 1'b0;
    want.received = '0;
    want.fixed = '0;
    expected.push_back(want);
    drive_beats(random_flit(), first, BEATS - 1);
  endtask

  function automatic int vector_truth(input int index);
    case (err_class[index%VECTORS])
      4'd0: return TRUTH_CLEAN;
      4'd1: return TRUTH_FIXABLE;
      default: return TRUTH_UNFIXABLE;
    endcase
  endfunction

  task automatic send_corrupted(input int item, input int index);
    logic [FLIT_W-1:0] flit;
    int count;
    int per_codeword[CODEWORDS];
    flit  = good_flits[index%VECTORS];
    count = 1 + below(8);
    for (int error = 0; error < count; error++) begin
      int position = below(FLIT_BYTES);
      flit[8*position+:8] ^= 8'(1 + below(255));
    end
    per_codeword = '{0, 0};
    for (int position = 0; position < FLIT_BYTES; position++) begin
      if (flit[8*position+:8] != good_flits[index%VECTORS][8*position+:8]) begin
        per_codeword[position%CODEWORDS]++;
      end
    end
    if (per_codeword[0] == 0 && per_codeword[1] == 0) begin
      send_checked(KIND_CORRUPT, item, flit, flit, TRUTH_CLEAN, 1'b0);
    end else if (per_codeword[0] <= MAX_ERRORS && per_codeword[1] <= MAX_ERRORS) begin
      send_checked(KIND_CORRUPT, item, flit, good_flits[index%VECTORS], TRUTH_FIXABLE, 1'b0);
    end else begin
      send_checked(KIND_CORRUPT, item, flit, flit, TRUTH_SEARCH, 1'b0);
    end
  endtask

  // One or two symbol errors per codeword inside one region of the flit:
  // header, payload, CRC or parity bytes. The errors are known, so the
  // expected correction is the good vector itself.
  localparam int REGIONS = 4;
  int region_first[REGIONS] = '{0, 4, 244, 248};
  int region_last[REGIONS] = '{3, 243, 247, 255};

  function automatic int region_pick(input int region, input int cw, input int avoid);
    int span = (region_last[region] - region_first[region] + 1) / CODEWORDS;
    int position;
    do begin
      position = region_first[region] + CODEWORDS * below(span);
      position += (position % CODEWORDS == cw) ? 0 : 1;
    end while (position == avoid);
    return position;
  endfunction

  task automatic send_region(input int item, input int region, input int per_codeword);
    logic [FLIT_W-1:0] flit;
    int index = below(VECTORS);
    flit = good_flits[index];
    for (int cw = 0; cw < CODEWORDS; cw++) begin
      int first = region_pick(region, cw, -1);
      flit[8*first+:8] ^= 8'(1 + below(255));
      if (per_codeword == 2) flit[8*region_pick(region, cw, first)+:8] ^= 8'(1 + below(255));
    end
    region_fixes++;
    send_checked(KIND_CORRUPT, item, flit, good_flits[index], TRUTH_FIXABLE, 1'b1);
  endtask

  task automatic wait_drained();
    drive_idle();
    while (expected.size() != 0 || fix_expected.size() != 0) drive_idle();
    repeat (3) drive_idle();
  endtask

  task automatic pulse_reset();
    int cut = below(3);
    wait_drained();
    drive_beats(good_flits[below(VECTORS)], 0, cut);
    rst_n <= 1'b0;
    repeat (1 + below(4)) drive_idle();
    rst_n <= 1'b1;
  endtask

  task automatic send_malformed();
    int shape = below(3);
    if (shape == 0) send_unchecked(KIND_LONE_CLOSE, BEATS - 1);
    else if (shape == 1) send_unchecked(KIND_NO_FIRST, 1);
    else drive_beats(random_flit(), 0, below(3));
  endtask

  task automatic send_item(input int item);
    int pick = below(100);
    int index = below(VECTORS);
    if (pick < malformed_pct) begin
      send_malformed();
    end else if (pick < 35) begin
      send_checked(KIND_GOOD, index, good_flits[index], good_flits[index], TRUTH_CLEAN, 1'b0);
    end else if (pick < 65) begin
      send_checked(KIND_ERR, index, err_flits[index], sent_flits[index], vector_truth(index), 1'b0);
    end else if (pick < 92) begin
      send_corrupted(item, index);
    end else begin
      logic [FLIT_W-1:0] flit;
      flit = random_flit();
      send_checked(KIND_RANDOM, item, flit, flit, TRUTH_SEARCH, 1'b0);
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("flits=%d", flits));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("skip_pct=%d", skip_pct));
    void'($value$plusargs("inner_pct=%d", inner_pct));
    void'($value$plusargs("malformed_pct=%d", malformed_pct));
    void'($value$plusargs("reset_every=%d", reset_every));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("vector_dir=%s", vector_dir));
    if (max_cycles == 0) max_cycles = 20 * (flits + 2 * VECTORS) + 1000;
    rng_state = seed * 32'h9E37_79B9 + 32'h1234_5678;
    if (rng_state == 0) rng_state = 1;
    build_tables();

    // a vector file that did not load must fail the run
    $readmemh({vector_dir, "/flit_vectors.hex"}, good_flits);
    $readmemh({vector_dir, "/flit_vectors_err.hex"}, err_flits);
    $readmemh({vector_dir, "/flit_vectors_err_clean.hex"}, sent_flits);
    $readmemh({vector_dir, "/flit_vectors_err_class.hex"}, err_class);
    for (int index = 0; index < VECTORS; index++) begin
      bit missing;
      missing = $isunknown(good_flits[index]) || $isunknown(err_flits[index]);
      missing = missing || $isunknown(sent_flits[index]) || $isunknown(err_class[index]);
      if (missing || err_class[index] > 4'd2) begin
        $display("FAIL tb_fdec vector %0d missing or malformed in %s", index, vector_dir);
        $fatal(1);
      end
    end

    repeat (4) drive_idle();
    rst_n <= 1'b1;
    repeat (2) drive_idle();

    // every vector once, in order, with the correction reference checked against reedsolo
    for (int index = 0; index < VECTORS; index++) begin
      drive_between(gap_pct);
      send_checked(KIND_GOOD, index, good_flits[index], good_flits[index], TRUTH_CLEAN, 1'b0);
    end
    for (int index = 0; index < VECTORS; index++) begin
      drive_between(gap_pct);
      send_checked(KIND_ERR, index, err_flits[index], sent_flits[index], vector_truth(index), 1'b1);
    end

    // every region, one and two errors per codeword, back to back
    for (int region = 0; region < REGIONS; region++) begin
      for (int per_codeword = 1; per_codeword <= MAX_ERRORS; per_codeword++) begin
        for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
          send_region(repeat_index, region, per_codeword);
        end
      end
    end

    // random mix
    for (int item = 0; item < flits; item++) begin
      if (reset_every > 0 && item % reset_every == reset_every - 1) pulse_reset();
      drive_between(gap_pct);
      send_item(item);
    end

    repeat (FIX_LATENCY + 8) drive_idle();
    if (expected.size() != 0) fail($sformatf("%0d verdicts missing at the end", expected.size()));
    if (fix_expected.size() != 0) begin
      fail($sformatf("%0d corrections missing at the end", fix_expected.size()));
    end
    if (checked_values < 2 * VECTORS) fail("too few verdicts checked");
    if (fixes_ok == 0) fail("no flit was corrected");
    if (region_fixes != REGIONS * MAX_ERRORS * 4) fail("region sweep incomplete");

    if (errors != 0) begin
      $display("FAIL tb_fdec seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
    $display(
        "PASS tb_fdec seed %0d: %0d verdicts (%0d checked), %0d corrections (%0d checked, %0d fixed)",
        seed, verdicts, checked_values, fixes, checked_fixes, fixes_ok);
    $finish;
  end

endmodule
