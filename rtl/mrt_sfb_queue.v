// Entry bookkeeping of the store-and-forward buffer: the free list, one
// linked-list order queue per stack and the owner stack of every entry.
// A kept commit takes the free-list head and appends it to its stack queue.
// Freed entries go back to the tail of the free list, one per cycle, either
// from mrt_rply or from the flush drain. At a flush each queue notes how many
// flits it holds, and the drain pops exactly that many heads in idle cycles,
// so flits committed later stay queued behind them. A commit can be held out
// of its queue (a flit being cut through) and later pushed at the head of its
// queue. A front push in a flush cycle is dropped like the flits queued then.
module mrt_sfb_queue #(
    parameter NUM_STACKS = 4,
    parameter SFB_DEPTH = 64,
    parameter ENTRY_W = 6,
    parameter COUNT_W = 7
) (
    clk,
    rst_n,
    sfb_keep_s0,
    sfb_alloc_stack_s0,
    sfb_alloc_entry_s0,
    sfb_hold_s0,
    sfb_front_valid,
    sfb_front_stack,
    sfb_front_entry,
    sfb_free_any,
    sfb_q_valid,
    sfb_q_head,
    txs_q_pop,
    txs_q_stack,
    rply_free_valid,
    rply_free_entry,
    sfb_flush,
    sfb_flush_active,
    sfb_dropped,
    sfb_rel_valid,
    sfb_rel_stack,
    sfb_rel_entry,
    sfb_free_count
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [ENTRY_W-1:0] ENTRY_ONE = 1;
  localparam [31:0] DEPTH_VALUE = SFB_DEPTH;
  localparam [31:0] LAST_VALUE = SFB_DEPTH - 1;
  localparam [ENTRY_W-1:0] ENTRY_LAST = LAST_VALUE[ENTRY_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH_VALUE[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire sfb_keep_s0;
  input wire [MRT_STACK_W-1:0] sfb_alloc_stack_s0;
  output wire [ENTRY_W-1:0] sfb_alloc_entry_s0;
  input wire sfb_hold_s0;
  input wire sfb_front_valid;
  input wire [MRT_STACK_W-1:0] sfb_front_stack;
  input wire [ENTRY_W-1:0] sfb_front_entry;
  output wire sfb_free_any;
  output wire [NUM_STACKS-1:0] sfb_q_valid;
  output wire [NUM_STACKS*ENTRY_W-1:0] sfb_q_head;
  input wire txs_q_pop;
  input wire [MRT_STACK_W-1:0] txs_q_stack;
  input wire rply_free_valid;
  input wire [ENTRY_W-1:0] rply_free_entry;
  input wire sfb_flush;
  output reg sfb_flush_active;
  output reg sfb_dropped;
  output wire sfb_rel_valid;
  output wire [MRT_STACK_W-1:0] sfb_rel_stack;
  output wire [ENTRY_W-1:0] sfb_rel_entry;
  output reg [COUNT_W-1:0] sfb_free_count;

  integer               entry;
  integer               stack;

  // free list
  reg     [ENTRY_W-1:0] sfb_free_mem   [0:SFB_DEPTH-1];
  reg     [ENTRY_W-1:0] sfb_free_rd;
  reg     [ENTRY_W-1:0] sfb_free_wr;
  wire                  sfb_free_push;
  wire    [ENTRY_W-1:0] sfb_free_entry;

  assign sfb_free_any = sfb_free_count != 0;
  assign sfb_alloc_entry_s0 = sfb_free_mem[sfb_free_rd];

  // stack queues
  reg  [    ENTRY_W-1:0] sfb_next        [ 0:SFB_DEPTH-1];
  reg  [MRT_STACK_W-1:0] sfb_owner       [ 0:SFB_DEPTH-1];
  wire [    ENTRY_W-1:0] sfb_head        [0:NUM_STACKS-1];
  wire [    ENTRY_W-1:0] sfb_tail        [0:NUM_STACKS-1];
  wire [ NUM_STACKS-1:0] sfb_drop_any;
  wire [ NUM_STACKS-1:0] sfb_drops_left;

  // flush drain, lowest stack first, in cycles without a pop or a free
  reg                    sfb_drain_found;
  reg  [MRT_STACK_W-1:0] sfb_drain_stack;
  reg  [    ENTRY_W-1:0] sfb_drain_head;
  reg  [    ENTRY_W-1:0] sfb_alloc_tail;
  reg  [    ENTRY_W-1:0] sfb_front_head;
  reg                    sfb_alloc_link;
  wire                   sfb_drain;

  always @* begin
    sfb_drain_found = 1'b0;
    sfb_drain_stack = {MRT_STACK_W{1'b0}};
    sfb_drain_head  = {ENTRY_W{1'b0}};
    sfb_alloc_tail  = {ENTRY_W{1'b0}};
    sfb_front_head  = {ENTRY_W{1'b0}};
    sfb_alloc_link  = 1'b0;
    for (stack = NUM_STACKS - 1; stack >= 0; stack = stack - 1) begin
      if (sfb_drop_any[stack]) begin
        sfb_drain_found = 1'b1;
        sfb_drain_stack = stack[MRT_STACK_W-1:0];
        sfb_drain_head  = sfb_head[stack];
      end
      if (sfb_alloc_stack_s0 == stack[MRT_STACK_W-1:0]) begin
        sfb_alloc_tail = sfb_tail[stack];
        sfb_alloc_link = sfb_q_valid[stack];
      end
      if (sfb_front_stack == stack[MRT_STACK_W-1:0]) begin
        sfb_front_head = sfb_head[stack];
      end
    end
  end

  assign sfb_drain = sfb_flush_active & sfb_drain_found & ~txs_q_pop & ~rply_free_valid &
      ~sfb_front_valid;

  // one pop per cycle
  wire                   sfb_pop;
  wire [MRT_STACK_W-1:0] sfb_pop_stack;

  assign sfb_pop = txs_q_pop | sfb_drain;
  assign sfb_pop_stack = txs_q_pop ? txs_q_stack : sfb_drain_stack;

  // freed entries
  assign sfb_free_push = rply_free_valid | sfb_drain;
  assign sfb_free_entry = rply_free_valid ? rply_free_entry : sfb_drain_head;
  assign sfb_rel_valid = sfb_free_push;
  assign sfb_rel_stack = sfb_owner[sfb_free_entry];
  assign sfb_rel_entry = sfb_free_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < SFB_DEPTH; entry = entry + 1) begin
        sfb_free_mem[entry] <= entry[ENTRY_W-1:0];
      end
      sfb_free_rd <= {ENTRY_W{1'b0}};
      sfb_free_wr <= {ENTRY_W{1'b0}};
      sfb_free_count <= COUNT_FULL;
    end else begin
      if (sfb_keep_s0) begin
        sfb_free_rd <= (sfb_free_rd == ENTRY_LAST) ? {ENTRY_W{1'b0}} : sfb_free_rd + ENTRY_ONE;
      end
      if (sfb_free_push) begin
        sfb_free_mem[sfb_free_wr] <= sfb_free_entry;
        sfb_free_wr <= (sfb_free_wr == ENTRY_LAST) ? {ENTRY_W{1'b0}} : sfb_free_wr + ENTRY_ONE;
      end
      if (sfb_keep_s0 & ~sfb_free_push) begin
        sfb_free_count <= sfb_free_count - COUNT_ONE;
      end else if (sfb_free_push & ~sfb_keep_s0) begin
        sfb_free_count <= sfb_free_count + COUNT_ONE;
      end
    end
  end

  // Links and owners carry no meaning until written. The tail of an empty
  // queue is stale and may name an entry that now sits in another queue, so
  // only a non-empty queue gets a new link.
  // A front push links to the old head, or to a flit pushed at the tail of
  // the empty queue in the same cycle.
  wire sfb_queue_s0;
  wire sfb_front_alone;

  assign sfb_queue_s0 = sfb_keep_s0 & ~sfb_hold_s0;
  assign sfb_front_alone = sfb_queue_s0 & (sfb_alloc_stack_s0 == sfb_front_stack) & ~sfb_alloc_link;

  always @(posedge clk) begin
    if (sfb_keep_s0) sfb_owner[sfb_alloc_entry_s0] <= sfb_alloc_stack_s0;
    if (sfb_queue_s0 & sfb_alloc_link) sfb_next[sfb_alloc_tail] <= sfb_alloc_entry_s0;
    if (sfb_front_valid) begin
      sfb_next[sfb_front_entry] <= sfb_front_alone ? sfb_alloc_entry_s0 : sfb_front_head;
    end
  end

  // per stack head, tail and count
  genvar lane;
  generate
    for (lane = 0; lane < NUM_STACKS; lane = lane + 1) begin : g_stack
      reg  [ENTRY_W-1:0] sfb_head_q;
      reg  [ENTRY_W-1:0] sfb_tail_q;
      reg  [COUNT_W-1:0] sfb_count_q;
      reg  [COUNT_W-1:0] sfb_drop_q;
      wire               sfb_push_here;
      wire               sfb_front_here;
      wire               sfb_pop_here;
      wire               sfb_take_new;
      wire               sfb_drop_pop;
      wire [COUNT_W-1:0] sfb_count_next;

      assign sfb_push_here = sfb_queue_s0 & (sfb_alloc_stack_s0 == lane);
      assign sfb_front_here = sfb_front_valid & (sfb_front_stack == lane);
      assign sfb_pop_here = sfb_pop & (sfb_pop_stack == lane) & (sfb_count_q != 0);
      assign sfb_take_new = sfb_push_here &
          (sfb_count_q == (sfb_pop_here ? COUNT_ONE : {COUNT_W{1'b0}}));
      assign sfb_drop_pop = sfb_pop_here & (sfb_drop_q != 0);
      assign sfb_count_next = sfb_count_q + (sfb_push_here ? COUNT_ONE : {COUNT_W{1'b0}}) +
          (sfb_front_here ? COUNT_ONE : {COUNT_W{1'b0}}) - (sfb_pop_here ? COUNT_ONE : {COUNT_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sfb_head_q  <= {ENTRY_W{1'b0}};
          sfb_tail_q  <= {ENTRY_W{1'b0}};
          sfb_count_q <= {COUNT_W{1'b0}};
        end else begin
          if (sfb_push_here) begin
            sfb_tail_q <= sfb_alloc_entry_s0;
          end else if (sfb_front_here && (sfb_count_q == {COUNT_W{1'b0}})) begin
            sfb_tail_q <= sfb_front_entry;
          end
          if (sfb_front_here) begin
            sfb_head_q <= sfb_front_entry;
          end else if (sfb_take_new) begin
            sfb_head_q <= sfb_alloc_entry_s0;
          end else if (sfb_pop_here) begin
            sfb_head_q <= sfb_next[sfb_head_q];
          end
          sfb_count_q <= sfb_count_next;
        end
      end

      // Flits to discard sit at the head, so any pop takes one of them first.
      // A flit pushed in the flush cycle itself is kept.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sfb_drop_q <= {COUNT_W{1'b0}};
        end else if (sfb_flush) begin
          sfb_drop_q <= sfb_count_q - (sfb_pop_here ? COUNT_ONE : {COUNT_W{1'b0}}) +
              (sfb_front_here ? COUNT_ONE : {COUNT_W{1'b0}});
        end else if (sfb_drop_pop) begin
          sfb_drop_q <= sfb_drop_q - COUNT_ONE;
        end
      end

      assign sfb_head[lane] = sfb_head_q;
      assign sfb_tail[lane] = sfb_tail_q;
      assign sfb_q_valid[lane] = sfb_count_q != 0;
      assign sfb_q_head[lane*ENTRY_W+:ENTRY_W] = sfb_head_q;
      assign sfb_drop_any[lane] = sfb_drop_q != 0;
      assign sfb_drops_left[lane] = sfb_drop_q > (sfb_drop_pop ? COUNT_ONE : {COUNT_W{1'b0}});
    end
  endgenerate

  // flush state and drop pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_flush_active <= 1'b0;
      sfb_dropped <= 1'b0;
    end else begin
      sfb_flush_active <= sfb_flush | (sfb_flush_active & (|sfb_drops_left));
      sfb_dropped <= sfb_drain;
    end
  end

endmodule
