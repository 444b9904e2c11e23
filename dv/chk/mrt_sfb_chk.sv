// Entry, credit, landing and read-timing checks for mrt_sfb.
module mrt_sfb_chk #(
    parameter int NUM_STACKS = 4,
    parameter int SFB_DEPTH = 64,
    parameter int ENTRY_W = $clog2(SFB_DEPTH),
    parameter int COUNT_W = $clog2(SFB_DEPTH + 1),
    parameter int PTR_W = 4,
    parameter int SLOTS = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    // receive side
    input logic                          rxeb_rd_valid,
    input logic [                   2:0] rxeb_rd_tag,
    input logic [                 511:0] rxeb_rd_data,
    input logic                          lrx_commit_valid,
    input logic                          lrx_commit_keep,
    input logic [                   1:0] lrx_commit_stack,
    input logic                          lrx_commit_fix,
    input logic [                  31:0] lrx_commit_fix_bytes,
    input logic [                  31:0] lrx_commit_fix_values,
    input logic [                  31:0] lrx_commit_fix_hdr,
    input logic [        NUM_STACKS-1:0] sfb_credit_ok,
    input logic                          sfb_commit_done,
    input logic                          sfb_keep_s0,
    input logic [           ENTRY_W-1:0] sfb_alloc_entry_s0,
    input logic                          sfb_land_overflow,
    input logic [             PTR_W-1:0] land_fill_ptr,
    input logic [             PTR_W-1:0] land_dec_ptr,
    input logic [             PTR_W-1:0] land_wrt_ptr,
    input logic [             PTR_W-1:0] land_rel_ptr,
    input logic                          land_release,
    input logic [             SLOTS-1:0] land_find_match,
    input logic [        SLOTS*2048-1:0] land_rows,
    input logic [                1023:0] land_rd_word,
    input logic                          ram_wr_en,
    input logic [             ENTRY_W:0] ram_wr_addr,
    input logic [                1023:0] ram_wr_data,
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
    input logic [                   1:0] sfb_rd_idx,
    input logic [                 511:0] sfb_rd_data,
    // cut-through stream and the entry held out of its queue
    input logic                          txs_ct_want,
    input logic                          txs_ct_good,
    input logic                          sfb_ct_valid,
    input logic                          sfb_ct_decided,
    input logic                          sfb_ct_clean,
    input logic [           ENTRY_W-1:0] sfb_ct_entry,
    input logic                          ct_on,
    input logic [             PTR_W-1:0] ct_ptr,
    input logic                          ct_hold_s0,
    input logic                          ct_held,
    input logic [                   1:0] ct_held_stack,
    input logic                          front_valid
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
        ent_queued[sfb_alloc_entry_s0] <= !ct_hold_s0;
      end
      if (front_valid) ent_queued[sfb_ct_entry] <= 1'b1;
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
      if (sfb_flush) begin
        ent_doomed <= ent_queued;
        if (front_valid) ent_doomed[sfb_ct_entry] <= 1'b1;
      end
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

  // Landing rows. Every row is written from the receive beat alone, in the
  // cycle that beat lands in its slot, and holds otherwise.
  localparam int FLIT_W = 2048;
  localparam int BEAT_W = 512;
  localparam int WORD_W = 1024;

  logic             land_full;
  logic             beat_write;
  logic [PTR_W-2:0] fill_slot;
  logic [PTR_W-2:0] dec_slot;
  logic [PTR_W-2:0] wrt_slot;
  logic [PTR_W-2:0] rel_slot;

  assign land_full  = (land_fill_ptr ^ land_rel_ptr) == PTR_W'(SLOTS);
  assign beat_write = rxeb_rd_valid && !rxeb_rd_tag[2] && !land_full;
  assign fill_slot  = land_fill_ptr[PTR_W-2:0];
  assign dec_slot   = land_dec_ptr[PTR_W-2:0];
  assign wrt_slot   = land_wrt_ptr[PTR_W-2:0];
  assign rel_slot   = land_rel_ptr[PTR_W-2:0];

  // The rows and beat of the previous cycle are kept here instead of in
  // $past, whose history Verilator leaves unsampled before the first check.
  logic [SLOTS*FLIT_W-1:0] rows_last;
  logic [    SLOTS*4-1:0] loads_last;
  logic [    SLOTS*4-1:0] loads;
  logic [     BEAT_W-1:0] beat_last;
  logic                   rows_primed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_primed <= 1'b0;
    end else begin
      rows_primed <= 1'b1;
      rows_last   <= land_rows;
      loads_last  <= loads;
      beat_last   <= rxeb_rd_data;
    end
  end

  generate
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_land_slot
      for (genvar row = 0; row < 4; row++) begin : g_row
        localparam int ROW_LSB = slot * FLIT_W + row * BEAT_W;

        assign loads[slot*4+row] = beat_write && int'(fill_slot) == slot &&
            int'(rxeb_rd_tag[1:0]) == row;

        always_ff @(posedge clk) begin
          if (rst_n && rows_primed) begin
            a_row_source :
            assert (loads_last[slot*4+row] ||
                    land_rows[ROW_LSB+:BEAT_W] == rows_last[ROW_LSB+:BEAT_W])
            else $error("mrt_sfb: landing slot %0d row %0d written without its receive beat", slot, row);

            a_row_value :
            assert (!loads_last[slot*4+row] || land_rows[ROW_LSB+:BEAT_W] == beat_last)
            else $error("mrt_sfb: landing slot %0d row %0d does not hold its receive beat", slot, row);
          end
        end
      end
    end
  endgenerate

  // Patch records kept here from the decisions, and the word a read of a
  // slot must give: the received pair with the error values at bytes 4 to
  // 255 XORed in, and the corrected header in place of bytes 0 to 3.
  logic        rec_fix   [SLOTS];
  logic [31:0] rec_hdr   [SLOTS];
  logic [31:0] rec_bytes [SLOTS];
  logic [31:0] rec_values[SLOTS];
  int unsigned slot_gen  [SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        rec_fix[slot]  <= 1'b0;
        slot_gen[slot] <= 0;
      end
    end else begin
      if (lrx_commit_valid) begin
        rec_fix[dec_slot]    <= lrx_commit_fix;
        rec_hdr[dec_slot]    <= lrx_commit_fix_hdr;
        rec_bytes[dec_slot]  <= lrx_commit_fix_bytes;
        rec_values[dec_slot] <= lrx_commit_fix_values;
      end
      if (land_release) slot_gen[rel_slot] <= slot_gen[rel_slot] + 1;
    end
  end

  function automatic logic [WORD_W-1:0] patched_word(input int slot, input bit pair);
    logic [WORD_W-1:0] word;
    word = land_rows[slot*FLIT_W+int'(pair)*WORD_W+:WORD_W];
    if (rec_fix[slot]) begin
      for (int k = 0; k < 4; k++) begin
        int position;
        position = int'(rec_bytes[slot][8*k+:8]);
        if (position >= 4 && position / 128 == int'(pair))
          word[8*(position%128)+:8] ^= rec_values[slot][8*k+:8];
      end
      if (!pair) word[31:0] = rec_hdr[slot];
    end
    return word;
  endfunction

  function automatic logic [31:0] received_hdr(input int slot);
    return land_rows[slot*FLIT_W+:32];
  endfunction

  // decided and not released
  function automatic bit slot_live(input int slot);
    return 3'(slot - int'(rel_slot)) < 4'(land_dec_ptr - land_rel_ptr);
  endfunction

  // decided and not yet copied
  function automatic bit slot_waiting(input int slot);
    return 3'(slot - int'(wrt_slot)) < 4'(land_dec_ptr - land_wrt_ptr);
  endfunction

  // landing reads: pair 0 in the accepting cycle, pair 1 two cycles later
  logic              land_start;
  int                find_slot;
  logic              start_d1;
  logic              land_next;
  logic              read_open;
  int                read_slot;
  int unsigned       read_gen;
  logic              fetch_check;
  logic              fetch_pair;
  logic [WORD_W-1:0] fetch_expect;
  logic [      31:0] fetch_hdr;

  assign land_start = txs_rd_valid && sfb_rd_ready && land_find_match != '0;
  assign read_open  = start_d1 || land_next;

  always_comb begin
    find_slot = 0;
    for (int slot = 0; slot < SLOTS; slot++) if (land_find_match[slot]) find_slot = slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_d1    <= 1'b0;
      land_next   <= 1'b0;
      fetch_check <= 1'b0;
    end else begin
      start_d1    <= land_start;
      land_next   <= start_d1;
      fetch_check <= land_start || land_next;
      if (land_start) begin
        read_slot    <= find_slot;
        read_gen     <= slot_gen[find_slot];
        fetch_pair   <= 1'b0;
        fetch_expect <= patched_word(find_slot, 1'b0);
        fetch_hdr    <= rec_fix[find_slot] ? rec_hdr[find_slot] : received_hdr(find_slot);
      end else if (land_next) begin
        fetch_pair   <= 1'b1;
        fetch_expect <= patched_word(read_slot, 1'b1);
      end
    end
  end

  a_find_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_find_match != '0 |-> slot_waiting(find_slot))
  else $error("mrt_sfb: lookup found slot %0d, which is not waiting for its copy", find_slot);

  a_start_live :
  assert property (@(posedge clk) disable iff (!rst_n) land_start |-> slot_live(find_slot))
  else $error("mrt_sfb: landing read of slot %0d, which is not decided or released", find_slot);

  a_next_same_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_next |-> slot_live(read_slot) && slot_gen[read_slot] == read_gen)
  else $error("mrt_sfb: landing read fetched slot %0d after its release", read_slot);

  a_land_word :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_check |-> land_rd_word == fetch_expect)
  else $error("mrt_sfb: landing read word of pair %0d is not the corrected flit", fetch_pair);

  a_land_hdr :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_check && !fetch_pair |-> land_rd_word[31:0] == fetch_hdr)
  else $error("mrt_sfb: landing read header %h, record says %h", land_rd_word[31:0], fetch_hdr);

  a_copy_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_wr_en |-> slot_live(wrt_slot) && ram_wr_data == patched_word(wrt_slot, ram_wr_addr[0]))
  else $error("mrt_sfb: RAM copy of slot %0d word %0d is not the corrected flit", wrt_slot, ram_wr_addr[0]);

  a_copy_hdr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_wr_en && !ram_wr_addr[0] |->
      ram_wr_data[31:0] == (rec_fix[wrt_slot] ? rec_hdr[wrt_slot] : received_hdr(wrt_slot)))
  else $error("mrt_sfb: RAM copy header of slot %0d is not the record's", wrt_slot);

  // A slot being decided is never read, so no read sees the record of the
  // flit that used the slot before.
  a_no_read_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_commit_valid |-> !(ram_wr_en && wrt_slot == dec_slot) &&
          !(land_start && find_slot == int'(dec_slot)) && !(land_next && read_slot == int'(dec_slot)))
  else $error("mrt_sfb: slot %0d read in its decision cycle", dec_slot);

  // release: copy written and no landing read left to fetch from the slot
  a_release_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_release |-> land_rel_ptr != land_wrt_ptr && !(read_open && read_slot == int'(rel_slot)) &&
          !(land_start && find_slot == int'(rel_slot)))
  else $error("mrt_sfb: slot %0d released before its copy or during a landing read", rel_slot);

  // no beat and no patch record into a slot while a landing read of it is in flight
  logic land_open;
  int   land_open_slot;

  assign land_open      = land_start || read_open;
  assign land_open_slot = land_start ? find_slot : read_slot;

  a_no_land_write_during_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_open |-> !(beat_write && int'(fill_slot) == land_open_slot) &&
          !(lrx_commit_valid && int'(dec_slot) == land_open_slot))
  else $error("mrt_sfb: landing slot %0d written while a read of it is in flight", land_open_slot);

  // credits
  logic [7:0] cr_model[NUM_STACKS];
  int unsigned out_model[NUM_STACKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STACKS; s++) begin
        cr_model[s]  <= '0;
        out_model[s] <= 0;
      end
    end else begin
      for (int s = 0; s < NUM_STACKS; s++) begin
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

  // POOL_CAP can be lowered at any time and takes nothing back, so a stack above its new
  // cap keeps what it owns but takes no grant. Its ceiling is what it owned, with a grant
  // the cap of that cycle allowed, when the cap was still higher, and follows it down to
  // 4 + cap. The cap term is the one of the cycle checked, which a flop set on the change
  // would see a cycle late.
  int unsigned owned[NUM_STACKS];
  int unsigned ceiling[NUM_STACKS];
  int unsigned kept[NUM_STACKS];
  int unsigned kept_next[NUM_STACKS];

  always_comb begin
    for (int s = 0; s < NUM_STACKS; s++) begin
      owned[s] = occ[s] + outs[s];
      ceiling[s] = (kept[s] > RESERVE + cap[s]) ? kept[s] : RESERVE + cap[s];
      kept_next[s] = owned[s] + ((sfb_grant[s] && owned[s] < RESERVE + cap[s]) ? 1 : 0);
      if (kept_next[s] > ceiling[s]) kept_next[s] = ceiling[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) for (int s = 0; s < NUM_STACKS; s++) kept[s] <= 0;
    else for (int s = 0; s < NUM_STACKS; s++) kept[s] <= kept_next[s];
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
      assert property (@(posedge clk) disable iff (!rst_n) owned[s] <= ceiling[s])
      else
        $error("mrt_sfb: stack %0d owns %0d entries, above its cap (%0d allowed)", s, owned[s],
               ceiling[s]);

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

  // reads in flight, from the request of pair 0 to the fetch of pair 1
  logic               flight_accept;
  logic [        2:0] flight_age;
  logic [ENTRY_W-1:0] flight_entry;
  logic               flight_land;
  logic               flight_open;
  logic [ENTRY_W-1:0] flight_open_entry;
  logic               flight_open_land;

  assign flight_accept     = txs_rd_valid && sfb_rd_ready;
  assign flight_open       = flight_accept || flight_age[1:0] != 2'b00;
  assign flight_open_entry = flight_accept ? txs_rd_entry : flight_entry;
  assign flight_open_land  = flight_accept ? land_find_match != '0 : flight_land;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_age <= 3'b000;
    end else begin
      flight_age <= {flight_age[1:0], flight_accept};
      if (flight_accept) begin
        flight_entry <= txs_rd_entry;
        flight_land  <= land_find_match != '0;
      end
    end
  end

  a_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n) flight_accept |-> flight_age[1:0] == 2'b00)
  else $error("mrt_sfb: read of entry %0d accepted while another is in flight", txs_rd_entry);

  a_no_alloc_during_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_open && sfb_keep_s0 |-> sfb_alloc_entry_s0 != flight_open_entry)
  else $error("mrt_sfb: entry %0d allocated again while a read of it is in flight", sfb_alloc_entry_s0);

  // A landing read often overlaps the RAM copy of its own flit, which it does
  // not look at, so RAM writes are held against RAM reads only.
  a_no_copy_during_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_open && !flight_open_land && ram_wr_en |-> ram_wr_addr[ENTRY_W:1] != flight_open_entry)
  else $error("mrt_sfb: RAM write to entry %0d while a read of it is in flight", flight_open_entry);

  cp_sfb_read_own_copy :
  cover property (@(posedge clk) disable iff (!rst_n)
      flight_open && flight_open_land && ram_wr_en && ram_wr_addr[ENTRY_W:1] == flight_open_entry);

  // flight_entry still names the read's entry in the cycle after the window,
  // because no read can be accepted in that cycle
  cp_sfb_free_near_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      queue_free_push && (flight_open || flight_age[2]) && queue_free_entry == flight_open_entry);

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
      if (front_valid && 32'(ct_held_stack) < NUM_STACKS) begin
        stack_order[ct_held_stack].push_front(sfb_ct_entry);
      end
      if (sfb_keep_s0 && !ct_hold_s0 && 32'(lrx_commit_stack) < NUM_STACKS) begin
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

  // Cut-through stream. A stream beat is the receive beat of the cycle
  // before, with no patch record applied, because its slot is not decided.
  // A kept flit of the stream stays out of its queue until the copy is
  // settled, and goes to the head of its queue unless the copy was good.
  logic [2:0] tag_last;

  always_ff @(posedge clk) tag_last <= rxeb_rd_tag;

  a_ct_stream_raw :
  assert property (@(posedge clk) disable iff (!rst_n || !rows_primed)
      sfb_ct_valid |-> !sfb_rd_valid && sfb_rd_data == beat_last && sfb_rd_idx == tag_last[1:0])
  else $error("mrt_sfb: stream beat %0d is not the receive beat", sfb_rd_idx);

  a_ct_stream_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_ct_valid |-> $past(txs_ct_want))
  else $error("mrt_sfb: stream beat without a cut-through request");

  a_ct_undecided :
  assert property (@(posedge clk) disable iff (!rst_n)
      ct_on && !sfb_ct_decided |-> !slot_live(int'(ct_ptr[PTR_W-2:0])) || ct_ptr == land_dec_ptr)
  else $error("mrt_sfb: stream slot decided without its decision reported");

  a_ct_held_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      ct_held |-> ent_occ[sfb_ct_entry] && !ent_queued[sfb_ct_entry])
  else $error("mrt_sfb: cut-through entry %0d sits in its queue", sfb_ct_entry);

  a_ct_hold_is_stream :
  assert property (@(posedge clk) disable iff (!rst_n) ct_hold_s0 |-> ct_on && txs_ct_want && sfb_keep_s0);

  // The stream seen from outside: the stack of its header, taken from the
  // stream beat 0, and any receive beat after the start that is not the
  // next beat of the flit. Beat 0 leaves the port a cycle after it lands, so
  // the beat landing in that cycle is the first one to compare.
  logic       rx_start;
  logic       rx_open;
  logic [1:0] rx_expect;
  logic       rx_in_order;
  logic       stream_open;
  logic [1:0] stream_expect;
  logic       stream_broken;
  logic [1:0] stream_stack;

  assign rx_start = sfb_ct_valid && sfb_rd_idx == 2'd0;
  assign rx_open = rx_start || stream_open;
  assign rx_expect = rx_start ? 2'd1 : stream_expect;
  assign rx_in_order = !rxeb_rd_tag[2] && !sfb_land_overflow && rxeb_rd_tag[1:0] == rx_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_open   <= 1'b0;
      stream_broken <= 1'b0;
    end else begin
      if (rx_start) stream_broken <= 1'b0;
      if (rx_start) stream_stack <= sfb_rd_data[3:2];
      if (rx_open && rxeb_rd_valid && rx_in_order) begin
        stream_open   <= rx_expect != 2'd3;
        stream_expect <= rx_expect + 2'd1;
      end else if (rx_open && rxeb_rd_valid) begin
        stream_open   <= 1'b0;
        stream_broken <= 1'b1;
      end else begin
        stream_open <= rx_open;
        if (rx_start) stream_expect <= rx_expect;
      end
    end
  end

  a_ct_hold_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      ct_hold_s0 |-> !lrx_commit_fix && lrx_commit_stack == stream_stack && !stream_broken)
  else $error("mrt_sfb: cut-through flit held though it cannot go out good");

  a_ct_front_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_valid |-> ct_held && !txs_ct_good && (!txs_ct_want || sfb_flush))
  else $error("mrt_sfb: entry %0d pushed at a queue head without a settled copy", sfb_ct_entry);

  a_ct_front_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n) front_valid |-> !queue_pop);

  a_ct_good_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      txs_ct_good |-> $past(sfb_ct_decided && sfb_ct_clean) && !txs_ct_want)
  else $error("mrt_sfb: good cut-through copy of a flit not kept clean");

  a_ct_clean_held :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_ct_clean |-> ct_held || $past(sfb_flush))
  else $error("mrt_sfb: clean cut-through flit not held out of its queue");

  a_ct_held_not_popped :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop && ct_held |-> pop_entry != sfb_ct_entry)
  else $error("mrt_sfb: cut-through entry %0d handed out from its queue while held", sfb_ct_entry);

  a_ct_good_held :
  assert property (@(posedge clk) disable iff (!rst_n) txs_ct_good |-> ct_held)
  else $error("mrt_sfb: good cut-through copy without a held entry");

  a_ct_front_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      ct_held && !txs_ct_good && (!txs_ct_want || sfb_flush) |-> front_valid)
  else $error("mrt_sfb: entry %0d not back in its queue after its copy was given up", sfb_ct_entry);

  // Serial and stack of every kept flit, to tell the flits committed before
  // a held one from those after it.
  longint unsigned keep_serial;
  longint unsigned ent_serial[SFB_DEPTH];
  logic [1:0] ent_stack[SFB_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_serial <= 0;
    end else if (sfb_keep_s0) begin
      keep_serial <= keep_serial + 1;
      ent_serial[sfb_alloc_entry_s0] <= keep_serial;
      ent_stack[sfb_alloc_entry_s0] <= lrx_commit_stack;
    end
  end

  logic front_earlier;
  logic front_later;

  always_comb begin
    front_earlier = 1'b0;
    front_later   = 1'b0;
    if (int'(sfb_ct_entry) < SFB_DEPTH) begin
      for (int e = 0; e < SFB_DEPTH; e++) begin
        if (ent_queued[e] && ent_stack[e] == ct_held_stack) begin
          if (ent_serial[e] < ent_serial[sfb_ct_entry]) front_earlier = 1'b1;
          if (ent_serial[e] > ent_serial[sfb_ct_entry]) front_later = 1'b1;
        end
      end
    end
  end

  a_ct_rejoin_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) front_valid |-> !front_earlier)
  else $error("mrt_sfb: entry %0d rejoins stack %0d ahead of a flit committed before it", sfb_ct_entry,
              ct_held_stack);

  // the rejoin of the cycle before
  logic               front_last;
  logic [        1:0] front_stack_last;
  logic [ENTRY_W-1:0] front_entry_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_last <= 1'b0;
    end else begin
      front_last       <= front_valid;
      front_stack_last <= ct_held_stack;
      front_entry_last <= sfb_ct_entry;
    end
  end

  a_ct_rejoin_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_last |-> sfb_q_valid[front_stack_last] && head[front_stack_last] == front_entry_last)
  else $error("mrt_sfb: entry %0d is not at the head of stack %0d after its rejoin", front_entry_last,
              front_stack_last);

  cp_ct_front :
  cover property (@(posedge clk) disable iff (!rst_n) front_valid && !sfb_flush);

  cp_ct_front_later :
  cover property (@(posedge clk) disable iff (!rst_n) front_valid && !sfb_flush && front_later);

  cp_ct_moved_behind :
  cover property (@(posedge clk) disable iff (!rst_n)
      sfb_keep_s0 && ct_on && !sfb_ct_decided && ct_ptr == land_dec_ptr && lrx_commit_stack != stream_stack &&
          sfb_q_valid[lrx_commit_stack]);

  cp_ct_rejoin_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
      front_last && txs_q_pop && txs_q_stack == front_stack_last && head[txs_q_stack] == front_entry_last);

  cp_ct_settled_good :
  cover property (@(posedge clk) disable iff (!rst_n) txs_ct_good);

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
    .clk                  (clk),
    .rst_n                (rst_n),
    .rxeb_rd_valid        (rxeb_rd_valid),
    .rxeb_rd_tag          (rxeb_rd_tag),
    .rxeb_rd_data         (rxeb_rd_data),
    .lrx_commit_valid     (lrx_commit_valid),
    .lrx_commit_keep      (lrx_commit_keep),
    .lrx_commit_stack     (lrx_commit_stack),
    .lrx_commit_fix       (lrx_commit_fix),
    .lrx_commit_fix_bytes (lrx_commit_fix_bytes),
    .lrx_commit_fix_values(lrx_commit_fix_values),
    .lrx_commit_fix_hdr   (lrx_commit_fix_hdr),
    .sfb_credit_ok     (sfb_credit_ok),
    .sfb_commit_done   (sfb_commit_done),
    .sfb_keep_s0       (sfb_keep_s0),
    .sfb_alloc_entry_s0(sfb_alloc_entry_s0),
    .sfb_land_overflow (sfb_land_overflow),
    .land_fill_ptr     (u_land.sfb_fill_ptr),
    .land_dec_ptr      (u_land.sfb_dec_ptr),
    .land_wrt_ptr      (u_land.sfb_wrt_ptr),
    .land_rel_ptr      (u_land.sfb_rel_ptr),
    .land_release      (u_land.sfb_release),
    .land_find_match   (u_land.sfb_find_match),
    .land_rows         (u_land.sfb_land_rows),
    .land_rd_word      (u_land.sfb_land_rd_word),
    .ram_wr_en         (sfb_ram_wr_en),
    .ram_wr_addr       (sfb_ram_wr_addr),
    .ram_wr_data       (sfb_ram_wr_data),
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
    .sfb_rd_idx        (sfb_rd_idx),
    .sfb_rd_data       (sfb_rd_data),
    .txs_ct_want       (txs_ct_want),
    .txs_ct_good       (txs_ct_good),
    .sfb_ct_valid      (sfb_ct_valid),
    .sfb_ct_decided    (sfb_ct_decided),
    .sfb_ct_clean      (sfb_ct_clean),
    .sfb_ct_entry      (sfb_ct_entry),
    .ct_on             (sfb_ct_on),
    .ct_ptr            (u_land.sfb_ct_ptr_q),
    .ct_hold_s0        (sfb_ct_hold_s0),
    .ct_held           (sfb_ct_held_q),
    .ct_held_stack     (sfb_ct_held_stack_q),
    .front_valid       (sfb_front_valid)
);
