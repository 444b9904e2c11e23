-- Meuse-RT link protocol on both hops, message level (rumur)
-- TAGS must equal the larger of TAGS_AB and TAGS_BA.

const
  SEQ_MOD: 8;
  SEQ_HALF: 4;
  WINDOW: 3;
  STACKS: 1;
  TAGS_AB: 1;
  TAGS_BA: 1;
  TAGS: 1;
  CHANNEL_DEPTH: 1;
  RESERVED: 1;
  POOL: 1;
  POOL_CAP: 1;
  QUEUE_DEPTH: RESERVED + POOL_CAP;
  NEIGHBOR_BUFFER: 1;
  MAX_FAULTS: 1;
  MAX_RESETS: 0;
  MAX_REQUESTS: 0;
  MAX_NULLS: 0;
  -- [0] A to B, [1] B to A, as in CT_CTRL
  CUT_THROUGH: 0;
  MAILBOX_DEPTH: 2;

  -- ends: neighbor A, retimer port A, retimer port B, neighbor B
  END_A: 0;
  END_RA: 1;
  END_RB: 2;
  END_B: 3;

  -- directions
  DIR_AB: 0;
  DIR_BA: 1;

type
  Seq: 0..SEQ_MOD-1;
  Stack: 0..STACKS-1;
  Tag: 1..TAGS;
  TagCount: 0..TAGS;
  EndId: 0..3;
  HopId: 0..1;
  DirId: 0..1;
  RingCount: 0..WINDOW;
  RingIndex: 0..WINDOW-1;
  QueueCount: 0..QUEUE_DEPTH;
  QueueIndex: 0..QUEUE_DEPTH-1;
  ChannelCount: 0..CHANNEL_DEPTH;
  ChannelIndex: 0..CHANNEL_DEPTH-1;
  MailboxCount: 0..MAILBOX_DEPTH;
  MailboxIndex: 0..MAILBOX_DEPTH-1;

  FlitKind: enum { NOP, PAYLOAD };
  Verdict: enum { CT_NONE, CT_WAIT, CT_KEPT, CT_DROPPED };

  Flit: record
    kind: FlitKind;
    stack: Stack;
    seq: Seq;
    ack: Seq;
    nak: boolean;
    credit_stack: Stack;
    credit_count: Seq;
    tag: Tag;
    nullified: boolean;
    -- cut: the upstream flit a retimer port is cutting through
    -- copy, held: the cut-through copy, held until its last beat
    cut: boolean;
    copy: boolean;
    held: boolean;
  end;

  Channel: record
    flits: array [ChannelIndex] of Flit;
    count: ChannelCount;
  end;

  Descriptor: record
    stack: Stack;
    tag: Tag;
  end;

  LinkEnd: record
    -- transmit side
    next_seq: Seq;
    oldest: Seq;
    send_seq: Seq;
    ring: array [RingIndex] of Descriptor;
    credit_limit: array [Stack] of Seq;
    credit_used: array [Stack] of Seq;
    -- receive side
    expected: Seq;
    nak_state: boolean;
    nak_pending: boolean;
    granted: array [Stack] of Seq;
    committed: array [Stack] of Seq;
  end;

  StackQueue: record
    tags: array [QueueIndex] of Tag;
    count: QueueCount;
    sent: QueueCount;
  end;

  HopState: enum { HOP_UP, HOP_TRAIN, HOP_IDLE };

  CutThrough: record
    verdict: Verdict;
    stack: Stack;
    spoiled: boolean;
  end;

  RetimerPower: enum { RP_RUN, RP_PENDING, RP_GRANTED, RP_IDLE };
  NeighborPower: enum { NP_RUN, NP_REQUESTED, NP_CONFIRMED, NP_ABORTED, NP_IDLE };
  Answer: enum { ANS_NONE, ANS_CONFIRM, ANS_ABORT };
  PowerMessage: enum { LP_REQ, LP_CONFIRM, LP_ABORT, LP_GRANT, LP_DECLINE, LP_CANCEL };

  Mailbox: record
    messages: array [MailboxIndex] of PowerMessage;
    count: MailboxCount;
  end;

