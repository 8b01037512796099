-- =============================================================================
-- protocol.m : mps_link retry and init protocol, two ends and channel
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  REPLAY_CELLS  : 2;                  -- P
  CREDITS       : 2;                  -- R
  RX_SLOTS      : CREDITS + 1;
  SEQ_SPACE     : 2 * REPLAY_CELLS;
  CREDIT_SPACE  : CREDITS + 1;
  EPOCHS        : 2;
  CHANNEL_DEPTH : 2;
  CELLS_FROM_A  : 2;
  CELLS_FROM_B  : 1;
  CELLS_MAX     : CELLS_FROM_A;
  FAULT_BUDGET  : 1;
  RESET_BUDGET  : 2;
  PERIODS       : 2 * RESET_BUDGET + 2;

type
  EndId      : 0..1;
  SeqNum     : 0..SEQ_SPACE - 1;
  CreditNum  : 0..CREDIT_SPACE - 1;
  EpochNum   : 0..EPOCHS - 1;
  PeriodNum  : 0..PERIODS - 1;
  CellValue  : 0..CELLS_MAX - 1;
  CellCount  : 0..CELLS_MAX;
  ReplayIdx  : 0..REPLAY_CELLS - 1;
  ReplayFill : 0..REPLAY_CELLS;
  SlotIdx    : 0..RX_SLOTS - 1;
  SlotFill   : 0..RX_SLOTS;
  Budget     : 0..FAULT_BUDGET + RESET_BUDGET + 1;

  LinkState  : enum { INIT, ACTIVE };
  FrameKind  : enum { DATA, IDLE, INIT_FRAME };

  Frame : record
    kind   : FrameKind;
    seq    : SeqNum;
    cell   : CellValue;
    ack    : SeqNum;
    nak    : boolean;
    credit : CreditNum;
    seen   : boolean;
    epoch  : EpochNum;
    echo   : EpochNum;

    -- checker: unwrapped epochs of the sender and of the echo
    period      : PeriodNum;
    echo_period : PeriodNum;
  end;

  Channel : record
    frames : array [0..CHANNEL_DEPTH - 1] of Frame;
    count  : 0..CHANNEL_DEPTH;
  end;

  LinkEnd : record
    state        : LinkState;
    seen         : boolean;
    epoch        : EpochNum;
    peer_epoch   : EpochNum;

    -- transmitter
    base         : SeqNum;
    outstanding  : ReplayFill;
    send_offset  : ReplayFill;
    replay       : array [ReplayIdx] of CellValue;
    sent         : CreditNum;
    credit_limit : CreditNum;
    source       : CellCount;

    -- receiver
    expected     : SeqNum;
    nak_armed    : boolean;
    nak_pending  : boolean;
    credit_count : CreditNum;
    held         : SlotFill;
    head         : SlotIdx;
    slots        : array [SlotIdx] of CellValue;

    -- checker: replays, unwrapped epochs of this end and of the peer
    replays      : Budget;
    period       : PeriodNum;
    peer_period  : PeriodNum;
  end;

var
  link      : array [EndId] of LinkEnd;
  channel   : array [EndId] of Channel;         -- indexed by the sending end
  faults    : 0..FAULT_BUDGET;
  resets    : 0..RESET_BUDGET;
  delivered : array [EndId] of CellCount;       -- next cell the sink expects
  may_lose  : array [EndId] of array [CellValue] of boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function cells_of(t: EndId): CellCount;
begin
  if t = 0 then return CELLS_FROM_A; else return CELLS_FROM_B; endif;
end;

function seq_add(a: SeqNum; n: 0..SEQ_SPACE): SeqNum;
begin
  return (a + n) % SEQ_SPACE;
end;

function seq_diff(a: SeqNum; b: SeqNum): SeqNum;
begin
  return (a + SEQ_SPACE - b) % SEQ_SPACE;
end;

function credits_free(e: EndId): CreditNum;
begin
  return (link[e].credit_limit + CREDIT_SPACE - link[e].sent) % CREDIT_SPACE;
end;

function channel_quiet(): boolean;
begin
  return channel[0].count = 0 & channel[1].count = 0;
end;

procedure stamp(e: EndId; var f: Frame; echo: boolean);
begin
  f.epoch  := link[e].epoch;
  f.period := link[e].period;
  if echo then
    f.echo        := link[e].peer_epoch;
    f.echo_period := link[e].peer_period;
  endif;
end;

