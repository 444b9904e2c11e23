// Two behavioral neighbors back to back, and the reference functions against stored vectors.
`timescale 1ns / 1fs
module tb_phy_self;
  import tb_pkg::*;

  localparam string VECTOR_DIR = "dv/tests/cases";
  localparam int WIRE_FLITS = 256;

  // random payload flits, checked in order at the partner
  /* verilator lint_off DECLFILENAME */  // helper class used only here
  class tb_self_link extends tb_nbr_link_base;
    bit [2047:0] sent[$];
    bit [2047:0] first_sent[$];
    tb_self_link peer;
    /* verilator lint_off UNUSEDSIGNAL */  // read through inout arguments
    bit [63:0] rng;
    /* verilator lint_on UNUSEDSIGNAL */
    int checked;
    int lost;
    int mismatches;

    function new(string name, int seed);
      super.new(name);
      rng = prng_seed(seed, name);
      checked = 0;
      lost = 0;
      mismatches = 0;
    endfunction

    virtual function bit [2047:0] next_tx_flit();
      bit [2047:0] flit;
      for (int i = 0; i < 64; i++) flit[32*i+:32] = prng(rng);
      flit = flit_set_crc(flit);
      sent.push_back(flit);
      if (first_sent.size() < WIRE_FLITS) first_sent.push_back(flit);
      tx_count++;
      return flit;
    endfunction

    // a bad flit stands for the oldest one sent, a good one may follow flits lost in a retrain
    virtual function void rx_flit(bit [2047:0] flit, bit good);
      int found;
      super.rx_flit(flit, good);
      if (!good) begin
        if (peer.sent.size() > 0) void'(peer.sent.pop_front());
        return;
      end
      found = -1;
      for (int i = 0; i < peer.sent.size() && found < 0; i++)
      if (peer.sent[i][1983:0] == flit[1983:0]) found = i;
      if (found < 0) begin
        mismatches++;
        if (mismatches <= 4)
          $display("ERROR %s: received flit %h... was never sent", name, flit[63:0]);
        return;
      end
      lost += found;
      repeat (found + 1) void'(peer.sent.pop_front());
      checked++;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  `include "tb_self_pair.svh"

  int errors = 0;
  longint cycles;
  int seed;
  int flits;
  int expect_width;
  int timeout_cycles;
  bit allow_bad;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR %s", what);
    end
  endtask

  task automatic finish();
    if (errors == 0) begin
      $display("PASS tb_phy_self");
      $finish;
    end else begin
      $display("FAIL tb_phy_self: %0d errors", errors);
      $fatal(1);
    end
  endtask

  initial cycles = 0;
  always @(posedge clk1) begin
    cycles <= cycles + 1;
    if (cycles > longint'(timeout_cycles)) begin
      $display("FAIL tb_phy_self: watchdog after %0d cycles, states %0d and %0d", cycles,
               u_n1.state, u_n2.state);
      $fatal(1);
    end
  end

  // reference functions against the stored vectors
  task automatic check_vectors();
    bit [2047:0] good[64];
    bit [2047:0] received[64];
    bit [2047:0] sent[64];
    bit [1:0] kind[64];
    string names[4];
    int fd;
    names = '{
        "flit_vectors.hex",
        "flit_vectors_err.hex",
        "flit_vectors_err_clean.hex",
        "flit_vectors_err_class.hex"
    };
    foreach (names[i]) begin
      fd = $fopen({VECTOR_DIR, "/", names[i]}, "r");
      if (fd == 0) begin
        $display("FAIL tb_phy_self: vector file %s missing", names[i]);
        $fatal(1);
      end
      $fclose(fd);
    end
    for (int i = 0; i < 64; i++) begin
      good[i] = '0;
      received[i] = '0;
      sent[i] = '0;
      kind[i] = 2'd3;
    end
    $readmemh({VECTOR_DIR, "/", names[0]}, good);
    $readmemh({VECTOR_DIR, "/", names[1]}, received);
    $readmemh({VECTOR_DIR, "/", names[2]}, sent);
    $readmemh({VECTOR_DIR, "/", names[3]}, kind);
    for (int i = 0; i < 64; i++) begin
      check(good[i] != '0, $sformatf("vector %0d is empty", i));
      check(flit_crc_ok(good[i]), $sformatf("CRC of good vector %0d", i));
      check(rs_fill(good[i]) == good[i], $sformatf("RS parity of good vector %0d", i));
      check(rs_clean(good[i]), $sformatf("syndromes of good vector %0d", i));
      check(rs_clean(sent[i]) && flit_crc_ok(sent[i]), $sformatf("sent vector %0d", i));
      check(kind[i] <= 2'd2, $sformatf("class of error vector %0d", i));
      check(rs_clean(received[i]) == (kind[i] == 2'd0), $sformatf(
            "syndromes of error vector %0d, class %0d", i, kind[i]));
    end
    $display("flit vectors: %0d good and %0d with errors checked", 64, 64);
  endtask

  // Independent decoder of the words n1 sends, before the channel, against the flits it was given.
  // It catches a line coding error that the two neighbors would share.
  tb_self_link l1;
  tb_self_link l2;
  int wire_flits;
  int wire_mismatches;
  bit wire_hunting;
  bit wire_swallow;
  bit wire_half;
  int wire_beat_index;
  bit [22:0] wire_lfsr[16];
  bit [511:0] wire_beat;
  bit [2047:0] wire_flit;

  initial begin
    wire_flits = 0;
    wire_mismatches = 0;
    wire_hunting = 1'b1;
    wire_swallow = 1'b0;
    wire_half = 1'b0;
    wire_beat_index = 0;
  end

  function automatic int wire_matches(input bit [575:0] data, input bit [17:0] used,
                                      input int width, input bit [31:0] pattern);
    int n;
    n = 0;
    for (int l = 0; l < width; l++) if (data[32*nth_lane(used, l)+:32] == pattern) n++;
    return n;
  endfunction

  function automatic void wire_lost_sync();
    if (!wire_hunting && (wire_beat_index != 0 || wire_half)) wire_flits++;
    wire_hunting = 1'b1;
  endfunction

  /* verilator lint_off BLKSEQ */  // decoder state kept in blocking variables
  always @(posedge clk1) begin
    bit [17:0] used;
    int width;
    int threshold;
    bit [22:0] lfsr;
    bit [31:0] keys;
    used = ~idle_12;
    width = popcount18(used);
    threshold = (width == 16) ? MATCH_MIN_16 : MATCH_MIN_8;
    if (l1 == null) begin
      // not started
    end else if (width != 16 && width != 8) begin
      wire_lost_sync();
    end else if (wire_hunting) begin
      if (wire_matches(data_12, used, width, SDS_WORD) >= threshold) begin
        wire_hunting = 1'b0;
        wire_swallow = (width == 8);
        wire_half = 1'b0;
        wire_beat_index = 0;
        for (int l = 0; l < 16; l++) wire_lfsr[l] = scr_seed(l);
      end
    end else if (wire_swallow) begin
      wire_swallow = 1'b0;
    end else if (wire_matches(data_12, used, width, TS_MARKER) >= threshold) begin
      wire_lost_sync();
    end else if (wire_beat_index == 0 && !wire_half && wire_matches(
            data_12, used, width, SKIP_WORD
        ) >= threshold) begin
      wire_swallow = (width == 8);
    end else begin
      for (int l = 0; l < width; l++)
      wire_beat[32*(l+(wire_half?8 : 0))+:32] = data_12[32*nth_lane(used, l)+:32];
      wire_half = (width == 8) && !wire_half;
      if (!wire_half) begin
        for (int l = 0; l < 16; l++) begin
          lfsr = wire_lfsr[l];
          keys = scr_word(lfsr);
          wire_lfsr[l] = lfsr;
          wire_beat[32*l+:32] = wire_beat[32*l+:32] ^ keys;
        end
        wire_flit[512*wire_beat_index+:512] = wire_beat;
        wire_beat_index++;
        if (wire_beat_index == 4) begin
          wire_beat_index = 0;
          if (wire_flits < l1.first_sent.size() && wire_flit != rs_fill(
                  l1.first_sent[wire_flits]
              )) begin
            wire_mismatches++;
            if (wire_mismatches <= 2) $display("ERROR wire flit %0d differs", wire_flits);
          end
          wire_flits++;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  task automatic wait_active();
    while (!(u_n1.state == ST_ACTIVE && u_n2.state == ST_ACTIVE)) @(posedge clk1);
  endtask

  task automatic wait_flits(input int count);
    int start1;
    int start2;
    start1 = l1.rx_good + l1.rx_bad;
    start2 = l2.rx_good + l2.rx_bad;
    while (l1.rx_good + l1.rx_bad < start1 + count || l2.rx_good + l2.rx_bad < start2 + count)
      @(posedge clk1);
  endtask

  initial begin
    bit [47:0] forwarded;
    int found;
    int syncs_1;
    int syncs_2;

    $timeformat(-9, 1, " ns", 0);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("flits=%d", flits)) flits = 2000;
    if (!$value$plusargs("expect_width=%d", expect_width)) expect_width = 16;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 200000;
    allow_bad = $test$plusargs("allow_bad");

    if ($test$plusargs("vectors")) begin
      check_vectors();
      finish();
    end

    l1 = new("n1", seed);
    l2 = new("n2", seed);
    l1.peer = l2;
    l2.peer = l1;
    u_n1.link = l1;
    u_n2.link = l2;
    repeat (10) @(posedge clk1);
    rst_n = 1'b1;

    wait_active();
    $display("%t both ACTIVE after %0d cycles", $realtime, cycles);
    check(u_n1.width8 == (expect_width == 8), "width of n1");
    check(u_n2.width8 == (expect_width == 8), "width of n2");

    // a reset of one sideband alone, brought back into step by SB_SYNC
    syncs_1 = u_n1.sb_syncs;
    syncs_2 = u_n2.sb_syncs;
    if ($test$plusargs("sb_restart")) begin
      u_n1.sb_restart();
      repeat (20) @(posedge clk1);
      u_n2.sb_send(SB_FWD, 48'h0000_5EED_0002);
    end

    // a chosen sideband message
    forwarded = {prng(l1.rng), 16'hF00D};
    u_n1.sb_send(SB_FWD, forwarded);

    wait_flits(flits);

    found = 0;
    foreach (u_n2.sb_log[i])
    if (u_n2.sb_log[i].opcode == SB_FWD && u_n2.sb_log[i].body == forwarded) found++;
    check(found == 1, $sformatf("FWD message delivered %0d times", found));
    if ($test$plusargs("sb_restart")) begin
      found = 0;
      foreach (u_n1.sb_log[i])
      if (u_n1.sb_log[i].opcode == SB_FWD && u_n1.sb_log[i].body == 48'h0000_5EED_0002) found++;
      check(found == 1, $sformatf("FWD message after the sideband reset delivered %0d times", found
            ));
      check(
          u_n1.sb_syncs == syncs_1 + 1 && u_n2.sb_syncs == syncs_2 + 1, $sformatf(
          "SB_SYNC messages received %0d and %0d", u_n1.sb_syncs - syncs_1, u_n2.sb_syncs - syncs_2
          ));
    end

    if ($test$plusargs("retrain")) begin
      u_n1.retrain();
      repeat (100) @(posedge clk1);
      wait_active();
      $display("%t both ACTIVE again after a retrain", $realtime);
      wait_flits(flits);
      check(u_n1.retrains == 1 && u_n2.retrains == 1, $sformatf(
            "retrains %0d and %0d", u_n1.retrains, u_n2.retrains));
      if ($test$plusargs("expect_clear")) begin
        // n1 sends kept = 0, so both ends clear
        check(u_n1.clears == 2 && u_n2.clears == 2, "link state not cleared by the retrain");
        check(u_n1.last_peer_kept && !u_n2.last_peer_kept, "kept flags of the retrain");
      end else begin
        check(u_n1.clears == 1 && u_n2.clears == 1, "link state kept through the retrain");
        check(u_n1.last_peer_kept && u_n2.last_peer_kept, "kept flags of the retrain");
      end
    end else begin
      check(u_n1.retrains == 0 && u_n2.retrains == 0, "no retrain");
      check(l1.lost == 0 && l2.lost == 0, $sformatf("lost flits %0d and %0d", l1.lost, l2.lost));
    end

    // results
    check(l1.mismatches == 0 && l2.mismatches == 0, "received flits match the sent ones");
    check(wire_flits >= WIRE_FLITS && wire_mismatches == 0, $sformatf(
          "wire decoder: %0d of %0d flits differ", wire_mismatches, wire_flits));
    check(l1.checked > flits / 2 && l2.checked > flits / 2, "flits checked");
    check(u_n1.protocol_errors == 0 && u_n2.protocol_errors == 0, "neighbor protocol errors");
    check(u_n1.fails == 0 && u_n2.fails == 0, "training attempts failed");
    check(u_n1.rx_skips > 0 && u_n2.rx_skips > 0, "skip sets received");
    if ($test$plusargs("retrain")) begin
      // the partner of the retraining end sees idle lanes as bad flits until TRN_DETECT arrives
      check(u_n1.rx_bad == 0, $sformatf("bad flits at the retraining end %0d", u_n1.rx_bad));
    end else if (!allow_bad) begin
      check(u_n1.rx_bad == 0 && u_n2.rx_bad == 0, $sformatf(
            "bad flits %0d and %0d", u_n1.rx_bad, u_n2.rx_bad));
    end else begin
      check(u_n1.rx_bad + u_n2.rx_bad > 0, "errors injected but no bad flit seen");
    end
    $display("n1: rx good %0d bad %0d skips %0d, sb crc errors %0d resends %0d", u_n1.rx_good,
             u_n1.rx_bad, u_n1.rx_skips, u_n1.sb_crc_errors, u_n1.sb_resends);
    $display("n2: rx good %0d bad %0d skips %0d, sb crc errors %0d resends %0d", u_n2.rx_good,
             u_n2.rx_bad, u_n2.rx_skips, u_n2.sb_crc_errors, u_n2.sb_resends);
    $display("channel bit errors %0d and %0d, wire decoder %0d flits", u_ch12.bit_errors,
             u_ch21.bit_errors, wire_flits);
    finish();
  end

endmodule
