-- Link power coordination of the upstream port and two downstream ports, at
-- the level of handshake messages and queued TLPs. The rule "clock" is one
-- switch cycle, in which every port machine steps as the RTL does, with L0s
-- left out. Link partners, the root, the devices and the egress streams act
-- between clocks, so every order of their events within a cycle is explored.
-- A message that its receiver does not expect in its state is an error. A
-- run ends when the budgets below are spent, so deadlock detection is off and
-- progress is checked by the liveness properties at the end. The downstream
-- ports are a scalarset, so a state is explored once up to their exchange.

const
  NDSP: 2;           -- downstream ports
  QDEPTH: 3;         -- entries of one queue
  EXIT_BOUND: 2;     -- clocks a sleeping port may hold work before pm_exit
  ROOT_TLPS: 1;      -- TLPs the root sends to downstream ports, before PME_Turn_Off
  DEV_PMES: 1;       -- PM_PME messages, the devices' only TLPs toward port 0
  TURN_OFFS: 1;      -- PME_Turn_Off messages the root sends
  LINK_DOWNS: 1;     -- downstream link failures

type
  dsp_t: scalarset(NDSP);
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

  port_t: record
    pm: pm_t;
    holdoff: boolean;                       -- refusal hysteresis
    fc_pending: boolean;                    -- credit update owed to the partner
    link: link_t;
    settling: boolean;                      -- accepted, link still in L0
    answer: answer_t;
    age: age_t;                             -- clocks asleep with work, checked
  end;

var
  -- ports, with their partners
  usp: port_t;
  dsp: array [dsp_t] of port_t;

  -- switch
  down_q: array [dsp_t] of queue_t;         -- port 0 to port d
  up_q: array [dsp_t] of queue_t;           -- port d to port 0
  owes: array [dsp_t] of boolean;
  markers: array [dsp_t] of mark_t;         -- reset markers linked, not consumed
  stale: array [dsp_t] of mark_t;           -- of those, linked before the port owed
  round_open: boolean;
  ack_pending: boolean;                     -- PME_TO_Ack at the internal source

  -- devices
  dev_owes: array [dsp_t] of boolean;       -- device got PME_Turn_Off

  -- budgets
  root_tlps: 0..ROOT_TLPS;
  dev_pmes: 0..DEV_PMES;
  turn_offs: 0..TURN_OFFS;
  acks_seen: 0..TURN_OFFS;
  link_downs: 0..LINK_DOWNS;

  -- checks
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
  return dsp[d].link != LK_DOWN & dsp[d].pm != ST_DOWN;
end;

function queued_up(): boolean;
begin
  return exists d: dsp_t do up_q[d].len > 0 endexists | ack_pending;
end;

-- The ingress buffer of a port holds TLPs it received
function holds_up(): boolean;
begin
  return exists d: dsp_t do down_q[d].len > 0 endexists;
end;

function busy_up(): boolean;
begin
  return queued_up() | usp.fc_pending | holds_up();
end;

function busy_down(d: dsp_t): boolean;
begin
  return down_q[d].len > 0 | dsp[d].fc_pending | up_q[d].len > 0;
end;

-- A port whose link went down is busy until its reset has linked its marker.
function switch_idle(): boolean;
begin
  return !busy_up() & forall d: dsp_t do !busy_down(d) endforall &
      forall d: dsp_t do dsp[d].link != LK_DOWN | dsp[d].pm = ST_DOWN endforall;
end;

function asleep(d: dsp_t): boolean;
begin
  return dsp[d].pm = ST_L1 & dsp[d].link = LK_L1;
end;

-- A port counts as down only while its link is down, not while the switch
-- still holds it in reset after the link came up.
function dsp_all_asleep(): boolean;
begin
  return forall d: dsp_t do asleep(d) | dsp[d].link = LK_DOWN endforall;
end;

function wake_up(): boolean;
begin
  return queued_up() | usp.fc_pending |
      ((usp.pm = ST_L1_REQ | usp.pm = ST_L1) & !dsp_all_asleep());
end;

function wake_down(d: dsp_t): boolean;
begin
  return down_q[d].len > 0 | dsp[d].fc_pending;
end;

