Interface specification
=======================

Telesto-PCIe is a PCI Express Gen4 switch core with one x8 upstream port and N
x4 downstream ports (N = 4 in the default build, 2 and 8 in test builds). It
forwards TLPs cut-through over one virtual channel, with TC0 to TC7 all mapped
to VC0. Every port ends at its data link layer: the core exchanges whole TLPs,
flow-control credits and a link-power handshake with a DLL and LTSSM outside
it. The switch appears to software as N+1 PCI-to-PCI bridges. Function 0 is
the upstream bridge and the downstream bridges are devices 0 to N-1 on the
upstream bridge's secondary bus.

This document states everything that can be seen at the ports and in the
registers, and it is complete enough to write a reference model from. Port 0
is the upstream port and port p (1 to N) is the downstream port whose bridge
is device p-1.

Build parameters
----------------

The build is selected by two macros, ``TLS_NUM_DSP`` (N) and ``TLS_MPS`` (the
largest Max_Payload_Size in bytes).

===========  =======  ====================================================
Macro        Default  Values
===========  =======  ====================================================
TLS_NUM_DSP  4        2, 4, 8
TLS_MPS      256      128, 256, 512
===========  =======  ====================================================

The core runs on one clock, ``clk_i``, with a target of 533 MHz. ``rst_ni``
is an active-low asynchronous reset. ``test_en_i`` forces every clock gate
open and is held low in normal operation.

Ports
-----

The top is ``tls_switch``. The upstream port is a pair of structs,
``up_req_i`` (DLL to switch) and ``up_rsp_o`` (switch to DLL), and each
downstream port d (port p = d+1) is ``dn_req_i[d]`` and ``dn_rsp_o[d]``. The
struct types are type parameters whose defaults are ``tls_up_req_t``,
``tls_up_rsp_t``, ``tls_dn_req_t`` and ``tls_dn_rsp_t`` in ``tls_pkg``. The
upstream data path is 256 bits (8 dwords) and a downstream one 128 bits (4
dwords). Otherwise the two are the same.

Request struct (DLL and LTSSM to switch):

==============  =======  =========================================================
Field           Width    Meaning
==============  =======  =========================================================
rx_valid        1        a receive beat is offered
rx_sop          1        first beat of a TLP
rx_eop          1        last beat of a TLP
rx_dw_count     4 / 3    valid dwords in this beat, 1 to 8 (upstream) or 1 to 4
rx_err          1        on the last beat: the DLL discards this TLP and replays it
rx_data         256/128  dword i in bits 32i+31 to 32i
tx_ready        1        the DLL takes the transmit beat offered
fc_in_valid     1        a flow-control value from the link partner
fc_in_init      1        the value is an InitFC (1) or an UpdateFC (0)
fc_in_type      2        0 posted, 1 non-posted, 2 completion
fc_in_hdr       8        header credit value
fc_in_data      12       data credit value
fc_out_ready    1        the DLL takes the credit value offered
link_up         1        the data link layer is up
link_state      3        0 down, 1 L0, 2 L0s, 3 L1, 4 recovery, 5 hot reset
pm_accept       1        one-cycle pulse: the power request is accepted
pm_refuse       1        one-cycle pulse: the power request is refused
hot_reset       1        hot reset received (upstream port only)
==============  =======  =========================================================

Response struct (switch to DLL and LTSSM):

==============  =======  =========================================================
Field           Width    Meaning
==============  =======  =========================================================
rx_ready        1        the switch takes the receive beat offered
tx_valid        1        a transmit beat is offered
tx_sop          1        first beat of a TLP
tx_eop          1        last beat of a TLP
tx_dw_count     4 / 3    valid dwords in this beat
tx_poison       1        on the last beat: the DLL nullifies this TLP
tx_data         256/128  dword i in bits 32i+31 to 32i
fc_out_valid    1        a credit value of this port is offered
fc_out_type     2        0 posted, 1 non-posted, 2 completion
fc_out_hdr      8        header credits allocated (modulo 256)
fc_out_data     12       data credits allocated (modulo 4096)
fc_init_ready   1        the port can take InitFC values and traffic
pm_req          2        0 none, 1 L0s, 2 L1, held until accepted or refused
pm_exit         1        request to return the link to L0, held until L0
hot_reset_out   1        hold the link partner in hot reset (downstream only)
==============  =======  =========================================================

Streams
~~~~~~~

The receive stream, the transmit stream and the credit stream are valid/ready
handshakes. A beat moves in a cycle where both are high. Once valid is high,
the sender keeps valid and the data stable until the beat moves. Both the
receive and the transmit stream may have idle cycles anywhere, also between
the beats of one TLP. The switch forwards cut-through, so a TLP arriving
slower than its egress drains leaves with gaps.

A TLP starts in dword 0 of a beat and occupies consecutive dwords. Every
dword holds its four bytes in transmission order, the first byte in bits 31
to 24, exactly as the header figures of the PCI Express Base Specification
draw them. TLP formats follow the cocotbext-pcie package. Message codes are
those of the PCI Express Base Specification. TLP prefixes are not supported. A TLP with TD set carries its digest dword, which is forwarded
and never checked.

Flow control
~~~~~~~~~~~~

The switch advertises fixed credits per type, the same in every build. After
each reset of a port, once ``fc_init_ready`` is high, the first three credit
values it sends are the P, NP and Cpl InitFC values, in that order. Every later
value is an UpdateFC carrying the current credits allocated of one type, sent
when that value changes. Values may be coalesced, so only the last value of a
type counts. The switch returns the credits of a TLP once every egress it
was sent to has read it out of the buffer into its output FIFO, or has
dropped it. That is at the latest when the DLL takes its last beat, and can
be earlier, while the TLP still waits in an output FIFO for ``tx_ready``.

A received TLP takes one header credit and, when Fmt bit 1 is set,
ceil(Length/4) data credits, and it returns the same. This holds for every
Fmt and Type, reserved ones included. Completion types take Cpl credits.
Messages take P credits, and so does any other type with data except I/O,
configuration and AtomicOp requests. Every other TLP takes NP credits.

