// Behavioral neighbor of one hop: sideband, training, line coding and flit framing.
`timescale 1ns / 1fs
module tb_nbr_phy #(
    parameter string NAME = "nbr",
    parameter int SKIP_INTERVAL = 1024,
    parameter int IDLE_LIMIT = 4096
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         rx_clk,
    output logic [575:0] tx_data,
    output logic [ 17:0] tx_idle,
    input  logic [575:0] rx_data,
    input  logic [ 17:0] rx_detect,
    output logic         sb_tx_clk,
    output logic         sb_tx_data,
    input  logic         sb_rx_clk,
    input  logic         sb_rx_data
);
  import tb_pkg::*;
  /* verilator lint_off BLKSEQ */  // behavioral model, state kept in blocking variables
  /* verilator lint_off UNUSEDSIGNAL */  // generator and LFSR state passed inout, indices use low bits

  localparam int LANES = 18;
  localparam int STEP_LIMIT = 65536;
  localparam int DOWN_WAIT = 4096;
  localparam int TEST_WORDS = 1024;
  localparam int TEST_START_MIN = 256;
  localparam int TEST_START_MAX = 8192;
  localparam int LANE_ERR_MAX = 2;
  localparam int DESKEW_STABLE = 32;
  localparam int ALIGN_LOSS_BEATS = 16384;
  localparam int SB_GAP = 32;
  localparam int SB_RESEND = 2048;
  localparam int SB_WINDOW = 4;
  localparam int CPL_WAIT = 100000;

  // receive history per lane, newest word in the top bits
  localparam int HIST_BITS = 288;
  localparam int SEARCH_BASE = 224;
  localparam int OUT_BASE = 128;

  // receive modes
  localparam int RXM_OFF = 0;
  localparam int RXM_TRAIN = 1;
  localparam int RXM_DATA = 2;

  // transmit phases
  localparam int TXP_IDLE = 0;
  localparam int TXP_TS = 1;
  localparam int TXP_SDS = 2;
  localparam int TXP_DATA = 3;

  // low-power handshake, our side
  localparam int LPP_NONE = 0;
  localparam int LPP_ASKED = 1;
  localparam int LPP_GRANTED = 2;
  localparam int LPP_CONFIRMED = 3;
  localparam int LPP_ABORTED = 4;

  // ------------------------------------------------------------------
  // knobs
  // ------------------------------------------------------------------
  int skip_interval;
  int idle_limit;
  bit [17:0] kill_tx;
  bit [17:0] kill_rx;
  bit width8_forced;
  int kept_forced;  // -1 follows the link state, 0 or 1 forces the flag sent
  bit enabled;
  int sb_error_percent;
  int sb_error_next;
  int lp_answer_delay;  // cycles from LP_GRANT to our answer
  bit lp_confirm_forced;  // answer LP_CONFIRM even with payload sent or unacknowledged
  int sds_skips;  // skip sets sent between the SDS and the first flit
  int gap_skips;  // most skip sets sent after a payload flit, drawn at random for each
  bit null_ok;  // NULL_OK sent in TRN_DETECT

  // ------------------------------------------------------------------
  // status for tests
  // ------------------------------------------------------------------
  int state;
  bit width8;
  bit kept_state;
  bit last_peer_kept;
  int retrains;
  int clears;
  int fails;
  int link_ups;
  int protocol_errors;
  bit [17:0] sent_mask;
  bit [17:0] peer_mask;
  bit [17:0] tx_lanes;
  bit [17:0] rx_lanes;
  longint rx_good;
  longint rx_bad;
  longint rx_crc_bad;
  longint rx_rs_bad;
  longint rx_nullified;
  longint rx_skips;
  int rx_skip_gap_max;  // most flit beats seen between two skip sets
  longint tx_flits;
  longint tx_skips;
  int sb_crc_errors;
  int sb_duplicates;
  int sb_rx_count;
  int sb_tx_count;
  int sb_resends;
  int sb_naks;
  int sb_syncs;
  int sb_corrupted;

  typedef struct {
    bit [3:0]  opcode;
    bit [3:0]  seq;
    bit [47:0] body;
    realtime   at;
  } sb_entry_t;
  sb_entry_t sb_log[$];
  sb_entry_t sb_tx_log[$];  // every message put on the wire, with its start time

  // low power and reports
  int lp_phase;
  int lp_answer_timer;
  bit lp_squelch;
  int lp_requests;
  int lp_grants;
  int lp_declines;
  int lp_cancels;
  int lp_enters;
  int lp_wakes_sent;
  int lp_wakes_received;
  int lp_detect_wakes;
  int lp_confirms;
  int lp_aborts;
  int lp_unexpected;
  longint rx_idle_words;
  sb_entry_t err_rpt_log[$];
  sb_entry_t irq_log[$];
  bit irq_level;

  tb_nbr_link_base link;

  // ------------------------------------------------------------------
  // core state (clk)
  // ------------------------------------------------------------------
  int step_timer;
  int down_timer;
  int idle_timer;
  longint idle_seen_good;
  bit retrain_request;
  bit sb_restart_request;
  bit lp_request_asked;
  bit lp_wake_asked;
  bit lp_leave_asked;

  bit sent_kept;
  bit peer_detect_seen;
  bit peer_kept;
  bit peer_null_ok;
  bit lanes_sent;
  bit peer_lanes_seen;
  bit aligned_sent;
  bit peer_aligned_seen;
  bit peer_down_seen;

  int tx_map[LOGICAL_LANES];
  int rx_map[LOGICAL_LANES];
  bit [17:0] rx_used;

  int rx_generation;
  int rx_mode_cmd;
  bit rx_width8_cmd;
  bit rx_sds_armed;
  int rx_map_cmd[LOGICAL_LANES];

  int tx_phase;
  int ts_index;
  bit go_data;
  bit tx_half;
  int tx_beat;
  int skip_count;
  int lead_skips;
  bit [2047:0] tx_flit;
  bit tx_payload;
  bit [511:0] tx_beat_data;
  bit [22:0] tx_lfsr[LOGICAL_LANES];

  // sideband transport
  bit [51:0] sb_new_q[$];
  bit [51:0] sb_window[16];
  bit [3:0] sb_base;
  bit [3:0] sb_next;
  bit [3:0] sb_ptr;
  int sb_timer;
  bit sb_reply_pending;
  bit [3:0] sb_reply_op;
  bit [3:0] sb_reply_seq;
  bit [63:0] sb_shift;
  bit sb_busy;
  int sb_bit;
  int sb_phase;
  int sb_gap;
  bit [1:0] sb_clk_sync;
  bit [1:0] sb_data_sync;
  bit sb_clk_prev;
  bit [63:0] sb_rx_shift;
  int sb_rx_bits;
  int sb_low;
  bit sb_armed;
  bit [3:0] sb_expect;
  bit sb_syncing;
  int sb_sync_timer;
  bit sb_sync_reply_pending;
  bit [63:0] rng;
  bit [63:0] skip_rng;

  // register access over the sideband
  bit [3:0] reg_tag;
  bit cpl_pending[16];
  bit cpl_done[16];
  bit [31:0] cpl_data[16];
  bit cpl_err[16];

  // ------------------------------------------------------------------
  // receive state (rx_clk)
  // ------------------------------------------------------------------
  int rx_seen_generation;
  int rx_mode;
  int unsigned rx_bitpos;
  bit [HIST_BITS-1:0] rx_hist[LANES];
  bit lane_locked[LANES];
  int unsigned lane_candidate[LANES];
  int unsigned lane_mark[LANES];
  int test_phase;
  int test_count;
  int lane_err[LANES];
  int lane_id[LANES];
  bit lane_bad[LANES];
  int stable_count;
  bit deskewed;
  int unsigned ref_mark;
  int lag[LANES];
  bit sds_second;
  bit data_on;
  bit [22:0] rx_lfsr[LOGICAL_LANES];
  bit [511:0] rx_beat;
  int rx_beat_idx;
  bit rx_half;
  bit [2047:0] rx_flit_buf;
  int beats_since_skip;
  bit lost_flagged;

  // published to the clk side
  int rx_done_generation;
  bit [17:0] rx_result_mask;
  int rx_result_lane[LANES];
  int rx_result_errors[LANES];
  int rx_deskew_generation;
  int rx_active_generation;
  int rx_lost_generation;

  // ------------------------------------------------------------------
  // flit errors on chosen transmit flits
  // ------------------------------------------------------------------
  // A request waits at the head of the queue until a flit matches it, then covers that flit and
  // the next count-1 flits. before_parity is added ahead of the RS parity (a CRC error the code
  // cannot see), after_parity after it and before scrambling (symbol errors).
  localparam int MATCH_ANY = 0;
  localparam int MATCH_PAYLOAD = 1;
  localparam int MATCH_NOP = 2;
  localparam int MATCH_NEW_ACK = 3;
  localparam int MATCH_NAK = 4;
  localparam int MATCH_NEW_CREDIT = 5;

  typedef struct {
    int match;
    int stack;
    int count;
    bit [2047:0] before_parity;
    bit [2047:0] after_parity;
  } inject_t;

  inject_t inject_queue[$];
  longint injected_flits = 0;
  bit [2047:0] injected_last;
  bit [7:0] sent_ack = 8'd255;
  bit [7:0] sent_credit[4] = '{8'd0, 8'd0, 8'd0, 8'd0};

  task automatic inject(input int match, input int stack, input int count,
                        input bit [2047:0] before_parity, input bit [2047:0] after_parity);
    inject_t entry;
    entry.match = match;
    entry.stack = stack;
    entry.count = count;
    entry.before_parity = before_parity;
    entry.after_parity = after_parity;
    inject_queue.push_back(entry);
  endtask

  function automatic bit inject_matches(input inject_t entry, input bit [31:0] header);
    case (entry.match)
      MATCH_PAYLOAD: return header[1:0] == TYPE_PAYLOAD;
      MATCH_NOP: return header[1:0] == TYPE_NOP;
      MATCH_NEW_ACK: return header[19:12] != sent_ack;
      MATCH_NAK: return header[20];
      MATCH_NEW_CREDIT:
      return int'(header[22:21]) == entry.stack && header[30:23] != sent_credit[header[22:21]];
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit [2047:0] seal_and_inject(input bit [2047:0] flit);
    bit [2047:0] sealed;
    bit hit;
    hit = inject_queue.size() > 0 && inject_matches(inject_queue[0], flit[31:0]);
    sent_ack = flit[19:12];
    sent_credit[flit[22:21]] = flit[30:23];
    if (!hit) return rs_fill(flit);
    sealed = rs_fill(flit ^ inject_queue[0].before_parity) ^ inject_queue[0].after_parity;
    // later flits of a run match whatever they are
    inject_queue[0].match = MATCH_ANY;
    inject_queue[0].count--;
    if (inject_queue[0].count <= 0) void'(inject_queue.pop_front());
    injected_flits++;
    injected_last = sealed;
    return sealed;
  endfunction

  // ------------------------------------------------------------------
  // test tasks
  // ------------------------------------------------------------------
  task automatic set_skip_interval(input int beats);
    skip_interval = beats;
  endtask

  // skip sets ahead of the next flit, which move our slot grid by whole beats
  task automatic add_lead_skips(input int count);
    lead_skips += count;
  endtask

  task automatic kill_tx_lanes(input bit [17:0] mask);
    kill_tx = mask;
  endtask

  task automatic kill_rx_lanes(input bit [17:0] mask);
    kill_rx = mask;
  endtask

  task automatic force_width8(input bit on);
    width8_forced = on;
  endtask

  task automatic force_kept(input int value);
    kept_forced = value;
  endtask

  // taken by the next TRN_DETECT we send
  task automatic set_null_ok(input bit on);
    null_ok = on;
  endtask

  task automatic set_enable(input bit on);
    enabled = on;
  endtask

  task automatic retrain();
    retrain_request = 1'b1;
  endtask

  // flip one bit in each of the next count messages sent
  task automatic sb_corrupt(input int count);
    sb_error_next += count;
  endtask

  // as after a reset of our sideband: queued and unacknowledged messages are lost, SB_SYNC runs
  task automatic sb_restart();
    sb_restart_request = 1'b1;
  endtask

  task automatic sb_send(input bit [3:0] opcode, input bit [47:0] body);
    sb_new_q.push_back({body, opcode});
  endtask

  task automatic reg_access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                            output bit [31:0] rdata, output bit err);
    bit [3:0] tag;
    int waited;
    tag = reg_tag;
    reg_tag = reg_tag + 4'd1;
    cpl_done[tag] = 1'b0;
    cpl_pending[tag] = 1'b1;
    if (write) sb_send(SB_REG_WR, {wdata, tag, addr});
    else sb_send(SB_REG_RD, {32'd0, tag, addr});
    waited = 0;
    while (!cpl_done[tag] && waited < CPL_WAIT) begin
      @(posedge clk);
      waited++;
    end
    if (!cpl_done[tag]) begin
      protocol_errors++;
      $display("ERROR %s: no REG_CPL for tag %0d address 0x%03h", NAME, tag, addr);
      rdata = 32'hDEAD_DEAD;
      err   = 1'b1;
    end else begin
      rdata = cpl_data[tag];
      err   = cpl_err[tag];
    end
  endtask

  task automatic reg_read(input bit [11:0] addr, output bit [31:0] rdata, output bit err);
    reg_access(1'b0, addr, 32'd0, rdata, err);
  endtask

  task automatic reg_write(input bit [11:0] addr, input bit [31:0] wdata, output bit err);
    bit [31:0] unused_data;
    reg_access(1'b1, addr, wdata, unused_data, err);
  endtask

  function automatic int sb_count(input bit [3:0] opcode);
    int n;
    n = 0;
    foreach (sb_log[i]) if (sb_log[i].opcode == opcode) n++;
    return n;
  endfunction

  // low-power messages received of one kind
  function automatic int lp_count(input bit [3:0] kind);
    int n;
    n = 0;
    foreach (sb_log[i]) if (sb_log[i].opcode == SB_LP && sb_log[i].body[3:0] == kind) n++;
    return n;
  endfunction

  // both are taken up by the state machine at its next clock
  task automatic lp_request();
    lp_request_asked = 1'b1;
  endtask

  task automatic lp_wake();
    lp_wake_asked = 1'b1;
  endtask

  // leave low power with TRN_DETECT alone, as a partner that lost track of the handshake
  task automatic lp_leave();
    lp_leave_asked = 1'b1;
  endtask

  // ------------------------------------------------------------------
  // knob defaults and plusargs
  // ------------------------------------------------------------------
  initial begin
    int value;
    bit [17:0] mask;
    int seed;
    skip_interval = SKIP_INTERVAL;
    idle_limit = IDLE_LIMIT;
    kill_tx = '0;
    kill_rx = '0;
    width8_forced = 1'b0;
    kept_forced = -1;
    enabled = 1'b1;
    sb_error_percent = 0;
    sb_error_next = 0;
    lp_answer_delay = 0;
    lp_confirm_forced = 1'b0;
    sds_skips = 0;
    gap_skips = 0;
    null_ok = 1'b1;
    retrain_request = 1'b0;
    sb_restart_request = 1'b0;
    lp_request_asked = 1'b0;
    lp_wake_asked = 1'b0;
    lp_leave_asked = 1'b0;
    reg_tag = 4'd0;
    for (int i = 0; i < 16; i++) begin
      cpl_done[i] = 1'b0;
      cpl_pending[i] = 1'b0;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = prng_seed(seed, NAME);
    skip_rng = prng_seed(seed, {NAME, "_skips"});
    if ($value$plusargs({NAME, "_skip=%d"}, value)) skip_interval = value;
    if ($value$plusargs({NAME, "_idle=%d"}, value)) idle_limit = value;
    if ($value$plusargs({NAME, "_kill_tx=%h"}, mask)) kill_tx = mask;
    if ($value$plusargs({NAME, "_kill_rx=%h"}, mask)) kill_rx = mask;
    if ($test$plusargs({NAME, "_width8"})) width8_forced = 1'b1;
    if ($value$plusargs({NAME, "_kept=%d"}, value)) kept_forced = value;
    if ($value$plusargs({NAME, "_sb_err=%d"}, value)) sb_error_percent = value;
    if ($value$plusargs({NAME, "_gap_skips=%d"}, value)) gap_skips = value;
    if ($value$plusargs({NAME, "_null_ok=%d"}, value)) null_ok = value != 0;
  end

  // ------------------------------------------------------------------
  // sideband transport
  // ------------------------------------------------------------------
  function automatic int sb_outstanding();
    return int'(4'(sb_next - sb_base));
  endfunction

  function automatic void sb_reply(input bit [3:0] opcode, input bit [3:0] seq);
    sb_reply_pending = 1'b1;
    sb_reply_op = opcode;
    sb_reply_seq = seq;
  endfunction

  function automatic void sb_reset_transport();
    sb_new_q.delete();
    sb_base = 4'd0;
    sb_next = 4'd0;
    sb_ptr = 4'd0;
    sb_timer = 0;
    sb_reply_pending = 1'b0;
    sb_expect = 4'd0;
    sb_rx_bits = 0;
    sb_syncing = 1'b1;
    sb_sync_timer = SB_RESEND;
    sb_sync_reply_pending = 1'b0;
  endfunction

  // SB_SYNC request: the receiver restarts at 0 and our unacknowledged messages are renumbered
  function automatic void sb_take_sync(input bit [47:0] body);
    bit [51:0] held[SB_WINDOW];
    int count;
    sb_syncs++;
    if (body[47:1] != 0) begin
      protocol_errors++;
      $display("ERROR %s: SB_SYNC with stray body bits 0x%012h", NAME, body);
    end
    sb_expect = 4'd0;
    sb_reply_pending = 1'b0;
    if (body[0]) begin
      sb_syncing = 1'b0;
      return;
    end
    sb_sync_reply_pending = 1'b1;
    count = sb_outstanding();
    for (int i = 0; i < count; i++) held[i] = sb_window[4'(int'(sb_base)+i)];
    for (int i = 0; i < count; i++) sb_window[i] = held[i];
    sb_base  = 4'd0;
    sb_next  = 4'(count);
    sb_ptr   = 4'd0;
    sb_timer = 0;
  endfunction

  function automatic void sb_take_ack(input bit [3:0] seq);
    int span;
    int freed;
    span  = sb_outstanding();
    freed = int'(4'(seq - sb_base)) + 1;
    if (freed > span) begin
      // stale or repeated acknowledgment of nothing outstanding
      return;
    end
    if (int'(4'(sb_ptr - sb_base)) < freed) sb_ptr = seq + 4'd1;
    sb_base  = seq + 4'd1;
    sb_timer = 0;
  endfunction

  function automatic void sb_take_nak(input bit [3:0] seq);
    if (int'(4'(seq - sb_base)) > sb_outstanding()) return;
    sb_naks++;
    sb_base  = seq;
    sb_ptr   = seq;
    sb_timer = 0;
  endfunction

  function automatic void sb_deliver(input bit [3:0] opcode, input bit [3:0] seq,
                                     input bit [47:0] body);
    sb_entry_t entry;
    entry.opcode = opcode;
    entry.seq = seq;
    entry.body = body;
    entry.at = $realtime;
    sb_log.push_back(entry);
    sb_rx_count++;
    case (opcode)
      SB_TRN:  trn_receive(body);
      SB_LP:   lp_receive(body[3:0]);
      SB_ERR_RPT: err_rpt_log.push_back(entry);
      SB_IRQ: begin
        irq_log.push_back(entry);
        irq_level = body[0];
      end
      SB_REG_CPL: begin
        if (!cpl_pending[body[15:12]]) begin
          protocol_errors++;
          $display("ERROR %s: REG_CPL with tag %0d not outstanding", NAME, body[15:12]);
        end
        cpl_data[body[15:12]] = body[47:16];
        cpl_err[body[15:12]] = body[0];
        cpl_done[body[15:12]] = 1'b1;
        cpl_pending[body[15:12]] = 1'b0;
      end
      default: ;
    endcase
  endfunction

  function automatic void sb_receive(input bit [63:0] msg);
    bit [3:0] opcode;
    bit [3:0] seq;
    if (!sb_crc_ok(msg)) begin
      sb_crc_errors++;
      if (!sb_syncing) sb_reply(SB_NAK, sb_expect);
      return;
    end
    opcode = msg[3:0];
    seq = msg[7:4];
    if ((opcode == SB_ACK || opcode == SB_NAK) && msg[55:4] != {44'd0, msg[11:8], 4'd0}) begin
      protocol_errors++;
      $display("ERROR %s: sideband ACK or NAK with stray bits, 0x%016h", NAME, msg);
    end
    if (opcode == SB_SYNC) begin
      if (seq != 0) begin
        protocol_errors++;
        $display("ERROR %s: SB_SYNC with seq %0d", NAME, seq);
      end
      sb_take_sync(msg[55:8]);
      return;
    end
    if (sb_syncing) return;
    if (opcode == SB_ACK) sb_take_ack(msg[11:8]);
    else if (opcode == SB_NAK) sb_take_nak(msg[11:8]);
    else begin
      if (seq == sb_expect) begin
        sb_expect = sb_expect + 4'd1;
        sb_deliver(opcode, seq, msg[55:8]);
      end else begin
        sb_duplicates++;
      end
      sb_reply(SB_ACK, sb_expect - 4'd1);
    end
  endfunction

  function automatic void sb_rx_step();
    bit clk_now;
    bit data_now;
    clk_now = sb_clk_sync[1];
    data_now = sb_data_sync[1];
    sb_clk_sync = {sb_clk_sync[0], sb_rx_clk};
    sb_data_sync = {sb_data_sync[0], sb_rx_data};
    if (!clk_now) begin
      if (sb_low < SB_GAP) sb_low++;
      if (sb_low >= SB_GAP) begin
        sb_armed   = 1'b1;
        sb_rx_bits = 0;
      end
    end else begin
      sb_low = 0;
    end
    if (clk_now && !sb_clk_prev && sb_armed) begin
      sb_rx_shift[sb_rx_bits] = data_now;
      sb_rx_bits++;
      if (sb_rx_bits == 64) begin
        sb_rx_bits = 0;
        sb_receive(sb_rx_shift);
      end
    end
    sb_clk_prev = clk_now;
  endfunction

  function automatic void sb_tx_step();
    bit [51:0] msg;
    bit picked;
    int flip;
    if (sb_syncing) begin
      if (sb_sync_timer < SB_RESEND) sb_sync_timer++;
    end else if (sb_outstanding() != 0) begin
      sb_timer++;
      if (sb_timer >= SB_RESEND) begin
        sb_ptr   = sb_base;
        sb_timer = 0;
        sb_resends++;
      end
    end

    if (!sb_busy) begin
      if (sb_gap < SB_GAP) sb_gap++;
      sb_tx_clk  <= 1'b0;
      sb_tx_data <= 1'b0;
      if (sb_gap < SB_GAP) return;
      picked = 1'b0;
      if (sb_sync_reply_pending) begin
        sb_shift = sb_pack(SB_SYNC, 4'd0, 48'd1);
        sb_sync_reply_pending = 1'b0;
        picked = 1'b1;
      end else if (sb_syncing) begin
        if (sb_sync_timer >= SB_RESEND) begin
          sb_shift = sb_pack(SB_SYNC, 4'd0, 48'd0);
          sb_sync_timer = 0;
          picked = 1'b1;
        end
      end else if (sb_reply_pending) begin
        sb_shift = sb_pack(sb_reply_op, 4'd0, {44'd0, sb_reply_seq});
        sb_reply_pending = 1'b0;
        picked = 1'b1;
      end else if (sb_ptr != sb_next) begin
        msg = sb_window[sb_ptr];
        sb_shift = sb_pack(msg[3:0], sb_ptr, msg[51:4]);
        sb_ptr = sb_ptr + 4'd1;
        sb_resends++;
        picked = 1'b1;
      end else if (sb_new_q.size() > 0 && sb_outstanding() < SB_WINDOW) begin
        msg = sb_new_q.pop_front();
        if (sb_outstanding() == 0) sb_timer = 0;
        sb_window[sb_next] = msg;
        sb_shift = sb_pack(msg[3:0], sb_next, msg[51:4]);
        sb_next = sb_next + 4'd1;
        sb_ptr = sb_next;
        picked = 1'b1;
      end
      if (!picked) return;
      begin
        sb_entry_t sent;
        sent.opcode = sb_shift[3:0];
        sent.seq = sb_shift[7:4];
        sent.body = sb_shift[55:8];
        sent.at = $realtime;
        sb_tx_log.push_back(sent);
      end
      if (sb_error_next > 0 || (sb_error_percent > 0 && prng_below(
              rng, 100
          ) < sb_error_percent)) begin
        if (sb_error_next > 0) sb_error_next--;
        sb_corrupted++;
        flip = prng_below(rng, 64);
        sb_shift[flip] = ~sb_shift[flip];
      end
      sb_tx_count++;
      sb_busy  = 1'b1;
      sb_bit   = 0;
      sb_phase = 0;
    end

    // two cycles low with the data changing, two cycles high
    sb_tx_clk  <= (sb_phase >= 2);
    sb_tx_data <= sb_shift[sb_bit];
    sb_phase++;
    if (sb_phase == 4) begin
      sb_phase = 0;
      sb_bit++;
      if (sb_bit == 64) begin
        sb_busy = 1'b0;
        sb_gap  = 0;
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // training
  // ------------------------------------------------------------------
  function automatic void trn_send(input bit [3:0] kind, input bit [43:0] rest);
    sb_new_q.push_back({rest, kind, SB_TRN});
  endfunction

  function automatic void leave_active();
    if (state == ST_ACTIVE) link.link_down();
  endfunction

  function automatic void enter_down(input int wait_cycles);
    leave_active();
    state = ST_DOWN;
    down_timer = wait_cycles;
    step_timer = 0;
    tx_phase = TXP_IDLE;
    go_data = 1'b0;
    rx_mode_cmd = RXM_OFF;
    rx_generation++;
  endfunction

  function automatic void enter_detect();
    leave_active();
    state = ST_DETECT;
    step_timer = 0;
    tx_phase = TXP_IDLE;
    go_data = 1'b0;
    rx_mode_cmd = RXM_OFF;
    rx_generation++;
    sent_kept = (kept_forced >= 0) ? kept_forced[0] : kept_state;
    trn_send(TRN_DETECT, {42'd0, null_ok, sent_kept});
    link.null_ok = null_ok;
  endfunction

  function automatic void enter_lane_test();
    state = ST_LANE_TEST;
    step_timer = 0;
    tx_phase = TXP_TS;
    ts_index = 0;
    tx_lanes = '1;
    rx_mode_cmd = RXM_TRAIN;
    rx_sds_armed = 1'b0;
    rx_generation++;
  endfunction

  function automatic void fail_attempt(input string why);
    fails++;
    $display("%0t %s: training attempt failed in state %0d: %s", $realtime, NAME, state, why);
    enter_down(DOWN_WAIT);
  endfunction

  function automatic void trn_receive(input bit [47:0] body);
    case (body[3:0])
      TRN_DETECT: begin
        // held until the next DETECT step, and it voids the partner's earlier lane and align news
        peer_detect_seen = 1'b1;
        peer_kept = body[4];
        peer_null_ok = body[5];
        peer_lanes_seen = 1'b0;
        peer_aligned_seen = 1'b0;
        if (state == ST_ACTIVE) begin
          $display("%0t %s: retrain, TRN_DETECT with kept %0d received", $realtime, NAME, body[4]);
          retrains++;
          enter_detect();
        end
        if (state == ST_LOW_POWER) begin
          $display("%0t %s: TRN_DETECT with kept %0d in LOW_POWER", $realtime, NAME, body[4]);
          lp_detect_wakes++;
          leave_low_power();
        end
      end
      TRN_LANES: begin
        peer_lanes_seen = 1'b1;
        peer_mask = body[22:5];
      end
      TRN_ALIGNED: peer_aligned_seen = 1'b1;
      TRN_DOWN: peer_down_seen = 1'b1;
      default: begin
        protocol_errors++;
        $display("ERROR %s: TRN message of unknown kind %0d", NAME, body[3:0]);
      end
    endcase
  endfunction

  function automatic void clear_link_state();
    kept_state = 1'b0;
    clears++;
    link.peer_null_ok = 1'b0;
    link.link_clear();
  endfunction

  // ------------------------------------------------------------------
  // low power
  // ------------------------------------------------------------------
  function automatic void lp_send(input bit [3:0] kind);
    sb_new_q.push_back({44'd0, kind, SB_LP});
  endfunction

  function automatic void lp_unexpected_kind(input bit [3:0] kind);
    lp_unexpected++;
    protocol_errors++;
    $display("ERROR %0t %s: LP kind %0d in state %0d, handshake phase %0d", $realtime, NAME, kind,
             state, lp_phase);
  endfunction

  function automatic void enter_low_power();
    leave_active();
    state = ST_LOW_POWER;
    step_timer = 0;
    tx_phase = TXP_IDLE;
    go_data = 1'b0;
    rx_mode_cmd = RXM_OFF;
    rx_generation++;
    lp_phase = LPP_NONE;
    lp_squelch = 1'b0;
    lp_enters++;
    $display("%0t %s: LOW_POWER", $realtime, NAME);
  endfunction

  // a wake retrains with our kept flag, so the link layer picks up where it stopped
  function automatic void leave_low_power();
    link.lp_hold(1'b0);
    $display("%0t %s: leaving LOW_POWER", $realtime, NAME);
    enter_detect();
  endfunction

  function automatic void lp_receive(input bit [3:0] kind);
    case (kind)
      LP_GRANT: begin
        if (lp_phase != LPP_ASKED || state != ST_ACTIVE) lp_unexpected_kind(kind);
        else begin
          lp_grants++;
          link.lp_hold(1'b1);
          lp_phase = LPP_GRANTED;
          lp_answer_timer = lp_answer_delay;
        end
      end
      LP_DECLINE: begin
        if (lp_phase != LPP_ASKED) lp_unexpected_kind(kind);
        else begin
          lp_declines++;
          lp_phase = LPP_NONE;
        end
      end
      LP_ENTER: begin
        if (lp_phase != LPP_CONFIRMED || state != ST_ACTIVE) lp_unexpected_kind(kind);
        else enter_low_power();
      end
      LP_CANCEL: begin
        if (lp_phase != LPP_CONFIRMED && lp_phase != LPP_ABORTED) lp_unexpected_kind(kind);
        else begin
          lp_cancels++;
          lp_phase = LPP_NONE;
          lp_squelch = 1'b0;
          link.lp_hold(1'b0);
        end
      end
      LP_WAKE: begin
        lp_wakes_received++;
        if (state == ST_LOW_POWER) leave_low_power();
      end
      default: lp_unexpected_kind(kind);
    endcase
  endfunction

  function automatic void lp_answer();
    if (link.lp_quiet() || lp_confirm_forced) begin
      lp_send(LP_CONFIRM);
      lp_phase = LPP_CONFIRMED;
      lp_confirms++;
      // the retimer may drop to electrical idle before its LP_ENTER arrives
      lp_squelch = 1'b1;
    end else begin
      lp_send(LP_ABORT);
      lp_phase = LPP_ABORTED;
      lp_aborts++;
    end
  endfunction

  function automatic void width_and_maps();
    int mine;
    int theirs;
    int lanes;
    mine   = popcount18(sent_mask);
    theirs = popcount18(peer_mask);
    if (mine >= 16 && theirs >= 16) lanes = 16;
    else if (mine >= 8 && theirs >= 8) lanes = 8;
    else begin
      fail_attempt($sformatf("too few lanes, %0d here and %0d at the partner", mine, theirs));
      return;
    end
    width8   = (lanes == 8);
    tx_lanes = lowest_lanes(peer_mask, lanes);
    rx_used  = '0;
    for (int l = 0; l < LOGICAL_LANES; l++) begin
      if (l < lanes) begin
        tx_map[l] = nth_lane(peer_mask, l);
        rx_map[l] = rx_result_lane[nth_lane(sent_mask, l)];
        rx_used[rx_map[l]] = 1'b1;
      end else begin
        tx_map[l] = tx_map[l%8];
        rx_map[l] = rx_map[l%8];
      end
      rx_map_cmd[l] = rx_map[l];
    end
    rx_lanes = rx_used;
    rx_width8_cmd = width8;
    state = ST_CONFIG;
    step_timer = 0;
    rx_mode_cmd = RXM_DATA;
    rx_generation++;
  endfunction

  function automatic void fsm_step();
    bit [17:0] mask;
    step_timer++;

    if (sb_restart_request) begin
      sb_restart_request = 1'b0;
      sb_reset_transport();
    end

    if (peer_down_seen) begin
      peer_down_seen = 1'b0;
      $display("%0t %s: TRN_DOWN received", $realtime, NAME);
      clear_link_state();
      enter_down(DOWN_WAIT);
      return;
    end

    if (lp_request_asked) begin
      lp_request_asked = 1'b0;
      if (state != ST_ACTIVE || lp_phase != LPP_NONE) begin
        protocol_errors++;
        $display("ERROR %s: low-power request in state %0d, handshake phase %0d", NAME, state,
                 lp_phase);
      end else begin
        link.lp_mark();
        lp_send(LP_REQ);
        lp_phase = LPP_ASKED;
        lp_requests++;
      end
    end

    if (lp_wake_asked) begin
      lp_wake_asked = 1'b0;
      if (state != ST_LOW_POWER) begin
        protocol_errors++;
        $display("ERROR %s: wake asked outside low power, state %0d", NAME, state);
      end else begin
        lp_send(LP_WAKE);
        lp_wakes_sent++;
        leave_low_power();
      end
    end

    if (lp_leave_asked) begin
      lp_leave_asked = 1'b0;
      if (state == ST_LOW_POWER) leave_low_power();
    end

    if (lp_phase == LPP_GRANTED) begin
      if (lp_answer_timer > 0) lp_answer_timer--;
      else lp_answer();
    end

    case (state)
      ST_DOWN: begin
        if (down_timer > 0) down_timer--;
        else if (enabled && popcount18(rx_detect & ~kill_rx) >= 8) enter_detect();
      end

      ST_DETECT: begin
        if (peer_detect_seen) begin
          last_peer_kept = peer_kept;
          if (!(sent_kept && peer_kept)) clear_link_state();
          link.peer_null_ok = peer_null_ok;
          peer_detect_seen = 1'b0;
          lanes_sent = 1'b0;
          aligned_sent = 1'b0;
          enter_lane_test();
        end
      end

      ST_LANE_TEST: begin
        if (!lanes_sent && rx_done_generation == rx_generation) begin
          mask = rx_result_mask;
          if (width8_forced) mask = lowest_lanes(mask, 8);
          sent_mask = mask;
          trn_send(TRN_LANES, {25'd0, mask, 1'b0});
          lanes_sent = 1'b1;
        end
        if (lanes_sent && peer_lanes_seen) width_and_maps();
      end

      ST_CONFIG: begin
        if (rx_deskew_generation == rx_generation) begin
          trn_send(TRN_ALIGNED, 44'd0);
          aligned_sent = 1'b1;
          rx_sds_armed = 1'b1;
          state = ST_ALIGN;
          step_timer = 0;
        end
      end

      ST_ALIGN: begin
        if (aligned_sent && peer_aligned_seen) go_data = 1'b1;
        if (tx_phase == TXP_DATA && rx_active_generation == rx_generation) begin
          state = ST_ACTIVE;
          kept_state = 1'b1;
          peer_detect_seen = 1'b0;
          link_ups++;
          idle_timer = 0;
          idle_seen_good = rx_good + rx_nullified;
          $display("%0t %s: ACTIVE at %0d lanes", $realtime, NAME, width8 ? 8 : 16);
          link.link_up();
        end
      end

      ST_ACTIVE: begin
        if (rx_good + rx_nullified != idle_seen_good) begin
          idle_seen_good = rx_good + rx_nullified;
          idle_timer = 0;
        end else begin
          idle_timer++;
        end
        if (retrain_request) begin
          retrain_request = 1'b0;
          retrains++;
          enter_detect();
        end else if ((rx_detect & rx_used) != rx_used) begin
          $display("%0t %s: retrain, used lane lost detect", $realtime, NAME);
          retrains++;
          enter_detect();
        end else if (rx_lost_generation == rx_generation) begin
          $display("%0t %s: retrain, no skip set received", $realtime, NAME);
          retrains++;
          enter_detect();
        end else if (idle_limit > 0 && idle_timer > idle_limit * (width8 ? 8 : 4)) begin
          $display("%0t %s: retrain, no good flit for %0d flit slots", $realtime, NAME, idle_limit);
          retrains++;
          enter_detect();
        end
      end

      default: ;
    endcase

    if (state != ST_DOWN && state != ST_ACTIVE && state != ST_LOW_POWER && step_timer >= STEP_LIMIT)
      fail_attempt("step timeout");
    retrain_request = 1'b0;
  endfunction

  // ------------------------------------------------------------------
  // transmit words
  // ------------------------------------------------------------------
  function automatic bit [511:0] next_beat();
    bit [511:0] beat;
    bit [ 22:0] lfsr;
    bit [ 31:0] keys;
    if (tx_beat == 0 && (skip_count >= skip_interval || lead_skips > 0)) begin
      for (int l = 0; l < LOGICAL_LANES; l++) beat[32*l+:32] = SKIP_WORD;
      skip_count = 0;
      if (lead_skips > 0) lead_skips--;
      tx_skips++;
      return beat;
    end
    if (tx_beat == 0) begin
      tx_flit = link.next_tx_flit();
      tx_payload = tx_flit[1:0] == TYPE_PAYLOAD;
      tx_flit = seal_and_inject(tx_flit);
      tx_flits++;
    end
    beat = tx_flit[512*tx_beat+:512];
    // through a local copy: Verilator 5.052 lost the keystream with the array element passed inout
    for (int l = 0; l < LOGICAL_LANES; l++) begin
      lfsr = tx_lfsr[l];
      keys = scr_word(lfsr);
      tx_lfsr[l] = lfsr;
      beat[32*l+:32] = beat[32*l+:32] ^ keys;
    end
    tx_beat = (tx_beat + 1) % 4;
    skip_count++;
    if (tx_beat == 0 && tx_payload && gap_skips > 0)
      lead_skips += prng_below(skip_rng, gap_skips + 1);
    return beat;
  endfunction

  function automatic void tx_step();
    bit [575:0] word;
    bit [17:0] idle;
    int lanes;
    word  = '0;
    idle  = '1;
    lanes = width8 ? 8 : 16;
    case (tx_phase)
      TXP_TS: begin
        for (int p = 0; p < LANES; p++) begin
          if (tx_lanes[p]) begin
            word[32*p+:32] = ts_word(ts_index, 8'(p));
            idle[p] = 1'b0;
          end
        end
        if (ts_index == TS_WORDS - 1 && go_data) begin
          tx_phase = TXP_SDS;
          tx_half  = 1'b0;
        end
        ts_index = (ts_index + 1) % TS_WORDS;
      end

      TXP_SDS: begin
        for (int l = 0; l < lanes; l++) begin
          word[32*tx_map[l]+:32] = SDS_WORD;
          idle[tx_map[l]] = 1'b0;
        end
        if (width8 && !tx_half) begin
          tx_half = 1'b1;
        end else begin
          tx_phase = TXP_DATA;
          tx_half = 1'b0;
          tx_beat = 0;
          skip_count = 0;
          lead_skips = sds_skips;
          for (int l = 0; l < LOGICAL_LANES; l++) tx_lfsr[l] = scr_seed(l);
        end
      end

      TXP_DATA: begin
        if (!tx_half) tx_beat_data = next_beat();
        for (int l = 0; l < lanes; l++) begin
          word[32*tx_map[l]+:32] = tx_beat_data[32*(tx_half?l+8 : l)+:32];
          idle[tx_map[l]] = 1'b0;
        end
        if (width8) tx_half = !tx_half;
      end

      default: ;
    endcase
    for (int p = 0; p < LANES; p++) if (kill_tx[p]) word[32*p+:32] = '0;
    tx_data <= word;
    tx_idle <= idle | kill_tx;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (link == null) link = new(NAME);
      state = ST_DOWN;
      width8 = 1'b0;
      kept_state = 1'b0;
      last_peer_kept = 1'b0;
      retrains = 0;
      clears = 0;
      fails = 0;
      link_ups = 0;
      protocol_errors = 0;
      sent_mask = '0;
      peer_mask = '0;
      tx_lanes = '0;
      rx_lanes = '0;
      tx_flits = 0;
      tx_skips = 0;
      step_timer = 0;
      down_timer = 0;
      idle_timer = 0;
      idle_seen_good = 0;
      sent_kept = 1'b0;
      peer_detect_seen = 1'b0;
      peer_kept = 1'b0;
      peer_null_ok = 1'b0;
      lanes_sent = 1'b0;
      peer_lanes_seen = 1'b0;
      aligned_sent = 1'b0;
      peer_aligned_seen = 1'b0;
      peer_down_seen = 1'b0;
      rx_used = '0;
      for (int l = 0; l < LOGICAL_LANES; l++) begin
        tx_map[l] = l;
        rx_map[l] = l;
        rx_map_cmd[l] = l;
        tx_lfsr[l] = scr_seed(l);
      end
      rx_generation = 0;
      rx_mode_cmd = RXM_OFF;
      rx_width8_cmd = 1'b0;
      rx_sds_armed = 1'b0;
      tx_phase = TXP_IDLE;
      ts_index = 0;
      go_data = 1'b0;
      tx_half = 1'b0;
      tx_beat = 0;
      skip_count = 0;
      lead_skips = 0;
      tx_flit = '0;
      tx_payload = 1'b0;
      tx_beat_data = '0;
      sb_reset_transport();
      sb_busy = 1'b0;
      sb_bit = 0;
      sb_phase = 0;
      sb_gap = 0;
      sb_shift = '0;
      sb_clk_sync = 2'b00;
      sb_data_sync = 2'b00;
      sb_clk_prev = 1'b0;
      sb_rx_shift = '0;
      sb_low = 0;
      sb_armed = 1'b0;
      sb_crc_errors = 0;
      sb_duplicates = 0;
      sb_rx_count = 0;
      sb_tx_count = 0;
      sb_resends = 0;
      sb_naks = 0;
      sb_syncs = 0;
      sb_corrupted = 0;
      sb_log.delete();
      sb_tx_log.delete();
      lp_phase = LPP_NONE;
      lp_answer_timer = 0;
      lp_squelch = 1'b0;
      lp_requests = 0;
      lp_grants = 0;
      lp_declines = 0;
      lp_cancels = 0;
      lp_enters = 0;
      lp_wakes_sent = 0;
      lp_wakes_received = 0;
      lp_detect_wakes = 0;
      lp_confirms = 0;
      lp_aborts = 0;
      lp_unexpected = 0;
      err_rpt_log.delete();
      irq_log.delete();
      irq_level = 1'b0;
      tx_data <= '0;
      tx_idle <= '1;
      sb_tx_clk <= 1'b0;
      sb_tx_data <= 1'b0;
    end else begin
      sb_rx_step();
      fsm_step();
      tx_step();
      sb_tx_step();
    end
  end

  // ------------------------------------------------------------------
  // receive
  // ------------------------------------------------------------------
  // We receive on rx_clk, the clock forwarded with the partner's words, so no elastic buffer is
  // needed. Flits are only checked, never corrected, and any nonzero syndrome makes a flit bad.
  function automatic bit [31:0] lane_word(input int lane, input int start);
    return rx_hist[lane][start+:32];
  endfunction

  // word of a lane aligned on its own marker, for the lane test
  function automatic bit [31:0] own_word(input int lane, output int index);
    int start;
    int unsigned pos;
    start = OUT_BASE + int'(lane_mark[lane] % 32);
    pos   = rx_bitpos - HIST_BITS + start;
    index = int'(((pos - lane_mark[lane]) % 256) / 32);
    return lane_word(lane, start);
  endfunction

  // deskewed word of logical lane l
  function automatic bit [31:0] logical_word(input int l);
    int lane;
    lane = rx_map_cmd[l];
    return lane_word(lane, OUT_BASE + int'(ref_mark % 32) - lag[lane]);
  endfunction

  function automatic int grid_index();
    int unsigned pos;
    pos = rx_bitpos - HIST_BITS + OUT_BASE + (ref_mark % 32);
    return int'(((pos - ref_mark) % 256) / 32);
  endfunction

  function automatic void find_markers();
    int unsigned at;
    for (int p = 0; p < LANES; p++) begin
      for (int o = 0; o < 32; o++) begin
        if (rx_hist[p][SEARCH_BASE+o+:32] == TS_MARKER) begin
          at = rx_bitpos - HIST_BITS + SEARCH_BASE + o;
          if (at - lane_candidate[p] == 256) begin
            lane_locked[p] = 1'b1;
            lane_mark[p]   = at;
          end
          lane_candidate[p] = at;
        end
      end
      if (lane_locked[p] && rx_bitpos - lane_mark[p] > 4 * 256 + 64) lane_locked[p] = 1'b0;
    end
  endfunction

  function automatic void lane_test_step();
    int waiting;
    int index;
    int id;
    bit [31:0] word;
    bit [17:0] mask;
    bit usable;
    case (test_phase)
      0: begin
        // the window starts once every detected lane is aligned, within the allowed span
        test_count++;
        waiting = 0;
        for (int p = 0; p < LANES; p++)
        if (rx_detect[p] && !kill_rx[p] && !lane_locked[p]) waiting++;
        if ((test_count >= TEST_START_MIN && waiting == 0) || test_count >= TEST_START_MAX) begin
          test_phase = 2;
          test_count = 0;
          for (int p = 0; p < LANES; p++) begin
            lane_bad[p] = !(lane_locked[p] && rx_detect[p] && !kill_rx[p]);
            lane_err[p] = 0;
            lane_id[p]  = -1;
          end
        end
      end
      2: begin
        for (int p = 0; p < LANES; p++) begin
          usable = lane_locked[p] && rx_detect[p] && !kill_rx[p];
          if (!usable) lane_bad[p] = 1'b1;
          if (!lane_bad[p]) begin
            word = own_word(p, index);
            if (index == 1) begin
              id = ts_lane_id(word);
              if (id < 0 || id >= LANES) lane_err[p]++;
              else if (lane_id[p] < 0) lane_id[p] = id;
              else if (lane_id[p] != id) begin
                lane_err[p]++;
                lane_bad[p] = 1'b1;
              end
            end else if (word != ts_word(index, 8'd0)) begin
              lane_err[p]++;
            end
          end
        end
        test_count++;
        if (test_count == TEST_WORDS) begin
          mask = '0;
          for (int p = 0; p < LANES; p++) begin
            rx_result_errors[p] <= lane_err[p];
            if (!lane_bad[p] && lane_err[p] <= LANE_ERR_MAX && lane_id[p] >= 0) begin
              if (!mask[lane_id[p]]) begin
                mask[lane_id[p]] = 1'b1;
                rx_result_lane[lane_id[p]] <= p;
              end
            end
          end
          rx_result_mask <= mask;
          rx_done_generation <= rx_seen_generation;
          test_phase = 3;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void deskew_step();
    int lanes;
    int ref_lane;
    int p;
    int q;
    bit ok;
    bit fits;
    lanes = rx_width8_cmd ? 8 : 16;
    ok = 1'b1;
    for (int l = 0; l < lanes; l++) begin
      p = rx_map_cmd[l];
      if (!(lane_locked[p] && rx_detect[p] && rx_bitpos - lane_mark[p] <= 256 + 128)) ok = 1'b0;
    end
    ref_lane = -1;
    if (ok) begin
      for (int l = 0; l < lanes && ref_lane < 0; l++) begin
        p = rx_map_cmd[l];
        fits = 1'b1;
        for (int k = 0; k < lanes; k++) begin
          q = rx_map_cmd[k];
          if (((lane_mark[p] - lane_mark[q]) % 256) > 127) fits = 1'b0;
        end
        if (fits) ref_lane = p;
      end
    end
    if (ref_lane < 0) begin
      stable_count = 0;
      return;
    end
    stable_count++;
    if (stable_count < DESKEW_STABLE) return;
    ref_mark = lane_mark[ref_lane];
    for (int l = 0; l < lanes; l++) begin
      p = rx_map_cmd[l];
      lag[p] = int'((lane_mark[ref_lane] - lane_mark[p]) % 256);
    end
    deskewed = 1'b1;
    rx_deskew_generation <= rx_seen_generation;
  endfunction

  function automatic void start_data();
    data_on = 1'b1;
    for (int l = 0; l < LOGICAL_LANES; l++) rx_lfsr[l] = scr_seed(l);
    rx_beat_idx = 0;
    rx_half = 1'b0;
    beats_since_skip = 0;
    lost_flagged = 1'b0;
    rx_active_generation <= rx_seen_generation;
  endfunction

  function automatic void sds_step();
    int lanes;
    int hits;
    if (sds_second) begin
      sds_second = 1'b0;
      start_data();
      return;
    end
    lanes = rx_width8_cmd ? 8 : 16;
    hits  = 0;
    for (int l = 0; l < lanes; l++) if (logical_word(l) == SDS_WORD) hits++;
    if (hits < (rx_width8_cmd ? MATCH_MIN_8 : MATCH_MIN_16)) return;
    if (grid_index() != 0) begin
      protocol_errors++;
      $display("ERROR %s: SDS at training set word %0d", NAME, grid_index());
    end
    if (rx_width8_cmd) sds_second = 1'b1;
    else start_data();
  endfunction

  function automatic void flit_done();
    bit rs_ok;
    bit crc_ok;
    bit good;
    rs_ok  = rs_clean(rx_flit_buf);
    crc_ok = flit_crc_ok(rx_flit_buf);
    good   = rs_ok && crc_ok;

    // nullified: neither good nor bad, and it keeps the idle timer quiet as a good flit does
    if (rs_ok && !crc_ok && flit_nullified(rx_flit_buf)) begin
      rx_nullified++;
      link.rx_null(rx_flit_buf);
      return;
    end

    if (!rs_ok) rx_rs_bad++;
    if (!crc_ok) rx_crc_bad++;
    if (good) rx_good++;
    else rx_bad++;
    link.rx_flit(rx_flit_buf, good);
  endfunction

  function automatic void beat_step(input bit [511:0] beat);
    int hits;
    bit [22:0] lfsr;
    bit [31:0] keys;
    beats_since_skip++;
    if (rx_beat_idx == 0) begin
      hits = 0;
      for (int l = 0; l < (rx_width8_cmd ? 8 : 16); l++) if (beat[32*l+:32] == SKIP_WORD) hits++;
      if (hits >= (rx_width8_cmd ? MATCH_MIN_8 : MATCH_MIN_16)) begin
        rx_skips++;
        if (beats_since_skip - 1 > rx_skip_gap_max) rx_skip_gap_max = beats_since_skip - 1;
        beats_since_skip = 0;
        return;
      end
    end
    for (int l = 0; l < LOGICAL_LANES; l++) begin
      lfsr = rx_lfsr[l];
      keys = scr_word(lfsr);
      rx_lfsr[l] = lfsr;
      beat[32*l+:32] = beat[32*l+:32] ^ keys;
    end
    rx_flit_buf[512*rx_beat_idx+:512] = beat;
    rx_beat_idx++;
    if (rx_beat_idx == 4) begin
      rx_beat_idx = 0;
      flit_done();
    end
    if (beats_since_skip > ALIGN_LOSS_BEATS && !lost_flagged) begin
      lost_flagged = 1'b1;
      rx_lost_generation <= rx_seen_generation;
    end
  endfunction

  function automatic bit idle_word();
    for (int l = 0; l < (rx_width8_cmd ? 8 : 16); l++) if (logical_word(l) != '0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void data_step();
    // Electrical idle from the retimer once we confirmed: drop the flit it cut short.
    if (lp_squelch && idle_word()) begin
      rx_idle_words++;
      rx_beat_idx = 0;
      rx_half = 1'b0;
      return;
    end
    if (!rx_width8_cmd) begin
      for (int l = 0; l < LOGICAL_LANES; l++) rx_beat[32*l+:32] = logical_word(l);
      beat_step(rx_beat);
    end else if (!rx_half) begin
      for (int l = 0; l < 8; l++) rx_beat[32*l+:32] = logical_word(l);
      rx_half = 1'b1;
    end else begin
      for (int l = 0; l < 8; l++) rx_beat[32*(l+8)+:32] = logical_word(l);
      rx_half = 1'b0;
      beat_step(rx_beat);
    end
  endfunction

  always @(posedge rx_clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_seen_generation = -1;
      rx_mode = RXM_OFF;
      rx_bitpos = 0;
      for (int p = 0; p < LANES; p++) begin
        rx_hist[p] = '0;
        lane_locked[p] = 1'b0;
        lane_candidate[p] = 32'h8000_0000;
        lane_mark[p] = 0;
        lane_err[p] = 0;
        lane_id[p] = -1;
        lane_bad[p] = 1'b1;
        lag[p] = 0;
        rx_result_lane[p]   <= 0;
        rx_result_errors[p] <= 0;
      end
      test_phase = 0;
      test_count = 0;
      stable_count = 0;
      deskewed = 1'b0;
      ref_mark = 0;
      sds_second = 1'b0;
      data_on = 1'b0;
      rx_beat = '0;
      rx_beat_idx = 0;
      rx_half = 1'b0;
      rx_flit_buf = '0;
      beats_since_skip = 0;
      lost_flagged = 1'b0;
      for (int l = 0; l < LOGICAL_LANES; l++) rx_lfsr[l] = scr_seed(l);
      rx_done_generation <= -1;
      rx_deskew_generation <= -1;
      rx_active_generation <= -1;
      rx_lost_generation <= -1;
      rx_result_mask <= '0;
      rx_good = 0;
      rx_bad = 0;
      rx_crc_bad = 0;
      rx_rs_bad = 0;
      rx_nullified = 0;
      rx_skips = 0;
      rx_skip_gap_max = 0;
      rx_idle_words = 0;
    end else begin
      rx_bitpos += 32;
      for (int p = 0; p < LANES; p++) rx_hist[p] = {rx_data[32*p+:32], rx_hist[p][HIST_BITS-1:32]};

      if (rx_generation != rx_seen_generation) begin
        rx_seen_generation = rx_generation;
        rx_mode = rx_mode_cmd;
        if (rx_mode != RXM_DATA) begin
          for (int p = 0; p < LANES; p++) begin
            lane_locked[p] = 1'b0;
            lane_candidate[p] = 32'h8000_0000;
          end
        end
        test_phase = 0;
        test_count = 0;
        stable_count = 0;
        deskewed = 1'b0;
        sds_second = 1'b0;
        data_on = 1'b0;
      end

      if (rx_mode == RXM_TRAIN) begin
        find_markers();
        lane_test_step();
      end else if (rx_mode == RXM_DATA) begin
        if (!data_on) find_markers();
        if (!deskewed) deskew_step();
        else if (data_on) data_step();
        else if (rx_sds_armed) sds_step();
      end
    end
  end

endmodule
