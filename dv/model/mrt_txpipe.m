-- Meuse-RT transmit port at the cycle timing of mrt_txs, mrt_rply and mrt_ftx (rumur)

const
  -- mrt_rply at SEQ_W 3
  SEQ_MOD: 8;
  WINDOW: 3;

  READ_GAP: 3;
  SKIP_GAP: 8;
  REPLAY_BOUND: 12;

  -- A beat taken by mrt_ftx in cycle t is complete on x_tx_data in t + 2 at
  -- both widths, at 8 lanes with its second word.
  WIRE_CYCLES: 2;

  -- worst replays, checked from both sides
  WORST_16: 9;
  WORST_8: 11;

  -- feedback input encoding
  FB_NONE: 0;
  FB_ACK: 1;
  FB_NAK: SEQ_MOD + 1;

  -- cut-through starts
  CUT_THROUGH: 0;

  -- line-up of a start, in cycles since beat 0 of the stream reached us
  AGE_READY: 2;
  AGE_MAX: 3;

  -- A clean flit is decided two cycles after its beat 3 lands and we see
  -- that a cycle later, 5 cycles after beat 0 at 16 lanes and 8 at 8 lanes.
  -- Beat 3 is loaded two beat times after the first take, so the take must
  -- come at least this many cycles after beat 0.
  TAKE_LEAD_16: 3;
  TAKE_LEAD_8: 4;

  -- Beat 3 of the stream shows in our buffer this many cycles after beat 0
  -- reached us, one beat time for each beat and a cycle for the write. The
  -- sfb cannot decide the flit before that cycle.
  LAST_IN_16: 4;
  LAST_IN_8: 7;

  -- decision on the flit being cut through
  DECIDE_NONE: 0;
  DECIDE_CLEAN: 1;
  DECIDE_FIXED: 2;
  DECIDE_DROP: 3;

  -- cut-through input encoding: none, the streamed flit decided, a stream
  -- starting with its beat 0, beat 1 or 2 of the stream lost, beat 3 lost
  CUT_OFFER: DECIDE_DROP + 1;
  CUT_LATE: DECIDE_DROP + 2;
  CUT_LATE_LAST: DECIDE_DROP + 3;

type
  Seq: 0..SEQ_MOD-1;
  Feedback: 0..2 * SEQ_MOD;
  BeatIndex: 0..3;
  BufferIndex: 0..1;
  Kind: enum { KIND_IDLE, KIND_SKIP, KIND_FLIT };
  Source: enum { SOURCE_NOP, SOURCE_NEW, SOURCE_REPLAY, SOURCE_CUT };
  Decision: DECIDE_NONE..DECIDE_DROP;
  CutInput: 0..CUT_LATE_LAST;
  CutState: enum { CUT_IDLE, CUT_PENDING, CUT_SENDING };
  Lead: 0..LAST_IN_8;

  -- where the sfb entry of the last kept cut-through flit stands, returning
  -- in the cycle a flit held clean goes back to the head of its queue
  Entry: enum { ENTRY_NONE, ENTRY_HELD, ENTRY_RETURNING, ENTRY_QUEUED, ENTRY_SENT };

  Buffer: record
    valid: boolean;
    landed: boolean;
    replay: boolean;
    seq: Seq;
  end;

var
  -- lane mode, and at 8 lanes whether mrt_ftx takes beats in the read cycles
  wide: boolean;
  ready_odd: boolean;
  odd: boolean;

  -- beat register in front of mrt_ftx
  out_kind: Kind;
  out_index: BeatIndex;
  out_source: Source;
  out_seq: Seq;

  -- flit buffers and sfb reads
  buffers: array [BufferIndex] of Buffer;
  read_wait: 0..READ_GAP;
  p1_live: boolean;
  p1_buffer: BufferIndex;
  p2_live: boolean;
  p2_buffer: BufferIndex;
  queued: boolean;

  -- skip interval
  skip_due_q: boolean;
  skip_beats: 0..SKIP_GAP;

  -- replay ring
  oldest: Seq;
  next_seq: Seq;
  send_seq: Seq;
  replay_start: boolean;

  -- landing stream from the sfb
  cut_want: boolean;
  stream_on: boolean;
  stream_first: boolean;

  -- tentative flit: lined up from its beat 0, on the wire from its take,
  -- settled at its beat 3
  cut_state: CutState;
  cut_ended: boolean;
  cut_lock: boolean;
  cut_lead: Lead;
  cut_last_lost: boolean;
  cut_decision: Decision;
  cut_fresh: boolean;
  cut_spoiled: boolean;
  cut_lost: boolean;
  cut_rejoin: boolean;
  cut_entry: Entry;

  -- receiver and checkers
  rx_expected: Seq;
  wire_expected: Seq;
  waiting: boolean;
  waited: 0..REPLAY_BOUND;

