Verification
============

The switch is checked against its interface specification by one
transaction-level reference model and a module-based SystemVerilog
testbench. The model and the tests were written from the specification and
the top's ports alone. Where the design and the specification disagreed, the
specification decided which one changed.

Testbench
---------

``dv/tb`` holds the testbench around ``tls_switch``:

* a DLL and LTSSM BFM per port, which sends TLPs with random idle cycles and
  an optional RX error flag (followed by a replay), applies random transmit
  backpressure, advertises finite or infinite partner credits and returns
  them as it consumes TLPs, and answers power requests with an accept, a
  refusal or a delay;
* a root BFM behind port 0, which enumerates the hierarchy depth first,
  issues configuration, memory and I/O requests, and answers memory reads and
  I/O requests from below from its own memory and I/O space;
* memory-backed endpoint BFMs behind the downstream ports, which answer reads
  with completions split on RCB boundaries, answer AtomicOps with the old
  value, and issue their own writes and reads upstream and to peers;
* the reference model, which predicts for every TLP entering the switch
  where it goes, the completion the switch builds, or that it is dropped,
  with its ordering class, and which mirrors the bridge registers from the
  configuration writes it sees.

The link BFM can also pace a port at its link rate (63 of every 68 cycles
carry a beat, which is 126 of 136 Gb/s upstream and 63 of 68 Gb/s
downstream), stop a TLP before a chosen beat, send a corrupted first copy of
a TLP that ends with the RX error flag, and hold every UpdateFC of the switch
for a number of cycles before the sender sees it. For the reset timing tests
it can stop ``tx_ready`` before a chosen beat, bring a link up or out of hot
reset in the first cycle it is allowed, and drive ``hot_reset`` and the hot
reset link state of port 0 apart.

The link BFM fails when ``pm_req`` changes before the partner has answered,
unless the port or the whole switch is in reset or ``fc_init_ready`` is low.
A request ended by a reset is not answered. The BFM does not check the cycle
in which ``pm_req`` falls. It can also put a downstream link into hot reset
by itself, and it records, for every port, the cycles in which each of its
handshakes stalls and the cycle in which the port closes.

As a real DLL does, the link BFM sends InitFC values again only after its link
has been down or in hot reset, or after ``rst_ni``. A port reset that the link
never showed fails the test once ``fc_init_ready`` has been high for a cycle.
The BFM also fails in any cycle in which ``tx_valid`` is high while
``fc_init_ready`` is low or the port is in reset.

The model withdraws a waiting MSI when the AND of its terms falls. Until the
completion of the configuration write that made it fall has left port 0, the
switch may already have chosen the MSI, so it is accepted until then and is
an error afterwards. Tests that reset the switch while an error is logged or
a sticky register is written have the model forget those dwords and adopt
what they read back after the reset.

The model keeps the bridge registers as they were before each recent
configuration write. A TLP entering a downstream port is routed with the
state its first 256 bits saw, following the specification's rule for a
configuration write and TLPs entering downstream ports. Where the write falls
inside that TLP's 16-cycle window and the states give different egresses,
either egress is accepted and exactly one must be taken. Where they differ
in anything else (a log, a completion or a drop), the test is ambiguous and
stops, so tests keep such TLPs out of the window.

A TLP that waits ahead of routing for buffer room is decoded when the wait
ends, so it may see every register state from its take to that end. A test
that fills a port's buffer has the model hold back the TLPs the port takes
meanwhile and tries each of those states when the test ends the wait.
Different egresses are accepted as above. One other outcome that only logs
(a posted request ended at ingress) is also accepted, and the model takes it
when the test settles the TLP and none of its egresses has seen it.

A downstream port is live in the model while its link is up, it is not in
reset and its last reset's effects are queued. A port has one buffer entry
for its reset effects, so a reset whose predecessor's effects still wait
behind the port's writes to port 0 has its own queued once those have been
applied. The model takes that as 8 cycles after the last of those writes has
left port 0, and TLPs that reach the port within 16 cycles of that point may
be forwarded or ended at ingress.

Every test runs these checks:

* no TLP is lost, duplicated or misrouted, and every forwarded TLP matches
  the prediction byte for byte;
* for each source and egress, nothing passes what the ordering rules forbid;
* credits never go negative in either direction, and at the end of the test
  every port's credits allocated minus received equal its advertised values;
* no port stays in L0s or L1 while the model holds a TLP for it for longer
  than the exit bound;
* no TLP starts at a port while its power request is outstanding, and
  ``pm_exit`` stays high until the link is back in L0;
* port 0 requests L1 only while every downstream link is down or in L1 and
  no TLP is due at any port;
* the PME_TO_Ack sent upstream follows every posted TLP that each answering
  port sent to port 0 before its answer, and two changes of one upstream
  INTx wire keep their order;
* every TLP that leaves with ``tx_poison`` failed at ingress (RX error flag,
  wrong length, or cut off by a port reset), at most once per egress, and
  its first beat was offered at that egress by the third cycle after its
  failing beat was taken;
* nothing queued for a port when it resets is sent on that port afterwards,
  and no completion built by the switch for a port is sent after that
  port's reset;
* each non-posted request dropped by a port reset was either cut off in
  transmission and gets no completion, or gets exactly one UR completion,
  and it gets nothing when its own port has reset since it was received;
* an egress locked by an MRdLk from port 0 sends nothing from another port,
  and no completion the switch built, until the Unlock message has passed it;
* a cycle watchdog ends a hung test.

Assertions in the RTL are on in every run, and every run starts from random
register contents (``+verilator+rand+reset+2``).

Tests
-----

=======================  ==========================================================
Test                     What it does
=======================  ==========================================================
smoke                    configuration read of the upstream bridge
enum                     enumeration, every listed register of every bridge and
                         the capability chain
cfg                      configuration reads and writes of the switch and through
                         it, Type 1 to Type 0 conversion
mem_down, mem_up         memory writes and reads with split completions, down,
                         up and to peers
ur                       unroutable requests answered with UR completions
cross4k                  a request crossing a 4 KB boundary is dropped and logged
msg                      INTx wires, power messages and error messages
latency                  single TLPs through an idle switch in both directions,
                         16-cycle target
throughput               max-payload posted writes from port 0 spread over the
                         downstream ports, 95% target
random                   mixed random traffic with backpressure from every agent
rx_err                   TLPs ended with the RX error flag on every port, replays
order_np                 NP credits withheld at one port while posted writes and
                         completions must pass
power, power_refuse      ASPM entry and exit, refused and delayed requests, the
                         32-cycle upstream L1 target
clock_gate               one downstream port carries max-payload writes both ways
                         at half its line rate while the others sleep, and the
                         idle ports' clock enables are counted, 95% target
up_l1                    seven kinds of last TLP, among them ones that wake a
                         downstream port, each followed by upstream L1 with the
                         reset timers, first with ASPM L1 on port 0 and then
                         with L0s and L1, 32-cycle target
l1_race                  TLPs sent into an outstanding L1 request of a
                         downstream port and of port 0, at every offset across
                         the partner's answer
wake_up_link             a downstream partner leaves L1 with nothing to send
                         while port 0 sleeps: port 0's ``pm_exit`` within 12
                         cycles of the link leaving L1
wake_traffic             root writes and reads, peer writes and writes to the
                         host for sleeping egresses, in L0s and in L1:
                         ``pm_exit`` within the exit bound
wake_credit              a max-payload TLP held at its egress by ``tx_ready``
                         leaves while its ingress port, port 0 or a downstream
                         port, sits in L0s, and the DLL takes no update until
                         ``pm_exit``: ``pm_exit`` within 12 cycles of its last
                         beat. A pass whose update was sent before the port
                         slept is not counted
pme_sleep                PME_Turn_Off while a PM_PME from a sleeping port is on
                         its way upstream, with a slow port and a slow root
pme_none                 PME_Turn_Off with every downstream port down or in
                         Secondary Bus Reset
pme_reset                a port reset by link down or Secondary Bus Reset while it
                         owes a PME_TO_Ack and its Assert_INTA waits behind its
                         writes
d3hot_l1                 L1 entry of bridges in D3hot with ASPM off and the
                         entry timers at 255, configuration reads and PM_PME
                         through them
pm_link_up               a downstream link comes up around the cycle port 0
                         would request L1
pm_link_down             a downstream link in L0 that owes a PME_TO_Ack goes
                         down while the rest of the switch sleeps
pme_stray_reset          port resets with no PME_Turn_Off outstanding, behind
                         writes to a stalled port 0
pme_stale_marker         a port comes back up while its reset is still queued
                         behind its writes, then owes an answer of its own
pme_reset_pme            a port resets after PME_Turn_Off with its PM_PME still
                         queued toward a stalled port 0
pme_late_up              a downstream link comes up after PME_Turn_Off was
                         queued and owes nothing
pme_wake                 PME_Turn_Off from an awake root to sleeping downstream
                         ports
pme_double_reset         a port resets while its writes wait at port 0 for posted
                         credits, comes back, owes an answer to a PME_Turn_Off
                         it cannot receive yet and resets again: one PME_TO_Ack,
                         behind its writes, by link down and Secondary Bus Reset
pme_reset_window         the case above, then a second PME_Turn_Off, a root
                         write and read and a peer write routed to the port
                         while its second reset's effects wait: no copy, the
                         TLPs ended at ingress, one PME_TO_Ack for both rounds;
                         also with no PME_Turn_Off between the resets
pme_reset_race           the only live port's reset condition (link down or
                         Secondary Bus Reset) from 20 cycles before to 10 cycles
                         after PME_Turn_Off arrives: one PME_TO_Ack every time
pme_dead_merge           a port that owes sends PM_PME behind writes held at
                         port 0 and goes down, then a PME_Turn_Off finds no live
                         port: one PME_TO_Ack, after the PM_PME
pme_held_reset           a port that owes is held in reset while a second round
                         goes to the other port only, as one collection (its
                         writes held at port 0) and as two
pme_malformed            PME_Turn_Off one dword long or short, with routing 111
                         or a payload above Max_Payload_Size, alone and during a
                         collection: logged and not answered, then its replay
                         answered once; a first copy ended with the RX error flag
                         and one with TC 7 answered once
pme_ack_merge            two or three rounds answered in full while port 0 has
                         no posted credits, the later ones also with no live
                         port: one PME_TO_Ack
pme_take_reset           port 1's link drops for a few cycles, from 4 cycles
                         before to 20 after PME_Turn_Off is taken, while port 2
                         withholds its answer: no copy on port 1's new link, and
                         one PME_TO_Ack after port 2's answer
pme_ack_link             the answer that completes a collection and a second
                         PME_Turn_Off from 12 cycles apart one way to 12 the
                         other: either one PME_TO_Ack after the second round's
                         answers or one before and one after them, never a
                         lost round
pme_marker_copy          two resets of port 1 with its writes held at port 0,
                         then PME_Turn_Off 0 to 32 cycles after port 0 is
                         released, across the link of the second marker: where
                         port 1 got the copy, no PME_TO_Ack until it answers
pme_join_answer          a port owes from the first PME_Turn_Off while the
                         second round's copy waits behind root writes at its
                         egress: its answer counts for both, and one PME_TO_Ack
                         leaves before the copy, which follows the writes
reset_link_down          a downstream link drops under traffic
reset_sbr                Secondary Bus Reset under traffic
reset_hot                upstream hot reset under traffic
reset_core               ``rst_ni`` under traffic
aer_4k                   requests crossing a 4 KB boundary at every port: dropped,
                         logged as Malformed TLP with the first error pointer and
                         the header log, Device Status, and ERR_FATAL or
                         ERR_NONFATAL with the bridge's ID as severity, mask,
                         Device Control and SERR# Enable decide
aer_enables              UR on posted and non-posted requests, malformed,
                         unexpected completion and poisoned TLP at every port,
                         with each reporting enable, SERR# Enable, mask, severity
                         and advisory mask flipped from all on and from all off;
                         RW1C clearing, sticky fields kept over hot reset and
                         cleared by ``rst_ni``
err_fwd                  ERR_COR, ERR_NONFATAL and ERR_FATAL from below under
                         random SERR# Enable bits, some replayed, Secondary Status
acs_redirect             peer requests and completions (with and without RO) under
                         every ACS control, spoofed requester IDs answered with CA
                         or dropped and logged
intx_multi               INTx from several ports on one upstream wire and on
                         different wires, repeated and random changes
intx_reset               a port reset releasing its wires behind its posted
                         writes to port 0, with and without another port holding
                         the same upstream wire
msi                      the slot event of every downstream bridge with its MSI
                         address (32 and 64 bits) and data, each of the five
                         enables off and then on again with the event pending, and
                         no MSI from the upstream bridge
msi_staged               a slot event's MSI held at port 0 by withheld posted
                         credits while its address (32 to 64 bits and back) and
                         data are rewritten: it carries the new values
err_merge                errors of two kinds repeated at every bridge while port 0
                         has no posted credits, one message of each kind sent
intx_burst               one to five changes of one wire while port 0 has no
                         posted credits: at most two messages, alternating, ending
                         at the wire's level
regs_header              every macro of ``sw/tls_regs.h`` against the register
                         section
reset_np                 non-posted requests (memory and I/O reads, I/O writes,
                         configuration reads, peer reads) held at a port by
                         withheld credits while it resets, once by Secondary Bus
                         Reset and once by link down, with the endpoint's own
                         completions and writes in flight
