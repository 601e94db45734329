-- Retry protocol of one direction of the link, at the level of flits.
-- Adapter A sends DATA and IDLE flits to adapter B; B answers with IDLE flits
-- whose header carries ack, nak and one credit report. Both channels keep
-- their order and may corrupt or lose any flit.

const
  SEQ_MOD: 8;            -- sequence numbers 0..7, session start value 7
  WINDOW: 4;             -- slots, at most WINDOW unacknowledged flits
  VALUE_MOD: 16;         -- item value is its index mod 16, one bit above seq
  CAPACITY: 2;           -- flits in flight per direction
  DEPTH: 2;              -- receive buffer entries, the advertised start
  CREDIT_MOD: 8;
  SESSIONS: 2;           -- sessions after the first one
  PROGRESS_VALUE: 9;     -- liveness target for the next item to send

  -- design variants, the manual lists a counterexample for each one that
  -- is not the setting below, except IDLE_NAK_IF_PENDING and KEEP_ENTRIES_AT_CUT
  IDLE_NAK_IF_PENDING: true;   -- a newer IDLE NAKs even with a NAK pending
  TAKE_FIELDS_WHEN_CUT: false; -- header fields are taken between cut and training
  KEEP_ENTRIES_AT_CUT: false;  -- stream buffer keeps its entries over a cut
  SKIP_ACKED_REPLAY: true;     -- an ack during a replay moves its pointer

type
  seq_t: 0..SEQ_MOD-1;
  slot_t: 0..WINDOW-1;
  count_t: 0..WINDOW;
  value_t: 0..VALUE_MOD-1;
  credit_t: 0..CREDIT_MOD-1;
  session_t: 0..SESSIONS;
  fill_t: 0..CAPACITY;
  entries_t: 0..DEPTH;

  kind_t: enum { IDLE, DATA, BAD };
  mode_t: enum { NORMAL, PRE_IDLE, REPLAY };

  fwd_flit_t: record
    kind: kind_t;
    seq: seq_t;
    value: value_t;        -- DATA only
    session: session_t;    -- DATA only, never looked at by B
  end;

  rev_flit_t: record
    kind: kind_t;
    ack: seq_t;
    nak: boolean;
    credit: credit_t;
  end;

  fwd_chan_t: record
    fill: fill_t;
    flit: array [fill_t] of fwd_flit_t;
  end;

  rev_chan_t: record
    fill: fill_t;
    flit: array [fill_t] of rev_flit_t;
  end;

  tx_t: record
    active: boolean;
    session: session_t;
    next: seq_t;                         -- next new sequence number
    acked: seq_t;                        -- last acknowledged
    value: value_t;                      -- value of the next new item
    busy: array [slot_t] of boolean;     -- slot holds an unacknowledged flit
    slot: array [slot_t] of value_t;
    mode: mode_t;
    replay: seq_t;                       -- next flit to replay
    consumed: credit_t;
    reported: credit_t;
  end;

  rx_t: record
    active: boolean;
    session: session_t;
    expected: seq_t;
    value: value_t;                      -- value of the next item to deliver
    pending: boolean;                    -- NAK sent, expected flit not yet here
    nak_request: boolean;
    entries: entries_t;
    freed: credit_t;
  end;

var
  a: tx_t;
  b: rx_t;
  fwd: fwd_chan_t;
  rev: rev_chan_t;
  last_session: session_t;

function seq_add(s: seq_t; n: 0..SEQ_MOD): seq_t;
begin
  return (s + n) % SEQ_MOD;
end;

function seq_diff(x: seq_t; y: seq_t): seq_t;
begin
  return (x + SEQ_MOD - y) % SEQ_MOD;
end;

function outstanding(): count_t;
begin
  return seq_diff(seq_add(a.next, SEQ_MOD - 1), a.acked);
end;

function newest(): seq_t;
begin
  return seq_add(a.next, SEQ_MOD - 1);
end;

function available(): credit_t;
begin
  return (a.reported + CREDIT_MOD - a.consumed) % CREDIT_MOD;
end;

-- channels

procedure fwd_push(kind: kind_t; seq: seq_t; value: value_t; data: boolean);
begin
  assert fwd.fill < CAPACITY "forward channel overflow";
  fwd.flit[fwd.fill].kind := kind;
  fwd.flit[fwd.fill].seq := seq;
  if data then
    fwd.flit[fwd.fill].value := value;
    fwd.flit[fwd.fill].session := a.session;
  end;
  fwd.fill := fwd.fill + 1;
