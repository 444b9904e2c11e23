// Ring invariants of mrt_rply: window limits, order of frees and replay heads against a shadow copy.
module mrt_rply_chk #(
    parameter int RPLY_DEPTH = 64,
    parameter int EW = 6,
    parameter int PTR_W = 6
) (
    input logic             clk,
    input logic             rst_n,
    input logic             txs_push_valid,
    input logic [   EW-1:0] txs_push_entry,
    input logic [      7:0] rply_next_seq,
    input logic [      7:0] rply_oldest_q,
    input logic [      7:0] rply_send_seq_q,
    input logic [  PTR_W:0] rply_held_q,
    input logic [PTR_W-1:0] rply_ack_ptr,
    input logic [PTR_W-1:0] rply_free_ptr,
    input logic             rply_full,
    input logic             rply_replay_valid,
    input logic [   EW-1:0] rply_replay_entry,
    input logic [      7:0] rply_replay_seq,
    input logic             txs_replay_pop,
    input logic             rply_replay_start,
    input logic             rply_free_valid,
    input logic [   EW-1:0] rply_free_entry,
    input logic             rply_clear,
    input logic             rply_flush
);

  logic [7:0] chk_unacked;
  int chk_waiting;

  assign chk_unacked = rply_next_seq - rply_oldest_q;
  assign chk_waiting = (int'(rply_ack_ptr) - int'(rply_free_ptr) + RPLY_DEPTH) % RPLY_DEPTH;

  // window and occupancy
  a_unacked_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_unacked <= 127 && int'(chk_unacked) <= RPLY_DEPTH)
  else $error("mrt_rply: %0d flits unacknowledged", chk_unacked);

  a_held_covers_unacked :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(rply_held_q) <= RPLY_DEPTH && int'(rply_held_q) >= int'(chk_unacked));

  // only acknowledged descriptors wait between the free and ack pointers
  a_free_only_acked :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(rply_held_q) == RPLY_DEPTH || chk_waiting == int'(rply_held_q) - int'(chk_unacked))
  else $error("mrt_rply: free pointer passes the acknowledged part");

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) txs_push_valid |-> !rply_full)
  else $error("mrt_rply: push while full");

  a_push_not_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) txs_push_valid |-> !rply_replay_valid)
  else $error("mrt_rply: new flit pushed while a replay is pending");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) txs_replay_pop |-> rply_replay_valid);

  a_send_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      8'(rply_send_seq_q - rply_oldest_q) <= chk_unacked);

  a_replay_start_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      rply_replay_start |-> rply_replay_valid && rply_replay_seq == rply_oldest_q)
  else $error("mrt_rply: replay does not start at the oldest unacknowledged flit");

  // shadow of every push, in push order
  logic [EW-1:0] chk_shadow[256];
  logic [7:0] chk_pushed;
  logic [7:0] chk_freed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pushed <= '0;
      chk_freed  <= '0;
    end else begin
      if (txs_push_valid) begin
        chk_shadow[chk_pushed] <= txs_push_entry;
        chk_pushed <= chk_pushed + 8'd1;
      end
      if (rply_free_valid) chk_freed <= chk_freed + 8'd1;
    end
  end

  // Free bound: the descriptors an ACK covers leave one per cycle behind those
  // already waiting, so the last is freed at most RPLY_DEPTH + 1 cycles after
  // the ACK. Targets are counted in pushes acknowledged or wiped, and start
  // the cycle after the ACK, when the window registers show it.
  logic [7:0] chk_acked;
  logic [7:0] chk_acked_prev;
  logic [7:0] free_target[$];
  int unsigned free_start[$];
  int unsigned clock_count;
  logic free_due;

  assign chk_acked = chk_pushed - chk_unacked;
  assign free_due  = free_target.size() != 0 && 8'(free_target[0] - chk_freed) != 8'd0 &&
      8'(free_target[0] - chk_freed) < 8'd128;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_acked_prev <= '0;
      clock_count <= 0;
      free_target.delete();
      free_start.delete();
    end else begin
      clock_count <= clock_count + 1;
      chk_acked_prev <= chk_acked;
      if (free_target.size() != 0 && !free_due) begin
        void'(free_target.pop_front());
        void'(free_start.pop_front());
      end
      if (chk_acked != chk_acked_prev) begin
        free_target.push_back(chk_acked);
        free_start.push_back(clock_count);
      end
    end
  end

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_due |-> clock_count - free_start[0] <= RPLY_DEPTH)
  else $error("mrt_rply: acknowledged descriptors not freed %0d cycles after the ACK", RPLY_DEPTH + 1);

  a_free_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rply_free_valid |-> rply_free_entry == chk_shadow[chk_freed])
  else $error("mrt_rply: entry %0d freed out of order", rply_free_entry);

  a_replay_head :
  assert property (@(posedge clk) disable iff (!rst_n || rply_clear || rply_flush)
      rply_replay_valid |-> rply_replay_seq == rply_send_seq_q &&
          rply_replay_entry == chk_shadow[8'(chk_pushed - (rply_next_seq - rply_replay_seq))])
  else
    $error(
        "mrt_rply: replay head %0d is not the descriptor of seq %0d",
        rply_replay_entry,
        rply_replay_seq
    );

  // cover points

  // Pulses that are not on the port list above are read from the bound unit.
  logic cov_nak_rcvd;
  logic cov_proto_err;
  logic cov_window_wraps;
  logic cov_nak_in_replay;

  assign cov_nak_rcvd = mrt_rply.rply_nak_rcvd;
  assign cov_proto_err = mrt_rply.rply_proto_err;
  assign cov_window_wraps = rply_oldest_q > 8'(rply_next_seq - 8'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cov_nak_in_replay <= 1'b0;
    else cov_nak_in_replay <= cov_nak_rcvd && rply_replay_valid;
  end

  // a NAK taken during a replay, after which the flits to send again run from
  // 255 across to 0
  cp_nak_replay_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) cov_nak_in_replay && cov_window_wraps);

  cp_err_ack_window :
  cover property (@(posedge clk) disable iff (!rst_n) cov_proto_err);

  // parameter ends, each with a flit pushed
  cp_param_rply_32 :
  cover property (@(posedge clk) disable iff (!rst_n) RPLY_DEPTH == 32 && txs_push_valid);

  cp_param_rply_128 :
  cover property (@(posedge clk) disable iff (!rst_n) RPLY_DEPTH == 128 && txs_push_valid);

endmodule

bind mrt_rply mrt_rply_chk #(
    .RPLY_DEPTH(RPLY_DEPTH),
    .EW        (EW),
    .PTR_W     (PTR_W)
) u_mrt_rply_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .txs_push_valid   (txs_push_valid),
    .txs_push_entry   (txs_push_entry),
    .rply_next_seq    (rply_next_seq),
    .rply_oldest_q    (rply_oldest_q),
    .rply_send_seq_q  (rply_send_seq_q),
    .rply_held_q      (rply_held_q),
    .rply_ack_ptr     (rply_ack_ptr),
    .rply_free_ptr    (rply_free_ptr),
    .rply_full        (rply_full),
    .rply_replay_valid(rply_replay_valid),
    .rply_replay_entry(rply_replay_entry),
    .rply_replay_seq  (rply_replay_seq),
    .txs_replay_pop   (txs_replay_pop),
    .rply_replay_start(rply_replay_start),
    .rply_free_valid  (rply_free_valid),
    .rply_free_entry  (rply_free_entry),
    .rply_clear       (rply_clear),
    .rply_flush       (rply_flush)
);