-- PME_TO_ACK COLLECTION
-- Once a check can no longer read a tag, it is set to one value, so that
-- states differing only there are explored once.
procedure retag(var q: queue_t; old_tag: item_t; new_tag: item_t);
begin
  for i: qidx_t do
    if i < q.len then
      if q.slot[i] = old_tag then
        q.slot[i] := new_tag;
      endif;
    endif;
  endfor;
end;

procedure close_round();
begin
  if round_open & forall d: dsp_t do !owes[d] endforall then
    for d: dsp_t do
      if must_answer[d] then
        assert answered[d] "PME_TO_Ack collected before an owed port answered";
      endif;
      answered[d] := false;
      retag(up_q[d], IT_MARKER_ANSWERS, IT_MARKER);
    endfor;
    round_open := false;
    ack_pending := true;
  endif;
end;

procedure consume(d: dsp_t; e: item_t);
begin
  if e = IT_ACK then
    if must_answer[d] & round_open then
      answered[d] := true;
    endif;
    owes[d] := false;
    dsp[d].fc_pending := true;
  else
    markers[d] := markers[d] - 1;
    if e = IT_MARKER_ANSWERS & round_open then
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
    usp.fc_pending := true;
    pop(down_q[d]);
  endwhile;
  push(up_q[d], (round_open & must_answer[d] & !answered[d] ? IT_MARKER_ANSWERS : IT_MARKER));
  markers[d] := markers[d] + 1;
  dsp[d].fc_pending := false;
  dsp[d].holdoff := false;
end;

-- PORT MACHINE
procedure advance(var s: port_t; l1_due: boolean; wakes: boolean; ans: answer_t);
var
  back_in_l0: boolean;
begin
  if ans != ANS_NONE then
    assert s.pm = ST_L1_REQ "answer without a request";
  endif;

  -- After an accept the link may show L0 until it has entered the low
  -- state, which must not be taken for the end of an exit.
  back_in_l0 := s.link = LK_L0 & !s.settling;

  switch s.pm
  case ST_DOWN:
    s.pm := ST_L0;
  case ST_L0:
    if s.link = LK_L1 & wakes then
      s.pm := ST_EXIT;
    elsif s.link = LK_L0 & l1_due then
      s.pm := ST_L1_REQ;
    endif;
  case ST_L1_REQ:
    if ans = ANS_ACCEPT then
      s.pm := ST_L1;
    elsif ans = ANS_REFUSE then
      s.pm := ST_L0;
      s.holdoff := true;
    endif;
  case ST_L1:
    if wakes then
      s.pm := ST_EXIT;
    elsif back_in_l0 then
      s.pm := ST_L0;
    endif;
  case ST_EXIT:
    if back_in_l0 then
      s.pm := ST_L0;
    endif;
  endswitch;
end;

procedure step_up(expired: boolean);
var
  ans: answer_t;
  was_holdoff: boolean;
begin
  ans := usp.answer;
  usp.answer := ANS_NONE;
  was_holdoff := usp.holdoff;
  usp.holdoff := false;
  advance(usp, expired & switch_idle() & dsp_all_asleep() & !was_holdoff, wake_up(), ans);
end;

procedure step_down(d: dsp_t);
var
  ans: answer_t;
  was_holdoff: boolean;
begin
  ans := dsp[d].answer;
  dsp[d].answer := ANS_NONE;
  was_holdoff := dsp[d].holdoff;
  dsp[d].holdoff := false;

  if dsp[d].link = LK_DOWN then
    assert ans = ANS_NONE "answer from a link that is down";
    if dsp[d].pm != ST_DOWN then
      port_reset(d);
    endif;
    dsp[d].pm := ST_DOWN;
  else
    advance(dsp[d], !busy_down(d) & !was_holdoff, wake_down(d), ans);
  endif;
end;

-- START
startstate
begin
  usp.pm := ST_L0;
  usp.holdoff := false;
  usp.fc_pending := false;
  usp.link := LK_L0;
  usp.settling := false;
  usp.answer := ANS_NONE;
  usp.age := 0;
  for d: dsp_t do
    dsp[d].pm := ST_DOWN;
    dsp[d].holdoff := false;
    dsp[d].fc_pending := false;
    dsp[d].link := LK_DOWN;
    dsp[d].settling := false;
    dsp[d].answer := ANS_NONE;
    dsp[d].age := 0;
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
procedure exit_bound(var s: port_t; work: boolean);
begin
  if s.link = LK_L1 & s.pm != ST_EXIT & work then
    assert s.age < EXIT_BOUND "sleeping port holds work past the exit bound";
    s.age := s.age + 1;
  else
    s.age := 0;
  endif;
