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
      name == "ct_link_down";
endfunction

// What the retimer holds toward B, from the credits neighbor A accepted and the ACKs the retimer
// received in good flits from B. A second decoder on the receive side of port B reads them.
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
      rec = fill_mon.flits.pop_front();
      if (rs_clean(rec.flit) && flit_crc_ok(rec.flit)) begin
        b_acked += longint'(8'(rec.flit[19:12] - b_ack_last));
        b_ack_last = rec.flit[19:12];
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
      default: found = 1'b0;
    endcase
  endtask
endclass
