-- =============================================================================
-- replay.m : cycle model of the link transmitter replay control
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  BEATS     : 8;      -- beats per frame
  P         : 2;      -- replay buffer cells
  S         : 4;      -- sequence numbers
  R         : 2;      -- receiver credits
  CM        : 3;      -- credit count modulus
  N         : 5;      -- cells given by the core
  T         : 10;     -- replay timer period in cycles
  LIMIT     : 1;      -- replays without progress before the error
  NAK_DEPTH : 2;      -- NAKs on their way back

  -- reply codes: 0 none, then ACK (ack step, credit step), then NAK
  ACKS      : (P + 1) * (R + 1);
  REPLIES   : ACKS + R + 1;

type
  count_t  : 0..N;
  credit_t : 0..N+R;
  seq_t    : 0..S-1;
  cm_t     : 0..CM-1;
  slot_t   : 0..P-1;
  beat_t   : 0..BEATS-1;
  timer_t  : 0..T-1;
  age_t    : 0..T+1;
  retry_t  : 0..LIMIT+1;
  frame_t  : enum { IDLE, DATA };
  reply_t  : enum { NONE, ACK, NAK };
  nak_t    : 0..NAK_DEPTH;

-- =============================================================================
-- State
-- =============================================================================
-- Pointers and counts are held as absolute numbers so that the checks can
-- name cells. The logic reads them only through the wire views below, which
-- give what the hardware holds (modulo S or CM).

var
  -- pointers and credits
  una            : count_t;
  rd             : count_t;
  nxt            : count_t;
  fill           : count_t;
  sent           : count_t;
  credit         : credit_t;

  -- rewind state
  rewind_pending : boolean;
  replay_held    : boolean;

  -- replay timer and retry count
  timer_on       : boolean;
  timer          : timer_t;
  retry_count    : retry_t;
  retry_error    : boolean;

  -- read stage
  ra_type        : frame_t;
  ra_seq         : count_t;
  ra_beat        : beat_t;

  -- replay buffer, holding the number of the cell written
  ram            : array [slot_t] of count_t;

  -- receiver abstraction
  rx_expect      : count_t;
  rx_armed       : boolean;
  nak_count      : nak_t;
  nak_seq        : array [0..NAK_DEPTH-1] of count_t;

  -- checker state
  chk_next       : count_t;
  chk_owed       : boolean;
  chk_age        : age_t;
  chk_replays    : retry_t;

-- =============================================================================
-- Wire views
-- =============================================================================

function seq_off(x : count_t; base : count_t) : seq_t;
begin
  return (x % S + S - base % S) % S;
end;

function credit_off(x : credit_t; base : credit_t) : cm_t;
begin
  return (x % CM + CM - base % CM) % CM;
end;

function slot_of(x : count_t) : slot_t;
begin
  return (x % S) % P;
end;

-- =============================================================================
-- Core input
-- =============================================================================
-- A slot is claimed when the first beat of a cell is taken. It must hold no
-- unacknowledged cell and must not be the slot of the frame in the read
-- stage, because an acknowledgement can free that slot while its frame is
-- still being read.

function core_ready() : boolean;
begin
  if seq_off(fill, una) = P then
    return false;
  end;
  if ra_type = DATA then
    if slot_of(ra_seq) = slot_of(fill) then
      return false;
    end;
  end;
  return true;
end;

-- =============================================================================
-- Environment
-- =============================================================================

procedure pop_nak();
begin
  for j : 1..NAK_DEPTH-1 do
    if j < nak_count then
      nak_seq[j - 1] := nak_seq[j];
    end;
  end;
  undefine nak_seq[nak_count - 1];
  nak_count := nak_count - 1;
end;

-- =============================================================================
-- Reset
-- =============================================================================

startstate
begin
  una            := 0;
  rd             := 0;
  nxt            := 0;
  fill           := 0;
  sent           := 0;
  credit         := R;
  rewind_pending := false;
  replay_held    := false;
  timer_on       := false;
  undefine timer;
  retry_count    := 0;
  retry_error    := false;
  ra_type        := IDLE;
  undefine ra_seq;
  ra_beat        := BEATS - 1;
  undefine ram;
  rx_expect      := 0;
  rx_armed       := true;
  nak_count      := 0;
  undefine nak_seq;
  chk_next       := 0;
  chk_owed       := false;
  chk_age        := 0;
  chk_replays    := 0;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