var
  link: array [EndId] of LinkEnd;
  channel: array [EndId] of Channel;
  sfb: array [DirId] of array [Stack] of StackQueue;
  hop: array [HopId] of HopState;
  fresh: array [HopId] of boolean;
  resets: 0..MAX_RESETS;
  faults: 0..MAX_FAULTS;
  nulls: 0..MAX_NULLS;
  ct: array [DirId] of CutThrough;

  -- low-power handshake
  retimer_power: RetimerPower;
  pending_hop: HopId;
  first_asker: HopId;
  answer: array [HopId] of Answer;
  neighbor_power: array [HopId] of NeighborPower;
  sent_after_request: array [HopId] of boolean;
  requests: array [HopId] of 0..MAX_REQUESTS;
  to_retimer: array [HopId] of Mailbox;
  to_neighbor: array [HopId] of Mailbox;

  -- ghost bookkeeping for delivery
  produced: array [DirId] of array [Stack] of TagCount;
  last_delivered: array [DirId] of array [Stack] of TagCount;
  delivered: array [DirId] of array [Stack] of array [Tag] of boolean;
  crossed_down: array [DirId] of array [Stack] of array [Tag] of boolean;
  good_copy: array [DirId] of array [Stack] of array [Tag] of boolean;

-- topology helpers

function peer(e: EndId): EndId;
begin
  if e % 2 = 0 then return e + 1; else return e - 1; endif;
end;

function peer_port(e: EndId): EndId;
begin
  return 3 - e;
end;

function hop_of(e: EndId): HopId;
begin
  return e / 2;
end;

function is_retimer(e: EndId): boolean;
begin
  return e = END_RA | e = END_RB;
end;

function tx_dir(e: EndId): DirId;
begin
  return e % 2;
end;

function rx_dir(e: EndId): DirId;
begin
  return 1 - (e % 2);
end;

function neighbor_of(h: HopId): EndId;
begin
  if h = 0 then return END_A; else return END_B; endif;
end;

function retimer_of(h: HopId): EndId;
begin
  if h = 0 then return END_RA; else return END_RB; endif;
end;

-- modular arithmetic

function seq_add(a: Seq; b: 0..SEQ_MOD): Seq;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_diff(a: Seq; b: Seq): Seq;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function unacked(e: EndId): Seq;
begin
  return seq_diff(link[e].next_seq, link[e].oldest);
end;

function credits(e: EndId; s: Stack): Seq;
begin
  return seq_diff(link[e].credit_limit[s], link[e].credit_used[s]);
end;

function outstanding(e: EndId; s: Stack): Seq;
begin
  return seq_diff(link[e].granted[s], link[e].committed[s]);
end;

-- entries a receiving end owns for a stack (held or promised)
function owned(e: EndId; s: Stack): 0..SEQ_MOD*2;
begin
  if is_retimer(e) then
    return sfb[rx_dir(e)][s].count + outstanding(e, s);
  else
    return outstanding(e, s);
  endif;
end;

function pool_used(e: EndId): 0..SEQ_MOD*4;
var used: 0..SEQ_MOD*4;
begin
  used := 0;
  for s: Stack do
    if owned(e, s) > RESERVED then
      used := used + owned(e, s) - RESERVED;
    endif;
  endfor;
  return used;
end;

function may_grant(e: EndId; s: Stack): boolean;
begin
  return is_retimer(e)
       & owned(e, s) >= RESERVED
       & owned(e, s) < RESERVED + POOL_CAP
       & pool_used(e) < POOL;
end;

-- reserved entries are granted as soon as they are free
procedure refill(e: EndId);
begin
  for s: Stack do
    while owned(e, s) < RESERVED do
      link[e].granted[s] := seq_add(link[e].granted[s], 1);
    endwhile;
  endfor;
end;

function retimer_holds_nothing(): boolean;
begin
  return (forall d: DirId do forall s: Stack do sfb[d][s].count = 0 endforall endforall)
       & unacked(END_RA) = 0 & unacked(END_RB) = 0
       & !link[END_RA].nak_state & !link[END_RB].nak_state
       & ct[DIR_AB].verdict = CT_NONE & ct[DIR_BA].verdict = CT_NONE;
end;

function retimer_empty(): boolean;
begin
  return retimer_holds_nothing() & hop[0] = HOP_UP & hop[1] = HOP_UP;
end;

function tags(d: DirId): TagCount;
begin
  if d = DIR_AB then return TAGS_AB; else return TAGS_BA; endif;
end;

function all_done(): boolean;
begin
  return forall d: DirId do forall s: Stack do
           produced[d][s] = tags(d)
           & forall t: Tag do t > tags(d) | delivered[d][s][t] | crossed_down[d][s][t] endforall
         endforall endforall;
end;

-- cut-through helpers

function cut_enabled(d: DirId): boolean;
begin
  if d = DIR_AB then return CUT_THROUGH % 2 = 1; else return CUT_THROUGH / 2 = 1; endif;
end;

-- the neighbor whose flits a retimer port can cut through
function upstream(e: EndId): EndId;
begin
  if hop_of(e) = 0 then return END_B; else return END_A; endif;
end;

-- a kept flit is held out of its stack queue until its copy's last beat
function held_back(d: DirId; s: Stack): boolean;
begin
  if ct[d].verdict = CT_KEPT then
    return ct[d].stack = s;
  endif;
  return false;
