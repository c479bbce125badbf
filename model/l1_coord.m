-- Link power coordination of the upstream port and two downstream ports, at
-- the level of handshake messages and queued TLPs. The rule "clock" is one
-- switch cycle, in which every port machine steps as the RTL does, with L0s
-- left out. Link partners, the root, the devices and the egress streams act
-- between clocks, so every order of their events within a cycle is explored.
-- A message that its receiver does not expect in its state is an error. A
-- run ends when the budgets below are spent, so deadlock detection is off and
-- progress is checked by the liveness properties at the end.

const
  NDSP: 2;           -- downstream ports
  QDEPTH: 3;         -- entries of one queue
  EXIT_BOUND: 2;     -- clocks a sleeping port may hold work before pm_exit
  ROOT_TLPS: 1;      -- TLPs the root sends to downstream ports, before PME_Turn_Off
  DEV_PMES: 1;       -- PM_PME messages, the devices' only TLPs toward port 0
  TURN_OFFS: 1;      -- PME_Turn_Off messages the root sends
  LINK_DOWNS: 1;     -- downstream link failures

type
  port_t: 0..NDSP;
  dsp_t: 1..NDSP;
  qidx_t: 0..QDEPTH-1;
  qlen_t: 0..QDEPTH;
  mark_t: 0..LINK_DOWNS;
  age_t: 0..EXIT_BOUND;

  -- Port machine of the switch, without L0s
  pm_t: enum { ST_DOWN, ST_L0, ST_L1_REQ, ST_L1, ST_EXIT };

  -- Link state as the LTSSM shows it
  link_t: enum { LK_DOWN, LK_L0, LK_L1 };

  -- Pulse from the partner, taken at the next clock. A partner that delays
  -- its answer simply sends it later.
  answer_t: enum { ANS_NONE, ANS_ACCEPT, ANS_REFUSE };

  -- A PM_PME is early when its port had not yet answered the round, and a
  -- reset marker answers when it was linked while its port owed an answer.
  item_t: enum { IT_DATA, IT_TURN_OFF, IT_PM_PME, IT_PM_PME_EARLY, IT_ACK, IT_MARKER,
                 IT_MARKER_ANSWERS };

  queue_t: record
    len: qlen_t;
    slot: array [qidx_t] of item_t;
  end;

var
  -- switch
  pm: array [port_t] of pm_t;
  holdoff: array [port_t] of boolean;       -- refusal hysteresis
  fc_pending: array [port_t] of boolean;    -- credit update owed to the partner
  down_q: array [dsp_t] of queue_t;         -- port 0 to port d
  up_q: array [dsp_t] of queue_t;           -- port d to port 0
  owes: array [dsp_t] of boolean;
  markers: array [dsp_t] of mark_t;         -- reset markers linked, not consumed
  stale: array [dsp_t] of mark_t;           -- of those, linked before the port owed
  round_open: boolean;
  ack_pending: boolean;                     -- PME_TO_Ack at the internal source

  -- partners and devices
  link: array [port_t] of link_t;
  settling: array [port_t] of boolean;      -- accepted, link still in L0
  answer: array [port_t] of answer_t;
  dev_owes: array [dsp_t] of boolean;       -- device got PME_Turn_Off

  -- budgets
  root_tlps: 0..ROOT_TLPS;
  dev_pmes: 0..DEV_PMES;
  turn_offs: 0..TURN_OFFS;
  acks_seen: 0..TURN_OFFS;
  link_downs: 0..LINK_DOWNS;

  -- checks
  age: array [port_t] of age_t;
  must_answer: array [dsp_t] of boolean;    -- copy of this round linked for the port
  answered: array [dsp_t] of boolean;       -- its PME_TO_Ack or a later marker consumed
  dev_answered: array [dsp_t] of boolean;   -- device sent its answer or was reset
  down_sent: 0..ROOT_TLPS;
  down_done: 0..ROOT_TLPS;                  -- delivered, or dropped for a down port
  up_done: 0..DEV_PMES;

-- QUEUES
procedure push(var q: queue_t; k: item_t);
begin
  assert q.len < QDEPTH "queue overflow";
  q.slot[q.len] := k;
  q.len := q.len + 1;
end;

procedure pop(var q: queue_t);
begin
  for i: qidx_t do
    if i + 1 < q.len then
      q.slot[i] := q.slot[i + 1];
    endif;
  endfor;
  q.len := q.len - 1;
  undefine q.slot[q.len];
end;

function count_in(q: queue_t; a: item_t; b: item_t): qlen_t;
var n: qlen_t;
begin
  n := 0;
  for i: qidx_t do
    if i < q.len then
      if q.slot[i] = a | q.slot[i] = b then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function early_pme(q: queue_t): boolean;
