// Entry, credit, landing and read-timing checks for mrt_sfb.
module mrt_sfb_chk #(
    parameter int NUM_STACKS = 4,
    parameter int SFB_DEPTH = 64,
    parameter int ENTRY_W = $clog2(SFB_DEPTH),
    parameter int COUNT_W = $clog2(SFB_DEPTH + 1),
    parameter int PTR_W = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    // receive side
    input logic                          lrx_commit_valid,
    input logic                          lrx_commit_keep,
    input logic [                   1:0] lrx_commit_stack,
    input logic [        NUM_STACKS-1:0] sfb_credit_ok,
    input logic                          sfb_commit_done,
    input logic                          sfb_keep_s0,
    input logic [           ENTRY_W-1:0] sfb_alloc_entry_s0,
    input logic                          sfb_land_overflow,
    input logic [             PTR_W-1:0] land_fill_ptr,
    input logic [             PTR_W-1:0] land_dec_ptr,
    input logic [                   7:0] land_find_match,
    input logic                          ram_wr_en,
    input logic [             ENTRY_W:0] ram_wr_addr,
    // queues and free list
    input logic [        NUM_STACKS-1:0] sfb_q_valid,
    input logic [NUM_STACKS*ENTRY_W-1:0] sfb_q_head,
    input logic                          txs_q_pop,
    input logic [                   1:0] txs_q_stack,
    input logic                          queue_pop,
    input logic [                   1:0] queue_pop_stack,
    input logic                          queue_free_push,
    input logic [           ENTRY_W-1:0] queue_free_entry,
    input logic                          queue_flush_active,
    input logic                          sfb_flush,
    input logic                          rply_free_valid,
    input logic [           ENTRY_W-1:0] rply_free_entry,
    input logic [           COUNT_W-1:0] sfb_free_count,
    input logic                          sfb_dropped,
    input logic                          sfb_empty,
    // bypass
    input logic                          sfb_byp_valid,
    input logic [                   1:0] sfb_byp_stack,
    input logic [           ENTRY_W-1:0] sfb_byp_entry,
    input logic [                2047:0] sfb_byp_flit,
    // credits
    input logic [NUM_STACKS*COUNT_W-1:0] sfb_occupied,
    input logic [NUM_STACKS*COUNT_W-1:0] sfb_outstanding,
    input logic [        NUM_STACKS-1:0] sfb_grant,
    input logic [      NUM_STACKS*8-1:0] sfb_cr_count,
    input logic [      NUM_STACKS*8-1:0] cfg_pool_cap,
    input logic                          sfb_clear,
    // reads
    input logic                          sfb_phase_odd,
    input logic                          txs_rd_valid,
    input logic [           ENTRY_W-1:0] txs_rd_entry,
    input logic                          sfb_rd_ready,
    input logic                          sfb_rd_valid,
    input logic [                   1:0] sfb_rd_idx
);

  localparam int RESERVE = 4;
  localparam int POOL = SFB_DEPTH - RESERVE * NUM_STACKS;

  initial begin
    a_params :
    assert (NUM_STACKS >= 1 && NUM_STACKS <= 4 && SFB_DEPTH >= 16 && SFB_DEPTH <= 64 &&
            SFB_DEPTH >= RESERVE * NUM_STACKS + 4)
    else
      $fatal(1, "mrt_sfb: NUM_STACKS %0d with SFB_DEPTH %0d not supported", NUM_STACKS, SFB_DEPTH);
  end

  // per stack views
  int unsigned occ[NUM_STACKS];
  int unsigned outs[NUM_STACKS];
  int unsigned cap[NUM_STACKS];
  int unsigned pool_used;
  int unsigned owned_sum;
  int unsigned occ_sum;

  always_comb begin
    pool_used = 0;
    owned_sum = 0;
    occ_sum   = 0;
    for (int s = 0; s < NUM_STACKS; s++) begin
      occ[s]  = int'(sfb_occupied[s*COUNT_W+:COUNT_W]);
      outs[s] = int'(sfb_outstanding[s*COUNT_W+:COUNT_W]);
      cap[s]  = (int'(cfg_pool_cap[s*8+:8]) > POOL) ? POOL : int'(cfg_pool_cap[s*8+:8]);
      if (occ[s] + outs[s] > RESERVE) pool_used += occ[s] + outs[s] - RESERVE;
      owned_sum += occ[s] + outs[s];
      occ_sum += occ[s];
    end
  end

  logic [ENTRY_W-1:0] head[NUM_STACKS];
  always_comb for (int s = 0; s < NUM_STACKS; s++) head[s] = sfb_q_head[s*ENTRY_W+:ENTRY_W];

  // entry state kept here: occupied, queued
  logic [SFB_DEPTH-1:0] ent_occ;
  logic [SFB_DEPTH-1:0] ent_queued;
  logic [  ENTRY_W-1:0] pop_entry;

  assign pop_entry = head[queue_pop_stack];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_occ <= '0;
      ent_queued <= '0;
    end else begin
      if (queue_free_push) ent_occ[queue_free_entry] <= 1'b0;
      if (queue_pop) ent_queued[pop_entry] <= 1'b0;
      if (sfb_keep_s0) begin
        ent_occ[sfb_alloc_entry_s0] <= 1'b1;
        ent_queued[sfb_alloc_entry_s0] <= 1'b1;
      end
    end
  end

  // landing storage
  a_land_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !sfb_land_overflow)
  else $error("mrt_sfb: landing storage overflow");

  a_decision_has_flit :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_commit_valid |-> land_dec_ptr != land_fill_ptr)
  else $error("mrt_sfb: commit decision without a landed flit");

  // commits
  a_keep_stack_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_commit_valid && lrx_commit_keep |-> int'(lrx_commit_stack) < NUM_STACKS);

  a_keep_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_commit_valid && lrx_commit_keep |-> sfb_credit_ok[lrx_commit_stack])
  else $error("mrt_sfb: stack %0d committed without credit", lrx_commit_stack);

  a_keep_allocates :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_commit_valid && lrx_commit_keep |-> sfb_keep_s0)
  else $error("mrt_sfb: kept flit found no free entry");

  a_alloc_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_keep_s0 |-> !ent_occ[sfb_alloc_entry_s0])
  else $error("mrt_sfb: entry %0d allocated while occupied", sfb_alloc_entry_s0);

  // entries
  a_entries_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sfb_free_count) + occ_sum == SFB_DEPTH)
  else $error("mrt_sfb: free %0d plus occupied %0d is not the depth", sfb_free_count, occ_sum);

  a_occupied_matches :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ent_occ) == occ_sum);

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) queue_free_push |-> ent_occ[queue_free_entry])
  else $error("mrt_sfb: entry %0d freed twice", queue_free_entry);

  a_free_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) rply_free_valid |-> !ent_queued[rply_free_entry])
  else $error("mrt_sfb: entry %0d freed while still queued", rply_free_entry);

  a_find_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(land_find_match))
  else $error("mrt_sfb: entry %0d waits for its RAM copy in two landing slots", txs_rd_entry);

  a_queue_once :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_keep_s0 |-> !ent_queued[sfb_alloc_entry_s0])
  else $error("mrt_sfb: entry %0d queued twice", sfb_alloc_entry_s0);

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) txs_q_pop |-> sfb_q_valid[txs_q_stack])
  else $error("mrt_sfb: pop of the empty queue of stack %0d", txs_q_stack);

  a_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> ent_queued[pop_entry]);

  a_drop_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_dropped |-> $past(queue_flush_active));

  // Entries queued at a flush are doomed, a flit pushed in the flush cycle
  // is not. The drain takes doomed entries only and leaves none behind.
  logic [SFB_DEPTH-1:0] ent_doomed;
  logic                 drain_pop;

  assign drain_pop = queue_pop && !txs_q_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_doomed <= '0;
    end else begin
      if (sfb_flush) ent_doomed <= ent_queued;
      if (queue_pop) ent_doomed[pop_entry] <= 1'b0;
    end
  end

  a_drain_only_doomed :
  assert property (@(posedge clk) disable iff (!rst_n) drain_pop |-> ent_doomed[pop_entry])
  else $error("mrt_sfb: drain discards entry %0d, queued after the flush", pop_entry);

  a_drain_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      !queue_flush_active && !sfb_flush |-> ent_doomed == '0)
  else $error("mrt_sfb: flush ended with %0d doomed entries queued", $countones(ent_doomed));

  a_dropped_is_drain :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_dropped == $past(drain_pop))
  else $error("mrt_sfb: DROPPED pulse does not match a drained entry");

  a_empty_means_free :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_empty |-> ent_occ == '0);

  // commit_done in decision order, one per kept flit
  logic [ENTRY_W-1:0] done_fifo[SFB_DEPTH];
  int unsigned done_rd, done_wr, done_count;
  logic copy_done;

  assign copy_done = ram_wr_en && ram_wr_addr[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_rd <= 0;
      done_wr <= 0;
      done_count <= 0;
    end else begin
      if (sfb_keep_s0) begin
        done_fifo[done_wr] <= sfb_alloc_entry_s0;
        done_wr <= (done_wr + 1) % SFB_DEPTH;
      end
      if (copy_done) done_rd <= (done_rd + 1) % SFB_DEPTH;
      done_count <= done_count + (sfb_keep_s0 ? 1 : 0) - (copy_done ? 1 : 0);
    end
  end

  a_copy_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_done |-> done_count != 0 && done_fifo[done_rd] == ram_wr_addr[ENTRY_W:1])
  else $error("mrt_sfb: RAM copy of entry %0d out of commit order", ram_wr_addr[ENTRY_W:1]);

  a_done_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_commit_done == $past(copy_done));

  a_copy_even :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wr_en |-> !sfb_phase_odd);

  // bypass
  a_byp_is_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_byp_valid |-> sfb_q_valid[sfb_byp_stack] && head[sfb_byp_stack] == sfb_byp_entry)
  else $error("mrt_sfb: bypass flit is not the head of its queue");

  a_byp_after_keep :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_byp_valid |-> $past(
      sfb_keep_s0
  ) && $past(
      sfb_alloc_entry_s0
  ) == sfb_byp_entry);

  a_byp_held :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_byp_valid |-> ##1 $stable(
      sfb_byp_flit
  ) ##1 $stable(
      sfb_byp_flit
  ) ##1 $stable(
      sfb_byp_flit
  ) ##1 $stable(
      sfb_byp_flit
  ))
  else $error("mrt_sfb: bypass flit changed within four cycles");

  // credits
  logic cap_lowered;
  logic [NUM_STACKS*8-1:0] cap_last;
  logic [7:0] cr_model[NUM_STACKS];
  int unsigned out_model[NUM_STACKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_lowered <= 1'b0;
      cap_last <= cfg_pool_cap;
      for (int s = 0; s < NUM_STACKS; s++) begin
        cr_model[s]  <= '0;
        out_model[s] <= 0;
      end
    end else begin
      cap_last <= cfg_pool_cap;
      for (int s = 0; s < NUM_STACKS; s++) begin
        if (cfg_pool_cap[s*8+:8] < cap_last[s*8+:8]) cap_lowered <= 1'b1;
        if (sfb_clear) begin
          cr_model[s]  <= '0;
          out_model[s] <= 0;
        end else begin
          cr_model[s] <= cr_model[s] + (sfb_grant[s] ? 8'd1 : 8'd0);
          out_model[s] <= out_model[s] + (sfb_grant[s] ? 1 : 0) -
              ((sfb_keep_s0 && int'(lrx_commit_stack) == s) ? 1 : 0);
        end
      end
    end
  end

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sfb_grant));

  a_owned_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) owned_sum <= SFB_DEPTH)
  else $error("mrt_sfb: %0d entries owned, more than the depth", owned_sum);

  a_pool_within_size :
  assert property (@(posedge clk) disable iff (!rst_n) pool_used <= POOL);

  a_no_grant_during_clear :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_clear |-> sfb_grant == '0);

  generate
    for (genvar s = 0; s < NUM_STACKS; s++) begin : g_stack
      a_owned_within_cap :
      assert property (@(posedge clk) disable iff (!rst_n || cap_lowered)
          occ[s] + outs[s] <= RESERVE + cap[s])
      else $error("mrt_sfb: stack %0d owns %0d entries, above its cap", s, occ[s] + outs[s]);

      a_grant_allowed :
      assert property (@(posedge clk) disable iff (!rst_n)
          sfb_grant[s] |-> occ[s] + outs[s] < RESERVE ||
              (occ[s] + outs[s] - RESERVE < cap[s] && pool_used < POOL));

      a_count_matches_grants :
      assert property (@(posedge clk) disable iff (!rst_n) sfb_cr_count[s*8+:8] == cr_model[s])
      else $error("mrt_sfb: credit count of stack %0d is not its grants", s);

      a_outstanding_matches :
      assert property (@(posedge clk) disable iff (!rst_n) outs[s] == out_model[s])
      else $error("mrt_sfb: outstanding credits of stack %0d are not grants minus commits", s);

      // round robin: a stack that may take a credit waits at most one turn
      logic eligible;
      int unsigned waited;
      assign eligible = !sfb_clear && (occ[s] + outs[s] < RESERVE ||
          (occ[s] + outs[s] - RESERVE < cap[s] && pool_used < POOL));
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) waited <= 0;
        else waited <= (eligible && !sfb_grant[s]) ? waited + 1 : 0;
      end

      a_grant_fair :
      assert property (@(posedge clk) disable iff (!rst_n) waited < NUM_STACKS)
      else $error("mrt_sfb: stack %0d waited %0d cycles for a credit", s, waited);

      a_credit_ok :
      assert property (@(posedge clk) disable iff (!rst_n) sfb_credit_ok[s] == (outs[s] != 0));
    end
  endgenerate

  // reads: beats 0 to 3 on consecutive cycles, two cycles after acceptance
  a_ready_odd :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_rd_ready |-> sfb_phase_odd);

  a_read_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      txs_rd_valid && sfb_rd_ready |-> ##2 sfb_rd_valid && sfb_rd_idx == 2'd0
          ##1 sfb_rd_valid && sfb_rd_idx == 2'd1 ##1 sfb_rd_valid && sfb_rd_idx == 2'd2
          ##1 sfb_rd_valid && sfb_rd_idx == 2'd3)
  else $error("mrt_sfb: read beats not contiguous at the fixed latency");

  a_read_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_rd_valid && sfb_rd_idx == 2'd0 |-> $past(
      txs_rd_valid && sfb_rd_ready, 2
  ));

  a_read_entry_occupied :
  assert property (@(posedge clk) disable iff (!rst_n)
      txs_rd_valid && sfb_rd_ready |-> ent_occ[txs_rd_entry])
  else $error("mrt_sfb: read of free entry %0d", txs_rd_entry);

  // queue order and free list, as in the mrt_sfb proof
  logic [ENTRY_W-1:0] stack_order[NUM_STACKS][$];
  logic [SFB_DEPTH-1:0] ent_free_list;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STACKS; s++) stack_order[s].delete();
      ent_free_list <= '1;
    end else begin
      if (queue_pop && 32'(queue_pop_stack) < NUM_STACKS && stack_order[queue_pop_stack].size() != 0) begin
        void'(stack_order[queue_pop_stack].pop_front());
      end
      if (sfb_keep_s0 && 32'(lrx_commit_stack) < NUM_STACKS) begin
        stack_order[lrx_commit_stack].push_back(sfb_alloc_entry_s0);
      end
      if (queue_free_push) ent_free_list[queue_free_entry] <= 1'b1;
      if (sfb_keep_s0) ent_free_list[sfb_alloc_entry_s0] <= 1'b0;
    end
  end

  logic [NUM_STACKS-1:0] queued_any;
  always_comb for (int s = 0; s < NUM_STACKS; s++) queued_any[s] = stack_order[s].size() != 0;

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop && 32'(queue_pop_stack) < NUM_STACKS |->
      stack_order[queue_pop_stack].size() != 0 && pop_entry == stack_order[queue_pop_stack][0])
  else $error("mrt_sfb: stack %0d gave back entry %0d out of commit order", queue_pop_stack, pop_entry);

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_q_valid == queued_any)
  else $error("mrt_sfb: queue valid flags disagree with the commits queued");

  a_alloc_from_free_list :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_keep_s0 |-> ent_free_list[sfb_alloc_entry_s0])
  else $error("mrt_sfb: entry %0d allocated while not on the free list", sfb_alloc_entry_s0);

  a_free_list_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ent_free_list) == int'(sfb_free_count))
  else $error("mrt_sfb: free count disagrees with the free entries");

  // cover points
  cp_sfb_full :
  cover property (@(posedge clk) disable iff (!rst_n) sfb_free_count == '0);

  // parameter ends, each with a flit kept
  cp_param_stacks_1 :
  cover property (@(posedge clk) disable iff (!rst_n) NUM_STACKS == 1 && sfb_keep_s0);

  cp_param_stacks_4 :
  cover property (@(posedge clk) disable iff (!rst_n) NUM_STACKS == 4 && sfb_keep_s0);

  cp_param_sfb_16 :
  cover property (@(posedge clk) disable iff (!rst_n) SFB_DEPTH == 16 && sfb_keep_s0);

  cp_param_sfb_64 :
  cover property (@(posedge clk) disable iff (!rst_n) SFB_DEPTH == 64 && sfb_keep_s0);

endmodule

bind mrt_sfb mrt_sfb_chk #(
    .NUM_STACKS(NUM_STACKS),
    .SFB_DEPTH (SFB_DEPTH)
) u_mrt_sfb_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lrx_commit_valid  (lrx_commit_valid),
    .lrx_commit_keep   (lrx_commit_keep),
    .lrx_commit_stack  (lrx_commit_stack),
    .sfb_credit_ok     (sfb_credit_ok),
    .sfb_commit_done   (sfb_commit_done),
    .sfb_keep_s0       (sfb_keep_s0),
    .sfb_alloc_entry_s0(sfb_alloc_entry_s0),
    .sfb_land_overflow (sfb_land_overflow),
    .land_fill_ptr     (u_land.sfb_fill_ptr),
    .land_dec_ptr      (u_land.sfb_dec_ptr),
    .land_find_match   (u_land.sfb_find_match),
    .ram_wr_en         (sfb_ram_wr_en),
    .ram_wr_addr       (sfb_ram_wr_addr),
    .sfb_q_valid       (sfb_q_valid),
    .sfb_q_head        (sfb_q_head),
    .txs_q_pop         (txs_q_pop),
    .txs_q_stack       (txs_q_stack),
    .queue_pop         (u_queue.sfb_pop),
    .queue_pop_stack   (u_queue.sfb_pop_stack),
    .queue_free_push   (u_queue.sfb_free_push),
    .queue_free_entry  (u_queue.sfb_free_entry),
    .queue_flush_active(sfb_flush_active),
    .sfb_flush         (sfb_flush),
    .rply_free_valid   (rply_free_valid),
    .rply_free_entry   (rply_free_entry),
    .sfb_free_count    (sfb_free_count),
    .sfb_dropped       (sfb_dropped),
    .sfb_empty         (sfb_empty),
    .sfb_byp_valid     (sfb_byp_valid),
    .sfb_byp_stack     (sfb_byp_stack),
    .sfb_byp_entry     (sfb_byp_entry),
    .sfb_byp_flit      (sfb_byp_flit),
    .sfb_occupied      (sfb_occupied),
    .sfb_outstanding   (sfb_outstanding),
    .sfb_grant         (sfb_grant),
    .sfb_cr_count      (sfb_cr_count),
    .cfg_pool_cap      (cfg_pool_cap),
    .sfb_clear         (sfb_clear),
    .sfb_phase_odd     (sfb_phase_odd),
    .txs_rd_valid      (txs_rd_valid),
    .txs_rd_entry      (txs_rd_entry),
    .sfb_rd_ready      (sfb_rd_ready),
    .sfb_rd_valid      (sfb_rd_valid),
    .sfb_rd_idx        (sfb_rd_idx)
);
