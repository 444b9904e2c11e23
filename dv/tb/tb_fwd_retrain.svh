// Lane repair, degrade and retrain in mid-traffic tests of tb_fwd

// registers
localparam bit [11:0] RT_CTRL = 12'h008;
localparam bit [11:0] RT_RETRAIN_CFG = 12'h014;
localparam bit [11:0] RT_STATUS[2] = '{12'h040, 12'h050};
localparam bit [11:0] RT_RX_LANES[2] = '{12'h044, 12'h054};
localparam bit [11:0] RT_IRQ_STATUS = 12'h080;
localparam bit [11:0] RT_IRQ_ENABLE = 12'h084;
localparam bit [11:0] RT_ERRLOG_CODE = 12'h08C;
localparam bit [11:0] RT_ERRLOG_DETAIL = 12'h090;
localparam bit [11:0] RT_LANE_COUNTERS[2] = '{12'h200, 12'h280};
localparam bit [31:0] RT_RETRAIN_CFG_DEFAULT = 32'h1000_0408;
localparam int RT_ERR_LIMIT = 8;
localparam int RT_RETRAIN_LIMIT = 4;
localparam int RT_LANE_ERR_MAX = 2;
localparam int RT_CNT_NAK_RCVD = 4;

// IRQ_STATUS bits, port A at 2k and port B at 2k+1
localparam int IRQ_LINK_DOWN = 0;
localparam int IRQ_RETRAIN = 2;
localparam int IRQ_FATAL = 10;
localparam bit [7:0] LOG_LANE_LOSS = 8'h0B;
localparam bit [7:0] LOG_NO_PROGRESS = 8'h0C;

// a flit of the other hop, in or out, at least this often
localparam int WATCH_GAP_MAX = 32;

// ------------------------------------------------------------------------------------------
// the hop that must keep running, and the interrupt pin
// ------------------------------------------------------------------------------------------
bit watch_on = 1'b0;
int watch_port;
int watch_left;
int watch_gap[2];
int watch_gap_worst[2];
longint watch_seen[2];
bit irq_seen;

// fill of the buffer toward the retraining hop
bit fill_on = 1'b0;
int fill_port;
bit fill_started;
longint fill_at_start;
longint unused_at_start;
bit fill_full_seen;

// the flit planted with a flipped bit in the buffer RAM
bit planted_on = 1'b0;
bit [47:0] planted_tag;

function automatic bit retrain_planted(input int port, input bit [2047:0] flit);
  return planted_on && port == 1 && flit[79:32] == planted_tag;
endfunction

// tests after which a hop has lost its link-layer state on purpose
function automatic bit retrain_clears_hop(input string name);
  return name == "link_down" || name == "link_down_busy" || name == "link_down_arrivals" ||
      name == "ct_link_down" || name == "lane_test_cut_trn_down" ||
      name == "lane_test_quick_trn_down";
endfunction

// What the retimer holds toward B, from the credits neighbor A accepted and the ACKs the retimer
// received from B. A second decoder on the receive side of port B reads them. The retimer takes
// the ACK of a corrected flit and of a nullified one as well, so must we: a flit corrected as a
// lane turns to garbage carries the last ACK B gets through before the retrain.
tb_port_mon fill_mon;
tb_deskew fill_deskew;
longint b_acked;
bit [7:0] b_ack_last;

initial begin
  b_acked = 0;
  b_ack_last = 8'd255;
  #(2ns);
  fill_mon = new("fill_b");
  fill_deskew = new();
  for (int lane = 0; lane < 18; lane++) begin
    fill_deskew.delay[lane] = u_ch_b_rx.delay[lane];
    fill_deskew.route[lane] = u_ch_b_rx.route[lane];
  end
end

always @(posedge b_rx_clk) begin
  if (fill_mon != null) begin
    fill_deskew.set_used(~nbr_b_tx_idle);
    fill_mon.sample(fill_deskew.push(b_rx_data), nbr_b_tx_idle, $realtime);
  end
end

function automatic longint held_toward_b();
  longint total;
  total = -b_acked;
  for (int s = 0; s < NUM_STACKS; s++) total += sb.granted[0][s];
  return total;
endfunction

function automatic longint unused_credits(input int port);
  longint total;
  total = 0;
  for (int s = 0; s < NUM_STACKS; s++)
    total += links[port].credit_limit[s] - links[port].credit_used[s];
  return total;
endfunction

function automatic longint first_sends(input int port);
  longint total;
  total = 0;
  for (int s = 0; s < NUM_STACKS; s++) total += links[port].credit_used[s];
  return total;
endfunction

function automatic int nbr_state(input int port);
  return (port == 0) ? u_nbr_a.state : u_nbr_b.state;
endfunction

/* verilator lint_off BLKSEQ */  // watch state, read by the tests
always @(posedge clk) begin
  longint seen;
  if (irq) irq_seen = 1'b1;
  if (watch_on) begin
    if (nbr_state(watch_port) != ST_ACTIVE) watch_left++;
    for (int k = 0; k < 2; k++) begin
      seen = (k == 0) ? mon_in[watch_port].flit_count : mon_out[watch_port].flit_count;
      if (seen != watch_seen[k]) begin
        watch_seen[k] = seen;
        watch_gap[k]  = 0;
      end else begin
        watch_gap[k]++;
        if (watch_gap[k] > watch_gap_worst[k]) watch_gap_worst[k] = watch_gap[k];
      end
    end
  end
  // The replayed copy of the planted flit fails its CRC and the port monitor drops it, so the
  // replay after its NAK cannot be seen, and the NAK is left out of the replay check.
  if (planted_on) down_time[1] = $realtime;

  // Between the retimer's link down and the TRN_DOWN reaching neighbor B the returned credits
  // show at A while the model still counts the dropped flits, so the credit check waits.
  if (planted_on && b_tx_idle == '1 && u_nbr_b.state == ST_ACTIVE) sb.credit_check = 1'b0;
  else if (u_nbr_b.state != ST_ACTIVE) sb.credit_check = 1'b1;

  if (fill_mon != null) begin
    while (fill_mon.flits.size() > 0) begin
      tb_port_mon::flit_rec_t rec;
      bit [2047:0] flit;
      bit [2047:0] change;
      int symbols;
      rec  = fill_mon.flits.pop_front();
      flit = rec.flit;
      if (!rs_clean(flit)) begin
        if (flit_decode(flit, change, symbols) != RS_FIXED) continue;
        flit ^= change;
      end
      if (flit_crc_ok(flit) || (flit_nullified(flit) && flit[1:0] <= TYPE_PAYLOAD)) begin
        b_acked += longint'(8'(flit[19:12] - b_ack_last));
        b_ack_last = flit[19:12];
      end
    end
  end

  if (fill_on) begin
    if (!fill_started && nbr_state(fill_port) != ST_ACTIVE) begin
      fill_started = 1'b1;
      fill_at_start = held_toward_b();
      unused_at_start = unused_credits(1 - fill_port);
    end
    if (fill_started && nbr_state(fill_port) != ST_ACTIVE &&
        held_toward_b() == longint'(SFB_DEPTH) && unused_credits(1 - fill_port) == 0)
      fill_full_seen = 1'b1;
  end
end
/* verilator lint_on BLKSEQ */

// what a test undoes once the retrain has begun
string retrain_kind;
int fault_lane;

// ------------------------------------------------------------------------------------------
// a lane of hop B with errors: corrected ones leave the hop running, uncorrectable ones reach
// ERR_LIMIT and the lane test leaves the lane out
// ------------------------------------------------------------------------------------------
localparam real MARGINAL_RATE_FIXED = 1.0e-3;
localparam real MARGINAL_RATE_DEAD = 0.3;

// ------------------------------------------------------------------------------------------
// a bit flipped in the buffer RAM toward B: retrains to the limit, link down, fresh hop
// ------------------------------------------------------------------------------------------
// Neighbor B sends nothing in the quiet kind and keeps saturating in the busy kind. In the
// arrivals kind the buffer toward B is full of queued flits at the link down, and neighbor A
// lands new flits while the queues are discarded.
localparam int DOWN_WAIT_MAX = 200000;
localparam int DOWN_LOG_SETTLE = 200;

// the retimer's link down of hop B, seen on irq with only that status bit enabled
bit down_watch = 1'b0;
bit down_tight;
longint down_at;
longint down_unused;
longint down_held;
longint down_sends;

/* verilator lint_off BLKSEQ */
always @(posedge clk) begin
  if (down_watch && irq) begin
    down_watch = 1'b0;
    down_at = cycles;
    down_unused = unused_credits(0);
    down_held = held_toward_b();
    down_sends = first_sends(0);
    if (down_tight) sb.hop_down(1);
  end
end
/* verilator lint_on BLKSEQ */

// ------------------------------------------------------------------------------------------
// receive resets in training and lane tests cut short
// ------------------------------------------------------------------------------------------
localparam int RX_TRAIN_BOUND = 20000;
localparam int RX_TRAIN_WAIT = 100000;
localparam int RX_PULSE_MAX = 60;
localparam int STEP_TIMEOUT = 65536;
localparam int WINDOW_START_MIN = 256;
localparam int NBR_DOWN_WAIT = 4096;
localparam int SB_MSG_CYCLES = 256;
localparam int NBR_TXP_SDS = 2;
localparam int QUICK_ENABLE_AFTER = 300;

// where a receive reset lands, by what the pins and the sidebands show
localparam int PT_DETECT = 0;
localparam int PT_BEFORE_WINDOW = 1;
localparam int PT_WINDOW = 2;
localparam int PT_CONFIG = 3;
localparam int PT_ALIGN = 4;
localparam int PT_SDS = 5;
localparam int PT_OTHER = 6;
localparam int POINTS = 6;
localparam string POINT_NAMES[POINTS+1] = '{
    "DETECT",
    "LANE_TEST before the window",
    "the lane-test window",
    "CONFIG",
    "ALIGN before the TRN_ALIGNED exchange",
    "ALIGN at the neighbor's SDS",
    "another step"
};

