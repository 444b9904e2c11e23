// Two mrt_sb back to back over noisy sideband wires.
module tb_sb;
  timeunit 1ns; timeprecision 1ps;

  /* verilator lint_off BLKSEQ */  // models and monitors keep their state in blocking variables
  /* verilator lint_off PROCASSINIT */  // counters and model state start from their declarations
  /* verilator lint_off UNUSEDSIGNAL */  // side and direction indices use only their low bit

  localparam int CLIENTS = 3;
  localparam int TRN = 0;
  localparam int CSR = 1;
  localparam int FWD = 2;
  localparam int DIRS = 2;  // 0: A to B, 1: B to A
  localparam int STREAMS = 4;  // clean A to B, clean B to A, seen by B, seen by A
  localparam int GAP = 32;
  localparam int MAX_DELAY = 16;
  localparam longint NEAR_BEFORE = 64'(GAP) + 64'(MAX_DELAY) + 64'd8;
  localparam longint NEAR_AFTER = 64'(MAX_DELAY) + 64'd8;

  // ---------------------------------------------------------------------
  // options
  // ---------------------------------------------------------------------
  int unsigned seed = 1;
  int msgs = 40;
  int flip_pct = 0;
  int drop_pct = 0;
  int delay = 1;
  int late_reset = 0;
  int fwd_stall_pct = 0;
  int rsvd_pct = 0;
  int resets = 0;
  int reset_side = 0;  // 0: A, 1: B, 2: both together
  int reset_full = 0;
  int first_offer = 0;
  int sync_flip = 0;
  int sync_flip_from = 0;
  longint cycle_limit = 1_000_000;

  // test randomness from its own generator, so +seed alone decides a run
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

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("msgs=%d", msgs));
    void'($value$plusargs("flip=%d", flip_pct));
    void'($value$plusargs("drop=%d", drop_pct));
    void'($value$plusargs("delay=%d", delay));
    void'($value$plusargs("late_reset=%d", late_reset));
    void'($value$plusargs("fwd_stall=%d", fwd_stall_pct));
    void'($value$plusargs("rsvd=%d", rsvd_pct));
    void'($value$plusargs("cycles=%d", cycle_limit));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("reset_side=%d", reset_side));
    void'($value$plusargs("reset_full=%d", reset_full));
    void'($value$plusargs("first_offer=%d", first_offer));
    void'($value$plusargs("sync_flip=%d", sync_flip));
    void'($value$plusargs("sync_flip_from=%d", sync_flip_from));
    if (delay < 1) delay = 1;
    if (delay > MAX_DELAY) delay = MAX_DELAY;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ {32'd0, seed};
  end


  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s at cycle %0d", what, cycle);
    if (errors > 20) $fatal(1, "FAIL tb_sb: too many errors");
  endtask

  // ---------------------------------------------------------------------
  // clock, reset, watchdog
  // ---------------------------------------------------------------------
  logic   clk = 1'b0;
  /* verilator lint_off SYNCASYNCNET */  // the bound checkers sample the resets in disable iff
  /* verilator lint_off MULTIDRIVEN */  // the sequence asserts resets, the client loop releases them
  logic   rst_n_a;
  logic   rst_n_b;
  /* verilator lint_on MULTIDRIVEN */
  /* verilator lint_on SYNCASYNCNET */
  longint cycle = 0;

  initial begin
    rst_n_a = 1'b1;
    rst_n_b = 1'b1;
    #1;
    rst_n_a = 1'b0;
    rst_n_b = 1'b0;
  end

  initial forever #1.111 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "FAIL tb_sb: watchdog after %0d cycles", cycle);
  end

  function automatic bit side_in_reset(input int side);
    return (side == 0) ? !rst_n_a : !rst_n_b;
  endfunction

  // reference model state, see below
  typedef struct {
    int client;
    logic [51:0] msg;
    bit reserved;
  } held_t;

  held_t         held        [   2]             [      $];
  int            held_base   [   2] = '{0, 0};
  bit            peer_wait   [   2] = '{1, 1};
  bit            lost_pending[   2] = '{0, 0};
  int            held_max    [   2] = '{0, 0};

  // reset history, for deciding which messages a receiver could have seen
  longint        reset_events[   2]             [      $];
  longint        last_release[   2] = '{-1, -1};
  int            resets_done [   2] = '{0, 0};

  // ---------------------------------------------------------------------
  // DUTs
  // ---------------------------------------------------------------------
  logic          tx_clk      [DIRS];
  logic          tx_data     [DIRS];
  logic          rx_clk      [DIRS];
  logic          rx_data     [DIRS];

  // client side, indexed [side][client]; side 0 is A
  logic          cl_tx_valid [   2]             [CLIENTS];
  logic   [51:0] cl_tx_msg   [   2]             [CLIENTS];
  logic          cl_tx_ready [   2]             [CLIENTS];
  logic          cl_rx_valid [   2]             [CLIENTS];
  logic   [51:0] cl_rx_msg   [   2]             [CLIENTS];
  logic          fwd_rx_ready[   2];
  logic          sb_err      [   2];

  mrt_sb u_sb_a (
      .clk            (clk),
      .rst_n          (rst_n_a),
      .sb_tx_clk      (tx_clk[0]),
      .sb_tx_data     (tx_data[0]),
      .sb_rx_clk      (rx_clk[1]),
      .sb_rx_data     (rx_data[1]),
      .trn_sb_tx_valid(cl_tx_valid[0][TRN]),
      .trn_sb_tx_msg  (cl_tx_msg[0][TRN]),
      .sb_trn_tx_ready(cl_tx_ready[0][TRN]),
      .sb_trn_rx_valid(cl_rx_valid[0][TRN]),
      .sb_trn_rx_msg  (cl_rx_msg[0][TRN]),
      .csr_sb_tx_valid(cl_tx_valid[0][CSR]),
      .csr_sb_tx_msg  (cl_tx_msg[0][CSR]),
      .sb_csr_tx_ready(cl_tx_ready[0][CSR]),
      .sb_csr_rx_valid(cl_rx_valid[0][CSR]),
      .sb_csr_rx_msg  (cl_rx_msg[0][CSR]),
      .fwd_sb_tx_valid(cl_tx_valid[0][FWD]),
      .fwd_sb_tx_msg  (cl_tx_msg[0][FWD]),
      .sb_fwd_tx_ready(cl_tx_ready[0][FWD]),
      .sb_fwd_rx_valid(cl_rx_valid[0][FWD]),
      .sb_fwd_rx_msg  (cl_rx_msg[0][FWD]),
      .fwd_sb_rx_ready(fwd_rx_ready[0]),
      .sb_err         (sb_err[0])
  );

  mrt_sb u_sb_b (
      .clk            (clk),
      .rst_n          (rst_n_b),
      .sb_tx_clk      (tx_clk[1]),
      .sb_tx_data     (tx_data[1]),
      .sb_rx_clk      (rx_clk[0]),
      .sb_rx_data     (rx_data[0]),
      .trn_sb_tx_valid(cl_tx_valid[1][TRN]),
      .trn_sb_tx_msg  (cl_tx_msg[1][TRN]),
      .sb_trn_tx_ready(cl_tx_ready[1][TRN]),
      .sb_trn_rx_valid(cl_rx_valid[1][TRN]),
      .sb_trn_rx_msg  (cl_rx_msg[1][TRN]),
      .csr_sb_tx_valid(cl_tx_valid[1][CSR]),
      .csr_sb_tx_msg  (cl_tx_msg[1][CSR]),
      .sb_csr_tx_ready(cl_tx_ready[1][CSR]),
      .sb_csr_rx_valid(cl_rx_valid[1][CSR]),
      .sb_csr_rx_msg  (cl_rx_msg[1][CSR]),
      .fwd_sb_tx_valid(cl_tx_valid[1][FWD]),
      .fwd_sb_tx_msg  (cl_tx_msg[1][FWD]),
      .sb_fwd_tx_ready(cl_tx_ready[1][FWD]),
      .sb_fwd_rx_valid(cl_rx_valid[1][FWD]),
      .sb_fwd_rx_msg  (cl_rx_msg[1][FWD]),
      .fwd_sb_rx_ready(fwd_rx_ready[1]),
      .sb_err         (sb_err[1])
  );

  // ---------------------------------------------------------------------
  // wires with bit flips, lost clock pulses and delay
  // ---------------------------------------------------------------------
  // A flip inverts one whole bit time, so the receiver is sure to sample it,
  // and at most two flips land in one message, which CRC-8 always catches.
  // Clock pulses are only removed, never added, because an added pulse can
  // shift a message onto a CRC that passes by chance.
  logic [MAX_DELAY-1:0] line_clk[DIRS];
  logic [MAX_DELAY-1:0] line_data[DIRS];

  int ch_prev_clk[DIRS] = '{0, 0};
  int ch_low_run[DIRS] = '{0, 0};
  int ch_bit[DIRS] = '{0, 0};
  int ch_flip_first[DIRS] = '{-1, -1};
  int ch_flip_second[DIRS] = '{-1, -1};
  int ch_drop[DIRS] = '{-1, -1};
  int ch_invert[DIRS] = '{0, 0};
  int ch_suppress[DIRS] = '{0, 0};
  int flips_done[DIRS] = '{0, 0};
  int drops_done[DIRS] = '{0, 0};
  logic [3:0] ch_opcode[DIRS];
  int sync_seen[DIRS] = '{0, 0};
  int sync_hits[DIRS] = '{0, 0};

  for (genvar d = 0; d < DIRS; d++) begin : g_line
    assign rx_clk[d]  = line_clk[d][delay-1];
    assign rx_data[d] = line_data[d][delay-1];
  end

  initial begin
    line_clk  = '{default: '0};
    line_data = '{default: '0};
  end

  always @(posedge clk) begin
    for (int d = 0; d < DIRS; d++) begin
      logic clean_clk, clean_data, out_clk, out_data;
      // flops hold arbitrary values until the first edge in reset
      clean_clk  = side_in_reset(d) ? 1'b0 : tx_clk[d];
      clean_data = side_in_reset(d) ? 1'b0 : tx_data[d];

      if (clean_clk && ch_prev_clk[d] == 0) begin
        if (ch_low_run[d] >= GAP) begin
          ch_bit[d] = 0;
          ch_flip_first[d] = -1;
          ch_flip_second[d] = -1;
          ch_drop[d] = -1;
          if (rand_range(99) < flip_pct) begin
            ch_flip_first[d] = rand_range(63, 1);
            if (rand_range(1) == 1) ch_flip_second[d] = rand_range(63, 1);
          end
          if (rand_range(99) < drop_pct) ch_drop[d] = rand_range(63, 1);
        end else begin
          ch_bit[d]++;
        end
        if (ch_bit[d] == ch_drop[d]) begin
          ch_suppress[d] = 2;
          drops_done[d]++;
        end

        // Once the opcode is known, an SB_SYNC may get one flip in its body. A
        // message already hit in its opcode is left as it is.
        if (ch_bit[d] < 4) ch_opcode[d][ch_bit[d]] = clean_data;
        if (ch_bit[d] == 3 && ch_opcode[d] == 4'hA) begin
          if (sync_seen[d] >= sync_flip_from && sync_hits[d] < sync_flip &&
              !(ch_flip_first[d] inside {[1 : 3]}) && !(ch_flip_second[d] inside {[1 : 3]})) begin
            ch_flip_first[d] = 40;
            ch_flip_second[d] = -1;
            ch_drop[d] = -1;
            sync_hits[d]++;
          end
          sync_seen[d]++;
        end
      end
      if (!clean_clk && ch_prev_clk[d] == 1) begin
        if (ch_bit[d] + 1 == ch_flip_first[d] || ch_bit[d] + 1 == ch_flip_second[d]) begin
          ch_invert[d] = 4;
          flips_done[d]++;
        end
      end
      ch_low_run[d] = clean_clk ? 0 : ch_low_run[d] + 1;
      ch_prev_clk[d] = int'(clean_clk);

      out_clk = clean_clk && (ch_suppress[d] == 0);
      out_data = clean_data ^ (ch_invert[d] != 0);
      if (ch_suppress[d] != 0) ch_suppress[d]--;
      if (ch_invert[d] != 0) ch_invert[d]--;

      line_clk[d]  <= {line_clk[d][MAX_DELAY-2:0], out_clk};
      line_data[d] <= {line_data[d][MAX_DELAY-2:0], out_data};

      monitor_cycle(d, clean_clk, clean_data);
      monitor_cycle(d + 2, out_clk, out_data);
    end
  end

  // ---------------------------------------------------------------------
  // wire monitor, a reference decoder of the physical layer
  // ---------------------------------------------------------------------
  int            mon_prev_clk  [STREAMS] = '{0, 0, 0, 0};
  int            mon_low_run   [STREAMS] = '{0, 0, 0, 0};
  int            mon_high_run  [STREAMS] = '{0, 0, 0, 0};
  int            mon_prev_data [STREAMS] = '{0, 0, 0, 0};
  int            mon_bits      [STREAMS] = '{0, 0, 0, 0};
  logic   [63:0] mon_shift     [STREAMS];
  int            mon_crc_fail  [STREAMS] = '{0, 0, 0, 0};
  int            mon_messages  [STREAMS] = '{0, 0, 0, 0};
  int            mon_started   [STREAMS] = '{0, 0, 0, 0};
  int            resends       [   DIRS] = '{0, 0};
  int            naks_sent     [   DIRS] = '{0, 0};
  int            acks_sent     [   DIRS] = '{0, 0};
  int            data_sent     [   DIRS] = '{0, 0};
  int            max_seq       [   DIRS] = '{-1, -1};
  longint        mon_start     [STREAMS];
  int            sync_requests [   DIRS] = '{0, 0};
  int            sync_replies  [   DIRS] = '{0, 0};
  int            lost_requests [   DIRS] = '{0, 0};
  int            lost_replies  [   DIRS] = '{0, 0};
  longint        crc_fail_start[   DIRS]                 [$];
  longint        crc_fail_end  [   DIRS]                 [$];

  function automatic logic [7:0] ref_crc8(input logic [55:0] bits);
    logic [7:0] crc = 8'h00;
    for (int i = 0; i < 56; i++) begin
      logic feedback = crc[7] ^ bits[i];
      crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  task automatic monitor_cycle(input int s, input logic clk_v, input logic data_v);
    // a reset cuts the sender's message short, so its own wires are not checked then
    bit clean = (s < 2) && !side_in_reset(s);
    bit rising = clk_v && mon_prev_clk[s] == 0;
    bit falling = !clk_v && mon_prev_clk[s] == 1;

    if (clean && (int'(data_v) != mon_prev_data[s]) && !(falling || (!clk_v && mon_bits[s] == 0)))
      fail($sformatf("wire %0d: data changed away from a falling clock edge", s));
    if (clean && falling && mon_high_run[s] != 2)
      fail($sformatf("wire %0d: clock high for %0d cycles", s, mon_high_run[s]));

    if (rising) begin
      if (mon_low_run[s] >= GAP) begin
        mon_bits[s]  = 0;
        mon_start[s] = cycle;
      end else if (clean && mon_bits[s] == 0 && mon_started[s] != 0) begin
        fail($sformatf("wire %0d: gap of %0d cycles between messages", s, mon_low_run[s]));
      end else if (clean && mon_bits[s] != 0 && mon_low_run[s] != 2) begin
        fail($sformatf("wire %0d: clock low for %0d cycles inside a message", s, mon_low_run[s]));
      end
      mon_started[s] = 1;
      mon_shift[s][mon_bits[s]] = data_v;
      mon_bits[s]++;
      if (mon_bits[s] == 64) begin
        mon_bits[s] = 0;
        monitor_message(s, mon_shift[s]);
      end
    end

    mon_low_run[s]   = clk_v ? 0 : mon_low_run[s] + 1;
    mon_high_run[s]  = clk_v ? mon_high_run[s] + 1 : 0;
    mon_prev_clk[s]  = int'(clk_v);
    mon_prev_data[s] = int'(data_v);
  endtask

  task automatic monitor_message(input int s, input logic [63:0] bits);
    logic [3:0] opcode = bits[3:0];
    int seq = int'(bits[7:4]);
    bit crc_ok = (ref_crc8(bits[55:0]) == bits[63:56]);

    mon_messages[s]++;
    if (s >= 2) begin
      if (crc_ok) begin
        model_receive(s - 2, bits);
      end else begin
        mon_crc_fail[s]++;
        crc_fail_start[s-2].push_back(mon_start[s]);
        crc_fail_end[s-2].push_back(cycle);
        // the clean copy of the same message ended in this cycle too
        if (mon_shift[s-2][3:0] == 4'hA && mon_shift[s-2][8]) lost_replies[s-2]++;
        else if (mon_shift[s-2][3:0] == 4'hA) lost_requests[s-2]++;
      end
      return;
    end

    if (!crc_ok) fail($sformatf("wire %0d: transmitted message %h has a bad CRC", s, bits));
    if (opcode != 4'hA && peer_wait[s])
      fail($sformatf("wire %0d: message %h sent before the SB_SYNC reply", s, bits));
    if (opcode == 4'hA) begin
      if (seq != 0 || bits[55:9] != '0) fail($sformatf("wire %0d: malformed SB_SYNC %h", s, bits));
      if (bits[8]) sync_replies[s]++;
      else sync_requests[s]++;
    end else if (opcode == 4'h0 || opcode == 4'h1) begin
      if (seq != 0) fail($sformatf("wire %0d: acknowledgment with seq %0d", s, seq));
      if (opcode == 4'h1) naks_sent[s]++;
      else acks_sent[s]++;
    end else begin
      data_sent[s]++;
      if (seq == (max_seq[s] + 1) % 16) max_seq[s] = seq;
      else resends[s]++;
    end
  endtask

  // ---------------------------------------------------------------------
  // clients and scoreboard
  // ---------------------------------------------------------------------
  logic [51:0] expected_q  [DIRS]           [CLIENTS] [$];
  int          sent_count  [   2]           [CLIENTS];
  int          rsvd_sent   [   2] = '{0, 0};
  int          delivered   [DIRS]           [CLIENTS];
  int          lost        [DIRS]           [CLIENTS];
  int          replayed    [DIRS]           [CLIENTS];
  int          sb_err_count[   2] = '{0, 0};
  bit          side_up     [   2] = '{0, 0};

  initial begin
    sent_count = '{default: 0};
    delivered  = '{default: 0};
    lost       = '{default: 0};
    replayed   = '{default: 0};
  end

  // ---------------------------------------------------------------------
  // reference model of each sender's window, fed from the wires
  // ---------------------------------------------------------------------
  // A side waits from its reset until a good SB_SYNC reply reaches it. Its
  // window holds every message taken from a client until an acknowledgment in
  // the window frees it, and an SB_SYNC request from the neighbor numbers the
  // held messages from 0 again.

  // pre-reset messages of a reset sender that have not arrived are gone
  task automatic drop_lost(input int d);
    for (int c = 0; c < CLIENTS; c++) begin
      lost[d][c] += expected_q[d][c].size();
      expected_q[d][c].delete();
    end
    lost_pending[d] = 0;
  endtask

  // the receiving side restarted, so it gets every message still held again
  task automatic expect_held(input int d);
    if (lost_pending[d]) drop_lost(d);
    for (int c = 0; c < CLIENTS; c++) begin
      logic [51:0] again[$];
      int extra;
      foreach (held[d][i])
      if (held[d][i].client == c && !held[d][i].reserved) again.push_back(held[d][i].msg);
      extra = again.size() - expected_q[d][c].size();
      if (extra < 0) begin
        fail($sformatf(
             "dir %0d client %0d: %0d messages awaited but only %0d held",
             d,
             c,
             expected_q[d][c].size(),
             again.size()
             ));
        continue;
      end
      foreach (expected_q[d][c][i])
      if (expected_q[d][c][i] !== again[extra+i])
        fail($sformatf(
             "dir %0d client %0d: awaited message %h is not held", d, c, expected_q[d][c][i]));
      replayed[d][c] += extra;
      expected_q[d][c] = again;
    end
  endtask

  // a good message on direction d reaches side 1 - d
  task automatic model_receive(input int d, input logic [63:0] bits);
    int rx_side = 1 - d;
    logic [3:0] opcode = bits[3:0];
    int field = int'(bits[11:8]);

    if (side_in_reset(rx_side) || last_release[rx_side] > mon_start[d+2]) return;
    if (opcode == 4'hA && bits[8]) begin
      peer_wait[rx_side] = 0;
    end else if (opcode == 4'hA) begin
      if (lost_pending[d]) drop_lost(d);
      held_base[rx_side] = 0;
      expect_held(rx_side);
    end else if ((opcode == 4'h0 || opcode == 4'h1) && !peer_wait[rx_side]) begin
      int advance = (field + (opcode == 4'h0 ? 1 : 0) - held_base[rx_side]) & 15;
      if (advance <= held[rx_side].size()) begin
        repeat (advance) void'(held[rx_side].pop_front());
        held_base[rx_side] = (held_base[rx_side] + advance) & 15;
      end
    end
  endtask

  function automatic logic [3:0] pick_opcode(input int client, output bit reserved);
    reserved = 1'b0;
    case (client)
      TRN: return (rand_range(1) == 1) ? 4'h6 : 4'h5;
      FWD: return 4'h7;
      default: begin
        if (rand_range(99) < rsvd_pct) begin
          reserved = 1'b1;
          return 4'(rand_range(15, 11));
        end
        case (rand_range(
            4
        ))
          0: return 4'h2;
          1: return 4'h3;
          2: return 4'h4;
          3: return 4'h8;
          default: return 4'h9;
        endcase
      end
    endcase
  endfunction

  bit cl_reserved[2][CLIENTS];

  function automatic logic [51:0] new_message(input int side, input int c);
    bit reserved;
    logic [3:0] opcode;
    opcode = pick_opcode(c, reserved);
    cl_reserved[side][c] = reserved;
    return {rand32(), 16'(rand32()), opcode};
  endfunction

  // Resets are released here, in step with the clients, so that a message
  // can be offered in the first cycle after the release.
  int reset_cycles_left [2] = '{0, 0};
  bit first_offer_wait  [2] = '{0, 0};
  int first_offers_taken[2] = '{0, 0};

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (reset_cycles_left[side] > 0) begin
        for (int c = 0; c < CLIENTS; c++) cl_tx_valid[side][c] <= 1'b0;
        reset_cycles_left[side]--;
        if (reset_cycles_left[side] == 0) begin
          if (side == 0) rst_n_a <= 1'b1;
          else rst_n_b <= 1'b1;
          last_release[side] = cycle + 1;
          reset_events[side].push_back(cycle + 1);
          side_up[side] = 1;
          if (first_offer != 0) begin
            cl_tx_valid[side][TRN] <= 1'b1;
            cl_tx_msg[side][TRN]   <= new_message(side, TRN);
            first_offer_wait[side] = 1;
          end
        end
        continue;
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (cl_tx_valid[side][c] && cl_tx_ready[side][c]) begin
          if (cl_reserved[side][c]) rsvd_sent[side]++;
          else expected_q[side][c].push_back(cl_tx_msg[side][c]);
          held[side].push_back('{c, cl_tx_msg[side][c], cl_reserved[side][c]});
          if (held[side].size() > held_max[side]) held_max[side] = held[side].size();
          if (peer_wait[side])
            fail($sformatf("side %0d: client message taken before the SB_SYNC reply", side));
          if (c == TRN && first_offer_wait[side]) begin
            first_offer_wait[side] = 0;
            first_offers_taken[side]++;
          end
          sent_count[side][c]++;
          cl_tx_valid[side][c] <= 1'b0;
        end else if (!cl_tx_valid[side][c] && side_up[side] && sent_count[side][c] < msgs &&
                     rand_range(
                99
            ) < 3) begin
          cl_tx_valid[side][c] <= 1'b1;
          cl_tx_msg[side][c]   <= new_message(side, c);
        end
      end
      fwd_rx_ready[side] <= (rand_range(99) >= fwd_stall_pct);
      if (sb_err[side] && !side_in_reset(side)) sb_err_count[side]++;
    end
  end

  // a receiving side at index side sees direction 1 - side
  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      automatic int d = 1 - side;
      for (int c = 0; c < CLIENTS; c++) begin
        automatic
        bit
        take = cl_rx_valid[side][c] && (c != FWD || fwd_rx_ready[side]) && !side_in_reset(
            side
        );
        if (take) begin
          if (peer_wait[side])
            fail($sformatf(
                 "side %0d client %0d: message delivered before the SB_SYNC reply", side, c));
          if (expected_q[d][c].size() == 0) begin
            fail($sformatf("side %0d client %0d: unexpected message %h", side, c, cl_rx_msg[side][c]
                 ));
          end else begin
            automatic logic [51:0] want = expected_q[d][c].pop_front();
            if (want !== cl_rx_msg[side][c])
              fail($sformatf(
                   "side %0d client %0d: got %h, expected %h", side, c, cl_rx_msg[side][c], want));
          end
          delivered[d][c]++;
        end
      end
    end
  end

  // retry activity inside the DUTs
  int nak_gobacks  [2] = '{0, 0};
  int timer_gobacks[2] = '{0, 0};

  always @(posedge clk) begin
    if (u_sb_a.sb_nak_goback) nak_gobacks[0]++;
    if (u_sb_b.sb_nak_goback) nak_gobacks[1]++;
    if (u_sb_a.sb_retry_expired) timer_gobacks[0]++;
    if (u_sb_b.sb_retry_expired) timer_gobacks[1]++;
  end

  // ---------------------------------------------------------------------
  // sequence
  // ---------------------------------------------------------------------
  function automatic bit all_done();
    for (int side = 0; side < 2; side++)
    for (int c = 0; c < CLIENTS; c++) begin
      if (sent_count[side][c] < msgs || cl_tx_valid[side][c]) return 0;
      if (expected_q[side][c].size() != 0) return 0;
    end
    return 1;
  endfunction

  function automatic int total_taken();
    int sum = 0;
    for (int side = 0; side < 2; side++)
    for (int c = 0; c < CLIENTS; c++) sum += sent_count[side][c];
    return sum;
  endfunction

  // Take one end, or both, into reset between clock edges. The reset end's
  // model window and client offers go with it.
  task automatic reset_ends(input int which);
    automatic int hold = int'(rand_range(40, 1));
    @(negedge clk);
    $display("INFO reset of %s at cycle %0d for %0d cycles, window A %0d B %0d",
             which == 2 ? "both" : which == 0 ? "A" : "B", cycle, hold, held[0].size(),
             held[1].size());
    for (int side = 0; side < 2; side++) begin
      if (which != 2 && which != side) continue;
      if (side == 0) rst_n_a <= 1'b0;
      else rst_n_b <= 1'b0;
      side_up[side]   = 0;
      peer_wait[side] = 1;
      held[side].delete();
      held_base[side] = 0;
      lost_pending[side] = 1;
      first_offer_wait[side] = 0;
      reset_events[side].push_back(cycle);
      resets_done[side]++;
      reset_cycles_left[side] = hold;
    end
  endtask

  function automatic bit quiet();
    return (u_sb_a.sb_tx_next == u_sb_a.sb_tx_base) && (u_sb_b.sb_tx_next == u_sb_b.sb_tx_base) &&
        !u_sb_a.sb_ctl_owed && !u_sb_b.sb_ctl_owed && !u_sb_a.u_txphy.sbtx_busy &&
        !u_sb_b.u_txphy.sbtx_busy && mon_low_run[2] > 3 * GAP && mon_low_run[3] > 3 * GAP;
  endfunction

  initial begin
    cl_tx_valid  = '{default: 0};
    cl_tx_msg    = '{default: 0};
    cl_reserved  = '{default: 0};
    fwd_rx_ready = '{default: 1};
    repeat (5) @(posedge clk);
    rst_n_a <= 1'b1;
    last_release[0] = cycle + 1;
    reset_events[0].push_back(cycle + 1);
    side_up[0] = 1;
    if (late_reset != 0) begin
      // release B in the middle of one of A's messages
      automatic int target_bit = int'(rand_range(60, 2));
      repeat (rand_range(6000, 2000)) @(posedge clk);
      while (!(u_sb_a.u_txphy.sbtx_busy && int'(u_sb_a.u_txphy.sbtx_bit) == target_bit))
      @(posedge clk);
      $display("INFO releasing B at cycle %0d, A at message bit %0d", cycle,
               u_sb_a.u_txphy.sbtx_bit);
    end
    rst_n_b <= 1'b1;
    last_release[1] = cycle + 1;
    reset_events[1].push_back(cycle + 1);
    side_up[1] = 1;

    // resets in mid-traffic
    for (int k = 0; k < resets; k++) begin
      automatic int threshold = (k + 1) * 2 * CLIENTS * msgs / (resets + 2);
      while (total_taken() < threshold) @(posedge clk);
      repeat (rand_range(400)) @(posedge clk);
      if (reset_full != 0) begin
        automatic int other = 1 - reset_side;
        automatic longint give_up = cycle + 200_000;
        while (held[other].size() != 4 && cycle < give_up) @(posedge clk);
        if (held[other].size() != 4) fail($sformatf("side %0d never had a full window", other));
      end
      reset_ends(reset_side);
      while (reset_cycles_left[0] != 0 || reset_cycles_left[1] != 0 || peer_wait[0] || peer_wait[1])
      @(posedge clk);
    end

    while (!all_done()) @(posedge clk);
    while (!quiet()) @(posedge clk);
    repeat (3000) @(posedge clk);

    for (int d = 0; d < DIRS; d++) begin
      automatic int rx_side = 1 - d;
      automatic int want_err = rsvd_sent[d];
      automatic int maybe_err = 0;
      automatic int syncs_needed = 1 + resets_done[d] + lost_requests[d] + lost_replies[1-d];

      // a CRC failure close to a reset of the receiver may go unseen by it
      foreach (crc_fail_end[d][i]) begin
        automatic bit near = 0;
        foreach (reset_events[rx_side][j])
        if (reset_events[rx_side][j] >= crc_fail_start[d][i] - NEAR_BEFORE &&
            reset_events[rx_side][j] <= crc_fail_end[d][i] + NEAR_AFTER)
          near = 1;
        if (near) maybe_err++;
        else want_err++;
      end
      $display(
          "INFO dir %0d: data %0d resent %0d acks %0d naks %0d flips %0d drops %0d crc fails %0d",
          d, data_sent[d], resends[d], acks_sent[d], naks_sent[d], flips_done[d], drops_done[d],
          mon_crc_fail[d+2]);
      $display("INFO dir %0d: sender go-backs on NAK %0d on timer %0d, receiver sb_err %0d", d,
               nak_gobacks[d], timer_gobacks[d], sb_err_count[rx_side]);
      $display("INFO dir %0d: SB_SYNC requests %0d replies %0d, lost requests %0d replies %0d", d,
               sync_requests[d], sync_replies[d], lost_requests[d], lost_replies[d]);
      for (int c = 0; c < CLIENTS; c++) begin
        automatic
        int
        want = sent_count[d][c] - (c == CSR ? rsvd_sent[d] : 0) - lost[d][c] + replayed[d][c];
        $display("INFO dir %0d client %0d: taken %0d lost at reset %0d delivered again %0d", d, c,
                 sent_count[d][c], lost[d][c], replayed[d][c]);
        if (delivered[d][c] != want)
          fail($sformatf(
               "dir %0d client %0d: %0d delivered, expected %0d", d, c, delivered[d][c], want));
      end
      if (sb_err_count[rx_side] < want_err || sb_err_count[rx_side] > want_err + maybe_err)
        fail($sformatf(
             "dir %0d: %0d sb_err pulses, expected %0d to %0d",
             d,
             sb_err_count[rx_side],
             want_err,
             want_err + maybe_err
             ));
      if (sync_requests[d] < syncs_needed)
        fail($sformatf(
             "dir %0d: %0d SB_SYNC requests, at least %0d needed", d, sync_requests[d], syncs_needed
             ));
      if (flip_pct == 0 && drop_pct == 0 && late_reset == 0 && fwd_stall_pct == 0 && resets == 0 &&
          sync_flip == 0 && resends[d] != 0)
        fail($sformatf("dir %0d: %0d messages resent on clean wires", d, resends[d]));
      if (mon_crc_fail[d+2] > lost_requests[d] + lost_replies[d] && resets == 0 && sync_flip == 0 &&
          nak_gobacks[d] == 0)
        fail($sformatf("dir %0d: CRC failures but no retry on NAK", d));
      if (drops_done[d] > 0 && timer_gobacks[d] == 0)
        fail($sformatf("dir %0d: lost messages but no retry on the timer", d));
      if ((flip_pct > 0 || drop_pct > 0) && resends[d] == 0)
        fail($sformatf("dir %0d: errors injected but nothing resent", d));
    end

    // every requested scenario must actually have happened
    if (sync_flip != 0 && lost_requests[0] + lost_requests[1] + lost_replies[0] + lost_replies[1] == 0)
      fail("no SB_SYNC was lost to a bit error");
    for (int side = 0; side < 2; side++) begin
      automatic int want_resets = (reset_side == 2 || reset_side == side) ? resets : 0;
      if (resets_done[side] != want_resets)
        fail($sformatf("side %0d: %0d resets, %0d asked for", side, resets_done[side], want_resets
             ));
      if (first_offer != 0 && first_offers_taken[side] != resets_done[side])
        fail($sformatf(
             "side %0d: %0d of %0d first-cycle messages taken",
             side,
             first_offers_taken[side],
             resets_done[side]
             ));
    end

    if (errors == 0) begin
      $display("PASS tb_sb: %0d messages each way, seed %0d", CLIENTS * msgs, seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_sb: %0d errors", errors);
    end
  end

endmodule