end;

-- The DLL takes a pending credit update in any cycle its link is in L0
procedure send_update(var s: port_t);
begin
  if s.link = LK_L0 & !s.settling then
    s.fc_pending := false;
  endif;
end;

ruleset upstream_expired: boolean do
  rule "clock"
    true
  ==>
  var
    was_up: pm_t;
  begin
    -- Exit bound, from the state before the edge
    exit_bound(usp, queued_up() | usp.fc_pending | !dsp_all_asleep());
    for d: dsp_t do
      exit_bound(dsp[d], wake_down(d));
    endfor;

    send_update(usp);
    for d: dsp_t do
      send_update(dsp[d]);
    endfor;

    -- Port 0 steps on the downstream state before the edge
    was_up := usp.pm;
    step_up(upstream_expired);
    for d: dsp_t do
      step_down(d);
    endfor;

    if was_up != ST_L1_REQ & usp.pm = ST_L1_REQ then
      for d: dsp_t do
        assert dsp[d].link = LK_DOWN | (dsp[d].link = LK_L1 & !dsp[d].settling)
            "upstream L1 requested while a downstream link is awake";
        assert down_q[d].len = 0 & up_q[d].len = 0 & !dsp[d].fc_pending
            "upstream L1 requested with a TLP or update pending";
      endfor;
      assert !ack_pending & !usp.fc_pending "upstream L1 requested with a message pending";
    endif;
  end;
endruleset;

-- LINK PARTNERS
procedure partner_accepts(var s: port_t);
begin
  s.answer := ANS_ACCEPT;
  s.settling := true;
end;

procedure link_enters_l1(var s: port_t);
begin
  s.link := LK_L1;
  s.settling := false;
end;

function may_answer(s: port_t): boolean;
begin
  return s.pm = ST_L1_REQ & s.answer = ANS_NONE & s.link = LK_L0 & !s.settling;
end;

rule "partner of port 0 accepts"
  may_answer(usp)
==>
begin
  partner_accepts(usp);
end;

rule "partner of port 0 refuses"
  may_answer(usp)
==>
begin
  usp.answer := ANS_REFUSE;
end;

rule "link of port 0 enters L1"
  usp.settling
==>
begin
  link_enters_l1(usp);
end;

-- On pm_exit, or because the partner has traffic of its own
rule "link of port 0 exits"
  usp.link = LK_L1
==>
begin
  usp.link := LK_L0;
end;

ruleset d: dsp_t do
  rule "partner accepts"
    may_answer(dsp[d])
  ==>
  begin
    partner_accepts(dsp[d]);
  end;

  rule "partner refuses"
    may_answer(dsp[d])
  ==>
  begin
    dsp[d].answer := ANS_REFUSE;
  end;

  rule "link enters L1"
    dsp[d].settling
  ==>
  begin
    link_enters_l1(dsp[d]);
  end;

  rule "link exits"
    dsp[d].link = LK_L1
  ==>
  begin
    dsp[d].link := LK_L0;
  end;
endruleset;

ruleset d: dsp_t do
  rule "link down"
    dsp[d].link != LK_DOWN & link_downs < LINK_DOWNS
  ==>
  begin
    dsp[d].link := LK_DOWN;
    dsp[d].settling := false;
    dsp[d].answer := ANS_NONE;
    dev_owes[d] := false;
    dev_answered[d] := true;
    link_downs := link_downs + 1;
  end;

  rule "link up"
    dsp[d].link = LK_DOWN & dsp[d].pm = ST_DOWN
  ==>
  begin
    dsp[d].link := LK_L0;
  end;
endruleset;

-- ROOT
ruleset d: dsp_t do
  rule "root sends a TLP"
    root_tlps < ROOT_TLPS & usp.link = LK_L0 & !usp.settling &
    (!live(d) | down_q[d].len < QDEPTH)
  ==>
  begin
    root_tlps := root_tlps + 1;
    down_sent := down_sent + 1;
    if live(d) then
      push(down_q[d], IT_DATA);
    else
      down_done := down_done + 1;
      usp.fc_pending := true;
    endif;
  end;