locked                   MRdLk and CplDLk, peer traffic held at the locked egress
                         while the root's passes, Unlock, the lock cleared by a
                         port reset, and MRdLk from a downstream port answered UR
locked_cpl               the device behind a locked egress sends a read into the
                         upstream hole, one into its own window, a configuration
                         read and an MRdLk: each UR completion leaves only after
                         the Unlock
bus_rewrite              bus ranges of the downstream bridges rewritten 40 times
                         while completions, ID-routed messages and configuration
                         requests flow from the root and the endpoints
cfg_rx_err               configuration writes to every bridge that end with the
                         RX error flag, with a corrupted first copy that would set
                         Secondary Bus Reset, move a window or capture another
                         bus, and their replays, under traffic
cfg_late_beat            a peer write whose second beat arrives 17 or more cycles
                         after a write to P2P request redirect, one whose first
                         256 bits arrived before it, and one inside the window
ct_err                   a broadcast with data and unicast writes down and up
                         that fail after cut-through began (RX error flag, two
                         dwords short or long, a beat short or long), with egresses
                         started, short of credits and with ``tx_ready`` low, and
                         the partner's credits counted after a poisoned end
fail_np_head             a read held at port 1 by its partner's withheld NP credit,
                         then ten AtomicOps of nine dwords from port 0 to that port
                         that end with the RX error flag among posted writes to
                         every port: the writes arrive past the held read, receive
                         takes everything, and each replay (held by the DLL until
                         the read is released) completes exactly once
fail_len_early           eight writes from port 0 one beat or two dwords short or
                         long, sent while port 1 has no posted credits, among
                         writes to port 2: nothing of them leaves, port 0's
                         credits come back while port 1 is still blocked, the
                         first is logged as Malformed TLP, and the corrected copies
                         arrive once
fail_bcast_early         the same with broadcast messages to downstream ports that
                         all lack posted credits, every second one ended with the
                         RX error flag and replayed once to every port
overflow_p               port 0's posted credits used up by writes held at port 1,
                         then a max-payload write beyond them: dropped, logged as
                         Receiver Overflow with Fatal Error Detected and ERR_FATAL,
                         and no credit returned
overflow_np              the same with memory reads and port 0's non-posted header
                         credits
overflow_pme             a PME_Turn_Off beyond port 0's posted header credits: not
                         forwarded and never answered, and a later one answered
                         once
upstream_rate            every downstream port writing upstream at its link rate,
                         then one port at a beat every cycle read cut-through by
                         the upstream egress, throughput printed
credit_rtt               UpdateFC values held 533 cycles (1 us) while the sender
                         offers posted writes alone or completions alone of 128,
                         256 and Max_Payload_Size bytes at its link rate, into
                         port 0 and into port 1, failing below 95% of the
                         offered beats
reset_peer_sbr           Secondary Bus Reset of the upstream bridge while a root
                         read and a peer read from port 1 wait at port 2 for NP
                         credits, once alone and once with an AtomicOp from port
                         1 still arriving: one UR for the root, nothing for port
                         1, and port 1 back with traffic both ways
reset_source_down        port 1's link drops and returns while its peer read
                         waits at port 2, port 1 must keep ``fc_init_ready`` low,
                         then Secondary Bus Reset of port 2: no completion for
                         the old read, both ports back with traffic
reset_sbr_pulse          Secondary Bus Reset of the upstream bridge set and
                         cleared by two back-to-back writes while 8 to 14 of
                         port 0's reads and configuration reads wait at the
                         downstream ports, short of NP credits or offered to a
                         slow DLL, then new reads to the same ports, four rounds
reset_port_pulse         the same with a downstream bridge's Secondary Bus Reset,
                         whose new reads wait in port 0's queue right behind the
                         two writes
reset_cut_np             a twelve-dword AtomicOp cut off after its first beat by
                         link down and by Secondary Bus Reset gets no
                         completion, and the AtomicOp and read queued behind it
                         get one UR each
reset_posted_log         posted writes from the root and from a peer dropped from
                         a resetting port's queue, by Secondary Bus Reset and by
                         link down, leave the error status of the source and
                         egress bridges unchanged
reset_held_route         port 1 gives one credit of each type and returns none,
                         five other downstream ports hold ``tx_ready`` low, each
                         offering the first beat of an AtomicOp from port 0
                         that then ends with ``rx_err``, port 0's partner spends
                         all but one header credit on TLPs for port 1, and a
                         CplD, MWr or MRd of one beat for port 2 arrives. The
                         test fails unless its last beat is taken and it is
                         still not sent when port 2's link drops, and it prints
                         the cycles between the two. Port 1 and the stalled
                         ports are released after the reset. The TLP never
                         reaches port 2, the MRd gets one UR, each replay
                         completes once, and port 2 comes back with traffic
                         both ways. At most one failed request waits at each
                         egress, so only the eight-port build has enough
                         egresses to use up the four spare entries
reset_held_peer          the same from port 3 with TLPs of two beats, where
                         port 2 resets by Secondary Bus Reset for two of the
                         kinds and by link down for one
reset_held_more          ``reset_held_route`` with six failed requests held, at
                         ports 3 to 8, so the TLP for port 2 waits longer for its
                         entry
reset_held_upsize        ``reset_held_route`` from downstream port 1 with port 3
                         giving the credits. TLPs of four to six words in all
                         that end with ``rx_err`` fill the pipeline ahead of the
                         buffer, each returning the last credit to the next, and
                         a CplD, MWr or MRd of one word for port 2 follows them.
                         The test fails unless some round sees ``rx_ready`` of
                         port 1 low from the cycle after that TLP and port 2's
                         link drop before it has left. The TLP was taken while
                         port 2 was live, so it never reaches the new link and
                         the MRd gets one UR
reset_poison_np          an AtomicOp offered at port 1 with ``tx_ready`` low that
                         ends with the RX error flag before its first beat is
                         taken, a read from the same or the other source waiting
                         behind it, and port 1's DLL taking the AtomicOp poisoned
                         and then stopping. The link drops 0 to 12 cycles after
                         the poisoned end: one UR for the read, the replay done
                         once after the port is back, from port 0 and from a
                         peer. The test fails unless some round showed the whole
                         window at the ports
reset_rx_drain           a downstream link dropped 0 to 15 cycles after the last
                         beat of a write from that port to port 0, with port 0's
                         egress open and stalled: the write is forwarded every
                         time, and the sweep fails unless some drop came before
                         the write had left
route_kinds              from every downstream port, I/O writes and reads to
                         every peer and vendor messages routed by ID and by
                         address to every other port, and messages routed by
                         address from the root to every downstream port
reset_up_down            the upstream link drops under traffic, then a
                         configuration read in the first cycle it is back
power_retry              ASPM with entry timers of 16 cycles and no hysteresis,
                         60% of power requests refused, light random traffic,
                         every port refused at least once
order_ido                posted writes from one port held at each egress by the
                         partner's credits, then a read and a completion with
                         IDO from a second ID of that port and a completion
                         with RO, which may pass them
io_host                  I/O writes and reads from every endpoint to host I/O
                         space above the switch's windows, and from the root to
                         every endpoint, with partial byte enables: each read
                         returns what was written
cfg_below                every downstream bridge given 16 buses, then Type 1
                         writes and reads to buses above its secondary bus,
                         which leave that port unchanged and are answered UR by
                         the endpoint
acs_bridges              source validation at every downstream bridge: a read
                         with a foreign requester bus gets CA, a write is
                         dropped, the status, first error pointer and header
                         log name the read
credit_zero_data         at every port the partner keeps its credits, and 64-byte
                         writes, I/O writes or 64-byte completions use its data
                         credits up with headers left: one more TLP of the
                         class waits until the credits return
owed_sleep               port 0's partner frees the credits of the last TLP
                         only once every link is in L1, and must wake port 0
                         to send the update, which later writes need
pme_mix                  PME_Turn_Off with port 1 down and the other ports in
                         L1, and with port 2 awake beside them (its partner
                         refuses every power request): one PME_TO_Ack
bcast_poison             a broadcast with data from port 0 held before its last
                         beat until every downstream egress has begun it, then
                         ended with the RX error flag or two dwords short:
                         every copy ends poisoned
overflow_down            posted credits of each downstream port used up by
                         writes held at a peer, then one more max-payload
                         write: dropped, logged as Receiver Overflow at that
                         bridge with ERR_FATAL, and no credit returned
reset_drain_fail         an AtomicOp for port 1, held there by its partner's only
                         NP credit, whose source holds back its last beat while
                         port 1 resets and drains. It then ends with ``rx_err``
                         or two dwords short and must get no completion, with
                         the credits of its port back and each replay or
                         corrected copy completed once. Port 0 as source with
                         link down, port 2 with Secondary Bus Reset and link
                         down, and one control round each that ends cleanly
                         and gets one UR. At the end every port must reach L1,
                         which it can only with an empty buffer
reset_core_phase         ``rst_ni`` while a downstream port receives a
                         max-payload write, while one transmits one to a slow
                         DLL, with a root read held at a port whose DLL takes
                         nothing, and with a PME_TO_Ack collection open. The
                         reset falls on a rising edge so the coverage monitor
                         sees the TLP it cuts
reset_hot_phase          the same phases with upstream hot reset
reset_up_phase           the upstream link going down when idle and in the same
                         phases, then with port 0 in L1 (every port asleep), in
                         L0s and with an L0s request its partner has not yet
                         answered
power_link_down          each downstream link going down in L0s, in L1, and with
                         an L0s or an L1 request that its partner answers only
                         after 200 cycles, then back with a write from the
                         device in its first cycle and traffic both ways
malformed                header checks from port 0 and port 1: payload above
                         Max_Payload_Size, byte enables and I/O fields, message
                         routing 110, lengths that disagree with the header; each
                         is dropped and logged and traffic continues
window_move              a downstream memory window moved while the root and the
                         endpoints keep writing; a read of the old window gets
                         UR, and the new window and the restored one forward
d3hot                    a bridge in D3hot: memory requests through it both ways
                         get UR, configuration and PM_PME pass, and traffic
                         resumes in D0
intx_pulse               an INTx assert and deassert pair sent behind writes the
                         root holds back, so the upstream wire changes twice
acs                      ACS source validation (completer abort for a foreign
                         requester bus) and peer request and completion
                         redirects to the root at one downstream bridge
rx_err_tail              a one-beat write with the RX error flag right behind a
                         max-payload write from port 0, so its verdict arrives
                         while the long write is still passing cut-through
review_read_stream       memory reads among max-payload write streams from port 0
                         and from two downstream ports: no read passes an earlier
                         write, at most three later TLPs of its source leave
                         ahead of it, and each leaves while its stream still runs
review_bad_header_err    malformed headers of writes, reads and messages from
                         ports 0 and 1 ending with the RX error flag: nothing
                         sent, logged or answered, credits back, and the replay
                         handled once (a malformed replay logged once)
review_reset_rx          a downstream link going down while its max-payload
                         write is forwarded cut-through to port 0 or to a peer:
                         the egress ends it poisoned within 64 cycles, or sends
                         nothing of it, and other traffic drains
review_np_blocked_peer   a read blocked by withheld NP credits at egresses 2, 0
                         and 1 while another source's writes and completions pass
                         it; the read then completes once with the data written
                         ahead of it
review_unstored_err      a TLP that is never stored (configuration request to the
                         switch, malformed or UR write, local message) with the
                         RX error flag 0 to 3 cycles behind a max-payload write:
                         the write arrives intact and the replay is answered once
review_window_wait       port 2 gives one credit of each type and returns none,
                         six failed requests from port 1 wait at the other
                         stalled links (eight-port build), and all but one
                         posted credit of port 1 go to TLPs for port 2, so the
                         last of those has no entry. W, a write for port 2,
                         takes the last credit, right behind it and then behind
                         four words of TLPs that end with ``rx_err``, after
                         which ``rx_ready`` must stay low. Port 0 empties
                         bridge 2's memory window at least 16 cycles after W
                         was taken, then the links are released. W is either
                         sent on port 2 or logged as UR at bridge 1, never both
review_sbr_take          port 0 sets Secondary Bus Reset of bridge 2 and sends M,
                         a write or a read for port 2, from the next cycle on
                         with one cycle more each round, while port 2's DLL
                         takes nothing. M taken before port 2 shows
                         ``hot_reset_out`` is dropped unlogged, M taken 8 or
                         more cycles after it is logged as UR at bridge 0, a
                         read gets exactly one UR, and port 2 sends nothing.
                         The sweep fails unless both sides were reached
review_cfg_fence         24 configuration reads of the bridges back to back at
                         port 0, with memory writes to the downstream ports
                         between some of them. ``rx_ready`` of port 0 may be low
                         at a first beat only while a configuration request
                         taken there has had no completion offered, and the
                         test fails unless that wait occurred. Each read
                         completes once with the model's register value, and
                         the writes arrive in order
review_exit_routed       port 0 with six failed requests held at stalled links
                         and every other entry used by TLPs for port 1, so a
                         max-payload write or completion for port 3, asleep in
                         L1, waits ahead of routing and fills the pipeline. One
                         link is released, and ``pm_exit`` must follow within
                         12 cycles of the next beat port 0 takes, which bounds
                         the routing. The TLP must reach port 3 once