function worst_case(): 0..REPLAY_BOUND;
begin
  if wide then return WORST_16; else return WORST_8; endif;
end;

function diff(a: Seq; b: Seq): Seq;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function inc(a: Seq): Seq;
begin
  return (a + 1) % SEQ_MOD;
end;

function unacked(): Seq;
begin
  return diff(next_seq, oldest);
end;

function ack_of(feedback: Feedback): Seq;
begin
  return (feedback - FB_ACK) % SEQ_MOD;
end;

procedure clear_buffer(b: BufferIndex);
begin
  buffers[b].valid := false;
  undefine buffers[b].landed;
  undefine buffers[b].replay;
  undefine buffers[b].seq;
end;

-- mrt_ftx takes the first beat of a payload flit
-- A flit acknowledged after its read still goes out, and the receiver drops it.
procedure flit_starts(s: Seq; lose: boolean);
var due: Seq;
begin
  if diff(s, oldest) < unacked() then
    if diff(wire_expected, oldest) <= unacked() then
      due := wire_expected;
    else
      due := oldest;
    endif;
    assert diff(due, s) = 0 | diff(due, s) > WINDOW "flit sent twice in one pass";
    assert s = due "unacknowledged flit skipped";
    wire_expected := inc(s);
  endif;
  if waiting then
    assert waited + WIRE_CYCLES <= REPLAY_BOUND "replay later than the bound";
    assert waited + WIRE_CYCLES <= worst_case() "replay later than the model's worst case";
    cover "worst case at 16 lanes" wide & waited + WIRE_CYCLES = WORST_16;
    cover "worst case at 8 lanes, beats taken in read cycles"
      !wide & ready_odd & waited + WIRE_CYCLES = WORST_8;
    cover "worst case at 8 lanes, beats taken between read cycles"
      !wide & !ready_odd & waited + WIRE_CYCLES = WORST_8;
    waiting := false;
    waited := 0;
  endif;
  if !lose & s = rx_expected then
    rx_expected := inc(rx_expected);
  endif;
end;

-- We keep buffer 0 as the head and count sequence numbers from the oldest
-- unacknowledged flit. Both are renamings and cut the states about sixteenfold.
procedure rebase(rotate: boolean);
var base: Seq;
    spare: Buffer;
begin
  if rotate then
    spare := buffers[0];
    buffers[0] := buffers[1];
    buffers[1] := spare;
    if p1_live then p1_buffer := 1 - p1_buffer; endif;
    if p2_live then p2_buffer := 1 - p2_buffer; endif;
  endif;
  base := oldest;
  oldest := 0;
  next_seq := diff(next_seq, base);
  send_seq := diff(send_seq, base);
  rx_expected := diff(rx_expected, base);
  wire_expected := diff(wire_expected, base);
  if !isundefined(out_seq) then out_seq := diff(out_seq, base); endif;
  for b: BufferIndex do
    if buffers[b].valid then buffers[b].seq := diff(buffers[b].seq, base); endif;
  endfor;
end;

