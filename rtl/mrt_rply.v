// Replay ring of one transmit port. Each payload flit mrt_txs sends for the
// first time is pushed as a descriptor {entry, stack, seq} at the write
// pointer. Acknowledged descriptors leave at the free pointer, one per cycle,
// back to the sfb. A NAK or a replay timeout moves the send pointer back to
// the oldest unacknowledged descriptor, and mrt_txs then pops the replay head
// until it reaches the newest one. Positions are ring pointers of their own,
// so the depth need not divide the sequence space.
module mrt_rply (
    clk,
    rst_n,
    txs_push_valid,
    txs_push_entry,
    txs_push_stack,
    rply_next_seq,
    rply_full,
    rply_replay_valid,
    rply_replay_entry,
    rply_replay_stack,
    rply_replay_seq,
    txs_replay_pop,
    txs_rewind,
    rply_replay_start,
    rply_free_valid,
    rply_free_entry,
    lrx_rxack_valid,
    lrx_rxack_seq,
    lrx_rxack_nak,
    lrx_timeout,
    rply_outstanding,
    rply_progress,
    rply_clear,
    rply_flush,
    rply_dropped,
    rply_nak_rcvd,
    rply_proto_err,
    rply_empty,
    rply_oldest_entry,
    rply_oldest_seq
);

  parameter RPLY_DEPTH = 64;
  parameter SFB_DEPTH = 64;

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Every sequence limit follows from SEQ_W, 127 unacknowledged at 8 bits and
  // 3 at the 3 bits of the proofs.
  parameter SEQ_W = MRT_SEQ_W;

  localparam EW = $clog2(SFB_DEPTH);
  localparam PTR_W = $clog2(RPLY_DEPTH);
  localparam CNT_W = PTR_W + 1;
  localparam SW = SEQ_W;
  localparam [31:0] DEPTH_VALUE = RPLY_DEPTH;
  localparam [31:0] LAST_VALUE = RPLY_DEPTH - 1;
  localparam [31:0] MAX_UNACKED_VALUE = (1 << (SW - 1)) - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_VALUE[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [CNT_W-1:0] CNT_FULL = DEPTH_VALUE[CNT_W-1:0];
  localparam [SW-1:0] SEQ_ONE = 1;
  localparam [SW-1:0] SEQ_MAX_UNACKED = MAX_UNACKED_VALUE[SW-1:0];
  localparam [PTR_W:0] SUM_DEPTH = DEPTH_VALUE[PTR_W:0];

  input wire clk;
  input wire rst_n;

  // pushes and replay head, mrt_txs
  input wire txs_push_valid;
  input wire [EW-1:0] txs_push_entry;
  input wire [MRT_STACK_W-1:0] txs_push_stack;
  output reg [SW-1:0] rply_next_seq;
  output reg rply_full;
  output reg rply_replay_valid;
  output reg [EW-1:0] rply_replay_entry;
  output reg [MRT_STACK_W-1:0] rply_replay_stack;
  output reg [SW-1:0] rply_replay_seq;
  input wire txs_replay_pop;
  input wire txs_rewind;
  output reg rply_replay_start;

  // entry freeing, sfb
  output reg rply_free_valid;
  output reg [EW-1:0] rply_free_entry;

  // acknowledgments and timer, mrt_lrx
  input wire lrx_rxack_valid;
  input wire [SW-1:0] lrx_rxack_seq;
  input wire lrx_rxack_nak;
  input wire lrx_timeout;
  output reg rply_outstanding;
  output reg rply_progress;

  // link state and events
  input wire rply_clear;
  input wire rply_flush;
  output reg rply_dropped;
  output reg rply_nak_rcvd;
  output reg rply_proto_err;
  output reg rply_empty;
  output wire [EW-1:0] rply_oldest_entry;
  output wire [SW-1:0] rply_oldest_seq;

  // sequence distance as a ring count
  // The distance is zero-extended first, because SEQ_W can be narrower than
  // the count when the proofs run a deep ring with short sequence numbers.
  function [CNT_W-1:0] seq_count;
    input [SW-1:0] distance;
    /* verilator lint_off UNUSEDSIGNAL */  // the top bits are padding
    reg [SW+CNT_W-1:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      wide = {{CNT_W{1'b0}}, distance};
      seq_count = wide[CNT_W-1:0];
    end
  endfunction

  // ring step and advance by a count of at most RPLY_DEPTH
  function [PTR_W-1:0] ptr_step;
    input [PTR_W-1:0] ptr;
    begin
      ptr_step = (ptr == PTR_LAST) ? {PTR_W{1'b0}} : ptr + PTR_ONE;
    end
  endfunction

  function [PTR_W-1:0] ptr_advance;
    input [PTR_W-1:0] ptr;
    input [PTR_W:0] count;
    reg [PTR_W:0] sum;
    begin
      sum = {1'b0, ptr} + count;
      if (sum >= SUM_DEPTH) begin
        sum = sum - SUM_DEPTH;
      end
      ptr_advance = sum[PTR_W-1:0];
    end
  endfunction

  // descriptor storage
  reg [EW-1:0] rply_entry_mem[0:RPLY_DEPTH-1];
  reg [MRT_STACK_W-1:0] rply_stack_mem[0:RPLY_DEPTH-1];
  reg [SW-1:0] rply_seq_mem[0:RPLY_DEPTH-1];

  // pointers and counts
  reg [PTR_W-1:0] rply_wr_ptr;
  reg [PTR_W-1:0] rply_ack_ptr;
  reg [PTR_W-1:0] rply_send_ptr;
  reg [PTR_W-1:0] rply_free_ptr;
  reg [SW-1:0] rply_oldest_q;
  reg [SW-1:0] rply_send_seq_q;
  reg [CNT_W-1:0] rply_held_q;
  reg rply_dropping_q;
  reg [CNT_W-1:0] rply_keep_left_q;

  wire [SW-1:0] rply_unacked;
  wire rply_replay_now;

  assign rply_unacked = rply_next_seq - rply_oldest_q;
  assign rply_replay_now = rply_send_seq_q != rply_next_seq;

  // acknowledgment window [oldest-1, next-1]
  wire rply_wipe;
  wire [SW-1:0] rply_ack_count;
  wire rply_ack_in_window;
  wire rply_ack_take;
  wire rply_nak_take;
  wire rply_timeout_take;
  wire rply_rewind;

  assign rply_wipe = rply_clear | rply_flush;
  assign rply_ack_count = lrx_rxack_seq + SEQ_ONE - rply_oldest_q;
  assign rply_ack_in_window = rply_ack_count <= rply_unacked;
  assign rply_ack_take = lrx_rxack_valid & rply_ack_in_window & ~rply_wipe;
  assign rply_nak_take = rply_ack_take & lrx_rxack_nak;
  assign rply_timeout_take = lrx_timeout & ~rply_wipe;
  assign rply_rewind = rply_nak_take | rply_timeout_take | (txs_rewind & ~rply_wipe);

  // push and replay pop
  wire rply_push;
  wire rply_pop;

  assign rply_push = txs_push_valid;
  assign rply_pop  = txs_replay_pop & rply_replay_now;

  // next state
  wire [PTR_W-1:0] rply_wr_ptr_next;
  wire [SW-1:0] rply_next_seq_next;
  wire [PTR_W-1:0] rply_ack_ptr_next;
  wire [SW-1:0] rply_oldest_next;
  reg [PTR_W-1:0] rply_send_ptr_next;
  reg [SW-1:0] rply_send_seq_next;
  wire [SW-1:0] rply_sent_after_pop;
  wire rply_send_behind;
  wire rply_free_now;
  wire [CNT_W-1:0] rply_held_next;

  assign rply_wr_ptr_next = rply_push ? ptr_step(rply_wr_ptr) : rply_wr_ptr;
  assign rply_next_seq_next = rply_wipe ? {SW{1'b0}} :
      (rply_push ? rply_next_seq + SEQ_ONE : rply_next_seq);
  assign rply_ack_ptr_next = rply_wipe ? rply_wr_ptr_next : (rply_ack_take ? ptr_advance(
      rply_ack_ptr, seq_count(rply_ack_count)
  ) : rply_ack_ptr);
  assign rply_oldest_next = rply_wipe ? {SW{1'b0}} :
      (rply_ack_take ? lrx_rxack_seq + SEQ_ONE : rply_oldest_q);

  // An ACK that passes the send pointer pulls it up to the oldest
  // unacknowledged descriptor, so no freed entry is read for a replay.
  assign rply_sent_after_pop = rply_send_seq_q + {{(SW - 1) {1'b0}}, rply_pop} - rply_oldest_q;
  assign rply_send_behind = rply_ack_take & (rply_ack_count > rply_sent_after_pop);

  always @(*) begin
    if (rply_wipe) begin
      rply_send_ptr_next = rply_wr_ptr_next;
      rply_send_seq_next = {SW{1'b0}};
    end else if (rply_rewind | rply_send_behind) begin
      rply_send_ptr_next = rply_ack_ptr_next;
      rply_send_seq_next = rply_oldest_next;
    end else if (rply_pop) begin
      rply_send_ptr_next = ptr_step(rply_send_ptr);
      rply_send_seq_next = rply_send_seq_q + SEQ_ONE;
    end else if (rply_push & ~rply_replay_now) begin
      rply_send_ptr_next = rply_wr_ptr_next;
      rply_send_seq_next = rply_next_seq_next;
    end else begin
      rply_send_ptr_next = rply_send_ptr;
      rply_send_seq_next = rply_send_seq_q;
    end
  end

  // Held minus unacknowledged, not the pointer gap: an ACK of a full ring
  // moves the ack pointer all the way round onto the free pointer.
  wire [CNT_W-1:0] rply_acked_waiting;

  assign rply_acked_waiting = rply_held_q - seq_count(rply_unacked);
  assign rply_free_now = rply_acked_waiting != {CNT_W{1'b0}};
  assign rply_held_next = rply_held_q + (rply_push ? CNT_ONE : {CNT_W{1'b0}}) -
      (rply_free_now ? CNT_ONE : {CNT_W{1'b0}});

  // descriptors
  always @(posedge clk) begin
    if (rply_push) begin
      rply_entry_mem[rply_wr_ptr] <= txs_push_entry;
      rply_stack_mem[rply_wr_ptr] <= txs_push_stack;
      rply_seq_mem[rply_wr_ptr]   <= rply_next_seq;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rply_wr_ptr     <= {PTR_W{1'b0}};
      rply_ack_ptr    <= {PTR_W{1'b0}};
      rply_send_ptr   <= {PTR_W{1'b0}};
      rply_free_ptr   <= {PTR_W{1'b0}};
      rply_next_seq   <= {SW{1'b0}};
      rply_oldest_q   <= {SW{1'b0}};
      rply_send_seq_q <= {SW{1'b0}};
      rply_held_q     <= {CNT_W{1'b0}};
    end else begin
      rply_wr_ptr     <= rply_wr_ptr_next;
      rply_ack_ptr    <= rply_ack_ptr_next;
      rply_send_ptr   <= rply_send_ptr_next;
      rply_next_seq   <= rply_next_seq_next;
      rply_oldest_q   <= rply_oldest_next;
      rply_send_seq_q <= rply_send_seq_next;
      rply_held_q     <= rply_held_next;
      if (rply_free_now) begin
        rply_free_ptr <= ptr_step(rply_free_ptr);
      end
    end
  end

  // flush drain: descriptors acknowledged before the flush are freed as
  // usual, the rest are dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rply_dropping_q  <= 1'b0;
      rply_keep_left_q <= {CNT_W{1'b0}};
    end else if (rply_flush & ~rply_dropping_q) begin
      rply_dropping_q  <= 1'b1;
      rply_keep_left_q <= rply_acked_waiting - (rply_free_now ? CNT_ONE : {CNT_W{1'b0}});
    end else if (rply_dropping_q) begin
      if (rply_free_now & (rply_keep_left_q != {CNT_W{1'b0}})) begin
        rply_keep_left_q <= rply_keep_left_q - CNT_ONE;
      end
      if (rply_held_next == {CNT_W{1'b0}}) begin
        rply_dropping_q <= 1'b0;
      end
    end
  end

  // replay head, read ahead from the next send position
  wire rply_head_is_push;

  assign rply_head_is_push = rply_push & (rply_send_ptr_next == rply_wr_ptr);

  always @(posedge clk) begin
    if (rply_head_is_push) begin
      rply_replay_entry <= txs_push_entry;
      rply_replay_stack <= txs_push_stack;
      rply_replay_seq   <= rply_next_seq;
    end else begin
      rply_replay_entry <= rply_entry_mem[rply_send_ptr_next];
      rply_replay_stack <= rply_stack_mem[rply_send_ptr_next];
      rply_replay_seq   <= rply_seq_mem[rply_send_ptr_next];
    end
  end

  always @(posedge clk) begin
    rply_free_entry <= rply_entry_mem[rply_free_ptr];
  end

  assign rply_oldest_entry = rply_entry_mem[rply_ack_ptr];
  assign rply_oldest_seq   = rply_oldest_q;

  // status and events
  wire [SW-1:0] rply_unacked_next;

  assign rply_unacked_next = rply_next_seq_next - rply_oldest_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rply_full         <= 1'b0;
      rply_replay_valid <= 1'b0;
      rply_replay_start <= 1'b0;
      rply_free_valid   <= 1'b0;
      rply_outstanding  <= 1'b0;
      rply_progress     <= 1'b0;
      rply_dropped      <= 1'b0;
      rply_nak_rcvd     <= 1'b0;
      rply_proto_err    <= 1'b0;
      rply_empty        <= 1'b1;
    end else begin
      rply_full <= (rply_held_next == CNT_FULL) | (rply_unacked_next == SEQ_MAX_UNACKED) |
          rply_dropping_q | (rply_flush & ~rply_dropping_q);
      rply_replay_valid <= rply_send_seq_next != rply_next_seq_next;
      rply_replay_start <= (rply_nak_take | rply_timeout_take) &
          (rply_oldest_next != rply_next_seq_next);
      rply_free_valid <= rply_free_now;
      rply_outstanding <= rply_unacked_next != {SW{1'b0}};
      rply_progress <= rply_ack_take & (rply_ack_count != {SW{1'b0}});
      rply_dropped <= rply_free_now & rply_dropping_q & (rply_keep_left_q == {CNT_W{1'b0}});
      rply_nak_rcvd <= rply_nak_take;
      rply_proto_err <= lrx_rxack_valid & ~rply_ack_in_window & ~rply_wipe;
      rply_empty <= rply_held_next == {CNT_W{1'b0}};
    end
  end

endmodule