// TRN messages on the four sideband wires, with the cycle of their first bit: retimer port A and
// B out, then neighbor A and B out
typedef struct {
  bit [3:0] kind;
  longint at;
} trn_seen_t;
trn_seen_t trn_seen[4][$];
bit sniff_clk_last[4];
int sniff_low[4];
int sniff_bits[4];
bit [11:0] sniff_head[4];
longint sniff_start[4];

// A gap of 8 cycles with the clock low ends a message, since a bit keeps it low for only 2.
function automatic void sniff_step(input int wire_index, input bit sb_clk, input bit sb_data);
  trn_seen_t entry;
  if (!sb_clk) begin
    if (sniff_low[wire_index] < 32) sniff_low[wire_index]++;
    if (sniff_low[wire_index] >= 8) sniff_bits[wire_index] = 0;
  end else if (!sniff_clk_last[wire_index]) begin
    if (sniff_bits[wire_index] == 0) sniff_start[wire_index] = cycles;
    if (sniff_bits[wire_index] < 12) sniff_head[wire_index][sniff_bits[wire_index]] = sb_data;
    sniff_bits[wire_index]++;
    if (sniff_bits[wire_index] == 12 && sniff_head[wire_index][3:0] == SB_TRN) begin
      entry.kind = sniff_head[wire_index][11:8];
      entry.at = sniff_start[wire_index];
      trn_seen[wire_index].push_back(entry);
    end
    if (sniff_bits[wire_index] == 64) sniff_bits[wire_index] = 0;
  end
  if (sb_clk) sniff_low[wire_index] = 0;
  sniff_clk_last[wire_index] = sb_clk;
endfunction

// TRN messages of one kind whose first bit went out at cycle from or later
function automatic int trn_count(input int wire_index, input bit [3:0] kind, input longint from);
  int count;
  count = 0;
  foreach (trn_seen[wire_index][k])
  if (trn_seen[wire_index][k].kind == kind && trn_seen[wire_index][k].at >= from) count++;
  return count;
endfunction

function automatic longint trn_first(input int wire_index, input bit [3:0] kind,
                                     input longint from);
  foreach (trn_seen[wire_index][k])
  if (trn_seen[wire_index][k].kind == kind && trn_seen[wire_index][k].at >= from)
    return trn_seen[wire_index][k].at;
  return -1;
endfunction

// first cycle of training sets on all 18 lanes, from each port and each neighbor
longint lane_test_at[2];
longint nbr_lane_test_at[2];
bit [17:0] idle_last[2];
bit [17:0] nbr_idle_last[2];

initial begin
  for (int k = 0; k < 4; k++) begin
    sniff_clk_last[k] = 1'b0;
    sniff_low[k] = 0;
    sniff_bits[k] = 0;
    sniff_head[k] = '0;
    sniff_start[k] = 0;
  end
  lane_test_at = '{-1, -1};
  nbr_lane_test_at = '{-1, -1};
  idle_last = '{'1, '1};
  nbr_idle_last = '{'1, '1};
end

/* verilator lint_off BLKSEQ */
always @(posedge clk) begin
  sniff_step(0, a_sb_tx_clk, a_sb_tx_data);
  sniff_step(1, b_sb_tx_clk, b_sb_tx_data);
  sniff_step(2, a_sb_rx_clk, a_sb_rx_data);
  sniff_step(3, b_sb_rx_clk, b_sb_rx_data);
  if (a_tx_idle == '0 && idle_last[0] != '0) lane_test_at[0] = cycles;
  if (b_tx_idle == '0 && idle_last[1] != '0) lane_test_at[1] = cycles;
  if (nbr_a_tx_idle == '0 && nbr_idle_last[0] != '0) nbr_lane_test_at[0] = cycles;
  if (nbr_b_tx_idle == '0 && nbr_idle_last[1] != '0) nbr_lane_test_at[1] = cycles;
  idle_last = '{a_tx_idle, b_tx_idle};
  nbr_idle_last = '{nbr_a_tx_idle, nbr_b_tx_idle};
end
/* verilator lint_on BLKSEQ */

// A port whose receive side was reset in training can send its SDS and flits before its receiver
// is ACTIVE, and a NAK that reaches it then is not taken. The replay check leaves out NAKs that
// arrive before the port reads ACTIVE again.
bit rx_train_hold[2] = '{1'b0, 1'b0};

/* verilator lint_off BLKSEQ */
always @(posedge clk) begin
  for (int p = 0; p < 2; p++) if (rx_train_hold[p]) down_time[p] = $realtime;
end
/* verilator lint_on BLKSEQ */

// What the neighbors do beyond tb_nbr_phy in the lane_test_cut runs. With restart on, a neighbor
// in training that receives TRN_DETECT starts again from DETECT at once, and a neighbor left quiet
// in DOWN comes back on the first TRN_DETECT that reaches it after nbr_wake_after. Without it a
// neighbor holds such a TRN_DETECT for its next DETECT step, as every link partner must, so a port
// that sends one while its neighbor trains waits for the neighbor's step timeout. The
// lane_test_quick runs send a training neighbor back to DETECT with nbr_detect_req.
bit nbr_restart_on[2] = '{1'b0, 1'b0};
bit nbr_quiet_req[2] = '{1'b0, 1'b0};
bit nbr_down_req[2] = '{1'b0, 1'b0};
bit nbr_detect_req[2] = '{1'b0, 1'b0};
realtime nbr_wake_after[2] = '{0.0, 0.0};

function automatic bit nbr_detect_since(input int port, input realtime after);
  if (port == 0) begin
    for (int k = u_nbr_a.sb_log.size() - 1; k >= 0 && u_nbr_a.sb_log[k].at >= after; k--)
    if (u_nbr_a.sb_log[k].opcode == SB_TRN && u_nbr_a.sb_log[k].body[3:0] == TRN_DETECT)
      return 1'b1;
  end else begin
    for (int k = u_nbr_b.sb_log.size() - 1; k >= 0 && u_nbr_b.sb_log[k].at >= after; k--)
    if (u_nbr_b.sb_log[k].opcode == SB_TRN && u_nbr_b.sb_log[k].body[3:0] == TRN_DETECT)
      return 1'b1;
  end
  return 1'b0;
endfunction

// TRN_LANES of the port that its neighbor received from time after on, and the mask of the first
function automatic int nbr_lanes_since(input int port, input realtime after,
                                       output bit [17:0] first_mask);
  int count;
  count = 0;
  first_mask = '0;
  if (port == 0) begin
    for (int k = u_nbr_a.sb_log.size() - 1; k >= 0 && u_nbr_a.sb_log[k].at >= after; k--)
    if (u_nbr_a.sb_log[k].opcode == SB_TRN && u_nbr_a.sb_log[k].body[3:0] == TRN_LANES) begin
      first_mask = u_nbr_a.sb_log[k].body[22:5];
      count++;
    end
  end else begin
    for (int k = u_nbr_b.sb_log.size() - 1; k >= 0 && u_nbr_b.sb_log[k].at >= after; k--)
    if (u_nbr_b.sb_log[k].opcode == SB_TRN && u_nbr_b.sb_log[k].body[3:0] == TRN_LANES) begin
      first_mask = u_nbr_b.sb_log[k].body[22:5];
      count++;
    end
  end
  return count;
endfunction

function automatic bit nbr_in_training(input int state);
  return state == ST_LANE_TEST || state == ST_CONFIG || state == ST_ALIGN;
endfunction

