-- Meuse-RT transmit pipeline of one port, cycle level (rumur)

const
  SEQ_MOD: 8;
  WINDOW: 3;
  READ_CYCLES: 3;
  LAUNCH_CYCLES: 3;
  REPLAY_BOUND: 12;
  INTERVAL_GAP: 16;

  -- feedback input encoding
  FB_NONE: 0;
  FB_ACK: 1;
  FB_NAK: 9;

  -- offer input encoding
  OFFER_NONE: 0;
  OFFER_QUEUED: 1;
  OFFER_BYPASS: 2;

type
  Seq: 0..SEQ_MOD-1;
  Feedback: 0..16;
  Offer: 0..2;
  Countdown: 0..8;
  UnitKind: enum { UNIT_FLIT, UNIT_NOP };

  Unit: record
    valid: boolean;
    kind: UnitKind;
    seq: Seq;
    ready_in: 0..LAUNCH_CYCLES;
  end;

  Fetch: record
    valid: boolean;
    seq: Seq;
    age: 0..READ_CYCLES;
    replay: boolean;
  end;

  Staged: record
    valid: boolean;
    seq: Seq;
  end;

var
  wide: boolean;
  boundary_in: Countdown;

  launch: Unit;
  fetch: Fetch;
  staged: Staged;
  skip_due: boolean;
  since_interval: 0..INTERVAL_GAP;

  oldest: Seq;
  next_seq: Seq;
  send_seq: Seq;
  rewind_pending: boolean;
  rewind_to: Seq;

  -- receiver and checkers
  rx_expected: Seq;
  wire_expected: Seq;
  waiting: boolean;
  waited: 0..REPLAY_BOUND+1;

function flit_cycles(): Countdown;
begin
  if wide then return 4; else return 8; endif;
end;

function skip_cycles(): Countdown;
begin
  if wide then return 1; else return 2; endif;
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

function replay_busy(): boolean;
begin
  return rewind_pending | send_seq != next_seq | (fetch.valid & fetch.replay);
end;

-- first beat of a flit reaches the wire
procedure flit_starts(s: Seq; lose: boolean);
var ahead: Seq;
begin
  ahead := diff(s, wire_expected);
  assert ahead <= WINDOW "flit sent twice in one pass";
  assert ahead = 0
         | (ahead <= diff(oldest, wire_expected) & diff(oldest, wire_expected) <= WINDOW)
    "unacknowledged flit skipped";
  wire_expected := inc(s);
  if waiting then
    assert waited <= REPLAY_BOUND "replay later than the bound";
    waiting := false;
    waited := 0;
  endif;
  if !lose & s = rx_expected then
    rx_expected := inc(rx_expected);
  endif;
end;

startstate "16 lanes"
begin
  wide := true;
  boundary_in := 1;
  launch.valid := false;
  undefine launch.kind;
  undefine launch.seq;
  undefine launch.ready_in;
  fetch.valid := false;
  undefine fetch.seq;
  undefine fetch.age;
  undefine fetch.replay;
  staged.valid := false;
  undefine staged.seq;
  skip_due := false;
  since_interval := INTERVAL_GAP;
  oldest := 0;
  next_seq := 0;
  send_seq := 0;
  rewind_pending := false;
  undefine rewind_to;
  rx_expected := 0;
  wire_expected := 0;
  waiting := false;
  waited := 0;
end;

startstate "8 lanes"
begin
  wide := false;
  boundary_in := 1;
  launch.valid := false;
  undefine launch.kind;
  undefine launch.seq;
  undefine launch.ready_in;
  fetch.valid := false;
  undefine fetch.seq;
  undefine fetch.age;
  undefine fetch.replay;
  staged.valid := false;
  undefine staged.seq;
  skip_due := false;
  since_interval := INTERVAL_GAP;
  oldest := 0;
  next_seq := 0;
  send_seq := 0;
  rewind_pending := false;
  undefine rewind_to;
  rx_expected := 0;
  wire_expected := 0;
  waiting := false;
  waited := 0;
end;

