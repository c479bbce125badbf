Design review
=============

The plan was reviewed three times by reviewers who had only the requirements
and the plan, and who worked concrete cases through it. The first review
covered the original architecture, the second added cases found by reading
it again, and the third reviewed the revised plan (fixed credits, per-egress
next-pointer stores, deferred error handling). Every fault below was shown
with a failing case. The last column names the test, model run or check that
reaches the failing case, and where a test reaches only part of it, which
part. "No test" and "none yet" mean that no test aims at the case, so none
would fail without the fix, and such rows are known issues.

Tests are top-level tests of ``dv/tests/cases/regression.list`` unless they
name a unit testbench, a Murphi model, an RTL assertion (``a_``) or a cover
window (``c_``). Random tests reach a case only by chance, so a row that names
one alone has no test aimed at it.

Original plan
-------------

==  ==========================================================  ========  ================================================  =========================
#   Failing case                                                Severity  Fix                                               Covered by
==  ==========================================================  ========  ================================================  =========================
1   TLPs to an empty bay queue at a down port forever and use   serious   TLPs for a down or resetting port end at          reset_link_down,
    up the upstream credits                                               ingress, and a down port's egress keeps draining  pme_reset_window (a read
                                                                                                                            for a port that is not
                                                                                                                            live gets UR)
2   PME_Turn_Off overtakes a posted write queued for the same   serious   PME_Turn_Off travels through port 0's posted      pme_join_answer, msg
    port, so the gathered PME_TO_Ack can precede the write                lists like any broadcast                          (writes queued ahead of
                                                                                                                            the copy, which the
                                                                                                                            scoreboard orders)
3   A cut-through TLP that fails on its last beat consumes      serious   a poisoned end refunds the egress credits, and    rx_err (received count),
    partner credits for good and is counted twice at ingress              a discarded copy leaves the received count        ct_err (partner credits
                                                                                                                            after a poisoned end)
4   A discarded write waiting at a blocked egress holds its     serious   linked-list queues over header entries with       fail_np_head, rx_err,
    queue slot, so its replay overflows the queue                         spare entries, aborted heads dropped at once      tb_tls_credit
5   Credits re-advertised after a port reset while old          serious   no InitFC-ready and no receive until every old    tb_tls_credit (no opening
    entries are still buffered overflow the buffer                        entry is released                                 with old entries),
                                                                                                                            reset_source_down
6   Writes left in a sleeping port's buffer leave a credit      serious   L1 needs an empty ingress buffer, and an owed     wake_credit (an update
    update pending that nothing wakes                                     credit update wakes the port                      owed from L0s); no test
                                                                                                                            aims at L1
7   A read behind a stream of writes starves                    serious   class rotation over P, Cpl and NP                 review_read_stream (reads
                                                                                                                            among write streams from
                                                                                                                            port 0 and from two
                                                                                                                            downstream ports)
8   Static credits cover about half of a 1 us round trip        serious   replaced by fixed credits per type sized for a 1  credit_rtt
                                                                          us round trip (Revised buffer)
9   A port reset acts on INTx and PME_TO_Ack at once and lets   serious   a reset marker in the port's posted list          intx_reset, pme_reset
    them pass the port's queued writes                                    applies them in order
10  The downstream writer starves readers of its own buffer     serious   readers have priority at downstream ports,        upstream_rate,
                                                                          with a holding register for the writer            tb_tls_credit
11  The last active port's L1 entry leaves too little of the    serious   the upstream timer runs from switch idle in       up_l1, power (upstream L1
    32-cycle budget                                                       parallel with the downstream timers               at most 32 cycles after
                                                                                                                            idle)
12  Latency budget missed two stages                            minor     recounted at 12 and 14 cycles                     latency
13  Queues sized to credits need 31k to 107k flops              minor     linked lists over header entries                  tb_tls_order
14  The 128-byte build needs more header entries than fixed     minor     header stores sized from the configuration        smoke, enum, random,
    stores hold                                                           struct                                            overflow_p and credit_rtt
                                                                                                                            at n4_mps128
15  A one-word TLP from one queue needs three cycles            minor     next head prefetched                              tb_tls_order (successor
                                                                                                                            at the head the cycle
                                                                                                                            after a pop)
==  ==========================================================  ========  ================================================  =========================

Second reading
--------------