-- Inputs of a cycle: PHY ready, a cell offered by the core, the frame that
-- ends in this cycle seen bad by the receiver, the oldest NAK lost, and the
-- reply code of the received frame.

ruleset ready : boolean; core : boolean; bad : boolean; drop : boolean;
        reply : 0..REPLIES-1 do
rule "cycle"
  (!bad | (ready & ra_beat = BEATS - 1))
  & (!drop | (nak_count > 0 & reply < ACKS))
  & (reply = 0
     | (reply < ACKS
        & una + reply / (R + 1) <= rx_expect
        & credit + reply % (R + 1) <= R + una + reply / (R + 1))
     | (reply >= ACKS
        & nak_count > 0
        & credit + (reply - ACKS) <= R + nak_seq[0]))
  & (!core | (fill < N & core_ready()))
==>
var
  kind          : reply_t;
  ack_step      : 0..P;
  credit_step   : 0..R;
  ack_seq       : count_t;
  advance       : seq_t;
  una_n         : count_t;
  credit_n      : credit_t;
  nak_ignored   : boolean;
  nak_rewind    : boolean;
  expire        : boolean;
  request       : boolean;
  sel           : boolean;
  choice        : frame_t;
  choice_seq    : count_t;
  first_send    : boolean;
  start_replay  : boolean;
  rd_sel        : count_t;
  rd_n          : count_t;
  nxt_n         : count_t;
  held_n        : boolean;
  restart       : boolean;
  retry_n       : retry_t;
  spec_restart  : boolean;
  spec_replay   : boolean;