============  ==============  ===============
Credits       Upstream port   Downstream port
============  ==============  ===============
P header      112             56
P data        1024            512
NP header     16              8
NP data       4               4
Cpl header    112             56
Cpl data      1024            512
============  ==============  ===============

Posted and completion credits each cover a 1 us credit round trip at the
port's full rate on their own, and the header credits cover 1 us of 128-byte
TLPs. Completions of 64 bytes are limited by the header credits to about 61%
of the rate at that round trip.

The switch keeps the first 256 bits of a TLP in a header entry and the rest in
chunks of 64 bytes, so a TLP of ``d`` dwords (header, data and digest) takes
``floor(ceil(d/8) / 2)`` chunks. The first 256 bits of a TLP enter the buffer
only when a header entry and that many chunks, counted from the header's
Length and TD, are free. Ahead of the buffer every port holds five words of
256 bits in its decode pipeline, and a downstream port one more word in its
width converter. The port keeps taking beats into these while the first 256
bits wait, so for want of buffer room ``rx_ready`` falls only when they are
full.

At port 0 a configuration request also stops the words behind it ahead of
the decode stages until the switch has answered it, because a write can
change the routing of the TLPs that follow. Only two words wait there, so a
run of configuration requests can hold ``rx_ready`` low at the first beat of
a TLP while the buffer has room. The guarantee on ``rx_ready`` below leaves
this wait out.

The buffer of each port is sized so that every mix of TLPs within the
advertised credits fits, together with four TLPs discarded for ``rx_err`` that
egresses had already chosen to send when the failure became known.
``rx_ready`` is therefore never low at the first beat of a TLP that fits the
credits while at most four such TLPs are held. This holds while the DLL
delivers TLPs no faster than its link carries them, counting each TLP's
framing. A non-posted request among them that an egress has begun to offer is
held until its first beat has left that egress, so while links stall more than
four can be held, and a TLP can then wait inside the port for those links.

=====================  =========  =========  =========
Buffer per port        MPS 128    MPS 256    MPS 512
=====================  =========  =========  =========
upstream entries       244        244        244
upstream chunks        460        672        688
downstream entries     125        125        125
downstream chunks      236        346        362
=====================  =========  =========  =========

A failed TLP holds its entry and chunks only until every egress that had
chosen it before the failure was known has ended or dropped it. It never
waits in a queue (Checks and error outcomes). A TLP of at most eight dwords
that fails is never queued and holds nothing. A downstream port's entries
include one that only its reset uses.

A TLP that needs more credits than the switch has allocated minus those it
has received is a receiver overflow. It is dropped and logged as a fatal error
at that port, and it has no other effect (a PME_Turn_Off dropped so is
answered by nothing). A TLP that ends with ``rx_err`` is discarded silently and does
not count against the credits, because the DLL replays it.

The DLL delivers the partner's InitFC values with ``fc_in_init`` set, one per
type, after each link up and each time ``fc_init_ready`` rises, and UpdateFC
values afterwards. An InitFC value of zero means infinite credits, for the
header and data values separately. The switch transmits a TLP only when the
partner shows enough credits of its type: one header credit and ceil(Length/4)
data credits for a TLP with data. It transmits nothing of a type whose InitFC
it has not received.

Link power
~~~~~~~~~~

The switch requests a low-power state by driving ``pm_req`` until
``pm_accept`` or ``pm_refuse`` pulses. After an accept the LTSSM moves
``link_state`` to L0s or L1. The switch requests the way back by driving
``pm_exit`` until ``link_state`` shows L0. While ``link_state`` is not L0 the
switch starts no TLP on that port, and the DLL keeps ``tx_ready`` low.
A reset of the port or of the whole switch ends an outstanding request
without an answer: ``pm_req`` falls in the cycle after the reset condition
appears. ``link_up`` low means the data link layer is down. Power management
is covered in its own section below.

Routing
-------

Every rule below reads the bridge registers as they are when the TLP is
decoded. B0 is the upstream bridge and Bp the bridge of downstream port p. A
memory address hits Bp when it lies inside Bp's memory window or its 64-bit
prefetchable window, and a window is empty when its base is above its limit.
I/O addresses use the I/O windows. Where several downstream bridges match one
row of the tables below, the TLP goes to the lowest-numbered of their ports.
For memory and I/O requests only bridges with Memory Space (I/O Space) Enable
set match.

Memory, AtomicOp and I/O requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================  ==============================================
Case                          Outcome
============================  ==============================================
from port 0, hits Bp          to port p, if B0 and Bp have Memory Space (I/O
                              Space) Enable set, else UR
from port 0, hits no Bp       UR
from port s, Bus Master off   UR
from port s, hits peer Bp     to port p (Bp Memory Space Enable needed, else
                              UR). With P2P request redirect set at Bs, to
                              port 0 if B0 has Bus Master Enable set, else UR
from port s, hits Bs          UR
from port s, inside B0's      UR
windows, hits no Bp
from port s, anything else    to port 0, if B0 has Bus Master Enable set, else
                              UR
============================  ==============================================

MRdLk from port 0 is routed as a memory read and locks the egress it is sent
to until an Unlock message from port 0 passes that egress. While locked, the
egress sends only TLPs from port 0. A reset of the port clears the lock of its
egress. MRdLk from a downstream port is UR. Completions that the switch builds
for requests from a locked port, and messages it generates for that port, wait
until the Unlock has passed the egress.

Configuration requests
~~~~~~~~~~~~~~~~~~~~~~

Configuration requests are accepted only at port 0. At a downstream port they
are UR.

=========================================  ==================================
Request                                    Outcome
=========================================  ==================================
Type 0, function 0                         completed by the upstream bridge
Type 0, other function                     UR
Type 1, bus = B0 secondary, device d < N,  completed by the bridge of port
function 0                                 d+1
Type 1, bus = B0 secondary, other          UR
Type 1, bus = Bp secondary, device 0       converted to Type 0, to port p
Type 1, bus = Bp secondary, device > 0     UR
Type 1, Bp secondary < bus <= Bp           to port p unchanged
subordinate
anything else                              UR
=========================================  ==================================

