-- Transmit side of the retry protocol, one rule firing per clock cycle.
-- A flit is BEATS beats long, and each beat is one row in every bank. A new
-- flit is written while it is sent, a replayed beat is read LEAD cycles before
-- it is sent, and the scrubber uses bank cycles that neither of them needs.
-- Because every beat occupies all banks, rows are tracked without their bank.
-- One row at a time may hold a single or a double error. The scrubber either
-- reads that row or a clean one, which keeps it busy for the decode cycle.

const
  BEATS: 4;
  SLOTS: 2;              -- the window
  SEQ_MOD: 4;
  LEAD: 2;               -- RAM read and decode ahead of the output beat

  -- design variants, each false one has a counterexample in the manual
  IDLE_BEFORE_REPLAY: true;
  WINDOW_ON_ALLOCATED: true;   -- window counts flits still being written
  CHECK_FROM_READ: true;       -- row-write check starts in the cycle after the read

type
  beat_t: 0..BEATS-1;
  slot_t: 0..SLOTS-1;
  seq_t: 0..SEQ_MOD-1;
  row_t: 0..SLOTS*BEATS-1;
  stage_t: 0..LEAD;

  kind_t: enum { IDLE, NEW, REPLAY };
  mode_t: enum { NORMAL, PRE_IDLE, REPLAYING };
  slot_state_t: enum { FREE, WRITING, BUSY };
  fault_t: enum { CLEAN, SINGLE, DOUBLE };
  event_t: enum { NO_EVENT, ACK, NAK, TIMEOUT };
  scrub_state_t: enum { SCRUB_IDLE, SCRUB_READ, SCRUB_PENDING };
  scrub_pick_t: enum { NO_READ, FAULT_ROW, CLEAN_ROW };
  action_t: enum { WB_CORRECT, WB_ZERO };

  beat_plan_t: record
    kind: kind_t;
    seq: seq_t;          -- NEW and REPLAY only
    beat: beat_t;
  end;

var
  plan: array [stage_t] of beat_plan_t;  -- plan[0] is sent this cycle
  mode: mode_t;
  replay: seq_t;
  allocated: seq_t;                      -- next sequence number to plan
  committed: seq_t;                      -- next sequence number to commit
  acked: seq_t;                          -- oldest unacknowledged
  slot_state: array [slot_t] of slot_state_t;
  poison: array [slot_t] of boolean;

  fault_row: row_t;
  fault: fault_t;

  scrub: scrub_state_t;
  scrub_row: row_t;
  scrub_action: action_t;
  scrub_written: boolean;                -- the design's row-write flag
  scrub_changed: boolean;                -- the row really was written

function seq_diff(x: seq_t; y: seq_t): seq_t;
begin
  return (x + SEQ_MOD - y) % SEQ_MOD;
end;

function row_of(seq: seq_t; beat: beat_t): row_t;
begin
  return (seq % SLOTS) * BEATS + beat;
end;

function slot_of_row(row: row_t): slot_t;
begin
  return row / BEATS;
end;

procedure scrub_clear();
begin
  scrub := SCRUB_IDLE;
  undefine scrub_row;
  undefine scrub_action;
  scrub_written := false;
  scrub_changed := false;
end;

procedure retry_reset();
begin
  for i: stage_t do
    plan[i].kind := IDLE;
    undefine plan[i].seq;
    plan[i].beat := i;
  end;
  mode := NORMAL;
  undefine replay;
  allocated := 0;
  committed := 0;
  acked := 0;
  for s: slot_t do
    slot_state[s] := FREE;
    poison[s] := false;
  end;
  scrub_clear();
end;

-- the next flit, decided LEAD cycles before its first beat is sent
procedure plan_flit(ready: boolean);
var
  window_used: seq_t;
begin
  plan[LEAD].beat := 0;
  undefine plan[LEAD].seq;

  if mode = PRE_IDLE then
    replay := acked;
    if IDLE_BEFORE_REPLAY then
      mode := REPLAYING;
      plan[LEAD].kind := IDLE;
      return;
    end;
    mode := REPLAYING;
  end;

  if mode = REPLAYING & replay = committed then
    mode := NORMAL;
    undefine replay;
  end;

  if mode = REPLAYING then
    plan[LEAD].kind := REPLAY;
    plan[LEAD].seq := replay;
    replay := (replay + 1) % SEQ_MOD;
    return;
  end;

  if WINDOW_ON_ALLOCATED then
    window_used := seq_diff(allocated, acked);
  else
    window_used := seq_diff(committed, acked);
  end;
  if ready & window_used < SLOTS then
    assert slot_state[allocated % SLOTS] = FREE "slot overwritten before it was acknowledged";
    slot_state[allocated % SLOTS] := WRITING;
    plan[LEAD].kind := NEW;
    plan[LEAD].seq := allocated;
    allocated := (allocated + 1) % SEQ_MOD;
  else
    plan[LEAD].kind := IDLE;
  end;
end;

startstate "reset"
begin
  retry_reset();
  undefine fault_row;
  fault := CLEAN;
end;