// the neighbors are poked between their clock edges
always @(negedge nclk_a) begin
  if (nbr_down_req[0]) begin
    nbr_down_req[0] = 1'b0;
    $display("%0t nbr_a: link down, TRN_DOWN sent", $realtime);
    u_nbr_a.trn_send(TRN_DOWN, 44'd0);
    u_nbr_a.clear_link_state();
    u_nbr_a.enter_down(NBR_DOWN_WAIT);
  end
  if (nbr_detect_req[0]) begin
    nbr_detect_req[0] = 1'b0;
    $display("%0t nbr_a: training again from DETECT", $realtime);
    u_nbr_a.enter_detect();
  end
  if (nbr_quiet_req[0]) begin
    nbr_quiet_req[0] = 1'b0;
    $display("%0t nbr_a: lanes idle, waiting for TRN_DETECT", $realtime);
    u_nbr_a.set_enable(1'b0);
    u_nbr_a.enter_down(0);
  end
  if (nbr_restart_on[0] && u_nbr_a.peer_detect_seen) begin
    if (u_nbr_a.state == ST_DOWN && !u_nbr_a.enabled) begin
      if (nbr_detect_since(0, nbr_wake_after[0])) u_nbr_a.set_enable(1'b1);
    end else if (nbr_in_training(u_nbr_a.state)) begin
      $display("%0t nbr_a: TRN_DETECT in state %0d, DETECT again", $realtime, u_nbr_a.state);
      u_nbr_a.enter_detect();
    end
  end
end

always @(negedge nclk_b) begin
  if (nbr_down_req[1]) begin
    nbr_down_req[1] = 1'b0;
    $display("%0t nbr_b: link down, TRN_DOWN sent", $realtime);
    u_nbr_b.trn_send(TRN_DOWN, 44'd0);
    u_nbr_b.clear_link_state();
    u_nbr_b.enter_down(NBR_DOWN_WAIT);
  end
  if (nbr_detect_req[1]) begin
    nbr_detect_req[1] = 1'b0;
    $display("%0t nbr_b: training again from DETECT", $realtime);
    u_nbr_b.enter_detect();
  end
  if (nbr_quiet_req[1]) begin
    nbr_quiet_req[1] = 1'b0;
    $display("%0t nbr_b: lanes idle, waiting for TRN_DETECT", $realtime);
    u_nbr_b.set_enable(1'b0);
    u_nbr_b.enter_down(0);
  end
  if (nbr_restart_on[1] && u_nbr_b.peer_detect_seen) begin
    if (u_nbr_b.state == ST_DOWN && !u_nbr_b.enabled) begin
      if (nbr_detect_since(1, nbr_wake_after[1])) u_nbr_b.set_enable(1'b1);
    end else if (nbr_in_training(u_nbr_b.state)) begin
      $display("%0t nbr_b: TRN_DETECT in state %0d, DETECT again", $realtime, u_nbr_b.state);
      u_nbr_b.enter_detect();
    end
  end
end

// retrain and link down tests
class retrain_tests;
  static task automatic watch_start(input int port);
    watch_port = port;
    watch_left = 0;
    watch_gap_worst = '{0, 0};
    watch_gap = '{0, 0};
    watch_seen[0] = mon_in[port].flit_count;
    watch_seen[1] = mon_out[port].flit_count;
    irq_seen = 1'b0;
    watch_on = 1'b1;
  endtask

  static task automatic watch_stop();
    watch_on = 1'b0;
    check(watch_left == 0, $sformatf(
          "hop %s left ACTIVE for %0d cycles while the other hop retrained",
          port_name(
              watch_port
          ),
          watch_left
          ));
    check(watch_gap_worst[0] <= WATCH_GAP_MAX && watch_gap_worst[1] <= WATCH_GAP_MAX, $sformatf(
          "flits on hop %s stopped for %0d cycles in and %0d out",
          port_name(
              watch_port
          ),
          watch_gap_worst[0],
          watch_gap_worst[1]
          ));
    $display("hop %s kept running: longest gap between flits %0d cycles in, %0d out",
             port_name(watch_port), watch_gap_worst[0], watch_gap_worst[1]);
  endtask

  static task automatic fill_start(input int port);
    fill_port = port;
    fill_started = 1'b0;
    fill_full_seen = 1'b0;
    fill_on = 1'b1;
  endtask

  // ------------------------------------------------------------------------------------------
  // register helpers
  // ------------------------------------------------------------------------------------------
  // clears the interrupt status, the error log and the counters a test looks at
  static task automatic retrain_prepare(input int port);
    bit [31:0] word;
    apb_write(RT_IRQ_STATUS, 32'h0000_3FFF);
    apb_write(RT_ERRLOG_CODE, 32'h8000_0000);
    apb_write(RT_IRQ_ENABLE, (32'h3 << IRQ_LINK_DOWN) | (32'h3 << IRQ_RETRAIN) |
              (32'h3 << IRQ_FATAL));
    for (int p = 0; p < 2; p++) begin
      read_counter(p, CNT_RETRAINS, word);
    end
    watch_start(1 - port);
  endtask

  // Polls STATUS of both ports until the retraining port is ACTIVE again. With in_retrain set,
  // every reading between the trigger and ACTIVE must be RETRAIN.
  static task automatic follow_retrain(input int port, input bit in_retrain, input longint limit,
                                       output longint left_at, output longint back_at);
    bit [31:0] word;
    bit [31:0] other;
    bit left;
    int bad_state;
    int bad_other;
    longint start;
    start = cycles;
    left = 1'b0;
    bad_state = 0;
    bad_other = 0;
    left_at = -1;
    back_at = -1;
    while (cycles - start < limit) begin
      apb_read(RT_STATUS[port], word);
      apb_read(RT_STATUS[1-port], other);
      if (other[3:0] != 4'(ST_ACTIVE)) begin
        bad_other++;
        if (bad_other == 1)
          check(1'b0, $sformatf(
                "STATUS of port %s read state %0d", port_name(1 - port), other[3:0]));
      end
      if (!left && word[3:0] != 4'(ST_ACTIVE)) begin
        left = 1'b1;
        left_at = cycles;
        retrain_started(port);
      end
      if (left && word[3:0] == 4'(ST_ACTIVE)) begin
        back_at = cycles;
        break;
      end
      if (left && in_retrain && word[3:0] != 4'(ST_RETRAIN)) begin
        bad_state++;
        if (bad_state == 1)
          check(1'b0, $sformatf(
                "STATUS of port %s read state %0d during a retrain", port_name(port), word[3:0]));
      end
    end
    check(left, $sformatf("port %s never left ACTIVE", port_name(port)));
    check(back_at >= 0, $sformatf("port %s not ACTIVE again after %0d cycles", port_name(port),
                                  limit));
    if (left && back_at >= 0)
      $display("%0t port %s left ACTIVE at cycle %0d and was back after %0d cycles", $realtime,
               port_name(port), left_at, back_at - left_at);
    wait_active();
  endtask

  static task automatic retrain_started(input int port);
    case (retrain_kind)
      "err_limit": begin
        lb.ack_freeze = 1'b0;
        lb.sending = 1'b1;
      end
      "idle_limit": u_ch_b_rx.set_garbage('0);
      "lane_loss_detect", "lane_loss_garbage": begin
        for (int s = 0; s < 4; s++) lb.stall[s] = 1'b0;
      end
      "marginal_lane": u_ch_b_rx.set_lane_error_rate(fault_lane, 2.0e-3);
      default: ;
    endcase
  endtask

  // retrain count, interrupt and status after one retrain of port
  static task automatic retrain_report(input int port, input int retrains);
    bit [31:0] word;
    read_counter(port, CNT_RETRAINS, word);
    check(word == 32'(retrains), $sformatf(
          "RETRAINS of port %s is %0d, expected %0d", port_name(port), word, retrains));
    read_counter(1 - port, CNT_RETRAINS, word);
    check(word == 0, $sformatf("RETRAINS of port %s is %0d", port_name(1 - port), word));
    apb_read(RT_IRQ_STATUS, word);
    check(word[IRQ_RETRAIN+port], $sformatf(
          "retrain status bit of port %s not set (IRQ_STATUS 0x%04h)", port_name(port), word));
    check(!word[IRQ_RETRAIN+1-port] && !word[IRQ_LINK_DOWN] && !word[IRQ_LINK_DOWN+1] &&
              !word[IRQ_FATAL] && !word[IRQ_FATAL+1], $sformatf(
          "IRQ_STATUS 0x%04h after a retrain of port %s", word, port_name(port)));
    check(irq_seen, "irq never rose for the retrain");
    apb_write(RT_IRQ_STATUS, 32'h0000_3FFF);
    repeat (2) @(posedge clk);
    check(!irq, "irq still high after IRQ_STATUS was cleared");
    apb_read(RT_STATUS[port], word);
    check(word[3:0] == 4'(ST_ACTIVE) && word[5], $sformatf(
          "STATUS of port %s 0x%08h after the retrain", port_name(port), word));
  endtask

  // every stack of both directions moves once traffic is back
  static task automatic stacks_move(input int count);
    longint earlier[2][4];
    longint share;
    for (int p = 0; p < 2; p++) for (int s = 0; s < 4; s++) earlier[p][s] = sb.delivered[p][s];
    wait_delivered(int'(sb.delivered_all()) + count);
    share = longint'(count / (2 * NUM_STACKS));
    for (int p = 0; p < 2; p++)
    for (int s = 0; s < NUM_STACKS; s++)
    check(sb.delivered[p][s] - earlier[p][s] >= share / 4, $sformatf(
          "from port %s stack %0d only %0d of %0d delivered after the retrain",
          port_name(
              p
          ),
          s,
          sb.delivered[p][s] - earlier[p][s],
          count
          ));
  endtask

  // after a drain every stack again holds its reserve of credits, and no more than the buffer
  static task automatic credits_back();
    longint unused;
    longint total;
    for (int p = 0; p < 2; p++) begin
      total = 0;
      for (int s = 0; s < NUM_STACKS; s++) begin
        unused = links[p].credit_limit[s] - links[p].credit_used[s];
        total += unused;
        check(unused >= 4, $sformatf(
              "neighbor %s holds %0d credits of stack %0d after the drain", port_name(p), unused, s));
      end
      check(total <= longint'(SFB_DEPTH), $sformatf(
            "neighbor %s holds %0d credits after the drain", port_name(p), total));
    end
  endtask

  static task automatic expect_lanes(input int port, input bit [17:0] good, input bit width8);
    bit [31:0] word;
    apb_read(RT_RX_LANES[port], word);
    check(word[17:0] == good, $sformatf(
          "RX_LANES of port %s 0x%05h, expected 0x%05h", port_name(port), word[17:0], good));
    apb_read(RT_STATUS[port], word);
    check(word[4] == width8, $sformatf(
          "STATUS of port %s reports width %0d", port_name(port), word[4] ? 8 : 16));
    check(u_nbr_b.width8 == width8, "neighbor B runs at the wrong width");
    check(u_nbr_b.tx_lanes == lowest_lanes(good, width8 ? 8 : 16), $sformatf(
          "neighbor B transmits on 0x%05h", u_nbr_b.tx_lanes));
  endtask

  // ------------------------------------------------------------------------------------------
  // one retrain trigger of hop B (or hop A for the receive reset of port A) in mid-traffic
  // ------------------------------------------------------------------------------------------
  static task automatic run_trigger(input string kind);
    longint left_at;
    longint back_at;
    longint fault_at;
    int port;
    bit [31:0] word;
    int completed;
    port = (kind == "rx_reset_a") ? 0 : 1;
    retrain_kind = kind;
    set_saturate(1'b1);
    wait_delivered(flits / 4);
    retrain_prepare(port);
    fault_at = cycles;

    case (kind)
      "err_limit": begin
        // neighbor B goes quiet and deaf, so only replay timeouts count and nothing progresses
        lb.sending = 1'b0;
        while (lb.unacked() != 0) @(posedge clk);
        lb.ack_freeze = 1'b1;
        fault_at = cycles;
      end
      "idle_limit": begin
        apb_write(RT_RETRAIN_CFG, 32'h0100_0400);
        u_ch_b_rx.set_garbage(18'h00020);
        fault_at = cycles;
      end
      "ctrl": apb_write(RT_CTRL, 32'h0000_0203);
      "detect": u_nbr_b.retrain();
      "rx_reset_a", "rx_reset_b": begin
        // at a point of the clk cycle that moves with the seed, never on a rising edge
        @(posedge clk);
        #((1 + ((cycles + seed) * 7919) % 2220) * 1ps);
        if (port == 0) a_rx_rst_n = 1'b0;
        else b_rx_rst_n = 1'b0;
        repeat (20) @(negedge clk);
        if (port == 0) a_rx_rst_n = 1'b1;
        else b_rx_rst_n = 1'b1;
        // APB is not behind this reset, so an access set up in the next cycle completes at once
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = REG_ID;
        @(negedge clk);
        penable = 1'b1;
        completed = 1;
        while (!pready && completed < 100) begin
          @(negedge clk);
          completed++;
        end
        check(completed == 1 && prdata == ID_VALUE && !pslverr, $sformatf(
              "APB access after the receive reset: %0d access cycles, ID 0x%08h",
              completed,
              prdata
              ));
        @(negedge clk);
        psel = 1'b0;
        penable = 1'b0;
      end
      default: check(1'b0, {"unknown trigger ", kind});
    endcase

    follow_retrain(port, 1'b1, 200000, left_at, back_at);
    if (kind == "idle_limit") begin
      // 256 flit slots of 4 cycles, then the time to notice and to read STATUS
      check(left_at - fault_at >= 1024 && left_at - fault_at <= 1024 + 400, $sformatf(
            "idle retrain %0d cycles after the last good flit", left_at - fault_at));
      apb_write(RT_RETRAIN_CFG, RT_RETRAIN_CFG_DEFAULT);
    end
    if (kind == "err_limit") begin
      read_counter(port, CNT_TIMEOUTS, word);
      check(word >= RT_ERR_LIMIT, $sformatf("%0d replay timeouts before the retrain", word));
    end
    if (kind == "ctrl") begin
      apb_read(RT_CTRL, word);
      check(word == 32'h3, $sformatf("CTRL reads 0x%08h after the retrain request", word));
    end
    retrain_report(port, 1);
    watch_stop();
    stacks_move(flits / 4);
    wait_delivered(flits);
    drain();
    credits_back();
  endtask

  // ------------------------------------------------------------------------------------------
  // a used lane of hop B dies: detect drops, or its data turns to garbage with detect up
  // ------------------------------------------------------------------------------------------
  static task automatic run_lane_loss(input bit garbage);
    longint left_at;
    longint back_at;
    longint sends;
    bit [31:0] word;
    bit [17:0] good;
    fault_lane = garbage ? 5 : 3;
    retrain_kind = garbage ? "lane_loss_garbage" : "lane_loss_detect";
    set_saturate(1'b1);
    wait_delivered(flits / 4);
    retrain_prepare(1);

    // With detect dropping the retrain starts at once, so neighbor B first stops granting credit
    // until neighbor A has used all of its own and the buffer toward B is full.
    if (!garbage) begin
      for (int s = 0; s < 4; s++) lb.stall[s] = 1'b1;
      while (!(unused_credits(0) == 0 && held_toward_b() == longint'(SFB_DEPTH)) &&
             cycles < watchdog - 100000)
        @(posedge clk);
    end
    fill_start(1);
    if (garbage) u_ch_b_rx.set_garbage(18'(1) << fault_lane);
    else u_ch_b_rx.set_dead(18'(1) << fault_lane, 0);
    $display("%0t lane %0d of hop B %s", $realtime, fault_lane, garbage ? "garbage" : "lost detect");

    follow_retrain(1, 1'b1, 200000, left_at, back_at);
    fill_on = 1'b0;
    $display("buffer toward B at the retrain: %0d of %0d entries held, %0d credits unused at A",
             fill_at_start, SFB_DEPTH, unused_at_start);
    check(fill_at_start == longint'(SFB_DEPTH) && unused_at_start == 0, $sformatf(
          "buffer toward B not full when the retrain started (%0d held, %0d unused)",
          fill_at_start,
          unused_at_start
          ));
    check(fill_full_seen, "neighbor A never ran out of credit during the retrain");

    if (!garbage) begin
      apb_read(RT_ERRLOG_CODE, word);
      check(word == {1'b1, 22'd0, 1'b1, LOG_LANE_LOSS}, $sformatf(
            "ERRLOG_CODE 0x%08h after the lane loss", word));
    end
    retrain_report(1, 1);
    good = 18'h3FFFF & ~(18'(1) << fault_lane);
    expect_lanes(1, good, 1'b0);
    check(u_nbr_b.tx_lanes[16], "spare lane 16 not in use after the repair");
    watch_stop();

    // neighbor A resumes
    sends = first_sends(0);
    stacks_move(flits / 4);
    check(first_sends(0) > sends, "neighbor A did not resume");
    check(la.naks_received == 0 && la.timeouts == 0, $sformatf(
          "neighbor A saw %0d NAKs and %0d timeouts", la.naks_received, la.timeouts));
    wait_delivered(flits);
    drain();
    credits_back();
  endtask

  // ------------------------------------------------------------------------------------------
  // three lanes of hop B die one after another: two repairs onto the spares, then 8 lanes
  // ------------------------------------------------------------------------------------------
  static task automatic run_degrade8();
    longint left_at;
    longint back_at;
    bit [17:0] good;
    longint target;
    real share;
    int lanes[3];
    lanes = '{3, 9, 12};
    good = 18'h3FFFF;
    set_saturate(1'b1);
    wait_delivered(flits / 8);
    for (int k = 0; k < 3; k++) begin
      retrain_prepare(1);
      retrain_kind = "degrade";
      if (k == 1) u_ch_b_rx.set_garbage(18'(1) << lanes[k]);
      else u_ch_b_rx.set_dead(u_ch_b_rx.dead | (18'(1) << lanes[k]), 0);
      good[lanes[k]] = 1'b0;
      $display("%0t lane %0d of hop B fails", $realtime, lanes[k]);
      follow_retrain(1, 1'b1, 200000, left_at, back_at);
      retrain_report(1, 1);
      expect_lanes(1, good, k == 2);
      watch_stop();
      stacks_move(flits / 16);
    end

    // payload share of transmit slots at 8 lanes
    for (int p = 0; p < 2; p++) begin
      meas_slots[p] = 0;
      meas_payload[p] = 0;
      meas_replay[p] = 0;
    end
    measuring = 1'b1;
    while (meas_slots[1] < longint'(measure)) @(posedge clk);
    measuring = 1'b0;
    share = real'(meas_payload[1]) / real'(meas_slots[1]);
    $display("throughput port B at 8 lanes: %0d of %0d transmit flit slots carry payload (%0.2f %%)",
             meas_payload[1], meas_slots[1], 100.0 * share);

    // neighbor B drops arrivals, so the retimer replays at 8 lanes
    replay_worst[1] = 0;
    replay_checked[1] = 0;
    replay_restarts[1] = 0;
    for (int k = 1; k <= 8; k++) lb.drop_arrival_of(lb.expect_seq + 50 * k, 1);
    target = lb.expect_seq + 450;
    while (lb.expect_seq < target) @(posedge clk);
    check(replay_checked[1] >= 4, $sformatf(
          "only %0d replays measured at port B at 8 lanes", replay_checked[1]));
    $display("replay at port B at 8 lanes: %0d NAKs, worst %0d cycles (bound %0d)",
             replay_checked[1], replay_worst[1], REPLAY_BOUND_8);
    wait_delivered(flits);
    drain();
    credits_back();
  endtask

  static task automatic run_marginal_lane();
    longint left_at;
    longint back_at;
    int retrains;
    bit [31:0] word;
    bit [31:0] errors_sum;
    fault_lane = 6;
    retrain_kind = "marginal_lane";
    set_saturate(1'b1);
    wait_delivered(flits / 4);
    apb_write(RT_RETRAIN_CFG, 32'h0000_0408);

    // corrected errors only
    baseline_counts();
    read_counter(1, CNT_RETRAINS, word);
    retrains = u_nbr_b.retrains;
    u_ch_b_rx.set_lane_error_rate(fault_lane, MARGINAL_RATE_FIXED);
    wait_delivered(int'(sb.delivered_all()) + flits / 2);
    u_ch_b_rx.set_lane_error_rate(fault_lane, 0.0);
    check_counts(1, 1'b1);
    check(exp_lane[1][fault_lane] >= 20, $sformatf(
          "only %0d corrected symbols on lane %0d", exp_lane[1][fault_lane], fault_lane));
    read_counter(1, CNT_RETRAINS, word);
    check(word == 0 && u_nbr_b.retrains == retrains, $sformatf(
          "hop B retrained %0d times with its errors corrected", word));
    $display("%0t lane %0d at %0.1e: %0d symbols corrected, %0d flits uncorrectable, no retrain",
             $realtime, fault_lane, MARGINAL_RATE_FIXED, exp_corrected[1], exp_uncorrectable[1]);
    fix_watch = 1'b0;

    // At 0.3 per bit every codeword gets three or more symbol errors from the lane, so no flit
    // gets through and nothing progresses. The rate drops to marginal for the lane test, where the
    // lane still aligns but has words in error.
    retrain_prepare(1);
    for (int p = 0; p < 18; p++) apb_read(RT_LANE_COUNTERS[1] + 12'(4 * p), word);
    for (int i = CNT_NAK_SENT; i <= CNT_TIMEOUTS; i++) read_counter(1, i, word);
    u_ch_b_rx.set_lane_error_rate(fault_lane, MARGINAL_RATE_DEAD);
    follow_retrain(1, 1'b1, 200000, left_at, back_at);

    errors_sum = 0;
    read_counter(1, CNT_NAK_SENT, word);
    errors_sum += word;
    read_counter(1, RT_CNT_NAK_RCVD, word);
    errors_sum += word;
    read_counter(1, CNT_TIMEOUTS, word);
    errors_sum += word;
    check(errors_sum >= RT_ERR_LIMIT, $sformatf(
          "%0d NAKs and timeouts at port B before the retrain", errors_sum));

    // A flit hit only in its last beats as the rate rose can still be corrected, so the marginal
    // lane's count is a lower bound.
    for (int p = 0; p < 18; p++) begin
      apb_read(RT_LANE_COUNTERS[1] + 12'(4 * p), word);
      if (p == fault_lane)
        check(word > RT_LANE_ERR_MAX, $sformatf(
              "lane counter of marginal lane %0d reads %0d", p, word));
      else check(word == 0, $sformatf("lane counter of clean lane %0d reads %0d", p, word));
      if (word != 0) $display("port B lane %0d: %0d errors", p, word);
    end
    retrain_report(1, 1);
    expect_lanes(1, 18'h3FFFF & ~(18'(1) << fault_lane), 1'b0);
    watch_stop();
    apb_write(RT_RETRAIN_CFG, RT_RETRAIN_CFG_DEFAULT);
    wait_delivered(flits);
    drain();
    credits_back();
  endtask

  static task automatic run_link_down(input string kind);
    longint left_at;
    longint back_at;
    longint sends;
    longint lost_total;
    longint planted_at;
    int retrains_before;
    longint first_after;
    int index;
    int word_at;
    int entry;
    bit even_only;
    bit low_only;
    bit [7:0] seq;
    bit [31:0] word;
    bit [31:0] dropped;
    longint gaps;
    longint crc_bad;
    set_saturate(1'b1);
    wait_delivered(flits / 4);

    // With neighbor B silent nothing it sends can count as progress. The busy kind keeps it
    // sending, and then a commit must not count while the planted flit waits for its ACK.
    if (kind != "busy") begin
      lb.sending = 1'b0;
      while (lb.unacked() != 0) @(posedge clk);
    end
    retrain_prepare(1);
    apb_write(RT_IRQ_ENABLE, 32'h1 << (IRQ_LINK_DOWN + 1));

    // stack 0 waits in the buffer while neighbor B grants it nothing
    lb.stall[0] = 1'b1;
    if (kind == "arrivals") for (int s = 1; s < 4; s++) lb.stall[s] = 1'b1;
    repeat (2000) @(posedge clk);
    check(sb.expected[0][0].size() > 0, "nothing of stack 0 waiting");
    index = sb.expected[0][0][0].index;
    word_at = -1;
    even_only = 1'b1;
    low_only = 1'b1;
    for (int w = 0; w < 2 * SFB_DEPTH; w++) begin
      if (u_dut.u_sfb_ab.u_ram.ram_array[w][39:32] == tb_refmodel::TAG_MARK) begin
        if (w % 2 != 0) even_only = 1'b0;
        if (w >= SFB_DEPTH) low_only = 1'b0;
        if (u_dut.u_sfb_ab.u_ram.ram_array[w][47:40] == 8'd0 &&
            u_dut.u_sfb_ab.u_ram.ram_array[w][79:48] == 32'(index))
          word_at = w;
      end
    end
    check(word_at >= 0, $sformatf("stack 0 index %0d not found in the RAM toward B", index));
    if (word_at < 0) return;
    entry = even_only ? word_at / 2 : word_at % SFB_DEPTH;
    check(even_only || low_only, "cannot tell the entry from the RAM address");
    planted_tag = u_dut.u_sfb_ab.u_ram.ram_array[word_at][79:32];
    planted_on = 1'b1;
    u_dut.u_sfb_ab.u_ram.ram_array[word_at][800] = ~u_dut.u_sfb_ab.u_ram.ram_array[word_at][800];
    $display("%0t flipped payload bit 796 of stack 0 index %0d in RAM word %0d (entry %0d)",
             $realtime, index, word_at, entry);
    crc_bad = u_nbr_b.rx_crc_bad;

    // B grants stack 0 only two more entries, so the ring toward B holds two flits and the rest
    // of the full buffer is queued when the hop goes down
    if (kind == "arrivals") lb.buffer_size[0] = 2;
    down_tight = (kind == "arrivals");
    down_at = -1;
    down_watch = 1'b1;
    planted_at = cycles;
    retrains_before = u_nbr_b.retrains;
    lb.stall[0] = 1'b0;
    retrain_kind = "link_down";

    // the first flit neighbor B fails is the planted one, and it is the one B then expects
    while (u_nbr_b.rx_crc_bad == crc_bad && cycles < watchdog - 50000) @(posedge clk);
    seq = 8'(lb.expect_seq);
    $display("%0t neighbor B failed seq %0d", $realtime, seq);

    // A retrain loses the flits of neighbor B in flight, and B then sends NOPs naming its next new
    // flit from its SDS until its own receiver is active and it starts the replay. Such a NOP is a
    // sequence gap that the retimer logs when the log is empty, so the log is cleared again once
    // the last retrain before the link down has settled.
    while (!(u_nbr_b.retrains - retrains_before >= RT_RETRAIN_LIMIT && u_nbr_b.state == ST_ACTIVE) &&
           lb.clears < 2 && cycles - planted_at < DOWN_WAIT_MAX && cycles < watchdog - 50000)
      @(posedge clk);
    repeat (DOWN_LOG_SETTLE) @(posedge clk);
    check(down_at < 0 && lb.clears < 2, "hop B went down before its last retrain settled");
    apb_write(RT_ERRLOG_CODE, 32'h8000_0000);
    $display("%0t error log cleared after retrain %0d of hop B", $realtime,
             u_nbr_b.retrains - retrains_before);

    // retrains to the limit, then link down and a fresh link-up
    while (lb.clears < 2 && cycles - planted_at < DOWN_WAIT_MAX && cycles < watchdog - 50000)
      @(posedge clk);
    check(lb.clears == 2, $sformatf("hop B not down %0d cycles after the planted flit failed",
                                    cycles - planted_at));
    if (lb.clears < 2) begin
      read_counter(1, CNT_RETRAINS, word);
      $display("%0t hop B still up: RETRAINS %0d, neighbor B retrains %0d, B committed %0d",
               $realtime, word, u_nbr_b.retrains, lb.committed_total);
      down_watch = 1'b0;
      return;
    end
    if (kind == "arrivals") begin
      lb.buffer_size[0] = 32;
      for (int s = 1; s < 4; s++) lb.stall[s] = 1'b0;
    end
    check(down_at >= 0, "irq did not rise for the link down of B");
    $display("%0t link down of B at cycle %0d: %0d entries held toward B, %0d credits unused at A",
             $realtime, down_at, down_held, down_unused);
    out_high_valid[1] = 1'b0;
    sends = first_sends(0);
    check(u_nbr_b.rx_crc_bad > crc_bad, "the planted flit never failed at B");
    while (u_nbr_b.state != ST_ACTIVE && cycles < watchdog - 50000) @(posedge clk);
    check(first_sends(0) > sends, "no credit came back to neighbor A after the link down");
    if (kind == "arrivals") begin
      check(down_held == longint'(SFB_DEPTH) && down_unused == 0, $sformatf(
            "buffer toward B not full at the link down (%0d held, %0d unused at A)", down_held,
            down_unused));
      first_after = first_sends(0) - down_sends;
      check(first_after > 0, "neighbor A sent nothing between the link down and the fresh hop");
      $display("link down: neighbor A sent %0d new flits before hop B was up again", first_after);
    end
    wait_active();
    sb.hop_up(1);
    $display("%0t hop B ACTIVE again with fresh state, %0d clears at neighbor B", $realtime,
             lb.clears);
    lb.sending = 1'b1;

    apb_read(RT_ERRLOG_CODE, word);
    check(word == {1'b1, 22'd0, 1'b1, LOG_NO_PROGRESS}, $sformatf(
          "ERRLOG_CODE 0x%08h after the link down", word));
    apb_read(RT_ERRLOG_DETAIL, word);
    check(word == {8'd0, seq, 8'd0, 8'(entry)}, $sformatf(
          "ERRLOG_DETAIL 0x%08h, expected entry %0d and seq %0d", word, entry, seq));
    apb_read(RT_IRQ_STATUS, word);
    check(word[IRQ_LINK_DOWN+1] && word[IRQ_FATAL+1] && !word[IRQ_LINK_DOWN] &&
              !word[IRQ_FATAL] && !word[IRQ_RETRAIN], $sformatf(
          "IRQ_STATUS 0x%04h after the link down of B", word));
    read_counter(1, CNT_RETRAINS, word);
    check(word == RT_RETRAIN_LIMIT, $sformatf("RETRAINS of port B %0d before the link down", word));
    read_counter(1, CNT_DROPPED, dropped);
    read_counter(0, CNT_DROPPED, word);
    check(word == 0, $sformatf("DROPPED of port A %0d", word));
    watch_stop();
    check(la.clears == 1, "hop A lost its link-layer state");

    // the fresh hop starts at seq 0, so the neighbor sees no gap
    gaps = lb.gaps;
    stacks_move(flits / 4);
    check(lb.gaps == gaps, "neighbor B saw a sequence gap after the fresh link-up");
    wait_delivered(int'(sb.delivered_all()) + flits / 4);

    // drain: lost flits only toward B, as many as were dropped
    stop_traffic();
    while (!(la.idle() && lb.idle() && sb.outstanding_all() == lossy_total()) &&
           cycles < watchdog - 10000)
      @(posedge clk);
    repeat (400) @(posedge clk);
    sb.final_check("drain");
    lost_total = 0;
    for (int s = 0; s < 4; s++) lost_total += sb.lost[0][s];
    $display("link down: %0d flits toward B lost, DROPPED %0d, %0d from B lost", lost_total,
             dropped, sb.lost[1][0] + sb.lost[1][1] + sb.lost[1][2] + sb.lost[1][3]);
    check(lost_total >= 1 && longint'(dropped) == lost_total, $sformatf(
          "DROPPED %0d with %0d flits toward B lost", dropped, lost_total));

    // a busy neighbor B may lose what it had not seen acknowledged when its hop went down
    if (kind != "busy")
      for (int s = 0; s < 4; s++)
      check(sb.lost[1][s] == 0, $sformatf("flit from B on stack %0d lost", s));
    credits_back();
    planted_on = 1'b0;
  endtask

  static function automatic longint lossy_total();
    longint total;
    total = 0;
    for (int p = 0; p < 2; p++)
    for (int s = 0; s < 4; s++) foreach (sb.expected[p][s][k]) if (sb.expected[p][s][k].lossy) total++;
    return total;
  endfunction

  // ------------------------------------------------------------------------------------------
  // receive resets in the training steps of a retrain
  // ------------------------------------------------------------------------------------------
  static function automatic bit [17:0] tx_idle_of(input int port);
    return (port == 0) ? a_tx_idle : b_tx_idle;
  endfunction

  static function automatic int nbr_tx_phase(input int port);
    return (port == 0) ? u_nbr_a.tx_phase : u_nbr_b.tx_phase;
  endfunction

  static task automatic nbr_retrain(input int port);
    if (port == 0) u_nbr_a.retrain();
    else u_nbr_b.retrain();
  endtask

  static task automatic nbr_edge(input int port);
    if (port == 0) @(posedge nclk_a);
    else @(posedge nclk_b);
  endtask

  static task automatic wait_cycle(input longint at);
    while (cycles < at) @(posedge clk);
  endtask

  static task automatic wait_lane_test(input int port, input longint from, output longint begun);
    while (lane_test_at[port] < from && cycles - from < RX_TRAIN_WAIT) @(posedge clk);
    check(lane_test_at[port] >= from, $sformatf(
          "port %s did not enter LANE_TEST within %0d cycles", port_name(port), RX_TRAIN_WAIT));
    begun = lane_test_at[port];
  endtask

  // The window can start no earlier than 256 cycles into LANE_TEST, and not before the
  // neighbor's training sets have arrived. Without them yet it has not started (-1).
  static function automatic longint window_start(input int port, input longint from);
    longint start;
    if (lane_test_at[port] < from || nbr_lane_test_at[port] < from) return -1;
    start = lane_test_at[port] + WINDOW_START_MIN;
    if (nbr_lane_test_at[port] + 40 > start) start = nbr_lane_test_at[port] + 40;
    return start;
  endfunction

  static task automatic wait_window(input int port, input longint from, output longint begun,
                                    output longint window);
    wait_lane_test(port, from, begun);
    while (window_start(port, from) < 0 && cycles - from < RX_TRAIN_WAIT) @(posedge clk);
    window = window_start(port, from);
  endtask

  static task automatic rx_reset_pulse(input int port, input int width);
    @(negedge clk);
    if (port == 0) a_rx_rst_n = 1'b0;
    else b_rx_rst_n = 1'b0;
    repeat (width) @(negedge clk);
    if (port == 0) a_rx_rst_n = 1'b1;
    else b_rx_rst_n = 1'b1;
  endtask

  // Polls until the port reads ACTIVE with its neighbor ACTIVE, and the neighbor's flits up to
  // seq target (unwrapped) are acknowledged. A target below 0 leaves out the acknowledgment.
  static task automatic wait_hop_back(input int port, input longint from, input longint target,
                                      output longint back_at, output longint acked_at);
    bit [31:0] word;
    back_at  = -1;
    acked_at = (target < 0) ? from : -1;
    while ((back_at < 0 || acked_at < 0) && cycles - from < RX_TRAIN_WAIT) begin
      if (acked_at < 0 && links[port].oldest >= target) acked_at = cycles;
      if (back_at < 0) begin
        apb_read(RT_STATUS[port], word);
        if (word[3:0] == 4'(ST_ACTIVE) && nbr_state(port) == ST_ACTIVE) back_at = cycles;
      end else @(posedge clk);
    end
  endtask

  // one retrain of the hop with a receive reset at the chosen point, returning where it landed
  static task automatic rx_reset_round(input int port, input int point, input bit late,
                                       output int landed);
    longint from;
    longint begun;
    longint window;
    longint pulse_at;
    longint back_at;
    longint acked_at;
    longint target;
    longint own_aligned;
    longint nbr_aligned;
    longint deadline;
    int width;
    string where;

    wait_active();
    retrain_prepare(port);
    from   = cycles;
    width  = 1 + prng_below(rng, RX_PULSE_MAX);
    landed = PT_OTHER;
    begun  = -1;
    window = -1;
    if (point == PT_DETECT) apb_write(RT_CTRL, 32'h3 | (32'h100 << port));
    else nbr_retrain(port);

    case (point)
      PT_DETECT: begin
        while (tx_idle_of(port) != '1 && cycles - from < RX_TRAIN_WAIT) @(posedge clk);
        repeat (prng_below(rng, 301)) @(posedge clk);
      end
      PT_BEFORE_WINDOW: begin
        wait_lane_test(port, from, begun);
        wait_cycle(begun + prng_below(rng, 151));
      end
      PT_WINDOW: begin
        wait_window(port, from, begun, window);
        wait_cycle(window + (late ? 560 + prng_below(rng, 121) : 100 + prng_below(rng, 801)));
      end
      PT_CONFIG: begin
        while (!(lane_test_at[port] >= from && tx_idle_of(port) != '0) &&
               cycles - from < RX_TRAIN_WAIT)
          @(posedge clk);
        repeat (prng_below(rng, 5)) @(posedge clk);
      end
      PT_ALIGN: begin
        while (trn_first(port, TRN_ALIGNED, from) < 0 && cycles - from < RX_TRAIN_WAIT)
          @(posedge clk);
        nbr_aligned = trn_first(2 + port, TRN_ALIGNED, from);
        deadline = (nbr_aligned < 0 ? cycles : nbr_aligned) + SB_MSG_CYCLES - 16;
        if (deadline > cycles) repeat (prng_below(rng, int'(deadline - cycles))) @(posedge clk);
      end
      default: begin
        while (nbr_tx_phase(port) != NBR_TXP_SDS && cycles - from < RX_TRAIN_WAIT) nbr_edge(port);
      end
    endcase

    // where the reset lands, as the pins and sidebands show it
    own_aligned = trn_first(port, TRN_ALIGNED, from);
    nbr_aligned = trn_first(2 + port, TRN_ALIGNED, from);
    if (tx_idle_of(port) == '1 && lane_test_at[port] < from) landed = PT_DETECT;
    else if (tx_idle_of(port) == '0 && trn_count(port, TRN_LANES, from) == 0)
      landed = (window >= 0 && cycles >= window) ? PT_WINDOW : PT_BEFORE_WINDOW;
    else if (nbr_tx_phase(port) == NBR_TXP_SDS) landed = PT_SDS;
    else if (tx_idle_of(port) != '0 && tx_idle_of(port) != '1 && lane_test_at[port] >= from &&
             nbr_state(port) != ST_ACTIVE) begin
      if (own_aligned < 0) landed = PT_CONFIG;
      else if (nbr_aligned < 0 || cycles < nbr_aligned + SB_MSG_CYCLES) landed = PT_ALIGN;
    end
    where = POINT_NAMES[landed];
    if (landed == PT_WINDOW) where = $sformatf("%s, %0d cycles after its earliest start", where,
                                               cycles - window);
    if (begun >= 0) where = $sformatf("%s, %0d cycles into LANE_TEST", where, cycles - begun);
    if (landed == PT_ALIGN || landed == PT_SDS)
      where = $sformatf("%s, TRN_ALIGNED sent %0d cycles before by port %s and %0d by neighbor %s",
                        where, (own_aligned < 0) ? -1 : cycles - own_aligned, port_name(port),
                        (nbr_aligned < 0) ? -1 : cycles - nbr_aligned, port_name(port));

    target   = links[port].next_seq;
    pulse_at = cycles;
    $display("%0t %s_rx_rst_n low for %0d cycles in %s", $realtime, (port == 0) ? "a" : "b", width,
             where);
    rx_train_hold[port] = 1'b1;
    rx_reset_pulse(port, width);

    wait_hop_back(port, pulse_at, target, back_at, acked_at);
    rx_train_hold[port] = 1'b0;
    check(back_at >= 0 && back_at - pulse_at <= RX_TRAIN_BOUND, $sformatf(
          "hop %s not back in ACTIVE %0d cycles after a receive reset in %s (bound %0d cycles, step timeout %0d)",
          port_name(port), (back_at >= 0) ? back_at - pulse_at : cycles - pulse_at, where,
          RX_TRAIN_BOUND, STEP_TIMEOUT));
    check(acked_at >= 0 && acked_at - pulse_at <= RX_TRAIN_BOUND, $sformatf(
          "flits of neighbor %s sent before the receive reset in %s not acknowledged after %0d cycles (bound %0d cycles)",
          port_name(port), where, (acked_at >= 0) ? acked_at - pulse_at : cycles - pulse_at,
          RX_TRAIN_BOUND));
    $display("%0t hop %s ACTIVE %0d cycles after the receive reset, flits of neighbor %s acknowledged after %0d",
             $realtime, port_name(port), (back_at >= 0) ? back_at - pulse_at : -1, port_name(port),
             (acked_at >= 0) ? acked_at - pulse_at : -1);
    wait_active();
    watch_stop();
    wait_delivered(int'(sb.delivered_all()) + flits / 16);
  endtask

  // receive resets at port (both ports at random with port -1), in the lane-test window, at the
  // neighbor's SDS or at every point of training
  static task automatic run_rx_train(input string kind, input int port);
    int points[$];
    int hits[POINTS+1];
    int landed;
    int at_port;
    set_saturate(1'b1);
    wait_delivered(flits / 4);
    for (int k = 0; k <= POINTS; k++) hits[k] = 0;
    case (kind)
      "lane": points = '{PT_WINDOW, PT_WINDOW};
      "align": points = '{PT_SDS, PT_SDS};
      default: begin
        for (int pass = 0; pass < 2; pass++) begin
          for (int k = 0; k < POINTS; k++) points.insert(prng_below(rng, points.size() + 1), k);
        end
      end
    endcase

    foreach (points[k]) begin
      at_port = (port < 0) ? prng_below(rng, 2) : port;
      rx_reset_round(at_port, points[k], kind == "lane", landed);
      hits[landed]++;
      if (kind != "steps")
        check(landed == points[k], $sformatf(
              "receive reset meant for %s landed in %s", POINT_NAMES[points[k]], POINT_NAMES[landed]));
    end
    if (kind == "steps") begin
      for (int k = 0; k < POINTS; k++) begin
        check(hits[k] > 0, $sformatf("no receive reset landed in %s over %0d retrains",
                                     POINT_NAMES[k], points.size()));
        $display("receive resets in %s: %0d", POINT_NAMES[k], hits[k]);
      end
      $display("receive resets elsewhere: %0d", hits[PT_OTHER]);
    end

    stacks_move(flits / 4);
    wait_delivered(flits);
    drain();
    credits_back();
  endtask

  // ------------------------------------------------------------------------------------------
  // lane tests cut short or restarted: lane counters may count only the lane tests that completed
  // ------------------------------------------------------------------------------------------
  static task automatic lane_cut_round(input string kind, input int port);
    longint from;
    longint begun;
    longint window;
    longint cut_at;
    longint back_at;
    longint acked_at;
    longint down_at;
    int completed;
    int limit;
    int over;
    bit [31:0] word;
    bit [31:0] corrected;
    bit [31:0] retrains;
    bit [31:0] lanes[18];
    string where;
    string line;

    wait_active();
    retrain_prepare(port);
    for (int lane = 0; lane < 18; lane++) apb_read(RT_LANE_COUNTERS[port] + 12'(4 * lane), word);
    read_counter(port, 0, word);
    from = cycles;
    nbr_retrain(port);
    if (kind == "en") begin
      wait_lane_test(port, from, begun);
      wait_cycle(begun + prng_below(rng, 1501));
    end else begin
      wait_window(port, from, begun, window);
      wait_cycle(window + 100 + prng_below(rng, 801));
    end
    window = window_start(port, from);
    if (trn_count(port, TRN_LANES, from) > 0) where = "after the window";
    else if (window < 0 || cycles < window) where = "before the window";
    else where = $sformatf("%0d cycles into the window", cycles - window);
    cut_at = cycles;

    case (kind)
      "en": begin
        apb_write(RT_CTRL, (port == 0) ? 32'h2 : 32'h1);
        while (tx_idle_of(port) != '1 && cycles - cut_at < 1000) @(posedge clk);
        check(tx_idle_of(port) == '1, $sformatf(
              "port %s still transmits 1000 cycles after CTRL.%s_EN was cleared", port_name(port),
              port_name(port)));
        nbr_wake_after[port] = 1.0e30;
        nbr_quiet_req[port] = 1'b1;
        wait_cycle(cut_at + 20 + prng_below(rng, 1981));
        nbr_wake_after[port] = $realtime;
        apb_write(RT_CTRL, 32'h3);
        $display("%0t CTRL.%s_EN cleared %0d cycles after LANE_TEST began (%s), set after %0d",
                 $realtime, port_name(port), cut_at - begun, where, cycles - cut_at);
      end
      "trn_down": begin
        nbr_down_req[port] = 1'b1;
        $display("%0t TRN_DOWN from neighbor %s %0d cycles after LANE_TEST began (%s)", $realtime,
                 port_name(port), cut_at - begun, where);
      end
      default: begin
        rx_reset_pulse(port, 20);
        $display("%0t %s_rx_rst_n low for 20 cycles %0d cycles after LANE_TEST began (%s)",
                 $realtime, (port == 0) ? "a" : "b", cut_at - begun, where);
      end
    endcase

    wait_hop_back(port, cut_at, -1, back_at, acked_at);
    check(back_at >= 0, $sformatf("hop %s not ACTIVE again %0d cycles after its lane test was cut",
                                  port_name(port), RX_TRAIN_WAIT));
    // the window starts again, with no retrain and no link down at RETRAIN_LIMIT
    if (kind == "rx_reset") begin
      down_at = trn_first(port, TRN_DOWN, from);
      check(down_at < 0, $sformatf(
            "port %s sent TRN_DOWN %0d cycles after a receive reset in the lane-test window",
            port_name(port), down_at - cut_at));
      check(back_at >= 0 && back_at - cut_at <= RX_TRAIN_BOUND, $sformatf(
            "hop %s back %0d cycles after a receive reset in the lane-test window (bound %0d cycles)",
            port_name(port), back_at - cut_at, RX_TRAIN_BOUND));
      read_counter(port, CNT_RETRAINS, retrains);
      check(retrains == 1, $sformatf(
            "RETRAINS of port %s is %0d after a retrain of neighbor %s and a receive reset in the window, expected 1",
            port_name(port), retrains, port_name(port)));
    end

    // a clean channel: every lane good, nothing corrected, and at most 2 words in error per lane
    // in each lane test that ended with TRN_LANES
    apb_read(RT_RX_LANES[port], word);
    check(word[17:0] == 18'h3FFFF, $sformatf(
          "RX_LANES of port %s 0x%05h after the new lane test", port_name(port), word[17:0]));
    completed = trn_count(port, TRN_LANES, from);
    read_counter(port, 0, corrected);
    limit = RT_LANE_ERR_MAX * completed + int'(corrected);
    over = 0;
    line = "";
    for (int lane = 0; lane < 18; lane++) begin
      apb_read(RT_LANE_COUNTERS[port] + 12'(4 * lane), lanes[lane]);
      line = {line, $sformatf(" %0d", lanes[lane])};
      if (lanes[lane] > 32'(limit)) over++;
    end
    check(over == 0, $sformatf(
          "%0d lane counters of port %s above %0d after %0d completed lane tests and %0d corrected symbols:%s",
          over, port_name(port), limit, completed, corrected, line));
    $display("%0t hop %s back after %0d cycles, %0d lane tests completed, CORRECTED %0d, lane counters:%s",
             $realtime, port_name(port), back_at - cut_at, completed, corrected, line);
    wait_active();
    watch_stop();
    wait_delivered(int'(sb.delivered_all()) + flits / 16);
  endtask

  static task automatic run_lane_cut(input string kind, input int port);
    int rounds;
    rounds = (kind == "en") ? 4 : 2;
    set_saturate(1'b1);
    wait_delivered(flits / 4);

    // A port disabled and enabled again in mid-training sends TRN_DETECT to a neighbor that may
    // still train, which would hold it past its step timeout. The lane_test_cut runs count lanes,
    // not recovery time, so their neighbor starts again at once.
    if (kind == "rx_reset") apb_write(RT_RETRAIN_CFG, 32'h1000_0108);  // RETRAIN_LIMIT 1
    else nbr_restart_on[port] = 1'b1;
    for (int k = 0; k < rounds; k++) lane_cut_round(kind, port);
    nbr_restart_on[port] = 1'b0;
    apb_write(RT_RETRAIN_CFG, RT_RETRAIN_CFG_DEFAULT);
    if (kind != "trn_down") begin
      stacks_move(flits / 4);
      wait_delivered(flits);
      drain();
      credits_back();
      return;
    end

    // flits on their way to or from the downed hop may be lost, others not
    stacks_move(flits / 4);
    stop_traffic();
    while (!(la.idle() && lb.idle() && sb.outstanding_all() == lossy_total()) &&
           cycles < watchdog - 10000)
      @(posedge clk);
    repeat (400) @(posedge clk);
    sb.final_check("drain");
    credits_back();
  endtask

  // ------------------------------------------------------------------------------------------
  // a lane test cut short and followed quickly by a new one, which must judge the lanes by its
  // own window
  // ------------------------------------------------------------------------------------------
  static function automatic int nbr_fails(input int port);
    return (port == 0) ? u_nbr_a.fails : u_nbr_b.fails;
  endfunction

  // One trial. The offset of the cut counts from the neighbor's first training sets (T) for a
  // disable, and from the earliest window start for a TRN_DOWN or a receive reset.
  static task automatic lane_quick_round(input string kind, input int port, input int offset,
                                         output bit failed);
    longint from;
    longint begun;
    longint first_sets;
    longint window;
    longint cut_at;
    longint new_at;
    longint back_at;
    longint acked_at;
    longint lanes_at;
    longint new_window;
    realtime new_time;
    int errors_before;
    int fails_before;
    int detects;
    int detects_expected;
    int lanes_sent;
    int completed;
    int limit;
    int over;
    int worst;
    longint total;
    bit [17:0] mask;
    bit [31:0] word;
    bit [31:0] corrected;
    bit [31:0] lanes[18];
    string line;

    wait_active();
    retrain_prepare(port);
    for (int lane = 0; lane < 18; lane++) apb_read(RT_LANE_COUNTERS[port] + 12'(4 * lane), word);
    read_counter(port, 0, word);
    errors_before = errors;
    fails_before = nbr_fails(port);
    from = cycles;
    nbr_retrain(port);
    wait_window(port, from, begun, window);
    first_sets = nbr_lane_test_at[port];

    case (kind)
      "en": begin
        // the neighbor trains again in the cycle of the disable, so its TRN_DETECT is held
        wait_cycle(first_sets + offset);
        cut_at = cycles;
        apb_write(RT_CTRL, (port == 0) ? 32'h2 : 32'h1);
        nbr_detect_req[port] = 1'b1;
        while (tx_idle_of(port) != '1 && cycles - cut_at < 1000) @(posedge clk);
        check(tx_idle_of(port) == '1, $sformatf(
              "port %s still transmits 1000 cycles after CTRL.%s_EN was cleared", port_name(port),
              port_name(port)));
        wait_cycle(cut_at + QUICK_ENABLE_AFTER);
        new_at = cycles;
        apb_write(RT_CTRL, 32'h3);
        detects_expected = 1;
      end
      "trn_down": begin
        wait_cycle(window + offset);
        cut_at = cycles;
        nbr_down_req[port] = 1'b1;
        new_at = cut_at;
        detects_expected = 1;
      end
      default: begin
        wait_cycle(window + offset);
        cut_at = cycles;
        rx_reset_pulse(port, 20);
        new_at = cycles;
        detects_expected = 0;
      end
    endcase
    check(trn_count(port, TRN_LANES, from) == 0, $sformatf(
          "port %s sent TRN_LANES before its lane test was cut", port_name(port)));
    new_time = $realtime;

    wait_hop_back(port, new_at, -1, back_at, acked_at);
    check(back_at >= 0, $sformatf("hop %s not ACTIVE again %0d cycles after its lane test was cut",
                                  port_name(port), RX_TRAIN_WAIT));

    // the new lane test: one attempt, every lane good
    detects = trn_count(port, TRN_DETECT, new_at);
    lanes_sent = nbr_lanes_since(port, new_time, mask);
    lanes_at = trn_first(port, TRN_LANES, new_at);
    new_window = (kind == "rx_reset") ? new_at + WINDOW_START_MIN : window_start(port, new_at);
    check(mask == 18'h3FFFF, $sformatf(
          "first TRN_LANES of port %s after the cut has mask 0x%05h, expected 0x3FFFF",
          port_name(port), mask));
    check(detects == detects_expected && lanes_sent == 1, $sformatf(
          "hop %s not up at its first attempt after the cut: port %s sent %0d TRN_DETECT (expected %0d) and %0d TRN_LANES (expected 1)",
          port_name(port), port_name(port), detects, detects_expected, lanes_sent));
    check(nbr_fails(port) == fails_before, $sformatf(
          "neighbor %s failed %0d training attempts after the cut", port_name(port),
          nbr_fails(port) - fails_before));
    if (kind == "rx_reset") begin
      check(trn_count(port, TRN_DOWN, from) == 0, $sformatf(
            "port %s sent TRN_DOWN after a receive reset in the lane-test window", port_name(port)));
      read_counter(port, CNT_RETRAINS, word);
      check(word == 1, $sformatf(
            "RETRAINS of port %s is %0d after a retrain of neighbor %s and a receive reset, expected 1",
            port_name(port), word, port_name(port)));
    end
    apb_read(RT_RX_LANES[port], word);
    check(word[17:0] == 18'h3FFFF, $sformatf(
          "RX_LANES of port %s 0x%05h after the new lane test", port_name(port), word[17:0]));

    // lane counters: only the lane tests that ended with TRN_LANES count, at most 2 words a lane
    completed = trn_count(port, TRN_LANES, from);
    read_counter(port, 0, corrected);
    limit = RT_LANE_ERR_MAX * completed + int'(corrected);
    over = 0;
    worst = 0;
    total = 0;
    line = "";
    for (int lane = 0; lane < 18; lane++) begin
      apb_read(RT_LANE_COUNTERS[port] + 12'(4 * lane), lanes[lane]);
      line = {line, $sformatf(" %0d", lanes[lane])};
      total += longint'(lanes[lane]);
      if (int'(lanes[lane]) > worst) worst = int'(lanes[lane]);
      if (lanes[lane] > 32'(limit)) over++;
    end
    check(over == 0, $sformatf(
          "%0d lane counters of port %s above %0d after %0d completed lane tests and %0d corrected symbols:%s",
          over, port_name(port), limit, completed, corrected, line));

    failed = (errors != errors_before);
    $display(
        "%0t trial %s offset %0d: cut at T+%0d, new start at T+%0d, last window from T+%0d, TRN_LANES 0x%05h %0d cycles after the new start, %0d TRN_DETECT, back after %0d, lane counters grew by %0d (at most %0d)%s",
        $realtime, kind, offset, cut_at - first_sets, new_at - first_sets,
        (new_window >= 0) ? new_window - first_sets : -1, mask,
        (lanes_at >= 0) ? lanes_at - new_at : -1, detects, back_at - new_at, total, worst,
        failed ? " FAILED" : "");
    wait_active();
    watch_stop();
    wait_delivered(int'(sb.delivered_all()) + flits / 32);
  endtask

  // The port acknowledges the neighbor's TRN_DETECT before it sends its own, so the new window
  // starts a fixed time after the disable, whatever the enable time. We sweep the disable to move
  // the new window across the end of the cut one. A TRN_DOWN takes about 256 cycles to arrive and
  // must beat the end of the window, so it stays within the first 700 cycles of it.
  static task automatic run_lane_quick(input string kind, input int port);
    int trials;
    int first;
    int step;
    int failures;
    bit failed;
    case (kind)
      "en": begin
        trials = 41;
        first = 200;
        step = 6;
      end
      "trn_down": begin
        trials = 21;
        first = 0;
        step = 35;
      end
      default: begin
        trials = 41;
        first = 800;
        step = 3;
      end
    endcase
    set_saturate(1'b1);
    wait_delivered(flits / 4);
    failures = 0;
    for (int k = 0; k < trials; k++) begin
      lane_quick_round(kind, port, first + step * k, failed);
      if (failed) failures++;
    end
    $display("lane tests of port %s cut by %s and started again: %0d of %0d trials failed",
             port_name(port), kind, failures, trials);
    stacks_move(flits / 4);
    if (kind != "trn_down") begin
      wait_delivered(flits);
      drain();
      credits_back();
      return;
    end
    stop_traffic();
    while (!(la.idle() && lb.idle() && sb.outstanding_all() == lossy_total()) &&
           cycles < watchdog - 10000)
      @(posedge clk);
    repeat (400) @(posedge clk);
    sb.final_check("drain");
    credits_back();
  endtask

  static task automatic run_retrain_group(input string name, output bit found);
    found = 1'b1;
    case (name)
      "lane_loss_detect": run_lane_loss(1'b0);
      "lane_loss_garbage": run_lane_loss(1'b1);
      "degrade8": run_degrade8();
      "marginal_lane": run_marginal_lane();
      "retrain_err_limit": run_trigger("err_limit");
      "retrain_idle_limit": run_trigger("idle_limit");
      "retrain_rx_reset_a": run_trigger("rx_reset_a");
      "retrain_rx_reset_b": run_trigger("rx_reset_b");
      "retrain_ctrl": run_trigger("ctrl");
      "retrain_detect": run_trigger("detect");
      "link_down": run_link_down("quiet");
      "link_down_busy": run_link_down("busy");
      "link_down_arrivals": run_link_down("arrivals");
      "retrain_rx_reset_lane_a": run_rx_train("lane", 0);
      "retrain_rx_reset_lane_b": run_rx_train("lane", 1);
      "retrain_rx_reset_align_a": run_rx_train("align", 0);
      "retrain_rx_reset_align_b": run_rx_train("align", 1);
      "retrain_rx_reset_steps": run_rx_train("steps", -1);
      "lane_test_cut_en_a": run_lane_cut("en", 0);
      "lane_test_cut_en_b": run_lane_cut("en", 1);
      "lane_test_cut_trn_down": run_lane_cut("trn_down", 1);
      "lane_test_rx_reset_at_limit": run_lane_cut("rx_reset", 1);
      "lane_test_quick_reenable_a": run_lane_quick("en", 0);
      "lane_test_quick_reenable_b": run_lane_quick("en", 1);
      "lane_test_quick_trn_down": run_lane_quick("trn_down", 1);
      "lane_test_quick_rx_reset": run_lane_quick("rx_reset", 1);
      default: found = 1'b0;
    endcase
  endtask
endclass