==  ==========================================================  ========  ================================================  =========================
#   Failing case                                                Severity  Fix                                               Covered by
==  ==========================================================  ========  ================================================  =========================
1   An IDO completion waits only for writes of the host's ID    serious   a completion's IDO key is its completer ID,       random tests only (the
    and passes its own device's earlier write                             looked up among the requester IDs of earlier P    scoreboard keys IDO
                                                                                                                            completions by completer
                                                                                                                            ID)
2   Three egresses reading one downstream buffer keep a bank    serious   a word that waited one cycle is written with      tb_tls_credit
    busy, and the holding register is overrun                             priority and the read retries
3   A bit error in a header is logged as malformed, and the     serious   logging, answers and credit return of a dropped   rx_err (replays and
    replay rule conflicts with the credit return                          TLP wait for its last beat, and a TLP with the    credits),
                                                                          RX error flag is discarded silently               review_bad_header_err
                                                                                                                            (malformed headers ending
                                                                                                                            with the flag)
4   Loans stay with an idle type and starve the active one,     serious   loans removed, fixed credits per type             tb_tls_credit (credits
    and credits never return to their advertised values                                                                     back at idle)
5   Slots of Max_Payload_Size leave half the buffer unused for  serious   built later: payload in 64-byte chunks from one   credit_rtt, tb_tls_credit
    128-byte TLPs                                                         free list, sized for the worst mix the credits
                                                                          allow
6   PME_Turn_Off with no live downstream port is never          serious   built later: the switch answers at once when no   pme_none
    acknowledged                                                          port owes an answer
==  ==========================================================  ========  ================================================  =========================

Revised plan
------------

==  ==========================================================  ========  ================================================  =========================
#   Failing case                                                Severity  Fix                                               Covered by
==  ==========================================================  ========  ================================================  =========================
1   A TLP that arrives longer than its header says leaves       serious   the last word of an entry is read only after      tb_tls_credit (long
    clean and is released before its last beat                            the ingress finished it, and words past the       TLPs), ct_err (a beat and
                                                                          length are not written                            two dwords long)
2   Failed copies and digest-carrying atomics take more slots   serious   spare slots, NP data credits equal to NP slots,   tb_tls_credit (out of
    than header credits bound                                             receive stalls when no entry or slot is free      slots and entries),
                                                                                                                            fail_np_head (atomics
                                                                                                                            with digests)
3   A port reset during reception leaves an egress waiting for  serious   the buffer ends the open entry as failed, and     tb_tls_credit (open entry
    the rest of a cut-through TLP                                         complete TLPs drain before the clear              failed at a port reset),
                                                                                                                            reset_rx_drain,
                                                                                                                            review_reset_rx (link down
                                                                                                                            while a TLP is forwarded
                                                                                                                            cut-through)
4   NP requests queued for a port that resets get no            serious   built later: a UR completion for each, relinked   reset_np, reset_cut_np
    completion                                                            into its source's completion list (Port reset
                                                                          answers below)
5   A TLP starts while an L1 request is outstanding and sits    serious   the egress is held from the request until the     l1_race (TLPs sent into
    half sent in L1                                                       answer, and work arriving meanwhile is held       an outstanding L1
                                                                                                                            request), power_refuse
6   An egress lock survives a port reset                        serious   a port reset clears the lock                      locked
7   A TLP behind a configuration write is routed with the old   serious   words behind a configuration request wait ahead   reset_port_pulse (reads
    registers                                                             of the routing stage until the answer             right behind the
                                                                                                                            Secondary Bus Reset
                                                                                                                            writes), pme_reset_race
8   A configuration write that ends with the RX error flag is   serious   configuration requests are issued only for        cfg_rx_err
    applied                                                               requests without the flag
9   Six-bit received data credits lose the credits of long      serious   received credits counted in 9 bits                tb_tls_credit
    malformed TLPs
10  The arbiter picks a source before checking credits, so a    serious   only sources with an eligible head that passes    order_np (one source),
    blocked request of one source holds another's writes                  the credit check compete                          review_np_blocked_peer
                                                                                                                            (another source's writes
                                                                                                                            and completions pass a
                                                                                                                            blocked request)
11  Cut-through from a slower port cannot keep the transmit     serious   the transmit stream may have idle cycles inside   latency, mem_up
    stream unbroken inside a TLP                                          a TLP, as the receive stream may