end;

procedure fwd_pop();
begin
  for i: fill_t do
    if i + 1 < fwd.fill then
      fwd.flit[i] := fwd.flit[i + 1];
    end;
  end;
  fwd.fill := fwd.fill - 1;
  undefine fwd.flit[fwd.fill];
end;

procedure rev_push(ack: seq_t; nak: boolean; credit: credit_t);
begin
  assert rev.fill < CAPACITY "reverse channel overflow";
  rev.flit[rev.fill].kind := IDLE;
  rev.flit[rev.fill].ack := ack;
  rev.flit[rev.fill].nak := nak;
  rev.flit[rev.fill].credit := credit;
  rev.fill := rev.fill + 1;
end;

procedure rev_pop();
begin
  for i: fill_t do
    if i + 1 < rev.fill then
      rev.flit[i] := rev.flit[i + 1];
    end;
  end;
  rev.fill := rev.fill - 1;
  undefine rev.flit[rev.fill];
end;

procedure flush_channels();
begin
  fwd.fill := 0;
  rev.fill := 0;
  undefine fwd.flit;
  undefine rev.flit;
end;

-- transmitter

procedure tx_reset();
begin
  a.next := 0;
  a.acked := SEQ_MOD - 1;
  a.value := 0;
  for s: slot_t do
    a.busy[s] := false;
  end;
  undefine a.slot;
  a.mode := NORMAL;
  undefine a.replay;
  a.consumed := 0;
  a.reported := 0;
end;

procedure tx_start_replay();
begin
  a.mode := PRE_IDLE;
  a.replay := seq_add(a.acked, 1);
end;

procedure tx_take(f: rev_flit_t);
var
  step: seq_t;
  s: seq_t;
begin
  a.reported := f.credit;

  -- acknowledge, compared only within the window
  step := seq_diff(f.ack, a.acked);
  if step > outstanding() then
    if a.active & b.active & a.session = b.session then
      error "ack of a flit that was never sent";
    end;
  else
    s := a.acked;
    while s != f.ack do
      s := seq_add(s, 1);
      assert a.busy[s % WINDOW] "acknowledged slot not in use";
      a.busy[s % WINDOW] := false;
      undefine a.slot[s % WINDOW];
    end;
    a.acked := f.ack;
    if f.nak then
      tx_start_replay();
    elsif SKIP_ACKED_REPLAY & a.mode != NORMAL & seq_diff(a.replay, seq_add(a.acked, 1)) > outstanding() then
      -- skip flits acknowledged since the replay started
      a.replay := seq_add(a.acked, 1);
    end;
    if a.mode = REPLAY & a.replay = a.next then
      a.mode := NORMAL;
      undefine a.replay;
    end;
  end;
end;

-- receiver

procedure rx_reset();
begin
  b.expected := 0;
  b.value := 0;
  b.pending := false;
  b.nak_request := false;
  if !KEEP_ENTRIES_AT_CUT then
    b.entries := 0;
  end;
  b.freed := DEPTH - b.entries;
end;

procedure rx_nak();
begin
  if !b.pending then
    b.pending := true;
    b.nak_request := true;
  end;
end;

procedure rx_take(f: fwd_flit_t);
var
  last: seq_t;
  ahead: seq_t;
begin
  last := seq_add(b.expected, SEQ_MOD - 1);
  switch f.kind
  case BAD:
    rx_nak();
  case IDLE:
    ahead := seq_diff(f.seq, last);
    if ahead = 0 then
      b.pending := false;
    elsif ahead <= WINDOW then
      if IDLE_NAK_IF_PENDING then
        b.pending := true;
        b.nak_request := true;
      else
        rx_nak();
      end;
    else
      error "IDLE names a sequence number older than the last received";
    end;
  case DATA:
    if f.seq = b.expected then
      assert f.session = b.session "flit of another session delivered";
      assert f.value = b.value "delivered item out of order, lost or duplicated";
      assert b.entries < DEPTH "receive buffer overflow";
      b.entries := b.entries + 1;
      b.value := (b.value + 1) % VALUE_MOD;
      b.expected := seq_add(b.expected, 1);
      b.pending := false;
    elsif seq_diff(b.expected, f.seq) <= WINDOW then
      -- duplicate
    else
      rx_nak();
    end;
  end;
end;