A Type 0 configuration write captures the upstream bridge's bus and device
numbers from the request's target ID. Register bits 7 to 0 are the first byte
of a configuration data dword, so they sit in bits 31 to 24 of that dword on
the port, and First BE bit 0 enables them. A poisoned configuration write to
the switch is not applied, gets a UR completion and is logged as Poisoned TLP
Received. A configuration write to the switch is applied before any later TLP
from port 0 is routed.

Completions and ID-routed messages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target bus is the requester ID's bus of a completion, or bits 31 to 24 of
dword 2 of an ID-routed message.

==========================================  =================================
Case                                        Outcome
==========================================  =================================
from port 0, bus inside Bp's bus range      to port p
from port 0, anything else                  dropped, unexpected completion
                                            (messages: UR)
from port s, bus inside a peer's range      to that peer, or to port 0 when
                                            P2P completion redirect is set at
                                            Bs and RO is clear
from port s, target ID is a bridge of       dropped, unexpected completion
the switch
from port s, bus inside Bs's own range      dropped, unexpected completion
from port s, anything else                  to port 0
==========================================  =================================

A downstream bridge whose secondary bus number is 0, or above its subordinate
bus number, claims no bus. The IDs of the bridges are {captured bus, captured
device, 0} for the upstream bridge and {B0 secondary bus, p-1, 0} for the
bridge of port p, with the values in effect when the TLP is decoded, or, for
a completion built by the switch, when its egress builds it, at most four TLPs
before it leaves. A bus range is [secondary, subordinate].

Messages
~~~~~~~~

==============================  ==============================================
Routing                         Outcome
==============================  ==============================================
to root complex (000)           from port s to port 0. ERR_COR, ERR_NONFATAL
                                and ERR_FATAL are forwarded only when Bs has
                                Bridge Control SERR# Enable set, and dropped
                                silently otherwise (Error messages below).
                                At port 0: dropped, UR
by address (001)                as a memory write
by ID (010)                     as a completion, above
broadcast from root (011)       from port 0 to every downstream port whose
                                link is up and that is not in reset; at a
                                downstream port: dropped, UR
local (100)                     Assert_INTx and Deassert_INTx from a
                                downstream port are collected (INTx below).
                                Other local messages are dropped silently
gather to root (101)            PME_TO_Ack from a downstream port is
                                collected (power management below). Anything
                                else is dropped, UR
110 and 111                     malformed
==============================  ==============================================

Ports that are down or in reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A TLP routed to a downstream port that is not live is ended at ingress. A
non-posted request gets a UR completion, a posted request is dropped and
logged as UR, and a completion is dropped silently, unlogged even when it is
poisoned. A downstream port is live while its link is up, it is not in reset,
the effects of its last reset (see Resets) have been queued behind its earlier
posted requests to port 0, and every TLP queued for it, or taken for it at
another port, before that reset has been dropped or answered. After a short
reset with a long queue the port therefore comes back some cycles after its
reset condition ends. A TLP sees a port as live or not as it was when the port
the TLP arrives on took its first 256 bits, however long the TLP then waits
ahead of the buffer. At a downstream port the first 256 bits are taken in the
cycle the second beat of the TLP is taken, or its only beat for a TLP of at
most four dwords.

Power state D3hot
~~~~~~~~~~~~~~~~~

A memory or I/O request that enters through a bridge in D3hot, or that is
routed to a bridge in D3hot, is UR. Configuration requests and messages are
not affected.

ACS
~~~

ACS is controlled from the vendor-specific capability of each downstream
bridge. With source validation on, a request from port s whose requester bus
lies outside Bs's bus range is an ACS violation: a non-posted request gets a
CA completion and a posted one is dropped. P2P request redirect and P2P
completion redirect send peer traffic to port 0 as stated above. The switch
does not forward redirected traffic back down by itself.

Checks and error outcomes
-------------------------

The switch checks the header of every TLP. A TLP that fails a header check is
ended at ingress and is never forwarded.

===============================================  ==========================
Check                                            Class
===============================================  ==========================
reserved Fmt or Type, or a TLP prefix            malformed
payload longer than the ingress bridge's         malformed
Max_Payload_Size
memory request crossing a 4 KB boundary          malformed
(memory reads and writes, not AtomicOps)
Length 1 with Last BE nonzero, or Length above   malformed
1 with First BE or Last BE zero (memory reads
and writes, not AtomicOps)
I/O or configuration request with Length not 1,  malformed
TC not 0, Last BE nonzero or Attr nonzero
message with routing 110 or 111                  malformed
received length differs from the header          malformed
routing outcome UR above                         unsupported request
ACS source validation failure                    ACS violation
completion outcome above                         unexpected completion
credits exceeded                                 receiver overflow
EP set in a received TLP                         poisoned TLP received
===============================================  ==========================

=====================  ======================================================
Class                  Outcome
=====================  ======================================================
malformed              dropped, whatever its type, credits returned
unsupported request    non-posted: UR completion; posted: dropped
ACS violation          non-posted: CA completion; posted: dropped
unexpected completion  dropped
receiver overflow      dropped, no credits counted or returned
poisoned TLP received  forwarded unchanged
=====================  ======================================================

Every error is logged in the AER registers of the bridge of the port that
received the TLP and reported by message as the register section states
(Error logging). A TLP with two errors is logged once, for the one the PCI
Express Base Specification ranks first (UR before Poisoned TLP Received). The
table gives each class's Uncorrectable Error Status bit, its default severity,
and when it counts as an advisory non-fatal error instead of an uncorrectable
one.

=====================  ===  ========  =====================================
Class                  Bit  Severity  Advisory when its severity bit is 0
=====================  ===  ========  =====================================
poisoned TLP received  12   0         always
completer abort        15   0         non-posted request (never detected)
unexpected completion  16   0         always
receiver overflow      17   1         never
malformed              18   1         never
unsupported request    20   0         non-posted request
ACS violation          21   0         never
=====================  ===  ========  =====================================