end;

function copy_on_wire(e: EndId): boolean;
begin
  if channel[e].count = 0 then return false; endif;
  return channel[e].flits[channel[e].count - 1].held;
end;

-- the flit at the head of a channel has had its last beat
function arrived(c: EndId): boolean;
begin
  if channel[c].count = 0 then return false; endif;
  return !channel[c].flits[0].held;
end;

function payload_ready(e: EndId): boolean;
begin
  return unacked(e) < WINDOW
       & exists s: Stack do
           credits(e, s) > 0
           & sfb[tx_dir(e)][s].sent < sfb[tx_dir(e)][s].count
           & !held_back(tx_dir(e), s)
         endexists;
end;

-- A NOP whose arrival would change nothing at the peer is a stutter, so
-- we only send NOPs that carry news. The peer state read here is the state
-- the NOP will meet, because the channel is empty when a NOP is sent.
function nop_useful(e: EndId; c: Stack): boolean;
var p: EndId;
begin
  p := peer(e);
  return link[e].nak_pending
       | link[e].expected != link[p].oldest
       | link[e].granted[c] != link[p].credit_limit[c]
       | (link[e].next_seq != link[p].expected) != link[p].nak_state;
end;

-- mailboxes

procedure post(var box: Mailbox; m: PowerMessage);
begin
  assert box.count < MAILBOX_DEPTH "mailbox overflow";
  box.messages[box.count] := m;
  box.count := box.count + 1;
end;

procedure take(var box: Mailbox);
begin
  for i: MailboxIndex do
    if i + 1 < box.count then
      box.messages[i] := box.messages[i + 1];
    endif;
  endfor;
  box.count := box.count - 1;
  undefine box.messages[box.count];
end;

-- channels

-- A cut-through flit whose upstream copy leaves its channel is dropped,
-- unless receive() commits it right after the pop.
procedure flush(c: EndId);
begin
  for i: ChannelIndex do
    if i < channel[c].count then
      if channel[c].flits[i].cut & ct[tx_dir(c)].verdict = CT_WAIT then
        ct[tx_dir(c)].verdict := CT_DROPPED;
      endif;
    endif;
  endfor;
  undefine channel[c].flits;
  channel[c].count := 0;
end;

procedure pop(c: EndId);
begin
  if channel[c].flits[0].cut & ct[tx_dir(c)].verdict = CT_WAIT then
    ct[tx_dir(c)].verdict := CT_DROPPED;
  endif;
  for i: ChannelIndex do
    if i + 1 < channel[c].count then
      channel[c].flits[i] := channel[c].flits[i + 1];
    endif;
  endfor;
  channel[c].count := channel[c].count - 1;
  undefine channel[c].flits[channel[c].count];
end;

-- common header fields of every outgoing flit
procedure stamp(e: EndId; s: Stack; var f: Flit);
begin
  f.nullified := false;
  f.cut := false;
  f.copy := false;
  f.held := false;
  f.ack := seq_diff(link[e].expected, 1);
  f.nak := link[e].nak_pending;
  f.credit_stack := s;
  f.credit_count := link[e].granted[s];
  link[e].nak_pending := false;
end;

procedure push(e: EndId; f: Flit);
begin
  channel[e].flits[channel[e].count] := f;
  channel[e].count := channel[e].count + 1;
end;

-- a new payload flit takes its sequence number, a credit and a ring slot
procedure take_sequence(e: EndId; s: Stack; t: Tag);
begin
  link[e].ring[unacked(e)].stack := s;
  link[e].ring[unacked(e)].tag := t;
  link[e].credit_used[s] := seq_add(link[e].credit_used[s], 1);
  link[e].next_seq := seq_add(link[e].next_seq, 1);
  link[e].send_seq := link[e].next_seq;
end;

-- delivery check at a neighbor
procedure deliver(d: DirId; s: Stack; t: Tag);
begin
  assert !delivered[d][s][t] "flit delivered twice";
  assert t > last_delivered[d][s] "flit delivered out of order";
  for u: Tag do
    if u > last_delivered[d][s] & u < t then
      assert crossed_down[d][s][u] "flit skipped without a link down";
    endif;
  endfor;
  delivered[d][s][t] := true;
  last_delivered[d][s] := t;
end;

