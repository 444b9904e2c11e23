// mrt_sfb with an upstream sender, an lrx model, a txs model and an rply model.
module tb_sfb;
  timeunit 1ns; timeprecision 1ps;

  /* verilator lint_off BLKSEQ */  // models keep their state in blocking variables
  /* verilator lint_off PROCASSINIT */  // counters and model state start from their declarations
  /* verilator lint_off UNUSEDSIGNAL */  // stack fields are wider than NUM_STACKS needs

  parameter int NUM_STACKS = 4;
  parameter int SFB_DEPTH = 64;

  localparam int ENTRY_W = $clog2(SFB_DEPTH);
  localparam int RESERVE = 4;
  localparam int POOL = SFB_DEPTH - RESERVE * NUM_STACKS;
  localparam int BEAT_W = 512;
  localparam int FLIT_W = 2048;
  localparam int WORDS = FLIT_W / 32;
  localparam int DECIDE_DELAY = 3;
  localparam int SHADOW = 11;
  localparam int RD_LAT = 2;
  localparam int DONE_LIMIT = 64;
  localparam int EARLY_WINDOW = 3;
  localparam int REPLAY_GAP = 8;
  localparam int REPLAY_SPREAD = 40;

  // ---------------------------------------------------------------------
  // options
  // ---------------------------------------------------------------------
  int unsigned seed = 1;
  int flits = 1500;
  int payload_pct = 70;
  int bad_pct = 10;
  int late_pct = 15;
  int skip_pct = 5;
  int gap_pct = 10;
  int lanes8 = 0;
  int pop_pct = 40;
  int early_pct = 70;
  int reread_pct = 25;
  int replay_pct = 10;
  int ls1 = 0;
  int rd_pct = 80;
  int free_delay = 40;
  int cr_delay = 6;
  int stall = -1;
  int cap = -1;
  int cap_rand = 0;
  int flush_at = 0;
  int flush_live = 0;
  int clear_at = 0;
  int ct_pct = 0;
  int ct_good_pct = 70;
  int ct_quit_pct = 3;
  int ct_hold = 6;
  int restack_pct = 0;
  longint cycle_limit = 400_000;

  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rand_range(input int unsigned high, input int unsigned low = 0);
    return low + rand32() % (high - low + 1);
  endfunction

  function automatic bit chance(input int pct);
    return rand_range(99) < pct;
  endfunction

  logic [NUM_STACKS*8-1:0] cfg_pool_cap;
  int cap_eff[NUM_STACKS];
  int cap_sum;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("flits=%d", flits));
    void'($value$plusargs("payload=%d", payload_pct));
    void'($value$plusargs("bad=%d", bad_pct));
    void'($value$plusargs("late=%d", late_pct));
    void'($value$plusargs("skip=%d", skip_pct));
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("lanes8=%d", lanes8));
    void'($value$plusargs("pop=%d", pop_pct));
    void'($value$plusargs("early=%d", early_pct));
    void'($value$plusargs("reread=%d", reread_pct));
    void'($value$plusargs("replay=%d", replay_pct));
    void'($value$plusargs("ls1=%d", ls1));
    void'($value$plusargs("rd=%d", rd_pct));
    void'($value$plusargs("free_delay=%d", free_delay));
    void'($value$plusargs("cr_delay=%d", cr_delay));
    void'($value$plusargs("stall=%d", stall));
    void'($value$plusargs("cap=%d", cap));
    void'($value$plusargs("cap_rand=%d", cap_rand));
    void'($value$plusargs("flush_at=%d", flush_at));
    void'($value$plusargs("flush_live=%d", flush_live));
    void'($value$plusargs("clear_at=%d", clear_at));
    void'($value$plusargs("cycles=%d", cycle_limit));
    void'($value$plusargs("ct=%d", ct_pct));
    void'($value$plusargs("ct_good=%d", ct_good_pct));
    void'($value$plusargs("ct_quit=%d", ct_quit_pct));
    void'($value$plusargs("ct_hold=%d", ct_hold));
    void'($value$plusargs("restack=%d", restack_pct));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ {32'd0, seed};
    cap_sum   = 0;
    for (int s = 0; s < NUM_STACKS; s++) begin
      int field;
      field = (cap >= 0) ? cap : POOL / 2;
      if (cap_rand != 0) field = rand_range(POOL + 2);
      cfg_pool_cap[s*8+:8] = field[7:0];
      cap_eff[s] = (field > POOL) ? POOL : field;
      cap_sum += cap_eff[s];
    end
  end

  // ---------------------------------------------------------------------
  // clock, reset, watchdog
  // ---------------------------------------------------------------------
  logic   clk = 1'b0;
  /* verilator lint_off SYNCASYNCNET */  // the bound checker samples the reset in disable iff
  logic   rst_n;
  /* verilator lint_on SYNCASYNCNET */
  longint cycle = 0;

  initial begin
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    #20;
    @(negedge clk);
    rst_n = 1'b1;
  end

  initial forever #1.111 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "FAIL tb_sfb: watchdog after %0d cycles", cycle);
  end

  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s at cycle %0d", what, cycle);
    if (errors > 20) $fatal(1, "FAIL tb_sfb: too many errors");
  endtask

  // ---------------------------------------------------------------------
  // unit under test
  // ---------------------------------------------------------------------
  logic                          rxeb_rd_valid = 1'b0;
  logic [                   2:0] rxeb_rd_tag = '0;
  logic [            BEAT_W-1:0] rxeb_rd_data = '0;
  logic                          lrx_commit_valid = 1'b0;
  logic                          lrx_commit_keep = 1'b0;
  logic [                   1:0] lrx_commit_stack = '0;
  logic                          lrx_commit_fix = 1'b0;
  logic [                  31:0] lrx_commit_fix_bytes = '0;
  logic [                  31:0] lrx_commit_fix_values = '0;
  logic [                  31:0] lrx_commit_fix_hdr = '0;
  logic [        NUM_STACKS-1:0] sfb_credit_ok;
  logic                          sfb_commit_done;
  logic [        NUM_STACKS-1:0] sfb_q_valid;
  logic [NUM_STACKS*ENTRY_W-1:0] sfb_q_head;
  logic                          txs_q_pop = 1'b0;
  logic [                   1:0] txs_q_stack = '0;
  logic                          txs_rd_valid = 1'b0;
  logic [           ENTRY_W-1:0] txs_rd_entry = '0;
  logic                          sfb_rd_ready;
  logic                          sfb_rd_valid;
  logic [                   1:0] sfb_rd_idx;
  logic [            BEAT_W-1:0] sfb_rd_data;
  logic [      NUM_STACKS*8-1:0] sfb_cr_count;
  logic                          rply_free_valid = 1'b0;
  logic [           ENTRY_W-1:0] rply_free_entry = '0;
  logic                          sfb_clear = 1'b0;
  logic                          sfb_flush = 1'b0;
  logic                          sfb_dropped;
  logic                          sfb_empty;
  logic                          txs_ct_want = 1'b0;
  logic                          txs_ct_good = 1'b0;
  logic                          sfb_ct_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // mrt_txs reads it, the checker covers it here
  logic                          sfb_ct_first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          sfb_ct_decided;
  logic                          sfb_ct_clean;
  logic [           ENTRY_W-1:0] sfb_ct_entry;

  mrt_sfb #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH)
  ) u_sfb (
      .clk             (clk),
      .rst_n           (rst_n),
      .rxeb_rd_valid   (rxeb_rd_valid),
      .rxeb_rd_tag     (rxeb_rd_tag),
      .rxeb_rd_data    (rxeb_rd_data),
      .lrx_commit_valid(lrx_commit_valid),
      .lrx_commit_keep (lrx_commit_keep),
      .lrx_commit_stack(lrx_commit_stack),
      .lrx_commit_fix  (lrx_commit_fix),
      .lrx_commit_fix_bytes(lrx_commit_fix_bytes),
      .lrx_commit_fix_values(lrx_commit_fix_values),
      .lrx_commit_fix_hdr(lrx_commit_fix_hdr),
      .sfb_credit_ok   (sfb_credit_ok),
      .sfb_commit_done (sfb_commit_done),
      .sfb_q_valid     (sfb_q_valid),
      .sfb_q_head      (sfb_q_head),
      .txs_q_pop       (txs_q_pop),
      .txs_q_stack     (txs_q_stack),
      .txs_rd_valid    (txs_rd_valid),
      .txs_rd_entry    (txs_rd_entry),
      .sfb_rd_ready    (sfb_rd_ready),
      .sfb_rd_valid    (sfb_rd_valid),
      .sfb_rd_idx      (sfb_rd_idx),
      .sfb_rd_data     (sfb_rd_data),
      .txs_ct_want     (txs_ct_want),
      .txs_ct_good     (txs_ct_good),
      .sfb_ct_valid    (sfb_ct_valid),
      .sfb_ct_first    (sfb_ct_first),
      .sfb_ct_decided  (sfb_ct_decided),
      .sfb_ct_clean    (sfb_ct_clean),
      .sfb_ct_entry    (sfb_ct_entry),
      .sfb_cr_count    (sfb_cr_count),
      .rply_free_valid (rply_free_valid),
      .rply_free_entry (rply_free_entry),
      .cfg_pool_cap    (cfg_pool_cap),
      .sfb_clear       (sfb_clear),
      .sfb_flush       (sfb_flush),
      .sfb_dropped     (sfb_dropped),
      .sfb_empty       (sfb_empty)
  );

  function automatic int head_of(input int s);
    return int'(sfb_q_head[s*ENTRY_W+:ENTRY_W]);
  endfunction

  function automatic int cr_of(input int s);
    return int'(sfb_cr_count[s*8+:8]);
  endfunction

  // ---------------------------------------------------------------------
  // model state
  // ---------------------------------------------------------------------
  // upstream sender and its credit tracker
  int payload_sent = 0;
  int serial = 0;
  int seen[NUM_STACKS];
  int used[NUM_STACKS];
  logic [NUM_STACKS*8-1:0] cr_history[$];
  bit tx_busy = 0;
  int tx_beat = 0;
  bit tx_malformed = 0;
  bit tx_keep = 0;
  int tx_stack = 0;
  logic [FLIT_W-1:0] tx_data;
  logic [FLIT_W-1:0] tx_wire;
  bit tx_late = 0;
  bit tx_fix = 0;
  bit tx_restack = 0;
  logic [31:0] tx_fix_bytes;
  logic [31:0] tx_fix_values;
  bit pause = 0;
  int replay_stack[$];
  logic [FLIT_W-1:0] replay_data[$];

  // lrx: decisions in closing-beat order
  int dec_serial[$];
  longint dec_due[$];
  bit dec_keep[$];
  int dec_stack[$];
  logic [FLIT_W-1:0] dec_data[$];
  bit dec_fix[$];
  logic [31:0] dec_fix_bytes[$];
  logic [31:0] dec_fix_values[$];
  int fixes_sent = 0;
  int land_peak = 0;
  longint done_times[$];
  int kept_total = 0;
  int kept_since[NUM_STACKS];

  // txs: expected queue contents with the kept index of each flit, early
  // takes, reads
  logic [FLIT_W-1:0] exp_q[NUM_STACKS][$];
  int exp_kept[NUM_STACKS][$];
  bit early_pending = 0;
  int early_stack = 0;
  longint early_take_at = 0;
  bit pops_paused = 0;
  int rd_queue[$];
  int acc_entry[$];
  longint acc_cycle[$];
  int popped_total = 0;
  int early_taken = 0;
  int land_reads = 0;
  int q_len_start[NUM_STACKS];

  // Kept flits by kept index: decision cycle, written (commit_done seen),
  // corrected at bytes 0 and 2, and the kinds of read each one had
  int written_total = 0;
  longint kept_decided[int];
  bit kept_ls1[int];
  bit kept_read_early[int];
  bit kept_read_late[int];
  bit kept_read_replay[int];
  int first_cycle_reads = 0;
  int decision_cycle_reads = 0;
  int ls1_early_reads = 0;
  int ls1_late_reads = 0;
  int ls1_replay_reads = 0;

  // entries held by txs and rply
  bit held[SFB_DEPTH];
  int held_stack[SFB_DEPTH];
  logic [FLIT_W-1:0] entry_data[SFB_DEPTH];
  int entry_kept[SFB_DEPTH];
  int rd_pending[SFB_DEPTH];
  bit rd_replay[$];
  bit replayed[SFB_DEPTH];
  bit replay_sched[SFB_DEPTH];
  longint replay_due[SFB_DEPTH];
  bit free_sched[SFB_DEPTH];
  longint free_due[SFB_DEPTH];
  int freed_total = 0;

  // txs cut-through: the flit streamed to the read port, its decision, and
  // the kept entry held out of its queue until the copy is settled
  bit ct_stream = 0;
  bit ct_open = 0;
  bit ct_broken = 0;
  int ct_next_idx = 0;
  int ct_serial = 0;
  int ct_stack = 0;
  int ct_wire_stack = 0;
  logic [FLIT_W-1:0] ct_data;
  bit ct_decided = 0;
  bit ct_held = 0;
  int ct_held_kept = 0;
  longint ct_end_at = 0;
  bit ct_expect = 0;
  int ct_expect_idx = 0;
  logic [BEAT_W-1:0] ct_expect_data;
  bit ct_check = 0;
  bit ct_check_clean = 0;
  bit ct_release = 0;
  int ct_streams = 0;
  int ct_goods = 0;
  int ct_fronts = 0;
  int ct_flush_fronts = 0;
  int ct_beats = 0;
  int ct_restacked = 0;
  int ct_restacked_behind = 0;

  // credits seen at the outputs
  int granted[NUM_STACKS];
  int occ_tb[NUM_STACKS];
  int cr_prev[NUM_STACKS];

  // phases
  int dropped_count = 0;
  int drop_expect = 0;
  int doomed[NUM_STACKS];
  int late_kept = 0;
  bit flush_done = 0;
  bit flushing = 0;
  bit rush_frees = 0;
  bit clear_done = 0;
  bit stall_on = 0;
  int quiet_wait = 0;
  int final_stage = 0;
  int checks_done = 0;

  initial begin
    for (int s = 0; s < NUM_STACKS; s++) begin
      seen[s] = 0;
      used[s] = 0;
      kept_since[s] = 0;
      granted[s] = 0;
      occ_tb[s] = 0;
      cr_prev[s] = 0;
    end
    for (int e = 0; e < SFB_DEPTH; e++) begin
      held[e] = 0;
      rd_pending[e] = 0;
      free_sched[e] = 0;
      replay_sched[e] = 0;
    end
    stall_on = (stall >= 0 && stall < NUM_STACKS);
    if (stall_on && NUM_STACKS == 1)
      $fatal(1, "FAIL tb_sfb: a stalled stack needs another stack to flow");
  end

  function automatic logic [FLIT_W-1:0] random_flit(input int tag);
    logic [FLIT_W-1:0] flit;
    for (int w = 0; w < WORDS; w++) flit[w*32+:32] = rand32();
    flit[31:0] = tag;
    return flit;
  endfunction

  function automatic int avail(input int s);
    int diff;
    diff = (seen[s] - used[s]) & 255;
    return (diff >= 1 && diff <= 127) ? diff : 0;
  endfunction

  function automatic bit decisions_idle();
    return !tx_busy && dec_due.size() == 0 && !lrx_commit_valid;
  endfunction

  // idle when nothing but the stalled stack holds entries
  function automatic bit traffic_idle();
    if (!decisions_idle() || replay_stack.size() != 0 || early_pending || rd_queue.size() != 0 ||
        acc_entry.size() != 0 || ct_held)
      return 0;
    for (int s = 0; s < NUM_STACKS; s++) begin
      if (exp_q[s].size() != 0 && !(stall_on && s == stall)) return 0;
    end
    for (int e = 0; e < SFB_DEPTH; e++) if (held[e]) return 0;
    return 1;
  endfunction

  // no stack may take a further credit
  task automatic check_saturated(input string when);
    int pool_used;
    int owned;
    pool_used = 0;
    for (int s = 0; s < NUM_STACKS; s++) begin
      owned = occ_tb[s] + granted[s] - kept_since[s];
      if (owned > RESERVE) pool_used += owned - RESERVE;
    end
    for (int s = 0; s < NUM_STACKS; s++) begin
      owned = occ_tb[s] + granted[s] - kept_since[s];
      if (owned < RESERVE) fail($sformatf("%s: stack %0d owns only %0d entries", when, s, owned));
      else if (owned - RESERVE < cap_eff[s] && pool_used < POOL) begin
        fail($sformatf(
             "%s: stack %0d owns %0d entries, pool %0d of %0d, could take more",
             when,
             s,
             owned,
             pool_used,
             POOL
             ));
      end
    end
    checks_done++;
  endtask

  // ---------------------------------------------------------------------
  // every cycle: observe the outputs of this cycle, then drive its inputs
  // ---------------------------------------------------------------------
  // Inputs change a quarter period after the rising edge, because the
  // behavioural clock gates of the landing rows take their enables at the
  // falling edge.
  always @(posedge clk) begin
    #0.5;
    if (!rst_n) begin
      rxeb_rd_valid = 1'b0;
      lrx_commit_valid = 1'b0;
      txs_q_pop = 1'b0;
      txs_rd_valid = 1'b0;
      rply_free_valid = 1'b0;
      sfb_clear = 1'b0;
      sfb_flush = 1'b0;
    end else begin
      observe();
      drive();
    end
  end

  task automatic observe();
    int owned_sum;
    int delta;
    int grants;

    // read beats against the data committed for the entry
    if (sfb_rd_valid) begin
      if (acc_entry.size() == 0) begin
        fail("read beat without an accepted request");
      end else begin
        int e;
        e = acc_entry[0];
        if (sfb_rd_idx == 2'd0 && cycle != acc_cycle[0] + longint'(RD_LAT)) begin
          fail($sformatf("beat 0 of entry %0d %0d cycles after acceptance", e, cycle - acc_cycle[0]
               ));
        end
        if (cycle != acc_cycle[0] + longint'(RD_LAT) + longint'(sfb_rd_idx)) begin
          fail($sformatf("beat %0d of entry %0d out of time", sfb_rd_idx, e));
        end
        if (sfb_rd_data !== entry_data[e][sfb_rd_idx*BEAT_W+:BEAT_W]) begin
          fail($sformatf("entry %0d beat %0d read back wrong", e, sfb_rd_idx));
        end
        if (sfb_rd_idx == 2'd3) begin
          void'(acc_entry.pop_front());
          void'(acc_cycle.pop_front());
          rd_pending[e]--;
          if (rd_pending[e] == 0 && !replayed[e] && !rush_frees && chance(replay_pct)) begin
            // read once more later, as a replay after a NAK would
            replayed[e] = 1;
            replay_sched[e] = 1;
            replay_due[e] = cycle + longint'(rand_range(REPLAY_GAP + REPLAY_SPREAD, REPLAY_GAP));
          end else if (rd_pending[e] == 0) begin
            free_sched[e] = 1;
            free_due[e]   = rush_frees ? cycle : cycle + longint'(rand_range(free_delay));
          end
        end
      end
    end

    // stream beats: the receive beat of the cycle before, unless a read held the port
    if (sfb_ct_valid) begin
      if (sfb_rd_valid) fail("stream beat and read beat in one cycle");
      if (!ct_expect) begin
        fail("stream beat not expected");
      end else if (int'(sfb_rd_idx) != ct_expect_idx || sfb_rd_data !== ct_expect_data) begin
        fail($sformatf("stream beat %0d is not the receive beat %0d", sfb_rd_idx, ct_expect_idx));
      end
      ct_beats++;
    end else if (ct_expect) begin
      fail($sformatf("stream beat %0d missing", ct_expect_idx));
    end
    ct_expect = 0;
    if (ct_check) begin
      if (!sfb_ct_decided || sfb_ct_clean != ct_check_clean) begin
        fail($sformatf("stream decision %0d clean %0d, expected 1 and %0d", sfb_ct_decided,
                       sfb_ct_clean, ct_check_clean));
      end
      ct_check = 0;
    end

    // commit_done, one per kept flit, in bounded time
    if (sfb_commit_done) begin
      if (done_times.size() == 0) fail("commit_done without a kept flit");
      else begin
        if (cycle - done_times[0] > longint'(DONE_LIMIT)) fail("commit_done late");
        void'(done_times.pop_front());
        written_total++;
      end
    end

    // queue state
    if (!flushing) begin
      for (int s = 0; s < NUM_STACKS; s++) begin
        if (sfb_q_valid[s] != (exp_q[s].size() != 0)) begin
          fail($sformatf(
               "queue %0d valid %0d, expected %0d flits", s, sfb_q_valid[s], exp_q[s].size()));
        end
      end
    end

    if (sfb_dropped) dropped_count++;
    if (flushing && dropped_count > drop_expect)
      fail($sformatf("%0d flits dropped, %0d were queued at the flush", dropped_count, drop_expect));

    // landing slots in use, the one filling included
    begin
      int in_use;
      in_use = int'(4'(u_sfb.u_land.sfb_fill_ptr - u_sfb.u_land.sfb_rel_ptr)) + (tx_busy ? 1 : 0);
      if (in_use > land_peak) land_peak = in_use;
    end

    // credits: grants seen on the counts, occupancy from commits and frees
    owned_sum = 0;
    grants = 0;
    for (int s = 0; s < NUM_STACKS; s++) begin
      int owned;
      delta = (cr_of(s) - cr_prev[s]) & 255;
      if (delta > 1) fail($sformatf("credit count of stack %0d jumped by %0d", s, delta));
      grants += delta;
      granted[s] += delta;
      cr_prev[s] = cr_of(s);
      owned = occ_tb[s] + granted[s] - kept_since[s];
      owned_sum += owned;
      if (granted[s] < kept_since[s])
        fail($sformatf("stack %0d used more credits than granted", s));
      if (sfb_credit_ok[s] != (granted[s] > kept_since[s])) begin
        fail($sformatf(
             "credit_ok of stack %0d is %0d with %0d credits outstanding",
             s,
             sfb_credit_ok[s],
             granted[s] - kept_since[s]
             ));
      end
      // the drain frees entries of unknown stacks until the flush completes
      if (!flushing && owned > RESERVE + cap_eff[s]) begin
        fail($sformatf("stack %0d owns %0d entries, above 4 + cap %0d", s, owned, cap_eff[s]));
      end
    end
    if (grants > 1) fail("more than one credit granted in a cycle");
    if (!flushing && owned_sum > SFB_DEPTH)
      fail($sformatf("%0d entries owned, depth %0d", owned_sum, SFB_DEPTH));

    // sender's view of the counts, some cycles late
    cr_history.push_back(sfb_cr_count);
    if (cr_history.size() > cr_delay) begin
      logic [NUM_STACKS*8-1:0] old;
      old = cr_history.pop_front();
      for (int s = 0; s < NUM_STACKS; s++) seen[s] = int'(old[s*8+:8]);
    end
  endtask

  task automatic drive();
    int s;
    bit popped;
    bit accepted;
    bit early = 0;
    bit ct_dec;

    txs_q_pop = 1'b0;
    rply_free_valid = 1'b0;
    lrx_commit_valid = 1'b0;
    lrx_commit_fix = 1'b0;
    lrx_commit_fix_bytes = rand32();
    lrx_commit_fix_values = rand32();
    lrx_commit_fix_hdr = rand32();
    rxeb_rd_valid = 1'b0;
    txs_rd_valid = 1'b0;
    sfb_clear = 1'b0;
    sfb_flush = 1'b0;
    rxeb_rd_data = {16{rand32()}};
    if (flushing) flush_end();
    for (int q = 0; q < NUM_STACKS; q++) q_len_start[q] = exp_q[q].size();
    step_ct();

    // txs pops: an early take first, otherwise a random stack
    popped = 0;
    if (early_pending && cycle == early_take_at && (txs_ct_want || ct_release)) begin
      early_take_at++;
    end else if (early_pending && cycle == early_take_at) begin
      s = early_stack;
      if (!sfb_q_valid[s] || exp_q[s].size() == 0) fail("early take finds its queue empty");
      else begin
        pop_stack(s, 1);
        early_taken++;
        popped = 1;
      end
      early_pending = 0;
    end
    if (!popped && !pops_paused && !txs_ct_want && !ct_release && chance(pop_pct)) begin
      int pick;
      pick = rand_range(NUM_STACKS - 1);
      for (int k = 0; k < NUM_STACKS && !popped; k++) begin
        s = (pick + k) % NUM_STACKS;
        if (sfb_q_valid[s] && exp_q[s].size() != 0 && !(stall_on && s == stall) &&
            !(early_pending && s == early_stack)) begin
          pop_stack(s, 0);
          popped = 1;
        end
      end
    end

    // replays due
    for (int e = 0; e < SFB_DEPTH; e++) begin
      if (replay_sched[e] && replay_due[e] <= cycle) begin
        replay_sched[e] = 0;
        rd_pending[e]++;
        rd_queue.push_back(e);
        rd_replay.push_back(1);
      end
    end

    // reads, one request at a time
    accepted = 0;
    if (rd_queue.size() != 0 && chance(rd_pct)) begin
      txs_rd_valid = 1'b1;
      txs_rd_entry = rd_queue[0][ENTRY_W-1:0];
      if (sfb_rd_ready) begin
        accepted = 1;
        acc_entry.push_back(rd_queue[0]);
        acc_cycle.push_back(cycle);
        count_read(rd_queue[0], rd_replay[0], early);
        void'(rd_queue.pop_front());
        void'(rd_replay.pop_front());
      end
    end

    // rply frees, one per cycle
    for (int e = 0; e < SFB_DEPTH; e++) begin
      if (!rply_free_valid && held[e] && free_sched[e] && free_due[e] <= cycle && rd_pending[e] == 0) begin
        rply_free_valid = 1'b1;
        rply_free_entry = e[ENTRY_W-1:0];
        held[e] = 0;
        free_sched[e] = 0;
        occ_tb[held_stack[e]]--;
        freed_total++;
      end
    end

    // lrx decisions
    if (dec_due.size() != 0 && dec_due[0] <= cycle) begin
      lrx_commit_valid = 1'b1;
      lrx_commit_keep  = dec_keep[0];
      lrx_commit_stack = dec_stack[0][1:0];
      if (dec_fix[0]) begin
        lrx_commit_fix = 1'b1;
        lrx_commit_fix_bytes = dec_fix_bytes[0];
        lrx_commit_fix_values = dec_fix_values[0];
        lrx_commit_fix_hdr = dec_data[0][31:0];
        fixes_sent++;
      end
      ct_dec = ct_stream && txs_ct_want && dec_serial[0] == ct_serial;
      if (ct_dec) begin
        ct_decided = 1;
        ct_end_at = cycle + 2 + longint'(rand_range(ct_hold));
        ct_check = 1;
        ct_check_clean = dec_keep[0] && !dec_fix[0] && !ct_broken &&
            ct_wire_stack == dec_stack[0];
      end
      // A kept stream flit that cannot go out good is not held, so it is
      // queued at the tail below like any other flit. We count the ones a
      // correction moved to another stack, and those that found a flit of
      // that stack waiting.
      if (ct_dec && dec_keep[0] && !ct_check_clean && ct_wire_stack != dec_stack[0]) begin
        ct_restacked++;
        if (exp_q[dec_stack[0]].size() != 0) ct_restacked_behind++;
      end
      if (ct_dec && ct_check_clean) begin
        s = dec_stack[0];
        if (!sfb_credit_ok[s]) fail($sformatf("kept flit of stack %0d finds no credit", s));
        ct_held = 1;
        ct_held_kept = kept_total;
        kept_decided[kept_total] = cycle;
        kept_ls1[kept_total] = 0;
        kept_since[s]++;
        kept_total++;
        occ_tb[s]++;
        done_times.push_back(cycle);
      end else if (dec_keep[0]) begin
        s = dec_stack[0];
        if (!sfb_credit_ok[s]) fail($sformatf("kept flit of stack %0d finds no credit", s));
        // A flit that finds its queue empty is taken at once or within a few
        // cycles, so it is read from its landing slot.
        if (q_len_start[s] == 0 && !flushing && !early_pending && !pops_paused &&
            !(stall_on && s == stall) && chance(early_pct)) begin
          early_pending = 1;
          early_stack = s;
          early_take_at = cycle + 1 + longint'(rand_range(EARLY_WINDOW));
        end
        kept_decided[kept_total] = cycle;
        kept_ls1[kept_total] = dec_fix[0] && has_byte(dec_fix_bytes[0], 0) &&
            has_byte(dec_fix_bytes[0], 2);
        exp_q[s].push_back(dec_data[0]);
        exp_kept[s].push_back(kept_total);
        if (flushing && u_sfb.sfb_flush_active) late_kept++;
        kept_since[s]++;
        kept_total++;
        occ_tb[s]++;
        done_times.push_back(cycle);
      end
      void'(dec_due.pop_front());
      void'(dec_serial.pop_front());
      void'(dec_keep.pop_front());
      void'(dec_stack.pop_front());
      void'(dec_data.pop_front());
      void'(dec_fix.pop_front());
      void'(dec_fix_bytes.pop_front());
      void'(dec_fix_values.pop_front());
    end

    // a landing read accepted while another slot is being decided
    if (accepted && early && lrx_commit_valid) decision_cycle_reads++;

    // link events
    phases();

    // upstream beats
    send_beat();
  endtask

  // An early take reads first, ahead of the reads already waiting.
  task automatic pop_stack(input int s, input bit first);
    int e;
    e = head_of(s);
    txs_q_pop = 1'b1;
    txs_q_stack = s[1:0];
    if (held[e]) fail($sformatf("entry %0d popped while still held", e));
    held[e] = 1;
    held_stack[e] = s;
    entry_data[e] = exp_q[s].pop_front();
    entry_kept[e] = exp_kept[s].pop_front();
    free_sched[e] = 0;
    replayed[e] = 0;
    replay_sched[e] = 0;
    rd_pending[e] = 1;
    if (first) begin
      rd_queue.push_front(e);
      rd_replay.push_front(0);
    end else begin
      rd_queue.push_back(e);
      rd_replay.push_back(0);
    end
    if (chance(reread_pct)) begin
      rd_pending[e]++;
      if (first) begin
        rd_queue.insert(1, e);
        rd_replay.insert(1, 0);
      end else begin
        rd_queue.push_back(e);
        rd_replay.push_back(0);
      end
    end
    popped_total++;
  endtask

  function automatic bit has_byte(input logic [31:0] positions, input int position);
    for (int slot = 0; slot < 4; slot++) if (int'(positions[8*slot+:8]) == position) return 1;
    return 0;
  endfunction

  // A read accepted before commit_done of its flit is early: the RAM copy
  // is not written yet, so the flit comes from its landing slot.
  task automatic count_read(input int e, input bit replay, output bit early);
    int k;
    k = entry_kept[e];
    early = k >= written_total;
    if (early) land_reads++;
    if (cycle == kept_decided[k] + 1) first_cycle_reads++;
    if (replay) kept_read_replay[k] = 1;
    else if (early) kept_read_early[k] = 1;
    else kept_read_late[k] = 1;
    if (kept_ls1[k]) begin
      if (replay) ls1_replay_reads++;
      else if (early) ls1_early_reads++;
      else ls1_late_reads++;
    end
  endtask

  task automatic send_beat();
    longint due;
    int lag;
    if (lanes8 != 0 && cycle[0]) return;
    if (!tx_busy) begin
      if (pause || (payload_sent >= flits && replay_stack.size() == 0)) return;
      if (chance(gap_pct)) return;
      if (chance(skip_pct)) begin
        rxeb_rd_valid = 1'b1;
        rxeb_rd_tag   = {1'b1, 2'(rand_range(3))};
        return;
      end
      start_flit();
    end
    if (tx_malformed && tx_beat == 2) tx_beat = 3;
    rxeb_rd_valid = 1'b1;
    rxeb_rd_tag   = {1'b0, 2'(tx_beat)};
    rxeb_rd_data  = tx_wire[tx_beat*BEAT_W+:BEAT_W];
    stream_beat();
    if (tx_beat == 3) begin
      tx_busy = 0;
      lag = tx_late ? DECIDE_DELAY + SHADOW : DECIDE_DELAY;
      due = cycle + longint'(lag);
      if (dec_due.size() != 0 && due <= dec_due[$]) due = dec_due[$] + 1;
      dec_due.push_back(due);
      dec_serial.push_back(serial);
      dec_keep.push_back(tx_keep);
      dec_stack.push_back(tx_stack);
      dec_data.push_back(tx_data);
      dec_fix.push_back(tx_fix);
      dec_fix_bytes.push_back(tx_fix_bytes);
      dec_fix_values.push_back(tx_fix_values);
    end else begin
      tx_beat++;
    end
  endtask

  // A read accepted in cycle a puts its beats on the port in a + 2 to a + 5,
  // so a stream beat landing in a + 1 to a + 4 is lost.
  function automatic bit port_busy();
    foreach (acc_cycle[k]) if (acc_cycle[k] < cycle && acc_cycle[k] + 4 >= cycle) return 1;
    return 0;
  endfunction

  task automatic stream_beat();
    if (!txs_ct_want) return;
    if (tx_beat == 0 && !ct_stream && !ct_held) begin
      // only a payload flit starts a stream
      if (port_busy() || rxeb_rd_data[1:0] != 2'd1) return;
      ct_stream = 1;
      ct_open = 1;
      ct_broken = 0;
      ct_next_idx = 1;
      ct_serial = serial;
      ct_stack = tx_stack;
      ct_wire_stack = int'(rxeb_rd_data[3:2]);
      ct_data = tx_data;
      ct_decided = 0;
      ct_streams++;
      ct_expect = 1;
      ct_expect_idx = 0;
      ct_expect_data = rxeb_rd_data;
    end else if (ct_stream && ct_open) begin
      if (tx_beat == ct_next_idx) begin
        ct_next_idx++;
        ct_open = tx_beat != 3;
        if (!port_busy()) begin
          ct_expect = 1;
          ct_expect_idx = tx_beat;
          ct_expect_data = rxeb_rd_data;
        end
      end else begin
        ct_open = 0;
        ct_broken = 1;
      end
    end
  endtask

  // txs side of a cut-through: arm now and then, give the stream up now and
  // then, and settle a decided one a few cycles later, good only if clean.
  task automatic step_ct();
    bit stop;
    txs_ct_good = 1'b0;
    ct_release = 0;
    if (txs_ct_want) begin
      stop = flushing;
      if (ct_decided) stop = stop || cycle >= ct_end_at;
      // mrt_txs gives up an undecided stream while the queue of the stack in
      // its header holds a flit
      else if (ct_stream)
        stop = stop || chance(ct_quit_pct) || ct_wire_stack >= NUM_STACKS || sfb_q_valid[ct_wire_stack];
      else stop = stop || chance(10);
      if (stop) begin
        txs_ct_want = 1'b0;
        ct_release = 1;
        if (ct_held) begin
          int e;
          e = int'(sfb_ct_entry);
          if (sfb_ct_clean && chance(ct_good_pct)) begin
            // the copy went out good: the entry is on the ring, read once and freed
            txs_ct_good = 1'b1;
            if (held[e]) fail($sformatf("cut-through entry %0d already held", e));
            held[e] = 1;
            held_stack[e] = ct_stack;
            entry_data[e] = ct_data;
            entry_kept[e] = ct_held_kept;
            free_sched[e] = 0;
            replayed[e] = 1;
            replay_sched[e] = 0;
            rd_pending[e] = 1;
            rd_queue.push_back(e);
            rd_replay.push_back(1);
            popped_total++;
            ct_goods++;
          end else begin
            exp_q[ct_stack].push_front(ct_data);
            exp_kept[ct_stack].push_front(ct_held_kept);
            ct_fronts++;
          end
          ct_held = 0;
        end
        ct_stream = 0;
        ct_open = 0;
        ct_decided = 0;
      end
    end else if (ct_pct > 0 && !flushing && chance(ct_pct)) begin
      txs_ct_want = 1'b1;
    end
  endtask

  task automatic start_flit();
    int pick;
    int s;
    tx_busy = 1;
    tx_beat = 0;
    tx_malformed = 0;
    tx_keep = 0;
    tx_stack = 0;
    serial++;
    tx_data = random_flit(serial);
    if (replay_stack.size() != 0 && chance(50)) begin
      // a payload flit sent again after it arrived bad, without a credit
      tx_keep  = 1;
      tx_stack = replay_stack.pop_front();
      tx_data  = replay_data.pop_front();
      if (chance(bad_pct)) begin
        tx_keep = 0;
        replay_stack.push_back(tx_stack);
        replay_data.push_back(tx_data);
      end
    end else if (chance(payload_pct) && payload_sent < flits) begin
      pick = rand_range(NUM_STACKS - 1);
      for (int k = 0; k < NUM_STACKS && !tx_keep; k++) begin
        s = (pick + k) % NUM_STACKS;
        if (avail(s) > 0) begin
          tx_keep  = 1;
          tx_stack = s;
        end
      end
      if (tx_keep) begin
        // type and stack fields of the header, which a cut-through copy starts under
        tx_data[1:0] = 2'd1;
        tx_data[3:2] = 2'(tx_stack);
        used[tx_stack] = (used[tx_stack] + 1) & 255;
        payload_sent++;
        if (chance(bad_pct)) begin
          tx_keep = 0;
          replay_stack.push_back(tx_stack);
          replay_data.push_back(tx_data);
        end
      end
    end else if (chance(bad_pct)) begin
      tx_malformed = 1;
    end
    make_errors();
  endtask

  // A late flit arrives with up to four bytes in error anywhere in the flit
  // and is decided after the correction delay with their error values. The
  // flit committed and read back must be the one sent. With +ls1=1 every
  // corrected flit has errors at byte 2 (in the ACK field) and byte 0, which
  // the corrected header covers, and up to two more anywhere. With
  // +restack=N, N % of kept flits arrive late with an error in the stack
  // field, so the header on the wire names another stack.
  task automatic make_errors();
    int count;
    tx_wire = tx_data;
    tx_restack = tx_keep && ls1 == 0 && NUM_STACKS > 1 && chance(restack_pct);
    tx_late = tx_restack || chance(late_pct);
    tx_fix = tx_restack || (tx_late && !tx_malformed && chance(80));
    tx_fix_bytes = '0;
    tx_fix_values = '0;
    if (!tx_fix) return;
    count = (ls1 != 0) ? 2 + rand_range(2) : 1 + rand_range(3);
    for (int slot = 0; slot < count; slot++) begin
      logic [7:0] position;
      bit clash;
      do begin
        position = 8'(rand32());
        if (ls1 != 0 && slot == 0) position = 8'd2;
        if (ls1 != 0 && slot == 1) position = 8'd0;
        if (tx_restack && slot == 0) position = 8'd0;
        clash = 0;
        for (int other = 0; other < slot; other++)
          if (tx_fix_bytes[8*other+:8] == position) clash = 1;
      end while (clash);
      tx_fix_bytes[8*slot+:8] = position;
      tx_fix_values[8*slot+:8] = 8'(1 + rand_range(254));
      if (tx_restack && slot == 0) begin
        // the header arrives with the stack field of another stack
        int other;
        other = (tx_stack + 1 + rand_range(NUM_STACKS - 2)) % NUM_STACKS;
        tx_fix_values[7:0] = {4'(rand32()), 2'(other ^ tx_stack), 2'b00};
      end
      tx_wire[8*position+:8] ^= tx_fix_values[8*slot+:8];
    end
  endtask

  // Flush, clear, stall release and the end of the run. A live flush keeps
  // the sender running and frees every held entry at once, as the replay
  // ring does at a link down, so new flits are committed while the drain
  // waits. They must stay queued behind the dropped ones.
  task automatic phases();
    bit start;
    if (flush_at > 0 && !flush_done && kept_total >= flush_at) begin
      if (flush_live == 0) pause = 1;
      // with cut-through on, a live flush waits for an entry held out of its queue
      if (flush_live != 0)
        start = !lrx_commit_valid && !txs_q_pop && !early_pending && (ct_pct == 0 || ct_held);
      else start = decisions_idle() && !early_pending;
      if (!flushing && start) begin
        flushing = 1;
        pops_paused = 1;
        sfb_flush = 1'b1;
        drop_expect = 0;
        dropped_count = 0;
        late_kept = 0;
        // a held entry joins its queue at the head and is dropped with it
        if (ct_held) begin
          exp_q[ct_stack].push_front(ct_data);
          exp_kept[ct_stack].push_front(ct_held_kept);
          ct_held = 0;
          ct_flush_fronts++;
        end
        for (int s = 0; s < NUM_STACKS; s++) begin
          doomed[s] = exp_q[s].size();
          drop_expect += doomed[s];
        end
        if (flush_live != 0) begin
          rush_frees = 1;
          for (int e = 0; e < SFB_DEPTH; e++) if (free_sched[e]) free_due[e] = cycle;
        end
      end
      return;
    end

    if (clear_at > 0 && !clear_done && kept_total >= clear_at) begin
      pause = 1;
      if (decisions_idle()) begin
        sfb_clear = 1'b1;
        for (int s = 0; s < NUM_STACKS; s++) begin
          granted[s] = 0;
          kept_since[s] = 0;
          cr_prev[s] = 0;
          seen[s] = 0;
          used[s] = 0;
        end
        cr_history.delete();
        // a fresh link-up empties the sender's replay ring as well
        replay_stack.delete();
        replay_data.delete();
        clear_done = 1;
        pause = 0;
        $display("clear at cycle %0d", cycle);
      end
      return;
    end

    if (payload_sent < flits || !traffic_idle()) begin
      quiet_wait = 0;
      return;
    end
    quiet_wait++;
    if (quiet_wait < 2 * SFB_DEPTH + 16) return;
    quiet_wait = 0;
    check_saturated(stall_on ? "stalled stack held" : "idle");
    if (stall_on) begin
      $display("stack %0d released at cycle %0d with %0d flits queued", stall, cycle,
               exp_q[stall].size());
      stall_on = 0;
      return;
    end
    finish();
  endtask

  // the drain is over when the sfb says so and every queued flit was dropped
  task automatic flush_end();
    if (dropped_count != drop_expect || u_sfb.sfb_flush_active) return;
    for (int s = 0; s < NUM_STACKS; s++) begin
      occ_tb[s] -= doomed[s];
      repeat (doomed[s]) begin
        void'(exp_q[s].pop_front());
        void'(exp_kept[s].pop_front());
      end
    end
    flushing = 0;
    flush_done = 1;
    pops_paused = 0;
    pause = 0;
    rush_frees = 0;
    $display("flush at cycle %0d dropped %0d flits, kept %0d committed during the drain", cycle,
             drop_expect, late_kept);
    if (flush_live != 0 && late_kept == 0) fail("no flit was committed during the drain");
  endtask

  task automatic finish();
    int outstanding;
    outstanding = 0;
    for (int s = 0; s < NUM_STACKS; s++) begin
      if (occ_tb[s] != 0) fail($sformatf("stack %0d still occupies %0d entries", s, occ_tb[s]));
      outstanding += granted[s] - kept_since[s];
    end
    if (outstanding != RESERVE * NUM_STACKS + ((cap_sum < POOL) ? cap_sum : POOL)) begin
      fail($sformatf("%0d credits outstanding when idle", outstanding));
    end
    if (!sfb_empty && !txs_ct_want) fail("sfb_empty low when idle");
    if (ct_pct > 0) begin
      $display("cut-through: %0d streams, %0d beats, %0d good, %0d back at the queue head, %0d dropped at a flush",
               ct_streams, ct_beats, ct_goods, ct_fronts, ct_flush_fronts);
      if (ct_goods == 0 || ct_fronts == 0) fail("no cut-through copy went good, or none went back");
      if (flush_at > 0 && ct_flush_fronts == 0) fail("no held entry met the flush");
      $display("cut-through: %0d kept under another stack than their header, %0d behind a waiting flit of it",
               ct_restacked, ct_restacked_behind);
      if (restack_pct > 0 && ct_restacked_behind == 0)
        fail("no stream flit was moved to a stack with a flit waiting in its queue");
    end
    if (done_times.size() != 0) fail("kept flits without commit_done");
    if (popped_total != freed_total) fail("popped and freed entries differ");
    if (flush_at > 0 && !flush_done) fail("flush never ran");
    if (clear_at > 0 && !clear_done) fail("clear never ran");
    if (late_pct > 0 && fixes_sent == 0) fail("no corrected flit was committed");
    if (early_pct > 0 && land_reads == 0) fail("no read found its flit before the RAM copy");
    begin
      int ls1_whole;
      ls1_whole = 0;
      foreach (kept_ls1[k]) begin
        if (kept_ls1[k] && kept_read_early.exists(k) && kept_read_late.exists(k) &&
            kept_read_replay.exists(k))
          ls1_whole++;
      end
      if (ls1 != 0) begin
        if (ls1_whole == 0)
          fail("no flit corrected at bytes 0 and 2 was read early, after its copy and in a replay");
        if (first_cycle_reads == 0) fail("no read in the first cycle its flit was queued");
        if (decision_cycle_reads == 0) fail("no early read in the cycle of another decision");
      end
      $display(
          "reads: %0d early, %0d in the first cycle, %0d in a decision cycle; corrected at bytes 0 and 2: %0d early, %0d after the copy, %0d replays, %0d flits read all three ways",
          land_reads, first_cycle_reads, decision_cycle_reads, ls1_early_reads, ls1_late_reads,
          ls1_replay_reads, ls1_whole);
    end
    if (errors == 0) begin
      $display(
          "PASS tb_sfb: %0d flits sent, %0d kept, %0d corrected, %0d popped, %0d early takes, %0d early reads, landing peak %0d slots, NUM_STACKS %0d, SFB_DEPTH %0d, seed %0d",
          payload_sent, kept_total, fixes_sent, popped_total, early_taken, land_reads, land_peak,
          NUM_STACKS, SFB_DEPTH, seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_sfb: %0d errors", errors);
    end
  endtask

endmodule
