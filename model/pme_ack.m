-- Collection of PME_TO_Ack from two downstream ports, at the level of messages.

const
  NDSP: 2;           -- downstream ports
  TURN_OFFS: 2;      -- PME_Turn_Off messages from the root
  RESETS: 2;         -- resets of each downstream port
  PMES: 1;           -- PM_PME messages of each device
  DOWN_DEPTH: 2;     -- copies queued at one egress
  UP_DEPTH: 5;       -- PMES + TURN_OFFS + RESETS, so no device waits for room

  -- The mechanism. Each switch, cleared, restores one part of the earlier
  -- logic, and make model checks that each one alone brings back a fault.
  PENDING_ON_FORWARD: true;     -- a forwarded PME_Turn_Off sets the pending flag
  PENDING_ON_DROP: true;        -- so does a dropped one, which then waits for the owes bits
  MARKER_WHEN_HELD: true;       -- a reset needs a marker unless the previous one is owed
  NOT_LIVE_WHILE_OWED: true;    -- a port whose marker is owed is not live
  NOT_LIVE_WHILE_DRAINING: true;
  STALE_ONLY_WHERE_OWED: true;  -- a copy notes as stale only the markers of its own ports

type
  port_t: scalarset(NDSP);
  up_len_t: 0..UP_DEPTH;
  up_idx_t: 0..UP_DEPTH-1;

  -- RUN includes the time after the reset while the marker is owed or held
  phase_t: enum { RUN, DRAIN, RESET };

  -- Port 0's buffer takes the routed PME_Turn_Off and links it a cycle later
  stage_t: enum { IDLE, ROUTED, TAKEN };

  -- A PM_PME is early when its port owed an answer that it had not yet
  -- queued. A marker answers when its reset began after the port began to owe.
  item_t: enum { IT_PM_PME, IT_PM_PME_EARLY, IT_ACK, IT_MARKER, IT_MARKER_ANSWERS };

  up_queue_t: record
    len: up_len_t;
    slot: array [up_idx_t] of item_t;
  end;

  port_state_t: record
    -- link and reset
    phase: phase_t;
    link_failed: boolean;           -- the reset came from the link, not from Secondary Bus Reset
    resets: 0..RESETS;

    -- queues
    copies: 0..DOWN_DEPTH;          -- PME_Turn_Off copies at the egress
    up: up_queue_t;                 -- P queue toward port 0

    -- device
    device_acks: 0..TURN_OFFS;      -- copies received and not yet answered
    pmes: 0..PMES;

    -- source buffer
    marker_needed: boolean;         -- decided when the reset condition appears
    marker_owed: boolean;
    marker_held: boolean;           -- linked and not yet released by egress 0

    -- tls_pm_ack
    owes: boolean;
    stale: boolean;                 -- the held marker was linked before a copy
    in_route: boolean;              -- in the mask of the PME_Turn_Off in flight

    -- checks
    must_answer: boolean;           -- a copy reaches the device, no answer taken yet
    answer_queued: boolean;         -- the answer is in the P queue
    reset_answers: boolean;         -- a reset began while the port owed, no marker yet
  end;

var
  port: array [port_t] of port_state_t;

  -- tls_pm_ack and tls_msg
  stage: stage_t;                   -- of the PME_Turn_Off in flight
  route_dropped: boolean;           -- routing found no live port
  pending: boolean;
  ack_queued: boolean;              -- PME_TO_Ack waiting in tls_msg

  -- root and checks
  linked: 0..TURN_OFFS;
  covered: 0..TURN_OFFS;            -- linked PME_Turn_Offs whose collection has requested
  acks_sent: 0..TURN_OFFS;

-- QUEUES
procedure push(var q: up_queue_t; it: item_t);
begin
  assert q.len < UP_DEPTH "P queue toward port 0 overflows";
  q.slot[q.len] := it;
  q.len := q.len + 1;
end;