-- free acknowledged descriptors from the front of a ring
procedure retire(e: EndId; n: RingCount);
var count: RingCount;
begin
  count := unacked(e);
  for i: RingIndex do
    if i < n & is_retimer(e) then
      alias q: sfb[tx_dir(e)][link[e].ring[i].stack] do
        assert q.sent > 0 & q.tags[0] = link[e].ring[i].tag "ring and sfb disagree";
        for j: QueueIndex do
          if j + 1 < q.count then q.tags[j] := q.tags[j + 1]; endif;
        endfor;
        q.count := q.count - 1;
        q.sent := q.sent - 1;
        undefine q.tags[q.count];
      endalias;
    endif;
  endfor;
  for i: RingIndex do
    if i + n < count then
      link[e].ring[i] := link[e].ring[i + n];
    endif;
  endfor;
  for i: RingIndex do
    if i >= count - n then undefine link[e].ring[i]; endif;
  endfor;
  link[e].oldest := seq_add(link[e].oldest, n);
  if is_retimer(e) then
    refill(peer_port(e));
  endif;
end;

procedure clear_link(e: EndId);
begin
  link[e].next_seq := 0;
  link[e].oldest := 0;
  link[e].send_seq := 0;
  undefine link[e].ring;
  for s: Stack do
    link[e].credit_limit[s] := 0;
    link[e].credit_used[s] := 0;
    link[e].granted[s] := 0;
    link[e].committed[s] := 0;
    if !is_retimer(e) then
      link[e].granted[s] := NEIGHBOR_BUFFER;
    endif;
  endfor;
  link[e].expected := 0;
  link[e].nak_state := false;
  link[e].nak_pending := false;
end;

-- receiver asks for one NAK
procedure request_nak(e: EndId);
begin
  if !link[e].nak_state then
    link[e].nak_state := true;
    link[e].nak_pending := true;
  endif;
end;

procedure receive(e: EndId; f: Flit);
var n: Seq;
    d: Seq;
begin
  -- ACK or NAK
  n := seq_diff(seq_add(f.ack, 1), link[e].oldest);
  assert n <= unacked(e) "ACK outside the window";
  if seq_diff(link[e].send_seq, link[e].oldest) < n then
    link[e].send_seq := seq_add(link[e].oldest, n);
  endif;
  retire(e, n);
  if f.nak then
    link[e].send_seq := seq_add(f.ack, 1);
    if is_retimer(e) & ct[tx_dir(e)].verdict != CT_NONE then
      ct[tx_dir(e)].spoiled := true;
    endif;
  endif;

  -- credit return
  d := seq_diff(f.credit_count, link[e].credit_limit[f.credit_stack]);
  assert d < SEQ_HALF "credit count older than the one held";
  link[e].credit_limit[f.credit_stack] := f.credit_count;

  -- a nullified flit is a NOP without its sequence field
  if f.nullified then return; endif;

  -- sequence check
  d := seq_diff(f.seq, link[e].expected);
  if f.kind = NOP then
    if d = 0 then
      link[e].nak_state := false;
    elsif d < SEQ_HALF then
      request_nak(e);
    else
      error "NOP announces a sequence number already committed";
    endif;
  elsif d = 0 then
    assert outstanding(e, f.stack) > 0 "payload flit without credit";
    if is_retimer(e) then
      assert f.tag <= produced[rx_dir(e)][f.stack] "nullified flit committed";
      alias q: sfb[rx_dir(e)][f.stack] do
        q.tags[q.count] := f.tag;
        q.count := q.count + 1;
      endalias;
      if f.cut then
        ct[rx_dir(e)].verdict := CT_KEPT;
      endif;
      if retimer_power = RP_PENDING & pending_hop = hop_of(e) then
        post(to_neighbor[hop_of(e)], LP_DECLINE);
        retimer_power := RP_RUN;
        undefine pending_hop;
      endif;
    else
      assert good_copy[rx_dir(e)][f.stack][f.tag] "nullified flit delivered";
      deliver(rx_dir(e), f.stack, f.tag);
      link[e].granted[f.stack] := seq_add(link[e].granted[f.stack], 1);
    endif;
    link[e].committed[f.stack] := seq_add(link[e].committed[f.stack], 1);
    link[e].expected := seq_add(link[e].expected, 1);
    link[e].nak_state := false;
  elsif d < SEQ_HALF then
    request_nak(e);
  endif;
end;

-- retimer side of a training that found a fresh neighbor
procedure clear_retimer_port(e: EndId);
begin
  for s: Stack do
    alias q: sfb[tx_dir(e)][s] do
      for i: QueueIndex do
        if i < q.count then
          crossed_down[tx_dir(e)][s][q.tags[i]] := true;
        endif;
      endfor;
      undefine q.tags;
      q.count := 0;
      q.sent := 0;
    endalias;
  endfor;
  clear_link(e);
  refill(e);
  refill(peer_port(e));
end;

