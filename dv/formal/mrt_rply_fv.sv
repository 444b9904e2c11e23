// Formal harness for mrt_rply at a small RPLY_DEPTH that is not a power of two.
//
// The pushed entry is the push count modulo 2^EW, more than the depth, so the
// descriptors in the ring are distinct and a lost, doubled or reordered descriptor shows up
// as a wrong entry. The harness keeps its own model of the window and of the
// send position, written from the protocol rules, and checks the ring against
// it every cycle.
module mrt_rply_fv #(
    parameter RPLY_DEPTH = 5,
    parameter SFB_DEPTH  = 8,
    parameter SEQ_W      = 8
) (
    input wire       clk,
    input wire       push_req,
    input wire       pop_req,
    input wire       ack_valid,
    input wire [SEQ_W-1:0] ack_seq,
    input wire       ack_nak,
    input wire       timeout,
    input wire       rewind,
    input wire       clear,
    input wire       flush,
    input wire       pick
);

  localparam EW = $clog2(SFB_DEPTH);
  localparam [7:0] DEPTH8 = RPLY_DEPTH;
  localparam [EW-1:0] DEPTH_EW = RPLY_DEPTH;
  localparam SW = SEQ_W;
  localparam [7:0] MAX_UNACKED8 = (1 << (SW - 1)) - 1;
  localparam [7:0] WINDOW8 = (DEPTH8 < MAX_UNACKED8) ? DEPTH8 : MAX_UNACKED8;
  localparam [SW-1:0] SEQ_ZERO = {SW{1'b0}};
  localparam [SW-1:0] SEQ_ONE = 1;

  /* verilator lint_off PROCASSINIT */  // the harness starts from its initial values
  // reset for the first two steps
  /* verilator lint_off SYNCASYNCNET */  // the reset is decoded from a step counter
  reg [1:0] fv_reset_count = 2'd0;
  /* verilator lint_on SYNCASYNCNET */
  wire rst_n = fv_reset_count == 2'd3;

  always @(posedge clk) begin
    if (!rst_n) fv_reset_count <= fv_reset_count + 2'd1;
  end

  // the scheduler's side: push only when allowed, pop only a valid head
  wire rply_full;
  wire rply_replay_valid;
  wire [SW-1:0] rply_next_seq;
  wire [EW-1:0] rply_replay_entry;
  wire [1:0] rply_replay_stack;
  wire [SW-1:0] rply_replay_seq;
  wire rply_replay_start;
  wire rply_free_valid;
  wire [EW-1:0] rply_free_entry;
  wire rply_outstanding;
  wire rply_progress;
  wire rply_dropped;
  wire rply_nak_rcvd;
  wire rply_proto_err;
  wire rply_empty;
  wire [EW-1:0] rply_oldest_entry;
  wire [SW-1:0] rply_oldest_seq;

  reg [EW-1:0] fv_pushed = {EW{1'b0}};
  reg [EW-1:0] fv_freed = {EW{1'b0}};
  wire push = push_req & ~rply_full & ~rply_replay_valid & rst_n;
  wire pop = pop_req & rply_replay_valid & ~push_req & rst_n;

  mrt_rply #(
      .RPLY_DEPTH(RPLY_DEPTH),
      .SFB_DEPTH (SFB_DEPTH),
      .SEQ_W     (SEQ_W)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .txs_push_valid   (push),
      .txs_push_entry   (fv_pushed),
      .txs_push_stack   (fv_pushed[1:0]),
      .rply_next_seq    (rply_next_seq),
      .rply_full        (rply_full),
      .rply_replay_valid(rply_replay_valid),
      .rply_replay_entry(rply_replay_entry),
      .rply_replay_stack(rply_replay_stack),
      .rply_replay_seq  (rply_replay_seq),
      .txs_replay_pop   (pop),
      .txs_rewind       (rewind & rst_n),
      .rply_replay_start(rply_replay_start),
      .rply_free_valid  (rply_free_valid),
      .rply_free_entry  (rply_free_entry),
      .lrx_rxack_valid  (ack_valid & rst_n),
      .lrx_rxack_seq    (ack_seq),
      .lrx_rxack_nak    (ack_nak),
      .lrx_timeout      (timeout & rst_n),
      .rply_outstanding (rply_outstanding),
      .rply_progress    (rply_progress),
      .rply_clear       (clear & rst_n),
      .rply_flush       (flush & rst_n),
      .rply_dropped     (rply_dropped),
      .rply_nak_rcvd    (rply_nak_rcvd),
      .rply_proto_err   (rply_proto_err),
      .rply_empty       (rply_empty),
      .rply_oldest_entry(rply_oldest_entry),
      .rply_oldest_seq  (rply_oldest_seq)
  );

  // reference model: sequence numbers and push indices of the window
  reg [SW-1:0] fv_next = SEQ_ZERO;
  reg [SW-1:0] fv_oldest = SEQ_ZERO;
  reg [SW-1:0] fv_send = SEQ_ZERO;
  reg [EW-1:0] fv_acked_index = {EW{1'b0}};
  reg fv_started = 1'b0;
  reg [SW-1:0] fv_start_seq = SEQ_ZERO;
  reg fv_progress = 1'b0;
  reg fv_nak_seen = 1'b0;
  reg fv_proto_err = 1'b0;
  /* verilator lint_on PROCASSINIT */

  wire wipe = (clear | flush) & rst_n;
  wire [SW-1:0] fv_unacked_seq = fv_next - fv_oldest;
  wire [SW-1:0] fv_count_seq = ack_seq + SEQ_ONE - fv_oldest;
  wire [7:0] fv_unacked = 8'(fv_unacked_seq);
  wire [7:0] fv_count = 8'(fv_count_seq);
  wire fv_in_window = fv_count <= fv_unacked;
  wire fv_ack = ack_valid & rst_n & ~wipe & fv_in_window;
  wire fv_nak = fv_ack & ack_nak;
  wire [SW-1:0] fv_oldest_after = fv_ack ? ack_seq + SEQ_ONE : fv_oldest;
  wire [SW-1:0] fv_next_after = push ? fv_next + SEQ_ONE : fv_next;
  wire [SW-1:0] fv_sent_after_pop_seq = fv_send + SW'(pop) - fv_oldest;
  wire [7:0] fv_sent_after_pop = 8'(fv_sent_after_pop_seq);
  wire fv_restart = fv_nak | ((timeout | rewind) & rst_n & ~wipe);

  always @(posedge clk) begin
    if (rst_n) begin
      if (push) fv_pushed <= fv_pushed + 1'b1;
      if (rply_free_valid) fv_freed <= fv_freed + 1'b1;
      fv_started   <= (fv_nak | (timeout & ~wipe)) & (fv_oldest_after != fv_next_after);
      fv_start_seq <= fv_oldest_after;
      fv_progress  <= fv_ack & (fv_count != 8'd0);
      fv_nak_seen  <= fv_nak;
      fv_proto_err <= ack_valid & ~wipe & ~fv_in_window;
      if (wipe) begin
        fv_next <= SEQ_ZERO;
        fv_oldest <= SEQ_ZERO;
        fv_send <= SEQ_ZERO;
        fv_acked_index <= fv_pushed + {{(EW - 1) {1'b0}}, push};
      end else begin
        fv_next   <= fv_next_after;
        fv_oldest <= fv_oldest_after;
        if (fv_ack) fv_acked_index <= fv_acked_index + fv_count[EW-1:0];
        if (fv_restart || (fv_ack && fv_count > fv_sent_after_pop)) begin
          fv_send <= fv_oldest_after;
        end else if (pop) begin
          fv_send <= fv_send + SEQ_ONE;
        end else if (push && fv_send == fv_next) begin
          fv_send <= fv_next_after;
        end
      end
    end
  end

  // Free bound: one ACK picked freely, and the cycles since it while any
  // descriptor it covers is still to be freed. The age starts at 0 in the
  // cycle after the ACK, so the last free may come at age RPLY_DEPTH, which
  // is RPLY_DEPTH + 1 cycles after the ACK.
  wire [EW-1:0] fv_acked_next = wipe ? fv_pushed + {{(EW - 1) {1'b0}}, push} :
      (fv_ack ? fv_acked_index + fv_count[EW-1:0] : fv_acked_index);
  reg fv_track = 1'b0;
  reg [EW-1:0] fv_track_target = {EW{1'b0}};
  reg [7:0] fv_track_age = 8'd0;
  wire [EW-1:0] fv_track_left_ew = fv_track_target - fv_freed;
  wire [7:0] fv_track_left = 8'(fv_track_left_ew);
  wire fv_track_due = fv_track && fv_track_left != 8'd0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!fv_track_due && pick && fv_acked_next != fv_acked_index) begin
        fv_track        <= 1'b1;
        fv_track_target <= fv_acked_next;
        fv_track_age    <= 8'd0;
      end else if (fv_track_due) begin
        fv_track_age <= fv_track_age + 8'd1;
      end else begin
        fv_track <= 1'b0;
      end
    end
  end

  wire [EW-1:0] fv_pushed_held = fv_pushed - fv_freed;
  wire [EW-1:0] fv_acked_held = fv_acked_index - fv_freed;

  // the entry pushed with sequence number s
  wire [SW-1:0] fv_back_seq = fv_next - rply_replay_seq;
  wire [EW-1:0] fv_back = EW'(fv_back_seq);
  wire [EW-1:0] fv_head_index = fv_pushed - fv_back;

  always @(*) begin
    if (rst_n) begin
      // window
      assert (rply_next_seq == fv_next);
      assert (rply_oldest_seq == fv_oldest);
      assert (fv_unacked <= WINDOW8);
      assert (rply_outstanding == (fv_unacked != 8'd0));
      // replay head: exactly the descriptors after the last restart point, in order
      assert (rply_replay_valid == (fv_send != fv_next));
      if (rply_replay_valid) begin
        assert (rply_replay_seq == fv_send);
        assert (rply_replay_entry == fv_head_index);
        assert (rply_replay_stack == fv_head_index[1:0]);
      end
      if (fv_started) begin
        assert (rply_replay_start && rply_replay_seq == fv_start_seq);
      end else begin
        assert (!rply_replay_start);
      end
      // events
      assert (rply_progress == fv_progress);
      assert (rply_nak_rcvd == fv_nak_seen);
      assert (rply_proto_err == fv_proto_err);
      assert (!rply_dropped || rply_free_valid);
      assert (rply_empty == (fv_pushed_held == {{(EW - 1) {1'b0}}, rply_free_valid}));
      if (fv_unacked != 8'd0) begin
        assert (rply_oldest_entry == fv_acked_index);
      end
      // frees: in push order, and only for acknowledged descriptors
      if (rply_free_valid) begin
        assert (rply_free_entry == fv_freed);
        assert (fv_acked_index != fv_freed);
      end
      assert (fv_pushed_held <= DEPTH_EW);
      // every descriptor of the picked ACK freed within RPLY_DEPTH + 1 cycles
      if (fv_track_due) begin
        assert (fv_track_age <= DEPTH8);
      end
      assert (fv_acked_held <= fv_pushed_held);
      // reachable: a full window and a replay, both across the wrap
      cover (fv_unacked == MAX_UNACKED8 && fv_oldest > fv_next);
      cover (rply_replay_start && fv_start_seq > rply_next_seq && rply_replay_seq == fv_start_seq);
      // The last free of an ACK RPLY_DEPTH - 1 cycles after it. The full
      // bound needs a ring of unacknowledged flits, which 3-bit numbers forbid.
      cover (fv_track_due && fv_track_age == DEPTH8 - 8'd2 && fv_track_left == 8'd1 && rply_free_valid);
    end
  end

  // Induction invariants: the ring pointers, counts and stored descriptors
  // against the model. The free pointer runs one ahead of fv_freed while a
  // free is on the output.
  localparam PTR_W = $clog2(RPLY_DEPTH);

  function automatic [PTR_W-1:0] ring(input [PTR_W-1:0] base, input [7:0] offset);
    ring = PTR_W'((8'(base) + offset) % DEPTH8);
  endfunction

  wire [EW-1:0] fv_free_base = fv_freed + {{(EW - 1) {1'b0}}, rply_free_valid};
  wire [7:0] fv_held = 8'(EW'(fv_pushed - fv_free_base));
  wire [7:0] fv_waiting = fv_held - fv_unacked;
  wire [7:0] fv_sent = 8'(SW'(fv_send - fv_oldest));

  always @(*) begin
    if (rst_n) begin
      assert (8'(u_dut.rply_held_q) == fv_held);
      assert (fv_held <= DEPTH8 && fv_unacked <= fv_held && fv_sent <= fv_unacked);
      assert (fv_acked_index == fv_free_base + EW'(fv_waiting));
      assert (u_dut.rply_wr_ptr == ring(u_dut.rply_free_ptr, fv_held));
      assert (u_dut.rply_ack_ptr == ring(u_dut.rply_free_ptr, fv_waiting));
      assert (u_dut.rply_send_ptr == ring(u_dut.rply_ack_ptr, fv_sent));
      assert (u_dut.rply_send_seq_q == fv_send);
      assert (u_dut.rply_free_ptr < DEPTH8);
      assert (rply_empty == (fv_held == 8'd0));
      assert (!((fv_held == DEPTH8) || (fv_unacked == MAX_UNACKED8) || u_dut.rply_dropping_q) || rply_full);
      assert (!u_dut.rply_dropping_q || 8'(u_dut.rply_keep_left_q) <= fv_held);
      // the picked ACK's descriptors are acknowledged ones, freed one per cycle
      if (fv_track_due) begin
        assert (fv_track_left <= 8'(EW'(fv_acked_index - fv_freed)));
        assert (fv_track_age + fv_track_left <= DEPTH8 + 8'(rply_free_valid));
      end
      for (int k = 0; k < RPLY_DEPTH; k++) begin
        if (8'(k) < fv_held) begin
          assert (u_dut.rply_entry_mem[ring(u_dut.rply_free_ptr, 8'(k))] == fv_free_base + EW'(k));
          assert (u_dut.rply_stack_mem[ring(u_dut.rply_free_ptr, 8'(k))] == 2'(fv_free_base + EW'(k)));
        end
        // a wipe leaves freed-to-be descriptors with stale numbers
        if (8'(k) >= fv_waiting && 8'(k) < fv_held) begin
          assert (u_dut.rply_seq_mem[ring(u_dut.rply_free_ptr, 8'(k))] == fv_oldest - SW'(fv_waiting) + SW'(k));
        end
      end
    end
  end

endmodule
