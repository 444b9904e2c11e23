// Formal harness for mrt_sfb at SFB_DEPTH 16 and NUM_STACKS 2.
//
// Every input is free, limited to what mrt_lrx, mrt_txs and mrt_rply
// promise: a decision only for a landed flit, a keep only with credit, a pop
// only of a non-empty queue and never during a flush, and a free only of an
// entry that was popped and is not yet freed. Beats never arrive into full
// landing storage (the sizing argument covers that). The RAM is removed in
// the script and its read data is free.
module mrt_sfb_fv #(
    parameter NUM_STACKS = 2,
    parameter SFB_DEPTH  = 16
) (
    input wire                    clk,
    input wire                    beat_valid,
    input wire [             2:0] beat_tag,
    input wire                    commit_valid,
    input wire                    commit_keep,
    input wire [             1:0] commit_stack,
    input wire                    pop,
    input wire [             1:0] pop_stack,
    input wire                    free_valid,
    input wire [             3:0] free_entry,
    input wire [NUM_STACKS*8-1:0] cap_in,
    input wire                    clear,
    input wire                    flush,
    input wire                    watch_first,
    input wire                    watch_second
);

  localparam ENTRY_W = 4;
  localparam COUNT_W = 5;
  localparam RESERVE = 4;
  localparam POOL = SFB_DEPTH - RESERVE * NUM_STACKS;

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
  wire                          sfb_commit_done;
  wire [        NUM_STACKS-1:0] sfb_q_valid;
  wire [NUM_STACKS*ENTRY_W-1:0] sfb_q_head;
  wire                          sfb_rd_ready;
  wire                          sfb_rd_valid;
  wire [                   1:0] sfb_rd_idx;
  wire [                 511:0] sfb_rd_data;
  wire                          sfb_byp_valid;
  wire [                   1:0] sfb_byp_stack;
  wire [           ENTRY_W-1:0] sfb_byp_entry;
  wire [                2047:0] sfb_byp_flit;
  wire [      NUM_STACKS*8-1:0] sfb_cr_count;
  wire                          sfb_dropped;
  wire                          sfb_empty;

  mrt_sfb #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH)
  ) u_sfb (
      .clk             (clk),
      .rst_n           (rst_n),
      .rxeb_rd_valid   (beat_valid),
      .rxeb_rd_tag     (beat_tag),
      .rxeb_rd_data    (512'd0),
      .lrx_commit_valid(commit_valid),
      .lrx_commit_keep (commit_keep),
      .lrx_commit_stack(commit_stack),
      .lrx_commit_fix  (1'b0),
      .lrx_commit_fix_bytes(32'd0),
      .lrx_commit_fix_values(32'd0),
      .lrx_commit_fix_hdr(32'd0),
      .sfb_credit_ok   (sfb_credit_ok),
      .sfb_commit_done (sfb_commit_done),
      .sfb_q_valid     (sfb_q_valid),
      .sfb_q_head      (sfb_q_head),
      .txs_q_pop       (pop),
      .txs_q_stack     (pop_stack),
      .txs_rd_valid    (1'b0),
      .txs_rd_entry    ({ENTRY_W{1'b0}}),
      .sfb_rd_ready    (sfb_rd_ready),
      .sfb_rd_valid    (sfb_rd_valid),
      .sfb_rd_idx      (sfb_rd_idx),
      .sfb_rd_data     (sfb_rd_data),
      .sfb_byp_valid   (sfb_byp_valid),
      .sfb_byp_stack   (sfb_byp_stack),
      .sfb_byp_entry   (sfb_byp_entry),
      .sfb_byp_flit    (sfb_byp_flit),
      .sfb_cr_count    (sfb_cr_count),
      .rply_free_valid (free_valid),
      .rply_free_entry (free_entry),
      .cfg_pool_cap    (cap),
      .sfb_clear       (clear),
      .sfb_flush       (flush),
      .sfb_dropped     (sfb_dropped),
      .sfb_empty       (sfb_empty)
  );

  // internal state read by the proof
  wire                  keep = u_sfb.sfb_keep_s0;
  wire [   ENTRY_W-1:0] alloc = u_sfb.sfb_alloc_entry_s0;
  wire [   COUNT_W-1:0] free_count = u_sfb.sfb_free_count;
  wire [   COUNT_W-1:0] queued0 = u_sfb.u_queue.g_stack[0].sfb_count_q;
  wire [   COUNT_W-1:0] queued1 = u_sfb.u_queue.g_stack[1].sfb_count_q;
  wire [   COUNT_W-1:0] occ0 = u_sfb.sfb_occupied[0+:COUNT_W];
  wire [   COUNT_W-1:0] occ1 = u_sfb.sfb_occupied[COUNT_W+:COUNT_W];
  wire [   COUNT_W-1:0] out0 = u_sfb.sfb_outstanding[0+:COUNT_W];
  wire [   COUNT_W-1:0] out1 = u_sfb.sfb_outstanding[COUNT_W+:COUNT_W];
  wire [NUM_STACKS-1:0] grant = u_sfb.sfb_grant;
  wire                  drain = u_sfb.u_queue.sfb_drain;
  wire [           1:0] drain_stack = u_sfb.u_queue.sfb_drain_stack;
  wire                  flush_active = u_sfb.sfb_flush_active;
  wire                  land_full = u_sfb.u_land.sfb_land_full;
  wire                  land_closed = u_sfb.u_land.sfb_fill_ptr != u_sfb.u_land.sfb_dec_ptr;

  wire [   ENTRY_W-1:0] head0 = sfb_q_head[0+:ENTRY_W];
  wire [   ENTRY_W-1:0] head1 = sfb_q_head[ENTRY_W+:ENTRY_W];

  // entries popped and not yet freed, as mrt_txs and mrt_rply hold them
  reg  [ SFB_DEPTH-1:0] held;
  reg  [ SFB_DEPTH-1:0] occupied;
  reg  [   COUNT_W-1:0] held_count;
  wire [   ENTRY_W-1:0] pop_entry = pop_stack[0] ? head1 : head0;

  // environment
  always @* begin
    if (rst_n) begin
      assume (!(beat_valid && !beat_tag[2] && land_full));
      assume (!commit_valid || land_closed);
      assume (!(commit_valid && commit_keep) || (commit_stack < NUM_STACKS && sfb_credit_ok[commit_stack[0]]));
      assume (!pop || (pop_stack < NUM_STACKS && sfb_q_valid[pop_stack[0]] && !flush_active));
      assume (!free_valid || held[free_entry]);
    end
  end

  // counted, not summed over the bit vector, to keep the solver off
  // cardinality reasoning
  always @(posedge clk) begin
    if (!rst_n) begin
      held <= {SFB_DEPTH{1'b0}};
      occupied <= {SFB_DEPTH{1'b0}};
      held_count <= 0;
    end else begin
      held_count <= held_count + pop - free_valid;
      if (free_valid) begin
        held[free_entry] <= 1'b0;
        occupied[free_entry] <= 1'b0;
      end
      if (drain) occupied[drain_stack[0]?head1 : head0] <= 1'b0;
      if (pop) held[pop_entry] <= 1'b1;
      if (keep) occupied[alloc] <= 1'b1;
    end
  end

  // credit model: grants seen, commits made, both since the last clear
  reg [7:0] cr_model0;
  reg [7:0] cr_model1;
  reg [COUNT_W-1:0] out_model0;
  reg [COUNT_W-1:0] out_model1;
  wire keep0 = keep && commit_stack == 2'd0;
  wire keep1 = keep && commit_stack == 2'd1;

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

  wire [7:0] cap0 = (cap[7:0] > POOL) ? POOL : cap[7:0];
  wire [7:0] cap1 = (cap[15:8] > POOL) ? POOL : cap[15:8];
  wire [COUNT_W:0] owned0 = occ0 + out0;
  wire [COUNT_W:0] owned1 = occ1 + out1;

  // order: two commits of one stack, the second made while the first is queued
  reg watch_a;
  reg watch_b;
  reg watch_a_out;
  reg watch_stack;
  reg [ENTRY_W-1:0] entry_a;
  reg [ENTRY_W-1:0] entry_b;
  wire pop_watched = pop && pop_stack[0] == watch_stack;
  wire drain_watched = drain && drain_stack[0] == watch_stack;
  wire [ENTRY_W-1:0] watch_head = watch_stack ? head1 : head0;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_a <= 1'b0;
      watch_b <= 1'b0;
      watch_a_out <= 1'b0;
      watch_stack <= 1'b0;
      entry_a <= 0;
      entry_b <= 0;
    end else begin
      if (!watch_a && keep && watch_first) begin
        watch_a <= 1'b1;
        watch_stack <= commit_stack[0];
        entry_a <= alloc;
      end else if (watch_a && !watch_a_out && !watch_b && keep && watch_second &&
                   commit_stack[0] == watch_stack) begin
        watch_b <= 1'b1;
        entry_b <= alloc;
      end
      if (watch_a && (pop_watched || drain_watched) && watch_head == entry_a) watch_a_out <= 1'b1;
    end
  end

  // properties
  always @(posedge clk) begin
    if (rst_n) begin
      // credits
      assert (owned0 <= RESERVE + cap0);
      assert (owned1 <= RESERVE + cap1);
      assert (owned0 + owned1 <= SFB_DEPTH);
      assert (out0 == out_model0);
      assert (out1 == out_model1);
      assert (sfb_cr_count[7:0] == cr_model0);
      assert (sfb_cr_count[15:8] == cr_model1);
      assert (sfb_credit_ok[0] == (out0 != 0));
      assert (sfb_credit_ok[1] == (out1 != 0));
      assert (!(grant[0] && grant[1]));

      // entries: free, queued and held add up to the depth, none twice
      assert (free_count + queued0 + queued1 + held_count == SFB_DEPTH);
      assert (free_count + occ0 + occ1 == SFB_DEPTH);
      assert (!(free_valid && !occupied[free_entry]));
      assert (!keep || !occupied[alloc]);
      assert (!(commit_valid && commit_keep) || keep);

      // order per stack
      assert (!(watch_b && !watch_a_out && (pop_watched || drain_watched) && watch_head == entry_b));
      assert (!(watch_a && !watch_a_out) || (watch_stack ? sfb_q_valid[1] : sfb_q_valid[0]));
    end
  end

endmodule