procedure power_check_answers();
begin
  if answer[0] != ANS_NONE & answer[1] != ANS_NONE then
    if answer[0] = ANS_CONFIRM & answer[1] = ANS_CONFIRM & retimer_empty() then
      retimer_power := RP_IDLE;
      for h: HopId do
        hop[h] := HOP_IDLE;
        flush(2 * h);
        flush(2 * h + 1);
        neighbor_power[h] := NP_IDLE;
      endfor;
    else
      post(to_neighbor[0], LP_CANCEL);
      post(to_neighbor[1], LP_CANCEL);
      retimer_power := RP_RUN;
      undefine first_asker;
    endif;
    undefine answer;
  endif;
end;

startstate
begin
  for d: DirId do
    ct[d].verdict := CT_NONE;
    undefine ct[d].stack;
    ct[d].spoiled := false;
  endfor;
  for e: EndId do
    clear_link(e);
    undefine channel[e].flits;
    channel[e].count := 0;
  endfor;
  for d: DirId do
    for s: Stack do
      undefine sfb[d][s].tags;
      sfb[d][s].count := 0;
      sfb[d][s].sent := 0;
      produced[d][s] := 0;
      last_delivered[d][s] := 0;
      for t: Tag do
        delivered[d][s][t] := false;
        crossed_down[d][s][t] := false;
        good_copy[d][s][t] := false;
      endfor;
    endfor;
  endfor;
  for h: HopId do
    hop[h] := HOP_UP;
    fresh[h] := false;
    neighbor_power[h] := NP_RUN;
    sent_after_request[h] := false;
    requests[h] := 0;
    undefine to_retimer[h].messages;
    to_retimer[h].count := 0;
    undefine to_neighbor[h].messages;
    to_neighbor[h].count := 0;
  endfor;
  resets := 0;
  faults := 0;
  nulls := 0;
  retimer_power := RP_RUN;
  undefine pending_hop;
  undefine first_asker;
  undefine answer;
  refill(END_RA);
  refill(END_RB);
end;

-- transmit