ruleset feedback: Feedback; offer: Offer; interval: boolean; lose: boolean do
  rule "clock"
    -- an ACK or NAK names a flit the receiver has committed, or the one before the oldest
    (feedback = FB_NONE
     | diff(inc((feedback - FB_ACK) % SEQ_MOD), oldest) <= diff(rx_expected, oldest))
    & (interval -> since_interval = INTERVAL_GAP)
  ==>
  var acked: Seq;
      freed: Seq;
  begin
    -- time
    if waiting then waited := waited + 1; endif;
    if since_interval < INTERVAL_GAP then since_interval := since_interval + 1; endif;
    if interval then
      skip_due := true;
      since_interval := 0;
    endif;
    if launch.valid & launch.ready_in > 0 then
      launch.ready_in := launch.ready_in - 1;
    endif;

    -- wire
    boundary_in := boundary_in - 1;
    if boundary_in = 0 then
      if skip_due then
        skip_due := false;
        boundary_in := skip_cycles();
      elsif launch.valid & launch.ready_in = 0 then
        if launch.kind = UNIT_FLIT then
          flit_starts(launch.seq, lose);
        endif;
        launch.valid := false;
        undefine launch.kind;
        undefine launch.seq;
        undefine launch.ready_in;
        boundary_in := flit_cycles();
      else
        -- nothing ready, so an extra skip set fills the gap
        boundary_in := skip_cycles();
      endif;
    endif;

    -- RAM read
    if fetch.valid & fetch.age > 0 then
      fetch.age := fetch.age - 1;
    endif;
    if fetch.valid & fetch.age = 0 & !staged.valid then
      staged.valid := true;
      staged.seq := fetch.seq;
      fetch.valid := false;
      undefine fetch.seq;
      undefine fetch.age;
      undefine fetch.replay;
    endif;

    -- ACK or NAK from our own receiver
    if feedback != FB_NONE then
      acked := (feedback - FB_ACK) % SEQ_MOD;
      freed := diff(inc(acked), oldest);
      if diff(send_seq, oldest) < freed then
        send_seq := inc(acked);
      endif;
      oldest := inc(acked);
      if feedback >= FB_NAK then
        -- take back every slot whose first beat is not on the wire
        if launch.valid then
          launch.valid := false;
          undefine launch.kind;
          undefine launch.seq;
          undefine launch.ready_in;
        endif;
        fetch.valid := false;
        undefine fetch.seq;
        undefine fetch.age;
        undefine fetch.replay;
        staged.valid := false;
        undefine staged.seq;
        rewind_pending := true;
        rewind_to := inc(acked);
        wire_expected := inc(acked);
        waiting := unacked() > 0;
        waited := 0;
      endif;
      if unacked() = 0 then
        waiting := false;
        waited := 0;
      endif;
    endif;

    -- ring rewind, one cycle after the NAK
    if rewind_pending & feedback < FB_NAK then
      rewind_pending := false;
      if diff(rewind_to, oldest) <= unacked() then
        send_seq := rewind_to;
      else
        send_seq := oldest;
      endif;
      undefine rewind_to;
    endif;

    -- launch into the output pipeline
    if !launch.valid then
      if staged.valid then
        launch.valid := true;
        launch.kind := UNIT_FLIT;
        launch.seq := staged.seq;
        launch.ready_in := LAUNCH_CYCLES;
        staged.valid := false;
        undefine staged.seq;
      elsif boundary_in <= LAUNCH_CYCLES & !replay_busy() then
        launch.valid := true;
        launch.ready_in := LAUNCH_CYCLES;
        if offer = OFFER_BYPASS & unacked() < WINDOW & !fetch.valid then
          launch.kind := UNIT_FLIT;
          launch.seq := next_seq;
          next_seq := inc(next_seq);
          send_seq := next_seq;
        else
          launch.kind := UNIT_NOP;
          undefine launch.seq;
        endif;
      endif;
    endif;

    -- slot decision and RAM read issue
    if !fetch.valid & !staged.valid & !rewind_pending then
      if send_seq != next_seq then
        assert diff(send_seq, oldest) < unacked() "freed entry chosen";
        fetch.valid := true;
        fetch.seq := send_seq;
        fetch.age := READ_CYCLES;
        fetch.replay := true;
        send_seq := inc(send_seq);
      elsif offer = OFFER_QUEUED & unacked() < WINDOW then
        fetch.valid := true;
        fetch.seq := next_seq;
        fetch.age := READ_CYCLES;
        fetch.replay := false;
        next_seq := inc(next_seq);
        send_seq := next_seq;
      endif;
    endif;
  endrule;
endruleset;

invariant "replay within the bound"
  waiting -> waited <= REPLAY_BOUND;

invariant "receiver never ahead of the sender"
  diff(rx_expected, oldest) <= unacked();