startstate "reset"
begin
  a.active := true;
  a.session := 0;
  tx_reset();
  b.active := true;
  b.session := 0;
  b.entries := 0;
  rx_reset();
  flush_channels();
  last_session := 0;
end;

-- transmitter rules

rule "A sends a new DATA flit"
  a.active & a.mode = NORMAL & fwd.fill < CAPACITY & outstanding() < WINDOW & available() > 0
==>
begin
  assert !a.busy[a.next % WINDOW] "slot overwritten before it was acknowledged";
  a.busy[a.next % WINDOW] := true;
  a.slot[a.next % WINDOW] := a.value;
  fwd_push(DATA, a.next, a.value, true);
  a.value := (a.value + 1) % VALUE_MOD;
  a.next := seq_add(a.next, 1);
  a.consumed := (a.consumed + 1) % CREDIT_MOD;
end;

rule "A sends an IDLE flit"
  a.active & a.mode != REPLAY & fwd.fill < CAPACITY
==>
begin
  fwd_push(IDLE, newest(), 0, false);
  if a.mode = PRE_IDLE then
    if a.replay = a.next then
      a.mode := NORMAL;
      undefine a.replay;
    else
      a.mode := REPLAY;
    end;
  end;
end;

rule "A replays a flit"
  a.active & a.mode = REPLAY & fwd.fill < CAPACITY
==>
begin
  assert a.busy[a.replay % WINDOW] "replay of a free slot";
  fwd_push(DATA, a.replay, a.slot[a.replay % WINDOW], true);
  a.replay := seq_add(a.replay, 1);
  if a.replay = a.next then
    a.mode := NORMAL;
    undefine a.replay;
  end;
end;

rule "A replay timeout"
  a.active & outstanding() > 0
==>
begin
  tx_start_replay();
end;

rule "A receives a good flit"
  rev.fill > 0 & (a.active | TAKE_FIELDS_WHEN_CUT)
==>
begin
  tx_take(rev.flit[0]);
  rev_pop();
end;

rule "A receives a flit after its cut"
  rev.fill > 0 & !a.active
==>
begin
  rev_pop();
end;

rule "A receives a corrupted flit"
  rev.fill > 0
==>
begin
  rev_pop();
end;

-- receiver rules

rule "B receives a flit"
  fwd.fill > 0
==>
begin
  if b.active then
    rx_take(fwd.flit[0]);
  end;
  fwd_pop();
end;

rule "B receives a corrupted flit"
  fwd.fill > 0
==>
begin
  if b.active then
    rx_nak();
  end;
  fwd_pop();
end;

rule "channel loses a forward flit"
  fwd.fill > 0
==>
begin
  fwd_pop();
end;

rule "B sends an IDLE flit"
  b.active & rev.fill < CAPACITY
==>
begin
  rev_push(seq_add(b.expected, SEQ_MOD - 1), b.nak_request, b.freed);
  b.nak_request := false;
end;

rule "B NAK timeout"
  b.active & b.pending & !b.nak_request
==>
begin
  b.nak_request := true;
end;

rule "B releases an entry"
  b.entries > 0
==>
begin
  b.entries := b.entries - 1;
  b.freed := (b.freed + 1) % CREDIT_MOD;
end;

-- link events

rule "retrain with resume"
  a.active & b.active
==>
begin
  flush_channels();
  tx_start_replay();
end;

rule "A detects an uncorrectable replay"
  a.active & b.active & a.mode = REPLAY & last_session < SESSIONS & fwd.fill < CAPACITY
==>
begin
  fwd_push(BAD, a.replay, 0, false);
  a.active := false;
  tx_reset();
end;

rule "B cuts the session"
  a.active & b.active & last_session < SESSIONS
==>
begin
  b.active := false;
  rx_reset();
end;

rule "A receives LOSS"
  a.active & !b.active
==>
begin
  a.active := false;
  tx_reset();
end;

rule "B receives LOSS"
  !a.active & b.active
==>
begin
  b.active := false;
  rx_reset();
end;

rule "training ends in a new session"
  !a.active & !b.active
==>
begin
  flush_channels();
  last_session := last_session + 1;
  a.session := last_session;
  b.session := last_session;
  a.active := true;
  b.active := true;
end;

invariant "credits never negative"
  available() <= DEPTH;

invariant "window never exceeded"
  outstanding() <= WINDOW;

liveness "data keeps flowing"
  a.active & b.active & a.value = PROGRESS_VALUE & b.value = PROGRESS_VALUE & outstanding() = 0;
