// Formal harness for the entry and credit bookkeeping of mrt_sfb, two stacks.
//
// Every input is free, limited to what mrt_lrx, mrt_txs and mrt_rply
// promise: a keep only with credit, a pop only of a non-empty queue and never
// during a flush, and a free only of an entry that was popped and is not yet
// freed. No beats arrive, because the landing ring and the RAM carry data
// only and never feed the entry or credit state.
module mrt_sfb_fv #(
    parameter NUM_STACKS = 2,
    parameter SFB_DEPTH  = 16
) (
    input wire                    clk,
    input wire                    commit_valid,
    input wire                    commit_keep,
    input wire [             1:0] commit_stack,
    input wire                    pop,
    input wire [             1:0] pop_stack,
    input wire                    free_valid,
    input wire [             3:0] free_entry,
    input wire [NUM_STACKS*8-1:0] cap_in,
    input wire                    clear,
    input wire                    flush
);

  localparam ENTRY_W = $clog2(SFB_DEPTH);
  localparam COUNT_W = $clog2(SFB_DEPTH + 1);
  localparam RESERVE = 4;
  localparam POOL = SFB_DEPTH - RESERVE * NUM_STACKS;

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_QUEUED = 2'd1;
  localparam [1:0] ST_HELD = 2'd2;

  // reset in the first cycle, the pool caps fixed from then on
  reg                    rst_n;
  reg [NUM_STACKS*8-1:0] cap;

  initial rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) cap <= cap_in;
  end

  // unit under test
  wire [        NUM_STACKS-1:0] sfb_credit_ok;
  wire [        NUM_STACKS-1:0] sfb_q_valid;
  wire [NUM_STACKS*ENTRY_W-1:0] sfb_q_head;
  wire [      NUM_STACKS*8-1:0] sfb_cr_count;

  /* verilator lint_off PINCONNECTEMPTY */  // data side unused
  mrt_sfb #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH)
  ) u_sfb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rxeb_rd_valid        (1'b0),
      .rxeb_rd_tag          (3'd0),
      .rxeb_rd_data         (512'd0),
      .lrx_commit_valid     (commit_valid),
      .lrx_commit_keep      (commit_keep),
      .lrx_commit_stack     (commit_stack),
      .lrx_commit_fix       (1'b0),
      .lrx_commit_fix_bytes (32'd0),
      .lrx_commit_fix_values(32'd0),
      .lrx_commit_fix_hdr   (32'd0),
      .sfb_credit_ok        (sfb_credit_ok),
      .sfb_commit_done      (),
      .sfb_q_valid          (sfb_q_valid),
      .sfb_q_head           (sfb_q_head),
      .txs_q_pop            (pop),
      .txs_q_stack          (pop_stack),
      .txs_rd_valid         (1'b0),
      .txs_rd_entry         ({ENTRY_W{1'b0}}),
      .sfb_rd_ready         (),
      .sfb_rd_valid         (),
      .sfb_rd_idx           (),
      .sfb_rd_data          (),
      .txs_ct_want          (1'b0),
      .txs_ct_good          (1'b0),
      .sfb_ct_valid         (),
      .sfb_ct_first         (),
      .sfb_ct_decided       (),
      .sfb_ct_clean         (),
      .sfb_ct_entry         (),
      .sfb_cr_count         (sfb_cr_count),
      .rply_free_valid      (free_valid),
      .rply_free_entry      (free_entry),
      .cfg_pool_cap         (cap),
      .sfb_clear            (clear),
      .sfb_flush            (flush),
      .sfb_dropped          (),
      .sfb_empty            ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // unit state read by the proof, none of it in the landing storage
  wire                          keep = u_sfb.sfb_keep_s0;
  wire [           ENTRY_W-1:0] alloc = u_sfb.sfb_alloc_entry_s0;
  wire [           COUNT_W-1:0] free_count = u_sfb.sfb_free_count;
  wire [           ENTRY_W-1:0] free_rd = u_sfb.u_queue.sfb_free_rd;
  wire [           ENTRY_W-1:0] free_wr = u_sfb.u_queue.sfb_free_wr;
  wire                          unit_pop = u_sfb.u_queue.sfb_pop;
  wire [                   1:0] unit_pop_stack = u_sfb.u_queue.sfb_pop_stack;
  wire                          drain = u_sfb.u_queue.sfb_drain;
  wire                          flush_active = u_sfb.sfb_flush_active;
  wire [NUM_STACKS*COUNT_W-1:0] occupied = u_sfb.sfb_occupied;
  wire [NUM_STACKS*COUNT_W-1:0] outstanding = u_sfb.sfb_outstanding;
  wire [        NUM_STACKS-1:0] grant = u_sfb.sfb_grant;

  wire [           COUNT_W-1:0] queued       [0:NUM_STACKS-1];
  wire [           COUNT_W-1:0] drops        [0:NUM_STACKS-1];
  wire [           ENTRY_W-1:0] tail         [0:NUM_STACKS-1];
  wire [           ENTRY_W-1:0] free_mem     [ 0:SFB_DEPTH-1];
  wire [           ENTRY_W-1:0] next         [ 0:SFB_DEPTH-1];
  wire [                   1:0] owner        [ 0:SFB_DEPTH-1];

  assign queued[0] = u_sfb.u_queue.g_stack[0].sfb_count_q;
  assign queued[1] = u_sfb.u_queue.g_stack[1].sfb_count_q;
  assign drops[0]  = u_sfb.u_queue.g_stack[0].sfb_drop_q;
  assign drops[1]  = u_sfb.u_queue.g_stack[1].sfb_drop_q;
  assign tail[0]   = u_sfb.u_queue.g_stack[0].sfb_tail_q;
  assign tail[1]   = u_sfb.u_queue.g_stack[1].sfb_tail_q;

  genvar entry_index;
  generate
    for (entry_index = 0; entry_index < SFB_DEPTH; entry_index = entry_index + 1) begin : g_view
      assign free_mem[entry_index] = u_sfb.u_queue.sfb_free_mem[entry_index];
      assign next[entry_index]     = u_sfb.u_queue.sfb_next[entry_index];
      assign owner[entry_index]    = u_sfb.u_queue.sfb_owner[entry_index];
    end
  endgenerate

  wire [ENTRY_W-1:0] head[0:NUM_STACKS-1];
  assign head[0] = sfb_q_head[0+:ENTRY_W];
  assign head[1] = sfb_q_head[ENTRY_W+:ENTRY_W];

  // Shadow of every entry: free, queued on a stack at a position, or held
  // by mrt_txs and mrt_rply, and each stack queue as an array, head first.
  reg [          1:0] state      [ 0:SFB_DEPTH-1];
  reg [          1:0] stack_of   [ 0:SFB_DEPTH-1];
  reg [  ENTRY_W-1:0] position   [ 0:SFB_DEPTH-1];
  reg [  ENTRY_W-1:0] ring_pos   [ 0:SFB_DEPTH-1];
  reg [  ENTRY_W-1:0] shadow_q0  [ 0:SFB_DEPTH-1];
  reg [  ENTRY_W-1:0] shadow_q1  [ 0:SFB_DEPTH-1];

  // environment
  always @* begin
    if (rst_n) begin
      assume (!(commit_valid && commit_keep) || (commit_stack < NUM_STACKS && sfb_credit_ok[commit_stack[0]]));
      assume (!pop || (pop_stack < NUM_STACKS && sfb_q_valid[pop_stack[0]] && !flush_active));
      assume (!free_valid || (free_entry < SFB_DEPTH && state[free_entry] == ST_HELD));
    end
  end

  // pops this cycle, by txs or the flush drain
  wire                pop0 = unit_pop && unit_pop_stack == 2'd0 && queued[0] != 0;
  wire                pop1 = unit_pop && unit_pop_stack == 2'd1 && queued[1] != 0;
  wire [ENTRY_W-1:0]  popped = unit_pop_stack[0] ? shadow_q1[0] : shadow_q0[0];
  wire [COUNT_W-1:0]  base0 = queued[0] - pop0;
  wire [COUNT_W-1:0]  base1 = queued[1] - pop1;
  wire                keep0 = keep && commit_stack == 2'd0;
  wire                keep1 = keep && commit_stack == 2'd1;

  integer entry;
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < SFB_DEPTH; entry = entry + 1) begin
        state[entry]    <= ST_FREE;
        stack_of[entry] <= 2'd0;
        position[entry] <= 0;
        ring_pos[entry] <= entry;
      end
    end else begin
      for (entry = 0; entry < SFB_DEPTH; entry = entry + 1) begin
        if ((pop0 && state[entry] == ST_QUEUED && stack_of[entry] == 2'd0) ||
            (pop1 && state[entry] == ST_QUEUED && stack_of[entry] == 2'd1)) begin
          position[entry] <= position[entry] - 1'b1;
        end
      end
      if (unit_pop) state[popped] <= drain ? ST_FREE : ST_HELD;
      if (drain) ring_pos[popped] <= free_wr;
      if (free_valid) begin
        state[free_entry]    <= ST_FREE;
        ring_pos[free_entry] <= free_wr;
      end
      if (keep) begin
        state[alloc]    <= ST_QUEUED;
        stack_of[alloc] <= commit_stack;
        position[alloc] <= commit_stack[0] ? base1 : base0;
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SFB_DEPTH; slot = slot + 1) begin
      if (pop0) shadow_q0[slot] <= (slot + 1 < SFB_DEPTH) ? shadow_q0[slot+1] : shadow_q0[slot];
      if (pop1) shadow_q1[slot] <= (slot + 1 < SFB_DEPTH) ? shadow_q1[slot+1] : shadow_q1[slot];
      if (keep0 && slot == base0) shadow_q0[slot] <= alloc;
      if (keep1 && slot == base1) shadow_q1[slot] <= alloc;
    end
  end

  // census of the shadow
  reg [COUNT_W-1:0] count_free;
  reg [COUNT_W-1:0] count_queued0;
  reg [COUNT_W-1:0] count_queued1;
  reg [COUNT_W-1:0] count_owned0;
  reg [COUNT_W-1:0] count_owned1;

  always @* begin
    count_free = 0;
    count_queued0 = 0;
    count_queued1 = 0;
    count_owned0 = 0;
    count_owned1 = 0;
    for (entry = 0; entry < SFB_DEPTH; entry = entry + 1) begin
      count_free = count_free + (state[entry] == ST_FREE);
      count_queued0 = count_queued0 + (state[entry] == ST_QUEUED && stack_of[entry] == 2'd0);
      count_queued1 = count_queued1 + (state[entry] == ST_QUEUED && stack_of[entry] == 2'd1);
      count_owned0 = count_owned0 + (state[entry] != ST_FREE && stack_of[entry] == 2'd0);
      count_owned1 = count_owned1 + (state[entry] != ST_FREE && stack_of[entry] == 2'd1);
    end
  end

  // credit model: grants seen, commits made, both since the last clear
  reg [          7:0] cr_model0;
  reg [          7:0] cr_model1;
  reg [  COUNT_W-1:0] out_model0;
  reg [  COUNT_W-1:0] out_model1;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cr_model0  <= 8'd0;
      cr_model1  <= 8'd0;
      out_model0 <= 0;
      out_model1 <= 0;
    end else begin
      cr_model0  <= cr_model0 + grant[0];
      cr_model1  <= cr_model1 + grant[1];
      out_model0 <= out_model0 + grant[0] - keep0;
      out_model1 <= out_model1 + grant[1] - keep1;
    end
  end

  wire [      COUNT_W-1:0] occ0 = occupied[0+:COUNT_W];
  wire [      COUNT_W-1:0] occ1 = occupied[COUNT_W+:COUNT_W];
  wire [      COUNT_W-1:0] out0 = outstanding[0+:COUNT_W];
  wire [      COUNT_W-1:0] out1 = outstanding[COUNT_W+:COUNT_W];
  wire [              7:0] cap0 = (cap[7:0] > POOL) ? POOL : cap[7:0];
  wire [              7:0] cap1 = (cap[15:8] > POOL) ? POOL : cap[15:8];
  wire [        COUNT_W:0] owned0 = occ0 + out0;
  wire [        COUNT_W:0] owned1 = occ1 + out1;
  wire [        COUNT_W:0] over0 = (owned0 > RESERVE) ? owned0 - RESERVE : 0;
  wire [        COUNT_W:0] over1 = (owned1 > RESERVE) ? owned1 - RESERVE : 0;
  wire [ENTRY_W:0] ring_end = free_rd + free_count;
  wire [ENTRY_W-1:0] ring_wrap = (ring_end >= SFB_DEPTH) ? ring_end - SFB_DEPTH : ring_end;

  // properties
  always @(posedge clk) begin
    if (rst_n) begin
      // credits per stack and in total
      assert (owned0 <= RESERVE + cap0);
      assert (owned1 <= RESERVE + cap1);
      assert (owned0 + owned1 <= SFB_DEPTH);
      assert (over0 + over1 <= POOL);
      assert (out0 == out_model0);
      assert (out1 == out_model1);
      assert (sfb_cr_count[7:0] == cr_model0);
      assert (sfb_cr_count[15:8] == cr_model1);
      assert (sfb_credit_ok[0] == (out0 != 0));
      assert (sfb_credit_ok[1] == (out1 != 0));
      assert (!(grant[0] && grant[1]));

      // every keep gets an entry, and every entry is free, queued or held
      assert (!(commit_valid && commit_keep) || keep);
      assert (!keep || state[alloc] == ST_FREE);
      assert (count_free == free_count);
      assert (count_queued0 == queued[0]);
      assert (count_queued1 == queued[1]);
      assert (count_owned0 == occ0);
      assert (count_owned1 == occ1);
      assert (free_rd < SFB_DEPTH && free_wr < SFB_DEPTH && free_count <= SFB_DEPTH);
      assert (free_wr == ring_wrap);

      // flush drain
      assert (drops[0] <= queued[0] && drops[1] <= queued[1]);
      assert (flush_active || (drops[0] == 0 && drops[1] == 0));
    end
  end

  // free ring: the free_count entries from free_rd on are the free entries
  genvar ring_slot;
  generate
    for (ring_slot = 0; ring_slot < SFB_DEPTH; ring_slot = ring_slot + 1) begin : g_ring
      wire [ENTRY_W:0] ahead = (ring_slot >= free_rd) ? ring_slot - free_rd : ring_slot + SFB_DEPTH - free_rd;
      wire [ENTRY_W-1:0] held_entry = free_mem[ring_slot];

      always @(posedge clk) begin
        if (rst_n && ahead < free_count) begin
          assert (held_entry < SFB_DEPTH);
          assert (state[held_entry] == ST_FREE && ring_pos[held_entry] == ring_slot);
        end
      end
    end
  endgenerate

  // entries: owner kept by the unit, and the queues as linked lists in shadow order
  generate
    for (entry_index = 0; entry_index < SFB_DEPTH; entry_index = entry_index + 1) begin : g_entry
      wire [ENTRY_W-1:0] entry0 = shadow_q0[entry_index];
      wire [ENTRY_W-1:0] entry1 = shadow_q1[entry_index];
      wire [ENTRY_W-1:0] after0 = shadow_q0[(entry_index+1)%SFB_DEPTH];
      wire [ENTRY_W-1:0] after1 = shadow_q1[(entry_index+1)%SFB_DEPTH];

      always @(posedge clk) begin
        if (rst_n) begin
          assert (state[entry_index] != 2'd3);
          if (state[entry_index] != ST_FREE) assert (owner[entry_index] == stack_of[entry_index]);
          if (state[entry_index] != ST_FREE) assert (stack_of[entry_index] < NUM_STACKS);
          if (state[entry_index] == ST_QUEUED) begin
            assert (position[entry_index] < (stack_of[entry_index][0] ? queued[1] : queued[0]));
            if (stack_of[entry_index] == 2'd0) assert (shadow_q0[position[entry_index]] == entry_index);
            if (stack_of[entry_index] == 2'd1) assert (shadow_q1[position[entry_index]] == entry_index);
          end
          if (entry_index < queued[0]) begin
            assert (entry0 < SFB_DEPTH && state[entry0] == ST_QUEUED && stack_of[entry0] == 2'd0);
            assert (position[entry0] == entry_index);
            if (entry_index == 0) assert (head[0] == entry0);
            if (entry_index + 1 == queued[0]) assert (tail[0] == entry0);
            else assert (next[entry0] == after0);
          end
          if (entry_index < queued[1]) begin
            assert (entry1 < SFB_DEPTH && state[entry1] == ST_QUEUED && stack_of[entry1] == 2'd1);
            assert (position[entry1] == entry_index);
            if (entry_index == 0) assert (head[1] == entry1);
            if (entry_index + 1 == queued[1]) assert (tail[1] == entry1);
            else assert (next[entry1] == after1);
          end
        end
      end
    end
  endgenerate

  // reachable: a full buffer, stack 0 at its reserve and cap with the pool
  // exhausted while stack 1 still holds credit, and a flush that drops flits
  always @(posedge clk) begin
    if (rst_n) begin
      cover (free_count == 0);
      cover (cap0 != 0 && cap0 < POOL && owned0 == RESERVE + cap0 && over0 + over1 == POOL && out1 != 0);
      cover (drain && queued[0] != 0 && queued[1] != 0);
    end
  end

endmodule