12  Fixed per-type credits cover about half of a 1 us round     serious   resolved by the revised buffer below, with fixed  credit_rtt (not 64-byte
    trip                                                                  credits sized for 1 us                            completions, Revised
                                                                                                                            buffer row 10)
13  The configuration-write timing rule fails for a downstream  minor     the rule counts from the cycle a TLP's first      cfg_late_beat
    TLP whose second beat comes late                                      256 bits are complete
14  The upstream bridge ID is defined two ways                  minor     one definition, the captured bus and device       enum, cfg
==  ==========================================================  ========  ================================================  =========================

Revised buffer
--------------

The buffer was rebuilt with fixed credits that cover a full 1 us round trip
per type and a payload memory of 64-byte chunks, and that plan was reviewed
again before its RTL was written.

==  ==========================================================  ========  ===============================================  =========================
#   Failing case                                                Severity  Fix                                              Covered by
==  ==========================================================  ========  ===============================================  =========================
1   Four-dword-header writes with a digest (144 and 208 bytes)  serious   bound per class: posted min((D+3H)/4, H x C),    tb_tls_credit (worst,
    take 340 chunks of posted credits against a bound of 312              completion min((D+2H)/4, H x C), non-posted its  rounding and digest
                                                                          data credits, C = MPS/64                         fills)
2   The plan's RAM table holds half of the stated payload       serious   banks sized from the bound of each build, one    tb_tls_credit (fills to
    memory, and the 128-byte build twice what it needs                    word per chunk in each bank                      every credit, leak check)
3   A reader that learns a TLP's row with its header read       serious   the chunk table is in flops and is read on       tb_tls_credit (reads one
    misses chunks allocated later and reads stale indices                 every payload read, after the word is written    word behind the writer)
4   Discarded copies wait in their queues until they reach the  serious   partly: a one-word TLP with the RX error flag    tb_tls_credit (spare
    head, so repeated errors behind a blocked non-posted head             is never linked, and receive stalls safely at    entries and chunks run
    use up the spares and stall posted traffic to other ports             a first word when spares run out. Unlinking an   out, unlink run),
                                                                          unstarted failed tail from its queues was        fail_np_head (ten
                                                                          built later (Unlink of failed TLPs)              discarded copies behind a
                                                                                                                           held read, posted writes
                                                                                                                           pass), fail_len_early
5   A garbled header that later carries the RX error flag is    serious   none needed: a TLP ending with the flag is       tb_tls_credit (random
    logged and returns its credits                                        taken back out of the received count and is      errors on dropped
                                                                          never logged, answered or credited               TLPs), cfg_rx_err
                                                                                                                           (garbled headers), rx_err
6   A port reset in mid-stream leaves the egress's current TLP  serious   none needed: a port reset clears the egress      reset_cut_np (the port
    and its queue held for good                                           FIFO, so the stream ends and releases its        resets with a TLP half
                                                                          entry, and the queues drain                      sent)
7   The last word leaves before its abort is seen, and a TLP    minor     none needed: the last word is read only after    tb_tls_credit (long and
    longer than its Length overruns the chunk row                         the entry is finished, and words past the        short TLPs), ct_err
                                                                          Length or the row are not written
8   Chunks freed after the credits return let a fast partner    minor     credits return one cycle after the chunks, and   tb_tls_credit (fills
    send into an empty free list, and bursts of frees overrun             the free list is a bitmap that takes any number  within credits never
    a one-push free list                                                  of chunks per cycle                              stall, several frees per
                                                                                                                           cycle); the refill of a
                                                                                                                           full buffer as credits
                                                                                                                           return is not aimed at
9   Entry and chunk index widths are not derived from the       minor     widths from the configuration struct, with an    lint of all five builds,
    sizes                                                                 assertion that they fit the package limits       a_sizes_fit in every
                                                                                                                           simulation
10  112 completion header credits cover only 61% of 1 us of     minor     not changed: the specification states the        no test (64-byte
    64-byte completions                                                   limit                                            completions are not
                                                                                                                           measured)
11  A port reset with every header entry in use has no entry    minor     one header entry per downstream port kept for    tb_tls_credit (port
    for its marker                                                        the marker                                       resets with full buffers)
==  ==========================================================  ========  ===============================================  =========================