review_init_wait         the same fill with a one-word read, write or completion
                         for port 2, whose link drops and comes back while it
                         waits. ``fc_init_ready`` must stay low until two
                         stalled links have moved and then rise with the rest
                         still held, the TLP never reaches the new device, and
                         a read gets one UR
review_open_drain        short writes to port 2 from every other port before,
                         during and after a link drop of port 2, every other
                         round with a queue of over a hundred writes and a short
                         drop. ``fc_init_ready`` must rise while writes keep
                         arriving, nothing taken before the drop reaches the new
                         device, everything taken after the rise arrives, and
                         each source's writes arrive in order
reset_drop_tail          a 64-dword write from port 0 stalls at the last port's
                         DLL under one of its first four beats for 1 to 3
                         cycles, then that link is down for 1 to 12 cycles and
                         returns in L0 with ``tx_ready`` high. The port must
                         offer nothing while it is closed, every TLP must start
                         with ``tx_sop``, and nothing of the cut write may
                         reach the new device
msi_withdraw             bridge 1's MSI waits for port 0's posted credits, then
                         MSI Enable, Bus Master Enable, D0, MSI Enable with the
                         address, or the whole bridge by the upstream Secondary
                         Bus Reset is cleared, one per round. No memory write
                         with a bridge's ID may follow once the credits return
reset_up_hot_below       the upstream link down for 1 to 20 cycles with every
                         downstream link up: each downstream port must show
                         ``hot_reset_out`` before it opens again and within 40
                         cycles of the link's return, then traffic both ways
reset_aer_tear           hot reset and an upstream link drop from one cycle
                         before to 20 cycles after the last beat of a
                         malformed write at a downstream port or port 0, or of
                         a write to the Uncorrectable Error Mask. The sticky
                         registers must hold the old or the new content whole,
                         and the sweep fails unless it saw both
reset_open_cycle         a beat held at every port across the end of ``rst_ni``,
                         ``hot_reset``, upstream ``link_up`` low and the hot
                         reset link state, two rounds each. The cycle of each
                         port's first beat is printed and compared with the
                         figures of the interface specification (Resets). A
                         downstream port whose link goes through the hot
                         reset sent below must open later than the table
                         gives
wrr_runs                 port 0 stalled for 400 cycles while every downstream
                         port queues 50 writes of 1 to 4 dwords, under weights
                         3, 3, 4, 2 (N = 4), 3, 5, 1, 1, 1, 2, 1, 1 (N = 8) and
                         1, 6 (N = 2). While every source has writes, the
                         sources must leave in runs of their weights in
                         round-robin order
cfg_decode_type          Swap AtomicOps, MRdLk, writes and reads from port 0 in
                         downstream windows placed so that dword 2 reads as a
                         Type 1 target of a bridge or of device 0 or 1 behind
                         one, and CplD and CplDLk to the endpoints' IDs. Each
                         leaves unchanged, and no Cache Line Size changes
cfg_decode_hole          writes, reads (3- and 4-dword headers), ID-routed
                         messages and completions from port 0 whose dword 2
                         reads as a target on the upstream bridge's secondary
                         bus, outside every window: UR and unexpected
                         completion at bridge 0, and no Cache Line Size changes
cfg_decode_reset         right after reset, with every bus number 0, vendor
                         broadcasts with dword 2 zero reach every downstream
                         port, and a write, a read, an ID-routed message and a
                         completion there change no register
pme_ack_code             every device answers PME_Turn_Off with code 0x1B, and
                         port 0 sends one PME_TO_Ack with code 0x1B and the
                         upstream bridge's ID within 600 cycles. Answers with
                         code 0x1A are logged as UR and answer nothing
d3hot_upstream           the upstream bridge in D3hot: memory and I/O requests
                         from every downstream port to the host and a read from
                         the root get UR, while PM_PME, completions and peer
                         requests pass, and in D0 the same requests pass
acs_redirect_bme         P2P request redirect at each downstream bridge in turn
                         with the upstream bridge's Bus Master Enable clear: a
                         redirected peer read gets UR and a write is logged,
                         while peer requests of other ports pass
turn_off_long            a PME_Turn_Off of ten dwords reaches every downstream
                         port, and no PME_TO_Ack follows within 600 cycles,
                         with the devices silent or answering. Unlock with one
                         and six data dwords frees a locked egress, nothing is
                         logged, and a standard PME_Turn_Off is answered once
reset_rx_held_link       a Type 1 configuration write and a 32-dword memory
                         write follow each other at port 0, which takes two
                         beats of the write and holds ``rx_ready`` low under
                         the third. Upstream ``link_up`` falls after 1 to 4
                         stalled cycles while the DLL still offers the beat,
                         one round per count, each to another bridge. Every
                         port must come back and carry writes and reads both
                         ways and peer to peer
reset_rx_held_hot        as ``reset_rx_held_link``, with upstream
                         ``hot_reset`` high
reset_rx_held_state      as ``reset_rx_held_link``, with the upstream link in
                         hot reset
reset_tx_held            port 0's DLL holds ``tx_ready`` low under the first
                         beat of a 16-dword write from a downstream port for 1
                         to 3 cycles before each of the three upstream
                         conditions appears, nine rounds. Every port must come
                         back and carry traffic as above
close_dn_rx_up_link      port 1's buffer is filled as in ``reset_held_upsize``,
                         and writes that end with ``rx_err`` fill its decode
                         pipeline and width converter until ``rx_ready`` is low
                         under an offered beat. After at least 8 stalled
                         cycles upstream ``link_up`` falls. Every port must
                         come back and carry traffic
close_dn_rx_up_hot       as ``close_dn_rx_up_link``, with upstream ``hot_reset``
                         high
close_dn_rx_up_state     as ``close_dn_rx_up_link``, with the upstream link in
                         hot reset
close_dn_rx_link         as ``close_dn_rx_up_link``, with port 1's own
                         ``link_up`` low
close_dn_rx_state        as ``close_dn_rx_up_link``, with port 1's link in hot
                         reset
close_dn_rx_sbr          as ``close_dn_rx_up_link``, with Secondary Bus Reset
                         set in bridge 1
close_dn_rx_up_sbr       as ``close_dn_rx_up_link``, with Secondary Bus Reset
                         set in B0
close_dn_rx_hold         the stall of ``close_dn_rx_up_link`` held for 40 cycles
                         with no reset, then released
close_dn_tx              a downstream DLL holds ``tx_ready`` low under the
                         first or second beat of a TLP for at least 8 cycles,
                         then each of the seven conditions of the
                         ``close_dn_rx`` tests closes the port in turn. Every
                         port must come back and carry traffic
close_dn_fc              as ``close_dn_tx``, with a downstream DLL holding
                         ``fc_out_ready`` low under an offered UpdateFC
close_up_fc              as ``close_dn_fc`` at port 0, with the three upstream
                         conditions
close_dn_pm              as ``close_dn_tx``, with a downstream L0s or L1
                         request that the partner answers only after 3000
                         cycles
close_up_pm              as ``close_dn_pm`` at port 0, with an L0s request and
                         the three upstream conditions
=======================  ==========================================================

Each reset test sends a request in the first cycle the port accepts after
the reset.

The model settles each non-posted request dropped by a port reset once the
port has shown its reset (``fc_init_ready`` low or the link in reset) and
its DLL holds no TLP in transmission. A request whose beats the DLL took and
then discarded owes no completion, and its UR fails the test. Any other
request owes exactly one UR at its source port, unless that port resets
first. The link BFM reports the beats of every TLP it discards. A TLP routed
to a downstream port within 8 cycles of the port going down or coming back,
or before the port has raised ``fc_init_ready`` after its reset, may be
forwarded or ended at ingress, because the end of a port reset is not seen
at the ports before then. A TLP whose first 256 bits were routed to a port
more than 8 cycles before the model saw that port's reset begin is never
accepted there after the reset, even where it was predicted after the reset
or was optional, and a request among them owes its UR as if it had been
queued.

After port 0 sets Secondary Bus Reset of a downstream bridge, the model
places each TLP from port 0 for that port by the take of its first 256 bits
against the first cycle the port shows ``hot_reset_out``. Taken before it,
the TLP sees the port live and is dropped with the queue, not logged. Taken 8
or more cycles after it, the TLP is ended at ingress. In between it may be
either, so the model logs nothing, a request owes exactly one UR, and a test
does not read the error status of port 0's bridge until it has cleared it.

The sweeps of ``l1_race``, ``pm_link_up`` and ``pme_sleep`` count
how often they met their corner, and each fails if it never did. The
L1 coordination tests from ``pm_link_up`` to ``pme_wake`` replay the
counterexamples of the L1 coordination model.

The collection tests from ``pme_double_reset`` to ``pme_ack_merge`` hold
writes and messages at port 0 with a partner that advertises four posted
headers and returns no credits until released, and each fails if what it
means to hold was not held. ``pme_reset_race`` fails if the port owed an
answer in none or in all of its passes. Where two collections may or may not
share one PME_TO_Ack depending on cycle timing, the model accepts either, so
these tests count the PME_TO_Ack themselves where the specification decides.

The PME_TO_Ack collection model relies on three same-cycle points of the
design, which the ports cannot show: a reset condition between the take of a
PME_Turn_Off and the link of its copies, a link in the cycle a PME_TO_Ack is
requested, and a copy in the cycle a reset marker is linked. ``pme_take_reset``,
``pme_ack_link`` and ``pme_marker_copy`` sweep the two events one cycle at a
time across each point, and each fails if the sweep never crossed it. Cover
properties in the RTL count the first two points and the stale marking next
to the third (Coverage, Cover windows). The third cannot occur in this design
and is asserted instead. The reference model cannot see those cycles either,
so it accepts both outcomes near them:

* a PME_Turn_Off routed within 16 cycles after a collection completed, or an
  answer that completes the ports owing before a joining PME_Turn_Off within
  16 cycles after it, may or may not share the PME_TO_Ack, and
  ``pme_ack_link`` counts them;
* a copy to a port whose liveness changed within 8 cycles, or whose reset
  effects are about to be queued, may be sent or not, and the port owes from
  the copy's arrival. These tests keep another port owing until that is
  known.

The wake tests print the worst cycle count of each case against the bounds
of the specification (Power management, Wake and exit).

The specification gives no cycle count from the last answer to the
PME_TO_Ack, so ``pme_ack_code`` and ``turn_off_long`` allow 600 cycles, many
times what the copies, the answers and the switch's own message need under
the testbench's backpressure. ``pme_ack_code`` prints the cycles it saw.

``dv/tests/cases/regression.list`` gives the seeds and builds of every run.
``scripts/regress.py`` fails on a list without runs or with a run listed
twice. It also fails on an entry of ``dv/tests/cases/known_failures.list``
that names no run of the regression list, and on a listed known failure that
passes, so the list stays exact.
The main tests run in the default build and with two downstream ports.
Smoke, enumeration and random traffic also run with eight downstream ports
and with 128-byte and 512-byte payloads. With eight downstream ports the
list also runs ``throughput``, ``wake_traffic``, ``wake_up_link``,
``pme_ack_link``, ``pme_join_answer``, ``fail_bcast_early``,
``bcast_poison``, ``reset_rx_drain``, ``reset_up_hot_below``,
``reset_open_cycle``, ``wrr_runs``, ``cfg_decode_type``,
``cfg_decode_reset``, ``turn_off_long`` and the four tests from
``reset_rx_held_link`` to ``reset_tx_held``. ``reset_held_route``,
``reset_held_peer``, ``reset_held_more``, ``reset_held_upsize``,
``review_window_wait``, ``review_exit_routed``, ``review_init_wait``, the
seven ``close_dn_rx`` tests and ``close_dn_rx_hold`` run only with eight
downstream ports, where their case exists. ``close_dn_tx``, ``close_dn_fc``,
``close_up_fc`` and ``close_up_pm`` run only in the default build.

Power figures
-------------

The power tests print these figures, measured by ``make test`` in the runs
of ``dv/tests/cases/regression.list``. The clock enables are counted from
``dp_clk_en`` once every idle port is in L1. The upstream L1 figure counts
from the last cycle with a beat or a credit value at any port to the cycle
port 0 raises its L1 request.

=====================================  ===========  ==================================  ==========
Figure                                 Target       Measured                            Test
=====================================  ===========  ==================================  ==========
idle ports' clock enables off, one     at least     100% on every idle port (N = 4      clock_gate
downstream port at half load           95%          and N = 2)
upstream L1 request after the switch   within 32    worst 22 cycles with ASPM L1 on     up_l1
goes idle                              cycles       port 0 (23 with N = 2), 30 with
                                                    L0s and L1
``pm_exit`` after a TLP's first 256    within 12    worst 5 cycles from L0s and from    wake_traffic
bits reach a sleeping egress           cycles       L1 (N = 8, 4 and 2)
port 0's ``pm_exit`` after a           within 12    worst 1 cycle (N = 8, 4 and 2)      wake_up_link
downstream link leaves L1              cycles
``pm_exit`` after an owed credit       within 12    worst 3 cycles after the freeing    wake_credit
update, from the freeing TLP's last    cycles of    TLP's last beat at a downstream
beat                                   the return   port; port 0 asserts it 2 cycles
                                                    before that beat leaves
=====================================  ===========  ==================================  ==========