A posted request here is a memory write or a message, as Fmt and Type of
header dword 0 say, and every other TLP counts as non-posted. The logged
header is the first four dwords of the TLP as received. A memory request
that crosses a 4 KB boundary, for example, sets bit 18 and Fatal Error
Detected. When bit 18 is unmasked, it also logs its header if the status bit
that First Error Pointer names was 0 before this error, and it sends ERR_FATAL
when Fatal Error Reporting Enable or Command SERR# Enable is set.

A TLP that ends with ``rx_err`` is never logged, never answered and never
counted, even if its header failed a check, because the header may be the
corrupted part.

An error is logged, and counts as made, 5 cycles after the last beat of its
TLP is taken at port 0 and 6 cycles after at a downstream port. Its status
bits read set from that cycle on. This holds for a forwarded poisoned TLP as
well, and a receiver overflow is logged one cycle later. A TLP dropped at
ingress, logged or not, returns its credits in the same cycle. A request that
the switch answers with UR or CA returns them as a forwarded TLP does, once
its completion has been read into its own port's output FIFO. For a TLP that
waits ahead of routing (Flow control), all of this happens later by the
length of its wait.

A TLP whose received length differs from its header, or that ends with
``rx_err``, may already be in transmission at one or more egresses. Each such
egress ends it with ``tx_poison`` on its last beat, and its data is
meaningless. A TLP ended with ``tx_poison`` does not consume the partner's
credits. An egress that has not offered the TLP's first beat by the third
cycle after the failing last beat was taken at ingress sends nothing of it,
and an egress that offered it later than that is in error.

The same holds for a broadcast, per egress. A failed TLP that no egress has
offered is therefore dropped at every egress, and a failed broadcast that
some egresses have offered is dropped at all the others. In both cases:

* a TLP that no egress had chosen to send when its failure became known is
  freed within a few cycles of its last beat, and a TLP of the wrong length
  then returns its credits as a malformed TLP ended at ingress does (with
  ``rx_err`` they are never counted);
* a TLP that egresses had chosen returns its credits (wrong length) or frees
  its buffer space (``rx_err``) once every such egress has dropped it or
  ended it poisoned. An egress that has not offered its first beat drops it
  without waiting for partner credits, L0 or ``tx_ready``;
* a TLP that ended with ``rx_err`` leaves each egress of its route exactly
  once without poison, as its replay;
* a failed TLP is not held behind the queued TLPs of its egresses. Failed
  TLPs waiting behind a non-posted request that has no credits, however
  many, never hold ``rx_ready`` of their port low, so the port's later
  posted requests and completions still pass that request.

Completions built by the switch
-------------------------------

The switch completes configuration requests addressed to its own bridges and
answers UR and CA with completions of its own. Each is sent on the port the
request came from.

==============  =============================================================
Field           Value
==============  =============================================================
Fmt, Type       CplD for a successful configuration read, CplLk for an MRdLk,
                else Cpl
Length          1 for CplD, else 0
TC, Attr, tag   copied from the request (10-bit tag)
Completer ID    the addressed bridge's ID for a successful configuration
                request, otherwise the ID of the bridge of the port that
                received the request. The upstream bridge's ID is zero
                until a Type 0 configuration write has been captured
Status          SC, UR (001) or CA (100)
BCM             0
Byte count      memory read: Length x 4 minus the first-BE and last-BE
                offsets (Length 1 uses First BE for both, and First BE 0
                with Length 1 counts 1); anything else: 4
Lower address   memory read: address bits 6 to 2 and the first-BE offset in
                bits 1 to 0; anything else: 0
Requester ID    copied from the request
Data            the register value for a configuration read
==============  =============================================================

A configuration read returns the register as it was after every earlier
configuration write from port 0 and before any later one.

Ordering
--------

Ordering is kept for each pair of source port and egress port. Between
different sources the order at an egress is free, and the egress arbiter
chooses the source by weighted round robin with the weights in the egress
bridge's vendor-specific capability.

For TLPs from one source to one egress:

=====================  ==========  ==============  ========================
Later TLP \\ earlier    Posted      Non-posted      Completion
=====================  ==========  ==============  ========================
Posted                 never       may pass        may pass
Non-posted             never (1)   free            free
Completion             never (2)   may pass        never within one request
                                                   (3), free otherwise
=====================  ==========  ==============  ========================

1. A non-posted request with IDO set may pass an earlier posted request with
   a different requester ID.
2. A completion with RO set may pass any earlier posted request. A completion
   with IDO set may pass an earlier posted request whose requester ID differs
   from the completion's completer ID.
3. Split completions of one request keep their order.

Non-posted requests between themselves stay in order in this design, and so
do completions that may pass each other by the rules, but a model must not
rely on it. A posted request never waits for a blocked non-posted request or
completion, and a completion never waits for a blocked non-posted request.
A non-posted request that has credits is not starved by a continuous stream
of posted requests or completions, because the egress rotates over the three
classes.

A broadcast message from port 0 keeps its place among the posted requests of
port 0 to each egress. Collected messages (INTx and PME_TO_Ack) take effect
in order behind the posted requests of their port that went to port 0 before
them. The messages the switch then sends are generated messages, so later
TLPs of that port may pass them.

Interrupts
----------

Assert_INTx and Deassert_INTx from the device behind port p set and clear
that port's virtual wire x (A to D). The wire is mapped to upstream wire
(x + p - 1) mod 4, and the upstream wires are the OR over all ports. When an
upstream wire changes, the switch sends Assert_INTx or Deassert_INTx for it
from port 0 (4-dword header, routing 100, code 0x20 + w or 0x24 + w for wire
w), with the upstream bridge's requester ID. An Assert for a wire that is
already set, or a Deassert for one that is clear, changes nothing.