The queue pipeline model (``make model``) shows one race of its own: a link
into a list whose only entry is popped in the same cycle must load the head
directly. With that bypass removed the model fails its invariants. The unit
testbench of the ordering queues requires that race to be reached.

Port reset answers and PME_TO_Ack collection
--------------------------------------------

Two mechanisms were added after the revised buffer: the UR completions of
non-posted requests dropped by a port reset, built by relinking the request
into its own source's completion list with a proxy release, and the
PME_TO_Ack collection with owes bits, reset markers and stale markers. Both
were reviewed after their RTL had been written, from the requirements and
the design notes alone. The rows below give the fix that was built.
"Model" names a fault run of ``make model`` (``pme_ack_without_`` and the
switch), which restores the old mechanism and must fail. A test marked
"(passed before)" runs the failing case's stimulus but also passed on the
RTL before the fix, so it would not have found the fault.

==  ==========================================================  ========  ====================================================  ==========================
#   Failing case                                                Severity  Fix                                                   Covered by
==  ==========================================================  ========  ====================================================  ==========================
1   A relinked UR that a draining or aborting source egress     serious   none needed in the egress, which already sent every   a_release_pending in
    pops is released on that egress's port, not the owner's,              exit of a relinked head through the proxy release.    every top-level run,
    so the entry leaks and the source port never reopens                  The buffer now asserts that every release comes       reset_peer_sbr (passed
    (B0 Secondary Bus Reset with a peer read queued)                      from an egress in the entry's mask                    before)
2   A request whose source port reset and came back is          serious   entries of a port that predate its last reset are     reset_source_down,
    relinked, and its UR needs a credit the source cannot                 old; an old request gets no UR and is released by     tb_tls_credit (old
    advertise before that entry is freed, so the port                     the dropping egress, and a UR waiting at a source     entries)
    deadlocks (or a stale completion reaches the new device)              that resets is released by proxy
3   A second reset of a port while its stale marker is still    serious   every reset owes its own marker unless the previous   pme_double_reset, model
    held owes no marker, so the owes bit set by the copy                  one is still owed, which also releases INTx wires     MARKER_WHEN_HELD
    between them never clears and no PME_TO_Ack leaves                    set between two resets
4   A marker owed but not yet linked when a PME_Turn_Off copy   serious   the port is not live while its marker is owed         pme_reset_window, model
    is linked clears that port's owes bit before its device                                                                     NOT_LIVE_WHILE_OWED
    has seen PME_Turn_Off
5   A PME_Turn_Off routed to ports that all stop being live     serious   a pending flag set by every PME_Turn_Off link, with   model PENDING_ON_FORWARD,
    before its link sets no owes bit and is never answered                the PME_TO_Ack requested when it is set and every     pme_reset_race (passed
                                                                          owes bit is clear                                     before)
6   A PME_Turn_Off with no live port during a collection is     serious   the pending flag of row 5, and the specification      pme_dead_merge, model
    answered at once, ahead of an owing port's PM_PME, and                answers at once only with no collection outstanding   PENDING_ON_DROP
    the collection then sends a second PME_TO_Ack
7   Held-entry marks and pending relinks of a port can outlive  serious   the egress drains past the end of the reset until     reset_port_pulse,
    a short reset, so a new request's first beat is matched               nothing from before it is left, the port counts as    reset_sbr_pulse
    to an old held entry                                                  live only then, and ``fc_init_ready`` waits for
                                                                          every dropped request's answer
8   A multi-beat non-posted request cut off after its first     minor     the specification states that such a request gets     reset_cut_np
    beat is neither delivered nor answered                                no completion
9   Noting every in-flight marker as stale at a copy's link     serious   note only the markers of ports whose owes bit the     model
    can leave another port's owes bit set for good                        copy sets                                             STALE_ONLY_WHERE_OWED,
                                                                                                                                pme_held_reset (passed
                                                                                                                                before)
==  ==========================================================  ========  ====================================================  ==========================

While these were fixed, the PME_TO_Ack model found that a port still
draining must not count as live, because the need for a marker is decided
when the reset condition appears (model ``NOT_LIVE_WHILE_DRAINING``; the RTL
already did so). Reading the RTL showed that a PME_Turn_Off copy queued to
a port whose egress still drains after its reset was dropped by that drain
while the port owed an answer. Copies now go only to ports whose drain has
finished.

The review also found the design notes silent on when a drain ends, on a
reset condition that ends inside its drain, on a full proxy register, on the
clock of the relink and proxy registers of a port whose clock is gated, on
AER logging of requests dropped from a draining queue, on PME_Turn_Off
dropped for other reasons, and on a PME_TO_Ack request merged into one still
waiting in the internal source.

Changes of the port reset and PME_TO_Ack round
----------------------------------------------

The fixes above, the early drop of a failed TLP before an egress offers it,
and the withdrawal of a staged generated message were reviewed again from
the requirements, the interface specification and the design notes, with
no RTL. Row 1 was then checked against the RTL, and rows 2 and 3 were fixed.

==  ==========================================================  ========  ====================================================  ==========================
#   Failing case                                                Severity  Fix                                                   Covered by
==  ==========================================================  ========  ====================================================  ==========================
1   A TLP that is never stored ends with the RX error flag      serious   none needed: the egresses take the entry being        review_unstored_err (gaps
    while the early failure check names the entry being                   written as failed only while the buffer shows a       of 0 to 3 cycles at the
    written, so the last stored (clean) TLP is dropped                    write in progress, and a TLP that is never stored     ports; whether they meet
                                                                          starts none. The notes now say so                     the entry being written is
                                                                                                                                not visible there)
2   A TLP routed to a live port waits at its source buffer's    serious   the egress drains until no source holds a word 0      reset_held_route,
    input (no free header entry, because discarded copies                 routed to it that its buffer has not taken, and a     reset_held_peer
    hold the spares) past that port's reset and drain, and                link in flight counts as queued
    is then sent to the device that came up after the reset
3   A completely received TLP still in the ingress pipeline     serious   the drain lasts until the port's upsizer and          reset_rx_drain
    of a port whose reset begins is cleared, although the                 ingress hold no complete TLP, and only then the
    specification forwards such TLPs (same wait as row 2)                 port reset rises
4   A non-posted request that ends poisoned after its first     minor     none needed: the RTL already holds such a request     reset_poison_np (fails
    word was offered still sends its first-beat pulse, which              until its own pulse, so the next held request is      unless a round drops the
    releases the next held request early, so a reset right                released by its own                                   link inside the window),
    after leaves that request with no UR                                                                                        cover windows
                                                                                                                                c_poison_np_held and
                                                                                                                                c_poison_np_reset_window
5   A staged MSI keeps the address and data read at its load,   minor     a staged MSI that differs from its registers is       msi_staged
    so a change of the MSI registers while port 0 lacks                   withdrawn and loaded again until port 0's egress
    posted credits is not seen                                            chooses it, and the register section states when
                                                                          the values are fixed
6   The priority order of generated messages is fixed one       minor     the specification states that the order is decided    no test (the testbench
    cycle before the grant, so a request arriving in that                 when port 0's egress chooses the next message         treats the order as free)
    cycle leaves after the chosen message
7   During a collection, a port's answer to the first           minor     not fixed: the specification allows it, so it         pme_join_answer shows
    PME_Turn_Off also counts for a second one whose copy it               stays as stated                                       the outcome
    has not seen yet, as the specification's rule for a
    joined collection allows
==  ==========================================================  ========  ====================================================  ==========================

The review also found the notes silent on whether the end of the extended
drain reads list occupancy or head registers (a head register is empty for a
cycle after a pop), on clearing the early failure check at a port reset, and
on the early check's dword count for a Length of 0.

Unlink of failed TLPs
---------------------

The unlink of a failed TLP from the queues was reviewed from the
requirements, the interface specification and the design notes, with no RTL.
Rows 1 to 7 were then fixed in the notes and the RTL.

==  ==========================================================  ========  ====================================================  ==========================
#   Failing case                                                Severity  Fix                                                   Covered by
==  ==========================================================  ========  ====================================================  ==========================
1   A PME_Turn_Off that arrives two words long (wrong length)   serious   a PME_Turn_Off whose word 0 is not its last word is   tls_credit unit (random
    is linked at word 0 and opens a PME_TO_Ack collection that            dropped at word 0, so it is never linked              turn-off flag on
    its unlink never closes, so a later reset answers it                                                                        multi-word TLPs)
2   An ``ACT_CPL_GEN`` or ``ACT_CONSUME`` TLP of the wrong      serious   link these only when they end without ``fail``, and   tls_credit unit
    length is still linked at its last word, where it waits                free a failed one at once
    in a queue or is consumed (an INTx change from a
    malformed message)
3   A request popped by a drain while it still arrives is       serious   the relink register waits until the entry ends, and   reset_drain_fail
    relinked for its UR, then fails, so an aborted UR waits at            releases a failed request with no UR, as for a
    a queue head for Cpl credits and holds a spare                        request of a reset source
4   A TLP of the wrong length returns its credits only at its   serious   the specification now returns them at the free,       tls_credit unit (unlink
    free, so they wait for an egress that chose it and whose              which follows the unlink within a few cycles when     run), fail_len_early; the
    link stalls, against the specification                                no egress chose it, and an egress that chose it       release by an egress that
                                                                          releases it when it drops it, without waiting for     chose it is not aimed at
                                                                          ``tx_ready``
5   An unlink that empties a list could leave the head's        serious   the notes state what an unlink clears (head,          tls_order unit (model
    eligibility flag set, so a read linked later passes a                 eligibility, successor, step counts); the RTL         checks eligibility every
    queued write                                                          already did so                                        cycle)
