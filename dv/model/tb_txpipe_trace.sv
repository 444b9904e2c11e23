// Random trace of mrt_txs and mrt_rply at 3-bit sequence numbers, for replay in the transmit pipeline model
module tb_txpipe_trace;

  localparam int SEQ_W = 3;
  localparam int SFB_DEPTH = 16;
  localparam int EW = $clog2(SFB_DEPTH);
  localparam int BEAT_W = 512;

  int unsigned seed = 1;
  int cycles = 2000;
  int lanes = 16;
  int ready_odd = 1;
  int skip_interval = 8;
  int arrive_pct = 30;
  int feedback_pct = 15;
  int nak_pct = 25;
  int lose_pct = 10;
  int ct = 0;
  int ct_bad_pct = 30;
  int ct_lost_pct = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // stimulus
  logic txs_enable = 1'b0;
  logic lrx_rxack_valid = 1'b0;
  logic [SEQ_W-1:0] lrx_rxack_seq = '0;
  logic lrx_rxack_nak = 1'b0;
  logic lrx_cr_valid = 1'b0;
  logic [7:0] lrx_cr_count = '0;
  logic sfb_q_valid = 1'b0;
  logic [EW-1:0] sfb_q_head = '0;
  logic sfb_rd_ready = 1'b0;
  logic sfb_rd_valid = 1'b0;
  logic [1:0] sfb_rd_idx = '0;
  logic [BEAT_W-1:0] sfb_rd_data = '0;
  logic ftx_beat_ready = 1'b0;
  logic lrx_hold_valid = 1'b0;
  logic sfb_ct_valid = 1'b0;
  logic sfb_ct_decided = 1'b0;
  logic sfb_ct_clean = 1'b0;
  logic [EW-1:0] sfb_ct_entry = '0;

  // port outputs
  logic txs_q_pop;
  logic [1:0] txs_q_stack;
  logic txs_rd_valid;
  logic [EW-1:0] txs_rd_entry;
  logic txs_push_valid;
  logic [EW-1:0] txs_push_entry;
  logic [1:0] txs_push_stack;
  logic [SEQ_W-1:0] rply_next_seq;
  logic rply_full;
  logic rply_replay_valid;
  logic [EW-1:0] rply_replay_entry;
  logic [1:0] rply_replay_stack;
  logic [SEQ_W-1:0] rply_replay_seq;
  logic txs_replay_pop;
  logic rply_replay_start;
  logic txs_rewind;
  logic [1:0] txs_beat_kind;
  logic [1:0] txs_beat_idx;
  logic [BEAT_W-1:0] txs_beat_data;
  logic [SEQ_W-1:0] rply_oldest_seq;
  logic txs_ct_want;
  logic txs_ct_good;

  /* verilator lint_off UNUSEDSIGNAL */
  logic txs_nak_sent;
  logic txs_ev_flit;
  logic txs_ev_nop;
  logic txs_ev_replay;
  logic rply_free_valid;
  logic [EW-1:0] rply_free_entry;
  logic rply_outstanding;
  logic rply_progress;
  logic rply_dropped;
  logic rply_nak_rcvd;
  logic rply_proto_err;
  logic rply_empty;
  logic [EW-1:0] rply_oldest_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */  // events are not traced
  mrt_txs #(
      .NUM_STACKS(1),
      .SFB_DEPTH (SFB_DEPTH)
  ) u_txs (
      .clk              (clk),
      .rst_n            (rst_n),
      .txs_enable       (txs_enable),
      .txs_clear        (1'b0),
      .txs_width8       (lanes == 8),
      .cfg_skip_interval(13'(skip_interval)),
      .cfg_drr_quantum  (8'd1),
      .lrx_ack_seq      (8'hff),
      .lrx_nak_req      (1'b0),
      .txs_nak_sent     (txs_nak_sent),
      .lrx_cr_valid     (lrx_cr_valid),
      .lrx_cr_stack     (2'd0),
      .lrx_cr_count     (lrx_cr_count),
      .lrx_rxack_valid  (lrx_rxack_valid),
      .lrx_rxack_nak    (lrx_rxack_nak),
      .lrx_timeout      (1'b0),
      .txs_cr_count     (8'd0),
      .cfg_ct_en        (ct != 0),
      .trn_nbr_null_ok  (1'b1),
      .trn_far_width8   (1'b0),
      .lrx_hold_valid   (lrx_hold_valid),
      .lrx_hold_stack   (2'd0),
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
      .sfb_ct_first     (1'b1),
      .sfb_ct_decided   (sfb_ct_decided),
      .sfb_ct_clean     (sfb_ct_clean),
      .sfb_ct_entry     (sfb_ct_entry),
      .txs_push_valid   (txs_push_valid),
      .txs_push_entry   (txs_push_entry),
      .txs_push_stack   (txs_push_stack),
      .rply_next_seq    (8'(rply_next_seq)),
      .rply_full        (rply_full),
      .rply_replay_valid(rply_replay_valid),
      .rply_replay_entry(rply_replay_entry),
      .rply_replay_stack(rply_replay_stack),
      .rply_replay_seq  (8'(rply_replay_seq)),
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
      .txs_ev_ct_good   (),
      .txs_ev_ct_null   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  mrt_rply #(
      .RPLY_DEPTH(16),
      .SFB_DEPTH (SFB_DEPTH),
      .SEQ_W     (SEQ_W)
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
      .lrx_timeout      (1'b0),
      .rply_outstanding (rply_outstanding),
      .rply_progress    (rply_progress),
      .rply_clear       (1'b0),
      .rply_flush       (1'b0),
      .rply_dropped     (rply_dropped),
      .rply_nak_rcvd    (rply_nak_rcvd),
      .rply_proto_err   (rply_proto_err),
      .rply_empty       (rply_empty),
      .rply_oldest_entry(rply_oldest_entry),
      .rply_oldest_seq  (rply_oldest_seq)
  );

  int unsigned rng;

  function automatic int below(input int limit);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return int'(rng % limit);
  endfunction

  // trace codes of the cut-through inputs, as in the model
  localparam int CUT_CLEAN = 1;
  localparam int CUT_FIXED = 2;
  localparam int CUT_DROP = 3;
  localparam int CUT_OFFER = 4;
  localparam int CUT_LATE = 5;
  localparam int CUT_LATE_LAST = 6;

  // how a landing flit is decided
  localparam int LAND_CLEAN = 0;
  localparam int LAND_FIXED = 1;
  localparam int LAND_FAILED = 2;
  localparam int LAND_SLOW = 3;

  // environment state
  int cyc = 0;
  int queue[$];
  bit queue_rejoin = 0;
  bit normal_left = 0;
  int next_entry = 0;
  int pushes = 0;
  int read_at = -10;
  logic [SEQ_W-1:0] rx_expected = '0;
  logic [SEQ_W-1:0] oldest_then;
  logic [SEQ_W-1:0] cut_seq = '0;
  bit cut_lose = 0;
  int fd;

  // landing flit and the sfb side of the stream
  bit land_on = 0;
  bit land_streamed = 0;
  int land_t0 = 0;
  int land_step = 1;
  int land_kind = LAND_CLEAN;
  int land_dec_at = 0;
  int land_lost = 0;
  int land_entry = 0;
  bit stream_on = 0;
  int lost_next = 0;
  bit held = 0;
  int held_entry = 0;
  int cut_good = 0;
  int cut_null = 0;
  int naks_at_settle = 0;

  // One line per cycle: the model's inputs of the cycle, then what mrt_ftx took
  // (0 nothing, 1 skip set, 2 NOP, 3 new flit, 4 replay, 5 later beat, 6 first
  // beat of a cut-through flit), which read was issued (0 none, 1 new flit,
  // 2 replay), the far receiver's hold, the cut-through input (0 none, 1 to 3
  // decided clean, fixed or dropped, 4 stream started, 5 beat 1 or 2 of the
  // stream lost, 6 beat 3 lost) and how a cut-through flit settled at its
  // beat 3 load (0 none, 1 good, 2 nullified).
  always @(posedge clk) begin
    if (rst_n && !txs_enable) begin
      // cycle 0 is the first enabled one, an even cycle of the RAM phase
      txs_enable <= 1'b1;
      lrx_cr_valid <= 1'b1;
      lrx_cr_count <= 8'd100;
      ftx_beat_ready <= lanes == 16 || ready_odd == 0;
    end else if (txs_enable) begin
      int feedback;
      int take;
      int read;
      int cut;
      int settle;
      bit arrive;
      bit interval;
      bit lose;
      bit normal_seen;
      bit rejoin_seen;
      bit stream;
      bit port_busy;
      logic [SEQ_W-1:0] acked;
      logic [SEQ_W-1:0] committed;

      acked = lrx_rxack_seq - oldest_then;
      feedback = lrx_rxack_valid ? 1 + int'(acked) + (lrx_rxack_nak ? 8 : 0) : 0;
      normal_seen = queue.size() > int'(queue_rejoin);
      rejoin_seen = queue_rejoin;
      arrive = normal_seen && !normal_left;
      interval = ftx_beat_ready && txs_beat_kind == 2'd1 &&
          int'(u_txs.txs_skip_count_q) == skip_interval - 1;

      take = 0;
      lose = 0;
      settle = 0;
      if (ftx_beat_ready) begin
        if (txs_beat_kind == 2'd2) take = 1;
        else if (txs_beat_idx != 0) take = 5;
        else if (u_txs.txs_out_unit_q == 2'd0) take = 2;
        else if (u_txs.txs_out_unit_q == 2'd3) take = 6;
        else take = (u_txs.txs_out_unit_q == 2'd1) ? 3 : 4;
      end
      if (take == 3 || take == 4 || take == 6) begin
        lose = below(100) < lose_pct;
        if (take == 6) begin
          cut_seq  = txs_beat_data[4+:SEQ_W];
          cut_lose = lose;
        end else if (!lose && txs_beat_data[4+:SEQ_W] == rx_expected) begin
          rx_expected = rx_expected + 1'b1;
        end
      end

      // A cut-through flit settles as its beat 3 is loaded, and it is pushed
      // on the ring in that cycle when it goes good.
      if (ftx_beat_ready && txs_beat_kind == 2'd1 && txs_beat_idx == 2'd2 &&
          u_txs.txs_out_unit_q == 2'd3) begin
        settle = (txs_push_valid && !txs_q_pop) ? 1 : 2;
        if (lrx_rxack_valid && lrx_rxack_nak) naks_at_settle++;
        if (settle == 1) cut_good++;
        else cut_null++;
        if (settle == 1 && !cut_lose && cut_seq == rx_expected) rx_expected = rx_expected + 1'b1;
      end
      read = !txs_rd_valid ? 0 : (txs_replay_pop ? 2 : 1);

      // sfb side of the stream: a read beat holds the port in the four cycles
      // after the read, and a stream beat then is lost
      port_busy = cyc - read_at >= 1 && cyc - read_at <= 4;
      if (txs_rd_valid) read_at = cyc;
      stream = stream_on && txs_ct_want;
      cut = 0;
      cut = lost_next;
      lost_next = 0;
      sfb_ct_valid <= 1'b0;
      if (ct != 0 && land_on && cyc >= land_t0 && (cyc - land_t0) % land_step == 0 &&
          (cyc - land_t0) / land_step < 4) begin
        int beat;
        beat = (cyc - land_t0) / land_step;
        if (beat == 0 && txs_ct_want && !stream_on && !port_busy) begin
          cut = CUT_OFFER;
          land_streamed = 1;
          sfb_ct_valid <= 1'b1;
          sfb_rd_idx   <= 2'd0;
          sfb_rd_data  <= BEAT_W'(32'h1);
        end else if (beat != 0 && stream && land_streamed) begin
          if (port_busy || beat == land_lost) begin
            lost_next = (beat == 3) ? CUT_LATE_LAST : CUT_LATE;
          end else begin
            sfb_ct_valid <= 1'b1;
            sfb_rd_idx   <= 2'(beat);
            sfb_rd_data  <= '0;
          end
        end
      end

      // decision of the landing flit: the streamed one is held out of its
      // queue when kept, any other kept flit joins its queue
      if (!stream) begin
        sfb_ct_decided <= 1'b0;
        sfb_ct_clean   <= 1'b0;
      end
      if (land_on && cyc == land_dec_at) begin
        bit kept;
        kept = land_kind != LAND_FAILED;
        if (stream && land_streamed) begin
          if (cut != 0) begin
            $display("FAIL two cut-through inputs in cycle %0d", cyc);
            $fatal(1, "trace");
          end
          cut = !kept ? CUT_DROP : ((land_kind == LAND_FIXED) ? CUT_FIXED : CUT_CLEAN);
          sfb_ct_decided <= 1'b1;
          sfb_ct_clean   <= kept && land_kind != LAND_FIXED;
          sfb_ct_entry   <= EW'(land_entry);
          held = kept;
          held_entry = land_entry;
        end else if (kept) begin
          queue.push_back(land_entry);
        end
        land_on = 0;
      end
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cyc, feedback, arrive, interval,
                lose, take, read, lrx_hold_valid, cut, settle);
      stream_on = (cut == CUT_OFFER) || stream;

      // stack queue and credit
      if (txs_q_pop) begin
        void'(queue.pop_front());
        queue_rejoin = 0;
      end
      normal_left = normal_seen && !(txs_q_pop && !rejoin_seen);
      if (held && !txs_ct_want) begin
        if (!txs_ct_good) begin
          queue.push_front(held_entry);
          queue_rejoin = 1;
        end
        held = 0;
      end
      if (ct == 0) begin
        if (queue.size() < 3 && below(100) < arrive_pct) begin
          queue.push_back(next_entry);
          next_entry = (next_entry + 1) % SFB_DEPTH;
        end
      end else if (!land_on && queue.size() + int'(held) < 3 && below(100) < arrive_pct) begin
        land_on = 1;
        land_streamed = 0;
        land_t0 = cyc + 1;
        land_step = (lanes == 8) ? 2 : 1;
        land_kind = (below(100) < ct_bad_pct) ? 1 + below(3) : LAND_CLEAN;
        land_lost = (below(100) < ct_lost_pct) ? 1 + below(3) : 0;
        land_entry = next_entry;
        next_entry = (next_entry + 1) % SFB_DEPTH;
        land_dec_at = land_t0 + 3 * land_step + 2;
        if (land_kind == LAND_FIXED) land_dec_at += 9;
        if (land_kind == LAND_SLOW) land_dec_at += 1 + below(6);
      end
      // the far receiver holds from the cycle after beat 0 is seen until the decision
      lrx_hold_valid <= land_on && cyc + 1 >= land_t0 + 2 && cyc + 1 <= land_dec_at;
      sfb_q_valid <= queue.size() > 0;
      sfb_q_head <= (queue.size() > 0) ? EW'(queue[0]) : '0;
      if (txs_push_valid) pushes++;
      lrx_cr_valid <= txs_push_valid;
      lrx_cr_count <= 8'(pushes + 100);

      // sfb read port: reads in odd cycles, beats 0 to 3 from two cycles later
      sfb_rd_ready <= (cyc + 1) % 2 == 1;
      sfb_rd_valid <= cyc + 1 - read_at >= 2 && cyc + 1 - read_at <= 5;
      if (cyc + 1 - read_at >= 2 && cyc + 1 - read_at <= 5) begin
        sfb_rd_idx  <= 2'(cyc + 1 - read_at - 2);
        sfb_rd_data <= '0;
      end

      // mrt_ftx takes a beat every cycle at 16 lanes and every other cycle at 8
      ftx_beat_ready  <= lanes == 16 || ((cyc + 1) % 2 == ready_odd);

      // ACK or NAK of a committed flit, or of the one before the oldest
      lrx_rxack_valid <= 1'b0;
      lrx_rxack_nak   <= 1'b0;
      if (rply_proto_err) begin
        $display("FAIL ACK outside the window at cycle %0d", cyc);
        $fatal(1, "trace");
      end
      if (below(100) < feedback_pct) begin
        logic [SEQ_W-1:0] oldest_next;
        oldest_next = u_rply.rply_oldest_next;
        committed = rx_expected - oldest_next;
        lrx_rxack_valid <= 1'b1;
        lrx_rxack_seq   <= oldest_next - 1'b1 + SEQ_W'(below(int'(committed) + 1));
        if (below(100) < nak_pct) lrx_rxack_nak <= 1'b1;
        oldest_then = oldest_next;
      end else begin
        oldest_then = u_rply.rply_oldest_next;
      end
      cyc++;
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("lanes=%d", lanes));
    void'($value$plusargs("ready_odd=%d", ready_odd));
    void'($value$plusargs("skip_interval=%d", skip_interval));
    void'($value$plusargs("arrive_pct=%d", arrive_pct));
    void'($value$plusargs("feedback_pct=%d", feedback_pct));
    void'($value$plusargs("nak_pct=%d", nak_pct));
    void'($value$plusargs("lose_pct=%d", lose_pct));
    void'($value$plusargs("ct=%d", ct));
    void'($value$plusargs("ct_bad_pct=%d", ct_bad_pct));
    void'($value$plusargs("ct_lost_pct=%d", ct_lost_pct));
    rng = seed * 32'h9E37_79B9 + 32'h1234_5678;
    fd = $fopen("trace.txt", "w");
    oldest_then = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (cyc < cycles) @(posedge clk);
    $fclose(fd);
    if (ct != 0 && (cut_good == 0 || cut_null == 0)) begin
      $display("FAIL %0d cut-through flits good and %0d nullified, both must occur", cut_good,
               cut_null);
      $fatal(1, "trace");
    end
    $display(
        "PASS trace of %0d cycles, %0d cut-through flits good and %0d nullified, %0d NAKs in the cycle that loads beat 3",
        cycles, cut_good, cut_null, naks_at_settle);
    $finish;
  end

endmodule
