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
  logic ftx_beat_ready = 1'b0;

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

  /* verilator lint_off PINCONNECTEMPTY */  // no cut-through here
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
      .lrx_ack_seq      (8'd0),
      .lrx_nak_req      (1'b0),
      .txs_nak_sent     (txs_nak_sent),
      .lrx_cr_valid     (lrx_cr_valid),
      .lrx_cr_stack     (2'd0),
      .lrx_cr_count     (lrx_cr_count),
      .lrx_rxack_valid  (lrx_rxack_valid),
      .lrx_rxack_nak    (lrx_rxack_nak),
      .lrx_timeout      (1'b0),
      .txs_cr_count     (8'd0),
      .cfg_ct_en        (1'b0),
      .trn_nbr_null_ok  (1'b0),
      .trn_far_width8   (1'b0),
      .lrx_hold_valid   (1'b0),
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
      .sfb_rd_data      ({BEAT_W{1'b0}}),
      .txs_ct_want      (),
      .txs_ct_good      (),
      .sfb_ct_valid     (1'b0),
      .sfb_ct_first     (1'b0),
      .sfb_ct_decided   (1'b0),
      .sfb_ct_clean     (1'b0),
      .sfb_ct_entry     ('0),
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

  // environment state
  int cyc = 0;
  int queued = 0;
  int head_entry = 0;
  int pops = 0;
  int read_at = -10;
  bit candidate_left = 0;
  logic [SEQ_W-1:0] rx_expected = '0;
  logic [SEQ_W-1:0] oldest_then;
  int fd;

  // One line per cycle: the model's inputs of the cycle, then what mrt_ftx took
  // (0 nothing, 1 skip set, 2 NOP, 3 new flit, 4 replay, 5 later beat) and which
  // read was issued (0 none, 1 new flit, 2 replay).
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
      bit arrive;
      bit interval;
      bit lose;
      logic [SEQ_W-1:0] acked;
      logic [SEQ_W-1:0] committed;

      acked = lrx_rxack_seq - oldest_then;
      feedback = lrx_rxack_valid ? 1 + int'(acked) + (lrx_rxack_nak ? 8 : 0) : 0;
      arrive = sfb_q_valid && !candidate_left;
      interval = ftx_beat_ready && txs_beat_kind == 2'd1 &&
          int'(u_txs.txs_skip_count_q) == skip_interval - 1;

      take = 0;
      lose = 0;
      if (ftx_beat_ready) begin
        if (txs_beat_kind == 2'd2) take = 1;
        else if (txs_beat_idx != 0) take = 5;
        else if (u_txs.txs_out_unit_q == 2'd0) take = 2;
        else take = (u_txs.txs_out_unit_q == 2'd1) ? 3 : 4;
      end
      if (take == 3 || take == 4) begin
        lose = below(100) < lose_pct;
        if (!lose && txs_beat_data[4+:SEQ_W] == rx_expected) rx_expected = rx_expected + 1'b1;
      end
      read = !txs_rd_valid ? 0 : (txs_replay_pop ? 2 : 1);
      if (txs_rd_valid) read_at = cyc;
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d", cyc, feedback, arrive, interval, lose, take,
                read);

      // stack queue and credit
      if (txs_q_pop) begin
        queued--;
        pops++;
        head_entry = (head_entry + 1) % SFB_DEPTH;
      end
      candidate_left = sfb_q_valid && !txs_q_pop;
      if (queued < 3 && below(100) < arrive_pct) queued++;
      sfb_q_valid <= queued > 0;
      sfb_q_head <= EW'(head_entry);
      lrx_cr_valid <= txs_q_pop;
      lrx_cr_count <= 8'(pops + 100);

      // sfb read port: reads in odd cycles, beats 0 to 3 from two cycles later
      sfb_rd_ready <= (cyc + 1) % 2 == 1;
      sfb_rd_valid <= cyc + 1 - read_at >= 2 && cyc + 1 - read_at <= 5;
      sfb_rd_idx <= 2'(cyc + 1 - read_at - 2);

      // mrt_ftx takes a beat every cycle at 16 lanes and every other cycle at 8
      ftx_beat_ready <= lanes == 16 || ((cyc + 1) % 2 == ready_odd);

      // ACK or NAK of a committed flit, or of the one before the oldest
      lrx_rxack_valid <= 1'b0;
      lrx_rxack_nak <= 1'b0;
      if (rply_proto_err) begin
        $display("FAIL ACK outside the window at cycle %0d", cyc);
        $fatal(1, "trace");
      end
      if (below(100) < feedback_pct) begin
        logic [SEQ_W-1:0] oldest_next;
        oldest_next = u_rply.rply_oldest_next;
        committed   = rx_expected - oldest_next;
        lrx_rxack_valid <= 1'b1;
        lrx_rxack_seq   <= oldest_next - 1'b1 + SEQ_W'(below(int'(committed) + 1));
        lrx_rxack_nak   <= below(100) < nak_pct;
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
    rng = seed * 32'h9E37_79B9 + 32'h1234_5678;
    fd = $fopen("trace.txt", "w");
    oldest_then = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (cyc < cycles) @(posedge clk);
    $fclose(fd);
    $display("PASS trace of %0d cycles", cycles);
    $finish;
  end

endmodule