6   A P popped in the cycle its successor P of the same ID is   serious   the restore applies a retire of the same cycle to     tls_order unit (random;
    unlinked leaves the table row naming the popped P, and an             the restored row and to the newest evicted P          the case is not counted)
    IDO request of that ID waits for good
7   With eight downstream ports more than four chosen failed    minor     an egress releases a failed TLP when it takes it      reset_held_route,
    TLPs can be held at once, beyond the four spares                      out of its stream, before its words leave. Only a     reset_held_more (five and
                                                                          non-posted request whose first beat was offered       six failed requests held
                                                                          waits for that beat, and the specification now        at stalled links)
                                                                          says that several of those can exceed the spares
8   ``reset_held_route`` and ``reset_held_peer`` filled the     minor     the stimulus now holds five failed requests, each     reset_held_route,
    spares with five ``rx_err`` writes behind a head with no              offered at a stalled downstream egress, which         reset_held_peer (eight
    credits, which are now unlinked and freed, so the word 0              needs eight downstream ports, so both tests run in    downstream ports)
    they wait for is taken at once and the case is not reached            that build
==  ==========================================================  ========  ====================================================  ==========================

The review also found the notes silent on a head loaded after a pop and an
unlink of the same cycle (validity comes from the count), on whether a port
reset clears the unlink register (it does not), on a release and an unlink
answer from one egress in the same cycle (the pending mask is in flops), on
the ranks the restore moves back, on a cancelled choice in the round robin
(it counts as a grant), and on when a dropped PME_Turn_Off with no live port
is linked (at its last word). The notes now say each.