begin
  -- ---------------------------------------------------------------------------
  -- Acknowledgement, credit and NAK stage
  -- ---------------------------------------------------------------------------
  kind        := NONE;
  ack_step    := 0;
  credit_step := 0;
  if reply >= ACKS then
    kind        := NAK;
    credit_step := reply - ACKS;
  elsif reply > 0 then
    kind        := ACK;
    ack_step    := reply / (R + 1);
    credit_step := reply % (R + 1);
  end;

  advance  := 0;
  credit_n := credit;
  if kind = NAK then
    ack_seq := nak_seq[0];
  else
    ack_seq := una + ack_step;
  end;
  if kind != NONE then
    advance := seq_off(ack_seq, una);
    assert advance <= seq_off(nxt, una) "acknowledgement beyond the frames sent";
    credit_n := credit + credit_off(credit + credit_step, credit);
  end;
  una_n := una + advance;

  nak_ignored := kind = NAK & advance = 0 & (rewind_pending | replay_held);
  nak_rewind  := kind = NAK & !nak_ignored & seq_off(nxt, una_n) != 0;

  -- An acknowledgement in the expiry cycle is progress, so it wins.
  expire := false;
  if timer_on then
    expire := timer = 0 & !rewind_pending & advance = 0;
  end;
  request := nak_rewind | expire;

  -- ---------------------------------------------------------------------------
  -- Frame choice
  -- ---------------------------------------------------------------------------
  -- The choice is made in the cycle that reads the last beat of the current
  -- frame, from the registers of that cycle. A rewind asked for in the same
  -- cycle is taken at the next boundary.
  sel          := ready & ra_beat = BEATS - 1;
  choice       := IDLE;
  first_send   := false;
  start_replay := false;
  rd_sel       := rd;
  undefine choice_seq;
  if sel then
    if rewind_pending & seq_off(nxt, una) != 0 then
      choice       := DATA;
      choice_seq   := una;
      rd_sel       := una + 1;
      start_replay := true;
    elsif seq_off(nxt, rd) != 0 then
      choice     := DATA;
      choice_seq := rd;
      rd_sel     := rd + 1;
    elsif seq_off(fill, nxt) != 0 & credit_off(credit, sent) != 0 then
      choice     := DATA;
      choice_seq := nxt;
      rd_sel     := rd + 1;
      first_send := true;
    end;
  end;

  -- ---------------------------------------------------------------------------
  -- Pointer merge
  -- ---------------------------------------------------------------------------
  -- An acknowledgement that passes the replay pointer moves it up, so that a
  -- freed slot is never chosen.
  rd_n := rd_sel;
  if seq_off(rd_sel, una) < advance then
    rd_n := una_n;
  end;
  nxt_n := nxt;
  if first_send then
    nxt_n := nxt + 1;
  end;

  held_n := replay_held;
  if sel then
    if start_replay then
      held_n := true;
    elsif !(choice = DATA & !first_send) then
      held_n := false;
    end;
  end;
  if advance > 0 then
    held_n := false;
  end;

  -- ---------------------------------------------------------------------------
  -- Replay timer and retry count
  -- ---------------------------------------------------------------------------
  restart := advance > 0 | start_replay | (first_send & seq_off(nxt, una) = 0);

  retry_n := retry_count;
  if start_replay & retry_count <= LIMIT then
    retry_n := retry_count + 1;
  end;
  if advance > 0 then
    retry_n := (start_replay ? 1 : 0);
  end;

  -- ---------------------------------------------------------------------------
  -- Meetings reached
  -- ---------------------------------------------------------------------------
  -- A cover that is never hit fails the run.
  cover "NAK that also acknowledges"       kind = NAK & advance > 0 & nak_rewind;
  cover "NAK ignored, rewind pending"      nak_ignored & rewind_pending;
  cover "NAK ignored, replay in progress"  nak_ignored & !rewind_pending;
  cover "NAK with nothing to replay"       kind = NAK & !nak_ignored & !nak_rewind;
  cover "timer expiry"                     expire;
  cover "expiry cancelled by an advance"   timer_on & timer = 0 & !rewind_pending & advance > 0;
  cover "expiry held by a pending rewind"  timer_on & timer = 0 & rewind_pending;
  cover "expiry and NAK"                   expire & nak_rewind;
  cover "expiry at a frame boundary"       expire & sel;
  cover "expiry and a first send"          expire & first_send;
  cover "rewind asked at a boundary"       request & sel;
  cover "replay start"                     start_replay;
  cover "replay start and an advance"      start_replay & advance > 0;
  cover "replay start and a core cell"     start_replay & core;
  cover "first send and a core cell"       first_send & core;
  cover "first send and a NAK rewind"      first_send & nak_rewind;
  cover "first send with all acknowledged" first_send & una != nxt & una_n = nxt;
  cover "advance passes the replay pointer" seq_off(rd_sel, una) < advance;
  cover "read slot freed by an advance"    ra_type = DATA & ra_seq < una_n;
  cover "core held off by the read slot"   fill < N & seq_off(fill, una) < P & !core_ready();
  cover "buffer full"                      fill < N & seq_off(fill, una) = P;
  cover "no credit for a waiting cell"     sel & choice = IDLE & fill != nxt;
  cover "PHY stall at a boundary"          !ready & ra_beat = BEATS - 1 & (request | core | advance > 0);
  cover "retry error"                      !retry_error & retry_n > LIMIT;
  cover "sequence number wrap"             first_send & nxt >= S;
  cover "NAK queue overflow"               sel & nak_count = NAK_DEPTH & rx_armed
                                           & (bad | (ra_type = DATA & ra_seq > rx_expect));

  -- ---------------------------------------------------------------------------
  -- Checks on the cycle
  -- ---------------------------------------------------------------------------
  -- read stage data
  if ready & ra_type = DATA then
    assert !isundefined(ram[slot_of(ra_seq)]) "read of an empty slot";
    assert ram[slot_of(ra_seq)] = ra_seq "frame carries the wrong cell";
  end;

  -- core write
  if core then
    if !isundefined(ram[slot_of(fill)]) then
      assert ram[slot_of(fill)] < una "cell written over an unacknowledged cell";
    end;
  end;

  -- frame order, credits and idle frames
  if sel then
    if choice = DATA then
      assert choice_seq < fill "frame without a cell";
      if chk_owed & una != nxt then
        assert choice_seq = una "replay does not start at the oldest frame";
      else
        assert choice_seq = chk_next "frame out of go-back-N order";
      end;
      if choice_seq = nxt then
        assert sent < credit "new frame without a credit";
      end;
    else
      assert !(chk_owed & una != nxt) & chk_next = nxt
           & (fill = nxt | credit = sent) "idle frame while a frame is due";
    end;
  end;

  -- timer expiry against the age since the last start event
  assert expire = (una != nxt & chk_age = T & !chk_owed & una_n = una)
         "replay timer expiry out of time";

  -- ---------------------------------------------------------------------------
  -- Checker update
  -- ---------------------------------------------------------------------------
  spec_restart := una_n != una;
  spec_replay  := false;
  if sel & choice = DATA then
    if chk_owed & una != nxt then
      spec_restart := true;
      spec_replay  := true;
    end;
    if una = nxt then
      spec_restart := true;
    end;
    chk_next := choice_seq + 1;
  end;
  if chk_next < una_n then
    chk_next := una_n;
  end;
  chk_owed := (chk_owed & !sel) | request;
  if una_n = nxt_n then
    chk_age := 0;
  elsif spec_restart then
    chk_age := 1;
  elsif chk_age <= T then
    chk_age := chk_age + 1;
  end;
  if una_n != una then
    chk_replays := (spec_replay ? 1 : 0);
  elsif spec_replay & chk_replays <= LIMIT then
    chk_replays := chk_replays + 1;
  end;
  assert (retry_error | retry_n > LIMIT) = (retry_error | chk_replays > LIMIT)
         "retry error out of step with the replays without progress";

  -- ---------------------------------------------------------------------------
  -- Receiver abstraction
  -- ---------------------------------------------------------------------------
  -- NAK delivered or lost
  if kind = NAK | drop then
    pop_nak();
  end;

  -- NAKs overtaken by a later acknowledgement are lost
  if kind = ACK then
    while nak_count > 0 & nak_seq[0] < ack_seq do
      pop_nak();
    end;
  end;

  -- frame received at its last beat
  if sel then
    if ra_type = DATA & !bad & ra_seq % S = rx_expect % S then
      assert ra_seq = rx_expect "sequence number alias at the receiver";
      rx_expect := rx_expect + 1;
      rx_armed  := true;
    elsif bad | (ra_type = DATA & ra_seq > rx_expect) then
      if rx_armed then
        if nak_count = NAK_DEPTH then
          pop_nak();
        end;
        nak_seq[nak_count] := rx_expect;
        nak_count := nak_count + 1;
        rx_armed  := false;
      end;
    end;
  end;

  -- ---------------------------------------------------------------------------
  -- Register update
  -- ---------------------------------------------------------------------------
  if core then
    ram[slot_of(fill)] := fill;
    fill := fill + 1;
  end;

  if ready then
    if sel then
      ra_type := choice;
      ra_beat := 0;
      if choice = DATA then
        ra_seq := choice_seq;
      else
        undefine ra_seq;
      end;
    else
      ra_beat := ra_beat + 1;
    end;
  end;

  if seq_off(nxt_n, una_n) = 0 then
    timer_on := false;
    undefine timer;
  elsif restart then
    timer_on := true;
    timer    := T - 1;
  elsif timer_on then
    if timer > 0 then
      timer := timer - 1;
    end;
  end;

  rewind_pending := (rewind_pending & !sel) | request;
  replay_held    := held_n;
  retry_count    := retry_n;
  retry_error    := retry_error | retry_n > LIMIT;
  if first_send then
    sent := sent + 1;
  end;
  una    := una_n;
  rd     := rd_n;
  nxt    := nxt_n;
  credit := credit_n;
end;
end;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "pointer order"
  una <= rd & rd <= nxt & nxt <= fill & fill <= una + P;

invariant "credit taken only by a first transmission"
  sent = nxt;

invariant "timer runs exactly while frames are unacknowledged"
  timer_on = (una != nxt);

invariant "receiver never ahead of the frames sent"
  una <= rx_expect & rx_expect <= nxt;

liveness "every cell acknowledged"
  una = N;
