// Testbench for mrt_txs and mrt_rply of one transmit port, with stubs for the sfb, the receiver and mrt_ftx.
module tb_txs;

  parameter int NUM_STACKS = 4;
  parameter int SFB_DEPTH = 64;
  parameter int RPLY_DEPTH = 64;

  localparam int NS = NUM_STACKS;
  localparam int EW = $clog2(SFB_DEPTH);
  localparam int BEAT_W = 512;
  localparam int FLIT_W = 2048;
  localparam int CRC_BIT = 1952;
  localparam int MAX_REPORTS = 20;
  localparam int REPLAY_LIMIT = 9;  // beat offered, then 2 cycles to the wire, inside 12 of the NAK
  localparam int HIST = 4;

  // run options
  int unsigned seed = 1;
  int cycles = 20000;
  int lanes = 16;
  int land_lanes = 0;
  int load_pct = 60;
  int loss_pct = 2;
  int nak_every = 0;
  int timeout_every = 0;
  int oow_every = 0;
  int retrain_every = 0;
  int flush_at = 0;
  bit flush_ack = 0;
  int chan_delay = 10;
  int drain_pct = 50;
  int rx_cap = 8;
  logic [12:0] skip_interval = 13'd256;
  int quantum = 32'h01010101;
  bit latency_mode = 0;
  bit drr_check = 0;
  int min_throughput = 0;
  int nakreq_pct = 2;
  int copy_lag = 10;
  int rd_phase = 0;
  int ack_hold_every = 0;
  int ack_hold_len = 0;
  int ack_in_replay = 0;
  int ack_in_replay_seen = 0;
  int min_acked_reads = 0;
  bit newest_first = 0;
  int worst_case = 0;
  int worst_rounds = 3;
  int hold_lead = 0;
  int hold_drop_pct = 0;
  int credit_step_pct = 3;
  bit ct_mode = 0;
  int ct_bad_pct = 0;
  int ct_min = 20;
  int ct_retrain_pct = 0;
  int ct_lat_least = 0;
  int ct_meet_pct = 0;

  // clock and reset
  logic clk;
  /* verilator lint_off SYNCASYNCNET */  // the bound checkers sample rst_n in disable iff
  logic rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT signals
  logic txs_enable = 1'b0;
  logic txs_clear = 1'b0;
  logic [12:0] cfg_skip_interval;
  logic [NS*8-1:0] cfg_drr_quantum;
  logic [7:0] lrx_ack_seq = 8'hFF;
  logic lrx_nak_req = 1'b0;
  logic txs_nak_sent;
  logic lrx_cr_valid = 1'b0;
  logic [1:0] lrx_cr_stack = '0;
  logic [7:0] lrx_cr_count = '0;
  logic lrx_rxack_valid = 1'b0;
  logic [7:0] lrx_rxack_seq = '0;
  logic lrx_rxack_nak = 1'b0;
  logic lrx_timeout = 1'b0;
  logic [NS*8-1:0] txs_cr_count = '0;
  logic cfg_ct_en = 1'b0;
  logic trn_nbr_null_ok = 1'b0;
  logic txs_ct_want;
  logic txs_ct_good;
  logic sfb_ct_valid = 1'b0;
  logic sfb_ct_first = 1'b0;
  logic sfb_ct_decided = 1'b0;
  logic sfb_ct_clean = 1'b0;
  logic [EW-1:0] sfb_ct_entry = '0;
  logic txs_ev_ct_good;
  logic txs_ev_ct_null;
  logic lrx_hold_valid = 1'b0;
  logic [1:0] lrx_hold_stack = '0;
  logic [NS-1:0] sfb_q_valid = '0;
  logic [NS*EW-1:0] sfb_q_head = '0;
  logic txs_q_pop;
  logic [1:0] txs_q_stack;
  logic txs_rd_valid;
  logic [EW-1:0] txs_rd_entry;
  logic sfb_rd_ready = 1'b0;
  logic sfb_rd_valid = 1'b0;
  logic [1:0] sfb_rd_idx = '0;
  logic [BEAT_W-1:0] sfb_rd_data = '0;
  logic txs_push_valid;
  logic [EW-1:0] txs_push_entry;
  logic [1:0] txs_push_stack;
  logic [7:0] rply_next_seq;
  logic rply_full;
  logic rply_replay_valid;
  logic [EW-1:0] rply_replay_entry;
  logic [1:0] rply_replay_stack;
  logic [7:0] rply_replay_seq;
  logic txs_replay_pop;
  logic rply_replay_start;
  logic txs_rewind;
  logic ftx_beat_ready = 1'b0;
  logic [1:0] txs_beat_kind;
  logic [1:0] txs_beat_idx;
  logic [BEAT_W-1:0] txs_beat_data;
  logic txs_ev_flit;
  logic txs_ev_nop;
  logic txs_ev_replay;
  logic rply_free_valid;
  logic [EW-1:0] rply_free_entry;
  logic rply_outstanding;
  logic rply_progress;
  logic rply_clear = 1'b0;
  logic rply_flush = 1'b0;
  logic rply_dropped;
  logic rply_nak_rcvd;
  logic rply_proto_err;
  logic rply_empty;
  /* verilator lint_off UNUSEDSIGNAL */  // for the error log, not checked here
  logic [EW-1:0] rply_oldest_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] rply_oldest_seq;

  mrt_txs #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH)
  ) u_txs (
      .clk              (clk),
      .rst_n            (rst_n),
      .txs_enable       (txs_enable),
      .txs_clear        (txs_clear),
      .txs_width8       (lanes == 8),
      .cfg_skip_interval(cfg_skip_interval),
      .cfg_drr_quantum  (cfg_drr_quantum),
      .lrx_ack_seq      (lrx_ack_seq),
      .lrx_nak_req      (lrx_nak_req),
      .txs_nak_sent     (txs_nak_sent),
      .lrx_cr_valid     (lrx_cr_valid),
      .lrx_cr_stack     (lrx_cr_stack),
      .lrx_cr_count     (lrx_cr_count),
      .lrx_rxack_valid  (lrx_rxack_valid),
      .lrx_rxack_nak    (lrx_rxack_nak),
      .lrx_timeout      (lrx_timeout),
      .txs_cr_count     (txs_cr_count),
      .cfg_ct_en        (cfg_ct_en),
      .trn_nbr_null_ok  (trn_nbr_null_ok),
      .trn_far_width8   (land_lanes == 8),
      .lrx_hold_valid   (lrx_hold_valid),
      .lrx_hold_stack   (lrx_hold_stack),
      .sfb_q_valid      (sfb_q_valid),
      .sfb_q_head       (sfb_q_head),
      .txs_q_pop        (txs_q_pop),
      .txs_q_stack      (txs_q_stack),
      .txs_rd_valid     (txs_rd_valid),
      .txs_rd_entry     (txs_rd_entry),
      .sfb_rd_ready     (sfb_rd_ready),
      .sfb_rd_valid     (sfb_rd_valid),
      .sfb_rd_idx       (sfb_rd_idx),
      .sfb_rd_data      (sfb_rd_data),
      .txs_ct_want      (txs_ct_want),
      .txs_ct_good      (txs_ct_good),
      .sfb_ct_valid     (sfb_ct_valid),
      .sfb_ct_first     (sfb_ct_first),
      .sfb_ct_decided   (sfb_ct_decided),
      .sfb_ct_clean     (sfb_ct_clean),
      .sfb_ct_entry     (sfb_ct_entry),
      .txs_push_valid   (txs_push_valid),
      .txs_push_entry   (txs_push_entry),
      .txs_push_stack   (txs_push_stack),
      .rply_next_seq    (rply_next_seq),
      .rply_full        (rply_full),
      .rply_replay_valid(rply_replay_valid),
      .rply_replay_entry(rply_replay_entry),
      .rply_replay_stack(rply_replay_stack),
      .rply_replay_seq  (rply_replay_seq),
      .txs_replay_pop   (txs_replay_pop),
      .rply_replay_start(rply_replay_start),
      .txs_rewind       (txs_rewind),
      .ftx_beat_ready   (ftx_beat_ready),
      .txs_beat_kind    (txs_beat_kind),
      .txs_beat_idx     (txs_beat_idx),
      .txs_beat_data    (txs_beat_data),
      .txs_ev_flit      (txs_ev_flit),
      .txs_ev_nop       (txs_ev_nop),
      .txs_ev_replay    (txs_ev_replay),
      .txs_ev_ct_good   (txs_ev_ct_good),
      .txs_ev_ct_null   (txs_ev_ct_null)
  );

  mrt_rply #(
      .RPLY_DEPTH(RPLY_DEPTH),
      .SFB_DEPTH (SFB_DEPTH)
  ) u_rply (
      .clk              (clk),
      .rst_n            (rst_n),
      .txs_push_valid   (txs_push_valid),
      .txs_push_entry   (txs_push_entry),
      .txs_push_stack   (txs_push_stack),
      .rply_next_seq    (rply_next_seq),
      .rply_full        (rply_full),
      .rply_replay_valid(rply_replay_valid),
      .rply_replay_entry(rply_replay_entry),
      .rply_replay_stack(rply_replay_stack),
      .rply_replay_seq  (rply_replay_seq),
      .txs_replay_pop   (txs_replay_pop),
      .txs_rewind       (txs_rewind),
      .rply_replay_start(rply_replay_start),
      .rply_free_valid  (rply_free_valid),
      .rply_free_entry  (rply_free_entry),
      .lrx_rxack_valid  (lrx_rxack_valid),
      .lrx_rxack_seq    (lrx_rxack_seq),
      .lrx_rxack_nak    (lrx_rxack_nak),
      .lrx_timeout      (lrx_timeout),
      .rply_outstanding (rply_outstanding),
      .rply_progress    (rply_progress),
      .rply_clear       (rply_clear),
      .rply_flush       (rply_flush),
      .rply_dropped     (rply_dropped),
      .rply_nak_rcvd    (rply_nak_rcvd),
      .rply_proto_err   (rply_proto_err),
      .rply_empty       (rply_empty),
      .rply_oldest_entry(rply_oldest_entry),
      .rply_oldest_seq  (rply_oldest_seq)
  );

  // reporting
  int errors = 0;
  int cyc;

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("FAIL %s at cycle %0d", what, cyc);
  endtask

  // xorshift, so runs repeat on every simulator
  int unsigned rng_state;

  function automatic int unsigned next_rand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int below(input int limit);
    if (limit <= 1) return 0;
    return int'(next_rand() % limit);
  endfunction

  function automatic bit chance(input int pct);
    return below(100) < pct;
  endfunction

  // CRC-32 as zlib computes it, bit by bit over bytes 0 to 243
  function automatic logic [31:0] crc32_flit(input logic [FLIT_W-1:0] flit);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 244; b++) begin
      crc ^= {24'h0, flit[8*b+:8]};
      for (int k = 0; k < 8; k++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic logic [7:0] seq_diff(input logic [7:0] a, input logic [7:0] b);
    return a - b;
  endfunction

  // ---------------------------------------------------------------------
  // sfb stub: entries, stack queues, RAM copies and the read port
  // ---------------------------------------------------------------------
  localparam int ST_FREE = 0;
  localparam int ST_QUEUED = 1;
  localparam int ST_RING = 2;

  logic [FLIT_W-1:0] flit_mem[SFB_DEPTH];
  logic [FLIT_W-1:0] ram_mem[SFB_DEPTH];
  int entry_state[SFB_DEPTH];
  int copy_due[SFB_DEPTH];
  int shown_at[SFB_DEPTH];
  int free_list[$];
  int free_soon[$];
  int read_last_pair[SFB_DEPTH];
  int acked_last_pair[SFB_DEPTH];
  int stack_q[NS][$];
  int ring_order[$];
  int produced[NS];
  int delivered[NS];
  int next_id[NS];
  bit produce_stop = 0;
  bit return_stop = 0;
  int last_accept = -100;
  logic [BEAT_W-1:0] rd_beat[8];
  int rd_idx[8];
  int rd_at[8];

  // RAM copies in commit order, at least four cycles apart as the sfb writes them
  typedef struct {
    int due;
    int entry;
    logic [FLIT_W-1:0] flit;
  } copy_item_t;
  copy_item_t copy_q[$];
  int last_copy = 0;
  int land_reads = 0;
  int ram_reads = 0;
  int fresh_reads = 0;
  int acked_reuses = 0;

  function automatic logic [FLIT_W-1:0] make_flit(input logic [7:0] stack, input logic [23:0] id);
    logic [FLIT_W-1:0] flit;
    logic [31:0] hdr;
    for (int w = 0; w < FLIT_W / 32; w++) flit[32*w+:32] = next_rand();
    hdr = next_rand();
    hdr[1:0] = 2'd1;
    hdr[3:2] = stack[1:0];
    flit[31:0] = hdr;
    // stack and sequence order id in the first payload word
    flit[63:32] = {stack, id};
    flit[CRC_BIT+:32] = crc32_flit(flit);
    return flit;
  endfunction

  // ---------------------------------------------------------------------
  // sender model: what the tb knows was pushed and acknowledged
  // ---------------------------------------------------------------------
  logic [7:0] tb_next = 0;
  logic [7:0] tb_oldest = 0;
  logic [FLIT_W-1:0] seq_flit[256];
  int seq_stack[256];
  int cr_limit[NS];
  int cr_limit_next[NS];
  int cr_limit_stage[NS];
  int cr_used[NS];
  int pushes = 0;
  int picks[NS];

  // ---------------------------------------------------------------------
  // wire side: ftx stub and flit assembly
  // ---------------------------------------------------------------------
  int data_mode = 0;
  int half = 0;
  int exp_idx = 0;
  logic [FLIT_W-1:0] asm_flit;
  logic [7:0] wire_next = 0;
  int slots_payload = 0;
  int slots_nop = 0;
  int skips = 0;
  int slot_replays = 0;

  typedef struct {
    int arrive;
    logic [FLIT_W-1:0] flit;
    bit acked_copy;
  } wire_item_t;
  wire_item_t wire_q[$];
  bit asm_acked_copy = 0;

  // sequence numbers of replay reads that an ACK of the same cycle covers, until their copy starts
  logic [7:0] acked_pending[$];
  int acked_reads = 0;
  int copies_sent = 0;
  int copies_dropped = 0;
  int copies_lost = 0;
  int copies_taken_back = 0;

  // header history, indexed by cycle modulo HIST
  logic [7:0] hist_ack[HIST];
  logic hist_nak[HIST];
  logic [NS*8-1:0] hist_cr[HIST];
  int cr_prev = NS - 1;
  logic [7:0] cr_sent[NS];

  // NAK requests of this port's receiver
  int nak_headers = 0;
  int nakreq_count = 0;
  bit tb_nak_armed = 1;
  bit nak_taken_now = 0;
  int nakreq_age = 0;

  // ---------------------------------------------------------------------
  // downstream receiver and return path
  // ---------------------------------------------------------------------
  logic [7:0] rx_expected = 0;
  bit rx_nak_state = 0;
  bit rx_nak_owed = 0;
  int rx_occupancy[NS];
  int rx_granted[NS];
  int rx_last_id[NS];
  int rx_cr_turn = 0;
  int ret_next = 0;
  bit rx_ack_held = 0;
  logic [7:0] rx_ack_hold = 0;

  typedef struct {
    int arrive;
    logic [7:0] ack;
    logic nak;
    logic [1:0] cr_stack;
    logic [7:0] cr_count;
    bit oow;
    bit timeout;
    bit directed;
  } ret_item_t;
  ret_item_t ret_q[$];

  // NAK naming the flit before the oldest, so every unacknowledged flit goes again
  function automatic ret_item_t nak_item(input bit directed);
    nak_item.arrive = cyc;
    nak_item.ack = tb_oldest - 1;
    nak_item.nak = 1'b1;
    nak_item.cr_stack = 0;
    nak_item.cr_count = 8'(rx_granted[0]);
    nak_item.oow = 0;
    nak_item.timeout = 0;
    nak_item.directed = directed;
  endfunction

  // replay bound
  bit replay_wait = 0;
  int replay_from = 0;
  logic [7:0] replay_expect = 0;
  bit replay_check_seq = 0;
  int replay_worst = 0;
  int replay_count = 0;

  // directed replay worst cases: a NAK placed against a flit on the wire (case 1) or against
  // the skip sets sent while a chosen flit is read (case 2), at each cycle offset and at each of
  // the last three flit slots before an interval skip set
  localparam int WARMUP = 3000;
  localparam int SLOTS = 3;
  localparam int OFFSETS = 8;
  localparam int ST_ARMED = 0;
  localparam int ST_INJECTED = 1;
  localparam int ST_SCHEDULED = 2;
  localparam int ST_DRIVEN = 3;
  localparam int ST_REPLAY = 4;
  int units_since_skip = 0;
  int skip_gap = 0;
  int case_state = ST_ARMED;
  int case_round = 0;
  int case_slot = 0;
  int case_offset = 0;
  int case_ref = 0;
  int case_drive = 0;
  int case_accept = 0;
  int case_abandoned = 0;
  int case_no_wait = 0;
  int case_attempt = 0;
  int unit_seen = 0;
  int case_count[SLOTS][OFFSETS];
  int case_worst[SLOTS][OFFSETS];
  string case_trace[SLOTS][OFFSETS];
  // recent starts on the offer side: cycle and kind (0 NOP, 1 payload, 2 skip set)
  int start_cycle[$];
  int start_kind[$];

  // latency from the first cycle a queue shows the flit to its first beat taken
  bit lat_waiting = 0;
  int lat_seen_cycle = 0;
  int ready_parity = 0;
  int lat_best = 1000;
  int lat_worst = 0;
  int lat_count = 0;
  int last_payload = 0;
  int replay_timer = 0;

  // A commit can be announced hold_lead cycles ahead, as the far receiver
  // does once the flit's header has landed, and some announced flits are
  // dropped instead. Latency samples whose commit met an active hold are
  // counted apart.
  int hold_due = 0;
  int hold_for = 0;
  bit hold_drop = 0;
  int holds = 0;
  int hold_drops = 0;
  bit lat_held = 0;
  int held_best = 1000;
  int held_worst = 0;
  int held_count = 0;

  // link episodes
  int down = 0;
  int down_until = 0;
  int flush_expect = 0;
  int dropped_count = 0;
  bit flush_drain = 0;
  int flush_keep = 0;
  int flush_freed = 0;
  int flush_mixed = 0;
  int held_at_flush = 0;
  int expect_proto_err = 0;
  int link_start = 0;
  int proto_err_seen;
  int free_wait = 0;

  // ---------------------------------------------------------------------
  // one clock step of every stub
  // ---------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      cyc <= cyc + 1;
    end
  end

  task automatic step_sfb();
    // an entry freed in one cycle can be allocated from the next
    while (free_soon.size() > 0) free_list.push_back(free_soon.pop_front());

    // pops and pushes
    if (txs_q_pop) begin
      int entry;
      if (!txs_push_valid) fail("pop without push");
      if (stack_q[txs_q_stack].size() == 0) begin
        fail($sformatf("pop of empty stack %0d", txs_q_stack));
      end else begin
        entry = stack_q[txs_q_stack].pop_front();
        if (entry != int'(txs_push_entry)) fail("push entry is not the queue head");
        if (txs_push_stack != txs_q_stack) fail("push stack differs from pop stack");
        if (!txs_rd_valid || txs_rd_entry != txs_push_entry) fail("new flit not read as it is taken");
        entry_state[entry] = ST_RING;
        ring_order.push_back(entry);
        if (rply_next_seq != tb_next) fail("push sequence number");
        seq_flit[tb_next]  = flit_mem[entry];
        seq_stack[tb_next] = int'(txs_q_stack);
        if (entry == meet_entry) begin
          meet_seq = tb_next;
          meet_popped = 1;
        end
        if (cr_used[txs_q_stack] >= cr_limit[txs_q_stack]) begin
          fail($sformatf("send of stack %0d without credit", txs_q_stack));
        end
        cr_used[txs_q_stack]++;
        picks[txs_q_stack]++;
        tb_next = tb_next + 1;
        pushes++;
        if (seq_diff(
                tb_next, tb_oldest
            ) > 8'd127 || int'(seq_diff(
                tb_next, tb_oldest
            )) > RPLY_DEPTH) begin
          fail("more flits unacknowledged than allowed");
        end
      end
    end else if (txs_push_valid && ct_mode) begin
      int entry;
      entry = int'(txs_push_entry);
      if (entry != held_entry) fail($sformatf("ring push of entry %0d, the cut-through flit holds %0d",
                                              entry, held_entry));
      if (int'(txs_push_stack) != held_stack_ct) fail("cut-through push with another stack");
      entry_state[entry] = ST_RING;
      ring_order.push_back(entry);
      if (rply_next_seq != tb_next) fail("cut-through push sequence number");
      seq_flit[tb_next]  = flit_mem[entry];
      seq_stack[tb_next] = held_stack_ct;
      if (cr_used[held_stack_ct] >= cr_limit[held_stack_ct]) begin
        fail($sformatf("cut-through flit of stack %0d sent without credit", held_stack_ct));
      end
      cr_used[held_stack_ct]++;
      tb_next = tb_next + 1;
      pushes++;
      ct_pushes++;
      // a good copy counts when its last beat is loaded, like FLITS_TX
      slots_payload++;
      slots_first++;
      wire_next = wire_next + 1;
    end else if (txs_push_valid) begin
      fail("push without pop");
    end

    // frees, in push order
    if (rply_free_valid) begin
      int entry;
      entry = int'(rply_free_entry);
      if (ring_order.size() == 0 || ring_order[0] != entry) begin
        fail($sformatf("free of entry %0d out of order", entry));
      end else begin
        void'(ring_order.pop_front());
      end
      if (entry_state[entry] != ST_RING) fail("free of an entry not in the ring");
      entry_state[entry] = ST_FREE;
      free_soon.push_back(entry);
      if (rply_dropped) dropped_count++;
      // after a flush the acknowledged flits leave first, then the unacknowledged ones as drops
      if (flush_drain) begin
        flush_freed++;
        if (flush_keep > 0) begin
          if (rply_dropped) fail($sformatf("acknowledged entry %0d dropped at link down", entry));
          flush_keep--;
        end else if (!rply_dropped) begin
          fail($sformatf("unacknowledged entry %0d freed without a drop at link down", entry));
        end
      end else if (rply_dropped) begin
        fail("drop outside a link down");
      end
    end else if (rply_dropped) begin
      fail("drop without free");
    end
    // acknowledged flits leave the ring one per cycle
    if (ring_order.size() > int'(seq_diff(tb_next, tb_oldest)) && down == 0) begin
      free_wait++;
      if (free_wait == 2 * RPLY_DEPTH + 16) fail("acknowledged flits not freed");
    end else begin
      free_wait = 0;
    end

    // RAM copies written by now
    while (copy_q.size() > 0 && copy_q[0].due <= cyc) begin
      copy_item_t item;
      item = copy_q.pop_front();
      ram_mem[item.entry] = item.flit;
    end

    // Reads: accepted in the read phase, four beats from two cycles later. An
    // entry whose RAM copy is not written yet is read from its landing slot with
    // the same timing. The RAM holds the previous flit of the entry until then.
    if (txs_rd_valid) begin
      logic [FLIT_W-1:0] source;
      int entry;
      entry = int'(txs_rd_entry);
      if (!sfb_rd_ready) fail("read request while not ready");
      if (entry_state[entry] != ST_RING) fail("read of an entry not taken");
      if (cyc < copy_due[entry]) begin
        source = flit_mem[entry];
        land_reads++;
      end else begin
        source = ram_mem[entry];
        ram_reads++;
      end
      if (cyc == shown_at[entry]) fresh_reads++;
      read_last_pair[entry] = cyc + 2;
      last_accept = cyc;
      for (int k = 0; k < 4; k++) begin
        rd_at[(cyc+2+k)%8]   = cyc + 2 + k;
        rd_idx[(cyc+2+k)%8]  = k;
        rd_beat[(cyc+2+k)%8] = source[BEAT_W*k+:BEAT_W];
      end
    end
    sfb_ct_valid <= 1'b0;
    if (rd_at[(cyc+1)%8] == cyc + 1) begin
      sfb_rd_valid <= 1'b1;
      sfb_rd_idx   <= 2'(rd_idx[(cyc+1)%8]);
      sfb_rd_data  <= rd_beat[(cyc+1)%8];
    end else begin
      sfb_rd_valid <= 1'b0;
    end
    sfb_rd_ready  <= ((cyc + 1) % 2 == rd_phase) && (cyc + 1 - last_accept >= 4);

    // commits from upstream
    if (ct_mode) begin
      step_landing(rd_at[(cyc+1)%8] == cyc + 1);
    end else if (hold_due != 0) begin
      if (cyc >= hold_due || flushed_hold()) begin
        lrx_hold_valid <= 1'b0;
        hold_due = 0;
        if (hold_drop || flushed_hold() || free_list.size() == 0) begin
          hold_drops++;
          lat_waiting = 0;
        end else begin
          if (latency_mode) lat_held = u_txs.txs_hold;
          commit(hold_for);
        end
      end
    end else if (!produce_stop && !flushed_hold() && worst_case != 2 && chance(
            load_pct
        ) && free_list.size() > 0) begin
      logic [1:0] stack;
      stack = 2'(below(NS));
      if (stack_q[stack].size() < SFB_DEPTH / NS - 2 &&
          (!latency_mode || (stack_q[stack].size() == 0 && idle_for_latency()))) begin
        if (latency_mode) begin
          lat_waiting = 1;
          lat_seen_cycle = cyc + 1 + hold_lead;
          lat_held = 1'b0;
        end
        if (hold_lead > 0) begin
          lrx_hold_valid <= 1'b1;
          lrx_hold_stack <= stack;
          hold_due = cyc + hold_lead;
          hold_for = int'(stack);
          hold_drop = chance(hold_drop_pct);
          holds++;
        end else begin
          commit(int'(stack));
        end
      end
    end

    for (int s = 0; s < NS; s++) begin
      sfb_q_valid[s] <= stack_q[s].size() > 0;
      sfb_q_head[EW*s+:EW] <= (stack_q[s].size() > 0) ? EW'(stack_q[s][0]) : '0;
      if (stack_q[s].size() > 0 && shown_at[stack_q[s][0]] < 0) shown_at[stack_q[s][0]] = cyc + 1;
    end
  endtask

  // ---------------------------------------------------------------------
  // cut-through: a flit landing beat by beat, the stream to the read port,
  // the decision, and the entry kept clean held out of its queue until the
  // txs settles its copy
  // ---------------------------------------------------------------------
  localparam int LAND_CLEAN = 0;
  localparam int LAND_FIXED = 1;
  localparam int LAND_FAILED = 2;
  localparam int LAND_LOST = 3;

  bit land_on = 0;
  bit land_stream = 0;
  int land_t0 = 0;
  int land_step = 1;
  int land_dec_at = 0;
  int land_kind = 0;
  int land_lost = 0;
  int land_stack = 0;
  logic [FLIT_W-1:0] land_flit;
  logic [FLIT_W-1:0] land_wire;
  int held_entry = -1;
  int held_stack_ct = 0;
  int stream_t0 = 0;
  int ct_streams = 0;
  int ct_pushes = 0;
  int ct_fronts = 0;
  int ct_wire_good = 0;
  int ct_wire_null = 0;
  int ct_ev_good = 0;
  int ct_ev_null = 0;
  int ct_lat_best = 1000;
  int ct_lat_worst = 0;
  int ct_retrains = 0;
  int ct_kind_null[4];
  bit ct_on_wire = 0;
  int ct_wire_kind = 0;

  // A flit committed straight to its queue just as a stream starts, the way
  // a flit decided after a correction meets the stream of the flit behind
  // it. That stream has no hold yet, since the far receiver's E moves only
  // with the commit. The flit takes another stack than the landing one,
  // whose next flit number is already spent.
  bit land_meet = 0;
  int meet_due = -1;
  int meet_entry = -1;
  logic [7:0] meet_seq = 0;
  bit meet_popped = 0;
  int meets = 0;
  int meets_pending = 0;
  int meets_dropped = 0;
  int meet_worst = 0;

  task automatic step_meet();
    if (meet_entry >= 0 && cyc == shown_at[meet_entry] && u_txs.txs_ct_state_q == 2'd1) meets_pending++;
    // a replay or a full ring may keep the flit back, so such meetings do not count
    if (meet_entry >= 0 && (rply_replay_valid || rply_replay_start || rply_full || down != 0)) begin
      meet_entry = -1;
      meets_dropped++;
    end
    if (meet_due >= 0 && cyc == meet_due) begin
      int picked;
      int options;
      meet_due = -1;
      picked = -1;
      options = 0;
      for (int s = 0; s < NS; s++) begin
        if (s != land_stack && stack_q[s].size() == 0 && cr_used[s] < cr_limit[s]) begin
          options++;
          if (below(options) == 0) picked = s;
        end
      end
      if (picked >= 0 && free_list.size() > 0 && meet_entry < 0) begin
        commit(picked);
        meet_entry = stack_q[picked][$];
        meet_popped = 0;
        meets++;
      end
    end
  endtask

  task automatic step_landing(input bit read_beat_next);
    int entry;
    int k;

    step_meet();

    // the stream ends when the txs no longer wants it
    if (land_stream && !txs_ct_want) begin
      land_stream = 0;
      sfb_ct_decided <= 1'b0;
      sfb_ct_clean <= 1'b0;
      if (held_entry >= 0) begin
        if (!txs_ct_good) begin
          stack_q[held_stack_ct].push_front(held_entry);
          ct_fronts++;
        end else if (entry_state[held_entry] != ST_RING) begin
          fail("good cut-through copy not on the ring");
        end
        held_entry = -1;
      end
    end else if (txs_ct_good) begin
      fail("good cut-through copy while the stream goes on");
    end

    // a new flit starts landing
    if (!land_on && !land_stream && !produce_stop && !flushed_hold() && chance(load_pct) &&
        free_list.size() > 0) begin
      logic [1:0] stack;
      stack = 2'(below(NS));
      if (stack_q[stack].size() < SFB_DEPTH / NS - 2) begin
        land_on = 1;
        land_t0 = cyc + 1;
        land_step = (land_lanes == 8) ? 2 : 1;
        land_stack = int'(stack);
        land_flit = make_flit(8'(stack), 24'(next_id[stack]));
        land_wire = land_flit;
        land_kind = chance(ct_bad_pct) ? 1 + below(3) : LAND_CLEAN;
        land_lost = 1 + below(3);
        if (land_kind == LAND_FIXED) begin
          int position;
          logic [7:0] value;
          position = 4 + below(240);
          value = 8'(1 + below(255));
          land_wire[8*position+:8] = land_wire[8*position+:8] ^ value;
        end
        land_dec_at = land_t0 + 3 * land_step + ((land_kind == LAND_FIXED) ? 11 : 2);
        land_meet = 0;
      end
    end

    if (land_on) begin
      // beat k lands in cycle t0 + k * step and is on the read port a cycle later
      if (cyc >= land_t0 && (cyc - land_t0) % land_step == 0 && (cyc - land_t0) / land_step < 4) begin
        k = (cyc - land_t0) / land_step;
        if (k == 0 && txs_ct_want && !read_beat_next) begin
          land_stream = 1;
          stream_t0 = cyc;
          ct_streams++;
          if (meet_due < 0 && meet_entry < 0 && chance(ct_meet_pct)) begin
            land_meet = 1;
            meet_due = cyc + below(3);
            step_meet();
          end
        end
        if (land_stream && txs_ct_want && !read_beat_next &&
            !(land_kind == LAND_LOST && k == land_lost)) begin
          sfb_ct_valid <= 1'b1;
          sfb_rd_idx   <= 2'(k);
          sfb_rd_data  <= land_wire[BEAT_W*k+:BEAT_W];
        end
      end
      // the far receiver holds from the cycle after beat 0 is seen until the decision
      lrx_hold_valid <= (cyc + 1 >= land_t0 + (land_meet ? 4 : 2)) && (cyc + 1 <= land_dec_at);
      lrx_hold_stack <= 2'(land_stack);

      if (cyc == land_dec_at) begin
        bit kept;
        bit held_out;
        kept = 0;
        held_out = 0;
        entry = 0;
        if (land_kind != LAND_FAILED && free_list.size() > 0 && !flushed_hold()) begin
          copy_item_t item;
          kept = 1;
          entry = free_list.pop_front();
          flit_mem[entry] = land_flit;
          next_id[land_stack]++;
          produced[land_stack]++;
          entry_state[entry] = ST_QUEUED;
          shown_at[entry] = -1;
          item.due = cyc + 3 + below(copy_lag);
          if (item.due < last_copy + 4) item.due = last_copy + 4;
          item.entry = entry;
          item.flit = flit_mem[entry];
          copy_q.push_back(item);
          copy_due[entry] = item.due;
          last_copy = item.due;
          // the sfb holds only a flit that can still go out good
          held_out = land_stream && txs_ct_want && land_kind != LAND_FIXED;
          if (held_out) begin
            held_entry = entry;
            held_stack_ct = land_stack;
          end else begin
            stack_q[land_stack].push_back(entry);
          end
        end
        sfb_ct_decided <= land_stream && txs_ct_want;
        sfb_ct_clean <= held_out;
        sfb_ct_entry <= EW'(entry);
        land_on = 0;
      end
    end else begin
      lrx_hold_valid <= 1'b0;
    end
  endtask

  // A kept flit takes a free entry and joins its stack queue, and its RAM copy follows. The sfb
  // reads pair 1 of a flit two cycles after the read request, and the entry must not be
  // allocated again up to that cycle. The RAM copy comes later still.
  task automatic commit(input int stack);
    int entry;
    copy_item_t item;
    entry = newest_first ? free_list.pop_back() : free_list.pop_front();
    if (cyc <= read_last_pair[entry]) begin
      fail($sformatf("entry %0d allocated again before its read's last beat pair in cycle %0d",
                     entry, read_last_pair[entry]));
    end
    if (cyc == acked_last_pair[entry] + 1) acked_reuses++;
    flit_mem[entry] = make_flit(8'(stack), 24'(next_id[stack]));
    next_id[stack]++;
    produced[stack]++;
    entry_state[entry] = ST_QUEUED;
    shown_at[entry] = -1;
    item.due = cyc + 3 + below(copy_lag);
    if (item.due < last_copy + 4) item.due = last_copy + 4;
    item.entry = entry;
    item.flit = flit_mem[entry];
    copy_q.push_back(item);
    copy_due[entry] = item.due;
    last_copy = item.due;
    stack_q[stack].push_back(entry);
  endtask

  function automatic bit flushed_hold();
    return down != 0;
  endfunction

  function automatic bit idle_for_latency();
    for (int s = 0; s < NS; s++) begin
      if (stack_q[s].size() != 0) return 1'b0;
    end
    return (lat_waiting == 0) && (wire_next == tb_next) && (cyc - last_payload > 12) && (cyc > 200) &&
        (below(
        8
    ) == 0);
  endfunction

  // ---------------------------------------------------------------------
  // ftx stub and checks of every beat and header
  // ---------------------------------------------------------------------
  task automatic check_header(input logic [31:0] hdr, input bit is_nop);
    logic [1:0] slot1;
    logic [1:0] slot2;
    int pick;
    bit found;
    logic [7:0] counts_then[NS];
    slot1 = 2'((cyc + HIST - 1) % HIST);
    slot2 = 2'((cyc + HIST - 2) % HIST);
    if (hdr[1:0] != (is_nop ? 2'd0 : 2'd1)) fail("header type");
    if (hdr[31]) fail("reserved header bit set");
    if (hdr[19:12] != hist_ack[slot1]) fail("ack field is not the ack of the load cycle");
    if (hdr[20] != hist_nak[slot1]) fail("nak flag does not follow the request");
    if (hdr[20]) begin
      nak_headers++;
      nak_taken_now = 1;
    end
    // credit field: the next stack whose count changed, else the next in turn
    for (int s = 0; s < NS; s++) counts_then[s] = hist_cr[slot2][8*s+:8];
    found = 0;
    pick  = (cr_prev + 1) % NS;
    for (int o = 1; o <= NS; o++) begin
      int s;
      s = (cr_prev + o) % NS;
      if (!found && counts_then[s] != cr_sent[s]) begin
        pick  = s;
        found = 1'b1;
      end
    end
    if (int'(hdr[22:21]) != pick) begin
      fail($sformatf("credit field names stack %0d, expected %0d", hdr[22:21], pick));
    end else if (hdr[30:23] != counts_then[pick]) begin
      fail("credit count is not the count of the load cycle");
    end
    cr_prev = int'(hdr[22:21]);
    if (int'(hdr[22:21]) < NS) cr_sent[hdr[22:21]] = hdr[30:23];
    if (is_nop) begin
      if (hdr[3:2] != 0) fail("NOP with a stack");
      if (hdr[11:4] != wire_next)
        fail($sformatf("NOP seq %0d, next new is %0d", hdr[11:4], wire_next));
    end
  endtask

  task automatic step_ftx();
    if (ftx_beat_ready) ready_parity = cyc % 2;
    if (ftx_beat_ready) begin
      if (txs_beat_kind == 2'd0) begin
        fail("no beat offered while ready");
      end else if (txs_beat_kind == 2'd2) begin
        skips++;
        if (exp_idx != 0) fail("skip set inside a flit");
        note_skip();
      end else if (txs_beat_kind == 2'd1) begin
        if (int'(txs_beat_idx) != exp_idx) fail("beat index out of order");
        asm_flit[BEAT_W*txs_beat_idx+:BEAT_W] = txs_beat_data;
        exp_idx = (exp_idx + 1) % 4;
        if (txs_beat_idx == 0) begin
          logic [31:0] hdr;
          hdr = txs_beat_data[31:0];
          asm_acked_copy = 0;
          note_unit(hdr[1:0] == 2'd1);
          ct_on_wire = 0;
          if (hdr[1:0] == 2'd0) begin
            slots_nop++;
            check_header(hdr, 1'b1);
            if (meet_entry >= 0 && shown_at[meet_entry] >= 0 && cyc > shown_at[meet_entry]) begin
              fail($sformatf("NOP started %0d cycles after a flit met a cut-through stream in its queue",
                             cyc - shown_at[meet_entry]));
              meet_entry = -1;
            end
          end else if (hdr[1:0] == 2'd1 && u_txs.txs_out_unit_q == 2'd3) begin
            // a cut-through copy counts once its last beat has settled it
            check_header(hdr, 1'b0);
            if (hdr[11:4] != wire_next) fail("cut-through copy without the next sequence number");
            if (hdr[3:2] != 2'(land_stack)) fail("cut-through copy with another stack");
            ct_on_wire = 1;
            ct_wire_kind = land_kind;
            if (cyc - stream_t0 < ct_lat_best) ct_lat_best = cyc - stream_t0;
            if (cyc - stream_t0 > ct_lat_worst) ct_lat_worst = cyc - stream_t0;
          end else if (hdr[1:0] == 2'd1) begin
            logic [7:0] d;
            slots_payload++;
            check_header(hdr, 1'b0);
            d = seq_diff(hdr[11:4], wire_next);
            if (d == 0) begin
              wire_next = wire_next + 1;
              slots_first++;
            end else if (d < 128) begin
              fail($sformatf("flit %0d skips %0d on the wire", hdr[11:4], wire_next));
            end else begin
              slot_replays++;
            end
            note_payload_start(hdr[11:4]);
            note_copy_start(hdr[11:4]);
            last_payload = cyc;
            if (meet_entry >= 0 && meet_popped && hdr[11:4] == meet_seq) begin
              if (cyc - shown_at[meet_entry] > meet_worst) meet_worst = cyc - shown_at[meet_entry];
              meet_entry = -1;
            end
          end else begin
            fail("unknown type sent");
          end
          if (lat_waiting) begin
            int lat;
            lat = cyc - lat_seen_cycle;
            lat_waiting = 0;
            if (hdr[1:0] == 2'd1) begin
              lat_count++;
              if (lat < lat_best) lat_best = lat;
              if (lat > lat_worst) lat_worst = lat;
              if (lat_held) begin
                held_count++;
                if (lat < held_best) held_best = lat;
                if (lat > held_worst) held_worst = lat;
              end
            end
          end
        end
        if (txs_beat_idx == 3 && ct_on_wire) begin
          logic [31:0] crc;
          ct_on_wire = 0;
          crc = crc32_flit(asm_flit);
          if (asm_flit[CRC_BIT+:32] == crc) begin
            ct_wire_good++;
            last_payload = cyc;
            check_flit(asm_flit);
          end else if (asm_flit[CRC_BIT+:32] == ~crc) begin
            ct_wire_null++;
            ct_kind_null[ct_wire_kind]++;
          end else begin
            fail("cut-through copy with a CRC field that is neither good nor nullified");
          end
        end else if (txs_beat_idx == 3) begin
          check_flit(asm_flit);
        end
      end
    end
    // ready pattern for the next cycle
    if (data_mode != 0) begin
      half <= (lanes == 8) ? ~half : 0;
      ftx_beat_ready <= (lanes == 16) ? 1'b1 : (half != 0);
    end else begin
      half <= 0;
      ftx_beat_ready <= 1'b0;
    end
  endtask

  task automatic note_payload_start(input logic [7:0] seq);
    if (replay_wait) begin
      int waited;
      waited = cyc - replay_from;
      replay_wait = 0;
      replay_count++;
      if (waited > replay_worst) replay_worst = waited;
      if (waited > REPLAY_LIMIT) begin
        fail($sformatf("replayed flit offered %0d cycles after the NAK", waited));
      end
      if (replay_check_seq && seq != replay_expect) begin
        fail($sformatf("replay starts at %0d, expected %0d", seq, replay_expect));
      end
      if (case_state == ST_REPLAY) case_done(waited);
    end
  endtask

  // ---------------------------------------------------------------------
  // directed replay worst cases
  // ---------------------------------------------------------------------
  function automatic int unit_cycles();
    return (lanes == 16) ? 4 : 8;
  endfunction

  function automatic int case_offsets();
    return (worst_case == 2) ? 4 : unit_cycles();
  endfunction

  // case 2 sends skip sets of its own while the flit is read, so it has one slot
  function automatic int case_slots();
    return (worst_case == 2) ? 1 : SLOTS;
  endfunction

  // the slot and offset with the fewest NAKs so far
  task automatic pick_case();
    int fewest;
    fewest = -1;
    for (int slot = 0; slot < case_slots(); slot++) begin
      for (int offset = 0; offset < case_offsets(); offset++) begin
        if (fewest < 0 || case_count[slot][offset] < fewest) begin
          fewest = case_count[slot][offset];
          case_slot = slot;
          case_offset = offset;
        end
      end
    end
  endtask

  function automatic bit cases_done();
    for (int slot = 0; slot < case_slots(); slot++) begin
      for (int offset = 0; offset < case_offsets(); offset++) begin
        if (case_count[slot][offset] < worst_rounds) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic case_abandon();
    case_abandoned++;
    case_attempt++;
    case_state = ST_ARMED;
  endtask

  task automatic note_start(input int kind);
    start_cycle.push_back(cyc);
    start_kind.push_back(kind);
    if (start_cycle.size() > 12) begin
      void'(start_cycle.pop_front());
      void'(start_kind.pop_front());
    end
  endtask

  // The interval skip set closes a run of skip_gap flit slots, so a NAK in slot
  // skip_gap - case_slot finds the interval due case_slot boundaries later.
  function automatic bit at_case_slot();
    return cyc >= WARMUP && skip_gap > 0 && units_since_skip == skip_gap - case_slot;
  endfunction

  task automatic note_skip();
    if (cyc < WARMUP && units_since_skip > skip_gap) skip_gap = units_since_skip;
    units_since_skip = 0;
    note_start(2);
    // case 2: the first skip set while the chosen flit is read
    if (worst_case == 2 && case_state == ST_INJECTED) begin
      case_ref   = cyc;
      case_drive = cyc + wire_delay() - 1 + case_offset;
      case_state = ST_SCHEDULED;
    end
  endtask

  task automatic note_unit(input bit payload);
    units_since_skip++;
    unit_seen = cyc;
    note_start(int'(payload));
    // case 1: a flit or NOP starts, and the NAK follows it onto the wire
    if (worst_case == 1 && case_state == ST_ARMED && at_case_slot() && !replay_wait &&
        tb_oldest != tb_next) begin
      case_ref   = cyc;
      case_drive = cyc + wire_delay() - 1 + case_offset;
      case_state = ST_SCHEDULED;
    end
    // case 2: the chosen flit went out without a wait
    if (worst_case == 2 && case_state == ST_INJECTED && payload) begin
      case_no_wait++;
      case_abandon();
    end
  endtask

  task automatic step_case();
    if (worst_case == 0 || produce_stop) return;
    if (case_state == ST_ARMED) pick_case();

    // case 2: one flit into an idle port
    // The flit goes in away from the interval skip set, so the first skip set after it is one
    // sent for the read, and at every cycle offset into a NOP slot in turn.
    if (worst_case == 2 && case_state == ST_ARMED && cyc >= WARMUP && skip_gap > 0 &&
        units_since_skip >= 2 && units_since_skip <= skip_gap - 3 &&
        cyc == unit_seen + case_attempt % unit_cycles() && !replay_wait &&
        tb_oldest == tb_next && free_list.size() > 0 && stack_q[0].size() == 0 &&
        cr_used[0] < cr_limit[0]) begin
      commit(0);
      case_state = ST_INJECTED;
    end

    // the NAK names the flit before the oldest, so every unacknowledged flit goes again
    if (case_state == ST_SCHEDULED && cyc == case_drive) begin
      if (tb_oldest != tb_next && !replay_wait) begin
        ret_q.push_front(nak_item(1'b1));
        case_state = ST_DRIVEN;
      end else begin
        case_abandon();
      end
    end else if (case_state == ST_SCHEDULED && cyc > case_drive) begin
      case_abandon();
    end else if (case_state == ST_DRIVEN && cyc > case_drive + 50) begin
      case_abandon();
    end else if (case_state == ST_REPLAY && !replay_wait) begin
      // an ACK took every flit of the replay
      case_abandon();
    end else if (case_state == ST_INJECTED && cyc > WARMUP && stack_q[0].size() == 0 &&
                 tb_oldest == tb_next) begin
      case_abandon();
    end
  endtask

  // the NAK goes out in the planned cycle, or the attempt is dropped
  task automatic case_driven();
    if (case_state != ST_DRIVEN) return;
    if (cyc != case_drive) begin
      case_abandon();
      return;
    end
    case_accept = cyc;
    case_state  = ST_REPLAY;
  endtask

  // An offer taken in cycle t is on x_tx_data in cycle t + 2 at 16 lanes. At 8 lanes its first
  // word is there in t + 1 and the whole beat in t + 2.
  function automatic int wire_delay();
    return 2;
  endfunction

  // The trace gives each start on the wire in cycles from the NAK's acceptance. An offer seen
  // in cycle c was made in c - 1 and is on the wire wire_delay() cycles later.
  task automatic case_done(input int waited);
    int on_wire;
    string trace;
    on_wire = waited + wire_delay();
    trace   = "";
    foreach (start_cycle[k]) begin
      int at;
      at = start_cycle[k] - 1 + wire_delay() - case_accept;
      if (k == start_cycle.size() - 1) begin
        trace = {trace, $sformatf(" %0d:replay", at)};
      end else if (at > -unit_cycles()) begin
        trace = {
          trace,
          $sformatf(
              " %0d:%s", at, (start_kind[k] == 2) ? "skip" : (start_kind[k] == 1) ? "flit" : "nop"
          )
        };
      end
    end
    case_count[case_slot][case_offset]++;
    if (on_wire > case_worst[case_slot][case_offset]) begin
      case_worst[case_slot][case_offset] = on_wire;
      case_trace[case_slot][case_offset] = trace;
    end
    case_round++;
    case_attempt++;
    case_state = ST_ARMED;
  endtask

  task automatic report_cases();
    int worst;
    int model;
    worst = 0;
    model = (lanes == 16) ? 9 : 11;
    $display(
        "interval skip set every %0d flit slots, %0d NAKs placed, %0d abandoned, %0d reads without a wait",
        skip_gap, case_round, case_abandoned, case_no_wait);
    if (skip_gap == 0) fail("no interval skip set in the warm-up");
    for (int slot = 0; slot < case_slots(); slot++) begin
      for (int offset = 0; offset < case_offsets(); offset++) begin
        $display("  slot %0d, offset %0d: %0d NAKs, worst %0d cycles, trace%s", slot, offset,
                 case_count[slot][offset], case_worst[slot][offset], case_trace[slot][offset]);
        if (case_count[slot][offset] < worst_rounds) fail("directed NAK case not reached");
        if (case_worst[slot][offset] > worst) worst = case_worst[slot][offset];
      end
    end
    $display(
        "replay worst case %0d: %0d cycles from the NAK to the wire at %0d lanes (bound 12, model %0d)",
        worst_case, worst, lanes, model);
    if (worst > 12) fail("replay later than 12 cycles after the NAK");
  endtask

  task automatic check_flit(input logic [FLIT_W-1:0] flit);
    wire_item_t item;
    if (flit[CRC_BIT+:32] != crc32_flit(flit)) fail("outgoing CRC wrong");
    if (flit[1:0] == 2'd0) begin
      if (flit[CRC_BIT-1:32] != '0) fail("NOP payload not zero");
    end else begin
      logic [7:0] seq;
      seq = flit[11:4];
      if (flit[3:2] != 2'(seq_stack[seq])) fail("stack field changed");
      if (flit[CRC_BIT-1:32] != seq_flit[seq][CRC_BIT-1:32]) begin
        fail("payload changed");
        for (int k = 0; k < 4; k++) begin
          if (flit[BEAT_W*k+:BEAT_W] != seq_flit[seq][BEAT_W*k+:BEAT_W])
            $display("  seq %0d beat %0d differs", seq, k);
          $display("  beat %0d got %h exp %h", k, flit[BEAT_W*k+32+:32],
                   seq_flit[seq][BEAT_W*k+32+:32]);
        end
      end
    end
    item.arrive     = cyc + 3 + chan_delay;
    item.flit       = flit;
    item.acked_copy = asm_acked_copy;
    wire_q.push_back(item);
  endtask

  // ---------------------------------------------------------------------
  // downstream receiver: commit, NAK, credits, and the return path
  // ---------------------------------------------------------------------
  task automatic step_receiver();
    while (wire_q.size() > 0 && wire_q[0].arrive <= cyc) begin
      wire_item_t item;
      logic [7:0] d;
      item = wire_q.pop_front();
      d = seq_diff(item.flit[11:4], rx_expected);
      if (down != 0) begin
        // lost on the hop
        if (item.acked_copy) copies_lost++;
      end else if (chance(loss_pct)) begin
        if (item.acked_copy) copies_lost++;
        if (!rx_nak_state) begin
          rx_nak_state = 1;
          rx_nak_owed  = 1;
        end
      end else if (item.acked_copy && (item.flit[1:0] != 2'd1 || d < 128)) begin
        fail($sformatf("copy of acknowledged flit %0d is not a duplicate at the receiver",
                       item.flit[11:4]));
      end else if (item.flit[1:0] == 2'd0) begin
        if (d == 0) begin
          rx_nak_state = 0;
        end else if (d < 128) begin
          if (!rx_nak_state) begin
            rx_nak_state = 1;
            rx_nak_owed  = 1;
          end
        end else begin
          fail("NOP announces a number already committed");
        end
      end else if (d == 0) begin
        int s;
        int id;
        s  = int'(item.flit[3:2]);
        id = int'(item.flit[55:32]);
        if (id <= rx_last_id[s]) begin
          fail($sformatf("stack %0d flit %0d delivered twice", s, id));
        end else if (id != rx_last_id[s] + 1) begin
          fail($sformatf("stack %0d order: %0d after %0d", s, id, rx_last_id[s]));
        end
        rx_last_id[s] = id;
        rx_occupancy[s]++;
        if (rx_occupancy[s] > rx_cap) fail($sformatf("stack %0d received without credit", s));
        delivered[s]++;
        rx_expected  = rx_expected + 1;
        rx_nak_state = 0;
      end else if (d < 128) begin
        if (!rx_nak_state) begin
          rx_nak_state = 1;
          rx_nak_owed  = 1;
        end
      end else if (item.acked_copy) begin
        copies_dropped++;
      end
    end

    // the neighbor's buffer drains and its credits return
    for (int s = 0; s < NS; s++) begin
      if (rx_occupancy[s] > 0 && chance(drain_pct)) begin
        rx_occupancy[s]--;
        rx_granted[s]++;
      end
    end

    // the neighbor may hold its ack field for a while as it goes on committing
    if (ack_hold_every > 0 && cyc % ack_hold_every == ack_hold_every - ack_hold_len) begin
      rx_ack_held = 1;
      rx_ack_hold = rx_expected - 1;
    end else if (ack_hold_every > 0 && cyc % ack_hold_every == 0) begin
      rx_ack_held = 0;
    end

    // a return flit every 4 to 9 cycles carries ack, nak and one credit count
    if (cyc >= ret_next && down == 0) begin
      ret_item_t item;
      item.arrive = cyc + chan_delay + below(3);
      item.ack = rx_ack_held ? rx_ack_hold : rx_expected - 1;
      item.nak = rx_nak_owed != 0;
      rx_nak_owed = 0;
      rx_cr_turn = (rx_cr_turn + 1) % NS;
      item.cr_stack = 2'(rx_cr_turn);
      item.cr_count = 8'(rx_granted[rx_cr_turn]);
      // now and then an old count, which must be ignored
      if (chance(5)) item.cr_count = item.cr_count - 8'(1 + below(100));
      item.oow = 0;
      item.timeout = 0;
      item.directed = 0;
      ret_q.push_back(item);
      ret_next = cyc + 4 + below(6);
    end
    if (nak_every > 0 && down == 0 && below(nak_every) == 0) begin
      ret_q.push_front(nak_item(1'b0));
      if (ack_in_replay > 0) push_ack_in_replay();
    end
    if (oow_every > 0 && down == 0 && !produce_stop && below(
            oow_every
        ) == 0 && seq_diff(
            tb_next, tb_oldest
        ) < 100) begin
      ret_item_t item;
      item.arrive = cyc;
      item.ack = tb_next + 8'(5 + below(20));
      item.nak = chance(50);
      item.cr_stack = 0;
      item.cr_count = 8'(rx_granted[0]);
      item.oow = 1;
      item.timeout = 0;
      item.directed = 0;
      ret_q.push_front(item);
    end
  endtask

  // drive one returned header (or a timeout) into the port for the next cycle
  // The NAK just queued names the sender's oldest flit, while the receiver may
  // hold newer ones. Its ACK follows a few cycles later, inside the replay, and
  // returns queued behind it are raised to it so none goes back in time.
  task automatic push_ack_in_replay();
    ret_item_t item;
    logic [7:0] ack;
    ack = rx_expected - 1;
    item = ret_q[0];
    item.arrive = cyc + ack_in_replay;
    item.ack = ack;
    item.nak = 1'b0;
    ret_q.insert(1, item);
    for (int i = 2; i < ret_q.size(); i++) begin
      if (seq_diff(ack, ret_q[i].ack) < 128) ret_q[i].ack = ack;
      if (ret_q[i].arrive < item.arrive) ret_q[i].arrive = item.arrive;
    end
  endtask

  task automatic step_return();
    lrx_rxack_valid <= 1'b0;
    lrx_rxack_nak <= 1'b0;
    lrx_cr_valid <= 1'b0;
    lrx_timeout <= 1'b0;
    // replay timer of this port's receiver, longer than the round trip
    if (!rply_outstanding || rply_progress || down != 0) begin
      replay_timer = 0;
    end else begin
      replay_timer++;
    end
    if (down == 0 && rply_outstanding && (replay_timer >= 4 * chan_delay + 80 ||
        (timeout_every > 0 && below(
            timeout_every
        ) == 0))) begin
      replay_timer = 0;
      lrx_timeout <= 1'b1;
      sender_timeout();
    end else if (ret_q.size() > 0 && ret_q[0].arrive <= cyc && down == 0 && !return_stop) begin
      ret_item_t item;
      item = ret_q.pop_front();
      if (item.directed) case_driven();
      lrx_rxack_valid <= 1'b1;
      lrx_rxack_seq <= item.ack;
      lrx_rxack_nak <= item.nak;
      lrx_cr_valid <= 1'b1;
      lrx_cr_stack <= item.cr_stack;
      lrx_cr_count <= item.cr_count;
      sender_ack(item.ack, item.nak, item.oow);
      sender_credit(int'(item.cr_stack), item.cr_count);
    end
  endtask

  // the sender model follows the same rules as the ring, one cycle ahead
  task automatic sender_ack(input logic [7:0] ack, input logic nak, input bit oow);
    logic [7:0] count;
    logic [7:0] unacked;
    count   = ack + 1 - tb_oldest;
    unacked = tb_next - tb_oldest;
    if (count > unacked) begin
      if (!oow) fail("receiver model sent an ACK outside the window");
      expect_proto_err++;
      // a NAK flag holds back the first beat on offer even when the field is ignored
      if (nak && replay_wait) replay_from = cyc + 1;
      return;
    end
    if (oow) fail("out-of-window ACK was inside the window");
    if (nak) nak_expected++;
    tb_oldest = ack + 1;
    if (nak && tb_oldest != tb_next) begin
      replay_wait = 1;
      replay_from = cyc + 1;
      replay_expect = tb_oldest;
      replay_check_seq = 1;
    end else if (replay_wait) begin
      // an ACK during the wait may free the flit being read
      replay_check_seq = 0;
      if (tb_oldest == tb_next) replay_wait = 0;
    end
  endtask

  task automatic sender_timeout();
    if (tb_oldest != tb_next) begin
      replay_wait = 1;
      replay_from = cyc + 1;
      replay_expect = tb_oldest;
      replay_check_seq = 1;
    end
  endtask

  // a count applies from the cycle after it is seen
  task automatic sender_credit(input int stack, input logic [7:0] count);
    logic [7:0] step;
    if (stack >= NS) return;
    step = count - 8'(cr_limit_stage[stack]);
    if (step != 0 && step < 128) cr_limit_stage[stack] = cr_limit_stage[stack] + int'(step);
  endtask

  // ---------------------------------------------------------------------
  // this port's receiver: ack value, NAK requests and sfb credit counts
  // ---------------------------------------------------------------------
  task automatic step_local();
    logic [1:0] slot;
    slot = 2'(cyc % HIST);
    hist_ack[slot] = lrx_ack_seq;
    hist_nak[slot] = lrx_nak_req && tb_nak_armed;
    tb_nak_armed = !lrx_nak_req || (tb_nak_armed && !nak_taken_now);
    nak_taken_now = 0;
    hist_cr[slot] = txs_cr_count;
    if (chance(10)) lrx_ack_seq <= lrx_ack_seq + 1;
    for (int s = 0; s < NS; s++) begin
      if (chance(credit_step_pct)) txs_cr_count[8*s+:8] <= txs_cr_count[8*s+:8] + 8'(1 + below(3));
    end
    // lrx drops the request the cycle after txs_nak_sent
    if (txs_nak_sent) begin
      if (!lrx_nak_req) fail("NAK sent without a request");
      lrx_nak_req <= 1'b0;
      if (nak_headers != 1) fail($sformatf("%0d NAK headers for one request", nak_headers));
    end else if (!lrx_nak_req && txs_enable && data_mode != 0 && chance(nakreq_pct)) begin
      lrx_nak_req <= 1'b1;
      nak_headers = 0;
      nakreq_count++;
      nakreq_age = 0;
    end else if (lrx_nak_req && data_mode != 0) begin
      nakreq_age++;
      if (nakreq_age == 200) fail("NAK request not served");
    end
  endtask

  // ---------------------------------------------------------------------
  // link episodes: retrain (enable low) and link down (flush, clear)
  // ---------------------------------------------------------------------
  task automatic step_link();
    if (link_start == 1) begin
      link_start = 2;
      txs_enable <= 1'b1;
    end
    txs_clear  <= 1'b0;
    rply_clear <= 1'b0;
    rply_flush <= 1'b0;
    if (down == 0 && cyc > 100 && retrain_every > 0 && below(
            retrain_every
        ) == 0 && !produce_stop) begin
      start_retrain();
    end else if (down == 0 && ct_retrain_pct > 0 && ct_on_wire && (exp_idx == 1 || exp_idx == 2) &&
                 !produce_stop && chance(
            ct_retrain_pct
        )) begin
      // cut only after beat 0 or 1, while the copy still waits for its verdict
      ct_retrains++;
      start_retrain();
    end else if (down == 0 && flush_at > 0 && cyc == flush_at) begin
      down = 2;
      down_until = cyc + 300;
      txs_enable <= 1'b0;
      ftx_beat_ready <= 1'b0;
      data_mode = 0;
      exp_idx   = 0;
      wire_q.delete();
      ret_q.delete();
      replay_wait = 0;
    end else if (down == 2 && cyc == flush_at + 4 && flush_ack) begin
      // a late cumulative ACK, taken the cycle before the flush
      int unacked;
      logic [7:0] ack;
      unacked = int'(seq_diff(tb_next, tb_oldest));
      if (unacked > 4) begin
        ack = tb_oldest + 8'(3 + below(unacked - 4));
        lrx_rxack_valid <= 1'b1;
        lrx_rxack_seq <= ack;
        lrx_rxack_nak <= 1'b0;
        sender_ack(ack, 1'b0, 1'b0);
      end
    end else if (down == 2 && cyc == flush_at + 5) begin
      rply_flush <= 1'b1;
      flush_expect  = int'(seq_diff(tb_next, tb_oldest));
      dropped_count = 0;
      // entries still in the ring that were acknowledged before the flush
      flush_keep = ring_order.size() - flush_expect;
      flush_freed = 0;
      flush_drain = 1;
      if (flush_keep < 0) fail("fewer entries in the ring than unacknowledged flits");
      if (flush_keep > 1 && flush_expect > 0) flush_mixed++;
      held_at_flush = ring_order.size();
      // the sfb drops the queued flits toward this hop
      for (int s = 0; s < NS; s++) begin
        while (stack_q[s].size() > 0) begin
          int entry;
          entry = stack_q[s].pop_front();
          entry_state[entry] = ST_FREE;
          free_list.push_back(entry);
        end
      end
    end else if (down == 2 && cyc == flush_at + 250) begin
      if (dropped_count != flush_expect) begin
        fail($sformatf(
             "%0d flits dropped at link down, %0d were unacknowledged", dropped_count, flush_expect
             ));
      end
      if (!rply_empty || ring_order.size() != 0) fail("ring not empty after link down");
      if (flush_freed != held_at_flush) begin
        fail($sformatf("%0d entries freed at link down, %0d were in the ring", flush_freed,
                       held_at_flush));
      end
      flush_drain = 0;
      if (rply_next_seq != 0) fail("next sequence number not 0 after link down");
      rply_clear <= 1'b1;
      txs_clear  <= 1'b1;
      fresh_link();
    end else if (down != 0 && cyc >= down_until) begin
      down = 0;
      txs_enable <= 1'b1;
    end else if (down == 0 && txs_enable && data_mode == 0) begin
      data_mode = 1;
    end
  endtask

  task automatic start_retrain();
    down = 1;
    down_until = cyc + 40 + below(60);
    txs_enable <= 1'b0;
    ftx_beat_ready <= 1'b0;
    data_mode = 0;
    exp_idx   = 0;
    ct_on_wire = 0;
    wire_q.delete();
    ret_q.delete();
    replay_wait = 0;
  endtask

  task automatic fresh_link();
    tb_next = 0;
    tb_oldest = 0;
    wire_next = 0;
    rx_expected = 0;
    rx_nak_state = 0;
    rx_nak_owed = 0;
    rx_ack_held = 0;
    cr_prev = NS - 1;
    for (int s = 0; s < NS; s++) begin
      cr_limit[s] = 0;
      cr_limit_next[s] = 0;
      cr_limit_stage[s] = 0;
      cr_used[s] = 0;
      rx_occupancy[s] = 0;
      rx_granted[s] = rx_cap;
      cr_sent[s] = 0;
      // flits lost at link down leave a gap in the order ids
      rx_last_id[s] = next_id[s] - 1;
      produced[s] = 0;
      delivered[s] = 0;
    end
  endtask

  // credit staging and event pulses
  int ev_payload;
  int ev_nop;
  int ev_first;
  int slots_first;
  int slots_first_before;
  int slots_payload_before;
  int slots_nop_before;
  int nak_rcvd;
  int nak_expected;

  // An ACK accepted in the cycle of a replay read does not stop the read of a flit it covers.
  // The copy must start on the wire unless a NAK or timeout takes its slot back first, and
  // the receiver must drop it as a duplicate.
  task automatic check_acked_reads();
    logic [7:0] ahead;
    logic [7:0] left;
    ahead = seq_diff(lrx_rxack_seq, rply_replay_seq);
    left  = seq_diff(rply_next_seq, rply_replay_seq);
    if (lrx_rxack_valid && rply_replay_valid && txs_replay_pop && !rply_clear && !rply_flush &&
        ahead < left) begin
      if (!txs_rd_valid || txs_rd_entry != rply_replay_entry) fail("replay pop without its read");
      acked_pending.push_back(rply_replay_seq);
      acked_last_pair[rply_replay_entry] = cyc + 2;
      acked_reads++;
    end

    // a NAK flag, even an ignored one, or a timeout takes back a copy not started yet
    if ((lrx_rxack_valid && lrx_rxack_nak) || lrx_timeout || down != 0) begin
      copies_taken_back += acked_pending.size();
      acked_pending.delete();
    end
  endtask

  task automatic note_copy_start(input logic [7:0] seq);
    foreach (acked_pending[k]) begin
      if (acked_pending[k] == seq) begin
        acked_pending.delete(k);
        asm_acked_copy = 1;
        copies_sent++;
        break;
      end
    end
  endtask

  task automatic step_events();
    for (int s = 0; s < NS; s++) begin
      cr_limit[s] = cr_limit_next[s];
      cr_limit_next[s] = cr_limit_stage[s];
    end
    if (rply_proto_err) proto_err_seen++;
    if (rply_nak_rcvd) nak_rcvd++;
    if (txs_ev_flit || txs_ev_replay) ev_payload++;
    if (txs_ev_nop) ev_nop++;
    if (txs_ev_flit) ev_first++;
    if (txs_ev_ct_good) ct_ev_good++;
    if (txs_ev_ct_null) ct_ev_null++;
    slots_first_before = slots_first;
    // events follow the first beat by one cycle
    slots_payload_before = slots_payload;
    slots_nop_before = slots_nop;
    if (int'(txs_ev_flit) + int'(txs_ev_nop) + int'(txs_ev_replay) > 1)
      fail("two events in one cycle");
  endtask

  // ---------------------------------------------------------------------
  // main loop
  // ---------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && cyc > 2) begin
      if (u_rply.rply_send_behind && rply_replay_valid) ack_in_replay_seen++;
      check_acked_reads();
      step_events();
      step_ftx();
      step_sfb();
      step_receiver();
      step_case();
      step_return();
      step_local();
      step_link();
    end
  end

  // reset, enable and end of run
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("lanes=%d", lanes));
    land_lanes = lanes;
    void'($value$plusargs("land_lanes=%d", land_lanes));
    void'($value$plusargs("load_pct=%d", load_pct));
    void'($value$plusargs("loss_pct=%d", loss_pct));
    void'($value$plusargs("nak_every=%d", nak_every));
    void'($value$plusargs("timeout_every=%d", timeout_every));
    void'($value$plusargs("oow_every=%d", oow_every));
    void'($value$plusargs("retrain_every=%d", retrain_every));
    void'($value$plusargs("flush_at=%d", flush_at));
    void'($value$plusargs("flush_ack=%d", flush_ack));
    void'($value$plusargs("chan_delay=%d", chan_delay));
    void'($value$plusargs("drain_pct=%d", drain_pct));
    void'($value$plusargs("rx_cap=%d", rx_cap));
    void'($value$plusargs("skip_interval=%d", skip_interval));
    void'($value$plusargs("quantum=%h", quantum));
    void'($value$plusargs("latency=%d", latency_mode));
    void'($value$plusargs("drr_check=%d", drr_check));
    void'($value$plusargs("min_throughput=%d", min_throughput));
    void'($value$plusargs("nakreq_pct=%d", nakreq_pct));
    void'($value$plusargs("copy_lag=%d", copy_lag));
    void'($value$plusargs("rd_phase=%d", rd_phase));
    void'($value$plusargs("ack_hold_every=%d", ack_hold_every));
    void'($value$plusargs("ack_hold_len=%d", ack_hold_len));
    void'($value$plusargs("ack_in_replay=%d", ack_in_replay));
    void'($value$plusargs("min_acked_reads=%d", min_acked_reads));
    void'($value$plusargs("newest_first=%d", newest_first));
    void'($value$plusargs("worst_case=%d", worst_case));
    void'($value$plusargs("worst_rounds=%d", worst_rounds));
    void'($value$plusargs("hold_lead=%d", hold_lead));
    void'($value$plusargs("hold_drop_pct=%d", hold_drop_pct));
    void'($value$plusargs("credit_step_pct=%d", credit_step_pct));
    void'($value$plusargs("ct=%d", ct_mode));
    void'($value$plusargs("ct_bad_pct=%d", ct_bad_pct));
    void'($value$plusargs("ct_min=%d", ct_min));
    void'($value$plusargs("ct_retrain_pct=%d", ct_retrain_pct));
    void'($value$plusargs("ct_lat_least=%d", ct_lat_least));
    void'($value$plusargs("ct_meet_pct=%d", ct_meet_pct));
    cfg_ct_en = ct_mode;
    trn_nbr_null_ok = ct_mode;
    sfb_ct_first = 1'b1;
    for (int kind = 0; kind < 4; kind++) ct_kind_null[kind] = 0;
    rng_state = seed * 32'h9E37_79B9 + 32'h1234_5678;
    cfg_skip_interval = skip_interval;
    cfg_drr_quantum = (NS * 8)'(quantum);
    for (int e = 0; e < SFB_DEPTH; e++) begin
      entry_state[e] = ST_FREE;
      copy_due[e] = 0;
      shown_at[e] = -1;
      read_last_pair[e] = -100;
      acked_last_pair[e] = -100;
      ram_mem[e] = '0;
      free_list.push_back(e);
    end
    for (int k = 0; k < 8; k++) rd_at[k] = -1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int offset = 0; offset < OFFSETS; offset++) begin
        case_count[slot][offset] = 0;
        case_worst[slot][offset] = 0;
        case_trace[slot][offset] = "";
      end
    end
    for (int s = 0; s < NS; s++) begin
      next_id[s] = 0;
      picks[s]   = 0;
    end
    fresh_link();
    for (int s = 0; s < NS; s++) rx_last_id[s] = -1;

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #9 rst_n = 1'b1;
    repeat (5) @(posedge clk);
    link_start = 1;

    while ((cyc < cycles || (worst_case != 0 && !cases_done())) && errors == 0 &&
           cyc < cycles + 20000)
    @(posedge clk);
    produce_stop = 1;
    // let everything drain
    begin
      int waited;
      waited = 0;
      while (waited < 20000 && errors == 0 && !(drained())) begin
        @(posedge clk);
        waited++;
      end
      // Returns stop once drained. A NAK delivered in the last two cycles
      // would have its event only after the counts are compared.
      return_stop = 1;
      repeat (4) @(posedge clk);
      if (!drained()) begin
        fail("traffic did not drain");
        $display(
            "  next %0d oldest %0d rx_expected %0d wire_next %0d full %0d replay %0d empty %0d nakstate %0d",
            tb_next, tb_oldest, rx_expected, wire_next, rply_full, rply_replay_valid, rply_empty,
            rx_nak_state);
        for (int s = 0; s < NS; s++) begin
          $display(
              "  stack %0d queued %0d produced %0d delivered %0d limit %0d used %0d granted %0d occ %0d",
              s, stack_q[s].size(), produced[s], delivered[s], cr_limit[s], cr_used[s],
              rx_granted[s], rx_occupancy[s]);
        end
      end
    end
    finish_run();
  end

  function automatic bit drained();
    for (int s = 0; s < NS; s++) begin
      if (stack_q[s].size() != 0) return 1'b0;
      if (delivered[s] != produced[s]) return 1'b0;
    end
    return (down == 0) && rply_empty && (tb_oldest == tb_next) && !land_on && !land_stream &&
        held_entry < 0;
  endfunction

  // a quantum of 0 acts as 1
  function automatic int quantum_of(input int stack);
    int value;
    value = (quantum >> (8 * stack)) & 255;
    return (value == 0) ? 1 : value;
  endfunction

  task automatic finish_run();
    real throughput;
    int  total;
    total = slots_payload + slots_nop;
    throughput = (total > 0) ? real'(slots_payload) / real'(total + skips / 4) : 0.0;
    $display("lanes %0d, depth %0d: %0d payload slots (%0d replayed), %0d NOPs, %0d skip sets",
             lanes, RPLY_DEPTH, slots_payload, slot_replays, slots_nop, skips);
    $display("replays %0d, worst %0d cycles from NAK to first beat offered (+3 to the wire)",
             replay_count, replay_worst);
    $display("NAK requests %0d, protocol errors %0d of %0d expected", nakreq_count, proto_err_seen,
             expect_proto_err);
    if (proto_err_seen != expect_proto_err) fail("protocol error pulses do not match");
    if (nak_rcvd != nak_expected)
      fail($sformatf("%0d NAK events for %0d NAKs", nak_rcvd, nak_expected));
    if (ev_payload != slots_payload_before || ev_nop != slots_nop_before)
      fail("sent events do not match the wire");
    $display("first transmissions: %0d on the wire, %0d counted", slots_first_before, ev_first);
    if (ev_first != slots_first_before) fail("first transmissions miscounted (FLITS_TX)");
    if (rply_oldest_seq != tb_oldest) fail("oldest sequence number");
    if (ack_in_replay > 0) begin
      $display("ACKs that passed the replay position: %0d", ack_in_replay_seen);
      if (ack_in_replay_seen == 0) fail("no ACK passed the replay position");
    end
    $display("replay reads of a flit acknowledged in the same cycle: %0d", acked_reads);
    $display("  copies: %0d sent, %0d dropped as duplicates, %0d lost, %0d taken back, %0d waiting",
             copies_sent, copies_dropped, copies_lost, copies_taken_back, acked_pending.size());
    $display("  entries allocated again in the cycle after the read's last beat pair: %0d",
             acked_reuses);
    if (acked_reads < min_acked_reads) fail("too few replay reads met an ACK of their flit");
    if (acked_pending.size() != 0) fail("copy of an acknowledged flit never started");
    if (min_acked_reads > 0 && copies_dropped == 0) fail("no acknowledged copy reached the receiver");
    if (min_acked_reads > 0 && acked_reuses == 0) begin
      fail("no entry of an acknowledged read allocated again right after the read");
    end
    $display("reads: %0d from landing, %0d from RAM, %0d in the first cycle the queue showed the entry",
             land_reads, ram_reads, fresh_reads);
    if (worst_case != 0) report_cases();
    if (flush_ack && flush_mixed == 0) begin
      fail("no link down with acknowledged flits still in the ring");
    end
    if (latency_mode) begin
      int best;
      int worst;
      // A flit shown in a read phase is read at once, its first beat comes two
      // cycles later and is offered the cycle after. At 8 lanes mrt_ftx may
      // take it one cycle later still. The worst case waits for a NOP slot that
      // started just before and one interval skip set.
      best = 3;
      if (lanes == 8 && (rd_phase + 3) % 2 != ready_parity) best = 4;
      worst = (lanes == 16) ? 5 : 11;
      $display("queue to first beat over %0d flits: best %0d, worst %0d", lat_count, lat_best,
               lat_worst);
      if (lat_count < 20) fail("too few latency samples");
      if (fresh_reads == 0) fail("no read in the first cycle the queue showed the entry");
      if (lat_best != best) fail($sformatf("best latency is not %0d cycles", best));
      if (lat_worst > worst) fail($sformatf("latency over %0d cycles", worst));
    end
    if (hold_lead > 0) begin
      $display("holds %0d, %0d of them without a flit", holds, hold_drops);
      if (hold_drops == 0 && hold_drop_pct > 0) fail("no hold ended without a flit");
    end
    if (latency_mode && hold_lead > 0) begin
      int held_limit;
      // Under a hold no NOP is in flight, so only the read phase, the ready
      // phase at 8 lanes and one interval skip set remain.
      held_limit = (lanes == 16) ? 5 : 7;
      $display("queue to first beat under a hold over %0d flits: best %0d, worst %0d", held_count,
               held_best, held_worst);
      if (held_count < 20) fail("too few latency samples under a hold");
      if (held_worst > held_limit) fail($sformatf("latency under a hold over %0d cycles", held_limit));
    end
    if (ct_mode) begin
      $display("cut-through: %0d streams, %0d copies good, %0d nullified (%0d corrected, %0d failed, %0d with a lost beat), %0d queued at the head",
               ct_streams, ct_wire_good, ct_wire_null, ct_kind_null[LAND_FIXED],
               ct_kind_null[LAND_FAILED], ct_kind_null[LAND_LOST], ct_fronts);
      $display("cut-through: beat 0 taken %0d to %0d cycles after beat 0 landed, landing at %0d lanes",
               ct_lat_best, ct_lat_worst, land_lanes);
      if (ct_lat_least > 0 && ct_lat_best != ct_lat_least)
        fail($sformatf("least cut-through latency %0d cycles, expected %0d", ct_lat_best,
                       ct_lat_least));
      if (ct_wire_good > ct_pushes || ct_ev_good != ct_pushes)
        fail($sformatf("%0d good copies on the wire, %0d ring pushes, %0d CT_GOOD events",
                       ct_wire_good, ct_pushes, ct_ev_good));
      if (ct_ev_null != ct_wire_null)
        fail($sformatf("%0d nullified copies on the wire, %0d CT_NULL events", ct_wire_null,
                       ct_ev_null));
      if (ct_wire_good < ct_min) fail("too few good cut-through copies");
      if (ct_meet_pct > 0) begin
        int meet_limit;
        // as for latency=1: the read phase, a NOP that started before the
        // flit showed and one interval skip set
        meet_limit = (lanes == 16) ? 5 : 11;
        $display("cut-through: %0d flits committed as a stream started, %0d of them while it was pending, %0d dropped, queue to first beat at most %0d cycles",
                 meets, meets_pending, meets_dropped, meet_worst);
        if (meets_pending < 20) fail("too few flits met a pending cut-through stream");
        if (meet_worst > meet_limit)
          fail($sformatf("flit that met a cut-through stream waited over %0d cycles", meet_limit));
      end
      if (ct_retrain_pct > 0) begin
        $display("cut-through: %0d retrains with a copy on the wire", ct_retrains);
        if (ct_retrains < 20) fail("too few retrains with a cut-through copy on the wire");
      end
      if (ct_bad_pct > 0 && ct_min > 0 && (ct_kind_null[LAND_FIXED] == 0 ||
                                           ct_kind_null[LAND_FAILED] == 0 ||
                                           ct_kind_null[LAND_LOST] == 0))
        fail("a kind of bad flit was never cut through");
    end
    if (drr_check) begin
      int quantum_sum;
      quantum_sum = 0;
      for (int s = 0; s < NS; s++) quantum_sum += quantum_of(s);
      for (int s = 0; s < NS; s++) begin
        real share;
        real want;
        share = real'(picks[s]) / real'(pushes);
        want  = real'(quantum_of(s)) / real'(quantum_sum);
        $display("stack %0d: %0d flits, share %0.3f, quantum share %0.3f", s, picks[s], share,
                 want);
        if (share < want - 0.03 || share > want + 0.03) fail("DRR share off");
      end
    end
    if (min_throughput > 0) begin
      $display("payload share of flit slots %0.3f", throughput);
      if (throughput * 100.0 < real'(min_throughput)) fail("throughput below the limit");
    end
    if (errors == 0) begin
      $display("PASS tb_txs seed %0d", seed);
      $finish;
    end else begin
      $display("FAIL tb_txs with %0d errors", errors);
      $fatal(1, "tb_txs failed");
    end
  endtask

  // watchdog
  int watchdog;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > cycles + 30000) begin
      $display("FAIL tb_txs watchdog");
      $fatal(1, "watchdog");
    end
  end

endmodule