begin
  for i: qidx_t do
    if i < q.len then
      if q.slot[i] = IT_PM_PME_EARLY then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- SWITCH VIEW
function live(d: dsp_t): boolean;
begin
  return link[d] != LK_DOWN & pm[d] != ST_DOWN;
end;

function queued(p: port_t): boolean;
begin
  if p = 0 then
    return exists d: dsp_t do up_q[d].len > 0 endexists | ack_pending;
  endif;
  return down_q[p].len > 0;
end;

-- The ingress buffer of the port holds TLPs it received
function holds(p: port_t): boolean;
begin
  if p = 0 then
    return exists d: dsp_t do down_q[d].len > 0 endexists;
  endif;
  return up_q[p].len > 0;
end;

function busy_l1(p: port_t): boolean;
begin
  return queued(p) | fc_pending[p] | holds(p);
end;

-- A port whose link went down is busy until its reset has linked its marker.
function switch_idle(): boolean;
begin
  return forall p: port_t do !busy_l1(p) endforall &
      forall d: dsp_t do link[d] != LK_DOWN | pm[d] = ST_DOWN endforall;
end;

function asleep(d: dsp_t): boolean;
begin
  return pm[d] = ST_L1 & link[d] = LK_L1;
end;

-- A port counts as down only while its link is down, not while the switch
-- still holds it in reset after the link came up.
function dsp_all_asleep(): boolean;
begin
  return forall d: dsp_t do asleep(d) | link[d] = LK_DOWN endforall;
end;

function wake(p: port_t): boolean;
begin
  return queued(p) | fc_pending[p];
end;

-- PME_TO_ACK COLLECTION
procedure close_round();
begin
  if round_open & forall d: dsp_t do !owes[d] endforall then
    for d: dsp_t do
      if must_answer[d] then
        assert answered[d] "PME_TO_Ack collected before an owed port answered";
      endif;
    endfor;
    round_open := false;
    ack_pending := true;
  endif;
end;

procedure consume(d: dsp_t; e: item_t);
begin
  if e = IT_ACK then
    if must_answer[d] then
      answered[d] := true;
    endif;
    owes[d] := false;
    fc_pending[d] := true;
  else
    markers[d] := markers[d] - 1;
    if e = IT_MARKER_ANSWERS then
      answered[d] := true;
    endif;
    if stale[d] != 0 then
      stale[d] := stale[d] - 1;
    else
      owes[d] := false;
    endif;
  endif;
  close_round();
end;

-- Port reset, seen at the clock: queued TLPs drop, the marker goes behind the
-- port's own TLPs toward port 0
procedure port_reset(d: dsp_t);
begin
  while down_q[d].len > 0 do
    if down_q[d].slot[0] = IT_DATA then
      down_done := down_done + 1;
    endif;
    fc_pending[0] := true;
    pop(down_q[d]);
  endwhile;
  push(up_q[d], (must_answer[d] & !answered[d] ? IT_MARKER_ANSWERS : IT_MARKER));
  markers[d] := markers[d] + 1;
  fc_pending[d] := false;
  holdoff[d] := false;
end;

-- PORT MACHINE
procedure step(p: port_t; expired: boolean);
var
  l1_due: boolean;
  wakes: boolean;
  back_in_l0: boolean;
  was_holdoff: boolean;
  ans: answer_t;
begin
  ans := answer[p];
  answer[p] := ANS_NONE;
  was_holdoff := holdoff[p];
  holdoff[p] := false;

  if p != 0 & link[p] = LK_DOWN then
    assert ans = ANS_NONE "answer from a link that is down";
    if pm[p] != ST_DOWN then
      port_reset(p);
    endif;
    pm[p] := ST_DOWN;
    return;
  endif;

  if ans != ANS_NONE then
    assert pm[p] = ST_L1_REQ "answer without a request";
  endif;

  if p = 0 then
    l1_due := expired & switch_idle() & dsp_all_asleep() & !was_holdoff;
    wakes := wake(p) | ((pm[p] = ST_L1_REQ | pm[p] = ST_L1) & !dsp_all_asleep());
  else
    l1_due := expired & !busy_l1(p) & !was_holdoff;
    wakes := wake(p);
  endif;
  -- After an accept the link shows L0 until it has entered the low state,
  -- which must not be taken for the end of an exit.
  back_in_l0 := link[p] = LK_L0 & !settling[p];

  switch pm[p]
  case ST_DOWN:
    pm[p] := ST_L0;
  case ST_L0:
    if link[p] = LK_L1 & wakes then
      pm[p] := ST_EXIT;
    elsif link[p] = LK_L0 & l1_due then
      pm[p] := ST_L1_REQ;
    endif;
  case ST_L1_REQ:
    if ans = ANS_ACCEPT then
      pm[p] := ST_L1;
    elsif ans = ANS_REFUSE then
      pm[p] := ST_L0;
      holdoff[p] := true;
    endif;
  case ST_L1:
    if wakes then
      pm[p] := ST_EXIT;
    elsif back_in_l0 then
      pm[p] := ST_L0;
    endif;
  case ST_EXIT:
    if back_in_l0 then
      pm[p] := ST_L0;
    endif;
  endswitch;
