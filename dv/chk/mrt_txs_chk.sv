// NAK, credit, replay order and bound, DRR, slot binding and beat source checks for mrt_txs.
module mrt_txs_chk #(
    parameter int NUM_STACKS = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    txs_enable,
    input logic                    txs_clear,
    input logic                    txs_width8,
    input logic [NUM_STACKS*8-1:0] cfg_drr_quantum,
    input logic                    lrx_nak_req,
    input logic [             7:0] lrx_ack_seq,
    input logic                    lrx_hold_valid,
    input logic [             1:0] lrx_hold_stack,
    input logic                    txs_news_q,
    input logic                    rply_full,
    input logic                    lrx_rxack_valid,
    input logic                    lrx_rxack_nak,
    input logic                    lrx_timeout,
    input logic                    lrx_cr_valid,
    input logic [             1:0] lrx_cr_stack,
    input logic [             7:0] lrx_cr_count,
    input logic                    txs_q_pop,
    input logic [             1:0] txs_q_stack,
    input logic [  NUM_STACKS-1:0] sfb_q_valid,
    input logic [  NUM_STACKS-1:0] txs_stack_ready,
    input logic                    txs_pick_valid,
    input logic                    ftx_beat_ready,
    input logic [             1:0] txs_beat_kind,
    input logic [             1:0] txs_beat_idx,
    input logic [             1:0] txs_beat_type,
    input logic [             7:0] txs_beat_seq,
    input logic                    txs_beat_nak,
    input logic [             7:0] txs_beat_ack,
    input logic                    rply_replay_start,
    input logic                    rply_replay_valid,
    input logic [             7:0] rply_replay_seq,
    input logic [             7:0] rply_next_seq,
    input logic [             1:0] txs_buf_valid_q,
    input logic                    txs_load_next,
    input logic                    txs_load_start,
    input logic [             1:0] txs_start_kind,
    input logic                    txs_src_nop,
    input logic                    txs_src_landing,
    input logic                    txs_src_have,
    input logic                    txs_push_valid,
    input logic [             1:0] txs_push_stack,
    input logic [            12:0] cfg_skip_interval,
    // cut-through
    input logic                    cfg_ct_en,
    input logic                    trn_nbr_null_ok,
    input logic                    trn_far_width8,
    input logic [             1:0] ct_state,
    input logic                    ct_push,
    input logic                    ct_last,
    input logic                    ct_pass,
    input logic [             1:0] ct_stack,
    input logic                    ct_start_load,
    input logic [             1:0] out_unit,
    input logic                    txs_ev_flit,
    input logic                    txs_ev_ct_good,
    input logic                    txs_ev_ct_null,
    input logic [             7:0] fresh_seq,
    input logic                    drr_take,
    input logic                    sfb_ct_first,
    input logic                    sfb_ct_decided,
    input logic                    sfb_ct_clean,
    input logic                    ct_last_in,
    input logic                    txs_ct_want,
    input logic                    txs_ct_good,
    input logic [           511:0] txs_beat_data
);

  localparam int NS = NUM_STACKS;
  localparam int REPLAY_BOUND = 8;  // from the replay start, one cycle after the NAK

  logic chk_hdr_taken;
  logic chk_payload_taken;

  assign chk_hdr_taken = ftx_beat_ready && txs_beat_kind == 2'd1 && txs_beat_idx == 2'd0;
  assign chk_payload_taken = chk_hdr_taken && txs_beat_type == 2'd1;

  // one NAK header per request
  logic chk_nak_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_nak_done <= 1'b0;
    end else if (!lrx_nak_req) begin
      chk_nak_done <= 1'b0;
    end else if (chk_hdr_taken && txs_beat_nak) begin
      chk_nak_done <= 1'b1;
    end
  end

  a_nak_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_hdr_taken && txs_beat_nak |-> lrx_nak_req && !chk_nak_done)
  else $error("mrt_txs: second NAK header for one request");

  // downstream credit, own count of limits and first transmissions
  logic [7:0] chk_limit[NS];
  logic [7:0] chk_used [NS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NS; s++) begin
        chk_limit[s] <= '0;
        chk_used[s]  <= '0;
      end
    end else if (txs_clear) begin
      for (int s = 0; s < NS; s++) begin
        chk_limit[s] <= '0;
        chk_used[s]  <= '0;
      end
    end else begin
      for (int s = 0; s < NS; s++) begin
        logic [7:0] step;
        step = lrx_cr_count - chk_limit[s];
        if (lrx_cr_valid && int'(lrx_cr_stack) == s && step != 0 && step < 8'd128) begin
          chk_limit[s] <= lrx_cr_count;
        end
        if ((txs_q_pop && int'(txs_q_stack) == s) || (ct_push && int'(ct_stack) == s))
          chk_used[s] <= chk_used[s] + 8'd1;
      end
    end
  end

  function automatic bit credit_sane();
    for (int s = 0; s < NS; s++) begin
      if (8'(chk_limit[s] - chk_used[s]) >= 8'd128) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_credit_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) credit_sane())
  else $error("mrt_txs: credit count went negative");

  a_send_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      txs_q_pop |-> int'(txs_q_stack) < NS && chk_limit[txs_q_stack] != chk_used[txs_q_stack])
  else $error("mrt_txs: flit of stack %0d sent without credit", txs_q_stack);

  // deficit round robin: a pick is a candidate, and a turn ends only at its quantum
  logic [1:0] chk_turn;
  logic [7:0] chk_run;
  logic [7:0] chk_quantum;
  logic chk_other;

  always_comb begin
    chk_quantum = cfg_drr_quantum[8*chk_turn+:8];
    if (chk_quantum == 8'd0) chk_quantum = 8'd1;
    chk_other = 1'b0;
    for (int s = 0; s < NS; s++) begin
      if (s != int'(chk_turn) && txs_stack_ready[s] && chk_limit[s] != chk_used[s])
        chk_other = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_turn <= '0;
      chk_run  <= '0;
    end else if (txs_clear) begin
      chk_turn <= '0;
      chk_run  <= '0;
    end else if (txs_q_pop || ct_push) begin
      if ((ct_push ? ct_stack : txs_q_stack) == chk_turn && chk_run < chk_quantum) begin
        chk_run <= chk_run + 8'd1;
      end else begin
        chk_turn <= ct_push ? ct_stack : txs_q_stack;
        chk_run  <= 8'd1;
      end
    end
  end

  a_drr_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) txs_q_pop |-> txs_stack_ready[txs_q_stack]);

  a_drr_quantum :
  assert property (@(posedge clk) disable iff (!rst_n)
      txs_q_pop && txs_q_stack == chk_turn && chk_run >= chk_quantum |-> !chk_other)
  else $error("mrt_txs: stack %0d kept the turn past its quantum", chk_turn);

  a_drr_turn_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      txs_q_pop && txs_q_stack != chk_turn |->
          !(txs_stack_ready[chk_turn] && chk_limit[chk_turn] != chk_used[chk_turn] &&
            chk_run < chk_quantum))
  else $error("mrt_txs: turn left stack %0d before its quantum", chk_turn);

  // A queued head that only waits for the read phase keeps its place, so no
  // stack behind it in round robin order is taken first.
  function automatic int drr_rank(int s);
    if (s == int'(chk_turn) && chk_run < chk_quantum) return 0;
    return ((s - int'(chk_turn) - 1 + NS) % NS) + 1;
  endfunction

  function automatic bit drr_overtaken();
    for (int s = 0; s < NS; s++) begin
      if (s != int'(txs_q_stack) && sfb_q_valid[s] && chk_limit[s] != chk_used[s] &&
          drr_rank(s) < drr_rank(int'(txs_q_stack)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  a_drr_queued_first :
  assert property (@(posedge clk) disable iff (!rst_n) txs_q_pop |-> !drr_overtaken())
  else $error("mrt_txs: stack %0d taken ahead of a queued head earlier in turn", txs_q_stack);

  // a round robin choice waits at most three cycles for the read phase
  int chk_pick_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pick_wait <= 0;
    end else if (txs_pick_valid && !txs_q_pop) begin
      chk_pick_wait <= chk_pick_wait + 1;
    end else begin
      chk_pick_wait <= 0;
    end
  end

  a_pick_wait :
  assert property (@(posedge clk) disable iff (!rst_n) chk_pick_wait <= 3)
  else $error("mrt_txs: round robin choice waited %0d cycles for a read", chk_pick_wait);

  // Payload sequence numbers on the way to mrt_ftx: in order within a pass,
  // and a replay pass starts at the replay head. A cut-through copy counts
  // only once its last beat passed it.
  logic [7:0] chk_last_seq;
  logic [7:0] chk_ct_seq;
  logic chk_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_last_seq <= 8'hFF;
      chk_ct_seq <= 8'h00;
      chk_enable_q <= 1'b0;
    end else begin
      chk_enable_q <= txs_enable;
      if (chk_payload_taken && out_unit == 2'd3) chk_ct_seq <= txs_beat_seq;
      if (rply_replay_start || (txs_enable && !chk_enable_q)) begin
        chk_last_seq <= (rply_replay_valid ? rply_replay_seq : rply_next_seq) - 8'd1;
      end else if (chk_payload_taken && out_unit != 2'd3) begin
        chk_last_seq <= txs_beat_seq;
      end else if (ct_push) begin
        chk_last_seq <= chk_ct_seq;
      end
    end
  end

  a_replay_order :
  assert property (@(posedge clk) disable iff (!rst_n || txs_clear)
      chk_payload_taken && !rply_replay_start |->
          8'(txs_beat_seq - chk_last_seq) != 8'd0 && 8'(txs_beat_seq - chk_last_seq) < 8'd128)
  else $error("mrt_txs: flit %0d sent after %0d in one pass", txs_beat_seq, chk_last_seq);

  // replay bound: the replayed first beat goes to mrt_ftx within 8 cycles of
  // the replay start, so it is on the wire within 12 of the NAK
  int chk_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wait <= 0;
    end else if (rply_replay_start || (chk_wait != 0 && ((lrx_rxack_valid && lrx_rxack_nak) || lrx_timeout))) begin
      chk_wait <= 1;
    end else if (!txs_enable || chk_payload_taken || (!rply_replay_valid && txs_buf_valid_q == 2'b00)) begin
      chk_wait <= 0;
    end else if (chk_wait != 0) begin
      chk_wait <= chk_wait + 1;
    end
  end

  a_replay_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chk_wait <= REPLAY_BOUND)
  else $error("mrt_txs: replayed flit not offered within the bound");

  // Every flit beat comes from a present buffer beat or the beat landing now.
  // A cut-through copy sends zeros for a beat that missed its time instead.
  a_beat_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      txs_load_next && !txs_src_nop && out_unit != 2'd3 |-> txs_src_landing || txs_src_have)
  else $error("mrt_txs: flit beat loaded before it arrived");

  // A chosen flit keeps its slot while it waits for the read phase or its
  // first beat, and so does a pending replay: the boundary carries a skip set,
  // never a NOP.
  logic chk_nop_start;

  assign chk_nop_start = txs_load_start && txs_start_kind == 2'd1 && txs_src_nop;

  a_nop_keeps_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_nop_start |-> txs_buf_valid_q == 2'b00 && !txs_pick_valid && !rply_replay_valid &&
          !rply_replay_start)
  else $error("mrt_txs: NOP started while a chosen flit or a replay waits for its data");

  // At 8 lanes that holds up to the cycle mrt_ftx takes the NOP's first beat.
  a_nop_taken_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      txs_width8 && chk_hdr_taken && txs_beat_type == 2'd0 |->
          txs_buf_valid_q == 2'b00 && !txs_pick_valid && !rply_replay_valid && !rply_replay_start)
  else $error("mrt_txs: NOP taken at 8 lanes while a chosen flit or a replay waits");

  // hold for a landing flit
  // The checker decides from its own credit count, slot state and ACK record
  // whether a hold is on. Only the credit news flag is taken from the RTL.
  localparam int HOLD_MAX = 40;
  localparam int NEWS_BOUND = 16;  // beats taken by mrt_ftx

  logic [7:0] chk_ack_sent;
  logic chk_slot_free;
  logic chk_hold_want;
  logic chk_hold_want_q;
  logic chk_owed;
  logic chk_hold;
  int chk_hold_len;
  int chk_news_wait;

  assign chk_slot_free = txs_buf_valid_q == 2'b00 && !txs_pick_valid && !rply_replay_valid &&
      !rply_replay_start;
  assign chk_hold_want = lrx_hold_valid && int'(lrx_hold_stack) < NS &&
      chk_limit[lrx_hold_stack] != chk_used[lrx_hold_stack] && !rply_full && chk_slot_free;
  assign chk_hold = chk_hold_want && !(chk_owed && txs_news_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ack_sent <= 8'hFF;
      chk_hold_want_q <= 1'b0;
      chk_owed <= 1'b0;
      chk_hold_len <= 0;
      chk_news_wait <= 0;
    end else if (txs_clear || !txs_enable) begin
      chk_ack_sent <= 8'hFF;
      chk_hold_want_q <= 1'b0;
      chk_owed <= 1'b0;
      chk_hold_len <= 0;
      chk_news_wait <= 0;
    end else begin
      if (chk_hdr_taken) chk_ack_sent <= txs_beat_ack;
      chk_hold_want_q <= chk_hold_want;
      if (chk_hold_want_q && !chk_hold_want && chk_slot_free) chk_owed <= 1'b1;
      else if (chk_hdr_taken) chk_owed <= 1'b0;
      chk_hold_len <= lrx_hold_valid ? chk_hold_len + 1 : 0;
      if (chk_hdr_taken || !chk_owed || lrx_ack_seq == chk_ack_sent) chk_news_wait <= 0;
      else if (ftx_beat_ready) chk_news_wait <= chk_news_wait + 1;
    end
  end

  a_hold_no_nop :
  assert property (@(posedge clk) disable iff (!rst_n) chk_nop_start |-> !chk_hold)
  else $error("mrt_txs: NOP started while a landing flit holds the slot");

  a_hold_nop_taken8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      txs_width8 && chk_hdr_taken && txs_beat_type == 2'd0 |-> !chk_hold)
  else $error("mrt_txs: NOP taken at 8 lanes while a landing flit holds the slot");

  // the far receiver decides every flit in bounded time
  a_hold_ends :
  assert property (@(posedge clk) disable iff (!rst_n) chk_hold_len <= HOLD_MAX)
  else $error("mrt_txs: landing flit held the slot for %0d cycles", chk_hold_len);

  // after a hold without a flit, a new ACK goes out within about one flit time
  a_hold_ack_news :
  assert property (@(posedge clk) disable iff (!rst_n) chk_news_wait <= NEWS_BOUND)
  else $error("mrt_txs: ACK waited %0d beats after a hold without a flit", chk_news_wait);

  cp_hold_nop_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_hold && txs_load_start && txs_start_kind == 2'd2);

  cp_hold_ack_news :
  cover property (@(posedge clk) disable iff (!rst_n) chk_owed && chk_nop_start);

  // cut-through
  // A stream owns the slot once its first beat is loaded or the sfb holds its
  // flit after a clean decision. A held flit goes back to its queue in the
  // cycle after the stream ends, and so may a flit that is next in line with
  // its last beat in when the stream ends, since the sfb can decide it in
  // that cycle. Nothing is chosen while the stream owns the slot. Before
  // that, a flit the round robin could take is chosen at once and the stream
  // ends. A nullified copy changes no count: no ring push, no credit, no
  // deficit, no FLITS_TX.
  localparam int CT_IDLE = 0;
  localparam int CT_PEND = 1;
  localparam int CT_SEND = 2;
  localparam int UNIT_CT = 3;
  localparam int CRC_BIT = 1952;

  logic ct_held;
  logic ct_may_hold;
  logic ct_claim_q;
  logic ct_front_q;
  logic ct_owned;
  logic ct_queued;

  assign ct_held = sfb_ct_decided && sfb_ct_clean;
  assign ct_may_hold = !sfb_ct_decided && sfb_ct_first && (ct_last_in || int'(ct_state) == CT_SEND);
  assign ct_owned = (int'(ct_state) != CT_IDLE && ct_claim_q) || int'(ct_state) == CT_SEND ||
      (int'(ct_state) == CT_IDLE && ct_front_q);

  always_comb begin
    ct_queued = 1'b0;
    for (int s = 0; s < NS; s++) if (sfb_q_valid[s] && chk_limit[s] != chk_used[s]) ct_queued = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_claim_q <= 1'b0;
      ct_front_q <= 1'b0;
    end else begin
      ct_claim_q <= int'(ct_state) != CT_IDLE && (ct_claim_q || ct_start_load || ct_held);
      ct_front_q <= int'(ct_state) != CT_IDLE && ((ct_held && !ct_push) || ct_may_hold);
    end
  end

  a_ct_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n) ct_owned |-> !txs_q_pop && !drr_take)
  else $error("mrt_txs: flit chosen from a queue while a cut-through flit owns the slot");

  a_ct_gives_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      txs_enable && txs_buf_valid_q != 2'b11 && !rply_replay_valid && !rply_replay_start && !rply_full &&
          ct_queued && !ct_owned |-> txs_pick_valid)
  else $error("mrt_txs: a queued flit with credit kept from the round robin by a cut-through stream");

  // the cycle a held flit rejoins its queue
  a_ct_rejoin_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_ct_decided && sfb_ct_clean && !txs_ct_want && !txs_ct_good |-> !txs_q_pop && !drr_take)
  else $error("mrt_txs: flit chosen in the cycle a held cut-through flit rejoins its queue");

  a_ct_pick_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(ct_state) == CT_PEND && txs_pick_valid |=> int'(ct_state) == CT_IDLE)
  else $error("mrt_txs: cut-through stream went on after a round robin choice");

  cp_ct_gives_way :
  cover property (@(posedge clk) disable iff (!rst_n) int'(ct_state) == CT_PEND && txs_pick_valid);

  a_ct_push_only_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(ct_state) == CT_SEND && txs_push_valid |-> ct_push && txs_push_stack == ct_stack)
  else $error("mrt_txs: ring push during a cut-through flit other than its own");

  a_ct_null_counts_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ct_last && !ct_pass |-> !txs_push_valid && !txs_q_pop && !drr_take
          ##1 !txs_ev_flit && $stable(fresh_seq) && $stable(rply_next_seq))
  else $error("mrt_txs: nullified cut-through copy changed a transmit count");

  a_ct_good_decided :
  assert property (@(posedge clk) disable iff (!rst_n) ct_push |-> sfb_ct_decided && sfb_ct_clean && ct_pass)
  else $error("mrt_txs: cut-through copy sent good without a clean decision");

  a_ct_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 txs_ev_ct_good == $past(ct_push) && txs_ev_ct_null == $past(ct_last && !ct_pass));

  a_ct_start_rules :
  assert property (@(posedge clk) disable iff (!rst_n)
      ct_start_load |-> cfg_ct_en && trn_nbr_null_ok && txs_buf_valid_q == 2'b00 && !rply_replay_valid &&
          !rply_replay_start && !rply_full && int'(ct_stack) < NS &&
          chk_limit[ct_stack] != chk_used[ct_stack])
  else $error("mrt_txs: cut-through flit started against the start rules");

  // The copy as it goes to mrt_ftx: a good one carries the CRC of its bytes,
  // a nullified one the complement.
  logic [2047:0] ct_flit;
  logic ct_verdict;
  logic ct_verdict_set;
  logic ct_open;
  logic [31:0] ct_crc;
  logic ct_beat_taken;

  function automatic logic [31:0] crc32_bytes(input logic [2047:0] flit);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 244; b++) begin
      crc ^= {24'h0, flit[8*b+:8]};
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  assign ct_beat_taken = ftx_beat_ready && txs_beat_kind == 2'd1 && int'(out_unit) == UNIT_CT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_open <= 1'b0;
      ct_verdict <= 1'b0;
      ct_verdict_set <= 1'b0;
    end else begin
      if (ct_last) begin
        ct_verdict <= ct_pass;
        ct_verdict_set <= 1'b1;
      end
      if (ct_beat_taken) begin
        ct_flit[512*txs_beat_idx+:512] <= txs_beat_data;
        if (txs_beat_idx == 2'd0) ct_open <= 1'b1;
        if (txs_beat_idx == 2'd3) begin
          ct_open <= 1'b0;
          ct_verdict_set <= 1'b0;
        end
      end
      if (!txs_enable) begin
        ct_open <= 1'b0;
        ct_verdict_set <= 1'b0;
      end
    end
  end

  always_comb begin
    logic [2047:0] whole;
    whole = ct_flit;
    whole[1536+:512] = txs_beat_data;
    ct_crc = crc32_bytes(whole);
  end

  a_ct_crc_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      ct_beat_taken && txs_beat_idx == 2'd3 && ct_open |-> ct_verdict_set &&
          txs_beat_data[CRC_BIT-1536+:32] == (ct_verdict ? ct_crc : ~ct_crc))
  else $error("mrt_txs: cut-through CRC field %h, the bytes sent give %h (%s)",
      txs_beat_data[CRC_BIT-1536+:32], ct_crc, ct_verdict ? "good" : "nullified");

  cp_ct_good :
  cover property (@(posedge clk) disable iff (!rst_n) ct_push);

  cp_ct_null :
  cover property (@(posedge clk) disable iff (!rst_n) ct_last && !ct_pass);

  // NAK, timeout or replay start while the copy is sent, the cycle that
  // loads beat 3 included
  logic ct_event;
  logic ct_spoiled;

  assign ct_event = (lrx_rxack_valid && lrx_rxack_nak) || lrx_timeout || rply_replay_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_spoiled <= 1'b0;
    end else if (ct_beat_taken && txs_beat_idx == 2'd0) begin
      ct_spoiled <= 1'b0;
    end else if (ct_event) begin
      ct_spoiled <= 1'b1;
    end
  end

  a_ct_event_spoils :
  assert property (@(posedge clk) disable iff (!rst_n) ct_last && (ct_event || ct_spoiled) |-> !ct_pass)
  else $error("mrt_txs: cut-through copy passed after a NAK, timeout or replay start while it was sent");

  cp_ct_event_at_last :
  cover property (@(posedge clk) disable iff (!rst_n) ct_last && ct_event);

  cp_ct_good_far8 :
  cover property (@(posedge clk) disable iff (!rst_n) ct_push && trn_far_width8 && !txs_width8);

  a_kind_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftx_beat_ready && txs_enable |-> txs_beat_kind != 2'd0);

  // cover points
  localparam int MAX_STACKS = 4;

  // downstream credit left per stack: the last count accepted less the first
  // transmissions since the hop was cleared
  logic [7:0] cov_granted[MAX_STACKS];
  logic [7:0] cov_sent[MAX_STACKS];
  logic [MAX_STACKS-1:0] cov_queued;
  logic [MAX_STACKS-1:0] cov_starved;

  always_comb begin
    cov_queued = MAX_STACKS'(sfb_q_valid);
    for (int s = 0; s < MAX_STACKS; s++) cov_starved[s] = s < NS && cov_queued[s] && cov_granted[s] == cov_sent[s];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < MAX_STACKS; s++) begin
        cov_granted[s] <= '0;
        cov_sent[s] <= '0;
      end
    end else if (txs_clear) begin
      for (int s = 0; s < MAX_STACKS; s++) begin
        cov_granted[s] <= '0;
        cov_sent[s] <= '0;
      end
    end else begin
      if (lrx_cr_valid) cov_granted[lrx_cr_stack] <= lrx_cr_count;
      if (txs_push_valid) cov_sent[txs_push_stack] <= cov_sent[txs_push_stack] + 8'd1;
    end
  end

  // a stack with a queued flit and no credit while another stack's flit goes out
  cp_credit_out_s0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_starved[0] && txs_push_valid && txs_push_stack != 2'd0);

  cp_credit_out_s1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_starved[1] && txs_push_valid && txs_push_stack != 2'd1);

  cp_credit_out_s2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_starved[2] && txs_push_valid && txs_push_stack != 2'd2);

  cp_credit_out_s3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_starved[3] && txs_push_valid && txs_push_stack != 2'd3);

  // ends of the skip interval, each with a flit pushed
  cp_param_skip_256 :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_skip_interval == 13'd256 && txs_push_valid);

  cp_param_skip_4096 :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_skip_interval == 13'd4096 && txs_push_valid);

endmodule

bind mrt_txs mrt_txs_chk #(
    .NUM_STACKS(NUM_STACKS)
) u_mrt_txs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .txs_enable       (txs_enable),
    .txs_clear        (txs_clear),
    .txs_width8       (txs_width8),
    .cfg_drr_quantum  (cfg_drr_quantum),
    .lrx_nak_req      (lrx_nak_req),
    .lrx_ack_seq      (lrx_ack_seq),
    .lrx_hold_valid   (lrx_hold_valid),
    .lrx_hold_stack   (lrx_hold_stack),
    .txs_news_q       (txs_news_q),
    .rply_full        (rply_full),
    .lrx_rxack_valid  (lrx_rxack_valid),
    .lrx_rxack_nak    (lrx_rxack_nak),
    .lrx_timeout      (lrx_timeout),
    .lrx_cr_valid     (lrx_cr_valid),
    .lrx_cr_stack     (lrx_cr_stack),
    .lrx_cr_count     (lrx_cr_count),
    .txs_q_pop        (txs_q_pop),
    .txs_q_stack      (txs_q_stack),
    .sfb_q_valid      (sfb_q_valid),
    .txs_stack_ready  (txs_stack_ready),
    .txs_pick_valid   (txs_pick_valid),
    .ftx_beat_ready   (ftx_beat_ready),
    .txs_beat_kind    (txs_beat_kind),
    .txs_beat_idx     (txs_beat_idx),
    .txs_beat_type    (txs_beat_data[1:0]),
    .txs_beat_seq     (txs_beat_data[11:4]),
    .txs_beat_nak     (txs_beat_data[20]),
    .txs_beat_ack     (txs_beat_data[19:12]),
    .rply_replay_start(rply_replay_start),
    .rply_replay_valid(rply_replay_valid),
    .rply_replay_seq  (rply_replay_seq),
    .rply_next_seq    (rply_next_seq),
    .txs_buf_valid_q  (txs_buf_valid_q),
    .txs_load_next    (txs_load_next),
    .txs_load_start   (txs_load_start),
    .txs_start_kind   (txs_start_kind),
    .txs_src_nop      (txs_src_nop),
    .txs_src_landing  (txs_src_landing),
    .txs_src_have     (txs_buf_have_q[{txs_head_q, txs_load_idx}]),
    .txs_push_valid   (txs_push_valid),
    .txs_push_stack   (txs_push_stack),
    .cfg_skip_interval(cfg_skip_interval),
    .cfg_ct_en        (cfg_ct_en),
    .trn_nbr_null_ok  (trn_nbr_null_ok),
    .trn_far_width8   (trn_far_width8),
    .ct_state         (txs_ct_state_q),
    .ct_push          (txs_ct_push),
    .ct_last          (txs_ct_last),
    .ct_pass          (txs_ct_pass),
    .ct_stack         (txs_ct_stack),
    .ct_start_load    (txs_ct_start_load),
    .out_unit         (txs_out_unit_q),
    .txs_ev_flit      (txs_ev_flit),
    .txs_ev_ct_good   (txs_ev_ct_good),
    .txs_ev_ct_null   (txs_ev_ct_null),
    .fresh_seq        (txs_fresh_seq_q),
    .drr_take         (txs_take),
    .sfb_ct_first     (sfb_ct_first),
    .sfb_ct_decided   (sfb_ct_decided),
    .sfb_ct_clean     (sfb_ct_clean),
    .ct_last_in       (txs_ct_have[3]),
    .txs_ct_want      (txs_ct_want),
    .txs_ct_good      (txs_ct_good),
    .txs_beat_data    (txs_beat_data)
);