The figures are those of the regression runs of continuous integration on
this RTL (N = 4 with seeds alpha and bravo, N = 2 with seed delta).

The busy ports' enables were off for 17.6% (port 1) and 23.5% (port 0) of the
cycles. With L0s also enabled on port 0 the worst upstream L1 figure is 30
cycles against the target of 32, so the margin is two cycles.

The error and interrupt tests count the messages the root receives, by
requester ID and code, and compare them with what the register section and
the interrupts section call for, worked out in the test itself, on top of the
model's prediction of every message. They check the status bits, the first
error pointer and the header log against the TLP they sent. ``regs_header``
compiles ``dv/tb/tb_tls_regs.c`` into the testbench. That file lists the
header's macros by name (the function-like ones with sample arguments), and
the test compares each value with one typed from the register section. A
macro added to the header is checked only once it is added to that list.

The link BFM can send one TLP beyond the switch's credits on request,
without counting it, for the receiver overflow tests. It can also hold the
replays of TLPs ended with the RX error flag until the test releases them,
and stop taking transmit beats at the first poisoned end.

These error cases have no test yet:

* two errors of one TLP in one cycle (a poisoned request that is also UR),
  where the first error pointer and the merged message are not checked;
* the order among messages generated by the switch, which the model treats
  as free.

The credit round-trip figure is taken at the sending port. It counts the
link slots in which the sender had a beat to send and the beats the switch
took, from two round trips after the burst starts until the burst has been
sent, so the credits advertised at the start do not count. The test runs in
the builds with 128, 256 and 512 bytes of Max_Payload_Size.

Unit testbenches
----------------

The ordering queues and the source buffer have testbenches of their own in
``dv/unit``, each with its own model. The queue testbench drives random links
from every source with random classes, RO and IDO bits and IDs, pops through a
random arbiter, and checks order, eligibility, progress and the one-cycle
successor. It fails if any list race or ordering rule case was never reached.
Its sources also unlink their last link at random, and the model checks each
``unlink_done`` answer. The run fails unless it unlinked the tail of lists of
one to five or more entries in every class, a lone entry popped in the same
cycle (no answer), a tail beside a pop of the head, an entry already popped,
a P whose table row had replaced that of an earlier P, a tail while the
successor of the head was fetched, and a link of the same source in the cycle
after its unlink.
The buffer testbench drives every action, failed and overlong TLPs, releases
in random order from several egresses, port resets and flow control, and
checks data, bank use, credit returns and that no entry leaks. It plays the
orders' answer to every unlink from the state of its egresses: a copy not yet
read is taken out, and one read or chosen earlier stays until its release.
It fails unless some broadcast was taken by some egresses and unlinked at the
others, some unlink found every copy taken, a port reset ended a linked TLP
(downstream) and a TLP was linked in the cycle after an unlink. A run of
three times as many failed TLPs as there are entries (``rx_err`` and the
wrong length), with every egress stopped, must take every first beat at
once.

cocotb
------

``dv/cocotb`` runs cocotbext-pcie's root complex on port 0 and its endpoint
models on the downstream ports through a thin TLP adapter. The root complex
enumerates the hierarchy, the test compares the bus numbers and windows read
back from the bridges with a prediction written from the specification's
topology, and memory writes and reads reach every endpoint. The bus numbers
and windows are chosen by the root complex's enumeration, which the
SystemVerilog reference model does not run, so that prediction stands in
for the model here: it walks the same topology in cocotbext-pcie's order and
window alignment.

Gate-level run
--------------

``make gate`` runs the netlist of ``make synth`` in Icarus with the PDK's
RVT cell models and the project's own macro models, outside continuous
integration. Every register starts unknown, and no value is forced. Icarus
cannot elaborate the package (its configuration function reads struct
fields in a constant function), so ``dv/gate/tb_tls_gate.sv`` packs the port
fields itself in the order of the specification's port tables, and the
target fails when a port width differs from the netlist's.

The testbench checks every control output for unknown values in every
cycle from the first, and that no port offers a transfer while the logic
behind it is in reset. After link-up it checks the InitFC values of every
port. Port 0 then sets bus numbers, memory windows, a 64-bit prefetchable
window and the command enables with Type 0 and Type 1 requests and reads the
registers back, writes to every downstream port and reads the data back from
an endpoint stand-in that splits the longer read into two completions, and
sends a Type 1 request to each endpoint, checked after its conversion to
Type 0. Every downstream port writes upstream, and port 1 reads upstream.
Every TLP must match a prediction written from the specification's routing
tables, in order per source and egress. The partner credits are small (four
headers and 16 data credits) so the switch has to wait for them, and the
switch's own credits must be back at their advertised values when idle. A
5,000-cycle watchdog and a 1,500-cycle limit per step stop a hang.
``TEST PASSED`` is printed only when every step and check ran.

On the netlist of this RTL (644,080 cells) the build took 62 s and the
simulation 148 s. Every port opened at cycle 16, configuration was done at
cycle 191 and traffic at cycle 298, and all 60 expected TLPs, 14 reads and
22 writes were checked in 362 cycles. A downstream ``hot_reset_out`` may be
high only in the three cycles after upstream ``link_up`` was low or its
``link_state`` showed hot reset, which the test's link bring-up causes.

The run left out resets in mid-traffic, the RX error flag, length errors,
UR and CA answers, power states, messages, INTx and backpressure on the
credit updates, and the other builds.

Models
------

``make model`` runs four Murphi models with rumur, outside continuous
integration, in 170 to 211 s on two cores (timings in the specification's
Model section).

* ``order_msg`` checks the ordering rules of one source toward one egress at
  the level of TLPs: four TLPs with every class, RO and IDO setting and two
  IDs, an IDO table of one entry so IDs are evicted, errors that abort queued
  TLPs. Partner credits are left out of the state, so a head may be sent in
  any state. Every delivery is checked against the PCI Express passing
  rules. It leaves out multiple sources and
  egresses, broadcast and the arbiter's fairness.
* ``order_pipe`` checks one source's queues cycle by cycle: registered heads,
  a next-pointer store with a one-cycle read, links and pops in the same
  cycle, and the posted stamp. It checks that nothing is lost or reordered,
  that a successor shows one cycle after a pop, and that an eligible head has
  no earlier posted TLP left. It uses four entries and six TLPs of two
  classes, and it leaves out IDO, RO and counter wrap. Counter wrap was found
  by the unit testbench of the queues and is handled there.
* ``l1_coord`` checks L1 coordination and PME_TO_Ack collection with two
  downstream ports at the level of messages (power requests and answers,
  exits, link up and down, TLP arrival, owed credit updates, PME_Turn_Off,
  PME_TO_Ack and PM_PME). What it found and what it leaves out are in the
  power management section of the interface specification, and each of its
  counterexamples is a top-level test (``pm_link_up`` to ``pme_wake``). The
  root's TLP may go to either downstream port.
