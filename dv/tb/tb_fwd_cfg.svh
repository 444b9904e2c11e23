// Register writes and sideband requests under traffic, tests of tb_fwd

  localparam bit [11:0] CFG_REG_PARAM = 12'h004;
  localparam bit [11:0] CFG_REG_A_STATUS = 12'h040;
  localparam bit [11:0] CFG_REG_B_STATUS = 12'h050;
  localparam bit [11:0] CFG_REG_CTRL = 12'h008;
  localparam bit [11:0] CFG_REG_REPLAY_TIMEOUT = 12'h010;
  localparam bit [11:0] CFG_REG_DRR_QUANTUM = 12'h018;
  localparam bit [11:0] CFG_REG_POOL_CAP = 12'h01C;
  localparam bit [11:0] CFG_REG_LP_CFG = 12'h020;
  localparam bit [11:0] CFG_REG_UNMAPPED = 12'h030;
  localparam bit [11:0] CFG_REG_UNMAPPED_HIGH = 12'h0FC;

  // pool caps written lower than what the stacks hold: with both hops down, during
  // training and with both buffers full
  localparam int CFG_RESERVE = 4;
  localparam int CFG_POOL = SFB_DEPTH - CFG_RESERVE * NUM_STACKS;
  localparam bit [31:0] CFG_CAP_RESET = {4{8'(CFG_POOL / 2)}};
  localparam bit [31:0] CFG_CAP_DOWN = 32'h0B0B_0B0B;
  localparam bit [31:0] CFG_CAP_TRAINING = 32'h0606_0606;
  localparam bit [31:0] CFG_CAP_FULL = 32'h0005_020B;
  localparam int CFG_DOWN_AFTER = 300;

  // Grants made before a write may reach the neighbor this many cycles after it, so the
  // new cap is checked from then on.
  localparam int CFG_SETTLE = 500;
  localparam int CFG_WAIT_MAX = 40000;

  // sideband requests, each batch queued at once so the neighbor sends at its shortest spacing
  localparam int CFG_BACK_TO_BACK_MIN = 3;
  localparam int CFG_CPL_WAIT = 200000;

  typedef struct {
    bit write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [31:0] rdata;
    bit err;
  } cfg_request_t;

  // ------------------------------------------------------------------------------------------
  // credit counts seen by the neighbors against the caps in force
  // ------------------------------------------------------------------------------------------
  bit cap_watch = 1'b0;
  bit cap_early_done = 1'b0;
  int cap_now[4];
  longint cap_seen[2][4];
  int cap_checked[2][4];
  longint cap_worst[2][4];

  function automatic int cap_limit(int stack);
    return CFG_RESERVE + ((cap_now[stack] > CFG_POOL) ? CFG_POOL : cap_now[stack]);
  endfunction

  // A count seen by neighbor p is at most what the retimer granted, and the far neighbor has
  // committed at least every flit whose entry the retimer freed, so the difference never
  // exceeds what the stack owned right after the grant.
  function automatic longint cap_held(int port, int stack);
    return links[port].credit_limit[stack] - links[1-port].committed[stack];
  endfunction

  function automatic void cap_arm(input bit [31:0] value);
    for (int s = 0; s < 4; s++) begin
      cap_now[s] = int'(value[8*s+:8]);
      sb.pool_cap[s] = cap_now[s];
    end
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < NUM_STACKS; s++) begin
        cap_seen[p][s] = links[p].credit_limit[s];
        cap_checked[p][s] = 0;
        cap_worst[p][s] = 0;
      end
    end
    cap_watch = 1'b1;
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (cap_watch) begin
      for (int p = 0; p < 2; p++) begin
        for (int s = 0; s < NUM_STACKS; s++) begin
          if (links[p].credit_limit[s] != cap_seen[p][s]) begin
            longint held;
            held = cap_held(p, s);
            cap_seen[p][s] = links[p].credit_limit[s];
            cap_checked[p][s]++;
            if (held > cap_worst[p][s]) cap_worst[p][s] = held;
            if (held > longint'(cap_limit(s)))
              check(1'b0, $sformatf(
                    "retimer granted neighbor %s stack %0d up to %0d while holding %0d, cap %0d allows %0d",
                    port_name(p), s, links[p].credit_limit[s], held, cap_now[s], cap_limit(s)));
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic string cap_report(int port);
    string line;
    line = "";
    for (int s = 0; s < NUM_STACKS; s++)
      line = {line, $sformatf(" stack %0d: %0d grants, most held %0d of %0d;", s, cap_checked[port][s],
                              cap_worst[port][s], cap_limit(s))};
    return line;
  endfunction

  function automatic longint cap_held_all(int port);
    longint total;
    total = 0;
    for (int s = 0; s < NUM_STACKS; s++) total += cap_held(port, s);
    return total;
  endfunction

  // Both writes before the first flit: 300 cycles after reset with both hops down, and as
  // neighbor A reaches CONFIG. The credit counts are checked from link-up on.
  initial begin
    #(1ns);
    if (test == "pool_cap") begin
      bit [31:0] status[2];
      @(posedge rst_n);
      repeat (CFG_DOWN_AFTER) @(posedge clk);
      apb_read(CFG_REG_A_STATUS, status[0]);
      apb_read(CFG_REG_B_STATUS, status[1]);
      check(u_nbr_a.state != ST_ACTIVE && u_nbr_b.state != ST_ACTIVE && status[0][3:0] != 4'(ST_ACTIVE) &&
                status[1][3:0] != 4'(ST_ACTIVE), "a hop was up at the first POOL_CAP write");
      apb_write(CFG_REG_POOL_CAP, CFG_CAP_DOWN);
      $display("%0t POOL_CAP 0x%08h written, retimer states %0d and %0d, neighbors %0d and %0d",
               $realtime, CFG_CAP_DOWN, status[0][3:0], status[1][3:0], u_nbr_a.state,
               u_nbr_b.state);

      while (u_nbr_a.state < ST_CONFIG) @(posedge clk);
      apb_write(CFG_REG_POOL_CAP, CFG_CAP_TRAINING);
      $display("%0t POOL_CAP 0x%08h written, neighbors in states %0d and %0d", $realtime,
               CFG_CAP_TRAINING, u_nbr_a.state, u_nbr_b.state);
      cap_early_done = 1'b1;
    end
  end

  class cfg_tests;
    // ------------------------------------------------------------------------------------------
    // POOL_CAP lowered below the holdings of every stack
    // ------------------------------------------------------------------------------------------
    static task automatic cap_lower(input bit [31:0] value);
      apb_write(CFG_REG_POOL_CAP, value);
      $display("%0t POOL_CAP 0x%08h written, held by A's stacks%0s, by B's stacks%0s", $realtime,
               value, held_line(0), held_line(1));
      cap_above(value, "at the write");
      repeat (CFG_SETTLE) @(posedge clk);
      cap_arm(value);
    endtask

    // every stack holds more than the cap now written allows
    static function automatic void cap_above(input bit [31:0] value, input string what);
      int limit;
      for (int s = 0; s < NUM_STACKS; s++) begin
        limit = CFG_RESERVE + ((int'(value[8*s+:8]) > CFG_POOL) ? CFG_POOL : int'(value[8*s+:8]));
        for (int p = 0; p < 2; p++)
          check(cap_held(p, s) > longint'(limit), $sformatf(
                "neighbor %s stack %0d holds %0d %0s, within the new cap (%0d allowed)", port_name(p),
                s, cap_held(p, s), what, limit));
      end
    endfunction

    static function automatic string held_line(int port);
      string line;
      line = "";
      for (int s = 0; s < NUM_STACKS; s++) line = {line, $sformatf(" %0d", cap_held(port, s))};
      return line;
    endfunction

    static function automatic void cap_expect_grants(input string what);
      for (int p = 0; p < 2; p++)
        for (int s = 0; s < NUM_STACKS; s++)
          check(cap_checked[p][s] > 0, $sformatf(
                "no grant to neighbor %s stack %0d checked %0s", port_name(p), s, what));
      $display("grants %0s, to A:%0s", what, cap_report(0));
      $display("grants %0s, to B:%0s", what, cap_report(1));
    endfunction

    static task automatic set_stalls(input bit on);
      for (int s = 0; s < NUM_STACKS; s++) begin
        la.stall[s] = on;
        lb.stall[s] = on;
      end
    endtask

    static task automatic run_pool_cap();
      int waited;
      check(cap_early_done, "POOL_CAP not written before link-up");

      // Link-up grants within the cap written with both hops down. The cap written during
      // training is lower again than what every stack holds then.
      cap_arm(CFG_CAP_DOWN);
      repeat (CFG_SETTLE) @(posedge clk);
      $display("%0t after link-up, held by A's stacks%0s, by B's stacks%0s", $realtime,
               held_line(0), held_line(1));
      cap_above(CFG_CAP_TRAINING, "after link-up");
      cap_arm(CFG_CAP_TRAINING);
      set_saturate(1'b1);
      wait_delivered(flits / 4);
      cap_expect_grants("under the cap written during training");

      // both buffers full at the reset cap, then a lower cap for every stack
      cap_arm(CFG_CAP_RESET);
      apb_write(CFG_REG_POOL_CAP, CFG_CAP_RESET);
      set_stalls(1'b1);
      waited = 0;
      while (!(cap_held_all(0) == SFB_DEPTH && cap_held_all(1) == SFB_DEPTH) && waited < CFG_WAIT_MAX)
      begin
        @(posedge clk);
        waited++;
      end
      check(cap_held_all(0) == SFB_DEPTH && cap_held_all(1) == SFB_DEPTH, $sformatf(
            "buffers not full after %0d cycles, %0d and %0d entries held", waited,
            cap_held_all(0), cap_held_all(1)));
      repeat (200) @(posedge clk);
      cap_lower(CFG_CAP_FULL);
      repeat (1000) @(posedge clk);
      set_stalls(1'b0);
      wait_delivered(int'(sb.delivered_all()) + flits);
      drain();
      cap_expect_grants("after the cap was lowered with both buffers full");
    endtask

    // ------------------------------------------------------------------------------------------
    // back-to-back sideband register requests
    // ------------------------------------------------------------------------------------------
    static function automatic cfg_request_t request(input bit write, input bit [11:0] addr,
                                                    input bit [31:0] wdata, input bit [31:0] rdata,
                                                    input bit err);
      cfg_request_t entry;
      entry.write = write;
      entry.addr = addr;
      entry.wdata = wdata;
      entry.rdata = rdata;
      entry.err = err;
      return entry;
    endfunction

    // expected values from the register table
    static function automatic bit [31:0] param_value();
      return {3'd0, 5'(EB_DEPTH), 8'(RPLY_DEPTH), 8'(SFB_DEPTH), 5'd0, 3'(NUM_STACKS)};
    endfunction

    // Each neighbor writes its own registers, so the values read back follow from its
    // own requests in order.
    static function automatic void batch(input int port, input int round, ref cfg_request_t list[$]);
      list.delete();
      if (port == 0 && round == 0) begin
        list.push_back(request(1'b0, REG_ID, 0, ID_VALUE, 1'b0));
        list.push_back(request(1'b0, CFG_REG_PARAM, 0, param_value(), 1'b0));
        list.push_back(request(1'b1, CFG_REG_DRR_QUANTUM, 32'h0203_0405, 0, 1'b0));
        list.push_back(request(1'b0, CFG_REG_DRR_QUANTUM, 0, 32'h0203_0405, 1'b0));
        list.push_back(request(1'b1, CFG_REG_LP_CFG, 32'hABCD_1234, 0, 1'b0));
        list.push_back(request(1'b0, CFG_REG_LP_CFG, 0, 32'h0000_1234, 1'b0));
        list.push_back(request(1'b0, CFG_REG_UNMAPPED, 0, 0, 1'b1));
        list.push_back(request(1'b1, REG_ID, 32'h0, 0, 1'b1));
        list.push_back(request(1'b0, REG_ID, 0, ID_VALUE, 1'b0));
        list.push_back(request(1'b1, CFG_REG_DRR_QUANTUM, 32'h0101_0101, 0, 1'b0));
        list.push_back(request(1'b0, CFG_REG_DRR_QUANTUM, 0, 32'h0101_0101, 1'b0));
        list.push_back(request(1'b1, CFG_REG_LP_CFG, 32'h0000_0400, 0, 1'b0));
      end else if (port == 0) begin
        list.push_back(request(1'b0, CFG_REG_LP_CFG, 0, 32'h0000_0400, 1'b0));
        list.push_back(request(1'b1, CFG_REG_DRR_QUANTUM, 32'h0000_0403, 0, 1'b0));
        list.push_back(request(1'b0, CFG_REG_DRR_QUANTUM, 0, 32'h0000_0403, 1'b0));
        list.push_back(request(1'b1, CFG_REG_DRR_QUANTUM, 32'h0101_0101, 0, 1'b0));
        list.push_back(request(1'b0, CFG_REG_DRR_QUANTUM, 0, 32'h0101_0101, 1'b0));
        list.push_back(request(1'b0, CFG_REG_UNMAPPED_HIGH, 0, 0, 1'b1));
        list.push_back(request(1'b0, REG_ID, 0, ID_VALUE, 1'b0));
        list.push_back(request(1'b0, CFG_REG_PARAM, 0, param_value(), 1'b0));
      end else if (round == 0) begin
        list.push_back(request(1'b0, CFG_REG_CTRL, 0, 32'h0000_0003, 1'b0));
        list.push_back(request(1'b1, REG_SKIP_INTERVAL, 100, 0, 1'b0));
        list.push_back(request(1'b0, REG_SKIP_INTERVAL, 0, 256, 1'b0));
        list.push_back(request(1'b1, REG_SKIP_INTERVAL, 9000, 0, 1'b0));
        list.push_back(request(1'b0, REG_SKIP_INTERVAL, 0, 4096, 1'b0));
        list.push_back(request(1'b1, REG_SKIP_INTERVAL, 1024, 0, 1'b0));
        list.push_back(request(1'b0, REG_SKIP_INTERVAL, 0, 1024, 1'b0));
        list.push_back(request(1'b1, CFG_REG_REPLAY_TIMEOUT, 32'h0001_2345, 0, 1'b0));
        list.push_back(request(1'b0, CFG_REG_REPLAY_TIMEOUT, 0, 32'h0000_2345, 1'b0));
        list.push_back(request(1'b1, CFG_REG_REPLAY_TIMEOUT, 32'd1024, 0, 1'b0));
        list.push_back(request(1'b0, CFG_REG_REPLAY_TIMEOUT, 0, 32'd1024, 1'b0));
        list.push_back(request(1'b0, CFG_REG_POOL_CAP, 0, CFG_CAP_RESET, 1'b0));
      end else begin
        list.push_back(request(1'b0, REG_ID, 0, ID_VALUE, 1'b0));
        list.push_back(request(1'b1, CFG_REG_PARAM, 32'hFFFF_FFFF, 0, 1'b1));
        list.push_back(request(1'b0, CFG_REG_PARAM, 0, param_value(), 1'b0));
        list.push_back(request(1'b0, CFG_REG_UNMAPPED, 0, 0, 1'b1));
        list.push_back(request(1'b1, CFG_REG_REPLAY_TIMEOUT, 32'd0, 0, 1'b0));
        list.push_back(request(1'b0, CFG_REG_REPLAY_TIMEOUT, 0, 32'd0, 1'b0));
        list.push_back(request(1'b1, CFG_REG_REPLAY_TIMEOUT, 32'd1024, 0, 1'b0));
        list.push_back(request(1'b0, CFG_REG_REPLAY_TIMEOUT, 0, 32'd1024, 1'b0));
      end
    endfunction

    // Requests go on the neighbor's queue in one step and are answered by tag.
    static task automatic post(input int port, input cfg_request_t entry, output bit [3:0] tag);
      bit [51:0] msg;
      if (port == 0) tag = u_nbr_a.reg_tag;
      else tag = u_nbr_b.reg_tag;
      msg = {entry.write ? entry.wdata : 32'd0, tag, entry.addr, entry.write ? SB_REG_WR : SB_REG_RD};
      if (port == 0) begin
        u_nbr_a.reg_tag = tag + 4'd1;
        u_nbr_a.cpl_done[tag] = 1'b0;
        u_nbr_a.cpl_pending[tag] = 1'b1;
        u_nbr_a.sb_new_q.push_back(msg);
      end else begin
        u_nbr_b.reg_tag = tag + 4'd1;
        u_nbr_b.cpl_done[tag] = 1'b0;
        u_nbr_b.cpl_pending[tag] = 1'b1;
        u_nbr_b.sb_new_q.push_back(msg);
      end
    endtask

    static function automatic bit answered(input int port, input bit [3:0] tag);
      return (port == 0) ? u_nbr_a.cpl_done[tag] : u_nbr_b.cpl_done[tag];
    endfunction

    static function automatic void take_answer(input int port, input bit [3:0] tag,
                                               input cfg_request_t entry);
      bit [31:0] data;
      bit err;
      data = (port == 0) ? u_nbr_a.cpl_data[tag] : u_nbr_b.cpl_data[tag];
      err  = (port == 0) ? u_nbr_a.cpl_err[tag] : u_nbr_b.cpl_err[tag];
      check(answered(port, tag) && err == entry.err && data == (entry.write ? 32'd0 : entry.rdata),
            $sformatf(
            "sideband %0s of 0x%03h from neighbor %s, tag %0d: %0s data 0x%08h error %0d, expected 0x%08h error %0d",
            entry.write ? "write" : "read", entry.addr, port_name(port), tag,
            answered(port, tag) ? "answered" : "not answered", data, err,
            entry.write ? 32'd0 : entry.rdata, entry.err));
    endfunction

    // One round: both neighbors queue their batches in the same cycle, and each completion is
    // checked against its request.
    static task automatic sb_round(input int round, inout int requests);
      cfg_request_t list[2][$];
      bit [3:0] tags[2][$];
      bit [3:0] tag;
      int waited;
      bit pending;
      for (int p = 0; p < 2; p++) begin
        batch(p, round, list[p]);
        foreach (list[p][k]) begin
          post(p, list[p][k], tag);
          tags[p].push_back(tag);
        end
      end
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        pending = 1'b0;
        for (int p = 0; p < 2; p++) foreach (tags[p][k]) if (!answered(p, tags[p][k])) pending = 1'b1;
      end while (pending && waited < CFG_CPL_WAIT);
      for (int p = 0; p < 2; p++)
        foreach (list[p][k]) begin
          take_answer(p, tags[p][k], list[p][k]);
          requests++;
        end
    endtask

    // Request pairs that left a neighbor at its shortest message spacing, in its own cycles.
    static function automatic int back_to_back(input int port, input real since, output int spacing);
      real period;
      real at[$];
      bit [3:0] opcode[$];
      int gap;
      int count;
      period = 2.0 * half_period(port);
      if (port == 0) begin
        foreach (u_nbr_a.sb_tx_log[k]) begin
          at.push_back(u_nbr_a.sb_tx_log[k].at);
          opcode.push_back(u_nbr_a.sb_tx_log[k].opcode);
        end
      end else begin
        foreach (u_nbr_b.sb_tx_log[k]) begin
          at.push_back(u_nbr_b.sb_tx_log[k].at);
          opcode.push_back(u_nbr_b.sb_tx_log[k].opcode);
        end
      end
      spacing = 1 << 30;
      for (int k = 1; k < at.size(); k++) begin
        gap = int'((at[k] - at[k-1]) / period);
        if (gap < spacing) spacing = gap;
      end
      count = 0;
      for (int k = 1; k < at.size(); k++) begin
        if (at[k-1] < since || !(opcode[k] inside {SB_REG_RD, SB_REG_WR}) ||
            !(opcode[k-1] inside {SB_REG_RD, SB_REG_WR}))
          continue;
        gap = int'((at[k] - at[k-1]) / period);
        if (gap == spacing) count++;
      end
      return count;
    endfunction

    static task automatic run_sb_rate();
      int requests;
      int pairs;
      int spacing;
      real start;
      set_rates(50);
      repeat (500) @(posedge clk);
      start = $realtime;
      requests = 0;
      for (int round = 0; round < 2; round++) sb_round(round, requests);
      for (int p = 0; p < 2; p++) begin
        pairs = back_to_back(p, start, spacing);
        $display("neighbor %s at %0.0f ppm: %0d request pairs sent %0d of its cycles apart (%0.2f clk cycles)",
                 port_name(p), ppm_offset[p], pairs, spacing, real'(spacing) * 2.0 * half_period(
                 p) / PERIOD);
        check(pairs >= CFG_BACK_TO_BACK_MIN, $sformatf(
              "neighbor %s sent only %0d request pairs at its shortest spacing", port_name(p), pairs));
      end
      $display("sb_rate: %0d sideband register requests answered", requests);
      set_rates(0);
      drain();
    endtask

    static task automatic run_cfg_group(input string name, output bit found);
      found = 1'b1;
      case (name)
        "pool_cap": run_pool_cap();
        "sb_rate": run_sb_rate();
        default: found = 1'b0;
      endcase
    endtask
  endclass