A wire takes a message in order behind the posted requests its port sent to
port 0 before it. A set and clear of an upstream wire that both happen
before the switch has sent the first change are still sent, as Assert then
Deassert (or the reverse). At most two changes of one upstream wire wait to
be sent, and a third cancels the oldest two, so the wire's last level always
reaches port 0.

When a port is reset, its wires are released behind its earlier posted
requests to port 0, and any upstream wire that falls as a result is
deasserted as above. Interrupt Disable in the bridges' Command registers does
not affect forwarded INTx, and no bridge raises INTx of its own (Interrupt
Pin reads 0). The bridges' own interrupts are MSI (Hot-plug events and MSI in
the register section).

Error messages
--------------

ERR_COR, ERR_NONFATAL and ERR_FATAL are sent from port 0 with the requester
ID of the bridge that detected the error, under the reporting enables in the
register section (Error logging). Error messages received at a downstream
port are forwarded under that bridge's Bridge Control SERR# Enable and set
its Received System Error (Received error messages in the register section).

Messages and MSI writes generated by the switch are one TLP each, with TC 0,
tag 0 and attributes 0. Messages have a 4-dword header and Length 0, and they
carry the requester ID in effect in some cycle between their request and their
departure. One message of each kind is pending per bridge (per wire for INTx),
and a request for a kind already pending is merged into it. When several are
pending they leave in this order: errors by severity (fatal first) and then by
port, the PME_TO_Ack, INTx wires A to D, and MSI by port. The order is decided
when port 0's egress chooses the next message, one cycle before it leaves (or
earlier, while port 0's link returns to L0), so a request that is made in that
cycle or later leaves after the chosen message. Their order against forwarded
TLPs is free.

Power management
----------------

Each port has an ASPM machine. ASPM is enabled per port by the Link Control
ASPM Control field of its bridge, which resets to disabled. The entry timers,
the hysteresis and the clock gate enable are in the vendor-specific
capability.

Idle and entry
~~~~~~~~~~~~~~

* A port is idle for L0s when nothing is queued or being sent on its egress
  and no credit update is owed. It is idle for L1 when in addition its ingress
  buffer is empty and nothing is being received.
* After L0s Entry Timer idle cycles the port requests L0s, and after L1 Entry
  Timer idle cycles it requests L1. When both timers run out in the same
  cycle, the port requests L1. A refused request is retried after Hysteresis
  cycles, and neither state is requested in between.
* A port in L0s whose L1 timer runs out leaves L0s and then requests L1,
  because L1 is entered from L0.
* A bridge in D3hot lets its port request L1 as soon as the port is idle for
  L1, without the L1 timer and whatever its ASPM Control field holds. Port 0
  still waits for the downstream ports as below.

Upstream L1
~~~~~~~~~~~

The switch is idle when every port is idle for L1 and no downstream port is
between the appearance of a reset condition and the end of its drain (see
Resets). Port 0 requests L1 only when the upstream L1 timer has run out
counting from the cycle the switch went idle, and every downstream port is in
L1 or down in the cycle before the request. A downstream port is in L1 when
its link shows L1 after an accepted request, and it is down only while its
link is down, its bridge's Secondary Bus Reset is set or its link is in hot
reset. A port whose link has just come up counts as awake, even before the
switch takes it out of reset.

With the reset timer values and a partner that accepts within 4 cycles, port
0 requests L1 within 32 cycles of the switch going idle. This holds also when
the last TLP had to wake a downstream port.

Wake and exit
~~~~~~~~~~~~~

* A TLP for a port in L0s or L1 makes the port assert ``pm_exit`` within 12
  cycles of the cycle the TLP's first 256 bits have entered the switch (the
  exit bound). Routing needs those bits, which at a downstream port take two
  beats. The TLP is held, never dropped.
* The exit bound assumes that the TLP is routed without waiting. A TLP that
  waits ahead of routing, behind a TLP of its port that has no buffer room
  (Flow control) or behind a configuration request at port 0, is routed
  only when that wait ends, and the 12 cycles then count from its routing.
  Buffer room can wait for stalled links, so the port can stay in L0s or L1
  for as long as those links stall.
* A credit update owed by a port in L0s or L1 makes it assert ``pm_exit``
  within 12 cycles of the cycle the credits are returned (Flow control), so
  at the latest 12 cycles after the last beat of the TLP that frees them is
  taken at the last egress of its route.
* Traffic entering a downstream port wakes port 0 before it is routed. A
  downstream port leaving L1 also wakes port 0 from L1 (port 0 in L0s leaves
  it when a TLP for it arrives). Port 0 then asserts ``pm_exit`` within 12
  cycles of the first cycle the downstream ``link_state`` shows a state other
  than L1.
* While a request is outstanding the port holds its egress and keeps
  ``pm_req`` up until the partner answers. If the partner accepts and a TLP
  has arrived meanwhile, the port enters the state and asserts ``pm_exit`` at
  once. If the partner refuses, the TLP leaves in L0.
* After ``pm_accept`` the link may show L0 for some cycles before it shows the
  low state. The switch does not take that L0 as the end of an exit.

PME_Turn_Off and PME_TO_Ack
~~~~~~~~~~~~~~~~~~~~~~~~~~~

PME_Turn_Off from port 0 is broadcast to every live downstream port, behind
the posted requests of port 0 to that port. A port owes a PME_TO_Ack from the
cycle its copy is queued. A port answers in one of two ways:

* its PME_TO_Ack is taken at port 0, in order behind its earlier posted
  requests to port 0, including any PM_PME;
* it is reset after it began to owe, and the reset takes effect in the same
  order. A reset that began before its copy was queued answers nothing, even
  if its effect reaches port 0 after the copy was queued.

When every port that owes has answered, the switch sends one PME_TO_Ack from
port 0 with the upstream bridge's requester ID. Every PM_PME a port sent
before its answer therefore reaches port 0 before that PME_TO_Ack. When no
port owes one, because no downstream port was live or every port that would
have owed had begun a reset before its copy was queued, the switch sends the
PME_TO_Ack at once, unless an earlier collection is still outstanding, which
then answers both.