* ``pme_ack`` checks the PME_TO_Ack collection with two downstream ports,
  two PME_Turn_Off rounds and two resets per port, with reset markers, stale
  marking and the pending flag. Six fault runs restore earlier parts of the
  mechanism and must fail (the design review's last table). The same-cycle
  points it relies on are swept by top-level tests and counted by cover
  properties (Coverage, Cover windows).

Proofs
------

``make formal`` runs SymbiYosys on three harnesses in ``dv/formal``, in
continuous integration. Each harness instantiates one unit at its ports at a
small size, drives it from free inputs that are masked by the handshake rules
of its interface, and states its properties as immediate assertions on
registered shadow state. The same properties are written again as concurrent
SVA in implication form under ``ifndef FORMAL``, and ``tls_fv_random`` runs
the three harnesses in Verilator with random inputs and assertions on for
20,000 cycles, with a reset every 5,000. The run fails if a property's
condition never comes up: the tracked entry popped, waiting at its head
behind a posted request and unlinked, an unlink that leaves entries in its
list, one that finds its entry gone, one in the cycle of a pop of its list,
the eight ordering invariant cases in the table below, both credit sides
idle, the twenty credit cases listed under the credit counters below, an
upstream L1 request and a sleeping port that holds work.
The RTL is read with ``read_slang``
and ``-D SYNTHESIS -D FORMAL``, so its own concurrent assertions take part in
the simulation only.

Every strengthening invariant of the ordering harness (below) is written a
second time as a concurrent assertion of the same name, and the harness
defines ``FV_INVARIANTS`` and ``FV_STAMP_INVARIANTS`` itself when ``FORMAL``
is not defined, so the random run checks all 52 of them in every cycle. In
about one stretch of 512 cycles in four, the random run pops only posted
requests and a source links other classes only while it holds fewer than
two of them. Those entries then wait over two epochs of posted pops, which
the aged counts and their invariants need. The run with
``+verilator+seed+1`` reached the cases below (cycles in which each holds).

=====================================================  ======
Ordering invariant case                                Cycles
=====================================================  ======
a list holding every entry                             4141
entry before the tail known in a list of two or more   17314
successor read from the next-pointer store             242
entries aged by two epochs                             1457
entries aging by one epoch                             4733
fenced head waiting for posted requests                3453
evicted IDO stamp live                                 1703
unlinked posted request taken back from the IDO table  224
=====================================================  ======

The target fails when a proof fails, times out (300 s each) or ends
undecided, when the simulation fails, and when a deliberate test bug leaves
its proof passing.

================  ============================================  ==========  ==========================
Proof             Unit and size                                 Engine      Depth
================  ============================================  ==========  ==========================
order-fifo        ``tls_order``, egress 1, sources 0 and 1,     abc bmc3    bounded, 6 steps
                  4 header entries each, one IDO table row
order-hold        as above                                      abc bmc3    bounded, 6 steps
order-pass        as above                                      abc bmc3    bounded, 6 steps
order-unlink      as above                                      abc bmc3    bounded, 6 steps
order-inv_fifo    as above, with the list invariants            abc bmc3    bounded, 6 steps
order-inv_unlink  as above, with the list invariants            abc bmc3    bounded, 6 steps
order-inv_hold    as above, with the list and stamp invariants  abc bmc3    bounded, 6 steps
order-inv_aging   as order-inv_hold                             abc bmc3    bounded, 7 steps
credit-rx         ``tls_credit_rx`` of a downstream port,       smtbmc      unbounded (k-induction)
                  credits of the default build                  bitwuzla
credit-rxbound    as above                                      smtbmc      unbounded (k-induction)
                                                                bitwuzla
credit-partner    ``tls_credit_partner``                        abc bmc3    bounded, 7 steps
partner_out       as above, the two partner bounds alone        abc bmc3    bounded, 6 steps
partner_cycle     as above, one full credit cycle               smtbmc      cover, 8 steps
                                                                yices
pm                ``tls_pm`` with two downstream ports          abc pdr     unbounded
================  ============================================  ==========  ==========================

Step 0 is the reset, so a bounded proof of 6 steps covers five cycles of
traffic.

``make formal-long`` runs the ordering proofs again without a bound, by
k-induction of depth 1 with ``smtbmc boolector`` and a time-out of 1,800 s
each, and ``pass_deep`` runs the properties of ``order-pass`` to a bound of
12 steps with ``abc bmc3``. The unbounded tasks add strengthening invariants
to the harness, which the induction step assumes and checks like any other
assertion. The target is not part of continuous integration because of its
run time.

==============  ===========================  ==================================
Proof           Properties                   Result
==============  ===========================  ==================================
prove_fifo      as order-fifo                proved, 203 s
prove_unlink    as order-unlink              proved, 217 s
prove_hold      as order-hold                proved, 1,303 s
prove_pass      as order-pass                proved, 6 s
pass_deep       as order-pass                no counterexample in 12 steps,
                                             1,840 s
==============  ===========================  ==================================

The times were taken one task at a time on the shared 8-core machine while
other work kept its load average at 10 to 19.

Three tasks take as assumptions invariants that another task proves. This
is sound only where the proving task has no narrower environment, so we keep
the stimulus, the assumptions and the defines that change what the harness
drives the same in all of them. The defines that pick the properties
(``FV_FIFO``, ``FV_HOLD``, ``FV_PASS``, ``FV_UNLINK``, ``FV_UNLINK_POP``) and
those that add the invariants (``FV_INVARIANTS``, ``FV_STAMP_INVARIANTS``)
add only assertions and shadow registers, and every task assumes only the
reset in step 0 and the held choice of the tracked entry. No assumed
invariant depends on one that it helps to prove.

====================================  ==============  ==========================
Assumed invariants                    Proved by       Assumed by
====================================  ==============  ==========================
list invariants, named ``i_``         prove_fifo,     prove_hold, prove_pass,
(31 names, 162 assertions)            prove_unlink    pass_deep
stamp invariants, named ``s_``        prove_hold      prove_pass
(21 names, 153 assertions)
====================================  ==============  ==========================

``a_pass_rules`` follows from the stamp and list invariants in the same
cycle. An entry that is not exempt and has a posted request before it that
it may not pass is fenced with an open fence (``s_fence_cover``), such a
head is not ready (``s_head_ready``), and the tracked entry's posted
requests are the ones its stamp counts (``s_track_before``). So ``prove_pass`` closes at once,
and a fault that breaks the passing rules must break an invariant that
``prove_hold``, ``prove_fifo`` or ``prove_unlink`` asserts. ``prove_pass``
means nothing without them. ``prove_pass`` and ``pass_deep`` also check that
``a_pass_rules`` is the one assertion left, so a name pattern cannot turn it
into an assumption.

A bounded proof deep enough to fill every entry of both sources, unlink one
and drain them needs 12 steps. Step 0 is the reset. A source links one entry
a cycle, so all eight entries are queued after steps 1 to 4, and a link
shows at its head one cycle later. The egress pops one head a cycle, so
with the unlink and the first pop in step 5 the last of the seven remaining
pops comes in step 11. A relink needs an entry of source 1 that is not
queued, so with both sources full it waits for a pop, and its request is
registered before the list takes it. The relinked entry is then queued after
step 7, and the nine pops end in step 13, which needs 14 steps.
``pass_deep`` takes the list invariants as assumptions, because without
them the eighth step alone took 69 s (What the proofs leave out). With them
its eighth step took 19 s, each later step two to four times as long as the
one before, and the twelfth 1,311 s.

The tasks ``inv_fifo``, ``inv_unlink`` and ``inv_hold`` assert the same
invariants from reset in 6 steps, next to the properties of ``order-fifo``,
``order-unlink`` and ``order-hold``. ``inv_hold`` asserts the list and the
stamp invariants alike, since a bounded run needs no assumption. They run
in ``make formal`` and give the deliberate test bugs of the invariants a
proof that fails within a minute. ``inv_aging`` asserts the same as
``inv_hold`` in 7 steps, which one test bug of an aging bound needs
(Deliberate test bugs).

What the proofs show
~~~~~~~~~~~~~~~~~~~~

* Ordering queue. One entry of one source, chosen freely and held, is
  followed through every visit to the egress, together with the entries of
  its list linked ahead of it and the posted requests of its source linked
  before it and still queued. ``order-fifo``: a pop of its list takes it
  exactly when nothing is ahead of it, it is never popped unless queued in
  the class it was linked in, and with nothing ahead it is the head of its
  list with the information it was linked with. So no entry is lost or
  duplicated and each list leaves in link order. ``order-hold``: a posted
  head is always eligible, and any other head with no earlier posted request
  of its source left is eligible, whatever the non-posted list holds.
  ``order-pass``: an eligible head has no earlier posted request of its
  source left, unless it is a posted request, a completion with RO, a UR
  completion relinked after a port reset, or an IDO request or completion
  whose ID differs from that of every earlier posted request still queued.
  ``order-unlink``: once the tracked entry is unlinked it is never popped
  and never shows at any head of its source until it is linked again.
  ``unlink_done_o`` names, one cycle after each unlink, exactly the sources
  whose TLP was still queued here and not popped in the unlink cycle, and
  after an unlink the list's length, head and tail equal the shadow's.
* Ordering invariants. The unbounded tasks tie the unit to the shadow in
  every cycle: each list's count equals the shadow entries of its source and
  class, its head, successor and tail registers name the oldest, second and
  youngest of them with their information, the entry before the tail is its
  predecessor when it is marked known, every next pointer but the tail's
  names the next entry, and the aged and aging counts never exceed the
  count. The P linked and popped counts equal the shadow's, the IDO table
  names the youngest posted request of its ID and its evicted stamp covers
  the other ID, and while a posted request can still be unlinked the undo
  record holds a table that is sound without it. For ``prove_hold`` and
  ``prove_pass`` each entry also carries its stamp and the posted requests
  linked before it, and the invariants bound the distance from the stamp to
  the P popped count by the epochs the entry has seen.
* Credit counters. The harness stands in for the rest of ``tls_credit``: a
  TLP is counted only when ``chk_ok_o`` covers it, and then ends with the RX
  error flag, is dropped or is stored until its credits return. One class,
  chosen freely, carries every event. The harness counts each event that
  moves a counter in shadow counters of the field width: at the receiver the
  credits consumed (counted less taken back) and returned (returns and drops,
  in the cycle the counters see them), and at the partner side the credits
  freed by the partner since the InitFC. The credits outstanding at the
  partner side are kept as three counts, each moved by its own events:
  consumed and neither sent nor refunded, sent and not yet freed, and freed
  but not yet carried by an UpdateFC. With finite credits none of them can
  wrap.
* ``credit-rx`` and ``credit-rxbound``. For each class, the header and data
  room equal their conservation sum, the advertised value less the credits
  consumed plus those returned (``a_rx_hdr_sum``, ``a_rx_data_sum``), and
  never go below zero or past the advertised value (``a_rx_hdr_field``,
  ``a_rx_data_field``). The fields count modulo their width, so either shows
  as a value above the advertised one. With nothing received that has not
  come back, the room equals the advertised value, and once no update is
  owed the last value of each class that the partner took, less the credits
  consumed, equals it too (``a_rx_idle``).
* ``credit-partner``. For each class, the header and data credits shown to
  the egress equal their conservation sum, the InitFC value less the three
  counts outstanding, and a class with no InitFC shows nothing
  (``a_partner_hdr_sum``, ``a_partner_data_sum``). With infinite credits the
  field shows the credits consumed and not refunded, negated. With finite credits they
  never exceed the InitFC value (``a_partner_hdr_field``,
  ``a_partner_data_field``), and with nothing consumed in flight, everything
  freed by the partner and its last UpdateFC delivered, they equal it
  (``a_partner_idle``). A zero InitFC value shows as infinite.
* Both credit proofs also assert invariants that tie the counters to the
  shadow counts and bound the credits outstanding. ``a_rx_invariant`` and
  ``a_partner_invariant`` hold all of them, and each is also asserted by
  name:

  - ``a_rx_count``: the received and allocated counters equal the shadow's
    consumed count and the advertised value plus the returned count;
  - ``a_rx_rest``: the shadow counts of the two inactive classes stay at
    zero;
  - ``a_rx_out_hdr``: the header credits outstanding never exceed the
    advertised value and cover the TLP being received and a drop on its
    way;
  - ``a_rx_fc_link``: an InitFC not yet sent leaves its class owed, and a
    class not owed has its allocated counter in the update register while
    an update of that class waits there, and otherwise in the last value
    the partner took;
  - ``a_rx_drop``: the unit's registered drop equals the harness's drop on
    its way, class and data;
  - ``a_rx_closed``: while the port is closed nothing is owed, no update or
    InitFC is pending, no TLP is in flight and every shadow count is zero;
  - ``a_rx_codes``: the update register and the rotation start never hold
    the unused class code;
  - ``a_rx_data_bound``: the data credits outstanding never exceed the
    advertised value and cover the TLP being received and a drop on its
    way, and no data is stored without a TLP;
  - ``a_partner_link``: the unit's InitFC flags, infinite flags, used and
    limit counters of the active class equal the freed, pending and held
    counts and the partner's last value, and no other class has had an
    InitFC;
  - ``a_partner_rest``: before the InitFC every count is zero, nothing freed
    is left uncarried once an UpdateFC went out, and the InitFC values are
    below half of each field;
  - ``a_partner_hdr_out`` and ``a_partner_data_out``: the credits in flight
    stay below half of the field, with finite credits the three counts
    together never exceed the InitFC value, and no data is pending or held
    without a header.

  The random run must reach, in the active class, a count and a return in
  one cycle, a takeback with data, the header room used up, a TLP refused
  for data credits, a count while a drop and stored data are outstanding, a
  consume and a refund in one cycle, an UpdateFC in the cycle of a consume,
  the partner's header credits used up, its data credits short of a TLP,
  and an owed update while TLPs are both pending and held. For the
  invariants it must reach the receive counts and returns both moved, class
  P at rest while another class moves, an update in flight that is no longer
  owed, a drop on its way, the port closed after a reset, a completion update
  in flight, the partner's limit moved by an UpdateFC, an owed update with
  freed data, and every header and every data credit of the partner
  outstanding.
* L1 coordination. Port 0 raises its L1 request only in the cycle after one
  in which both downstream links showed L1 or were down, no port had work or
  traffic at any of the unit's busy inputs, and no downstream port was
  between the appearance of a reset condition and its reset. For the exit
  bound, a counter of the cycles in which a live port whose link shows L0s
  or L1 holds work (``queued_i``, ``eg_wake_i`` or ``fc_pending_i``) without
  asserting ``pm_exit`` never passes 2. The exit bound of the specification
  (12 cycles from the entry of the TLP's first 256 bits) also covers routing
  outside ``tls_pm``, and 2 cycles is the unit's share, as in the L1
  coordination model.

The receive proof runs as two tasks, because none of yices, bitwuzla and
boolector returned within 4 minutes on the induction step of all receive
assertions together, while each half returns within about 3 minutes. ``credit-rxbound`` asserts
``a_rx_data_bound`` and assumes that every other receive assertion held in
the cycle before, and ``credit-rx`` asserts the others and assumes that the
bound held in the cycle before. The first cycle in which any of them fails
would be a counterexample to one of the two tasks with all its assumptions
met, so together they prove every receive assertion at every depth. The
stored TLPs at the receiver are derived from the shadow counters instead of
being counted a second time, because the induction step did not return while
it had to show that two separately kept sums of the same credits stay equal.

The stimulus rules of the harnesses are:

* ordering: an entry is linked to the egress at most once until it is
  popped, a relink holds until taken and never names a queued entry, and
  only a valid and eligible head is popped. Both egress bits of a link are
  free, so broadcasts are in. A source unlinks only the last TLP it linked,
  at most once, in any later cycle and never in a cycle in which it links.
  The unlink cycle may also hold a pop of the same list, a link of the other
  source and, for source 0, a relink. An unlink of source 1 waits while a
  relink is pending, because the relink joins that source's lists. In the
  switch a forwarded TLP never has its own port in its mask, so egress 1
  sees no unlink of source 1 at all;
* credits: the port opens only with nothing held, a port reset clears what
  was in flight, returns free only stored TLPs, the partner sends one InitFC
  below half of each field after each reset and then its credits allocated,
  the egress consumes only what is shown and each consumed TLP is sent or
  refunded, the partner frees only TLPs it has received, and with infinite
  credits fewer than half of each field are in flight;
* power: the link is down exactly while ``link_up`` is low, enters L0s or
  L1 only after an accept of that request that no later request, reset or
  link down has voided, and may leave it at any time; answers come only to
  an outstanding request, and a reset marker is owed only after a port
  reset.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

``dv/formal/test_bugs.tsv`` lists one deliberate test bug per property, as
the file, its old text and its new text. ``dv/formal/test_bug.py`` applies
each to a copy of ``rtl`` and ``dv/formal`` under the build folder, runs the
proof and requires it to end with a counterexample to one of the row's
assertions, which it reads from the last part of the assertion's
hierarchical name. They are never part of the design. A pop takes only a
head, so an unlinked entry that is popped has always shown at a head first.
fb23 therefore runs the task ``unlink_pop``, which holds
``a_unlink_not_popped`` alone.

fb60 to fb79 each change one line of the RTL so that an invariant of the
unbounded tasks fails, and run the bounded task that asserts it. The
second table below, fb100 to fb129, covers the invariants that these rows
leave out.

====  ================  ==================================================  ==========================================
Bug   Proof             Change                                              Fails on
====  ================  ==================================================  ==========================================
fb1   order-fifo        a link behind a lone head no longer fills the       ``a_fifo_order``, ``a_not_lost``
                        successor register
fb2   order-hold        non-posted links advance the posted stamp           ``a_completion_free``, ``a_progress``
fb3   order-pass        RO lets any class pass posted requests              ``a_pass_rules``
fb4   credit-rx         the overflow check accepts header or data room      ``a_rx_hdr_field``, ``a_rx_data_field``,
                                                                            ``a_rx_invariant``
fb5   credit-rx         a dropped TLP returns no data credits               ``a_rx_data_sum``, ``a_rx_idle``,
                                                                            ``a_rx_invariant``
fb6   credit-partner    a refund adds to the consumed header count          ``a_partner_hdr_sum``,
                                                                            ``a_partner_hdr_field``,
                                                                            ``a_partner_invariant``
fb7   credit-partner    the data credits shown are one short                ``a_partner_data_sum``, ``a_partner_idle``
fb8   pm                upstream L1 waits for one downstream port only      ``a_up_l1_coordinated``
fb9   pm                a queued TLP no longer wakes its port               ``a_exit_bound``
fb20  order-unlink      the unlink answer ignores whether the entry was     ``a_unlink_answer``
                        still queued
fb21  order-unlink      an unlink leaves the tail register as it was        ``a_unlink_list``
fb22  order-unlink      an unlink that empties a list keeps its head        ``a_unlink_not_seen``
fb23  order-unlink      an unlink misses when its list is popped in the     ``a_unlink_not_popped``
      (unlink_pop)      same cycle
fb40  credit-rx         a takeback leaves the header count                  ``a_rx_hdr_sum``
fb41  credit-rx         a takeback subtracts the data of the TLP being      ``a_rx_data_sum``
                        counted
fb42  credit-rx         a drop returns its credits to every class           ``a_rx_hdr_field``
fb43  credit-rx         the data check truncates the TLP's credits to       ``a_rx_data_field``
                        8 bits
fb44  credit-rxbound    the data check accepts one credit too many          ``a_rx_data_bound``
fb45  credit-partner    a refund no longer returns its header credit        ``a_partner_hdr_sum``
fb46  credit-partner    a refund returns the data of the consume port       ``a_partner_data_sum``
fb47  credit-partner    the header credits shown are less the data          ``a_partner_hdr_field``
                        consumed
fb48  credit-partner    the data credits shown add the data consumed        ``a_partner_data_field``
fb60  order-inv_fifo    the list count ignores an unlink                    ``i_count``
fb61  order-inv_fifo    a pop moves the store's read data to the head       ``i_head``, ``i_head_info``
                        instead of the successor
fb62  order-inv_fifo    a link leaves the tail register as it was           ``i_tail``
fb63  order-inv_fifo    a pop reads the next pointer of the head instead    ``i_second``, ``i_second_info``
                        of the successor
fb64  order-inv_fifo    the successor register stays valid when a pop or    ``i_second_source``,
                        an unlink clears it                                 ``i_second_single``
fb65  order-inv_fifo    an emptied list keeps its head valid                ``i_head_valid``
fb66  order-inv_fifo    a link writes the next pointer of the entry before  ``i_next``, ``i_next_info``
                        the tail
fb67  order-inv_fifo    a relinked UR takes the information of the          ``i_head_info``, ``i_second_info``,
                        forwarded link of its source                        ``i_next_info``
fb68  order-inv_fifo    the entry before the tail is set to the linked      ``i_before_tail``
                        entry
fb69  order-inv_unlink  a link never marks the entry before the tail known  ``i_open_before``
fb70  order-inv_fifo    the aged count follows the list length              ``i_aging``
fb71  order-inv_fifo    an emptied list shows an eligible head              ``i_ready_head``
fb72  order-inv_unlink  an unlinked posted request stays in the P linked    ``i_posted_linked``
                        count
fb73  order-inv_fifo    completion pops count as posted pops                ``i_posted_popped``
fb74  order-inv_hold    the IDO table stamps a posted request one short     ``s_ido_table``
fb75  order-inv_hold    the undo record keeps the new stamp instead of the  ``s_undo_sound``, ``s_undo_evicted``
                        one it overwrote
fb76  order-inv_hold    the undo record is dropped a cycle after its        ``s_undo_known``
                        insert
fb77  order-inv_hold    a fenced link waits for one posted request more     ``s_fence``, ``s_head_ready``,
                                                                            ``s_fence_cover``
fb78  order-inv_hold    non-posted links are never fenced                   ``s_unfenced``, ``s_fence_cover``
fb79  order-inv_hold    a link to an empty list ignores a posted pop in     ``s_head_ready``
                        the same cycle
====  ================  ==================================================  ==========================================

fb100 to fb111 change one line of the RTL as well. fb108 to fb111 give
``i_second_info``, ``i_second_single``, ``s_undo_sound`` and
``s_fence_cover`` a row in which they fail alone, because in our runs
another assertion of fb63, fb64, fb75, fb77 and fb78 failed first. fb104
also fails ``s_ido_table`` in the same step. While the last link of a
source is a queued posted request, a table that is sound with its row on
the ID of that request names it as ``s_undo_row`` requires, so a one-line
change that breaks the row breaks ``s_ido_table`` as well.

No change of the RTL can break the invariants that relate only harness
registers to each other: ``i_relink_free``, ``i_started``, the ``i_track_``
and ``i_shadow_`` groups, ``i_open_link``, ``s_track_before`` and the
``s_before_`` group. fb112 to fb127 therefore change one line of the
shadow, tracking or stimulus logic in the copy of the harness
(``dv/formal/tls_fv_order.sv``). Nine of them fail their own invariant
alone. The others also fail invariants or properties that read the same
registers in the same step: fb114 fails both ``i_track_queued`` and
``i_track_unlinked``, fb119, fb120 and fb122 also fail ``i_open_link``,
fb119 also ``i_shadow_place`` and ``a_not_lost``, fb124 also
``a_completion_free`` and ``a_progress``, fb125 to fb127 also
``s_fence_cover``, fb126 also ``s_before_posted``, and fb127 also
``s_fence`` and ``s_head_ready``.

An entry ages only at an epoch, once its source has popped eight posted
requests, and the first epoch falls in step 9 at the earliest, beyond both
bounded depths. fb128 and fb129 age entries without an epoch instead.
fb128 starts an epoch with each posted link and fails ``s_aged_clear`` in
6 steps. ``s_aging_bound`` can fail only for an entry linked after four
posted requests of its source, which takes five links and one more step,
so fb129, which counts every entry as aging, runs ``inv_aging``. Both fail
their invariant alone. No bounded task reaches a real epoch, so there the
aging bounds are checked only by the unbounded tasks and the random run.
With these rows every invariant of the ordering harness has a test bug
that fails it.

=====  ================  ==================================================  ==========================================
Bug    Proof             Change                                              Fails on
=====  ================  ==================================================  ==========================================
fb100  order-inv_fifo    a pop class of the unused code raises the fetch     ``i_fetch_class``
                         flag
fb101  order-inv_hold    an IDO insert ranks its row one behind the newest   ``s_ido_rank``
fb102  order-inv_hold    the undo record names only a row that held the ID   ``s_undo_target``
fb103  order-inv_hold    the undo record keeps the rank one behind           ``s_undo_rank``
fb104  order-inv_hold    an insert leaves the row's live bit as it was       ``s_undo_row``
fb105  order-inv_hold    a link to an empty list stamps the head with the P  ``s_head_stamp``
                         popped count
fb106  order-inv_hold    a link behind a lone head loses its fence bit in    ``s_second_stamp``
                         the successor register
fb107  order-inv_hold    the next-pointer store loses the fence bit          ``s_next_stamp``
fb108  order-inv_fifo    a link behind a lone head takes the information of  ``i_second_info``
                         the head
fb109  order-inv_fifo    a pop of two entries with a link in the same cycle  ``i_second_single``
                         also reads the store
fb110  order-inv_hold    the undo record keeps the new ID instead of the     ``s_undo_sound``
                         one it overwrote
fb111  order-inv_hold    an IDO lookup that matches a live row is never      ``s_fence_cover``
                         fenced
fb112  order-inv_fifo    a relink may name an entry that is still queued     ``i_relink_free``
fb113  order-inv_fifo    reset leaves the last link of every source open     ``i_started``
fb114  order-inv_unlink  an unlink of the tracked entry leaves it queued in  ``i_track_queued``, ``i_track_unlinked``
                         the tracker
fb115  order-inv_unlink  a relinked tracked entry takes the class of the     ``i_track_class``
                         link input
fb116  order-inv_unlink  the tracked link ignores a pop of its list in the   ``i_track_ahead``
                         same cycle
fb117  order-inv_unlink  a relinked tracked entry takes the information of   ``i_track_info``
                         the link input
fb118  order-inv_fifo    the tracker counts every queued entry of its        ``i_track_posted``
                         source as posted
fb119  order-inv_fifo    links with the unused class code are let through    ``i_shadow_class``
fb120  order-inv_fifo    a link in the cycle of a pop of its list is placed  ``i_shadow_place``
                         one too far back
fb121  order-inv_fifo    a relink marks its entry with RO                    ``i_shadow_relinked``
fb122  order-inv_fifo    a link to a list that is not empty shares the       ``i_shadow_distinct``
                         place of the tail
fb123  order-inv_fifo    the open link keeps its IDO bit as RO               ``i_open_link``
fb124  order-inv_hold    the tracker drops one of the posted requests        ``s_track_before``
                         linked before it
fb125  order-inv_hold    an entry counts every queued entry of its source    ``s_before_posted``
                         as posted before it
fb126  order-inv_hold    an entry counts itself among the posted requests    ``s_before_open``
                         before it
fb127  order-inv_hold    with two or more posted requests queued, an entry   ``s_before_prefix``
                         leaves the oldest out
fb128  order-inv_hold    an epoch comes with each posted link instead of     ``s_aged_clear``
                         every eighth posted pop
fb129  order-inv_aging   every entry counts as aging                         ``s_aging_bound``
=====  ================  ==================================================  ==========================================

fb80 to fb91 give each credit invariant a test bug of its own, and each row
names only that invariant, so its proof must fail on it at the first failing
step. Most of these changes also break a sum or a field in the same step. Two
cases need more than a change to the RTL:

* ``a_rx_rest`` and ``a_partner_rest`` read the shadow counts alone.
  ``a_rx_out_hdr`` does too, apart from the overflow check, which would have
  to admit nine NP TLPs (one past the eight advertised), more than the base
  case of the receive proof reaches. A changed header check fails only the
  induction step. So fb81, fb87 and fb89 change the harness instead, to show
  that each assertion can fail.
* A change that lets the egress consume past the InitFC value breaks a sum
  one cycle before the credits outstanding pass it. fb90 and fb91 therefore
  run the task ``partner_out``, which holds ``a_partner_hdr_out`` and
  ``a_partner_data_out`` alone, at 6 steps.

====  ==============  ==================================================  ==========================================
Bug   Proof           Change                                              Fails on
====  ==============  ==================================================  ==========================================
fb80  credit-rx       a count adds two header credits                     ``a_rx_count``
fb81  credit-rx       the harness keeps a one-word TLP as being           ``a_rx_out_hdr``
                      received
fb82  credit-rx       a return no longer leaves its class owed            ``a_rx_fc_link``
fb83  credit-rx       an InitFC sent leaves its class waiting for it      ``a_rx_fc_link``
fb84  credit-rx       a drop returns the data of the count port           ``a_rx_drop``
fb85  credit-rx       a closed port owes every InitFC                     ``a_rx_closed``
fb86  credit-rx       the rotation moves to the inverted class code       ``a_rx_codes``
fb87  credit-rx       the harness returns header credits to every class   ``a_rx_rest``
fb88  credit-partner  the data infinite flag follows the header value     ``a_partner_link``
fb89  credit-partner  the harness accepts an InitFC header value of half  ``a_partner_rest``
                      the field
fb90  credit-partner  a consume takes no header credit                    ``a_partner_hdr_out``
      (partner_out)
fb91  credit-partner  a consume takes no data credits                     ``a_partner_data_out``
      (partner_out)
====  ==============  ==================================================  ==========================================

Run time
~~~~~~~~

``make formal JOBS=2``, pinned to two cores with ``taskset`` on the shared
8-core machine while other work kept its load average near 20, took 126 s
from a clean build folder. A run with two jobs and no pinning took 127 s.
The credit rows were measured again after the credit harness changed, each
task alone with ``make formal-prove-credit-rx`` and the like at a load
average near 20. The ordering rows and fb20 to fb23 were measured again once
the harness drove the unlink, one at a time at a load average near 17. The
invariant tasks, fb60 to fb79 and the Verilator run with the invariant
twins were measured one at a time at a load average of 15 to 19. The whole
target has not been timed again since they were added, and they add about
2 minutes of solver time for the tasks and 7 minutes for the test bugs.
``order-inv_aging`` and fb100 to fb129 were measured one at a time with
``make`` at a load average of 11 to 16, and add about 2 and 12 minutes.
The credit tasks and fb80 to fb91 were measured again after the credit
invariants were named one by one and the partner bound went to 7 steps,
each alone at a load average near 18.

==============================  ==================================
Step                            Time (s)
==============================  ==================================
order-fifo                      14, with the unlink in
order-hold                      7, with the unlink in
order-pass                      6, with the unlink in
order-unlink                    9
order-inv_fifo                  33
order-inv_unlink                28
order-inv_hold                  54
order-inv_aging                 115
credit-rx                       59
credit-rxbound                  56
credit-partner                  54, at 7 steps
partner_cycle                   1
partner_out                     3
pm                              8
Verilator build and run         35, measured alone without pinning,
                                82 with the invariant twins
nine deliberate test bugs       4 to 10 each
fb20 to fb23                    9 to 11 each
25 credit test bugs             3 to 7 each, measured again
fb60 to fb79                    14 to 32 each
fb100 to fb128                  14 to 49 each
fb129                           80, in ``order-inv_aging``
whole ``make formal``           126, before the invariant tasks and
                                the test bugs from fb60 on
==============================  ==================================

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

``credit-partner`` is the one proof left bounded, at 7 steps. The receive
credit counters are proved without a bound in ``make
formal``, and the ordering lists, the unlink, ``order-hold`` and
``order-pass`` by ``make formal-long``. In continuous integration the
ordering proofs stay bounded at 6 steps. Five cycles of traffic link at most
five entries per source, so these bounded proofs never reach the epochs of
the posted stamps (every eight posted pops at four entries), their wrap or
the aging of waiting entries, and no partner credit counter comes near the
end of its field. The 12 steps of ``pass_deep`` leave room for the first
epoch (eight posted pops of one source end in step 9 at the earliest), but
not for the second or the wrap, and no bounded run of the ordering harness
reaches the relink into a full source, which needs 14 steps. These runs of the bounded pass
rules did not reach 12 steps:

* ``abc bmc3`` without assumed invariants, whose first seven steps took 3 s
  and the eighth 69 s, stopped after 2 minutes;
* ``smtbmc yices`` without assumed invariants, whose seventh step took 19 s
  and whose eighth had not returned after 4.6 minutes.

We measured the depth on ``order-hold`` too, with the unlink in, whose
seventh step took 212 s while the eighth had not returned after 7 minutes.
These runs did not decide:

* ``abc pdr`` on the whole ordering harness for 7 minutes at four entries
  and 14 minutes at three, and on the ``order-pass`` task for 8 minutes,
  all before the unlink was driven;
* k-induction of ``order-hold`` with every invariant asserted, with yices
  stopped after 12 minutes, with boolector for 30 minutes and, after the
  eligibility invariant of the head was made exact, with yices for 29
  minutes, and of ``order-pass`` with every invariant asserted and
  boolector, stopped after 25 minutes;
* ``abc pdr`` on the whole credit harness for 8 minutes and on the
  ``credit-partner`` task for 8 minutes.

The stamp invariants are proved by ``prove_hold``, and ``prove_pass`` takes
them as assumptions instead of proving them a second time. The unit
testbench of the ordering queues and the top-level regression cover the
deeper cases in simulation.

``credit-partner`` also stays short of a full credit cycle. The credit
stimulus starts one cycle after the reset, and one
full credit cycle of a class takes 8 steps: the InitFC, a consume of every
header credit, the send, the free, the UpdateFC that carries it, and the
credits shown at the InitFC value again with the limit moved.
``partner_cycle`` covers that trace, which it reaches at step 7, so the
cycle is known to lie within 8 steps. ``make formal`` holds 7 steps of
``credit-partner`` (54 s), which take the counters up to the free but not to
the UpdateFC. The eighth step did not return within 12 minutes with
``abc bmc3``, nor within 20 minutes with ``smtbmc`` and yices, whose seventh
step took 46 s. So the full cycle is reached by the cover alone and no
bounded proof holds it, which is a miss. No bounded run comes near the wrap
of a field, which takes 256 header or 4,096 data credits.

Two earlier attempts did not decide the unbounded proof. K-induction with
``smtbmc`` (yices, bitwuzla and boolector) on the conservation sums and the
invariants together had not returned after 5 minutes, and neither had it
after the held TLPs were derived from the shadow counters and the data bound
was split off as on the receive side. ``abc pdr`` on the data bound alone
stalled in its second frame. Split further, with each group of assertions
asserted alone and assuming that all the others held in the cycle before,
the groups of the link to the RTL, the shadow state and the header bound
proved within 10 s each, and three of the five data terms within 6
minutes. The bounds on the pending and outstanding data had not returned
after 5 minutes, nor had the sums, fields and idle property together in two
runs of 2 minutes.

For the third attempt the partner shadow was rebuilt as it stands now. The
credits outstanding are three counts that cannot wrap with finite credits,
so the bounds are sums of small counts instead of differences of wrapping
counters, and the
conservation sums read the InitFC value less those counts. K-induction of
depth 1 with yices on every partner assertion had still not returned after
300 s. Split into nine groups in the same way, six proved within 1 to 33 s:
the header sum (33 s), both fields, the idle property, the shadow state and
the header bound. The link to the RTL, the data sum and the data bound
returned neither with yices within 120 s nor with bitwuzla within 150 s (the
data sum with bitwuzla was stopped after about a minute). Of the data bound,
the parts on the credits in flight and on data pending or held without a
header proved within 2 s each, while its bound by the InitFC value did not
return within 90 s, with the class free or fixed to P. Each of the three
open groups equates the unit's used and limit counters, which wrap at 12
bits, with sums of the shadow counts. The solvers decide the same step at
the 8-bit header width but not at the data width.

The proofs also leave out:

* more than two sources, more than two egresses in a mask and the IDO
  table with more than one row;
* ``tls_credit_track``, the allocation and free of entries and the glue in
  ``tls_credit`` that decides which TLPs are counted, dropped or stored;
  the harness stands in for them;
* the PME_TO_Ack collection in ``tls_pm`` (the ``pme_ack`` model covers it)
  and the timers' register values, which are free inputs here;
* the time routing takes before a TLP reaches ``queued_i``.

Mutants
-------

``dv/mutants/mutants.tsv`` lists seventy deliberate one-line faults in the
RTL. They are test bugs for measuring the tests and never part of the
design. Each is applied to a copy of the tree and run against the test named
in its row. A mutant counts as killed only when that test ran and failed by
a check or the cycle watchdog. ``scripts/mutants.py`` requires all of these
for a kill:

* a non-zero exit status that is not a signal;
* for a top-level test, the testbench's opening line with the row's test
  name and seed;
* as the first ``%Error`` or ``%Fatal`` line of the log, a check's report
  with its simulation time, as Verilator prints a ``$fatal`` or ``$error``
  of the testbench, a failed assertion of the RTL or the testbench, or a
  cycle watchdog. The testbench's reports of an unknown test name and of a
  build that disagrees with the design are not checks.

Before any mutant is judged, every test of the selected rows runs once on
the unmutated tree and must pass, because a kill by a test that fails
anyway means nothing. A survivor fails the target unless it is waived or
proved equivalent. A row that is neither killed nor survived is reported as
not judged, with its reason, and also fails the target: a build error, a
crash, a wall-clock timeout, an unknown test, a run that never started, a
missing log, a failure without a check's report, or a kill whose test failed
its unmutated run.

``scripts/mutants.py draw`` picks the lines with ``shuf`` and the random
source ``dv/mutants/draw.seed``, and gives each line the first fault of a
fixed list of operators that applies to it, and keeps the kinds close to
half control logic and half data. Later draws only add rows. The table holds
37 control and 33 data rows (per unit from 3 and 3 in ``tls_pm`` to 9 and 6
in ``tls_credit``). The first draw took thirty
rows across the seven units. The second added forty with
``--min-per-file 2``, which first tops up every file of a unit (and of the
top level, ``tls_switch``) to two rows, one of each kind where the file has
both. Files outside the units (``tls_pkg.sv`` and ``rtl/lib``) are not
drawn.

Continuous integration runs every row. Each row names a top-level test
(``top:test:seed-name:build``, with a seed name of
``dv/tests/cases/regression.list``) or the unit testbench of the source
buffer or the ordering queues, and where the test first named in a row let the mutant
survive, the row now names a test that catches it. m13 and m03 survive and
are waived as equivalent, with their reasons in ``dv/mutants/waivers.tsv``.
m15 survives and is proved equivalent by ``dv/mutants/proofs/m15``: a
SymbiYosys miter of the downsizer and its mutated copy, which compares every
output the handshakes qualify (the transmit fields only while
``out_valid_o`` is high) and passes with ``abc pdr``. The script runs such a
proof for a row that has one and survives its test. We tried eqy on m15
first. The fault changes the reset value of ``upper_q``, and eqy proves
matched state without a reset state, so it fails on ``upper_q`` and, with
that register left unmatched, on four partitions whose difference lies only
in states unreachable from reset or in data while ``out_valid_o`` is low.
A proof from reset is needed, so the miter stays. Rows whose line the RTL
no longer holds have left the table and newer draws take their place (m32,
m34 and m35, and m76 for m50, whose line the unlink of failed TLPs
rewrote). m67's reset branch moved down ``tls_msg.sv`` and is not the only
line of its text there, so its row names the new line number.

The forty rows of the second draw were committed before any of them ran.
A full ``.ci/run`` on a fresh clone of the final tree then ran every row of
the table against its test: 67 killed, m15 proved equivalent, m03 and m13
waived, none left. ``make mutants JOBS=3`` under the kill rule above gave
the same result. Each of the 24 tests of the table passed unmutated, and
each of the 67 kills was a testbench check's report or a failed assertion.
Along the way:

* first test too weak: smoke let m36 survive, enum m37, and the cut-through
  error test m55, because none of them reaches the faulty case. The rows now
  name ``mem_down``, ``bus_rewrite`` and ``random``, which kill them;
* new test: m56 (``fail_writing`` of the early failure check inverted on
  its word 0 count) survived ``ct_err`` and ``random``, which never send a
  failed TLP right behind one still being written. ``rx_err_tail`` sends a
  one-beat posted write with the RX error flag right behind each of 200
  max-payload writes from port 0, and the model finds the long write
  poisoned, so it kills m56.

Of the second draw, only m50 has left the table. None is waived, and none
has a proof.

Run time
~~~~~~~~

Most of a mutant's time goes into compiling its testbench. With the compiler
cache holding the unmutated default build, a mutant whose change stays in the
generated files of its own module compiles mostly from the cache, and one
whose change reaches the root class header misses on every file. On the
shared 8-core machine (load average 18 to 25 from other work, three slots,
``ccache`` installed part way through the unit rows) we measured:

==============================================  =========================
Step                                            Time
==============================================  =========================
13 unit testbench rows                          1654 s, about 2 min a row
unmutated default build, empty cache            317 s
12 top-level runs after it, hits and misses     about 1350 s, 1.9 min a row
==============================================  =========================

``make mutants JOBS=3`` ran to its end on this table in 84 minutes, its 24
unmutated runs included, while other work kept the load average of the
shared machine between 15 and 22. Its compiler cache held part of the
unmutated default build at the start. The full ``.ci/run`` with the seventy
rows (eight slots, while synthesis and two layouts shared the machine) took
4215 s from start to end, the mutants finishing last. In continuous
integration the ``test`` target builds the unmutated models first, so the
cache is seeded before the mutants build.

Coverage
--------

``make coverage`` runs the whole regression again, every run of
``dv/tests/cases/regression.list`` in all five builds, with Verilator line
and branch coverage of the RTL and the testbench's covergroups
(``--coverage-line --coverage-user``). It builds in ``build/coverage`` so the
regression's own builds stay as they are, and it stays outside continuous
integration. ``scripts/coverage.py`` merges the data file of every run with
``verilator_coverage --write`` and prints three figures against the
targets of the requirements:

* RTL lines hit, counted once per source line of ``rtl/`` over every
  instance and build (the testbench's lines are not instrumented).
  Verilator places line points in procedural blocks only, so continuous
  assignments and declarations are not in the count.
* RTL branches taken (both arms of every ``if`` and every ``case`` item
  that Verilator instruments).
* functional bins hit, coverpoint and cross bins together.

Verilator's ``get_coverage()`` returns 0 and it ignores ``binsof``, so the
figures are read from the merged data file, the crosses are plain, and
every bin that cannot occur is left out by the exclusion list rather than
in the covergroup. The script fails on a run that left no data file (a
failing run writes none, so a known failure is merged without and still
fails the target), on a line of the file it cannot parse, on a bin of a covergroup it cannot place,
on a covergroup of the functional areas that has no bin in the data, on an
exclusion that matches nothing, on a figure below its target, and on a
cover window (below) that is missing from the data or never hit.
It writes every hole and every exclusion, with its hit count, to
``build/coverage/holes.txt``.

Covergroups
~~~~~~~~~~~

``dv/tb/tb_tls_cover_pkg.sv`` holds the covergroups, and
``dv/tb/tb_tls_cover.sv`` samples them from the port signals of the link
BFMs and from the model at every falling edge. The model's hook is one
call, made as each TLP completes at an egress and before the scoreboard
takes it. Both are compiled only with ``TB_COVER`` defined. Ports are
binned 0 to 4, so the eight-port build adds no bins of its own.

===================  ==========================================================
Group                Bins
===================  ==========================================================
``cg_tlp``           kind (memory read and write with 32-bit and 64-bit
                     addresses, I/O read and write, configuration read and
                     write of Type 0 and Type 1, completion with and without
                     data, messages of each routing) crossed with source port
                     (or the switch itself) and egress port. Broadcast is
                     the message routing of that name
``cg_order``         at each egress, by the model's passing rules: a posted
                     TLP, a completion or a non-posted request passing an
                     earlier non-posted request or completion of its source,
                     a completion with RO and one with IDO passing a posted
                     TLP, a non-posted request with IDO passing one, and a TLP
                     still queued behind a leaving one that it may not pass
                     (posted behind posted, non-posted behind posted with and
                     without IDO, completion behind posted with and without
                     IDO, completion behind completion, INTx change behind a
                     change of the same wire)
``cg_credit``        each class of the partner's credits, as the switch may use
                     them, at zero headers, at zero data, at the advertised
                     values, and infinite, at every port
``cg_owed``          a credit update owed while the link is in L1, by the
                     switch or by the partner, at every port
``cg_power_*``       every link power state seen at a port (down, L0, L0s
                     or L1 request, accept, refuse, L0s, L1, exit, recovery)
                     and the transitions between them, at every port
``cg_retry``         a power request after a refusal, with and without
                     hysteresis
``cg_pme_mix``       PME_Turn_Off taken at port 0 with each mix of awake,
                     sleeping and down downstream ports
``cg_d3hot``         a bridge entering D3hot, and its link in L1 in D3hot
``cg_aer``           every uncorrectable status bit, and the correctable
                     Advisory Non-Fatal bit, set in every bridge by the
                     model's prediction
``cg_err_msg``       ERR_COR, ERR_NONFATAL and ERR_FATAL sent by a bridge,
                     forwarded from below, and masked
``cg_poison``        a copy ended poisoned at each egress, unicast and
                     broadcast
``cg_failed``        a TLP that failed at ingress at each port, ended
                     poisoned at one egress at least, or dropped by every
                     egress (none ended it within 4,000 cycles)
``cg_reset``         each reset kind (power-on, upstream link down, hot reset,
                     downstream link down, Secondary Bus Reset) in each phase
                     (idle, receiving, transmitting, non-posted request
                     outstanding, PME_TO_Ack collection outstanding)
``cg_reset_access``  a TLP taken in the first cycle a port accepts one after
                     each reset kind
===================  ==========================================================

A switch-wide reset takes its phase from every port, and a port reset from
the port itself. A non-posted request is outstanding while the root or the
port's endpoint waits for a completion or one is queued for the port. A
Secondary Bus Reset is told apart from a propagated hot reset by the link
state of port 0 and a 16-cycle margin after a switch-wide reset.

Exclusions
~~~~~~~~~~

``dv/tests/cases/coverage_exclusions.list`` gives every line and bin left
out, with its reason:

=============================================  ==========================================
Left out                                       Reason
=============================================  ==========================================
``ifndef SYNTHESIS`` blocks of ``rtl/``        assertions, their helper registers and
                                               action blocks, which synthesis leaves out
TLP kind bins with the same source and egress  a TLP never leaves by the port it entered
configuration requests from below or from the  answered with UR by the switch, and the
switch                                         switch builds none
memory reads, I/O requests, broadcasts and     the switch builds none
messages routed by address or ID from the
switch
memory writes and route-to-root messages from  the switch sends them upstream only (MSI,
the switch to a downstream port                error messages)
completions with data from the switch to a     requests from below are answered with UR
downstream port                                or CA, without data
route-to-root messages to a downstream port    they leave by port 0 only
broadcasts from a downstream port              unsupported and answered with UR
a poisoned broadcast copy at egress 0          a broadcast leaves by downstream ports
                                               only
INTx and PME_TO_Ack from the root, or to a     they end at the switch, and the switch
downstream port                                sends its own upstream only
INTx from the switch as source                 the model gives an upstream INTx the
                                               port whose wire changed as source,
                                               because it follows that port's writes
a non-posted request passing another           non-posted requests of one source stay in
                                               order in this design
INTx held behind INTx at a downstream egress   INTx messages leave by port 0 only
AER Completer Abort status                     the switch never detects a completer abort
AER ACS Violation status of the upstream       ACS applies at downstream ports only
bridge
=============================================  ==========================================

Cover windows
~~~~~~~~~~~~~

Some tests were written for windows that the ports cannot show they reach.
Each such window has a cover property in the assertion section of the module
whose state defines it, and ``dv/tests/cases/cover_windows.list`` names them
with the test written for each. Verilator records a ``cover property`` under
``--coverage-user`` as a point of kind ``user`` per instance.
``scripts/coverage.py`` sums those over instances and builds, prints a line
per window with its count and the runs that hit it, and fails when a listed
window is missing from the data or never hit, and on a cover property that
the list does not name.

The counts below are the totals of the whole coverage run (Results), over
every run that reached each window, not only the test written for it.

====================================  ===================  =======================================  ===============  =====
Cover property                        Module               Window                                   Test             Count
====================================  ===================  =======================================  ===============  =====
``c_turn_off_reset_before_link``      tls_credit (port 0)  a downstream port in the mask of a       pme_take_reset   4
                                                           PME_Turn_Off taken at port 0 whose
                                                           reset condition appears in the link
                                                           cycle, so it is not open there
``c_turn_off_link_at_ack_request``    tls_pm_ack           a PME_Turn_Off linked in the cycle the   pme_ack_link     3
                                                           answer that completes a collection is
                                                           consumed, so it joins that collection
``c_copy_marks_marker_stale``         tls_pm_ack           a copy given to a port while its         pme_marker_copy  28
                                                           marker is in flight, which makes the
                                                           marker stale
``c_poison_np_held``                  tls_xbar_egress      a non-posted request that ends           reset_poison_np  317
                                                           poisoned before its first beat has
                                                           left, held for its own sent pulse
``c_poison_np_reset_window``          tls_xbar_egress      that request released by its own pulse   reset_poison_np  8
                                                           while a later request still waits for
                                                           its first beat, and a port reset's
                                                           drain beginning before the next pulse
====================================  ===================  =======================================  ===============  =====

Each window was hit in every run of the test written for it:
``c_turn_off_reset_before_link`` once in each run of ``pme_take_reset``,
``c_turn_off_link_at_ack_request`` once in each run of ``pme_ack_link``,
``c_copy_marks_marker_stale`` twice in each run of ``pme_marker_copy``, and
both ``c_poison_np`` windows four times in each run of ``reset_poison_np``,
which has four rounds. So the case of the design review (Changes of the
port reset and PME_TO_Ack round, row 4) is exercised from port 0 and from a
peer, with the read from the same and from the other source. The test holds
port 1's ``tx_ready`` low until the AtomicOp has ended with the RX error
flag, and it prints for each round whether the ports showed the first beat
offered before that end, the read waiting at the poisoned end and the read's
first beat still not taken when port 1 shows its reset. The held-route
tests also hold poisoned requests (``c_poison_np_held``), and
``pme_reset_race``, ``pme_stale_marker`` and ``pme_double_reset`` reach the
PME_TO_Ack windows too.

A copy given to a port in the cycle its reset marker is linked was not hit,
and it cannot occur in this design. A port that owes a marker is not live,
and it opens again no earlier than the cycle its marker link reaches
``tls_pm_ack``. A PME_Turn_Off is routed to the open ports and reaches
``tls_pm_ack`` two cycles later, so a copy follows the marker link by two
cycles at the earliest and marks the marker stale instead, which
``c_copy_marks_marker_stale`` counts. ``tls_pm_ack`` asserts it
(``a_no_copy_at_marker_link``) in every run instead of covering it.

Results
~~~~~~~

``make coverage JOBS=8`` ran every run of the regression list in the five
coverage builds (370 runs) on this RTL in 5 minutes, with no unexpected
failure, on the otherwise idle 8-core machine. The figures below are those
of ``scripts/coverage.py`` over all 370 runs.

====================  ===========  ==================  ======
Figure                Target       Measured            Met
====================  ===========  ==================  ======
RTL lines             90%          99.7% (1553/1557)   yes
RTL branches          90%          99.4% (682/686)     yes
functional bins       90%          99.9% (815/816)     yes
cover windows         every one    5 of 5 hit          yes
====================  ===========  ==================  ======

The bin not hit is a Secondary Bus Reset of an idle downstream port
(``cg_reset``, ``sbr`` by ``idle``). In the run on the RTL before the wake
and ``fc_init_ready`` changes and the review tests, ``aer_enables`` and
``reset_hot_phase`` hit it, and in this run they do not. We have not found
out which change moved it. Every other area of bins stood at 100%.

Before that run, 56 bins had been left by an earlier one and were
hit by tests written for them: ``power_link_down`` and ``reset_up_phase``
(links going down in L0s, in L1 and during a power request),
``reset_core_phase``, ``reset_hot_phase`` and ``reset_up_phase`` (resets of
the whole switch in each phase), ``io_host`` and ``cfg_below`` (I/O toward
port 0, I/O reads from the root, Type 1 configuration passed on below a
bridge), and ``acs_bridges``, ``credit_zero_data``, ``owed_sleep``,
``pme_mix``, ``bcast_poison``, ``overflow_down`` and the three earlier
overflow tests for the rest. A poisoned broadcast copy at egress 0 was
excluded, because a broadcast leaves by downstream ports only.

The four RTL lines not hit are the ASPM machine's move from L0 straight to
exit when work arrives while the link is already low, and the default item
of its case (``tls_pm_port``), and the default item of the AER register
write (``tls_cfg_aer``). The four branches not taken are in ``tls_credit``,
``tls_ingress``, ``tls_ingress_route`` and ``tls_order_ido``, and
``holes.txt`` names each. The merged data and ``holes.txt``, which lists
every hole and exclusion with its hit count, are written to
``build/coverage``.

Continuous integration time
---------------------------

Continuous integration (``.ci/run``) runs ``make lint elab test mutants
formal`` on a fresh clone with an empty compiler cache. Now that every unit
runs at the top level, we aim at half an hour on 8 cores, and a later
machine may have only 2.

Every target of one make shares ``JOBS`` slots (every core unless set), and
make's jobserver hands them out. The regression and mutant scripts take a
slot for each verilation, simulation and proof, and the compiler makes of
all Verilator builds, the unit testbenches' and the cocotb runner's among
them, take theirs from the same jobserver. Lint, elaboration, builds, runs
and mutants therefore overlap, and the machine stays busy until the last
mutant ends. Within a script the builds go first, then the longest runs,
and a mutant's later steps go ahead of the next mutant's build. The
generated C++ is compiled at ``-O1`` instead of Verilator's ``-Os``. A
mutant's run survives by the regression's own check (exit status 0,
``TEST PASSED`` and no ``%Error`` or ``%Fatal`` line) and is killed only by
the rule of the mutant section. Its build and test logs are kept beside the
mutant folders, and those of the unmutated runs in ``baseline``.

Where the time goes
~~~~~~~~~~~~~~~~~~~

Nearly all of it goes into compiling Verilator models. Continuous integration
builds 78 of them: five regression builds, two unit testbenches, the cocotb
model and one testbench for each of the seventy mutants. Simulation is cheap by comparison. The
regression runs took 293 s of CPU time in all (the five known failures not
counted), the longest (``random``) 12 to 19 s each.

One build of the default testbench (``n4_mps256``), made by hand with the
regression's commands and one compiler job while other work loaded the
machine to about 20 on 8 cores:

============================================  ========  ========  ========
Step                                          ``-Os``   ``-O1``   ``-O0``
============================================  ========  ========  ========
verilation, one thread (CPU s)                24.5      24.5      24.5
compilation (CPU s)                           393       257       180
``random`` seed 1 (CPU s)                     11.9      12.1      62.5
============================================  ========  ========  ========

Of the compile time at ``-O1``, the root class (where Verilator inlines the
whole switch and the testbench top) takes about 42%, the testbench classes
and the five port modules about 43%, and the precompiled headers, the
runtime library and the rest 15%. The longest files are the first parts of
the root class (52 s at ``-Os``, 22 s at ``-O1``) and of the test package's
class.

The compiler cache helps only some mutants. It hits where a generated file
and every header it includes match a compile it has seen. The five
regression builds differ in their defines, so among them only the runtime
library hits (10 of 179 compiles in the first run below). Paths are no
obstacle: the compile commands name files relative to the build folder,
``CCACHE_NOHASHDIR`` is set and there is no debug information, so
``CCACHE_BASEDIR`` and ``-fdebug-prefix-map`` change nothing. The generated
text decides. A mutant that leaves every header as it was hits on nearly
every file (m11 in the queue testbench hit 30 of 34 compiles). m02 changes
11 of the 136 generated files, the root class header among them, and every
file includes that header through the precompiled header, so all its
compiles miss apart from the runtime library. With ``-fno-inline`` the same
mutant still changes 49 of 532 files, five headers among them, because
Verilator optimizes across module boundaries.

A killed mutant already stops at its first failure: the testbench ends with
``$fatal`` at its first failing check, and Verilator stops at the first
failed assertion.

Measurements
~~~~~~~~~~~~

Both runs, made when the mutant table held thirty rows, used a fresh clone
with an empty compiler cache and ``JOBS=3`` on an 8-core machine that other
work loaded throughout (load average 10 to 31 in the first run, 5 to 14 in
the second). The first run measured the scripts
before the changes above, one target after another. The second ran ``make
JOBS=3 lint elab test mutants`` as continuous integration does, so its
targets overlap and the table gives the time from the start at which each
one finished.

==========  ===================  ========================
Target      First run, own time  Second run, finished at
==========  ===================  ========================
lint        114 s                85 s
elab        84 s                 177 s
unit        376 s                471 s
regress     2575 s               2594 s
cocotb      404 s                922 s
mutants     not run to its end   3868 s
all         over 3553 s          3868 s
==========  ===================  ========================

With ``JOBS=3`` the old regression script ran two builds of two compiler
jobs each and the old mutant script three builds of two, so the first run
used more than three cores at times. Its mutant target was stopped as it
began, to leave time for the second run, and its total lacks the mutants.
Both runs passed all 142 regression runs apart from the five listed known
failures, and the cocotb test passed. In the second run the compiler cache
hit 1781 of 2949 compiles, and the mutant target killed 27 mutants, proved
m15 equivalent and waived m03 and m13, as the table and its waivers expect.

Those runs missed the ten-minute aim that held before every unit ran at the
top level. The best figure was the second run's 3868 s
(64 minutes) for the whole of ``make lint elab test mutants`` in three
slots, against more than 3553 s for the first run without its mutants. The
time still goes into compiling Verilator models. 1168 of the 2949 compiles
missed the cache: the five regression builds, the unit testbench and cocotb
models, and about six mutants' worth of builds whose headers differ from the
original's, each about 257 s of CPU at ``-O1``. Every one of the 38 builds
also spends about 25 s of one core in verilation. A mutant whose compiles
hit the cache took well under a minute of the three slots, and one that
missed took about four. Because the jobserver keeps every slot busy to the
end, more cores should shorten the run about in proportion, but we have not
measured a run with every core of an idle machine.

The last ``.ci/run``, on a fresh clone of this RTL with an empty home
folder and compiler cache, passed in 984 s: lint (with slang warnings as
errors) and elaboration clean, both unit testbenches, 370 regression runs
with no unexpected failure and an empty known-failure list, the cocotb test
(5 of 5), every proof of ``make formal``, the random run with its invariant
twins and the 84 deliberate test bugs, and the 70 mutant rows with their
unmutated baselines (67 killed, m15 proved equivalent, m03 and m13 waived).
For its first minutes two Verilator builds of a throwaway probe shared the
8-core machine, so the figure does not show the time on an idle machine or
on two cores.
Compiling the Verilator models remains the largest share, as above.