procedure reset(lanes16: boolean; phase: boolean);
begin
  wide := lanes16;
  ready_odd := phase;
  odd := false;
  out_kind := KIND_IDLE;
  out_index := 0;
  out_source := SOURCE_NOP;
  undefine out_seq;
  for b: BufferIndex do
    clear_buffer(b);
  endfor;
  read_wait := 0;
  p1_live := false;
  undefine p1_buffer;
  p2_live := false;
  undefine p2_buffer;
  queued := false;
  skip_due_q := false;
  skip_beats := 0;
  oldest := 0;
  next_seq := 0;
  send_seq := 0;
  replay_start := false;
  rx_expected := 0;
  wire_expected := 0;
  waiting := false;
  waited := 0;
  cut_want := false;
  stream_on := false;
  stream_first := false;
  cut_state := CUT_IDLE;
  cut_ended := false;
  cut_lock := false;
  cut_lead := 0;
  cut_last_lost := false;
  cut_decision := DECIDE_NONE;
  cut_fresh := false;
  cut_spoiled := false;
  cut_lost := false;
  cut_rejoin := false;
  cut_entry := ENTRY_NONE;
end;

procedure cut_clear();
begin
  cut_state := CUT_IDLE;
  cut_lead := 0;
  cut_last_lost := false;
  cut_decision := DECIDE_NONE;
  cut_spoiled := false;
  cut_lost := false;
end;

-- The far receiver's hold changes the cycle only while it can hold back a
-- NOP or keep a stream lined up. Elsewhere we leave it off, which saves
-- about 40 % of the rules fired, and a trace copy drops it there too.
function hold_matters(arrive: boolean): boolean;
begin
  return (!buffers[0].valid & !buffers[1].valid & send_seq = next_seq & !replay_start
          & unacked() != WINDOW
          & (!(queued | arrive | cut_rejoin) | cut_state != CUT_IDLE | cut_ended))
         | (cut_state = CUT_PENDING & cut_decision = DECIDE_NONE);
end;

function take_lead(): Lead;
begin
  if wide then return TAKE_LEAD_16; else return TAKE_LEAD_8; endif;
end;

function last_in(): Lead;
begin
  if wide then return LAST_IN_16; else return LAST_IN_8; endif;
end;

startstate "16 lanes"
begin
  reset(true, true);
end;

startstate "8 lanes, beats taken in read cycles"
begin
  reset(false, true);
end;

startstate "8 lanes, beats taken between read cycles"
begin
  reset(false, false);
end;