Held-route faults
-----------------

Two faults were found by ``reset_held_more`` and by a trace of a
``reset_held_route`` run on eight downstream ports. Both come from the
ingress pipeline that lies ahead of the buffer check. Row 1 was fixed in the
RTL. In row 2 the specification was wrong, because the design relies on word
0 waiting at the buffer input with the words behind it still inside the port
(rows 2 and 3 of the port reset round), and the header entry count of 244 at
port 0 is right (240 header credits and four spares).

==  ==========================================================  ========  ====================================================  ==========================
#   Failing case                                                Severity  Fix                                                   Covered by
==  ==========================================================  ========  ====================================================  ==========================
1   Six failed requests held at stalled links use every entry   serious   the ingress keeps the open ports of the take cycle    reset_held_more
    of port 0 once 238 credited TLPs are in, so the next one              with every word and routes by them, and ``routed_o``
    waits at the buffer input and a one-beat TLP for port 2               also names every port that was open at the take of a
    waits behind it in the ingress, not yet routed. Port 2's              word 0 not yet routed, so the drain lasts until that
    link drops, its drain ends without seeing that TLP, and               TLP is linked and dropped
    the TLP is routed to the new link once an entry is freed
2   With 239 credited TLPs and five failed requests held,       minor     the specification now places the room check at the    reset_held_route (the TLP
    every entry of port 0 is in use, but ``rx_ready`` stays               buffer input and states the five words held ahead of  is taken whole while every
    high and the next TLP is taken, against the rule that a               it, and the one more word in a downstream port's      entry is in use)
    port takes a first beat only when an entry and its chunks             width converter
    are free
==  ==========================================================  ========  ====================================================  ==========================

Take-time routing review
------------------------

The change above, routing by the ports open at the take, was reviewed again
from the documents alone. Row 1 was fixed in the RTL. Row 6 needed only a
definition in the notes, because the RTL already reads ``port_open``. In
rows 2, 3, 5 and 7 the behaviour is acceptable to a user of the switch, so
the specification now states it. Row 4 had two possible outcomes, and we kept
the one the design gives (the port is seen as at the take), because the
other would need every word held behind a configuration request to take new
open ports and adjust its counts. The specification now says so. The review
also asked the notes to say that a port reset clears the counts of its own
ingress, which they now do.

The tests written for rows 2 and 6 then failed, and the RTL changed with
them. A TLP routed to a sleeping port that waited at its buffer for an entry
did not wake the port until it was linked, past the exit bound counted from
its routing, so the switch now counts a routed word 0 at a buffer input as
work for its egresses. ``fc_init_ready`` followed the source buffer, which
closes only at the end of the drain, so after a link drop shorter than the
drain the new link found it still high. The switch now shows it only while
the port is open, so it falls with the reset condition, as the
specification now states.

==  ==========================================================  ========  ====================================================  ==========================
#   Failing case                                                Severity  Fix                                                   Covered by
==  ==========================================================  ========  ====================================================  ==========================
1   Port 1 waits with four words for port 0 ahead of routing    serious   the upsizer records the open ports in the cycle it    reset_held_upsize, which
    and takes B, a one-beat read for port 2, which stays in               completes a word and passes them to the ingress with  also passes without the
    the upsizer output register. Port 2's link bounces, its               the word, and the switch adds the open ports of a     upsizer record, so no
    drain sees no count and ends, and B is later routed to                word 0 in that register to ``routed_o``, so the       test fails without that
    the new device                                                        drain lasts until B is linked and dropped             record
2   Port 0 holds B for port 3 ahead of routing while links      minor     specification: the exit bound counts from routing     review_exit_routed, which
    stall, so port 3 stays in L1 past the exit bound                      for a TLP that waits ahead of it                      found that the port woke
                                                                                                                                only at the link of the
                                                                                                                                TLP; it now wakes from the
                                                                                                                                routing
3   A write for port 2 waits in stage 1 of port 1 for buffer    minor     specification: a TLP that waits ahead of routing for  review_window_wait (eight
    room while port 0 empties bridge 2's window, and the                  buffer room can see either value of a configuration   downstream ports)
    write is decoded with the new window                                  write
4   Port 0 sets Secondary Bus Reset of bridge 2 and sends M     minor     specification: a TLP port 0 took before the reset     review_sbr_take
    for port 2 a cycle later. M is taken while port 2 is                  condition appeared sees the port live and is dropped
    open and is dropped by the drain unlogged, where the rule             with the queue, unlogged, with a UR completion for a
    for later TLPs from port 0 said ended at ingress                      non-posted request
5   Port 0 holds M for port 2 ahead of routing while links      minor     specification: ``fc_init_ready`` also waits for       review_init_wait
    stall, and port 2's ``fc_init_ready`` stays low after its             every TLP another port took for it before the reset,
    link bounces for a reason the specification did not list              which can wait for stalled links
6   "Open" was not defined. Sampling ``port_live`` alone would  minor     notes: a port is open while ``port_live_o`` is high   review_open_drain, which
    count a TLP taken while the drain still runs after the                and ``eg_closed_o`` is low, and the ingress and       found fc_init_ready
    port comes back, and steady traffic would keep the drain              upsizers read only ``port_open``, as the RTL did      falling only at the end of
    on                                                                                                                          the drain; it now falls
                                                                                                                                with the condition
7   Back-to-back configuration reads of the switch at port 0    minor     specification: the Flow control rules name the wait   review_cfg_fence
    fill the skid behind the fence, so ``rx_ready`` is low at             behind a configuration request at port 0
    a first beat while the buffer has room
==  ==========================================================  ========  ====================================================  ==========================

Faults found at the ports
-------------------------

These faults were shown at the ports of ``tls_switch`` with a failing case
each (rows 6 and 10 were found by reading the RTL and the layout
constraints). They were fixed in the RTL, its assertions, the testbench or
the flow, and the fixes have not been reviewed again from the documents
alone. Every test in the last column failed before its fix, apart from
``reset_aer_tear`` (row 6), whose case needs the skew of a real reset tree.

==  ==========================================================  ========  ====================================================  ==========================
#   Failing case                                                Severity  Fix                                                    Covered by
==  ==========================================================  ========  ====================================================  ==========================
1   A Swap, MRdLk, memory request, completion or broadcast      serious   the configuration decode, its conversion and its      cfg_decode_type,
    from port 0 whose dword 2 reads as a Type 1 target is                 fence act only on configuration requests               cfg_decode_hole,
    converted, completed by a bridge or fenced as a                                                                              cfg_decode_reset
    configuration request
2   Devices answer PME_Turn_Off with the standard code 0x1B,    serious   PME_TO_Ack is collected and sent with code 0x1B       pme_ack_code and every
    which the switch did not collect                                                                                             PME_Turn_Off test
3   After a short link drop under a stalled first beat, the     serious   a TLP cut off by a drain ends at once, with no word   reset_drop_tail,
    egress passes the cut TLP's last word to the width                    read, so nothing reaches the converter after the      review_open_drain
    converter after the clear, and the port offers it without             clear
    ``tx_sop`` on the new link
4   A waiting MSI leaves after MSI Enable, Bus Master Enable    serious   the MSI is withdrawn when the AND of its bridge       msi_withdraw
    or D0 was cleared, or after a Secondary Bus Reset, as a               falls before egress 0 chooses it
    write to an address the driver has freed
5   An upstream DL_Down resets the switch but the downstream    serious   an upstream link down or hot reset link state sends   reset_up_hot_below
    links keep their state and flow-control counters                      a hot reset on every downstream port
6   A skewed ``link_state`` change shows the hot reset code     serious   the core reset synchronizer is cleared by one flop,   ``a_core_reset_from_flop``,
    for a moment, and the combinational decode clears the                 the ports close from the decode as before, and the    reset_open_cycle (exit
    core. A reset in the cycle an error is logged can tear                sticky AER registers hold while a whole-switch        cycles), reset_aer_tear
    the sticky AER registers                                              reset can fall                                        (sweep only)
7   A request from below to the host passes while the           minor     D3hot applies to every target, and a redirected       d3hot_upstream,
    upstream bridge is in D3hot, and a redirected peer                    request needs B0's Bus Master Enable                  acs_redirect_bme
    request passes with B0's Bus Master Enable clear
8   A PME_Turn_Off of ten dwords is dropped at word 0 and       minor     the drop at word 0 applies only when the header       turn_off_long
    answered at once with PME_TO_Ack, and an Unlock with data             gives one word, and a longer PME_Turn_Off is
    is lost                                                               broadcast without a collection
9   With one-beat TLPs, weighted round robin moves on after     minor     the source chosen last cycle keeps its turn while     wrr_runs
    two grants, because the list chosen last cycle is                     its list updates, and the arbiter waits one cycle
    excluded until its head updates                                       for the new head
10  The unit layout of ``tls_xbar_egress`` left the registers   minor     the unit constraints clock ``eg_clk_i`` with           ``make pnr`` (check_setup
    on ``eg_clk_i`` unclocked, so their paths were not timed              ``clk_i``, and ``make pnr`` fails on an unclocked      in the layout table)
                                                                          register or unconstrained endpoint
11  A reset condition in a cycle where port 0 holds             minor     the receive assertions of ``tls_ingress`` and         reset_rx_held_link,
    ``rx_ready`` low under an offered beat (behind a                      ``tls_xbar_upsize`` accept the beat the closing port  reset_rx_held_hot,
    configuration request), a downstream port does so (full               takes away and then require no beat until the unit's  reset_rx_held_state,
    buffer), or port 0's DLL holds ``tx_ready`` low under one,            reset, and port 0's transmit assertion accepts the    reset_tx_held, the seven
    stops the simulation on a stream assertion, because the               abandoned beat. The link BFM ends a power request     close_dn_rx tests,
    port closes before the logic behind it is reset. The link             that a reset withdraws                                close_dn_pm, close_up_pm
    BFM likewise fails a power request that a reset withdraws
==  ==========================================================  ========  ====================================================  ==========================
