-- One source's queues at one egress, cycle by cycle: head registers, a
-- next-pointer store with a one-cycle read, links and pops in the same cycle,
-- and the posted stamp that gates the non-posted head. A run ends when every
-- TLP has left, so the checker runs with deadlock detection off and progress
-- is an invariant instead.

const
  NENT: 4;       -- header entries of the source
  NTLP: 6;       -- TLPs linked in one run

type
  cls_t: enum { P, NP };
  ent_t: 0..NENT-1;
  cnt_t: 0..NTLP;
  len_t: 0..NENT;

var
  -- source side
  linked: cnt_t;
  busy: array [ent_t] of boolean;       -- entry holds a queued TLP
  seq: array [ent_t] of cnt_t;          -- link order, for the checks
  -- order unit state
  next_ent: array [ent_t] of ent_t;     -- next-pointer store
  stamp: array [ent_t] of cnt_t;        -- stored with the entry
  head_valid: array [cls_t] of boolean;
  head: array [cls_t] of ent_t;
  head_stamp: array [cls_t] of cnt_t;
  eligible: array [cls_t] of boolean;
  tail: array [cls_t] of ent_t;
  count: array [cls_t] of len_t;
  read_pending: array [cls_t] of boolean;   -- next-pointer read in flight
  read_data: array [cls_t] of ent_t;
  p_linked: cnt_t;
  p_popped: cnt_t;
  -- checks
  popped: array [cls_t] of cnt_t;
  last_seq: array [cls_t] of cnt_t;
  any_popped: array [cls_t] of boolean;
  wait_cycles: array [cls_t] of 0..2;
  stale_cycles: 0..2;                   -- non-posted head held back with no reason

function free_entry(): ent_t;
begin
  for e: ent_t do
    if !busy[e] then
      return e;
    endif;
  endfor;
  return 0;
end;

function has_free(): boolean;
begin
  for e: ent_t do
    if !busy[e] then
      return true;
    endif;
  endfor;
  return false;
end;

-- One clock edge. do_link adds a TLP of class link_cls, pop[c] pops the head.
procedure clock(do_link: boolean; link_cls: cls_t; pop_p: boolean; pop_np: boolean);
var
  e: ent_t;
  popping: boolean;
  new_head_valid: array [cls_t] of boolean;
  new_head: array [cls_t] of ent_t;
  new_count: array [cls_t] of len_t;
  new_p_popped: cnt_t;
  new_p_linked: cnt_t;
begin
  new_p_popped := p_popped;
  new_p_linked := p_linked;
  if pop_p then
    new_p_popped := p_popped + 1;
  endif;

  for c: cls_t do
    new_head_valid[c] := head_valid[c];
    if head_valid[c] then
      new_head[c] := head[c];
    else
      undefine new_head[c];
    endif;
    new_count[c] := count[c];
  endfor;

  -- Pop: the head register empties and the successor is read
  for c: cls_t do
    popping := (c = P & pop_p) | (c = NP & pop_np);
    if popping then
      assert head_valid[c] "pop of an empty head";
      assert c = P | eligible[c] "pop of an ineligible head";
      if any_popped[c] then
        assert seq[head[c]] > last_seq[c] "order within a class";
      endif;
      last_seq[c] := seq[head[c]];
      any_popped[c] := true;
      popped[c] := popped[c] + 1;
      busy[head[c]] := false;
      undefine seq[head[c]];
      new_head_valid[c] := false;
      new_count[c] := count[c] - 1;
      if count[c] > 1 then
        read_pending[c] := true;
        read_data[c] := next_ent[head[c]];
      endif;
    elsif read_pending[c] then
      read_pending[c] := false;
      new_head_valid[c] := true;
      new_head[c] := read_data[c];
      undefine read_data[c];
    endif;
  endfor;

  -- Link: empty list loads the head, otherwise the tail's pointer is written
  if do_link then
    e := free_entry();
    busy[e] := true;
    seq[e] := linked;
    linked := linked + 1;
    if link_cls = P then
      stamp[e] := 0;
      new_p_linked := p_linked + 1;
    else
      stamp[e] := p_linked;
    endif;
    if new_count[link_cls] = 0 & !read_pending[link_cls] then
      new_head_valid[link_cls] := true;
      new_head[link_cls] := e;
    else
      next_ent[tail[link_cls]] := e;
    endif;
    tail[link_cls] := e;
    new_count[link_cls] := new_count[link_cls] + 1;
  endif;

  -- Eligibility of the next head from the next counters
  for c: cls_t do
    head_valid[c] := new_head_valid[c];
    count[c] := new_count[c];
    if new_head_valid[c] then
      head[c] := new_head[c];
      head_stamp[c] := stamp[new_head[c]];
      eligible[c] := c = P | new_p_popped >= stamp[new_head[c]];
    else
      undefine head[c];
      undefine head_stamp[c];
      eligible[c] := false;
    endif;
    if count[c] > 0 & !head_valid[c] then
      wait_cycles[c] := wait_cycles[c] + 1;
    else
      wait_cycles[c] := 0;
    endif;
  endfor;
  p_popped := new_p_popped;
  p_linked := new_p_linked;
  if head_valid[NP] & !eligible[NP] & p_popped >= head_stamp[NP] then
    stale_cycles := stale_cycles + 1;
  else
    stale_cycles := 0;
  endif;
end;

startstate
begin
  linked := 0;
  for e: ent_t do
    busy[e] := false;
    undefine seq[e];
    undefine next_ent[e];
    undefine stamp[e];
  endfor;
  for c: cls_t do
    head_valid[c] := false;
    undefine head[c];
    undefine head_stamp[c];
    eligible[c] := false;
    undefine tail[c];
    count[c] := 0;
    read_pending[c] := false;
    undefine read_data[c];
    popped[c] := 0;
    undefine last_seq[c];
    any_popped[c] := false;
    wait_cycles[c] := 0;
  endfor;
  p_linked := 0;
  p_popped := 0;
  stale_cycles := 0;
end;

ruleset do_link: boolean; link_cls: cls_t; pop_p: boolean; pop_np: boolean do
  rule "cycle"
    (!do_link | (linked < NTLP & has_free()))
    & (!pop_p | head_valid[P])
    & (!pop_np | (head_valid[NP] & eligible[NP]))
  ==>
  begin
    clock(do_link, link_cls, pop_p, pop_np);
  end;
endruleset;

invariant "head is a queued entry"
  forall c: cls_t do
    head_valid[c] -> busy[head[c]]
  end;

invariant "successor shows one cycle after a pop"
  forall c: cls_t do
    wait_cycles[c] <= 1
  end;

invariant "eligible non-posted head has every earlier posted TLP gone"
  head_valid[NP] & eligible[NP] -> p_popped >= head_stamp[NP];

invariant "non-posted head released within a cycle of its last posted TLP"
  stale_cycles <= 1;

invariant "nothing lost"
  popped[P] + popped[NP] + count[P] + count[NP] = linked;