ruleset feedback: Feedback; arrive: boolean; interval: boolean; lose: boolean;
        hold: boolean; cut_input: CutInput do
  rule "clock"
    -- an ACK or NAK names a flit the receiver has committed, or the one before the oldest
    (feedback = FB_NONE
     | diff(inc(ack_of(feedback)), oldest) <= diff(rx_expected, oldest))
    & (arrive -> !queued)
    -- The interval may fall due at any flit beat SKIP_GAP or more beats after
    -- the last skip set, which takes in every SKIP_INTERVAL of SKIP_GAP or more.
    & (interval -> !skip_due_q & skip_beats + 1 >= SKIP_GAP & out_kind = KIND_FLIT
                   & (wide | odd = ready_odd))
    -- the receiver loses a flit whose first beat goes out
    & (lose -> out_kind = KIND_FLIT & out_index = 0 & out_source != SOURCE_NOP)
    -- The sfb starts a stream at a landing beat 0 while we want one. It
    -- decides the streamed flit once its beat 3 is with us and before any
    -- later flit commits, and the decision reaches us only while the stream
    -- is on. An earlier flit that commits as the stream starts shows in its
    -- queue in the first cycle the stream waits, and never later, because
    -- until its commit sfb_ct_first gives the stream up.
    & (cut_input = CUT_OFFER -> CUT_THROUGH = 1 & cut_want & !stream_on)
    & ((cut_input > DECIDE_NONE & cut_input <= DECIDE_DROP)
       -> stream_on & cut_want & cut_state != CUT_IDLE & cut_decision = DECIDE_NONE
          & cut_lead >= last_in())
    & (arrive -> !(stream_on & cut_want & cut_state != CUT_IDLE & cut_decision = DECIDE_NONE
                   & !(cut_state = CUT_PENDING & cut_lead = 1)))
    -- Flits commit one per cycle and show in their queue a cycle after the
    -- commit, when a streamed flit also shows decided, so no other flit
    -- shows in the first cycle of that decision.
    & (arrive -> !cut_fresh)
    & (hold -> hold_matters(arrive))
    -- a beat of the stream does not reach us, beat 3 in the cycle it is due
    & (cut_input = CUT_LATE -> stream_on)
    & (cut_input = CUT_LATE_LAST -> stream_on & (cut_state = CUT_IDLE | cut_lead + 1 = last_in()))
  ==>
  var
    ready: boolean;
    nak: boolean;
    acked: Seq;
    replay_valid: boolean;
    full: boolean;
    out_first: boolean;
    held: boolean;
    may_hold: boolean;
    rejoin_seen: boolean;
    buffer_free: boolean;
    pick_valid: boolean;
    slot_free: boolean;
    pend_ok: boolean;
    cut_ready: boolean;
    age_ok: boolean;
    cut_go: boolean;
    nop_ok: boolean;
    withdraw: boolean;
    skip_sent: boolean;
    taken: boolean;
    skip_due: boolean;
    flit_beat: boolean;
    load_next: boolean;
    load_start: boolean;
    head_in_use: boolean;
    release: boolean;
    keep_head: boolean;
    p1_stays: boolean;
    landing: boolean;
    flit_ready: boolean;
    can_read: boolean;
    replay_go: boolean;
    take: boolean;
    alloc_seq: Seq;
    oldest_next: Seq;
    next_next: Seq;
    send_next: Seq;
    valid_next: array [BufferIndex] of boolean;
    head_next: BufferIndex;
    alloc_buffer: BufferIndex;
    new_start: boolean;
    buffered: boolean;
    in_buffer: boolean;
    cut_taken: boolean;
    arm: boolean;
    enter: boolean;
    cut_start: boolean;
    cut_settle: boolean;
    cut_good: boolean;
    cut_end: boolean;
    sending: boolean;
    gave_up: boolean;
    verdict: Decision;
    cut_receiver_loses: boolean;
    rejoin_taken: boolean;
    cut_offer: boolean;
    decide: Decision;
    late: boolean;
  begin
    cut_offer := cut_input = CUT_OFFER;
    if cut_input <= DECIDE_DROP then decide := cut_input; else decide := DECIDE_NONE; endif;
    late := cut_input = CUT_LATE | cut_input = CUT_LATE_LAST;

    if waiting then waited := waited + 1; endif;

    ready := wide | odd = ready_odd;
    nak := feedback >= FB_NAK;
    if feedback != FB_NONE then acked := ack_of(feedback); endif;
    replay_valid := send_seq != next_seq;
    full := unacked() = WINDOW;

    -- offer and hold-back
    -- A stream locks the choice of a new flit once it owns the slot, from the
    -- cycle after its first beat is loaded or its flit shows decided clean, so
    -- the sequence number and ring slot of the next flit wait for how the
    -- tentative flit ends. Before that a queued flit is chosen at once and the
    -- stream gives up. A kept flit that did not go good shows in its queue
    -- again two cycles after the end.
    out_first := out_kind = KIND_FLIT & out_index = 0;
    held := cut_state != CUT_IDLE & cut_decision = DECIDE_CLEAN;
    may_hold := cut_state != CUT_IDLE & cut_decision = DECIDE_NONE
                & ((cut_lead >= last_in() & !cut_last_lost) | cut_state = CUT_SENDING);
    rejoin_seen := cut_rejoin & !cut_ended;
    buffer_free := !(buffers[0].valid & buffers[1].valid) | replay_start;
    pick_valid := buffer_free & !replay_valid & !full & (queued | arrive | rejoin_seen) & !cut_lock;
    slot_free := !buffers[0].valid & !buffers[1].valid & !pick_valid & !replay_valid
                 & !replay_start;

    -- line-up
    -- A streamed flit stays a candidate while nothing else wants the slot and,
    -- until its decision, the far receiver holds it. It may start once beat 0
    -- has been here for AGE_READY cycles, or AGE_MAX when mrt_ftx would take
    -- it in the next cycle. Meanwhile, and while the far receiver holds any
    -- flit for us, no NOP starts and skip sets go instead.
    pend_ok := !replay_valid & !replay_start & !full & !(queued | arrive | cut_rejoin)
               & ((cut_decision = DECIDE_NONE & hold) | cut_decision = DECIDE_CLEAN);
    cut_ready := cut_state = CUT_PENDING & pend_ok;
    if !wide & !ready then
      age_ok := cut_lead >= AGE_MAX;
    else
      age_ok := cut_lead >= AGE_READY;
    endif;
    cut_go := cut_ready & age_ok;
    nop_ok := slot_free & !(hold & !full) & !cut_ready;

    withdraw := out_first
                & (nak | replay_start | (!wide & out_source = SOURCE_NOP & !nop_ok));
    skip_sent := ready & (out_kind != KIND_FLIT | withdraw);
    taken := ready & out_kind != KIND_IDLE & !withdraw;
    flit_beat := taken & out_kind = KIND_FLIT;
    skip_due := skip_due_q & !(out_kind = KIND_SKIP & taken);
    buffered := out_source = SOURCE_NEW | out_source = SOURCE_REPLAY;
    in_buffer := out_source != SOURCE_NOP;
    cut_taken := taken & out_first & out_source = SOURCE_CUT;

    -- wire
    if taken & out_first & buffered then
      flit_starts(out_seq, lose);
    endif;
    if cut_taken then
      assert cut_lead >= take_lead() "tentative flit settles before its decision can be seen";
      cut_lost := lose;
    endif;

    -- beat register bookkeeping
    load_next := taken & out_kind = KIND_FLIT & out_index != 3;
    load_start := !load_next & (out_kind != KIND_FLIT | taken | out_first);
    head_in_use := out_kind = KIND_FLIT & in_buffer & (out_index = 1 | out_index = 2);
    release := load_next & out_index = 2 & in_buffer;
    keep_head := head_in_use & !release;

    -- read returns and take-back
    p1_stays := p1_live & (!replay_start | (head_in_use & p1_buffer = 0));
    landing := p2_live & (!replay_start | (head_in_use & p2_buffer = 0));
    flit_ready := buffers[0].valid & !replay_start
                  & (buffers[0].landed | (landing & p2_buffer = 0));

    -- choice and read
    can_read := read_wait = 0 & odd;
    replay_go := buffer_free & replay_valid & can_read;
    take := pick_valid & can_read;
    if take then
      assert !held & cut_entry != ENTRY_RETURNING "flit chosen ahead of a kept flit held out of its queue";
    endif;
    if cut_entry = ENTRY_RETURNING then cut_entry := ENTRY_QUEUED; endif;

    -- tentative flit
    -- A NAK or replay start from the take of the first beat on spoils the
    -- flit, and it counts before the verdict of its own cycle, like a NAK
    -- before a slot decision. A lost beat spoils it at any time.
    arm := CUT_THROUGH = 1 & slot_free & !full;
    enter := cut_state = CUT_IDLE & cut_want & stream_first & arm & !replay_go & !take;
    cut_start := load_start & !skip_due & !flit_ready & cut_go;
    if cut_state != CUT_IDLE & late then
      cut_spoiled := true;
    endif;
    if cut_state = CUT_SENDING & (nak | replay_start) then
      cut_spoiled := true;
    endif;

    -- beat 3 settles the flit as it is loaded
    cut_settle := load_next & out_source = SOURCE_CUT & out_index = 2;
    verdict := cut_decision;
    cut_good := cut_settle & verdict = DECIDE_CLEAN & !cut_spoiled;
    if cut_good then
      assert cut_entry = ENTRY_HELD "cut-through flit sent twice";
      assert out_seq = next_seq "cut-through flit lost its sequence number";
      assert !full "cut-through flit without a ring slot";
      cut_entry := ENTRY_SENT;
    endif;
    cut_receiver_loses := cut_lost;

    -- decision and end of the stream
    -- A kept flit that does not go good joins its queue at the head.
    if decide != DECIDE_NONE then
      cut_decision := decide;
      if decide != DECIDE_DROP then cut_entry := ENTRY_HELD; endif;
    endif;
    cut_end := (cut_state = CUT_PENDING & !cut_taken & !pend_ok) | cut_settle;
    sending := cut_state = CUT_SENDING;
    gave_up := cut_state = CUT_PENDING & cut_end;
    if cut_end & !cut_good
       & (cut_decision = DECIDE_CLEAN | cut_decision = DECIDE_FIXED) then
      cut_rejoin := true;
      if cut_decision = DECIDE_CLEAN then
        cut_entry := ENTRY_RETURNING;
      else
        cut_entry := ENTRY_QUEUED;
      endif;
    endif;
    rejoin_taken := take & rejoin_seen;
    if rejoin_taken then
      assert cut_entry = ENTRY_QUEUED "cut-through flit sent twice";
      cut_entry := ENTRY_SENT;
    endif;
    if replay_go then
      assert diff(send_seq, oldest) < unacked() "freed entry read";
      alloc_seq := send_seq;
    elsif take then
      alloc_seq := next_seq;
    endif;

    -- replay ring
    if feedback != FB_NONE then oldest_next := inc(acked); else oldest_next := oldest; endif;
    if take | cut_good then next_next := inc(next_seq); else next_next := next_seq; endif;
    if nak
       | (feedback != FB_NONE
          & diff(inc(acked), oldest) > diff(send_seq, oldest) + (replay_go ? 1 : 0)) then
      send_next := oldest_next;
    elsif replay_go then
      send_next := inc(send_seq);
    elsif (take | cut_good) & !replay_valid then
      send_next := next_next;
    else
      send_next := send_seq;
    endif;
    new_start := nak & oldest_next != next_next;

    -- buffer valid bits
    for b: BufferIndex do
      valid_next[b] := buffers[b].valid;
    endfor;
    head_next := 0;
    if release then
      valid_next[0] := false;
      head_next := 1;
    endif;
    if replay_start then
      for b: BufferIndex do
        if !keep_head | b != head_next then valid_next[b] := false; endif;
      endfor;
    endif;
    if valid_next[head_next] then alloc_buffer := 1 - head_next; else alloc_buffer := head_next; endif;

    -- beat register
    if load_next then
      out_index := out_index + 1;
    elsif load_start then
      out_index := 0;
      if skip_due then
        out_kind := KIND_SKIP;
        out_source := SOURCE_NOP;
        undefine out_seq;
      elsif flit_ready then
        out_kind := KIND_FLIT;
        if buffers[0].replay then out_source := SOURCE_REPLAY; else out_source := SOURCE_NEW; endif;
        out_seq := buffers[0].seq;
      elsif cut_go then
        out_kind := KIND_FLIT;
        out_source := SOURCE_CUT;
        out_seq := next_seq;
      elsif nop_ok then
        out_kind := KIND_FLIT;
        out_source := SOURCE_NOP;
        undefine out_seq;
      else
        out_kind := KIND_SKIP;
        out_source := SOURCE_NOP;
        undefine out_seq;
      endif;
    endif;

    -- buffers
    -- The tentative flit takes the head buffer when its first beat is taken.
    if landing then
      assert buffers[p2_buffer].valid "beat 0 lands in a free buffer";
      buffers[p2_buffer].landed := true;
    endif;
    for b: BufferIndex do
      if !valid_next[b] then clear_buffer(b); endif;
    endfor;
    if replay_go | take then
      buffers[alloc_buffer].valid := true;
      buffers[alloc_buffer].landed := false;
      buffers[alloc_buffer].replay := replay_go;
      buffers[alloc_buffer].seq := alloc_seq;
    endif;
    if cut_taken then
      assert !buffers[0].valid "tentative flit without a free head buffer";
      buffers[0].valid := true;
      buffers[0].landed := true;
      buffers[0].replay := false;
      buffers[0].seq := next_seq;
    endif;

    -- read pipeline
    if p1_stays then
      p2_live := true;
      p2_buffer := p1_buffer;
    else
      p2_live := false;
      undefine p2_buffer;
    endif;
    if replay_go | take then
      p1_live := true;
      p1_buffer := alloc_buffer;
      read_wait := READ_GAP;
    else
      p1_live := false;
      undefine p1_buffer;
      if read_wait > 0 then read_wait := read_wait - 1; endif;
    endif;
    if rejoin_taken then
      cut_rejoin := false;
      queued := queued | arrive;
    else
      queued := (queued | arrive) & !take;
    endif;

    -- skip interval counter
    if skip_sent then
      skip_due_q := false;
      skip_beats := 0;
    elsif flit_beat then
      if skip_beats < SKIP_GAP then skip_beats := skip_beats + 1; endif;
      if interval then skip_due_q := true; endif;
    endif;

    -- replay ring registers
    oldest := oldest_next;
    next_seq := next_next;
    send_seq := send_next;
    replay_start := new_start;
    if cut_good then flit_starts(out_seq, cut_receiver_loses); endif;

    -- stream and tentative flit registers
    stream_on := cut_offer | (stream_on & cut_want);
    stream_first := cut_offer;
    cut_fresh := decide != DECIDE_NONE;
    -- The sfb may hold a flit it decides clean as the stream ends, so the
    -- lock covers the cycle after an undecided end as well once beat 3 is in
    -- or on the wire.
    if cut_end then
      cut_lock := (held & !cut_good) | may_hold;
    else
      cut_lock := cut_state != CUT_IDLE & (cut_lock | cut_start | held);
    endif;
    if cut_state = CUT_IDLE then cut_want := arm; else cut_want := !cut_end; endif;
    cut_ended := cut_end;
    if enter then
      assert cut_entry = ENTRY_NONE | cut_entry = ENTRY_SENT "cut-through start with its queue not empty";
      cut_state := CUT_PENDING;
      cut_lead := 1;
      cut_entry := ENTRY_NONE;
    elsif cut_end then
      cut_clear();
    else
      if cut_taken then cut_state := CUT_SENDING; endif;
      if cut_state != CUT_IDLE & cut_lead < last_in() then cut_lead := cut_lead + 1; endif;
      if cut_state != CUT_IDLE & cut_input = CUT_LATE_LAST then cut_last_lost := true; endif;
    endif;

    -- checkers
    if nak then
      wire_expected := oldest_next;
      waiting := new_start;
      waited := 0;
    elsif waiting & oldest_next = next_next then
      waiting := false;
      waited := 0;
    endif;

    -- every outcome of a tentative flit is reachable when starts are on
    cover "cut-through flit sent good" CUT_THROUGH = 0 | cut_good;
    cover "kept flit nullified"
      CUT_THROUGH = 0 | (cut_settle & !cut_good & (verdict = DECIDE_CLEAN | verdict = DECIDE_FIXED));
    cover "dropped flit nullified" CUT_THROUGH = 0 | (cut_settle & verdict = DECIDE_DROP);
    cover "undecided flit nullified" CUT_THROUGH = 0 | (cut_settle & verdict = DECIDE_NONE);
    cover "start lined up behind a skip set"
      CUT_THROUGH = 0 | (cut_ready & !cut_go & load_start & slot_free & !skip_due);
    cover "stream given up before its start" CUT_THROUGH = 0 | gave_up;
    cover "replay read during a cut-through flit" CUT_THROUGH = 0 | (sending & replay_go);
    cover "nullified flit sent from its queue" CUT_THROUGH = 0 | rejoin_taken;
    cover "stream gives way to a queued flit" CUT_THROUGH = 0 | (take & gave_up);

    odd := !odd;
    rebase(head_next = 1);
  endrule;
endruleset;

-- waited counts the cycles since the NAK in which the replay did not start
invariant "replay within the bound"
  waiting -> waited + WIRE_CYCLES < REPLAY_BOUND;

invariant "receiver never ahead of the sender"
  diff(rx_expected, oldest) <= unacked();
