// Back-to-back test of mrt_ftx and mrt_rxln through a behavioral lane channel.
module tb_lane;

  localparam int PHYS = 18;
  localparam int LANES = 16;
  localparam int WORD = 32;
  localparam int BEAT = 512;
  localparam int FLIT = 2048;
  localparam int CLK_HALF_PS = 1111;
  localparam longint WATCHDOG_CYCLES = 200_000;
  localparam int LOCK_TIMEOUT = 4000;
  localparam int STEP_TIMEOUT = 3000;
  localparam int PREFILL_BITS = 64;
  // offered in cycle t, taken at the edge ending it, on x_tx_data in cycle t+2,
  // or at 8 lanes its first word in cycle t+1
  localparam int TX_LATENCY = 2;
  localparam int TX_LATENCY_8 = 1;
  // input register of the beat's last word to the rxeb write, in rx_clk cycles
  localparam int RX_LATENCY_16 = 4;
  localparam int RX_LATENCY_8 = 2;

  // line patterns and seeds, taken from the interface specification
  localparam logic [31:0] TS_WORDS[8] = '{
      32'hB3C70F2D,
      32'h0,
      32'h5A5A0FF0,
      32'h4B4B1EE1,
      32'h78782DD2,
      32'h69693CC3,
      32'h1E1E4BB4,
      32'h0F0F5AA5
  };
  localparam logic [31:0] SKIP_WORD = 32'h8E3B55C1;
  localparam logic [31:0] SDS_WORD = 32'hD2F0961E;
  localparam logic [22:0] SEEDS[16] = '{
      23'h651715,
      23'h3462A9,
      23'h134785,
      23'h24BD72,
      23'h5E5BCE,
      23'h0760D7,
      23'h36BB4D,
      23'h5E5703,
      23'h1C22BE,
      23'h764403,
      23'h74133C,
      23'h05A8C2,
      23'h435943,
      23'h4D5E0C,
      23'h7C6BB0,
      23'h69078F
  };

  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s at %0t", what, $time);
    if (errors >= 20) begin
      $display("FAIL tb_lane: too many errors");
      $fatal(1);
    end
  endtask

  // ---------------------------------------------------------------------
  // clocks, resets, watchdog
  // ---------------------------------------------------------------------
  logic clk = 1'b0;
  logic rx_clk_own = 1'b0;
  bit rx_own_clock = 1'b0;
  wire rx_clk = rx_own_clock ? rx_clk_own : clk;
  /* verilator lint_off SYNCASYNCNET */  // the bound checkers sample the resets in disable iff
  logic rst_n = 1'b1;
  logic rx_rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */

  // Drop both resets just after time zero so every asynchronous reset sees an edge.
  // The flops hold random values until then, so the monitors start at the drop.
  bit reset_applied = 1'b0;

  initial begin
    #1ps;
    rst_n = 1'b0;
    rx_rst_n = 1'b0;
    reset_applied = 1'b1;
  end
  int rx_phase_ps;
  longint cycles = 0;

  initial forever #(CLK_HALF_PS * 1ps) clk = ~clk;

  initial begin
    if (!$value$plusargs("rxphase=%d", rx_phase_ps)) rx_phase_ps = 0;
    if (rx_phase_ps != 0) begin
      rx_own_clock = 1'b1;
      #(rx_phase_ps * 1ps);
      forever #(CLK_HALF_PS * 1ps) rx_clk_own = ~rx_clk_own;
    end
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL tb_lane: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------
  // units under test
  // ---------------------------------------------------------------------
  logic [  1:0] trn_tx_mode = 2'd0;
  logic [ 17:0] trn_tx_lanes = '0;
  logic         trn_tx_width8 = 1'b0;
  logic [ 79:0] trn_tx_map = '0;
  logic         ftx_beat_ready;
  logic [  1:0] txs_beat_kind = 2'd0;
  logic [  1:0] txs_beat_idx = 2'd0;
  logic [511:0] txs_beat_data = '0;
  logic [575:0] tx_data;
  logic [ 17:0] tx_idle;
  logic         ftx_ts_end;
  logic         ftx_data_active;

  logic [575:0] rx_data = '0;
  logic [  1:0] trn_rx_mode = 2'd0;
  logic         trn_rx_width8 = 1'b0;
  logic [ 79:0] trn_rx_map = '0;
  logic         trn_rx_test_start = 1'b0;
  logic [ 17:0] rxln_lane_locked;
  logic [ 89:0] rxln_lane_id;
  logic         rxln_test_done;
  logic [ 17:0] rxln_lane_good;
  logic [197:0] rxln_lane_errors;
  logic         rxln_deskewed;
  logic         rxln_active;
  logic         rxln_align_lost;
  logic         rxeb_wr_valid;
  logic [  2:0] rxeb_wr_tag;
  logic [511:0] rxeb_wr_data;

  mrt_ftx u_ftx (
      .clk            (clk),
      .rst_n          (rst_n),
      .trn_tx_mode    (trn_tx_mode),
      .trn_tx_lanes   (trn_tx_lanes),
      .trn_tx_width8  (trn_tx_width8),
      .trn_tx_map     (trn_tx_map),
      .ftx_beat_ready (ftx_beat_ready),
      .txs_beat_kind  (txs_beat_kind),
      .txs_beat_idx   (txs_beat_idx),
      .txs_beat_data  (txs_beat_data),
      .ftx_tx_data    (tx_data),
      .ftx_tx_idle    (tx_idle),
      .ftx_ts_end     (ftx_ts_end),
      .ftx_data_active(ftx_data_active)
  );

  mrt_rxln u_rxln (
      .clk              (clk),
      .rst_n            (rst_n),
      .rx_clk           (rx_clk),
      .rx_rst_n         (rx_rst_n),
      .rxln_rx_data     (rx_data),
      .trn_rx_mode      (trn_rx_mode),
      .trn_rx_width8    (trn_rx_width8),
      .trn_rx_map       (trn_rx_map),
      .trn_rx_test_start(trn_rx_test_start),
      .rxln_lane_locked (rxln_lane_locked),
      .rxln_lane_id     (rxln_lane_id),
      .rxln_test_done   (rxln_test_done),
      .rxln_lane_good   (rxln_lane_good),
      .rxln_lane_errors (rxln_lane_errors),
      .rxln_deskewed    (rxln_deskewed),
      .rxln_active      (rxln_active),
      .rxln_align_lost  (rxln_align_lost),
      .rxeb_wr_valid    (rxeb_wr_valid),
      .rxeb_wr_tag      (rxeb_wr_tag),
      .rxeb_wr_data     (rxeb_wr_data)
  );

  // ---------------------------------------------------------------------
  // reference models: GF(2^8), RS(128,124) and the lane scrambler
  // ---------------------------------------------------------------------
  function automatic logic [7:0] gf_mul(logic [7:0] left, logic [7:0] right);
    logic [7:0] product = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (right[bit_index]) product ^= left;
      left = {left[6:0], 1'b0} ^ (left[7] ? 8'h1D : 8'h00);
    end
    return product;
  endfunction

  logic [7:0] rs_gen[5];  // highest degree first, rs_gen[0] = 1

  function automatic void rs_make_generator();
    logic [7:0] root = 8'h01;
    logic [7:0] poly[5];
    poly = '{8'h01, 8'h00, 8'h00, 8'h00, 8'h00};
    for (int degree = 0; degree < 4; degree++) begin
      // poly *= (x + root)
      for (int index = degree + 1; index > 0; index--) begin
        poly[index] = poly[index] ^ gf_mul(poly[index-1], root);
      end
      root = gf_mul(root, 8'h02);
    end
    rs_gen = poly;
  endfunction

  // synthetic division, one symbol at a time
  function automatic logic [FLIT-1:0] rs_fill_parity(logic [FLIT-1:0] flit);
    for (int codeword = 0; codeword < 2; codeword++) begin
      logic [7:0] work[128];
      for (int symbol = 0; symbol < 128; symbol++) begin
        work[symbol] = (symbol < 124) ? flit[8*(2*symbol+codeword)+:8] : 8'h00;
      end
      for (int symbol = 0; symbol < 124; symbol++) begin
        logic [7:0] coef = work[symbol];
        if (coef != 0) begin
          for (int term = 1; term < 5; term++) begin
            work[symbol+term] ^= gf_mul(rs_gen[term], coef);
          end
        end
      end
      for (int parity = 0; parity < 4; parity++) begin
        flit[8*(248+2*parity+codeword)+:8] = work[124+parity];
      end
    end
    return flit;
  endfunction

  // {state after the word, keystream of the word}
  function automatic logic [54:0] lfsr_word(logic [22:0] state);
    logic [31:0] keystream;
    for (int step = 0; step < 32; step++) begin
      keystream[step] = state[22];
      state = {state[21:0], state[22] ^ state[17]};
    end
    return {state, keystream};
  endfunction

  // ---------------------------------------------------------------------
  // test case set-up
  // ---------------------------------------------------------------------
  string case_name;
  int    seed;
  int    flit_count;
  string vector_path;
  bit    use_vectors = 1'b0;
  int    perm               [ PHYS];  // rx lane carrying tx lane P
  bit    dead               [ PHYS];  // tx lane P does not arrive
  int    delay_bits         [ PHYS];  // per rx lane
  int    width;
  int    tx_lane_of         [LANES];  // logical -> tx physical
  int    rx_lane_of         [LANES];  // logical -> rx physical

  function automatic void shuffle_perm();
    for (int index = PHYS - 1; index > 0; index--) begin
      int other = $urandom_range(index);
      int keep = perm[index];
      perm[index] = perm[other];
      perm[other] = keep;
    end
  endfunction

  function automatic int random_offset_delay(int low, int high);
    int value;
    do value = $urandom_range(high, low); while (value % 32 == 0);
    return value;
  endfunction

  task automatic setup_case();
    for (int lane = 0; lane < PHYS; lane++) begin
      perm[lane] = lane;
      dead[lane] = 1'b0;
      delay_bits[lane] = 0;
    end
    case (case_name)
      "identity", "rxreset": ;
      "lane_cut": begin
        shuffle_perm();
        dead[$urandom_range(PHYS-1)] = 1'b1;
        for (int lane = 0; lane < PHYS; lane++) delay_bits[lane] = $urandom_range(40);
      end
      "tolerant", "from_idle": begin
        shuffle_perm();
        for (int lane = 0; lane < PHYS; lane++) delay_bits[lane] = $urandom_range(40);
      end
      "tolerant8": begin
        shuffle_perm();
        for (int lane = 0; lane < 9; lane++) dead[lane*2] = 1'b1;
        for (int lane = 0; lane < PHYS; lane++) delay_bits[lane] = $urandom_range(40);
      end
      "lost": flit_count = 4150;
      "spares": begin
        dead[5]  = 1'b1;
        dead[12] = 1'b1;
        for (int lane = 0; lane < PHYS; lane++) delay_bits[lane] = $urandom_range(40);
      end
      "reverse": begin
        for (int lane = 0; lane < PHYS; lane++) begin
          perm[lane] = PHYS - 1 - lane;
          delay_bits[lane] = $urandom_range(31);
        end
      end
      "width8", "leave8", "from_idle8", "rxreset8": begin
        shuffle_perm();
        for (int killed = 0; killed < 7;) begin
          int lane = $urandom_range(PHYS - 1);
          if (!dead[lane]) begin
            dead[lane] = 1'b1;
            killed++;
          end
        end
        for (int lane = 0; lane < PHYS; lane++) delay_bits[lane] = $urandom_range(95);
      end
      "skew": begin
        shuffle_perm();
        for (int lane = 0; lane < PHYS; lane++) delay_bits[lane] = random_offset_delay(1, 95);
        delay_bits[$urandom_range(PHYS-1)] = 1;
        delay_bits[$urandom_range(PHYS-1)] = 95;
      end
      default: begin
        $display("FAIL tb_lane: unknown case %s", case_name);
        $fatal(1);
      end
    endcase
  endtask

  // ---------------------------------------------------------------------
  // lane channel: per rx lane a bit queue with its own delay
  // ---------------------------------------------------------------------
  bit lane_bits[PHYS][$];
  bit channel_on = 1'b0;

  // In the tolerant cases every skip set and SDS reaches the receiver with
  // one bit flipped on up to 4 of 16 (2 of 8) logical lanes.
  bit corrupt_patterns = 1'b0;
  int patterns_corrupted = 0;

  function automatic int pattern_lanes(logic [31:0] pattern);
    int count = 0;
    for (int logical = 0; logical < width; logical++) begin
      if (tx_data[WORD*tx_lane_of[logical]+:WORD] === pattern) count++;
    end
    return count;
  endfunction

  always @(negedge clk) begin
    if (channel_on) begin
      automatic logic [PHYS*WORD-1:0] flips = '0;
      automatic int skip_lanes = pattern_lanes(SKIP_WORD);
      automatic int sds_lanes = pattern_lanes(SDS_WORD);
      if (corrupt_patterns && width != 0 && (skip_lanes == width || sds_lanes == width)) begin
        automatic int bad_lanes = $urandom_range((width == 16) ? 4 : 2, 1);
        for (int picked = 0; picked < bad_lanes;) begin
          automatic int tx_lane = tx_lane_of[$urandom_range(width-1)];
          if (flips[WORD*tx_lane+:WORD] == '0) begin
            flips[WORD*tx_lane+$urandom_range(WORD-1)] = 1'b1;
            picked++;
          end
        end
        patterns_corrupted++;
      end
      for (int tx_lane = 0; tx_lane < PHYS; tx_lane++) begin
        automatic int rx_lane = perm[tx_lane];
        for (int bit_index = 0; bit_index < WORD; bit_index++) begin
          automatic
          bit
          value = dead[tx_lane] ? 1'($urandom) :
              tx_data[WORD*tx_lane+bit_index] ^ flips[WORD*tx_lane+bit_index];
          lane_bits[rx_lane].push_back(value);
        end
      end
    end
  end

  always @(negedge rx_clk) begin
    if (channel_on) begin
      for (int rx_lane = 0; rx_lane < PHYS; rx_lane++) begin
        for (int bit_index = 0; bit_index < WORD; bit_index++) begin
          if (lane_bits[rx_lane].size() == 0) begin
            fail($sformatf("channel underflow on rx lane %0d", rx_lane));
            rx_data[WORD*rx_lane+bit_index] = 1'b0;
          end else begin
            rx_data[WORD*rx_lane+bit_index] = lane_bits[rx_lane].pop_front();
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // transmit beat source (stands in for mrt_txs)
  // ---------------------------------------------------------------------
  typedef struct {
    bit              skip;
    logic [1:0]      idx;
    logic [BEAT-1:0] sent;
    logic [BEAT-1:0] data;
    longint          taken;
  } beat_t;

  beat_t source_queue[$];
  beat_t expect_rx[$];
  beat_t expect_tx[$];
  bit    source_on = 1'b0;
  int    flits_queued = 0;

  function automatic void queue_skip();
    beat_t item;
    item.skip = 1'b1;
    item.idx  = 2'd0;
    item.sent = '0;
    item.data = '0;
    source_queue.push_back(item);
  endfunction

  // parity bytes go in as garbage (or zero for vectors) and are expected as the reference
  function automatic void queue_flit(logic [FLIT-1:0] flit, logic [63:0] parity);
    logic [FLIT-1:0] expected = flit;
    expected[FLIT-1-:64] = parity;
    for (int beat = 0; beat < 4; beat++) begin
      beat_t item;
      item.skip = 1'b0;
      item.idx  = 2'(beat);
      item.sent = flit[BEAT*beat+:BEAT];
      item.data = expected[BEAT*beat+:BEAT];
      source_queue.push_back(item);
    end
    flits_queued++;
  endfunction

  always @(negedge clk) begin
    txs_beat_kind = 2'd0;
    txs_beat_idx  = 2'($urandom);
    txs_beat_data = {16{$urandom}};
    if (source_on && ftx_beat_ready) begin
      beat_t item;
      if (source_queue.size() == 0) queue_skip();
      item = source_queue.pop_front();
      txs_beat_kind = item.skip ? 2'd2 : 2'd1;
      txs_beat_idx = item.idx;
      if (!item.skip) txs_beat_data = item.sent;
      item.taken = cycles;
      expect_rx.push_back(item);
      expect_tx.push_back(item);
    end
  end

  // At 8 lanes every beat is taken in an even cycle of the RAM phase, so all
  // of them in cycles of one parity.
  int ready_parity = -1;

  always @(negedge clk) begin
    if (reset_applied && ftx_beat_ready === 1'b1 && trn_tx_width8) begin
      if (ready_parity < 0) ready_parity = int'(cycles % 2);
      else if (int'(cycles % 2) != ready_parity)
        fail("8-lane beat taken in the other RAM phase than the first one");
    end
  end

  // ---------------------------------------------------------------------
  // receive beat monitor
  // ---------------------------------------------------------------------
  int rx_flit_beats = 0;
  int rx_skips = 0;

  // With one clock, a word on the wire in cycle c is on rxln_rx_data in cycle
  // c + 2 + ceil(D / 32) for a lane delayed by D bits, because of the channel
  // prefill, and the input register takes it at the end of that cycle. Beat 0
  // is complete once the latest used lane has it.
  int rx_latency = -1;

  function automatic int tx_latency_now();
    return (width == 8) ? TX_LATENCY_8 : TX_LATENCY;
  endfunction

  task automatic check_rx_latency(longint taken);
    int channel_words = 0;
    int expected;
    for (int logical = 0; logical < width; logical++) begin
      int words = 2 + (delay_bits[rx_lane_of[logical]] + 31) / 32;
      if (words > channel_words) channel_words = words;
    end
    expected = tx_latency_now() + channel_words + 1 + ((width == 8) ? RX_LATENCY_8 + 1 : RX_LATENCY_16);
    rx_latency = int'(cycles - taken) - tx_latency_now() - channel_words - 1 - ((width == 8) ? 1 : 0);
    if (cycles - taken != longint'(expected))
      fail($sformatf(
           "beat 0 written %0d cycles after it was offered, expected %0d", cycles - taken, expected
           ));
  endtask

  always @(negedge rx_clk) begin
    if (rxeb_wr_valid && reset_applied) begin
      if (expect_rx.size() == 0) begin
        fail("rxeb write with nothing sent");
      end else begin
        automatic beat_t expected = expect_rx.pop_front();
        if (expected.skip) begin
          if (rxeb_wr_tag !== 3'b100) fail($sformatf("rx tag %b, expected skip", rxeb_wr_tag));
          rx_skips++;
        end else begin
          if (rxeb_wr_tag !== {1'b0, expected.idx})
            fail($sformatf("rx tag %b, expected beat %0d", rxeb_wr_tag, expected.idx));
          if (rx_phase_ps == 0 && expected.idx == 2'd0) check_rx_latency(expected.taken);
          if (rxeb_wr_data !== expected.data)
            fail($sformatf(
                 "rx beat %0d data\n  got %h\n  exp %h", expected.idx, rxeb_wr_data, expected.data
                 ));
          rx_flit_beats++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // transmit wire monitor: training sets, SDS, descrambled beats
  // ---------------------------------------------------------------------
  typedef enum int {
    WIRE_OFF,
    WIRE_QUIET,
    WIRE_TRAIN,
    WIRE_SDS2,
    WIRE_DATA
  } wire_state_t;

  wire_state_t        wire_state = WIRE_OFF;
  int                 ts_pos                [ PHYS];
  bit                 wire_half = 1'b0;
  logic        [22:0] wire_lfsr             [LANES];
  beat_t              wire_beat;
  int                 wire_flit_beats = 0;
  int                 wire_sds_seen = 0;
  int                 tx_latency = -1;
  bit                 wire_was_idle = 1'b0;
  int                 wire_starts = 0;
  int                 wire_sds_from_idle = 0;
  int                 start_parity = -1;

  function automatic logic [31:0] ts_expected(int pos, int lane);
    if (pos == 1) return {16'hC35A, ~8'(lane), 8'(lane)};
    return TS_WORDS[pos];
  endfunction

  function automatic bit mapped_all(logic [31:0] pattern);
    for (int logical = 0; logical < width; logical++) begin
      if (tx_data[WORD*tx_lane_of[logical]+:WORD] !== pattern) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    automatic bit from_idle = wire_was_idle;

    // The lanes leave idle only in odd cycles of the RAM phase, which runs
    // free from the core reset, so every start out of idle reaches the wire
    // in cycles of one parity. The first start sets that parity.
    if (reset_applied && rst_n) begin
      if (from_idle && tx_idle !== '1) begin
        wire_starts++;
        if (start_parity < 0) start_parity = int'(cycles % 2);
        else if (int'(cycles % 2) != start_parity)
          fail("tx lanes leave idle in the other RAM phase than the first start");
      end
      wire_was_idle = (tx_idle === '1);
    end

    // idle lanes
    for (int lane = 0; lane < PHYS; lane++) begin
      if (tx_idle[lane] && tx_data[WORD*lane+:WORD] !== '0)
        fail($sformatf("idle tx lane %0d carries data", lane));
      if (tx_idle[lane]) ts_pos[lane] = -1;
    end

    case (wire_state)
      WIRE_OFF: begin
        if (tx_idle !== '1) begin
          wire_state = WIRE_TRAIN;
        end
      end
      WIRE_QUIET: begin
        if (tx_idle === '1) begin
          wire_state = WIRE_OFF;
        end
      end
      default: ;
    endcase

    if (wire_state == WIRE_TRAIN) begin
      automatic bit set_end = 1'b0;
      if (trn_tx_mode == 2'd2 && mapped_all(SDS_WORD)) begin
        for (int logical = 0; logical < width; logical++) begin
          automatic int pos = ts_pos[tx_lane_of[logical]];
          if (pos != 0 && !(from_idle && pos < 0))
            fail($sformatf("SDS on tx lane %0d inside a training set", tx_lane_of[logical]));
        end
        wire_sds_seen++;
        if (from_idle) wire_sds_from_idle++;
        for (int logical = 0; logical < LANES; logical++) wire_lfsr[logical] = SEEDS[logical];
        wire_state = (width == 8) ? WIRE_SDS2 : WIRE_DATA;
        wire_half  = 1'b0;
        if (ftx_ts_end) fail("ftx_ts_end with the SDS");
      end else begin
        for (int lane = 0; lane < PHYS; lane++) begin
          if (!tx_idle[lane]) begin
            automatic logic [31:0] word = tx_data[WORD*lane+:WORD];
            if (ts_pos[lane] < 0) begin
              if (word !== TS_WORDS[0])
                fail($sformatf("tx lane %0d training starts with %h", lane, word));
              ts_pos[lane] = 1;
            end else begin
              if (word !== ts_expected(ts_pos[lane], lane))
                fail($sformatf("tx lane %0d TS word %0d is %h", lane, ts_pos[lane], word));
              if (ts_pos[lane] == 7) set_end = 1'b1;
              ts_pos[lane] = (ts_pos[lane] + 1) % 8;
            end
          end
        end
        if (ftx_ts_end !== set_end)
          fail($sformatf("ftx_ts_end %b, expected %b", ftx_ts_end, set_end));
      end
    end else if (wire_state == WIRE_SDS2) begin
      if (!mapped_all(SDS_WORD)) fail("second SDS word missing at 8 lanes");
      wire_state = WIRE_DATA;
    end else if (wire_state == WIRE_DATA) begin
      automatic int first_lane = (width == 8 && wire_half) ? 8 : 0;
      if (!wire_half) begin
        if (expect_tx.size() == 0) begin
          fail("tx word with nothing sent");
          wire_beat.skip = 1'b1;
        end else begin
          wire_beat  = expect_tx.pop_front();
          tx_latency = int'(cycles - wire_beat.taken);
          if (tx_latency != tx_latency_now())
            fail($sformatf("beat on the wire %0d cycles after it was offered", tx_latency));
        end
      end
      if (wire_beat.skip) begin
        if (!mapped_all(SKIP_WORD)) fail("skip set not on every tx lane");
      end else begin
        for (int logical = 0; logical < width; logical++) begin
          automatic int beat_lane = first_lane + logical;
          automatic logic [31:0] word = tx_data[WORD*tx_lane_of[logical]+:WORD];
          automatic logic [31:0] keystream;
          automatic logic [31:0] plain;
          {wire_lfsr[beat_lane], keystream} = lfsr_word(wire_lfsr[beat_lane]);
          plain = word ^ keystream;
          if (plain !== wire_beat.data[WORD*beat_lane+:WORD])
            fail($sformatf(
                 "tx beat %0d lane %0d: descrambled %h expected %h",
                 wire_beat.idx,
                 beat_lane,
                 plain,
                 wire_beat.data[WORD*beat_lane+:WORD]
                 ));
        end
        if (width == 16 || wire_half) wire_flit_beats++;
      end
      if (width == 8) wire_half = !wire_half;
      if (!ftx_data_active) fail("ftx_data_active low during data");
    end
  end

  // ---------------------------------------------------------------------
  // flit sources
  // ---------------------------------------------------------------------
  function automatic logic [FLIT-1:0] random_flit();
    logic [FLIT-1:0] flit;
    for (int word = 0; word < FLIT / 32; word++) flit[32*word+:32] = $urandom;
    return flit;
  endfunction

  function automatic bit open_first(string name, output int handle, output string found);
    string prefixes[4] = '{"", "../", "../../", "../../../"};
    foreach (prefixes[index]) begin
      handle = $fopen({prefixes[index], name}, "r");
      if (handle != 0) begin
        found = {prefixes[index], name};
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Every tenth flit carries a beat 1 that is a skip set on the wire, which the
  // receiver must take as data because it is not at a flit boundary. The
  // queue is built before the SDS, so the scrambler state can be followed here.
  task automatic queue_random_flits();
    logic [22:0] lfsr[LANES];
    for (int lane = 0; lane < LANES; lane++) lfsr[lane] = SEEDS[lane];
    for (int count = 0; count < 3; count++) queue_skip();
    for (int flit_index = 0; flit_index < flit_count; flit_index++) begin
      logic [FLIT-1:0] flit = random_flit();
      logic [FLIT-1:0] coded;
      int gap = (case_name == "lost") ? 9 : $urandom_range(9);
      if (gap < 2) for (int count = 0; count <= gap; count++) queue_skip();
      for (int beat = 0; beat < 4; beat++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic [31:0] keystream;
          {lfsr[lane], keystream} = lfsr_word(lfsr[lane]);
          if (beat == 1 && flit_index % 10 == 5 && !corrupt_patterns)
            flit[BEAT*beat+WORD*lane+:WORD] = SKIP_WORD ^ keystream;
        end
      end
      coded = rs_fill_parity(flit);
      queue_flit(flit, coded[FLIT-1-:64]);
    end
  endtask

  task automatic queue_vector_flits();
    int    handle;
    string found;
    string line;
    int    loaded = 0;
    int    reference_mismatch = 0;
    if (!open_first(vector_path, handle, found)) begin
      fail($sformatf("cannot open %s", vector_path));
      return;
    end
    queue_skip();
    while ($fgets(
        line, handle
    ) != 0) begin
      logic [FLIT-1:0] flit;
      logic [FLIT-1:0] zeroed;
      if (line.len() < 512 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", flit) != 1) begin
        fail("unreadable vector line");
        continue;
      end
      zeroed = flit;
      zeroed[FLIT-1-:64] = '0;
      if (rs_fill_parity(zeroed) !== flit) reference_mismatch++;
      queue_flit(zeroed, flit[FLIT-1-:64]);
      if (loaded % 3 == 0) queue_skip();
      loaded++;
    end
    $fclose(handle);
    $display("vectors: %0d flits from %s", loaded, found);
    if (loaded == 0) fail("no flits in the vector file");
    if (reference_mismatch != 0)
      fail($sformatf("testbench RS reference disagrees with %0d vectors", reference_mismatch));
  endtask

  // seed table of the testbench against the one in the interface specification
  task automatic check_seed_table();
    int    handle;
    string found;
    string line;
    int    seen = 0;
    if (!open_first("doc/interface.rst", handle, found)) begin
      fail("cannot open doc/interface.rst for the seed table");
      return;
    end
    while ($fgets(
        line, handle
    ) != 0) begin
      int lane [4];
      int value[4];
      if ($sscanf(
              line,
              "%d 0x%h %d 0x%h %d 0x%h %d 0x%h",
              lane[0],
              value[0],
              lane[1],
              value[1],
              lane[2],
              value[2],
              lane[3],
              value[3]
          ) == 8) begin
        for (int column = 0; column < 4; column++) begin
          if (lane[column] < 0 || lane[column] >= LANES) begin
            fail($sformatf("seed table lane %0d", lane[column]));
          end else begin
            if (23'(value[column]) !== SEEDS[lane[column]])
              fail($sformatf(
                   "seed of lane %0d: spec %h, testbench %h",
                   lane[column],
                   value[column],
                   SEEDS[lane[column]]
                   ));
            seen++;
          end
        end
      end
    end
    $fclose(handle);
    if (seen != LANES) fail($sformatf("found %0d seeds in the specification", seen));
  endtask

  // ---------------------------------------------------------------------
  // sequence
  // ---------------------------------------------------------------------
  task automatic wait_for(input string what, ref logic signal_value, input int limit);
    int waited = 0;
    while (signal_value !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("timeout waiting for %s", what));
        $display("FAIL tb_lane %s", case_name);
        $fatal(1);
      end
    end
  endtask

  bit [PHYS-1:0] live_rx = '0;
  int            link_ups = 0;
  bit            sds_from_idle = 1'b0;

  // training sets on all lanes both ways until every live lane is locked
  task automatic train_all_lanes();
    int waited = 0;
    trn_tx_lanes  = '1;
    trn_tx_width8 = 1'b0;
    trn_rx_width8 = 1'b0;
    trn_tx_mode   = 2'd1;
    trn_rx_mode   = 2'd1;
    while ((rxln_lane_locked & live_rx) !== live_rx) begin
      @(negedge clk);
      if (++waited > LOCK_TIMEOUT) begin
        fail($sformatf("lanes locked %b, expected %b", rxln_lane_locked, live_rx));
        $display("FAIL tb_lane %s", case_name);
        $fatal(1);
      end
    end
    $display("all live lanes locked after %0d cycles", waited);
  endtask

  task automatic pulse_test_start();
    trn_rx_test_start = 1'b1;
    @(negedge clk);
    trn_rx_test_start = 1'b0;
  endtask

  // results of a clean window: live lanes good without errors, dead lanes failed
  task automatic check_lane_results(input string label);
    if (rxln_lane_good !== live_rx)
      fail($sformatf("%s: good lanes %b, expected %b", label, rxln_lane_good, live_rx));
    for (int rx_lane = 0; rx_lane < PHYS; rx_lane++) begin
      automatic int count = int'(rxln_lane_errors[11*rx_lane+:11]);
      if (live_rx[rx_lane] && count != 0)
        fail($sformatf("%s: rx lane %0d shows %0d word errors", label, rx_lane, count));
      if (!live_rx[rx_lane] && count <= 2)
        fail($sformatf("%s: dead rx lane %0d shows only %0d word errors", label, rx_lane, count));
    end
  endtask

  // start to done of the last full lane test, in clk cycles
  int test_cycles = 0;

  // training as mrt_trn would run it, from the receiver's own results
  task automatic link_up();
    bit [PHYS-1:0] good_tx = '0;
    int            good_count = 0;
    longint        started;

    train_all_lanes();
    repeat (20) @(negedge clk);
    for (int tx_lane = 0; tx_lane < PHYS; tx_lane++) begin
      automatic int rx_lane = perm[tx_lane];
      if (!dead[tx_lane] && rxln_lane_id[5*rx_lane+:5] !== 5'(tx_lane))
        fail($sformatf(
             "rx lane %0d reads id %0d, expected %0d", rx_lane, rxln_lane_id[5*rx_lane+:5], tx_lane
             ));
    end

    started = cycles;
    pulse_test_start();
    wait_for("lane test done", rxln_test_done, STEP_TIMEOUT);
    test_cycles = int'(cycles - started);
    check_lane_results("lane test");

    for (int rx_lane = 0; rx_lane < PHYS; rx_lane++) begin
      if (rxln_lane_good[rx_lane]) good_tx[rxln_lane_id[5*rx_lane+:5]] = 1'b1;
    end
    for (int tx_lane = 0; tx_lane < PHYS; tx_lane++) good_count += good_tx[tx_lane];
    width = (good_count >= 16) ? 16 : 8;
    if ((case_name == "width8" || case_name == "leave8" || case_name == "rxreset8") && width != 8)
      fail($sformatf("%s case did not end at 8 lanes", case_name));
    for (int logical = 0, tx_lane = 0; logical < width; tx_lane++) begin
      if (good_tx[tx_lane]) begin
        tx_lane_of[logical] = tx_lane;
        rx_lane_of[logical] = perm[tx_lane];
        logical++;
      end
    end
    trn_tx_lanes = '0;
    trn_tx_map   = '0;
    trn_rx_map   = '0;
    for (int logical = 0; logical < width; logical++) begin
      trn_tx_lanes[tx_lane_of[logical]] = 1'b1;
      trn_tx_map[5*logical+:5] = 5'(tx_lane_of[logical]);
      trn_rx_map[5*logical+:5] = 5'(rx_lane_of[logical]);
    end
    trn_tx_width8 = (width == 8);
    trn_rx_width8 = (width == 8);
    $display("width %0d, tx lanes %b", width, trn_tx_lanes);

    trn_rx_mode = 2'd2;
    wait_for("rxln_deskewed", rxln_deskewed, STEP_TIMEOUT);
    if (rxln_align_lost) fail("rxln_align_lost set while deskewing");
    repeat ($urandom_range(30)) @(negedge clk);
    if (sds_from_idle) begin
      // The training sets stop and the SDS starts from idle. Link-ups take
      // turns in the cycle parity of the change, so that one of them changes
      // the mode in an even cycle of the RAM phase.
      trn_tx_mode = 2'd0;
      repeat (4 + $urandom_range(20)) @(negedge clk);
      if (int'(cycles % 2) != link_ups % 2) @(negedge clk);
    end
    source_on   = 1'b1;
    trn_tx_mode = 2'd2;
    wait_for("ftx_data_active", ftx_data_active, STEP_TIMEOUT);
    wait_for("rxln_active", rxln_active, STEP_TIMEOUT);
    link_ups++;
  endtask

  task automatic wait_traffic();
    int waited = 0;
    while (rx_flit_beats < 4 * flits_queued) begin
      @(negedge clk);
      if (++waited > 20 * 4 * flits_queued + 1000) begin
        fail($sformatf("only %0d of %0d flit beats received", rx_flit_beats, 4 * flits_queued));
        break;
      end
    end
    repeat (10) @(negedge clk);
    if (wire_flit_beats != rx_flit_beats)
      fail($sformatf(
           "%0d flit beats checked on the wire, %0d received", wire_flit_beats, rx_flit_beats));
    foreach (expect_rx[index]) if (!expect_rx[index].skip) fail("flit beat never received");
  endtask

  // fresh traffic and scoreboards, then the hop trains again
  task automatic retrain_with_new_traffic();
    expect_rx.delete();
    expect_tx.delete();
    source_queue.delete();
    flits_queued    = 0;
    rx_flit_beats   = 0;
    wire_flit_beats = 0;
    queue_random_flits();
    link_up();
    wait_traffic();
  endtask

  // rising edge of a receive reset on which the clk side was cleared
  int rx_reset_edges = 0;
  int clk_side_cleared = -1;

  always @(posedge clk) rx_reset_edges = rx_rst_n ? 0 : rx_reset_edges + 1;

  always @(negedge u_rxln.u_cross.cross_core_rst_n) begin
    if (rst_n && !rx_rst_n) clk_side_cleared = rx_reset_edges;
  end

  // Receiver reset in mid-traffic at a random point of the clk cycle, then the
  // hop trains again. The clk side is cleared at one of the next three rising
  // edges of clk.
  task automatic rx_reset_and_retrain();
    int offset_ps;
    @(posedge clk);
    offset_ps = $urandom_range(2 * CLK_HALF_PS - 1, 1);
    #(offset_ps * 1ps);
    rx_rst_n = 1'b0;
    clk_side_cleared = -1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    $display("receive reset %0d ps after a rising edge of clk at %0d lanes, clk side cleared on rising edge %0d",
             offset_ps, width, clk_side_cleared);
    if (clk_side_cleared < 1 || clk_side_cleared > 3)
      fail($sformatf("clk side cleared on rising edge %0d of the receive reset", clk_side_cleared));
    if (!rxln_align_lost || rxln_active) fail("front end reset not reported");
    repeat (2) @(negedge clk);
    rx_rst_n = 1'b1;
    repeat (20) @(negedge clk);
    if (!rxln_align_lost) fail("rxln_align_lost dropped while still in data mode");

    trn_tx_mode = 2'd0;
    trn_rx_mode = 2'd0;
    wire_state  = WIRE_QUIET;
    repeat (10) @(negedge clk);
    source_on = 1'b0;
    if (rxln_align_lost) fail("rxln_align_lost still set outside data mode");
    if (wire_state != WIRE_OFF) fail("transmitter not idle in mode 0");
    retrain_with_new_traffic();
  endtask

  // Receive side leaves data mode in mid-traffic, then the hop trains again. The
  // transmitter keeps sending until the receiver has stopped, so every beat still
  // written belongs to the flit in progress. The drop point moves over the eight word
  // times of a flit at 8 lanes, counted from a write of beat 0.
  task automatic leave_and_retrain(input int offset);
    int last_idx = -1;
    for (int count = 0; count < 20; count++) begin
      logic [FLIT-1:0] flit = random_flit();
      logic [FLIT-1:0] coded = rs_fill_parity(flit);
      queue_flit(flit, coded[FLIT-1-:64]);
    end
    while (!(rxeb_wr_valid === 1'b1 && rxeb_wr_tag === 3'b000)) @(negedge rx_clk);
    repeat (offset) @(negedge rx_clk);
    trn_rx_mode = 2'd0;
    repeat (40) begin
      @(negedge rx_clk);
      if (rxeb_wr_valid === 1'b1 && !rxeb_wr_tag[2]) last_idx = int'(rxeb_wr_tag[1:0]);
    end
    if (rxln_active || rxln_deskewed) fail("receiver still active outside data mode");
    $display("left data mode at offset %0d, last beat written %0d", offset, last_idx);

    trn_tx_mode = 2'd0;
    wire_state  = WIRE_QUIET;
    repeat (10) @(negedge clk);
    source_on = 1'b0;
    if (wire_state != WIRE_OFF) fail("transmitter not idle in mode 0");
    retrain_with_new_traffic();
  endtask

  // Both sides go back to mode 0 after the traffic, then the hop trains again.
  // The receiver stops first, so the skip sets it still writes are expected.
  task automatic idle_and_retrain();
    trn_rx_mode = 2'd0;
    repeat (40) @(negedge rx_clk);
    if (rxln_active || rxln_deskewed) fail("receiver still active outside data mode");
    trn_tx_mode = 2'd0;
    wire_state  = WIRE_QUIET;
    repeat (10) @(negedge clk);
    source_on = 1'b0;
    if (wire_state != WIRE_OFF) fail("transmitter not idle in mode 0");
    retrain_with_new_traffic();
  endtask

  // A lane test is cut short by leaving train mode, and the next one starts
  // `early` cycles before the done of the cut window would reach clk. Both
  // crossings are still busy with the old window then, and the new test must
  // still wait for a full window of its own and report clean lanes.
  localparam int WINDOW_WORDS = 1024;
  localparam int CUT_AFTER = 200;
  localparam int CUT_LENGTH = 100;

  int     cut_rounds = 0;
  int     cut_ends_late = 0;
  longint restart_at = -1;  // cycle of the new start, -1 outside a restart
  bit     cut_end_seen = 1'b0;

  // The cut window ends in rx_clk after the new start was issued, which is
  // the case the sweep is after. The new window ends a full window later.
  always @(posedge rx_clk) begin
    if (restart_at >= 0 && cycles - restart_at < WINDOW_WORDS / 2 &&
        u_rxln.rxln_window_end_q === 1'b1)
      cut_end_seen = 1'b1;
  end

  task automatic cut_and_restart(input int early);
    automatic string label = $sformatf("restart %0d cycles early", early);
    longint old_start;
    longint new_start;
    int taken;

    train_all_lanes();
    old_start = cycles;
    pulse_test_start();
    repeat (CUT_AFTER) @(negedge clk);
    trn_rx_mode = 2'd0;
    trn_tx_mode = 2'd0;
    wire_state  = WIRE_QUIET;
    repeat (CUT_LENGTH) @(negedge clk);
    if (wire_state != WIRE_OFF) fail($sformatf("%s: transmitter not idle in mode 0", label));
    train_all_lanes();
    if (cycles + 20 > old_start + longint'(test_cycles - early))
      fail($sformatf("%s: lanes locked too late for the restart", label));
    while (cycles < old_start + longint'(test_cycles - early)) @(negedge clk);

    new_start = cycles;
    cut_end_seen = 1'b0;
    restart_at = new_start;
    pulse_test_start();
    wait_for("lane test done", rxln_test_done, STEP_TIMEOUT);
    restart_at = -1;
    taken = int'(cycles - new_start);
    if (cut_end_seen) cut_ends_late++;
    $display("%s: done %0d cycles after the start%s", label, taken,
             cut_end_seen ? ", cut window ended after it" : "");
    if (taken < WINDOW_WORDS)
      fail($sformatf("%s: done %0d cycles after the start, a window is %0d words", label, taken,
                     WINDOW_WORDS));
    check_lane_results(label);
    cut_rounds++;
  endtask

  // rxln_align_lost must rise once 16,384 beats have passed without a skip set
  int beats_since_skip = 0;
  bit lost_checked = 1'b0;

  always @(negedge rx_clk) begin
    if (rxeb_wr_valid && reset_applied)
      beats_since_skip = (rxeb_wr_tag[2]) ? 0 : beats_since_skip + 1;
  end

  always @(negedge clk) begin
    if (rxln_active && rxln_align_lost && !lost_checked) begin
      lost_checked = 1'b1;
      if (case_name != "lost")
        fail($sformatf("rxln_align_lost after %0d beats without skip", beats_since_skip));
      else if (beats_since_skip < 16384 - 4 || beats_since_skip > 16384 + 24)
        fail($sformatf("rxln_align_lost after %0d beats, expected 16384", beats_since_skip));
      else $display("rxln_align_lost after %0d beats without skip", beats_since_skip);
    end
  end

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "identity";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("flits=%d", flit_count)) flit_count = 300;
    use_vectors = $value$plusargs("vectors=%s", vector_path);
    void'($urandom(seed));

    rs_make_generator();
    check_seed_table();
    setup_case();
    corrupt_patterns = (case_name == "tolerant" || case_name == "tolerant8");
    sds_from_idle = (case_name == "from_idle" || case_name == "from_idle8");

    for (int tx_lane = 0; tx_lane < PHYS; tx_lane++) begin
      ts_pos[tx_lane] = -1;
      if (!dead[tx_lane]) live_rx[perm[tx_lane]] = 1'b1;
      for (int count = 0; count < PREFILL_BITS + delay_bits[perm[tx_lane]]; count++)
      lane_bits[perm[tx_lane]].push_back(1'b0);
    end
    $display("case %s seed %0d rx phase %0d ps", case_name, seed, rx_phase_ps);
    for (int tx_lane = 0; tx_lane < PHYS; tx_lane++)
    $display(
        "  tx lane %2d -> rx lane %2d delay %2d bits%s",
        tx_lane,
        perm[tx_lane],
        delay_bits[perm[tx_lane]],
        dead[tx_lane] ? " dead" : ""
    );

    // Open the channel only once clk runs. rx_clk is a net whose random start
    // value can make a falling edge at time zero, and that edge would pop a
    // word that was never pushed and shorten every lane by one word.
    @(posedge clk);
    channel_on = 1'b1;
    repeat (5) @(negedge clk);
    if (tx_idle !== '1 || tx_data !== '0) fail("transmitter not idle in reset");
    if (rxln_active || rxeb_wr_valid) fail("receiver active in reset");
    rst_n    = 1'b1;
    rx_rst_n = 1'b1;
    repeat (5) @(negedge clk);

    if (use_vectors) queue_vector_flits();
    else queue_random_flits();
    link_up();
    // the receive reset cases stop half way through the traffic
    if (case_name == "rxreset" || case_name == "rxreset8") begin
      wait (rx_flit_beats >= 2 * flits_queued);
    end else begin
      wait_traffic();
    end

    if (case_name == "lost") begin
      if (!lost_checked) fail("rxln_align_lost never rose");
    end else begin
      if (!rxln_active || rxln_align_lost) fail("receiver left the active state");
      if (rx_skips == 0) fail("no skip beat received");
      if (case_name == "rxreset" || case_name == "rxreset8") rx_reset_and_retrain();
      if (case_name == "leave8")
        for (int offset = 0; offset < 8; offset++) leave_and_retrain(offset);
      if (sds_from_idle) repeat (3) idle_and_retrain();
      if (case_name == "lane_cut") begin
        trn_rx_mode = 2'd0;
        repeat (40) @(negedge rx_clk);
        trn_tx_mode = 2'd0;
        wire_state  = WIRE_QUIET;
        repeat (10) @(negedge clk);
        source_on = 1'b0;
        for (int early = 0; early < 32; early++) cut_and_restart(early);
        if (cut_ends_late == 0) fail("no cut window ended after the new start");
        $display("%0d restarts, %0d with the cut window ending after the new start", cut_rounds,
                 cut_ends_late);
        retrain_with_new_traffic();
      end
    end
    if (corrupt_patterns && patterns_corrupted < 50)
      fail($sformatf("only %0d skip sets and SDS corrupted", patterns_corrupted));
    if (wire_sds_seen != link_ups) fail($sformatf("%0d SDS seen on the wire", wire_sds_seen));
    if (sds_from_idle && wire_sds_from_idle != link_ups)
      fail($sformatf("%0d of %0d SDS started from idle", wire_sds_from_idle, link_ups));
    $display("%0d starts out of idle on the wire, %0d of them an SDS", wire_starts,
             wire_sds_from_idle);

    if (errors == 0) begin
      automatic string rx_text = (rx_latency < 0) ? "not measured" : $sformatf("%0d", rx_latency);
      $display("PASS tb_lane %s: %0d link-ups, %0d flits, %0d skip beats, latency tx %0d rx %s",
               case_name, link_ups, flits_queued, rx_skips, tx_latency, rx_text);
      $finish;
    end else begin
      $display("FAIL tb_lane %s", case_name);
      $fatal(1);
    end
  end

endmodule