procedure pop(var q: up_queue_t);
begin
  for i: up_idx_t do
    if i + 1 < q.len then
      q.slot[i] := q.slot[i + 1];
    endif;
  endfor;
  q.len := q.len - 1;
  undefine q.slot[q.len];
end;

function holds(q: up_queue_t; it: item_t): boolean;
begin
  for i: up_idx_t do
    if i < q.len then
      if q.slot[i] = it then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- PORT VIEW
-- Secondary Bus Reset leaves the link up during the drain, where the
-- earlier logic kept the port live.
function live(d: port_t): boolean;
begin
  return (port[d].phase = RUN |
      (!NOT_LIVE_WHILE_DRAINING & port[d].phase = DRAIN & !port[d].link_failed)) &
      (!NOT_LIVE_WHILE_OWED | !port[d].marker_owed);
end;

-- fc_init_ready stays low while a marker is owed or held, so neither side
-- of the link has credits until then.
function credits(d: port_t): boolean;
begin
  return !port[d].marker_owed & !port[d].marker_held;
end;

function device_may_send(d: port_t): boolean;
begin
  return credits(d) &
      (port[d].phase = RUN | (port[d].phase = DRAIN & !port[d].link_failed));
end;

-- CHECKS
procedure begin_to_owe(d: port_t);
begin
  port[d].must_answer := true;
  port[d].answer_queued := false;
  port[d].reset_answers := false;
  for i: up_idx_t do
    if i < port[d].up.len then
      if port[d].up.slot[i] = IT_MARKER_ANSWERS then
        port[d].up.slot[i] := IT_MARKER;
      endif;
    endif;
  endfor;
end;

procedure answered(d: port_t);
begin
  port[d].must_answer := false;
  port[d].answer_queued := false;
  port[d].reset_answers := false;
end;

-- COLLECTION
procedure request_ack();
begin
  assert covered < linked "PME_TO_Ack requested with no PME_Turn_Off outstanding";
  for d: port_t do
    assert !port[d].must_answer "PME_TO_Ack requested before a port that owed answered";
    assert !holds(port[d].up, IT_PM_PME_EARLY) "PME_TO_Ack requested ahead of an earlier PM_PME";
  endfor;
  cover "two collections share one PME_TO_Ack" ack_queued;
  covered := linked;
  pending := false;
  ack_queued := true;
end;

-- The earlier logic requested in the cycle after the owes bits emptied.
procedure clear_owes(d: port_t);
var
  was_owed: boolean;
begin
  was_owed := exists e: port_t do port[e].owes endexists;
  port[d].owes := false;
  if !PENDING_ON_FORWARD & was_owed & forall e: port_t do !port[e].owes endforall then
    request_ack();
  endif;
end;

-- START
startstate
begin
  for d: port_t do
    port[d].phase := RUN;
    undefine port[d].link_failed;
    port[d].resets := 0;
    port[d].copies := 0;
    port[d].up.len := 0;
    undefine port[d].up.slot;
    port[d].device_acks := 0;
    port[d].pmes := 0;
    undefine port[d].marker_needed;
    port[d].marker_owed := false;
    port[d].marker_held := false;
    port[d].owes := false;
    port[d].stale := false;
    port[d].in_route := false;
    port[d].must_answer := false;
    port[d].answer_queued := false;
    port[d].reset_answers := false;
  endfor;
  stage := IDLE;
  undefine route_dropped;
  pending := false;
  ack_queued := false;
  linked := 0;
  covered := 0;
  acks_sent := 0;
end;

-- ROOT AND PORT 0
-- Each rule is one event of the switch, a device or a link, so the events of
-- one cycle are explored in every order.
-- The root may send the second PME_Turn_Off before the first is answered.
rule "PME_Turn_Off is routed"
  stage = IDLE & linked < TURN_OFFS
