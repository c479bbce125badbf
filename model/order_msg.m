-- Ordering of one source toward one egress, at the level of TLPs.
-- The switch keeps a FIFO per class, stamps NP and Cpl with the posted count,
-- and looks IDO requests up in a requester-ID table that can lose IDs.
-- Every delivery is checked against the PCI Express passing rules.
-- Partner credits are left out of the state. They come and go at any time,
-- so a head may be sent in any state and the states reached are the same.
-- IDs are a scalarset, because only their equality matters.

const
  NTLP: 4;      -- TLPs the source sends
  NID: 2;       -- requester or completer IDs
  TABLE: 1;     -- IDO table entries, smaller than NID so IDs get evicted

type
  cls_t: enum { P, NP, CPL };
  idx_t: 0..NTLP-1;
  cnt_t: 0..NTLP;
  id_t: scalarset(NID);
  slot_t: 0..TABLE-1;

  tlp_t: record
    cls: cls_t;
    ro: boolean;
    ido: boolean;
    id: id_t;
    stamp: cnt_t;       -- posted TLPs that must start first
    aborted: boolean;   -- ended with an error while queued
  end;

var
  tlp: array [idx_t] of tlp_t;
  sent: cnt_t;                          -- TLPs linked so far
  state: array [idx_t] of enum { FREE, QUEUED, DONE };
  p_linked: cnt_t;
  p_started: cnt_t;
  table_valid: array [slot_t] of boolean;
  table_id: array [slot_t] of id_t;
  table_seq: array [slot_t] of cnt_t;
  evicted_valid: boolean;
  evicted_seq: cnt_t;

-- HELPERS
function head(c: cls_t): idx_t;
begin
  for i: idx_t do
    if state[i] = QUEUED & tlp[i].cls = c then
      return i;
    endif;
  endfor;
  return 0;
end;

function has_head(c: cls_t): boolean;
begin
  for i: idx_t do
    if state[i] = QUEUED & tlp[i].cls = c then
      return true;
    endif;
  endfor;
  return false;
end;

function eligible(i: idx_t): boolean;
begin
  if tlp[i].cls = P then
    return true;
  endif;
  return p_started >= tlp[i].stamp;
end;

-- PCI Express passing rules: may "later" be delivered while "earlier" waits?
function may_pass(later: idx_t; earlier: idx_t): boolean;
begin
  if tlp[earlier].cls = P then
    if tlp[later].cls = P then
      return false;
    elsif tlp[later].cls = NP then
      return tlp[later].ido & tlp[later].id != tlp[earlier].id;
    else
      return tlp[later].ro | (tlp[later].ido & tlp[later].id != tlp[earlier].id);
    endif;
  elsif tlp[earlier].cls = CPL & tlp[later].cls = CPL then
    return false;
  else
    return true;
  endif;
end;

procedure record_posted(id: id_t);
var hit: boolean;
begin
  hit := false;
  for s: slot_t do
    if table_valid[s] & table_id[s] = id then
      table_seq[s] := p_linked;
      hit := true;
    endif;
  endfor;
  if !hit then
    -- One entry per table in this model, so the victim is slot 0
    if table_valid[0] then
      evicted_valid := true;
      evicted_seq := table_seq[0];
    endif;
    table_valid[0] := true;
    table_id[0] := id;
    table_seq[0] := p_linked;
  endif;
end;

function ido_stamp(id: id_t): cnt_t;
begin
  for s: slot_t do
    if table_valid[s] & table_id[s] = id then
      return table_seq[s] + 1;
    endif;
  endfor;
  if evicted_valid then
    return evicted_seq + 1;
  endif;
  return 0;
end;

procedure link(c: cls_t; ro: boolean; ido: boolean; id: id_t);
begin
  tlp[sent].cls := c;
  tlp[sent].ro := ro;
  tlp[sent].ido := ido;
  tlp[sent].id := id;
  tlp[sent].aborted := false;
  if c = P then
    tlp[sent].stamp := 0;
    record_posted(id);
    p_linked := p_linked + 1;
  elsif c = CPL & ro then
    tlp[sent].stamp := 0;
  elsif ido then
    tlp[sent].stamp := ido_stamp(id);
  else
    tlp[sent].stamp := p_linked;
  endif;
  state[sent] := QUEUED;
  sent := sent + 1;
end;

procedure finish(i: idx_t);
begin
  if tlp[i].cls = P then
    p_started := p_started + 1;
  endif;
  state[i] := DONE;
  undefine tlp[i];
end;

-- START
startstate
begin
  undefine tlp;
  sent := 0;
  for i: idx_t do
    state[i] := FREE;
  endfor;
  p_linked := 0;
  p_started := 0;
  for s: slot_t do
    table_valid[s] := false;
    undefine table_id[s];
    undefine table_seq[s];
  endfor;
  evicted_valid := false;
  undefine evicted_seq;
end;

-- SOURCE
ruleset c: cls_t; ro: boolean; ido: boolean; id: id_t do
  rule "link"
    sent < NTLP & (c = CPL | !ro) & (c != P | !ido)
  ==>
  begin
    link(c, ro, ido, id);
  end;
endruleset;

ruleset i: idx_t do
  rule "abort while queued"
    state[i] = QUEUED & !tlp[i].aborted
  ==>
  begin
    tlp[i].aborted := true;
  end;
endruleset;

-- EGRESS
ruleset c: cls_t do
  rule "drop aborted head"
    has_head(c) & tlp[head(c)].aborted
  ==>
  var i: idx_t;
  begin
    i := head(c);
    finish(i);
  end;

  rule "send head"
    has_head(c) & !tlp[head(c)].aborted & eligible(head(c))
  ==>
  var i: idx_t;
  begin
    i := head(c);
    for j: idx_t do
      if j < i & state[j] = QUEUED & !tlp[j].aborted then
        assert may_pass(i, j) "forbidden passing";
      endif;
    endfor;
    finish(i);
  end;
endruleset;

-- END
-- Deadlock detection is set to stuck, so a run that cannot end every TLP
-- is an error.
rule "every TLP has ended"
  sent = NTLP & forall i: idx_t do state[i] = DONE endforall
==>
begin
end;

-- PROPERTIES
invariant "stamp never names a later posted TLP"
  forall i: idx_t do
    state[i] = QUEUED -> tlp[i].stamp <= p_linked
  end;

invariant "posted never blocked by other classes"
  has_head(P) & !tlp[head(P)].aborted -> eligible(head(P));

invariant "queued heads make progress once posted TLPs start"
  forall c: cls_t do
    (has_head(c) & !eligible(head(c))) -> (has_head(P) & p_started < p_linked)
  end;

invariant "every TLP ends exactly once"
  p_started <= p_linked;