function init_frame(e: EndId): Frame;
var f : Frame;
begin
  undefine f;
  f.kind   := INIT_FRAME;
  f.seen   := link[e].seen;
  f.credit := link[e].credit_count;
  stamp(e, f, link[e].seen);
  return f;
end;

function idle_frame(e: EndId): Frame;
var f : Frame;
begin
  undefine f;
  f.kind   := IDLE;
  f.ack    := link[e].expected;
  f.nak    := link[e].nak_pending;
  f.credit := link[e].credit_count;
  stamp(e, f, true);
  return f;
end;

-- An idle or init frame equal to the last one queued adds nothing, so it is
-- not sent, to keep the state space small.
function repeats_tail(t: EndId; f: Frame): boolean;
begin
  if channel[t].count = 0 then return false; endif;
  alias g : channel[t].frames[channel[t].count - 1] do
    if g.kind != f.kind | g.credit != f.credit | g.epoch != f.epoch |
       g.period != f.period then
      return false;
    elsif f.kind = IDLE then
      return g.ack = f.ack & g.nak = f.nak & g.echo = f.echo &
             g.echo_period = f.echo_period;
    elsif f.kind = INIT_FRAME then
      return g.seen = f.seen &
             (!f.seen | g.echo = f.echo & g.echo_period = f.echo_period);
    else
      return false;
    endif;
  endalias;
end;

procedure push(t: EndId; f: Frame);
begin
  channel[t].frames[channel[t].count] := f;
  channel[t].count := channel[t].count + 1;
end;

procedure pop(t: EndId);
begin
  for i : 0..CHANNEL_DEPTH - 2 do
    channel[t].frames[i] := channel[t].frames[i + 1];
  endfor;
  undefine channel[t].frames[CHANNEL_DEPTH - 1];
  channel[t].count := channel[t].count - 1;
end;

procedure count_replay(e: EndId);
begin
  assert link[e].replays < faults + resets "more replays than errors and restarts";
  link[e].replays := link[e].replays + 1;
end;

-- Every frame is written into the receive buffer while it arrives, before its
-- type, CRC and sequence number are known.
procedure frame_arrives(e: EndId);
begin
  assert link[e].held < RX_SLOTS "arriving frame overwrites a held cell";
end;

-- -----------------------------------------------------------------------------
-- Link reset
-- -----------------------------------------------------------------------------

-- The receive buffer keeps its held cells. The cells of the replay buffer are
-- discarded and may be lost, which the delivery check allows for.
procedure enter_init(e: EndId);
begin
  alias L : link[e] do
    for i : 0..REPLAY_CELLS - 1 do
      if i < L.outstanding then
        may_lose[e][L.replay[seq_add(L.base, i) % REPLAY_CELLS]] := true;
      endif;
    endfor;

    -- The epoch advances only when the end leaves ACTIVE, and a restart in
    -- INIT keeps it. Two advances are then always separated by a completed
    -- handshake, whose frames have pushed every echo of the older epoch out
    -- of the channel, so a 1-bit epoch cannot alias.
    if L.state = ACTIVE then
      L.epoch      := (L.epoch + 1) % EPOCHS;
      L.period     := L.period + 1;
    endif;
    L.state        := INIT;
    L.seen         := false;
    undefine L.peer_epoch;
    undefine L.peer_period;
    L.base         := 0;
    L.outstanding  := 0;
    L.send_offset  := 0;
    undefine L.replay;
    L.sent         := 0;
    undefine L.credit_limit;

    L.expected     := 0;
    L.nak_armed    := true;
    L.nak_pending  := false;
    L.credit_count := (CREDITS - L.held) % CREDIT_SPACE;

    L.replays      := 0;
  endalias;
end;

-- -----------------------------------------------------------------------------
-- Frame handling
-- -----------------------------------------------------------------------------

procedure take_ack(e: EndId; f: Frame);
var
  advance : SeqNum;
begin
  alias L : link[e] do
    advance := seq_diff(f.ack, L.base);
    assert advance <= L.outstanding "acknowledgement outside the window";

    for i : 0..REPLAY_CELLS - 1 do
      if i < advance then
        undefine L.replay[seq_add(L.base, i) % REPLAY_CELLS];
      endif;
    endfor;
    L.base        := f.ack;
    L.outstanding := L.outstanding - advance;
    if L.send_offset > advance then
      L.send_offset := L.send_offset - advance;
    else
      L.send_offset := 0;
    endif;

    -- A NAK while a replay is under way is ignored, because the frames it
    -- asks for are already on their way.
    if f.nak & L.send_offset = L.outstanding & L.outstanding > 0 then
      L.send_offset := 0;
      count_replay(e);
    endif;
  endalias;