end;

-- START
startstate
begin
  for p: port_t do
    pm[p] := (p = 0 ? ST_L0 : ST_DOWN);
    holdoff[p] := false;
    fc_pending[p] := false;
    link[p] := (p = 0 ? LK_L0 : LK_DOWN);
    settling[p] := false;
    answer[p] := ANS_NONE;
    age[p] := 0;
  endfor;
  for d: dsp_t do
    down_q[d].len := 0;
    undefine down_q[d].slot;
    up_q[d].len := 0;
    undefine up_q[d].slot;
    owes[d] := false;
    markers[d] := 0;
    stale[d] := 0;
    dev_owes[d] := false;
    must_answer[d] := false;
    answered[d] := false;
    dev_answered[d] := false;
  endfor;
  round_open := false;
  ack_pending := false;
  root_tlps := 0;
  dev_pmes := 0;
  turn_offs := 0;
  acks_seen := 0;
  link_downs := 0;
  down_sent := 0;
  down_done := 0;
  up_done := 0;
end;

-- CLOCK
-- The upstream timer may be found expired at any clock. The downstream timers
-- expire at the first idle clock, and a refusal holds them one clock more.
ruleset t0: boolean do
  rule "clock"
    true
  ==>
  var
    exp: array [port_t] of boolean;
    need_exit: boolean;
    was_up: pm_t;
  begin
    exp[0] := t0;
    exp[1] := true;
    exp[2] := true;

    -- Exit bound, from the state before the edge
    for p: port_t do
      need_exit := link[p] = LK_L1 & pm[p] != ST_EXIT &
          (wake(p) | (p = 0 & link[p] = LK_L1 & !dsp_all_asleep()));
      if need_exit then
        assert age[p] < EXIT_BOUND "sleeping port holds work past the exit bound";
        age[p] := age[p] + 1;
      else
        age[p] := 0;
      endif;
    endfor;

    -- The DLL takes a pending credit update in any cycle its link is in L0
    for p: port_t do
      if link[p] = LK_L0 & !settling[p] then
        fc_pending[p] := false;
      endif;
    endfor;

    was_up := pm[0];
    for p: port_t do
      step(p, exp[p]);
    endfor;

    if was_up != ST_L1_REQ & pm[0] = ST_L1_REQ then
      for d: dsp_t do
        assert link[d] = LK_DOWN | (link[d] = LK_L1 & !settling[d])
            "upstream L1 requested while a downstream link is awake";
        assert down_q[d].len = 0 & up_q[d].len = 0 & !fc_pending[d]
            "upstream L1 requested with a TLP or update pending";
      endfor;
      assert !ack_pending & !fc_pending[0] "upstream L1 requested with a message pending";
    endif;
  end;
endruleset;

-- LINK PARTNERS
ruleset p: port_t do
  rule "partner accepts"
    pm[p] = ST_L1_REQ & answer[p] = ANS_NONE & link[p] = LK_L0 & !settling[p]
  ==>
  begin
    answer[p] := ANS_ACCEPT;
    settling[p] := true;
  end;

  rule "partner refuses"
    pm[p] = ST_L1_REQ & answer[p] = ANS_NONE & link[p] = LK_L0 & !settling[p]
  ==>
  begin
    answer[p] := ANS_REFUSE;
  end;

  rule "link enters L1"
    settling[p]
  ==>
  begin
    link[p] := LK_L1;
    settling[p] := false;
  end;

  -- On pm_exit, or because the partner has traffic of its own
  rule "link exits"
    link[p] = LK_L1
  ==>
  begin
    link[p] := LK_L0;
  end;

endruleset;

ruleset d: dsp_t do
  rule "link down"
    link[d] != LK_DOWN & link_downs < LINK_DOWNS
  ==>
  begin
    link[d] := LK_DOWN;
    settling[d] := false;
    answer[d] := ANS_NONE;
    dev_owes[d] := false;
    dev_answered[d] := true;
    link_downs := link_downs + 1;
  end;

  rule "link up"
    link[d] = LK_DOWN & pm[d] = ST_DOWN
  ==>
  begin
    link[d] := LK_L0;
  end;
endruleset;

-- ROOT
-- The model is the same with ports 1 and 2 swapped, so the root's TLPs go to
-- port 1 only.
rule "root sends a TLP"
  root_tlps < ROOT_TLPS & link[0] = LK_L0 & !settling[0] &
  (!live(1) | down_q[1].len < QDEPTH)