==>
begin
  cover "a port whose reset has ended is not live while its marker is owed"
      exists d: port_t do port[d].phase = RUN & port[d].marker_owed endexists;
  stage := ROUTED;
  for d: port_t do
    port[d].in_route := live(d);
  endfor;
  route_dropped := forall d: port_t do !port[d].in_route endforall;
end;

-- A port that left live after routing gets no copy
rule "PME_Turn_Off is taken"
  stage = ROUTED
==>
begin
  cover "a port named at routing is not live when the PME_Turn_Off is taken"
      exists d: port_t do port[d].in_route & !live(d) endexists;
  stage := TAKEN;
  for d: port_t do
    port[d].in_route := port[d].in_route & live(d);
  endfor;
end;

-- One cycle after the take, so no port in the mask can have finished its
-- drain, but a reset condition may have appeared.
rule "PME_Turn_Off is linked"
  stage = TAKEN
==>
var
  copied: boolean;
begin
  copied := false;
  cover "a second PME_Turn_Off joins an open collection" pending;
  cover "a PME_Turn_Off with no live port meets an open collection"
      route_dropped & exists d: port_t do port[d].owes endexists;
  stage := IDLE;
  linked := linked + 1;

  for d: port_t do
    if port[d].in_route then
      assert port[d].copies < DOWN_DEPTH "egress queue overflows";
      port[d].copies := port[d].copies + 1;
      port[d].owes := true;
      copied := true;
      if STALE_ONLY_WHERE_OWED & port[d].marker_held then
        port[d].stale := true;
      endif;
      if port[d].phase = RUN & !port[d].must_answer then
        begin_to_owe(d);
      endif;
    endif;
    port[d].in_route := false;
  endfor;

  if !STALE_ONLY_WHERE_OWED & copied then
    for d: port_t do
      if port[d].marker_held then
        port[d].stale := true;
      endif;
    endfor;
  endif;

  if route_dropped & !PENDING_ON_DROP then
    request_ack();
  elsif (route_dropped & PENDING_ON_DROP) | (!route_dropped & PENDING_ON_FORWARD) then
    pending := true;
  endif;
  undefine route_dropped;
end;

rule "collection completes"
  pending & forall d: port_t do !port[d].owes endforall
==>
begin
  request_ack();
end;

rule "egress 0 sends PME_TO_Ack"
  ack_queued
==>
begin
  assert acks_sent < linked "more PME_TO_Ack messages than PME_Turn_Off messages";
  acks_sent := acks_sent + 1;
  ack_queued := false;
end;

ruleset d: port_t do
  rule "egress 0 takes from the port"
    port[d].up.len > 0
  ==>
  var
    it: item_t;
  begin
    it := port[d].up.slot[0];
    pop(port[d].up);
    switch it
    case IT_PM_PME, IT_PM_PME_EARLY:
      -- forwarded to the root
    case IT_ACK:
      if port[d].must_answer then
        answered(d);
      endif;
      clear_owes(d);
    case IT_MARKER, IT_MARKER_ANSWERS:
      assert port[d].marker_held "reset marker taken that was never linked";
      port[d].marker_held := false;
      if it = IT_MARKER_ANSWERS & port[d].must_answer then
        cover "a reset marker answers" true;
        answered(d);
      endif;
      if port[d].stale then
        port[d].stale := false;
      else
        assert !port[d].must_answer "a reset that began before the copy was queued answered it";
        clear_owes(d);
      endif;
    else
      error "unexpected message toward port 0";
    endswitch;
  end;
endruleset;

