// Formal harness for mrt_sfb with two stacks: entry and credit bookkeeping,
// the cut-through hold and rejoin, and reads against landing and RAM writes.
//
// Every input is free, limited to what mrt_lrx, mrt_txs, mrt_rply and mrt_trn
// promise at the boundary, and each assumption names the rule it stands for.
// The landing rows, the landing read word and the RAM hold data only. The
// script cuts them to free values, so a data check here holds for any
// content they have.
module mrt_sfb_fv #(
    parameter NUM_STACKS = 2,
    parameter SFB_DEPTH  = 16
) (
    input wire                    clk,
    // mrt_lrx
    input wire                    beat_valid,
    input wire [             2:0] beat_tag,
    input wire [           511:0] beat_data,
    input wire                    commit_valid,
    input wire                    commit_keep,
    input wire [             1:0] commit_stack,
    input wire                    commit_fix,
    input wire [            31:0] fix_bytes,
    input wire [            31:0] fix_values,
    input wire [            31:0] fix_hdr,
    // mrt_txs
    input wire                    pop,
    input wire [             1:0] pop_stack,
    input wire                    read_valid,
    input wire [             3:0] read_entry,
    input wire                    ct_want,
    input wire                    ct_good,
    input wire                    ct_take,
    input wire                    ct_wire,
    input wire                    hop_up,
    // mrt_rply
    input wire                    free_valid,
    input wire [             3:0] free_entry,
    // configuration and hop events
    input wire [NUM_STACKS*8-1:0] cap_in,
    input wire                    clear,
    input wire                    flush
);

  localparam ENTRY_W = $clog2(SFB_DEPTH);
  localparam COUNT_W = $clog2(SFB_DEPTH + 1);
  localparam RESERVE = 4;
  localparam POOL = SFB_DEPTH - RESERVE * NUM_STACKS;
  localparam SLOTS = 8;
  localparam PTR_W = 4;

  // free, queued on a stack, handed to mrt_txs and mrt_rply, or held out of
  // its queue by a cut-through stream
  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_QUEUED = 2'd1;
  localparam [1:0] ST_HELD = 2'd2;
  localparam [1:0] ST_STREAM = 2'd3;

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
  wire                          sfb_rd_ready;
  wire                          sfb_rd_valid;
  wire [                   1:0] sfb_rd_idx;
  wire [                 511:0] sfb_rd_data;
  wire                          sfb_ct_valid;
  wire                          sfb_ct_first;
  wire                          sfb_ct_decided;
  wire                          sfb_ct_clean;
  wire [           ENTRY_W-1:0] sfb_ct_entry;

  /* verilator lint_off PINCONNECTEMPTY */  // status outputs unused
  mrt_sfb #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH)
  ) u_sfb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rxeb_rd_valid        (beat_valid),
      .rxeb_rd_tag          (beat_tag),
      .rxeb_rd_data         (beat_data),
      .lrx_commit_valid     (commit_valid),
      .lrx_commit_keep      (commit_keep),
      .lrx_commit_stack     (commit_stack),
      .lrx_commit_fix       (commit_fix),
      .lrx_commit_fix_bytes (fix_bytes),
      .lrx_commit_fix_values(fix_values),
      .lrx_commit_fix_hdr   (fix_hdr),
      .sfb_credit_ok        (sfb_credit_ok),
      .sfb_commit_done      (),
      .sfb_q_valid          (sfb_q_valid),
      .sfb_q_head           (sfb_q_head),
      .txs_q_pop            (pop),
      .txs_q_stack          (pop_stack),
      .txs_rd_valid         (read_valid),
      .txs_rd_entry         (read_entry),
      .sfb_rd_ready         (sfb_rd_ready),
      .sfb_rd_valid         (sfb_rd_valid),
      .sfb_rd_idx           (sfb_rd_idx),
      .sfb_rd_data          (sfb_rd_data),
      .txs_ct_want          (ct_want),
      .txs_ct_good          (ct_good),
      .sfb_ct_valid         (sfb_ct_valid),
      .sfb_ct_first         (sfb_ct_first),
      .sfb_ct_decided       (sfb_ct_decided),
      .sfb_ct_clean         (sfb_ct_clean),
      .sfb_ct_entry         (sfb_ct_entry),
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

  // unit state read by the proof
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
  wire                          ct_on = u_sfb.sfb_ct_on;
  wire                          ct_hold = u_sfb.sfb_ct_hold_s0;
  wire                          ct_held = u_sfb.sfb_ct_held_q;
  wire [                   1:0] ct_held_stack = u_sfb.sfb_ct_held_stack_q;
  wire                          front_valid = u_sfb.sfb_front_valid;
  wire                          find_hit = u_sfb.sfb_find_hit;
  wire [             SLOTS-1:0] find_match = u_sfb.u_land.sfb_find_match;
  wire [             PTR_W-1:0] fill_ptr = u_sfb.u_land.sfb_fill_ptr;
  wire [             PTR_W-1:0] dec_ptr = u_sfb.u_land.sfb_dec_ptr;
  wire [             PTR_W-1:0] rel_ptr = u_sfb.u_land.sfb_rel_ptr;
  wire                          ram_wr_en = u_sfb.sfb_ram_wr_en;
  wire [             ENTRY_W:0] ram_wr_addr = u_sfb.sfb_ram_wr_addr;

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

  wire [ENTRY_W-1:0] pop_head = head[unit_pop_stack[0]];

  // Shadow of every entry, with its commit serial, and each stack queue as an
  // array, head first.
  reg [        1:0] state      [ 0:SFB_DEPTH-1];
  reg [        1:0] stack_of   [ 0:SFB_DEPTH-1];
  reg [ENTRY_W-1:0] position   [ 0:SFB_DEPTH-1];
  reg [ENTRY_W-1:0] ring_pos   [ 0:SFB_DEPTH-1];
  reg [        4:0] serial_of  [ 0:SFB_DEPTH-1];
  reg               doomed     [ 0:SFB_DEPTH-1];
  reg [ENTRY_W-1:0] shadow_q0  [ 0:SFB_DEPTH-1];
  reg [ENTRY_W-1:0] shadow_q1  [ 0:SFB_DEPTH-1];
  reg [        4:0] serial;

  // cut-through as mrt_txs runs it: the stream taken (PEND and SEND, and the
  // cycle want falls in), its first beat on the wire (SEND), and the stack
  // of the header it took
  reg               txs_took;
  reg               txs_sent;
  reg [        1:0] txs_stack;
  reg               txs_pend_last;
  reg               txs_pend_kept;
  reg               txs_pend_ok_last;
  reg               txs_offer_left;
  reg               hop_up_last;
  reg               want_last;
  reg               settled_last;

  wire              txs_offer = !txs_took && ct_want && sfb_ct_valid && sfb_rd_idx == 2'd0;
  wire              txs_pend = txs_took && !txs_sent && ct_want;
  wire              txs_pend_ok = txs_stack < NUM_STACKS && !sfb_q_valid[txs_stack[0]] &&
      (sfb_ct_decided ? sfb_ct_clean : sfb_ct_first);

  always @(posedge clk) begin
    if (!rst_n) begin
      txs_took         <= 1'b0;
      txs_sent         <= 1'b0;
      txs_pend_last    <= 1'b0;
      txs_pend_kept    <= 1'b0;
      txs_pend_ok_last <= 1'b0;
      txs_offer_left   <= 1'b0;
      hop_up_last      <= 1'b0;
      want_last        <= 1'b0;
      settled_last     <= 1'b0;
    end else begin
      txs_took         <= ct_take || (txs_took && ct_want);
      txs_sent         <= (ct_take || (txs_took && ct_want)) && (txs_sent || ct_wire);
      txs_pend_last    <= txs_pend;
      txs_pend_kept    <= txs_pend && !ct_wire;
      txs_pend_ok_last <= txs_pend_ok;
      txs_offer_left   <= txs_offer && !ct_take;
      hop_up_last      <= hop_up;
      want_last        <= ct_want;
      settled_last     <= sfb_ct_decided && sfb_ct_clean;
    end
    if (ct_take) txs_stack <= sfb_rd_data[3:2];
  end

  // receive framing, the header stack of each landing slot, and whether a
  // skip beat came inside its flit
  reg [1:0] frame_idx;
  reg       frame_skipped;
  reg [1:0] slot_stack   [0:SLOTS-1];
  reg       slot_skipped [0:SLOTS-1];

  wire      land_full = (fill_ptr ^ rel_ptr) == 4'b1000;
  wire      skip_inside = beat_valid && beat_tag[2] && frame_idx != 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_idx     <= 2'd0;
      frame_skipped <= 1'b0;
    end else begin
      if (beat_valid && !beat_tag[2]) frame_idx <= frame_idx + 1'b1;
      if (beat_valid && beat_tag == 3'b000) frame_skipped <= 1'b0;
      else if (skip_inside) frame_skipped <= 1'b1;
    end
    if (beat_valid && beat_tag == 3'b000 && !land_full) slot_stack[fill_ptr[2:0]] <= beat_data[3:2];
    if (beat_valid && beat_tag == 3'b011 && !land_full) slot_skipped[fill_ptr[2:0]] <= frame_skipped;
  end

  // reads in flight, from the request of pair 0 to the fetch of pair 1
  reg  [        2:0] flight_age;
  reg  [ENTRY_W-1:0] flight_entry;
  reg                flight_land;
  reg  [  SLOTS-1:0] flight_slot;

  wire               flight_accept = read_valid && sfb_rd_ready;
  wire               flight_open = flight_accept || flight_age[1:0] != 2'b00;
  wire [ENTRY_W-1:0] flight_open_entry = flight_accept ? read_entry : flight_entry;
  wire               flight_open_land = flight_accept ? find_hit : flight_land;
  wire [  SLOTS-1:0] flight_open_slot = flight_accept ? find_match : flight_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_age <= 3'b000;
    end else begin
      flight_age <= {flight_age[1:0], flight_accept};
    end
    if (flight_accept) begin
      flight_entry <= read_entry;
      flight_land  <= find_hit;
      flight_slot  <= find_match;
    end
  end

  // environment
  always @* begin
    if (rst_n) begin
      // mrt_lrx: a keep needs a credit
      assume (!(commit_valid && commit_keep) || (commit_stack < NUM_STACKS && sfb_credit_ok[commit_stack[0]]));

`ifdef LANDING
      // mrt_rxeb and mrt_port: flit beats in index order, skip beats between
      assume (!beat_valid || beat_tag[2] || beat_tag[1:0] == frame_idx);

      // mrt_lrx: every decision has a landed flit, and a flit without a
      // correction keeps the stack of its received header
      assume (!commit_valid || dec_ptr != fill_ptr);
      assume (!commit_valid || commit_fix || commit_stack == slot_stack[dec_ptr[2:0]]);
`else
      // No beats land, so decisions come as often as every cycle and the
      // landing ring is not checked. The stream never starts.
      assume (!beat_valid);
`endif

      // mrt_txs: a take pops a non-empty queue outside a flush drain and reads
      // the head it pops, every read waits for sfb_rd_ready, and no flit is
      // chosen while a stream is taken or in the cycle it ends
      assume (!pop || (pop_stack < NUM_STACKS && sfb_q_valid[pop_stack[0]] && !flush_active));
      assume (!pop || (read_valid && read_entry == head[pop_stack[0]]));
      assume (!read_valid || sfb_rd_ready);
      assume (!pop || !txs_took);

      // mrt_rply: a replay reads a descriptor on the ring, a free names one,
      // and an entry leaves the ring two cycles after a replay read of it at
      // the earliest
      assume (!read_valid || pop || (read_entry < SFB_DEPTH && state[read_entry] == ST_HELD));
      assume (!free_valid || (free_entry < SFB_DEPTH && state[free_entry] == ST_HELD));
      assume (!free_valid || !(flight_accept && read_entry == free_entry));
      assume (!free_valid || !(flight_age[0] && flight_entry == free_entry));

      // mrt_trn: a link down drops trn_active, the txs_enable of mrt_txs
      assume (!flush || !hop_up);

      // mrt_txs: want and the good push both stop a cycle after txs_enable
      assume (hop_up_last || (!ct_want && !ct_good));

      // mrt_txs: beat 0 of a stream is taken only while idle, armed and not
      // reading, and an offer it does not take means it was not armed
      assume (!ct_take || (txs_offer && !read_valid));
      assume (!txs_offer_left || !ct_want);

      // mrt_txs: PEND goes on only while the start rules hold (stack queue
      // of the header empty, flit first or decided clean), except in the
      // cycle the first beat goes out, which follows a PEND cycle
      assume (!txs_pend_kept || !ct_want || txs_pend_ok_last);
      assume (!ct_wire || (txs_pend && txs_pend_last));

      // mrt_txs: good comes with the fall of want after the last beat of a
      // copy on the wire, only for a flit decided kept clean
      assume (!ct_good || (want_last && !ct_want && txs_sent && settled_last));
    end
  end

  // stream hold as the boundary settles it
  reg               stream_held;
  reg [ENTRY_W-1:0] stream_entry;
  reg [        1:0] stream_stack;

  wire              rejoin = stream_held && (!ct_want || flush) && !ct_good;
  wire              handed = stream_held && ct_good;

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_held <= 1'b0;
    end else begin
      stream_held <= ct_hold || (stream_held && !rejoin && !handed);
    end
    if (ct_hold) begin
      stream_entry <= alloc;
      stream_stack <= commit_stack;
    end
  end

  // pops and pushes this cycle, by txs, the flush drain, a rejoin or a commit
  wire               pop0 = unit_pop && unit_pop_stack == 2'd0 && queued[0] != 0;
  wire               pop1 = unit_pop && unit_pop_stack == 2'd1 && queued[1] != 0;
  wire [ENTRY_W-1:0] popped = unit_pop_stack[0] ? shadow_q1[0] : shadow_q0[0];
  wire               rejoin0 = rejoin && stream_stack == 2'd0;
  wire               rejoin1 = rejoin && stream_stack == 2'd1;
  wire               queue0 = keep && !ct_hold && commit_stack == 2'd0;
  wire               queue1 = keep && !ct_hold && commit_stack == 2'd1;
  wire               keep0 = keep && commit_stack == 2'd0;
  wire               keep1 = keep && commit_stack == 2'd1;
  wire [COUNT_W-1:0] base0 = queued[0] - pop0 + rejoin0;
  wire [COUNT_W-1:0] base1 = queued[1] - pop1 + rejoin1;

  integer entry;
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      serial <= 5'd0;
      for (entry = 0; entry < SFB_DEPTH; entry = entry + 1) begin
        state[entry]     <= ST_FREE;
        stack_of[entry]  <= 2'd0;
        position[entry]  <= 0;
        ring_pos[entry]  <= entry;
        serial_of[entry] <= 5'd0;
        doomed[entry]    <= 1'b0;
      end
    end else begin
      // flits queued at a flush, and a held one rejoining then, are dropped
      for (entry = 0; entry < SFB_DEPTH; entry = entry + 1) begin
        if (flush) doomed[entry] <= state[entry] == ST_QUEUED;
      end
      if (rejoin && flush) doomed[stream_entry] <= 1'b1;
      if (unit_pop) doomed[popped] <= 1'b0;

      for (entry = 0; entry < SFB_DEPTH; entry = entry + 1) begin
        if (state[entry] == ST_QUEUED && stack_of[entry] == 2'd0) begin
          position[entry] <= position[entry] - pop0 + rejoin0;
        end
        if (state[entry] == ST_QUEUED && stack_of[entry] == 2'd1) begin
          position[entry] <= position[entry] - pop1 + rejoin1;
        end
      end
      if (unit_pop) state[popped] <= drain ? ST_FREE : ST_HELD;
      if (drain) ring_pos[popped] <= free_wr;
      if (free_valid) begin
        state[free_entry]    <= ST_FREE;
        ring_pos[free_entry] <= free_wr;
      end
      if (rejoin) begin
        state[stream_entry]    <= ST_QUEUED;
        position[stream_entry] <= 0;
      end
      if (handed) state[stream_entry] <= ST_HELD;
      if (keep) begin
        serial           <= serial + 1'b1;
        serial_of[alloc] <= serial;
        state[alloc]     <= ct_hold ? ST_STREAM : ST_QUEUED;
        stack_of[alloc]  <= commit_stack;
        position[alloc]  <= commit_stack[0] ? base1 : base0;
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SFB_DEPTH; slot = slot + 1) begin
      if (rejoin0) shadow_q0[slot] <= (slot == 0) ? stream_entry : shadow_q0[slot-1];
      else if (pop0) shadow_q0[slot] <= (slot + 1 < SFB_DEPTH) ? shadow_q0[slot+1] : shadow_q0[slot];
      if (rejoin1) shadow_q1[slot] <= (slot == 0) ? stream_entry : shadow_q1[slot-1];
      else if (pop1) shadow_q1[slot] <= (slot + 1 < SFB_DEPTH) ? shadow_q1[slot+1] : shadow_q1[slot];
      if (queue0 && slot == base0) shadow_q0[slot] <= alloc;
      if (queue1 && slot == base1) shadow_q1[slot] <= alloc;
    end
  end

  // census of the shadow, and flits of the held flit's stack queued ahead of it
  reg [COUNT_W-1:0] count_free;
  reg [COUNT_W-1:0] count_queued0;
  reg [COUNT_W-1:0] count_queued1;
  reg [COUNT_W-1:0] count_owned0;
  reg [COUNT_W-1:0] count_owned1;
  reg               earlier_queued;
  reg               later_queued;
  reg               any_doomed;

  always @* begin
    count_free = 0;
    count_queued0 = 0;
    count_queued1 = 0;
    count_owned0 = 0;
    count_owned1 = 0;
    earlier_queued = 1'b0;
    later_queued = 1'b0;
    any_doomed = 1'b0;
    for (entry = 0; entry < SFB_DEPTH; entry = entry + 1) begin
      any_doomed = any_doomed | doomed[entry];
      count_free = count_free + (state[entry] == ST_FREE);
      count_queued0 = count_queued0 + (state[entry] == ST_QUEUED && stack_of[entry] == 2'd0);
      count_queued1 = count_queued1 + (state[entry] == ST_QUEUED && stack_of[entry] == 2'd1);
      count_owned0 = count_owned0 + (state[entry] != ST_FREE && stack_of[entry] == 2'd0);
      count_owned1 = count_owned1 + (state[entry] != ST_FREE && stack_of[entry] == 2'd1);
      if (state[entry] == ST_QUEUED && stack_of[entry] == stream_stack &&
          serial_of[entry] < serial_of[stream_entry]) begin
        earlier_queued = 1'b1;
      end
      if (state[entry] == ST_QUEUED && stack_of[entry] == stream_stack &&
          serial_of[entry] > serial_of[stream_entry]) begin
        later_queued = 1'b1;
      end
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

  // landing writes: beats into the fill slot, patch records into the decided one
  wire [SLOTS-1:0] beat_slot = (beat_valid && !beat_tag[2] && !land_full) ?
      (8'd1 << fill_ptr[2:0]) : 8'd0;
  wire [SLOTS-1:0] record_slot = commit_valid ? (8'd1 << dec_ptr[2:0]) : 8'd0;
  wire [SLOTS-1:0] release_slot = u_sfb.u_land.sfb_release ? (8'd1 << rel_ptr[2:0]) : 8'd0;

  // the rejoin of the cycle before, and the receive beat
  reg               front_last;
  reg [        1:0] front_stack_last;
  reg [ENTRY_W-1:0] front_entry_last;
  reg [      511:0] beat_last;
  reg [        1:0] tag_last;
  reg               flush_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      front_last <= 1'b0;
      flush_last <= 1'b0;
    end else begin
      front_last <= front_valid;
      flush_last <= flush;
    end
    front_stack_last <= ct_held_stack;
    front_entry_last <= sfb_ct_entry;
    beat_last        <= beat_data;
    tag_last         <= beat_tag[1:0];
  end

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

      // every keep gets an entry, and every entry is free, queued, handed
      // out or held by the stream
      assert (!(commit_valid && commit_keep) || keep);
      assert (!keep || state[alloc] == ST_FREE);
      assert (count_free == free_count);
      assert (count_queued0 == queued[0]);
      assert (count_queued1 == queued[1]);
      assert (count_owned0 == occ0);
      assert (count_owned1 == occ1);
      assert (free_rd < SFB_DEPTH && free_wr < SFB_DEPTH && free_count <= SFB_DEPTH);
      assert (free_wr == ring_wrap);

      // flush drain: only flits queued at the flush are dropped, all of them
      assert (drops[0] <= queued[0] && drops[1] <= queued[1]);
      assert (flush_active || (drops[0] == 0 && drops[1] == 0));
      assert (!drain || doomed[popped]);
      assert (flush_active || flush || !any_doomed);

      // cut-through hold: only the kept flit of a stream, out of its queue
      // and never handed out from it until it settles, then handed out for
      // a good copy and back at the head of its queue otherwise (CT-2)
      assert (!ct_hold || (ct_on && ct_want && keep));
      assert (ct_held == stream_held);
      assert (!ct_held || (sfb_ct_entry == stream_entry && ct_held_stack == stream_stack));
      assert (!ct_held || state[sfb_ct_entry] == ST_STREAM);
      assert (!(unit_pop && ct_held && pop_head == sfb_ct_entry));
      assert (!sfb_ct_clean || ct_held || flush_last);
      assert (!ct_good || ct_held);
      assert (front_valid == rejoin);
      assert (!(front_valid && unit_pop));
      if (front_last) assert (sfb_q_valid[front_stack_last[0]] && head[front_stack_last[0]] == front_entry_last);
`ifdef CT_ORDER
      assert (!(front_valid && earlier_queued));
`endif

      // no new owner for an entry being read
      assert (!(flight_open && keep && alloc == flight_open_entry));

`ifdef LANDING
      // only a flit that can still go out good is held: kept without a
      // correction, under the stack of the header mrt_txs took, and with no
      // skip beat inside it
      assert (!ct_hold || (txs_took && !commit_fix && commit_stack == txs_stack && !slot_skipped[dec_ptr[2:0]]));

      // stream beats are the receive beat of the cycle before, unpatched (CT-3)
      if (sfb_ct_valid) assert (!sfb_rd_valid && sfb_rd_idx == tag_last && sfb_rd_data == beat_last);

      // No RAM write to an entry, and no beat or patch record into a landing
      // slot, while a read of it is in flight. The ring of 8 slots cannot
      // wrap within the bound, so the slot is also checked not to be released.
      assert (!(flight_open && !flight_open_land && ram_wr_en && ram_wr_addr[ENTRY_W:1] == flight_open_entry));
      assert (!(flight_open && flight_open_land && (flight_open_slot & (beat_slot | record_slot)) != 0));
      assert (!(flight_open && flight_open_land && (flight_open_slot & release_slot) != 0));
`endif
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
          assert (state[entry_index] != ST_STREAM || (stream_held && stream_entry == entry_index));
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

  // reachable with beats: a good and a nullified cut-through copy, a rejoin
  // ahead of a later flit and in a flush, a stream flit whose correction moved
  // it to a stack with a flit queued, the rejoined flit taken again, a
  // landing read beside its own RAM copy, and a release held by a landing
  // read. Without beats: a full buffer, stack 0 at its reserve and cap with
  // the pool exhausted while stack 1 still holds credit, a flush that drops
  // flits, and a free in the last cycle of a read of the entry.
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef LANDING
      cover (ct_good && ct_held);
      cover (front_valid && !flush);
      cover (front_valid && !flush && later_queued);
      cover (keep && u_sfb.sfb_ct_dec && !u_sfb.sfb_ct_decided && !ct_hold && commit_stack != txs_stack &&
             sfb_q_valid[commit_stack[0]]);
      cover (front_valid && flush);
      cover (front_last && pop && pop_head == front_entry_last);
      cover (flight_open && flight_open_land && ram_wr_en && ram_wr_addr[ENTRY_W:1] == flight_open_entry);
      cover (u_sfb.u_land.sfb_rel_block);
`else
      cover (free_count == 0);
      cover (cap0 != 0 && cap0 < POOL && owned0 == RESERVE + cap0 && over0 + over1 == POOL && out1 != 0);
      cover (drain && queued[0] != 0 && queued[1] != 0);
      cover (free_valid && flight_age[1] && flight_entry == free_entry);
`endif
    end
  end

endmodule