endruleset;

-- The root sends PME_Turn_Off after its other TLPs, and only once the
-- previous one was answered.
rule "root sends PME_Turn_Off"
  turn_offs < TURN_OFFS & acks_seen = turn_offs & root_tlps = ROOT_TLPS &
  usp.link = LK_L0 & !usp.settling &
  forall d: dsp_t do !live(d) | down_q[d].len < QDEPTH endforall
==>
begin
  turn_offs := turn_offs + 1;
  for d: dsp_t do
    must_answer[d] := live(d);
    answered[d] := false;
    dev_answered[d] := !live(d) | dev_pmes = DEV_PMES;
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
    dev_pmes < DEV_PMES & dsp[d].link = LK_L0 & !dsp[d].settling & live(d) &
    up_q[d].len + LINK_DOWNS - link_downs < QDEPTH
  ==>
  begin
    dev_pmes := dev_pmes + 1;
    push(up_q[d], (dev_answered[d] ? IT_PM_PME : IT_PM_PME_EARLY));
    if dev_pmes = DEV_PMES then
      for e: dsp_t do
        dev_answered[e] := true;
      endfor;
    endif;
  end;

  rule "device sends PME_TO_Ack"
    dev_owes[d] & dsp[d].link = LK_L0 & !dsp[d].settling & live(d) &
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
    down_q[d].len > 0 & dsp[d].pm = ST_L0 & dsp[d].link = LK_L0
  ==>
  begin
    if down_q[d].slot[0] = IT_DATA then
      down_done := down_done + 1;
    else
      dev_owes[d] := true;
    endif;
    usp.fc_pending := true;
    pop(down_q[d]);
  end;

  rule "egress 0 takes from port d"
    up_q[d].len > 0 & usp.pm = ST_L0 & usp.link = LK_L0
  ==>
  var e: item_t;
  begin
    e := up_q[d].slot[0];
    pop(up_q[d]);
    switch e
    case IT_PM_PME, IT_PM_PME_EARLY:
      up_done := up_done + 1;
      dsp[d].fc_pending := true;
    case IT_ACK, IT_MARKER, IT_MARKER_ANSWERS:
      consume(d, e);
    else
      error "unexpected TLP toward port 0";
    endswitch;
  end;
endruleset;

rule "egress 0 sends PME_TO_Ack"
  ack_pending & usp.pm = ST_L0 & usp.link = LK_L0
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
  if acks_seen = TURN_OFFS then
    for d: dsp_t do
      must_answer[d] := false;
      dev_answered[d] := true;
      retag(up_q[d], IT_PM_PME_EARLY, IT_PM_PME);
    endfor;
  endif;
end;

-- PROPERTIES
function data_queued(): 0..NDSP * QDEPTH;
var n: 0..NDSP * QDEPTH;
begin
  n := 0;
  for d: dsp_t do
    n := n + count_in(down_q[d], IT_DATA, IT_DATA);
  endfor;
  return n;
end;

function pmes_queued(): 0..NDSP * QDEPTH;
var n: 0..NDSP * QDEPTH;
begin
  n := 0;
  for d: dsp_t do
    n := n + count_in(up_q[d], IT_PM_PME, IT_PM_PME_EARLY);
  endfor;
  return n;
end;

invariant "nothing lost toward the downstream ports"
  down_sent = down_done + data_queued();

invariant "nothing lost toward port 0"
  dev_pmes = up_done + pmes_queued();

invariant "at most one PME_TO_Ack per PME_Turn_Off"
  acks_seen + (ack_pending ? 1 : 0) <= turn_offs;

invariant "an open round owes an answer"
  round_open -> exists d: dsp_t do owes[d] endexists;

liveness "every TLP and message drains"
  forall d: dsp_t do down_q[d].len = 0 & up_q[d].len = 0 & !dev_owes[d] endforall &
  !ack_pending & !round_open & acks_seen = turn_offs;

liveness "the whole switch can reach L1"
  usp.link = LK_L1 & !usp.fc_pending & forall d: dsp_t do !dsp[d].fc_pending endforall &
  forall d: dsp_t do down_q[d].len = 0 & up_q[d].len = 0 endforall;