ruleset e: EndId do

  ruleset c: Stack; nullify: boolean do

  rule "send replay"
    hop[hop_of(e)] = HOP_UP
    & channel[e].count < CHANNEL_DEPTH
    & link[e].send_seq != link[e].next_seq
    & (nullify -> nulls < MAX_NULLS)
  ==>
  var f: Flit;
  begin
    f.kind := PAYLOAD;
    f.seq := link[e].send_seq;
    f.stack := link[e].ring[seq_diff(link[e].send_seq, link[e].oldest)].stack;
    f.tag := link[e].ring[seq_diff(link[e].send_seq, link[e].oldest)].tag;
    stamp(e, c, f);
    if nullify then
      f.nullified := true;
      nulls := nulls + 1;
    else
      link[e].send_seq := seq_add(link[e].send_seq, 1);
      if is_retimer(e) then good_copy[tx_dir(e)][f.stack][f.tag] := true; endif;
    endif;
    push(e, f);
  endrule;

  -- A nullified flit changes nothing at its sender but the NAK request and
  -- the credit field it carries.
  ruleset s: Stack do
    rule "send new payload"
      hop[hop_of(e)] = HOP_UP
      & channel[e].count < CHANNEL_DEPTH
      & link[e].send_seq = link[e].next_seq
      & unacked(e) < WINDOW
      & credits(e, s) > 0
      & (nullify -> nulls < MAX_NULLS)
      & (is_retimer(e)
         -> (sfb[tx_dir(e)][s].sent < sfb[tx_dir(e)][s].count
             & !held_back(tx_dir(e), s)))
      & (!is_retimer(e)
         -> (produced[tx_dir(e)][s] < tags(tx_dir(e))
             & (neighbor_power[hop_of(e)] = NP_RUN
                | neighbor_power[hop_of(e)] = NP_REQUESTED)))
    ==>
    var f: Flit;
    begin
      f.kind := PAYLOAD;
      f.seq := link[e].next_seq;
      f.stack := s;
      if is_retimer(e) then
        f.tag := sfb[tx_dir(e)][s].tags[sfb[tx_dir(e)][s].sent];
      else
        f.tag := produced[tx_dir(e)][s] + 1;
      endif;
      stamp(e, c, f);
      if nullify then
        f.nullified := true;
        nulls := nulls + 1;
        push(e, f);
      else
        push(e, f);
        if is_retimer(e) then
          sfb[tx_dir(e)][s].sent := sfb[tx_dir(e)][s].sent + 1;
          good_copy[tx_dir(e)][s][f.tag] := true;
        else
          produced[tx_dir(e)][s] := f.tag;
          if neighbor_power[hop_of(e)] = NP_REQUESTED then
            sent_after_request[hop_of(e)] := true;
          endif;
        endif;
        take_sequence(e, s, f.tag);
      endif;
    endrule;
  endruleset;

  -- A NOP goes only into an empty channel, and the retimer sends one only
  -- when it has no payload it may send.
  rule "send NOP"
    hop[hop_of(e)] = HOP_UP
    & channel[e].count = 0
    & link[e].send_seq = link[e].next_seq
    & nop_useful(e, c)
    & (is_retimer(e) -> !payload_ready(e))
    & (nullify -> nulls < MAX_NULLS)
  ==>
  var f: Flit;
  begin
    f.kind := NOP;
    f.seq := link[e].next_seq;
    undefine f.stack;
    undefine f.tag;
    stamp(e, c, f);
    if nullify then
      f.nullified := true;
      nulls := nulls + 1;
    endif;
    push(e, f);
  endrule;

  -- A retimer port starts the flit arriving on its other port as a
  -- cut-through copy when nothing else could use the slot. The copy carries
  -- the next sequence number, which the sender takes only at a good last beat.
  rule "start cut-through"
    cut_enabled(tx_dir(e))
    & !nullify
    & is_retimer(e)
    & hop[hop_of(e)] = HOP_UP
    & hop[hop_of(peer_port(e))] = HOP_UP
    & ct[tx_dir(e)].verdict = CT_NONE
    & channel[e].count = 0
    & link[e].send_seq = link[e].next_seq
    & unacked(e) < WINDOW
    & !payload_ready(e)
    & channel[upstream(e)].count > 0
    & channel[upstream(e)].flits[0].kind = PAYLOAD
    & sfb[tx_dir(e)][channel[upstream(e)].flits[0].stack].sent
      = sfb[tx_dir(e)][channel[upstream(e)].flits[0].stack].count
    & credits(e, channel[upstream(e)].flits[0].stack) > 0
  ==>
  var f: Flit;
  begin
    alias u: channel[upstream(e)].flits[0] do
      f.kind := PAYLOAD;
      f.seq := link[e].next_seq;
      f.stack := u.stack;
      f.tag := u.tag;
      stamp(e, c, f);
      f.copy := true;
      f.held := true;
      push(e, f);
      u.cut := true;
      ct[tx_dir(e)].verdict := CT_WAIT;
      ct[tx_dir(e)].stack := u.stack;
      ct[tx_dir(e)].spoiled := false;
    endalias;
  endrule;

  endruleset;

  -- good: the flit was kept with no correction and every beat came in time
  ruleset good: boolean do
    rule "cut-through last beat"
      CUT_THROUGH != 0
      & is_retimer(e)
      & (ct[tx_dir(e)].verdict = CT_KEPT | ct[tx_dir(e)].verdict = CT_DROPPED)
      & (good -> (ct[tx_dir(e)].verdict = CT_KEPT & !ct[tx_dir(e)].spoiled
                  & copy_on_wire(e)))
    ==>
    var s: Stack;
    begin
      s := ct[tx_dir(e)].stack;
      if copy_on_wire(e) then
        alias f: channel[e].flits[channel[e].count - 1] do
          f.held := false;
          if good then
            alias q: sfb[tx_dir(e)][s] do
              assert q.sent < q.count & q.tags[q.sent] = f.tag "cut-through flit not at its queue head";
              q.sent := q.sent + 1;
            endalias;
            assert unacked(e) < WINDOW & credits(e, s) > 0 "cut-through flit without room";
            good_copy[tx_dir(e)][s][f.tag] := true;
            take_sequence(e, s, f.tag);
          else
            f.nullified := true;
          endif;
        endalias;
      endif;
      ct[tx_dir(e)].verdict := CT_NONE;
      undefine ct[tx_dir(e)].stack;
      ct[tx_dir(e)].spoiled := false;
    endrule;
  endruleset;

  rule "replay timer expires"
    hop[hop_of(e)] = HOP_UP
    & channel[e].count = 0
    & channel[peer(e)].count = 0
    & unacked(e) > 0
    & link[e].send_seq != link[e].oldest
  ==>
  begin
    link[e].send_seq := link[e].oldest;
  endrule;

  -- receive

  rule "receive good flit"
    hop[hop_of(e)] = HOP_UP
    & arrived(peer(e))
  ==>
  var f: Flit;
  begin
    f := channel[peer(e)].flits[0];
    pop(peer(e));
    receive(e, f);
  endrule;

  rule "receive bad flit"
    faults < MAX_FAULTS
    & hop[hop_of(e)] = HOP_UP
    & arrived(peer(e))
  ==>
  begin
    pop(peer(e));
    faults := faults + 1;
    request_nak(e);
  endrule;

  rule "noise on an empty channel"
    faults < MAX_FAULTS
    & hop[hop_of(e)] = HOP_UP
    & channel[peer(e)].count = 0
  ==>
  begin
    faults := faults + 1;
    request_nak(e);
  endrule;

  rule "lose flit"
    faults < MAX_FAULTS
    & hop[hop_of(e)] = HOP_UP
    & arrived(peer(e))
  ==>
  begin
    pop(peer(e));
    faults := faults + 1;
  endrule;

  ruleset s: Stack do
    rule "grant credit"
      may_grant(e, s)
    ==>
    begin
      link[e].granted[s] := seq_add(link[e].granted[s], 1);
    endrule;

  endruleset;