* A PME_TO_Ack from a port that owes none, and a reset of a port while no
  PME_Turn_Off is outstanding, are dropped without effect.
* A port that comes up after the PME_Turn_Off was queued owes nothing. Nor
  does a port whose reset began between the routing of the PME_Turn_Off and
  the queuing of its copy, because that copy is dropped unsent.
* A PME_Turn_Off that arrives while an earlier one is still being collected
  adds its ports to the same collection, so one PME_TO_Ack answers both.
* A PME_Turn_Off discarded with ``rx_err`` may already have been queued. Its
  replay is queued again, and the ports owe one answer. A malformed
  PME_Turn_Off is logged and answered by nothing, and one that arrives
  longer than its first 256 bits opens no collection.
* A collection that completes before the PME_TO_Ack of an earlier one has
  been sent may share that PME_TO_Ack. It always does while port 0 lacks the
  posted credits to send it.

PM_PME and D3hot
~~~~~~~~~~~~~~~~

PM_PME from a downstream port is forwarded to port 0 and wakes that link. A
bridge in D3hot passes only configuration requests and messages.

Clock enables
~~~~~~~~~~~~~

Each port's datapath has a clock enable that is off whenever the port holds
nothing. For measurement it is visible in the top as ``dp_clk_en[p]``. It is
on while the port receives, while its upsizer or ingress pipeline holds a
word, while a TLP is queued for its egress or being sent, during the drain of
a port reset and its first cycle in reset, and while the bridge's clock gate
enable bit is clear. A credit update owed or TLPs held in the source buffer
do not keep it on.

Model
~~~~~

Two Murphi models check these rules at the level of messages, and ``make
model`` runs them with rumur outside continuous integration, together with
the two ordering models described in Verification, section Models.

L1 coordination
^^^^^^^^^^^^^^^

The model of L1 coordination (``l1_coord``) has port 0 and two downstream
ports, which are interchangeable, so rumur explores each state once up to
their exchange. It checks that a port holding work in L1 asserts ``pm_exit`` within
two cycles, that nothing is lost, that port 0 requests L1 only when both
downstream links are in L1 or down and nothing is queued or owed, that
exactly one PME_TO_Ack follows each PME_Turn_Off and only after every port
that owed has answered, with every PM_PME sent before the answer ahead of
it, that an answer never reaches a port that has no request up, and that
from every state the switch can drain and reach L1.

Against the earlier logic the model found five faults, which the rules above
close:

* a downstream port whose link had just come up counted as down for upstream
  L1;
* a downstream port whose link had just gone down counted as down at once,
  so port 0 requested L1 while the port's reset marker was about to be
  queued;
* a reset marker with no PME_Turn_Off outstanding counted as an
  acknowledgement;
* a reset marker queued before the PME_Turn_Off stood in for a later answer;
* the collection waited only for live ports, so a port reset after it began
  to owe let the PME_TO_Ack pass its queued PM_PME.

The model leaves out the following, which the top-level tests cover:

* cycle timing, so the exit bound is checked as two cycles from the first
  cycle that sees the work, not as 12 cycles, and the 32-cycle upstream
  bound is not checked;
* L0s, and the entry timers of the downstream ports, which run out at their
  first idle cycle;
* credits, TLP data, and traffic beyond one TLP from the root to a
  downstream port followed by one PME_Turn_Off, one PM_PME from a downstream
  port and one downstream link failure;
* Secondary Bus Reset, hot reset, D3hot and a reset of the whole switch.

Second resets, second PME_Turn_Off rounds and Secondary Bus Reset are in the
PME_TO_Ack model below, without L1.

PME_TO_Ack collection
^^^^^^^^^^^^^^^^^^^^^

The model of the collection (``pme_ack``) follows the mechanism of the
microarchitecture notes (Power and resets, Reset marker) with two
downstream ports, again a scalarset. It contains:

* the root, which sends two PME_Turn_Off messages, the second possibly
  before the first is answered, with the routing, the take by port 0's
  buffer (which keeps only the ports still live) and the link one cycle
  later as separate events;
* per port, two resets, each by a link failure or by Secondary Bus Reset
  (link up during the drain), each going through its drain, the rise of the
  port reset and its end, with the need for a marker decided when the
  condition appears (a marker unless the previous one is still owed);
* per device, one PM_PME and one PME_TO_Ack for every copy it receives,
  sent only while the port has credits (no marker owed or held);
* per port, the P queue toward port 0 as one FIFO of PM_PME, PME_TO_Ack and
  reset markers, and one marker entry, so a marker owed while the previous
  one is held is linked only after that one is released, and a marker may
  be linked at any time after it is owed;
* the owes bits, stale marking, the pending flag and the PME_TO_Ack waiting
  in the internal source, where a second request merges.

Every event is one rule, so the events of one cycle are explored in every
order. For the checks, a port owes from the link of a copy while it is not
in a reset (a copy linked during a drain is dropped with it), and it answers
when its PME_TO_Ack is taken at port 0 or when a marker is taken whose reset
began after the port began to owe. A second copy to a port that already owes
does not start the debt again. The model checks that:

* a PME_TO_Ack is requested only with a PME_Turn_Off outstanding, and never
  before every port that owes has answered;
* no PM_PME sent before its port's answer is still queued when the
  PME_TO_Ack is requested;
* the marker of a reset that began before the port's copy was queued never
  clears the owes bit;
* once every queue has drained, no owes bit or pending flag is set and every
  PME_Turn_Off has been answered, and a state where nothing can move is an
  error unless everything has drained;
* a message that its receiver does not expect is an error.

The run also fails if one of its cover points is never reached. They are a
second reset of a port, a reset that begins while a stale marker is held, a
reset condition between the routing and the take of a PME_Turn_Off and
between the take and the link, a port named at routing that is not live at
the take, a port not live while its marker is owed, a PME_Turn_Off with no
live port during a collection, a second PME_Turn_Off joining a collection, a
marker that answers, a PM_PME sent before its port answers, and two
collections sharing one PME_TO_Ack.