end;

procedure take_data(e: EndId; f: Frame);
var
  offset : SeqNum;
begin
  alias L : link[e] do
    offset := seq_diff(f.seq, L.expected);
    if offset = 0 then
      assert L.held < CREDITS "receive buffer overflow";
      L.slots[(L.head + L.held) % RX_SLOTS] := f.cell;
      L.held        := L.held + 1;
      L.expected    := seq_add(L.expected, 1);
      L.nak_armed   := true;
      L.nak_pending := false;
    elsif offset < REPLAY_CELLS then
      if L.nak_armed then
        L.nak_pending := true;
        L.nak_armed   := false;
      endif;
    elsif offset >= SEQ_SPACE - REPLAY_CELLS then
      -- duplicate, dropped without a NAK
    else
      error "data frame outside the window";
    endif;
  endalias;
end;

procedure take_active(e: EndId; f: Frame);
begin
  link[e].credit_limit := f.credit;
  take_ack(e, f);
  if f.kind = DATA then
    take_data(e, f);
  endif;
end;

procedure record_peer(e: EndId; f: Frame);
begin
  link[e].seen        := true;
  link[e].peer_epoch  := f.epoch;
  link[e].peer_period := f.period;
end;

procedure enter_active(e: EndId; f: Frame);
begin
  assert f.echo_period = link[e].period
    "handshake completed by a frame of an earlier period";
  link[e].state := ACTIVE;
end;

procedure receive_good(e: EndId; f: Frame);
begin
  alias L : link[e] do
    if L.state = ACTIVE then
      if f.kind = INIT_FRAME then
        if f.epoch != L.peer_epoch then
          assert f.period > L.peer_period
            "link reset without a restart of the peer";
          enter_init(e);
          record_peer(e, f);
          L.credit_limit := f.credit;
        else
          assert f.period = L.peer_period
            "restart of the peer taken for a trailing init frame";
          -- trailing init frame of the last handshake
        endif;
      else
        assert f.period = L.peer_period & f.echo_period = L.period
          "idle or data frame from another link period";
        take_active(e, f);
      endif;

    elsif f.kind = INIT_FRAME then
      record_peer(e, f);
      L.credit_limit := f.credit;
      if f.seen & f.echo = L.epoch then
        enter_active(e, f);
      endif;

    elsif f.echo = L.epoch then
      record_peer(e, f);
      enter_active(e, f);
      take_active(e, f);
    endif;
    -- idle and data frames that echo an older epoch are from the last period
  endalias;
end;

-- -----------------------------------------------------------------------------
-- Rules
-- -----------------------------------------------------------------------------