-- DOWNSTREAM EGRESS AND DEVICE
ruleset d: port_t do
  rule "egress sends PME_Turn_Off"
    port[d].copies > 0 & port[d].phase = RUN & credits(d)
  ==>
  begin
    assert port[d].device_acks < TURN_OFFS "device receives more copies than were sent";
    port[d].copies := port[d].copies - 1;
    port[d].device_acks := port[d].device_acks + 1;
  end;

  rule "device sends PME_TO_Ack"
    port[d].device_acks > 0 & device_may_send(d)
  ==>
  begin
    port[d].device_acks := port[d].device_acks - 1;
    push(port[d].up, IT_ACK);
    if port[d].must_answer then
      port[d].answer_queued := true;
    endif;
  end;

  rule "device sends PM_PME"
    port[d].pmes < PMES & device_may_send(d)
  ==>
  begin
    port[d].pmes := port[d].pmes + 1;
    if port[d].must_answer & !port[d].answer_queued then
      cover "a PM_PME is sent before its port answers" true;
      push(port[d].up, IT_PM_PME_EARLY);
    else
      push(port[d].up, IT_PM_PME);
    endif;
  end;
endruleset;

-- PORT RESET
ruleset d: port_t; link_failed: boolean do
  rule "reset condition appears"
    port[d].phase = RUN & port[d].resets < RESETS
  ==>
  begin
    cover "a reset condition appears between routing and take" port[d].in_route & stage = ROUTED;
    cover "a reset condition appears between take and link" port[d].in_route & stage = TAKEN;
    cover "a port is reset a second time" port[d].resets = 1;
    cover "a reset begins while a stale marker is held"
        port[d].marker_held & port[d].stale;
    port[d].phase := DRAIN;
    port[d].link_failed := link_failed;
    port[d].resets := port[d].resets + 1;
    if link_failed then
      port[d].device_acks := 0;
    endif;
    if port[d].must_answer then
      port[d].reset_answers := true;
    endif;

    -- A marker still owed will stand behind everything the port linked. The
    -- earlier logic also counted on a held one, which a copy may have
    -- followed.
    if port[d].marker_owed then
      port[d].marker_needed := false;
    elsif port[d].marker_held then
      port[d].marker_needed := MARKER_WHEN_HELD;
    else
      port[d].marker_needed := true;
    endif;
  end;
endruleset;

ruleset d: port_t do
  rule "port reset rises"
    port[d].phase = DRAIN & !(stage = TAKEN & port[d].in_route)
  ==>
  begin
    port[d].phase := RESET;
    undefine port[d].link_failed;
    port[d].copies := 0;
    port[d].device_acks := 0;
    if port[d].marker_needed then
      port[d].marker_owed := true;
    endif;
    undefine port[d].marker_needed;
  end;

  rule "port reset ends"
    port[d].phase = RESET
  ==>
  begin
    port[d].phase := RUN;
  end;

  -- The marker entry returns to the free list some cycles after its
  -- release, and a link is taken at any time after that, so the return
  -- needs no event of its own.
  rule "reset marker is linked"
    port[d].marker_owed & !port[d].marker_held
  ==>
  begin
    if port[d].reset_answers then
      push(port[d].up, IT_MARKER_ANSWERS);
      port[d].answer_queued := true;
    else
      push(port[d].up, IT_MARKER);
    endif;
    port[d].reset_answers := false;
    port[d].marker_owed := false;
    port[d].marker_held := true;
    port[d].stale := false;
  end;
endruleset;

-- END
-- Deadlock detection is set to stuck, so a state where nothing can move is
-- an error unless everything has drained.
function drained(): boolean;
begin
  return stage = IDLE & !ack_queued &
      !(pending & forall d: port_t do !port[d].owes endforall) &
      forall d: port_t do
        port[d].copies = 0 & port[d].up.len = 0 & port[d].device_acks = 0 &
        !port[d].marker_owed & port[d].phase != DRAIN
      endforall;
end;

rule "everything has drained"
  drained()
==>
begin
end;

-- PROPERTIES
invariant "no owes bit or pending flag left once everything has drained"
  drained() ->
  (!pending & forall d: port_t do !port[d].owes endforall & covered = linked);

invariant "an owing port has its answer coming"
  forall d: port_t do
    port[d].must_answer ->
    (port[d].copies > 0 | port[d].device_acks > 0 | port[d].answer_queued |
     port[d].reset_answers | port[d].phase = DRAIN)
  end;