Six switches in the model restore parts of the mechanism as the
microarchitecture notes described it before the faults of the design review
(section Port reset answers and PME_TO_Ack collection) were fixed. ``make
model`` clears each one alone and requires the model to fail with the error
below. With all six cleared the model fails first on row 6.

================================  ====  ==================================================
Switch cleared                    Row   First error found
================================  ====  ==================================================
``PENDING_ON_FORWARD``            5     both ports begin a reset between routing and take,
                                        and no PME_TO_Ack leaves once everything has
                                        drained
``PENDING_ON_DROP``               6     a PME_Turn_Off with no live port is answered
                                        before the ports that owe from the first one
``MARKER_WHEN_HELD``              3     a copy makes the held marker stale, a second reset
                                        of the port needs no marker, and its owes bit
                                        stays set
``NOT_LIVE_WHILE_OWED``           4     a copy is linked while the marker is owed, and
                                        that marker clears the owes bit
``NOT_LIVE_WHILE_DRAINING``       none  a copy linked in the drain of a second reset,
                                        after it was decided that the reset needs no
                                        marker, makes the held marker stale, and the
                                        owes bit stays set
``STALE_ONLY_WHERE_OWED``         9     a copy for one port makes the other port's
                                        answering marker stale, and its owes bit stays set
================================  ====  ==================================================

The model cannot see cycles, and it relies on the design for three
things:

* The link follows the take by one cycle, so a port in its mask may see its
  reset condition appear in between but not the end of its drain.
* A link that sets the pending flag in the cycle a PME_TO_Ack is requested
  leaves the flag set, so that its collection is not lost.
* A copy given to a port in the cycle its marker is linked makes that marker
  stale.

The model leaves out credits and TLP data, the posted requests ahead of the
copies, the replay of a PME_Turn_Off discarded with ``rx_err``, a malformed
PME_Turn_Off, the length of the drain, L1, and a reset of the whole switch.

Run time
^^^^^^^^

``make model`` must finish within five minutes. It compiles the checkers two
at a time, runs each model with two threads and then the six fault runs of
``pme_ack`` two at a time with one thread each, so it keeps to two cores.
The figures below come from one run of ``make model`` on the shared 8-core
machine while other builds ran (load average about 13), timed with ``date``
before and after. An earlier run at a load average of about 20, when
``pme_ack`` had no take step and 886,690 states, took 211 s.

==========================  ==========  =============  ==========
Step                        States      Earlier        Time (s)
==========================  ==========  =============  ==========
compiling four checkers                                18
``order_msg``               441,655     7,066,440      10
``order_pipe``              31,229      31,229         1
``l1_coord``                1,308,332   2,225,851      89
``pme_ack``                 1,560,842                  20
six fault runs                                         32
whole ``make model``                                   170
==========================  ==========  =============  ==========

Each fault run stopped at its error within 121,000 states.

The earlier state counts are those of the models before the changes below.
Their checkers, run alone on one thread at a load average of about 25, took
557 s (``order_msg``) and 412 s (``l1_coord``). No bound was reduced and no
property removed:

* ``order_msg`` kept the partner credit of each class as state that could
  change at any time. A credit only allows a send, so it is left out and a
  head may be sent in any state. The same states are reached, and the
  property that posted TLPs are never blocked is now checked in all of them.
  The IDs are a scalarset. Deadlock detection now requires every TLP to end.
* ``l1_coord`` makes the downstream ports a scalarset, so the root's TLP may
  go to either of them. The tags that only the PME_TO_Ack checks read are
  set to one value once the round that reads them is over. About half of its
  time is the proof of its two liveness properties, which rumur does on one
  thread after the search.
* ``pme_ack`` has no event for the return of the marker entry to the free
  list. A marker may be linked at any time after it is owed, which already
  covers every time the entry could come back.

Resets
------

==========================  ============================================================
Event                       Effect
==========================  ============================================================
``rst_ni`` low              everything, sticky bits included
upstream ``link_up`` low    the whole switch except sticky AER bits, and a hot reset
                            on every downstream port (below)
upstream ``hot_reset``      the whole switch except sticky AER bits, with
high                        ``hot_reset_out`` of every downstream port high in the
                            same cycles as ``hot_reset``
upstream ``link_state`` is  the whole switch except sticky AER bits, and a hot reset
hot reset                   on every downstream port (below)
downstream ``link_up`` low  port reset of that port
Secondary Bus Reset set     port reset of that port, with ``hot_reset_out`` high while
in Bp's Bridge Control      the bit is set
Secondary Bus Reset set     port reset of every downstream port, with ``hot_reset_out``
in B0's Bridge Control      of each high while the bit is set
downstream ``link_state``   port reset of that port
is hot reset
==========================  ============================================================

The three upstream events are the conditions of the whole-switch reset. Every
port closes in the cycle one of them appears, and the core registers are
cleared from the next cycle. During any reset of a port, and until the port
opens again, its ``rx_ready``, ``tx_valid``, ``fc_out_valid`` and
``fc_init_ready`` are low. Sticky fields do not change from the cycle after
a condition appears until the core leaves reset, so an error is either logged
whole (status bit, First Error Pointer and header log) or not at all, and a
write to a sticky field either takes effect or not.

We count the cycles after a condition from the first cycle without it as
cycle 1. For ``rst_ni`` cycle 1 is the cycle in which it rises. The table
gives the cycle in which ``rx_ready`` is first high again, whatever the
length of the condition. The core leaves reset one cycle before port 0
opens. When conditions overlap, the later figure applies. The downstream
figure holds for a port whose own link is up and shows L0 from cycle 1 on.

===================================  ======  ===============
Condition                            Port 0  Downstream port
===================================  ======  ===============
``rst_ni`` low                       7       8
upstream ``link_up`` low             5       6
upstream ``hot_reset`` high          5       6
upstream ``link_state`` hot reset    5       6
===================================  ======  ===============