==>
begin
  root_tlps := root_tlps + 1;
  down_sent := down_sent + 1;
  if live(1) then
    push(down_q[1], IT_DATA);
  else
    down_done := down_done + 1;
    fc_pending[0] := true;
  endif;
end;

-- The root sends PME_Turn_Off after its other TLPs, and only once the
-- previous one was answered.
rule "root sends PME_Turn_Off"
  turn_offs < TURN_OFFS & acks_seen = turn_offs & root_tlps = ROOT_TLPS &
  link[0] = LK_L0 & !settling[0] &
  forall d: dsp_t do !live(d) | down_q[d].len < QDEPTH endforall
==>
begin
  turn_offs := turn_offs + 1;
  for d: dsp_t do
    must_answer[d] := live(d);
    answered[d] := false;
    dev_answered[d] := !live(d);
    if live(d) then
      push(down_q[d], IT_TURN_OFF);
      owes[d] := true;
      stale[d] := markers[d];
    endif;
  endfor;
  if exists d: dsp_t do live(d) endexists then
    round_open := true;
  else
    ack_pending := true;
  endif;
end;

-- DEVICES
-- A device sends only with credits, which leave room for the markers of
-- the link failures still to come.
ruleset d: dsp_t do
  rule "device sends PM_PME"
    dev_pmes < DEV_PMES & link[d] = LK_L0 & !settling[d] & live(d) &
    up_q[d].len + LINK_DOWNS - link_downs < QDEPTH
  ==>
  begin
    dev_pmes := dev_pmes + 1;
    push(up_q[d], (dev_answered[d] ? IT_PM_PME : IT_PM_PME_EARLY));
  end;

  rule "device sends PME_TO_Ack"
    dev_owes[d] & link[d] = LK_L0 & !settling[d] & live(d) &
    up_q[d].len + LINK_DOWNS - link_downs < QDEPTH
  ==>
  begin
    dev_owes[d] := false;
    dev_answered[d] := true;
    push(up_q[d], IT_ACK);
  end;
endruleset;

-- EGRESS STREAMS
-- An egress starts nothing while its port machine or its link is out of L0.
ruleset d: dsp_t do
  rule "egress d sends"
    down_q[d].len > 0 & pm[d] = ST_L0 & link[d] = LK_L0
  ==>
  begin
    if down_q[d].slot[0] = IT_DATA then
      down_done := down_done + 1;
    else
      dev_owes[d] := true;
    endif;
    fc_pending[0] := true;
    pop(down_q[d]);
  end;

  rule "egress 0 takes from port d"
    up_q[d].len > 0 & pm[0] = ST_L0 & link[0] = LK_L0
  ==>
  var e: item_t;
  begin
    e := up_q[d].slot[0];
    pop(up_q[d]);
    switch e
    case IT_PM_PME, IT_PM_PME_EARLY:
      up_done := up_done + 1;
      fc_pending[d] := true;
    case IT_ACK, IT_MARKER, IT_MARKER_ANSWERS:
      consume(d, e);
    else
      error "unexpected TLP toward port 0";
    endswitch;
  end;
endruleset;

rule "egress 0 sends PME_TO_Ack"
  ack_pending & pm[0] = ST_L0 & link[0] = LK_L0
==>
begin
  assert acks_seen < turn_offs "PME_TO_Ack without PME_Turn_Off";
  for d: dsp_t do
    if must_answer[d] then
      assert !early_pme(up_q[d]) "PME_TO_Ack passed a PM_PME of an owing port";
    endif;
  endfor;
  acks_seen := acks_seen + 1;
  ack_pending := false;
end;

-- PROPERTIES
invariant "nothing lost toward the downstream ports"
  down_sent = down_done + count_in(down_q[1], IT_DATA, IT_DATA) +
      count_in(down_q[2], IT_DATA, IT_DATA);

invariant "nothing lost toward port 0"
  dev_pmes = up_done + count_in(up_q[1], IT_PM_PME, IT_PM_PME_EARLY) +
      count_in(up_q[2], IT_PM_PME, IT_PM_PME_EARLY);

invariant "at most one PME_TO_Ack per PME_Turn_Off"
  acks_seen + (ack_pending ? 1 : 0) <= turn_offs;

invariant "an open round owes an answer"
  round_open -> exists d: dsp_t do owes[d] endexists;

liveness "every TLP and message drains"
  forall d: dsp_t do down_q[d].len = 0 & up_q[d].len = 0 & !dev_owes[d] endforall &
  !ack_pending & !round_open & acks_seen = turn_offs;

liveness "the whole switch can reach L1"
  link[0] = LK_L1 & forall p: port_t do !fc_pending[p] endforall &
  forall d: dsp_t do down_q[d].len = 0 & up_q[d].len = 0 endforall;