endruleset;

-- training

ruleset h: HopId do

  rule "retrain hop"
    faults < MAX_FAULTS & hop[h] = HOP_UP
  ==>
  begin
    faults := faults + 1;
    hop[h] := HOP_TRAIN;
    flush(2 * h);
    flush(2 * h + 1);
  endrule;

  rule "training done"
    hop[h] = HOP_TRAIN
  ==>
  begin
    if fresh[h] then
      clear_retimer_port(retimer_of(h));
      fresh[h] := false;
    endif;
    for e: EndId do
      if hop_of(e) = h then
        link[e].send_seq := link[e].oldest;
      endif;
    endfor;
    hop[h] := HOP_UP;
  endrule;

  rule "neighbor core reset"
    resets < MAX_RESETS
    & hop[h] != HOP_IDLE
    & retimer_power = RP_RUN
    & neighbor_power[h] = NP_RUN
    & to_retimer[h].count = 0
    & to_neighbor[h].count = 0
  ==>
  var e: EndId;
  begin
    e := neighbor_of(h);
    for i: RingIndex do
      if i < unacked(e) then
        crossed_down[tx_dir(e)][link[e].ring[i].stack][link[e].ring[i].tag] := true;
      endif;
    endfor;
    clear_link(e);
    resets := resets + 1;
    fresh[h] := true;
    hop[h] := HOP_TRAIN;
    flush(2 * h);
    flush(2 * h + 1);
  endrule;

  -- low power

  rule "neighbor requests low power"
    requests[h] < MAX_REQUESTS & neighbor_power[h] = NP_RUN & hop[h] = HOP_UP
  ==>
  begin
    requests[h] := requests[h] + 1;
    neighbor_power[h] := NP_REQUESTED;
    sent_after_request[h] := false;
    post(to_retimer[h], LP_REQ);
  endrule;

  rule "retimer takes message"
    to_retimer[h].count > 0
  ==>
  var m: PowerMessage;
  begin
    m := to_retimer[h].messages[0];
    take(to_retimer[h]);
    switch m
    case LP_REQ:
      if retimer_power = RP_RUN then
        retimer_power := RP_PENDING;
        pending_hop := h;
      elsif retimer_power = RP_PENDING & pending_hop != h then
        first_asker := pending_hop;
        undefine pending_hop;
        if retimer_empty() then
          post(to_neighbor[0], LP_GRANT);
          post(to_neighbor[1], LP_GRANT);
          retimer_power := RP_GRANTED;
          answer[0] := ANS_NONE;
          answer[1] := ANS_NONE;
        else
          post(to_neighbor[0], LP_DECLINE);
          post(to_neighbor[1], LP_DECLINE);
          retimer_power := RP_RUN;
          undefine first_asker;
        endif;
      else
        error "unexpected LP_REQ";
      endif;
    case LP_CONFIRM, LP_ABORT:
      if retimer_power = RP_GRANTED & answer[h] = ANS_NONE then
        if m = LP_CONFIRM then
          answer[h] := ANS_CONFIRM;
        else
          answer[h] := ANS_ABORT;
        endif;
        power_check_answers();
      else
        error "unexpected low-power answer";
      endif;
    else
      error "message not sent toward the retimer";
    endswitch;
  endrule;

  rule "pending request times out"
    retimer_power = RP_PENDING & pending_hop = h
  ==>
  begin
    post(to_neighbor[h], LP_DECLINE);
    retimer_power := RP_RUN;
    undefine pending_hop;
  endrule;

  rule "neighbor takes message"
    to_neighbor[h].count > 0
  ==>
  var m: PowerMessage;
  begin
    m := to_neighbor[h].messages[0];
    take(to_neighbor[h]);
    switch m
    case LP_GRANT:
      if neighbor_power[h] != NP_REQUESTED then
        error "unexpected LP_GRANT";
      endif;
      if sent_after_request[h] | unacked(neighbor_of(h)) > 0 then
        neighbor_power[h] := NP_ABORTED;
        post(to_retimer[h], LP_ABORT);
      else
        neighbor_power[h] := NP_CONFIRMED;
        post(to_retimer[h], LP_CONFIRM);
      endif;
    case LP_DECLINE:
      if neighbor_power[h] != NP_REQUESTED then
        error "unexpected LP_DECLINE";
      endif;
      neighbor_power[h] := NP_RUN;
    case LP_CANCEL:
      if neighbor_power[h] != NP_CONFIRMED & neighbor_power[h] != NP_ABORTED then
        error "unexpected LP_CANCEL";
      endif;
      neighbor_power[h] := NP_RUN;
    else
      error "message not sent toward a neighbor";
    endswitch;
  endrule;

  rule "wake"
    retimer_power = RP_IDLE
  ==>
  begin
    retimer_power := RP_RUN;
    undefine first_asker;
    for g: HopId do
      neighbor_power[g] := NP_RUN;
      hop[g] := HOP_TRAIN;
    endfor;
  endrule;