ruleset e : EndId do

  -- transmit
  rule "send init"
    link[e].state = INIT & channel[e].count < CHANNEL_DEPTH &
    !repeats_tail(e, init_frame(e))
  ==>
  begin
    push(e, init_frame(e));
  end;

  rule "send idle"
    link[e].state = ACTIVE & channel[e].count < CHANNEL_DEPTH &
    !repeats_tail(e, idle_frame(e))
  ==>
  begin
    push(e, idle_frame(e));
    link[e].nak_pending := false;
  end;

  rule "send replay"
    link[e].state = ACTIVE & channel[e].count < CHANNEL_DEPTH &
    link[e].send_offset < link[e].outstanding
  ==>
  var f : Frame;
  begin
    undefine f;
    f.kind   := DATA;
    f.seq    := seq_add(link[e].base, link[e].send_offset);
    f.cell   := link[e].replay[f.seq % REPLAY_CELLS];
    f.ack    := link[e].expected;
    f.nak    := link[e].nak_pending;
    f.credit := link[e].credit_count;
    stamp(e, f, true);
    link[e].nak_pending := false;
    link[e].send_offset := link[e].send_offset + 1;
    push(e, f);
  end;

  rule "send new cell"
    link[e].state = ACTIVE & channel[e].count < CHANNEL_DEPTH &
    link[e].send_offset = link[e].outstanding &
    link[e].outstanding < REPLAY_CELLS &
    link[e].source < cells_of(e) &
    credits_free(e) > 0
  ==>
  var f : Frame;
  begin
    undefine f;
    f.kind   := DATA;
    f.seq    := seq_add(link[e].base, link[e].outstanding);
    f.cell   := link[e].source;
    f.ack    := link[e].expected;
    f.nak    := link[e].nak_pending;
    f.credit := link[e].credit_count;
    stamp(e, f, true);
    link[e].replay[f.seq % REPLAY_CELLS] := f.cell;
    link[e].nak_pending := false;
    link[e].outstanding := link[e].outstanding + 1;
    link[e].send_offset := link[e].send_offset + 1;
    link[e].sent        := (link[e].sent + 1) % CREDIT_SPACE;
    link[e].source      := link[e].source + 1;
    push(e, f);
  end;

  -- The timer is taken to be longer than any round trip, so it expires only
  -- once nothing in flight or pending at the peer can advance the base. A
  -- peer in INIT always has init frames to send.
  rule "replay timer expires"
    link[e].state = ACTIVE & link[e].outstanding > 0 &
    link[e].send_offset = link[e].outstanding & channel_quiet() &
    link[1 - e].state = ACTIVE & !link[1 - e].nak_pending &
    link[1 - e].expected = link[e].base
  ==>
  begin
    link[e].send_offset := 0;
    count_replay(e);
  end;

  -- receive
  rule "receive good frame"
    channel[1 - e].count > 0
  ==>
  var f : Frame;
  begin
    f := channel[1 - e].frames[0];
    pop(1 - e);
    frame_arrives(e);
    receive_good(e, f);
  end;

  rule "receive bad frame"
    channel[1 - e].count > 0 & faults < FAULT_BUDGET
  ==>
  begin
    pop(1 - e);
    faults := faults + 1;
    frame_arrives(e);
    if link[e].state = ACTIVE & link[e].nak_armed then
      link[e].nak_pending := true;
      link[e].nak_armed   := false;
    endif;
  end;

  rule "lose frame"
    channel[1 - e].count > 0 & faults < FAULT_BUDGET
  ==>
  begin
    pop(1 - e);
    faults := faults + 1;
  end;

  -- deliver to the core
  rule "deliver cell"
    link[e].held > 0
  ==>
  var cell : CellValue;
      t    : EndId;
  begin
    t    := 1 - e;
    cell := link[e].slots[link[e].head];
    assert cell >= delivered[t] "cell duplicated or out of order";
    for i : 0..CELLS_MAX - 1 do
      if i >= delivered[t] & i < cell then
        assert may_lose[t][i] "cell lost within a link-up period";
      endif;
      if i >= delivered[t] & i <= cell then
        may_lose[t][i] := false;
      endif;
    endfor;
    delivered[t] := cell + 1;

    undefine link[e].slots[link[e].head];
    link[e].head         := (link[e].head + 1) % RX_SLOTS;
    link[e].held         := link[e].held - 1;
    link[e].credit_count := (link[e].credit_count + 1) % CREDIT_SPACE;
  end;

  -- restart
  rule "restart one end"
    resets < RESET_BUDGET
  ==>
  begin
    resets := resets + 1;
    enter_init(e);
  end;

endruleset;

rule "restart both ends"
  resets < RESET_BUDGET
==>
begin
  resets := resets + 1;
  enter_init(0);
  enter_init(1);
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

startstate "both ends out of reset"
begin
  undefine channel;
  for t : EndId do
    channel[t].count := 0;
    delivered[t]     := 0;
    for i : CellValue do
      may_lose[t][i] := false;
    endfor;

    undefine link[t];
    link[t].held        := 0;
    link[t].head        := 0;
    link[t].source      := 0;
    link[t].outstanding := 0;
    link[t].epoch       := 0;
    link[t].period      := 0;
    link[t].state       := INIT;
    enter_init(t);
  endfor;
  faults := 0;
  resets := 0;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "receive buffer within credits"
  forall t : EndId do link[t].held <= CREDITS endforall;

invariant "no cell left behind when the link is drained"
  forall t : EndId do
    (link[t].source = cells_of(t) & link[t].outstanding = 0 &
     link[1 - t].held = 0 &
     !exists i : 0..CHANNEL_DEPTH - 1 do
        i < channel[t].count & channel[t].frames[i].kind = DATA endexists)
    ->
    forall i : CellValue do
      (i >= delivered[t] & i < cells_of(t)) -> may_lose[t][i]
    endforall
  endforall;

liveness "link settles with every cell delivered"
  forall t : EndId do
    link[t].state = ACTIVE & link[t].source = cells_of(t) &
    link[t].outstanding = 0 & link[t].held = 0
  endforall;