An upstream DL_Down (``link_up`` low) or the hot reset link state sends a hot
reset on every downstream port. ``hot_reset_out`` of every downstream port is
high in each cycle that has a cycle with upstream ``link_up`` low or
``link_state`` hot reset among the three cycles before it. It therefore rises
in the cycle after the condition appears, stays high for at least three
cycles and falls in cycle 4 as counted above, the cycle in which the core
leaves reset when no other condition holds. The switch does not look at the
link for this while ``rst_ni`` is low or in cycles 1 and 2 after it rises. The downstream partners then go through their hot reset, and each
downstream port is in a port reset of its own while its link is down or
shows hot reset, so it opens later than the table gives.

A port reset has these effects:

* A TLP the port was receiving is discarded. TLPs it had received completely
  are still forwarded.
* A TLP the port was transmitting is abandoned, and the DLL discards it.
* TLPs queued for the port are dropped. A non-posted request among them gets
  a UR completion from the switch, sent on the port it came from, unless that
  port has itself been reset since the switch received the request. Such a
  request gets nothing, so no completion reaches the device that came up
  after that reset. A TLP counts as queued until the DLL has taken its first
  beat. A non-posted request whose first beat was taken before the reset is
  abandoned with no completion, and its requester's completion timeout ends
  it. TLPs dropped from the queue are not logged. Nothing routed to the
  port before its reset condition appeared is sent on the port after the
  reset, however long it waited on its way to the queue. A non-posted
  request among those is answered as if it had been queued.
* The partner's credits are forgotten, and the port waits for new InitFC
  values.
* The port's INTx wires are released, and a PME_TO_Ack it owes counts as
  returned, both in order behind its earlier posted requests to port 0. A
  reset that begins before these effects of the previous reset of the same
  port have been queued adds none of its own. Every later reset adds its own,
  even while the earlier effects still wait at port 0, because the port may
  have set wires or begun to owe since.
* ``fc_init_ready`` falls in the cycle the reset condition appears and stays
  low until the reset has ended, every TLP the port received before it has
  left the switch, every TLP another port took for it before the reset has
  been dropped or answered, every non-posted request dropped from its queue
  has been answered or discarded, and the effects above have been applied. A
  TLP taken for it can wait ahead of the buffer of its own port for room
  (Flow control), so this can wait for stalled links at other ports, with no
  bound. The port's credits then start from their advertised values.

A TLP that the port was still receiving is handled at the egresses as one
that ends with ``rx_err`` in the cycle the reset condition appears (Checks and
error outcomes), except for the bound. An egress that has not offered its
first beat by the ninth cycle after that cycle (the tenth at a downstream
egress) sends nothing of it.

A port reset starts with a drain of 8 cycles from the appearance of its
condition. The drain lasts longer while a TLP the port has received
completely is still on its way into the switch, so that it is forwarded as
stated above. A condition that goes away during the drain still resets the port
for at least one cycle. Every rule here that speaks of a reset beginning
means the appearance of its condition.

The first beat a port takes after any reset is the first one offered while
``rx_ready`` is high. The DLL may hold a beat on ``rx_valid`` across the end
of a reset, and it is taken then.

Where requests meet
-------------------

=========================================  ====================================
Requests                                   Outcome
=========================================  ====================================
TLPs from several ports to one egress      weighted round robin over sources;
                                           order between sources is free
TLPs from one port to one egress           the ordering table above
a configuration write to the switch and    later TLPs from port 0 see the new
later TLPs from port 0                     value, except a port reset that the
                                           write starts (next row)
a configuration write that sets Secondary  a TLP whose first 256 bits port 0
Bus Reset and later TLPs from port 0 for   took before the reset condition
the port it resets                         appeared, including those taken
                                           while the write waited for its
                                           answer, sees the port live. It is
                                           dropped with the port's queue, not
                                           logged, and a non-posted request
                                           gets a UR completion (Resets)
a configuration write and TLPs entering    a TLP whose first 256 bits are
downstream ports                           complete at its port 17 or more
                                           cycles after the write's last beat
                                           sees the new value, one complete
                                           before that beat the old value, and
                                           one in between either. A TLP that
                                           waits ahead of routing for buffer
                                           room (Flow control) is decoded
                                           when the wait ends and can see
                                           either value, however early it
                                           was complete
a configuration read and write to the      performed in arrival order
same register
a TLP queued for an egress and a window    routed by the value at its decode
or bus number rewrite
a broadcast and unicast TLPs from port 0   posted order at each egress
two egresses reading one source buffer     both complete, order between them
                                           free
a TLP for a port and that port's L1 entry  held; the port enters L1 if the
                                           partner accepts and leaves it at once
a TLP for a port and that port's reset     the reset outcome above for a TLP
                                           whose first 256 bits are complete
                                           8 or more cycles after the reset
                                           condition; an earlier one may be
                                           forwarded or ended at ingress
a configuration write that starts a port   free order at port 0
reset and the UR completions of the
requests that reset drops, against that
write's own completion
PME_Turn_Off and earlier posted writes     writes first
to one port
a PM_PME and PME_TO_Ack from one port      the PM_PME reaches port 0 first
generated messages and forwarded TLPs      free
at port 0
=========================================  ====================================

Performance
-----------

Latency is counted from the cycle the first beat of a TLP is taken at its
ingress to the first cycle its first beat is offered at its egress, with
credits available and ``tx_ready`` high.

==========================================================  ==========
Target                                                      Figure
==========================================================  ==========
posted max-payload writes from port 0 spread over four      95% of the
downstream ports, credits available                         offered beats
uncontended cut-through latency, either direction           16 cycles
idle ports' clock enables off, one downstream port at half  95% of
load, after their entry timers expire                       cycles
upstream L1 requested after the switch goes idle            32 cycles
posted max-payload writes from every downstream port to     95% of its
port 0 at their link rate, credits available                link rate
==========================================================  ==========

Port 0's link rate is a 256-bit beat in 63 of 68 cycles and a downstream
port's a 128-bit beat in 63 of 68 cycles, the share of a 533 MHz clock that
126 Gb/s and 63 Gb/s take.

Registers
---------

.. include:: registers.rst
