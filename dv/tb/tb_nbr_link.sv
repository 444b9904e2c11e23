// Full link partner of one hop: payload traffic on four stacks, go-back-N replay, ACK and NAK,
// cumulative credits in both directions, and checks on everything the other end sends.

/* verilator lint_off DECLFILENAME */  // the view is private to the partner
/* verilator lint_off SYMRSVDWORD */  // "stack" is the protocol's own term
/* verilator lint_off UNUSEDSIGNAL */  // members are read by the tests, not by the class

// One snapshot of what our receiver has decided, shown in our headers ack_delay slots later.
class tb_link_view;
  longint ack;
  int naks;
  longint grant[4];
  longint due;
endclass

class tb_nbr_link extends tb_nbr_link_base;

  localparam int RECORD_LIMIT = 200000;

  // header faults, one field of one flit set wrong before its CRC
  localparam int FAULT_ACK = 1;  // ACK of the previous flit plus an offset
  localparam int FAULT_NAK = 2;  // the same, with the NAK bit set
  localparam int FAULT_CREDIT = 3;  // credit_stack field, count of a base stack plus an offset
  localparam int FAULT_NOP_BEHIND = 4;  // NOP naming our oldest unacknowledged seq minus one

  // knobs
  int port;  // 0 neighbor A, 1 neighbor B, carried in the payload tag
  int window;  // largest number of unacknowledged payload flits, 1 to 127
  int replay_timeout;  // transmit slots without progress before replaying from the oldest
  int ack_delay;  // slots before a received flit shows in our acks, NAKs and credits
  int buffer_size[4];  // our receive buffer, entries per stack
  bit stall[4];  // stack grants no more credit
  int drain_delay;  // slots a committed flit stays in our buffer
  int rate[4];  // new payload flits per 1000 slots
  bit saturate;  // every stack always has a flit ready
  int min_gap;  // NOP slots after every new payload flit
  longint send_limit[4];  // first transmissions per stack, -1 without limit
  bit ack_deaf;  // ignore ACK fields, as if every acknowledgment were lost
  bit ack_freeze;  // our ACK field does not move
  int ack_lag;  // slots before a received ACK or NAK takes effect here
  int bad_nops;  // corrupt the CRC of this many of the next NOPs
  int bad_payloads;  // corrupt this many of the next first transmissions
  int lose_naks;  // corrupt this many of the next flits that carry a NAK
  int nullify_percent;  // share of payload flits sent nullified, needs peer_null_ok
  int null_naks;  // nullify this many of the next flits that carry a NAK
  bit null_force;  // nullify even toward an end that sent NULL_OK 0, to test its receive side
  int null_reserved;  // send this many NOP slots as nullified flits of type 3, fields out of range
  int null_payloads;  // nullify this many of the next new payload flits
  int null_after;  // new payload flits sent as usual before null_payloads starts
  int null_gap;  // NOP slots after each flit that null_payloads nullifies
  bit null_held;  // null_payloads go out even while held for low power
  int peer_window;  // unacknowledged flits the other end may have
  bit credit_blind;  // send without credit, to check the checks
  bit verbose;  // print NAKs and timeouts
  bit sending;  // new payload allowed
  bit lp_held;  // granted low power, so no new payload
  longint lp_mark_sent;
  tb_refmodel sb;

  // sender
  longint next_seq;  // unwrapped
  longint oldest;
  bit [2047:0] replay_flit[$];
  longint replay_next;
  int timer;
  longint credit_limit[4];
  bit [7:0] credit_last[4];
  longint credit_used[4];
  longint pending[4];
  longint tag_index[4];
  int rr_stack;
  int gap_left;
  bit [63:0] rng;

  // receiver
  longint expect_seq;  // unwrapped E
  bit nak_state;
  int nak_events;
  longint committed[4];
  longint drained[4];
  longint granted[4];
  longint credit_wire[4];
  longint ack_wire;
  int naks_wire;
  int commit_stack[$];
  longint drain_due[$];
  int drain_stack[$];
  tb_link_view views[$];
  tb_link_view shown;
  int arrivals[longint];
  longint lag_due[$];
  bit [8:0] lag_field[$];
  longint drop_seq[$];
  int drop_arrival[$];

  // header faults waiting for a flit, and the headers sent with them
  int fault_kind[$];
  bit [1:0] fault_field[$];
  int fault_base[$];
  bit [7:0] fault_offset[$];
  bit [31:0] fault_header[$];
  longint fault_slot[$];

  // time and statistics
  longint slot;
  bit active;
  int clears;
  int ups;
  int downs;
  longint sent_new;
  longint sent_replay;
  longint sent_nop;
  longint naks_received;
  longint naks_sent;
  longint timeouts;
  longint duplicates;
  longint gaps;
  longint rx_payload;
  longint rx_nop;
  longint committed_total;
  longint injected;
  longint sent_null;
  longint sent_null_naks;
  longint sent_null_reserved;
  bit [31:0] null_nak_header;
  longint rx_null_naks;
  int errors;
  longint most_unacked;
  longint naks_in_replay;

  // logs: payload flits committed with their arrival time (last beat), and every flit sent
  bit record;
  bit [2047:0] rx_log_flit[$];
  real rx_log_time[$];
  bit record_tx;
  bit [2047:0] tx_log[$];

  function new(string label = "link", int stacks = 4, int port_id = 0, int seed = 1);
    super.new(label, stacks);
    port = port_id;
    window = 127;
    replay_timeout = 256;
    ack_delay = 0;
    drain_delay = 0;
    saturate = 1'b0;
    min_gap = 0;
    gap_left = 0;
    ack_deaf = 1'b0;
    ack_freeze = 1'b0;
    ack_lag = 0;
    bad_nops = 0;
    bad_payloads = 0;
    lose_naks = 0;
    nullify_percent = 0;
    if ($value$plusargs({label, "_nullify=%d"}, nullify_percent))
      $display("%s: %0d %% of payload flits nullified", label, nullify_percent);
    null_naks = 0;
    null_force = $test$plusargs({label, "_null_force"});
    null_reserved = 0;
    null_payloads = 0;
    null_after = 0;
    null_gap = 0;
    null_held = 1'b0;
    peer_window = 127;
    credit_blind = 1'b0;
    verbose = 1'b0;
    sending = 1'b1;
    record = 1'b1;
    sb = null;
    for (int s = 0; s < 4; s++) begin
      buffer_size[s] = 32;
      stall[s] = 1'b0;
      rate[s] = 0;
      send_limit[s] = -1;
      pending[s] = 0;
      tag_index[s] = 0;
    end
    rng = tb_pkg::prng_seed(seed, label);
    slot = 0;
    active = 1'b0;
    clears = 0;
    ups = 0;
    downs = 0;
    sent_new = 0;
    sent_replay = 0;
    sent_nop = 0;
    naks_received = 0;
    naks_sent = 0;
    timeouts = 0;
    duplicates = 0;
    gaps = 0;
    rx_payload = 0;
    rx_nop = 0;
    committed_total = 0;
    injected = 0;
    sent_null = 0;
    sent_null_naks = 0;
    sent_null_reserved = 0;
    null_nak_header = 32'd0;
    rx_null_naks = 0;
    errors = 0;
    most_unacked = 0;
    naks_in_replay = 0;
    record_tx = 1'b0;
    clear_state();
  endfunction

  function void fail(string what);
    errors++;
    if (sb != null) sb.fail({name, ": ", what});
    else if (errors <= 20) $display("FAIL %s: %s at %0t", name, what, $realtime);
  endfunction

  // fresh link-up: sequence numbers, replay contents and credit counts start again
  function void clear_state();
    next_seq = 0;
    oldest   = 0;
    replay_flit.delete();
    replay_next = 0;
    timer = 0;
    rr_stack = 0;
    expect_seq = 0;
    nak_state = 1'b0;
    nak_events = 0;
    ack_wire = -1;
    naks_wire = 0;
    commit_stack.delete();
    drain_due.delete();
    drain_stack.delete();
    views.delete();
    arrivals.delete();
    lag_due.delete();
    lag_field.delete();
    for (int s = 0; s < 4; s++) begin
      credit_limit[s] = 0;
      credit_last[s] = 8'd0;
      credit_used[s] = 0;
      committed[s] = 0;
      drained[s] = 0;
      granted[s] = longint'(buffer_size[s]);
      credit_wire[s] = 0;
    end
    shown = new();
    shown.ack = -1;
    shown.naks = 0;
    for (int s = 0; s < 4; s++) shown.grant[s] = 0;
    shown.due = 0;
  endfunction

  virtual function void link_clear();
    clears++;
    if (sb != null) begin
      foreach (replay_flit[k])
      sb.mark_lossy(port, int'(replay_flit[k][8*tb_refmodel::TAG_STACK_BYTE+:8]),
                    int'(replay_flit[k][8*tb_refmodel::TAG_INDEX_BYTE+:32]));
      sb.link_cleared(port);
    end
    clear_state();
  endfunction

  virtual function void link_up();
    ups++;
    active = 1'b1;
    // a retrain keeps state, and both ends replay from their oldest unacknowledged flit
    replay_next = oldest;
    timer = 0;
  endfunction

  virtual function void link_down();
    downs++;
    active = 1'b0;
  endfunction

  // We may confirm only if nothing went out since the request and everything is acknowledged.
  virtual function void lp_mark();
    lp_mark_sent = sent_new;
  endfunction

  virtual function bit lp_quiet();
    return sent_new == lp_mark_sent && unacked() == 0;
  endfunction

  virtual function void lp_hold(bit on);
    lp_held = on;
  endfunction

  // drop the n-th arrival (1 = first) of the payload flit with unwrapped sequence number seq
  function void drop_arrival_of(longint seq, int arrival);
    drop_seq.push_back(seq);
    drop_arrival.push_back(arrival);
  endfunction

  // A fault waits for the next flit without a NAK, and a NOP fault for the next NOP. The credit
  // count of a fault is taken from the base stack when the flit is built.
  function void add_fault(int kind, int field = 0, int base = 0, int offset = 0);
    fault_kind.push_back(kind);
    fault_field.push_back(2'(field));
    fault_base.push_back(base);
    fault_offset.push_back(8'(offset));
  endfunction

  function longint unacked();
    return next_seq - oldest;
  endfunction

  function bit idle();
    for (int s = 0; s < num_stacks; s++) if (pending[s] > 0) return 1'b0;
    return unacked() == 0;
  endfunction

  // Send the last count flits again, as after a lost ACK, and return how many go out again.
  // Only flits not yet acknowledged are still held.
  function longint go_back(longint count);
    longint from;
    from = next_seq - count;
    if (from < oldest) from = oldest;
    replay_next = from;
    return next_seq - from;
  endfunction

  function void add_payloads(int stack, longint count);
    pending[stack] += count;
  endfunction

  // ------------------------------------------------------------------------------------------
  // payload source and sink
  // ------------------------------------------------------------------------------------------

  // first transmission of a new payload flit of a stack with pending[stack] > 0
  virtual function bit [2047:0] new_payload(int stack);
    bit [2047:0] flit;
    flit = tb_refmodel::make_payload(port, stack, int'(tag_index[stack]));
    if (sb != null) sb.sent(port, stack, int'(tag_index[stack]));
    tag_index[stack]++;
    pending[stack]--;
    return flit;
  endfunction

  virtual function void take_payload(bit [2047:0] flit);
    if (sb != null) sb.received(port, flit);
    if (record && rx_log_flit.size() < RECORD_LIMIT) begin
      rx_log_flit.push_back(flit);
      rx_log_time.push_back($realtime);
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // transmit
  // ------------------------------------------------------------------------------------------

  function void advance_receiver();
    tb_link_view view;

    // buffer drain
    while (drain_due.size() > 0 && drain_due[0] <= slot) begin
      drained[drain_stack[0]]++;
      void'(drain_due.pop_front());
      void'(drain_stack.pop_front());
    end
    // a smaller buffer takes effect as entries drain, because counts never go back
    for (int s = 0; s < num_stacks; s++)
    if (!stall[s] && drained[s] + longint'(buffer_size[s]) > granted[s])
      granted[s] = drained[s] + longint'(buffer_size[s]);

    // delayed view
    view = new();
    view.ack = expect_seq - 1;
    view.naks = nak_events;
    for (int s = 0; s < 4; s++) view.grant[s] = granted[s];
    view.due = slot + longint'(ack_delay);
    views.push_back(view);
    while (views.size() > 0 && views[0].due <= slot) shown = views.pop_front();
  endfunction

  virtual function void generate_traffic();
    for (int s = 0; s < num_stacks; s++) begin
      if (send_limit[s] >= 0 && tag_index[s] + pending[s] >= send_limit[s]) continue;
      if (saturate) begin
        if (pending[s] == 0) pending[s] = 1;
      end else if (rate[s] > 0 && tb_pkg::prng_below(rng, 1000) < rate[s]) begin
        pending[s]++;
      end
    end
  endfunction

  function int pick_stack();
    int s;
    if (!sending || unacked() >= longint'(window) || gap_left > 0) return -1;
    if (lp_held && !(null_held && null_payloads > 0 && null_after == 0)) return -1;
    for (int k = 0; k < num_stacks; k++) begin
      s = (rr_stack + k) % num_stacks;
      if (pending[s] > 0 && (credit_used[s] < credit_limit[s] || credit_blind)) begin
        rr_stack = (s + 1) % num_stacks;
        return s;
      end
    end
    return -1;
  endfunction

  function bit [1:0] pick_credit_stack();
    int s;
    for (int k = 1; k <= num_stacks; k++) begin
      s = (int'(credit_stack) + k) % num_stacks;
      if (shown.grant[s] != credit_wire[s]) return 2'(s);
    end
    return 2'((int'(credit_stack) + 1) % num_stacks);
  endfunction

  function bit draw_null();
    return (peer_null_ok || null_force) && nullify_percent > 0 &&
        tb_pkg::prng_below(rng, 100) < nullify_percent;
  endfunction

  virtual function bit [2047:0] next_tx_flit();
    bit [2047:0] flit;
    bit [7:0] seq;
    bit [1:0] kind;
    bit [1:0] stack;
    bit [1:0] cr_stack;
    bit nak;
    bit corrupt;
    bit nullified;
    bit null_nak;
    bit null_next;
    bit reserved;
    int rr_before;
    longint ack;
    int chosen;
    int position;
    bit [8:0] field;
    int fault;
    bit [1:0] fault_cr_stack;
    int fault_cr_base;
    bit [7:0] offset;
    longint ack_before;
    bit [7:0] ack_field;
    bit [7:0] count_field;

    slot++;
    tx_count++;
    while (lag_due.size() > 0 && lag_due[0] <= slot) begin
      field = lag_field.pop_front();
      void'(lag_due.pop_front());
      take_ack(field[7:0], field[8]);
    end
    advance_receiver();
    generate_traffic();

    // replay timer
    if (unacked() > 0) begin
      timer++;
      if (timer >= replay_timeout) begin
        timer = 0;
        timeouts++;
        if (verbose)
          $display("%0t %s: replay timeout, %0d unacknowledged", $realtime, name, unacked());
        replay_next = oldest;
      end
    end else begin
      timer = 0;
    end

    // A nullified flit leaves the sender as it was: its sequence number, credit, tag and replay
    // slot go to the next flit sent, which carries the same payload.
    corrupt = 1'b0;
    nullified = 1'b0;
    reserved = 1'b0;
    null_nak = (peer_null_ok || null_force) && null_naks > 0 && shown.naks != naks_wire;
    if (replay_next < next_seq) begin
      position = int'(replay_next - oldest);
      flit = replay_flit[position];
      kind = tb_pkg::TYPE_PAYLOAD;
      stack = flit[3:2];
      seq = 8'(replay_next);
      nullified = null_nak || draw_null();
      if (!nullified) begin
        replay_next++;
        sent_replay++;
      end
    end else begin
      rr_before = rr_stack;
      chosen = pick_stack();
      null_next = (peer_null_ok || null_force) && null_payloads > 0 && null_after == 0;
      if (chosen >= 0 && (null_nak || null_next || draw_null())) begin
        rr_stack = rr_before;
        nullified = 1'b1;
        if (null_next) begin
          null_payloads--;
          gap_left = null_gap;
        end
        kind = tb_pkg::TYPE_PAYLOAD;
        stack = 2'(chosen);
        seq = 8'(next_seq);
        flit = tb_refmodel::make_payload(port, chosen, int'(tag_index[chosen]));
        if (sb != null) sb.nullified(port, chosen, int'(tag_index[chosen]));
      end else if (chosen >= 0) begin
        kind = tb_pkg::TYPE_PAYLOAD;
        stack = 2'(chosen);
        seq = 8'(next_seq);
        flit = new_payload(chosen);
        flit[31:0] = tb_pkg::make_hdr(kind, stack, seq, 8'd0, 1'b0, 2'd0, 8'd0);
        replay_flit.push_back(flit);
        gap_left = min_gap;
        credit_used[chosen]++;
        next_seq++;
        replay_next = next_seq;
        sent_new++;
        if (null_payloads > 0 && null_after > 0) null_after--;
        if (bad_payloads > 0) begin
          bad_payloads--;
          corrupt = 1'b1;
        end
      end else begin
        if (gap_left > 0) gap_left--;
        flit  = '0;
        kind  = tb_pkg::TYPE_NOP;
        stack = 2'd0;
        seq   = 8'(next_seq);
        sent_nop++;
        if (null_nak) begin
          nullified = 1'b1;
        end else if (null_reserved > 0 && (peer_null_ok || null_force) &&
                     shown.naks == naks_wire) begin
          null_reserved--;
          sent_null_reserved++;
          nullified = 1'b1;
          reserved  = 1'b1;
        end else if (bad_nops > 0) begin
          bad_nops--;
          corrupt = 1'b1;
        end
      end
    end

    // acknowledgment, NAK and credit fields
    ack = ack_freeze ? ack_wire : shown.ack;
    if (ack < ack_wire) ack = ack_wire;
    nak = 1'b0;
    if (shown.naks != naks_wire) begin
      nak = 1'b1;
      naks_wire = shown.naks;
      naks_sent++;
      if (null_nak) begin
        null_naks--;
        sent_null_naks++;
      end else if (lose_naks > 0) begin
        lose_naks--;
        corrupt = 1'b1;
      end
    end
    ack_before = ack_wire;
    while (!reserved && ack_wire < ack) begin
      ack_wire++;
      if (commit_stack.size() > 0) begin
        if (sb != null) sb.ack_sent(port, commit_stack[0]);
        void'(commit_stack.pop_front());
      end
    end

    // header fault
    fault = 0;
    if (fault_kind.size() > 0 && !nak && !nullified &&
        (fault_kind[0] != FAULT_NOP_BEHIND || kind == tb_pkg::TYPE_NOP)) begin
      fault = fault_kind.pop_front();
      fault_cr_stack = fault_field.pop_front();
      fault_cr_base = fault_base.pop_front();
      offset = fault_offset.pop_front();
    end
    ack_field = 8'(ack_wire);
    if (fault == FAULT_ACK || fault == FAULT_NAK) ack_field = 8'(ack_before) + offset;
    if (fault == FAULT_NAK) nak = 1'b1;
    if (fault == FAULT_NOP_BEHIND) seq = 8'(oldest - 1);

    // Nothing of a reserved type may be taken, so its ACK, NAK and credit are made wrong, and
    // ack_wire and credit_wire keep the last true fields.
    if (reserved) begin
      kind = 2'd3;
      ack_field = 8'(ack_wire) + 8'd100;
      nak = 1'b1;
    end

    // the count carried by a credit fault is not ours, so credit_wire keeps the last true one
    if (fault == FAULT_CREDIT) begin
      cr_stack = fault_cr_stack;
      count_field = 8'(credit_wire[fault_cr_base]) + offset;
    end else if (reserved) begin
      cr_stack = 2'(num_stacks - 1);
      count_field = 8'(credit_wire[num_stacks-1]) + 8'd100;
    end else begin
      cr_stack = pick_credit_stack();
      credit_stack = cr_stack;
      credit_wire[cr_stack] = shown.grant[cr_stack];
      count_field = 8'(credit_wire[cr_stack]);
    end

    flit[31:0] = tb_pkg::make_hdr(kind, stack, seq, ack_field, nak, cr_stack, count_field);
    if (fault != 0) begin
      fault_header.push_back(flit[31:0]);
      fault_slot.push_back(slot);
    end
    if (nullified) begin
      if (nak && !reserved) null_nak_header = flit[31:0];
      flit = tb_pkg::flit_set_null(flit);
      sent_null++;
    end else begin
      flit = tb_pkg::flit_set_crc(flit);
    end
    if (corrupt) begin
      flit[8*tb_pkg::CRC_BYTE] = ~flit[8*tb_pkg::CRC_BYTE];
      injected++;
    end
    if (unacked() > most_unacked) most_unacked = unacked();
    if (record_tx) tx_log.push_back(flit);
    return flit;
  endfunction

  // ------------------------------------------------------------------------------------------
  // receive
  // ------------------------------------------------------------------------------------------

  function void request_nak();
    if (!nak_state) begin
      nak_state = 1'b1;
      nak_events++;
    end
  endfunction

  function void take_ack(bit [7:0] ack, bit nak);
    longint span;
    longint named;
    bit progress;
    if (ack_deaf) return;
    span = longint'(8'(ack - 8'(oldest - 1)));
    if (span > unacked()) begin
      fail($sformatf(
           "%s %0d outside the window [%0d, %0d]",
           nak ? "NAK" : "ACK",
           ack,
           (oldest - 1) & 255,
           (next_seq - 1) & 255
           ));
      return;
    end
    named = oldest - 1 + span;
    progress = 1'b0;
    while (oldest <= named) begin
      void'(replay_flit.pop_front());
      oldest++;
      progress = 1'b1;
    end
    if (progress) timer = 0;
    if (nak) begin
      if (verbose)
        $display(
            "%0t %s: NAK naming %0d, %0d unacknowledged, next %0d",
            $realtime,
            name,
            8'(named),
            unacked(),
            8'(next_seq)
        );
      naks_received++;
      if (replay_next < next_seq && replay_next > named + 1) naks_in_replay++;
      replay_next = named + 1;
    end
    if (replay_next < oldest) replay_next = oldest;
  endfunction

  function void take_credit(bit [1:0] stack, bit [7:0] count);
    int delta;
    if (int'(stack) >= num_stacks) begin
      fail($sformatf("credit for stack %0d, only %0d stacks", stack, num_stacks));
      return;
    end
    delta = int'(8'(count - credit_last[stack]));
    if (delta == 0) return;
    if (delta >= 128) begin
      fail($sformatf(
           "credit count of stack %0d went back from %0d to %0d", stack, credit_last[stack], count
           ));
      return;
    end
    credit_last[stack] = count;
    credit_limit[stack] += longint'(delta);
    if (sb != null) sb.credit_update(port, int'(stack), credit_limit[stack]);
  endfunction

  // Of a nullified flit only the ACK, NAK and credit fields count, as from a NOP.
  virtual function void rx_null(bit [2047:0] flit);
    rx_nullified++;
    if (!null_ok) begin
      fail($sformatf("nullified flit (header %h) after we sent NULL_OK 0", flit[31:0]));
      return;
    end
    if (flit[1:0] != tb_pkg::TYPE_NOP && flit[1:0] != tb_pkg::TYPE_PAYLOAD) return;
    if (flit[20]) rx_null_naks++;
    if (ack_lag > 0) begin
      lag_due.push_back(slot + longint'(ack_lag));
      lag_field.push_back({flit[20], flit[19:12]});
    end else begin
      take_ack(flit[19:12], flit[20]);
    end
    take_credit(flit[22:21], flit[30:23]);
  endfunction

  virtual function void rx_flit(bit [2047:0] flit, bit good);
    bit [1:0] kind;
    bit [1:0] stack;
    bit [7:0] seq;
    int distance;
    longint seq_full;
    int drop;

    if (!good) begin
      rx_bad++;
      request_nak();
      return;
    end
    rx_good++;
    kind  = flit[1:0];
    stack = flit[3:2];
    seq   = flit[11:4];

    if (flit[31]) fail("reserved header bit set");
    if (ack_lag > 0) begin
      lag_due.push_back(slot + longint'(ack_lag));
      lag_field.push_back({flit[20], flit[19:12]});
    end else begin
      take_ack(flit[19:12], flit[20]);
    end
    take_credit(flit[22:21], flit[30:23]);

    distance = int'(8'(seq - 8'(expect_seq)));
    if (kind == tb_pkg::TYPE_NOP) begin
      rx_nop++;
      if (flit[8*tb_pkg::CRC_BYTE-1:32] != '0) fail("NOP with nonzero payload bytes");
      if (stack != 2'd0) fail("NOP with nonzero stack field");
      if (distance == 0) nak_state = 1'b0;
      else if (distance < 128) request_nak();
      return;
    end
    if (kind != tb_pkg::TYPE_PAYLOAD) begin
      fail($sformatf("unknown flit type %0d", kind));
      request_nak();
      return;
    end
    rx_payload++;
    if (int'(stack) >= num_stacks) begin
      fail($sformatf("payload on stack %0d, only %0d stacks", stack, num_stacks));
      request_nak();
      return;
    end

    seq_full = expect_seq + longint'(distance) - ((distance < 128) ? 0 : 256);
    if (arrivals.exists(seq_full)) arrivals[seq_full]++;
    else arrivals[seq_full] = 1;

    drop = -1;
    foreach (drop_seq[k])
    if (drop_seq[k] == seq_full && drop_arrival[k] == arrivals[seq_full]) drop = k;
    if (drop >= 0) begin
      drop_seq.delete(drop);
      drop_arrival.delete(drop);
      injected++;
      request_nak();
      return;
    end

    if (distance >= 128) begin
      duplicates++;
      return;
    end
    if (distance > 0) begin
      gaps++;
      request_nak();
      return;
    end

    // checks on the sender at the other end
    if (committed[stack] >= credit_wire[stack]) begin
      fail($sformatf(
           "payload seq %0d on stack %0d without credit (%0d used of %0d granted)",
           seq,
           stack,
           committed[stack],
           credit_wire[stack]
           ));
      request_nak();
      return;
    end
    if (expect_seq - ack_wire > longint'(peer_window))
      fail($sformatf(
           "payload seq %0d makes %0d unacknowledged (at most %0d)",
           seq,
           expect_seq - ack_wire,
           peer_window
           ));

    // commit
    committed[stack]++;
    committed_total++;
    expect_seq++;
    nak_state = 1'b0;
    commit_stack.push_back(int'(stack));
    drain_due.push_back(slot + longint'(drain_delay));
    drain_stack.push_back(int'(stack));
    take_payload(flit);
  endfunction

  function void report();
    $display(
        "%s: sent %0d new %0d replayed %0d NOP, received %0d payload %0d NOP %0d bad, committed %0d",
        name, sent_new, sent_replay, sent_nop, rx_payload, rx_nop, rx_bad, committed_total);
    $display("%s: NAK sent %0d received %0d, timeouts %0d, duplicates %0d, gaps %0d, injected %0d",
             name, naks_sent, naks_received, timeouts, duplicates, gaps, injected);
    if (sent_null + longint'(rx_nullified) > 0)
      $display("%s: nullified sent %0d (%0d with a NAK, %0d of type 3) received %0d", name,
               sent_null, sent_null_naks, sent_null_reserved, rx_nullified);
  endfunction

endclass

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYMRSVDWORD */
/* verilator lint_on DECLFILENAME */