ruleset row: row_t do
  rule "upset in a clean row"
    fault = CLEAN
  ==>
  begin
    fault := SINGLE;
    fault_row := row;
  end;
end;

rule "second upset in the same row"
  fault = SINGLE
==>
begin
  fault := DOUBLE;
end;

ruleset event: event_t; ready: boolean; pick: scrub_pick_t; write_back: boolean do
  rule "clock cycle"
    pick = FAULT_ROW -> fault != CLEAN
  ==>
  var
    flit_write: boolean;
    replay_read: boolean;
    write_row: row_t;
    read_row: row_t;
    scrub_read: boolean;
    scrub_at_start: scrub_state_t;
    loss: boolean;
  begin
    loss := false;
    scrub_at_start := scrub;

    -- bank use by the flit path
    flit_write := plan[0].kind = NEW;
    replay_read := plan[LEAD].kind = REPLAY;
    if flit_write then
      write_row := row_of(plan[0].seq, plan[0].beat);
    end;
    if replay_read then
      read_row := row_of(plan[LEAD].seq, plan[LEAD].beat);
    end;
    assert !(flit_write & replay_read) "bank conflict between flit write and replay read";

    -- scrub decode of the previous read
    if scrub = SCRUB_READ then
      if isundefined(scrub_row) then
        scrub_clear();
      elsif fault = CLEAN | fault_row != scrub_row then
        scrub_clear();
      elsif fault = SINGLE then
        scrub := SCRUB_PENDING;
        scrub_action := WB_CORRECT;
      elsif slot_state[slot_of_row(scrub_row)] = BUSY then
        if !scrub_written then
          assert !scrub_changed "poison from a stale read";
          poison[slot_of_row(scrub_row)] := true;
        end;
        scrub_clear();
      else
        scrub := SCRUB_PENDING;
        scrub_action := WB_ZERO;
      end;
    end;

    -- scrub write-back in a free bank cycle
    if write_back & scrub = SCRUB_PENDING & !flit_write & !replay_read then
      if !scrub_written then
        assert !scrub_changed "stale write-back";
        if scrub_action = WB_ZERO then
          assert slot_state[slot_of_row(scrub_row)] != BUSY "zero write-back over live data";
        end;
        if fault != CLEAN & fault_row = scrub_row then
          fault := CLEAN;
                  undefine fault_row;
        end;
      end;
      scrub_clear();
      pick := NO_READ;
    end;

    -- scrub read in a free bank cycle
    scrub_read := false;
    if pick != NO_READ & scrub = SCRUB_IDLE & !flit_write & !replay_read then
      scrub := SCRUB_READ;
      if pick = FAULT_ROW then
        scrub_row := fault_row;
      end;
      scrub_read := true;
    end;

    -- new flit written while it is sent
    if flit_write then
      if plan[0].beat = 0 then
        poison[plan[0].seq % SLOTS] := false;
      end;
      if fault != CLEAN & fault_row = write_row then
        fault := CLEAN;
              undefine fault_row;
      end;
      if scrub != SCRUB_IDLE & !isundefined(scrub_row) & scrub_row = write_row then
        scrub_changed := true;
        if CHECK_FROM_READ | scrub_at_start = SCRUB_PENDING then
          scrub_written := true;
        end;
      end;
      if plan[0].beat = BEATS - 1 then
        assert plan[0].seq = committed "flits commit out of order";
        slot_state[plan[0].seq % SLOTS] := BUSY;
        committed := (committed + 1) % SEQ_MOD;
      end;
    end;

    -- replay read and its decode
    if replay_read then
      assert slot_state[plan[LEAD].seq % SLOTS] != WRITING "replay read of a slot being rewritten";
      if slot_state[plan[LEAD].seq % SLOTS] = BUSY then
        if poison[plan[LEAD].seq % SLOTS] | (fault = DOUBLE & fault_row = read_row) then
          loss := true;
        end;
      end;
    end;

    -- acknowledge and replay requests
    switch event
    case ACK:
      if acked != committed then
        slot_state[acked % SLOTS] := FREE;
        acked := (acked + 1) % SEQ_MOD;
        if mode = REPLAYING & seq_diff(replay, acked) > seq_diff(committed, acked) then
          replay := acked;
        end;
      end;
    case NAK:
      mode := PRE_IDLE;
    case TIMEOUT:
      if acked != committed then
        mode := PRE_IDLE;
      end;
    else
    end;

    -- advance the plan
    for i: stage_t do
      if i < LEAD then
        plan[i] := plan[i + 1];
      end;
    end;
    if plan[LEAD - 1].beat < BEATS - 1 then
      plan[LEAD].beat := plan[LEAD - 1].beat + 1;
    else
      plan_flit(ready);
    end;

    if loss then
      retry_reset();
    end;
  end;
end;

invariant "poison only on an unacknowledged slot with a double error"
  forall s: slot_t do
    (poison[s] & slot_state[s] = BUSY) -> (fault = DOUBLE & slot_of_row(fault_row) = s)
  end;

invariant "window never exceeded"
  seq_diff(committed, acked) <= SLOTS;