endruleset;

-- properties

invariant "retimer idles only when empty"
  retimer_power = RP_IDLE -> retimer_holds_nothing();

invariant "window never exceeded"
  forall e: EndId do
    unacked(e) <= WINDOW
    & seq_diff(link[e].send_seq, link[e].oldest) <= unacked(e)
  endforall;

invariant "retimer credit limits"
  forall e: EndId do
    is_retimer(e) ->
      (pool_used(e) <= POOL
       & forall s: Stack do owned(e, s) <= RESERVED + POOL_CAP endforall)
  endforall;

invariant "sender credits covered by receiver"
  forall e: EndId do
    !fresh[hop_of(e)] ->
      forall s: Stack do
        seq_diff(link[e].credit_limit[s], link[peer(e)].committed[s])
          <= outstanding(peer(e), s)
        & seq_diff(link[e].credit_used[s], link[peer(e)].committed[s])
          <= seq_diff(link[e].credit_limit[s], link[peer(e)].committed[s])
      endforall
  endforall;

invariant "nullified flit never delivered"
  forall d: DirId do forall s: Stack do
    (forall t: Tag do delivered[d][s][t] -> good_copy[d][s][t] endforall)
    & (forall i: QueueIndex do
         i < sfb[d][s].count -> sfb[d][s].tags[i] <= produced[d][s]
       endforall)
  endforall endforall;

-- With a single fault the NAK that a receiver in NAK state asked for is
-- still to be sent, in flight, or taken by the sender, whose replay then
-- covers the expected flit. A NAK carried by a nullified flit counts.
invariant "NAK never lost"
  MAX_FAULTS > 1
  | forall e: EndId do
      !link[e].nak_state
      | link[e].nak_pending
      | hop[hop_of(e)] != HOP_UP
      | (exists i: ChannelIndex do
           i < channel[e].count & channel[e].flits[i].nak
         endexists)
      | seq_diff(link[peer(e)].send_seq, link[peer(e)].oldest)
        <= seq_diff(link[e].expected, link[peer(e)].oldest)
      | (exists i: ChannelIndex do
           i < channel[peer(e)].count & channel[peer(e)].flits[i].kind = PAYLOAD
           & !channel[peer(e)].flits[i].nullified
           & channel[peer(e)].flits[i].seq = link[e].expected
         endexists)
    endforall;

liveness "all traffic delivered"
  all_done();

liveness "NAK state always clears"
  forall e: EndId do !link[e].nak_state endforall;

-- both request orders must reach idle when requests are enabled
cover "idle after A asked first"
  MAX_REQUESTS = 0 | (retimer_power = RP_IDLE & first_asker = 0);

cover "idle after B asked first"
  MAX_REQUESTS = 0 | (retimer_power = RP_IDLE & first_asker = 1);

-- nullified flits and every outcome of a cut-through must be reachable where enabled
cover "NAK carried by a nullified flit"
  MAX_NULLS = 0 | MAX_FAULTS = 0
  | exists e: EndId do
      channel[e].count > 0 & channel[e].flits[0].nullified & channel[e].flits[0].nak
    endexists;

cover "cut-through copy sent good"
  CUT_THROUGH = 0
  | exists e: EndId do
      channel[e].count > 0 & channel[e].flits[0].copy
      & !channel[e].flits[0].held & !channel[e].flits[0].nullified
    endexists;

cover "kept flit nullified, then sent from its queue"
  CUT_THROUGH = 0
  | exists e: EndId do
      is_retimer(e) & channel[e].count > 0 & channel[e].flits[0].copy
      & channel[e].flits[0].nullified
      & sfb[tx_dir(e)][channel[e].flits[0].stack].sent
        < sfb[tx_dir(e)][channel[e].flits[0].stack].count
    endexists;

cover "cut-through copy of a dropped flit"
  CUT_THROUGH = 0
  | exists d: DirId do ct[d].verdict = CT_DROPPED endexists;

cover "NAK taken while a cut-through copy is on the wire"
  CUT_THROUGH = 0 | MAX_FAULTS = 0
  | exists e: EndId do is_retimer(e) & ct[tx_dir(e)].spoiled & copy_on_wire(e) endexists;
