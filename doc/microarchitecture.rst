Microarchitecture
=================

The switch runs on one clock, ``clk_i``. Port 0 is the x8 upstream port and
ports 1 to N are the x4 downstream ports. Every unit takes the configuration
struct ``CFG`` from ``tls_pkg``, and every type that crosses a unit boundary is
declared there. This note gives the job of each unit and the exact meaning of
the signals between units. What is seen at the switch's own ports is specified
in the interface specification (``interface.rst``).

Units
-----

==================  ==========  ====================================================
Unit                Instances   Job
==================  ==========  ====================================================
tls_xbar_upsize     per dn port pairs 128-bit receive beats into 256-bit words
tls_ingress         per port    word-0 decode, checks, routing, descriptor
tls_credit          per port    header store, payload banks, free lists, credits
tls_order           per egress  linked-list queues per source and class, eligibility
tls_xbar            one         arbitration, read scheduling, crossbar, output FIFOs
tls_xbar_downsize   per dn port splits 256-bit words into 128-bit transmit beats
tls_cfg             one         Type 1 configuration space of every bridge
tls_msg             one         completions built by the switch, generated messages
tls_pm              one         link power, port resets, clock enables
==================  ==========  ====================================================

Conventions
-----------

* Every stream is valid/ready. A word moves in a cycle where both are high.
  Once valid is high, neither valid nor the data may change until the word
  moves. Ready may depend on valid, never the other way round.
* Resets are active low and asynchronous (``rst_ni``). ``port_rst_i`` is a
  synchronous clear of one downstream port and is held for as long as the
  port is in reset. No port accepts a transfer while it is in either reset.
* Control state is reset. RAM and register-file contents are not, and nothing
  reads them before writing.
* A TLP starts in dword 0 of a word. Dword ``i`` of a word is
  ``data[32*i +: 32]``, and every dword holds its four bytes in transmission
  order, first byte in bits 31:24, exactly as the header figures of the PCI
  Express Base Specification draw them.
* Word 0 of a TLP holds the header and the first data dwords. Word ``k`` is
  ``data dwords 8k-h .. 8k-h+7`` where ``h`` is 3 or 4 header dwords.
* Type widths are fixed by the package limits (``ENTRY_W``, ``PORT_W`` and
  so on). Logic is sized by ``CFG`` and the unused high bits are zero.
* Assertions sit at the end of each module inside ``ifndef SYNTHESIS``.

Clocks and gating
-----------------

Each port has a gated datapath clock, ``dp_clk[p]``, enabled by
``tls_pm.dp_clk_en_o[p]``. The upsizer, the ingress and the downsizer run on
it completely. ``tls_xbar`` runs its egress stream state and output FIFO on
``eg_clk_i[e]`` and its arbiters and read schedulers on ``clk_i``. Source
buffers, queues, configuration and power management run on ``clk_i``.

The enable of port ``p`` is the OR of receive valid, ``upsize_busy``,
``ingress_busy``, ``buf_holds``, ``fc_pending``, ``queued``, ``eg_busy`` and
``port_rst``. A module on a gated clock therefore raises ``busy_o`` whenever
it holds anything that must move without a new input.

Main path
---------

1. ``tls_xbar_upsize`` pairs two 128-bit beats into one ``tls_beat_t``. A
   beat with ``eop`` ends the word early. At port 0 the DLL's beats are used
   as they are.
2. ``tls_ingress`` decodes word 0 in three stages and delays the whole word
   stream to match. Its output carries word 0 together with ``tls_desc_t``
   and then the other words. It converts Type 1 to Type 0 in word 0 and, for
   a configuration read of the switch, writes the read data into dword 3 of
   word 0 before passing it on.
3. ``tls_credit`` writes word 0 into the header store entry it allocates and
   the other words into a payload slot. One cycle after the word is taken it
   presents ``link_o`` to every egress.
4. ``tls_order(e)`` appends the entry to the list of ``(source, class)``.
   Its head registers show the head entry, its ``tls_qinfo_t`` and whether
   the ordering rules let it go.
5. ``tls_xbar`` picks a source and class at each egress, checks and consumes
   the partner's credits, and streams the words through the source's read
   port into the egress FIFO.
6. After the last word is read (or the TLP is dropped) the egress sends a
   release to the source, which frees the entry and slot once every egress in
   the mask has released it and returns the credits.

Ingress to buffer
-----------------

``out_desc_o`` is valid with the word that has ``sop``. ``fail`` and
``rx_err`` are valid with the word that has ``eop``. ``fail`` is set when the
TLP ended with the RX error flag or when the received length differs from the
header. ``rx_err`` is set when the RX error flag was present, which means the
DLL will replay the TLP.

==============  ====================================================================
Action          Handling
==============  ====================================================================
ACT_FORWARD     stored and linked at word 0, cut-through
ACT_CPL_GEN     stored and linked at its last word, only without ``rx_err``
ACT_CONSUME     stored and linked at its last word, only without ``rx_err``
ACT_DROP        never stored, its credits are returned at its last word
==============  ====================================================================

A TLP that ends with ``rx_err`` returns no credits and is taken back out of the
received count. A TLP that ends without ``rx_err`` returns its credits when it
is released. Error logging is also deferred to the last word: ``err_o`` of the
ingress fires on the last word of a TLP whose descriptor has an error and
which ended without ``rx_err``. An ingress header error always makes the
action ``ACT_DROP`` for posted requests and completions and ``ACT_CPL_GEN``
with status UR or CA for non-posted requests, except a malformed TLP, which is
always dropped.

The buffer counts received credits per type at word 0. A TLP beyond the
advertised credits is a receiver overflow: it is not stored, it is reported
through ``err_o`` of ``tls_credit`` at its last word, and its credits are not
counted.

Buffer reads
------------

Each source buffer has one read port, driven by the crossbar's read scheduler
for that source. ``rd_req_i.widx == 0`` reads the header store, and word
``k > 0`` reads payload word ``k-1`` of the entry's slot, which sits in bank
``(k-1) mod 2``. Data returns one cycle after ``rd_valid_i``.

The scheduler issues a read only when:

* the word is written: the entry is not the one being written
  (``wr_active_o`` low or ``wr_entry_o`` differs), or ``k < wr_words_o``
  and ``k`` is not the TLP's last word. The last word waits until the
  ingress has finished the entry, because a TLP that arrives longer than
  its header says must end poisoned and not with a clean last word;
* the bank is free: bit ``(k-1) mod 2`` of ``bank_busy_o`` is low (header
  reads never conflict);
* the egress FIFO has room for the word counting reads in flight.

``bank_busy_o`` does not depend on ``rd_valid_i``. At port 0 the writer takes
its bank whenever it has a payload word, so ``bank_busy_o`` shows that bank.
At a downstream port a payload word whose bank is read in that cycle waits in
a holding register and is written in the next cycle with priority, so
``bank_busy_o`` shows the held word's bank. While the holding register is
full, ``in_ready_o`` is low. A word counts in ``wr_words_o`` only once it is
in the RAM.

``aborted_o[h]`` is set when entry ``h`` ended with ``fail`` and stays set
until the entry is freed. It is set in the same cycle the entry stops being
the one written. Payload words beyond the header's length are not written.
An entry is freed, and its credits returned, only after its last word has
arrived and every egress in its mask has released it. A port reset ends the
entry being written as failed with ``rx_err``.

Links and queues
----------------

``link_o`` carries the source, entry, egress mask and ``tls_qinfo_t``.
``tls_order(e)`` takes a link when ``egress_mask[e]`` is set. Entries of a
source are unique, so a list never overflows. Each order keeps, per source, a
next-pointer store indexed by the source's entries, which it alone writes.
Broadcast entries from port 0 therefore have one next pointer per egress.

Head outputs are registered. After ``pop_valid_i`` for ``(src, cls)`` the new
head of that list appears one cycle later at the earliest, so a one-word TLP
can leave every second cycle from one list and multi-word TLPs leave back to
back. The crossbar never pops a head that is not valid.

Eligibility, per source and egress:

* P heads are always eligible.
* Every P popped (sent or dropped) counts in a P-started counter. An NP or Cpl
  takes a stamp at link time equal to the count of P linked before it from
  the same source to the same egress, and is eligible once the P-started
  counter has reached its stamp.
* A Cpl with RO set takes no stamp.
* An NP or Cpl with IDO set waits only for the last earlier P whose requester
  ID equals its ``ido_id``. For an NP ``ido_id`` is its requester ID; for a
  Cpl it is its completer ID. The order keeps the last P per ID in a table of
  ``CFG.ido_ids`` entries per source. When the ID is not found it waits for
  the newest P evicted from that table, which is never later than the P it
  must wait for.
* ``ACT_CPL_GEN`` entries sit in the Cpl list of the egress equal to their
  source and ``ACT_CONSUME`` entries in the P list of egress 0.

The posted counters are modular, and an NP or Cpl that waits behind a blocked
head while a long posted stream passes would see its stamp wrap. Each NP and
Cpl list therefore counts, for its oldest entries, how many quarter-range
steps of the P-popped counter they have seen. An entry that has seen two has
waited long enough and is eligible, and a head stays eligible once it is.
Table rows and the newest evicted P carry a flag that is cleared when that P
is popped, so an old stamp is never compared after a wrap either.

Crossbar
--------

Each egress arbiter takes eligible heads, chooses a source by weighted round
robin (``arb_weight_i[e][s]`` grants in a row, zero meaning one), then a class
by rotation over P, Cpl and NP among the eligible heads of that source that
have credits. A head passes the credit check when the partner shows one header
credit and ``dcred`` data credits of its class, or infinite ones.
``ACT_CONSUME`` heads need no credits. Generated messages from ``tls_msg``
compete at egress 0 as one more source with P class, no data credits.

A granted TLP consumes its credits through ``eg_consume_*`` in the grant
cycle. Its words leave in order, and the last word's dword count is
``last_dwc``. An ``ACT_CPL_GEN`` TLP reads word 0 of its entry, shows it on
``cpl_req_word_o[e]`` with ``cpl_status_o[e]`` and sends ``cpl_word_i[e]``
instead (four dwords with data, three without).

* A head whose entry is aborted before it starts is popped and released with
  no credits.
* A TLP whose entry is aborted after its first word left ends with a word
  that has ``eop`` and the poison flag (``err`` of ``tls_beat_t``), and its
  credits are refunded through ``eg_refund_*``.
* When ``eg_hold_i[e]`` is high no new TLP starts at egress e, and
  ``eg_wake_o[e]`` is high while an eligible head waits there.
* When ``eg_drain_i[e]`` is high the egress pops P and Cpl heads and releases
  them without credits or transmission. NP heads are released the same way.
* An ``MRdLk`` granted from source 0 locks egress e to source 0 until an
  Unlock message from source 0 passes it.
* At egress 0 an ``ACT_CONSUME`` head is popped, shown on ``consume_o`` for
  one cycle, and released.

Configuration access
--------------------

Only the upstream ingress issues configuration requests, and only for a
request that ended without ``rx_err`` or a length error. ``cfg_req_valid_o``
is a one-cycle pulse, ``tls_cfg`` answers with a one-cycle
``cfg_rsp_valid_o`` one to four cycles later, and the ingress issues nothing
else and forwards no later TLP until that answer. A write is applied and
visible on ``route_o`` by the cycle of its answer. No later TLP may have read
``route_i`` before that cycle, so words behind the request are held ahead of
the routing stage or decoded again.

Internal source
---------------

``tls_msg`` builds completions combinationally from the request's word 0:
Fmt and Type Cpl (CplD for a successful configuration read), the request's
TC, attributes, requester ID and tag, the completer ID of the bridge that
answers, status, byte count and lower address as the interface specification
states. Messages it generates are one word, with four header dwords.

Power and resets
----------------

``tls_pm`` holds ``port_rst_o[p]`` for a downstream port while its link is
down, while its bridge's Secondary Bus Reset bit is set, and while its
partner is in hot reset. ``port_live_o[p]`` is high when the link is up and
the port is not in reset. Port 0 never has ``port_rst_o`` set, because
upstream link down or hot reset resets the whole switch through the core
reset. ``eg_hold_o[e]`` is high whenever the link of port e is not in L0 and
from the cycle a power request is raised until it is refused or the link is
back in L0. A port reset clears the egress lock of that port.

Memories
--------

Every array sits behind one of two wrappers in ``rtl/lib``: ``tls_ram_1p``
(one port) and ``tls_regfile_1r1w`` (one write and one read port). Read data
is registered and valid in the cycle after the read, and nothing else may be
assumed of it. A register-file read of the address written in the same cycle
returns the old contents.

Arrays of 4,096 bits or less are built from flops. When ``TLS_ASAP7`` is
defined, as in ``make synth``, larger arrays are tiled from the PDK's fake
macros, and the clock gate wrapper becomes the ICGx1 cell with ``test_en_i``
on its scan enable:

======================  ========  =======
Macro                   Ports     Bits
======================  ========  =======
fakeram7_256x256        1RW       256x256
fakeram7_64x256         1RW       64x256
fakeram_256x128         1RW       256x128
fakeregfile_128x64      1R1W      128x64
fakeregfile_64x64       1R1W      64x64
fakeregfile_32x46       1R1W      32x46
======================  ========  =======

At elaboration a wrapper chooses, among full rows of one macro and at most one
shallower tail row, the tiling with the least macro area (LEF footprint).
Columns split the width, and the unused top bits of the last column are
written as zero. The row is the address above the main macro's address bits,
and a row index registered at the read steers the read data. Write masks are
held at all ones.

The default build maps its arrays as follows:

======================================  ============  =================================
Array                                   Depth x bits  Macros
======================================  ============  =================================
payload banks, port 0 (two)             256 x 256     1 fakeram7_256x256 each
payload banks, ports 1 to 4 (two)       128 x 256     1 fakeram7_256x256 each
header store, port 0                    76 x 256      4 fakeregfile_128x64 side by side
header store, ports 1 to 4              36 x 256      4 fakeregfile_64x64 side by side
next pointers of source 0, each egress  76 x 68       2 fakeregfile_128x64 side by side
next pointers of sources 1 to 4         36 x 66       flops
======================================  ============  =================================

This is 40 macros in all: 10 fakeram7_256x256, 14 fakeregfile_128x64 and 16
fakeregfile_64x64. The simulation models of the macros and of the
gate cell are in ``rtl/lib/asap7`` and listed in ``rtl/lib/asap7/models.f``.
A Verilator build with ``+define+TLS_ASAP7`` and that list runs the macro
path. The wrapper testbench (``dv/unit/tls_ram``) checks both paths against
its own memory model over shapes of the source buffer and some odd ones.

Synthesis
---------

``make synth`` synthesizes the default build (four downstream ports,
256-byte payload) for ASAP7 and times it at 533 MHz before placement. It is
outside continuous integration, takes about an hour (most of it in ABC) and
runs three steps:

1. The wrapper testbench on the macro path.
2. The synthesis step of OpenROAD-flow-scripts in ``$FLOW_HOME`` with
   ``syn/config.mk`` (slang front end, ``-noabc``, the macros as additional
   LEF and Liberty files, corners WC and BC) and ``syn/constraint.sdc``. Its
   work folder is ``build/synth``. A later layout run reuses both files.
3. OpenSTA with ``syn/sta.tcl`` on the netlist: setup at the slow corner (WC)
   and hold at the fast corner (BC), with ideal clocks and no wire load.

============================  ==============================================
Constraint                    Value
============================  ==============================================
clock ``clk_i``               1875 ps
input delay, max and min      562.5 ps and 93.75 ps (30 and 5 percent)
output delay, max and min     562.5 ps and 0 ps
``rst_ni`` paths              false, it only reaches the reset synchronizers
============================  ==============================================

Recovery and removal checks are switched off in this run, because the reset
nets have no buffer tree until placement. Every data pin is timed. The fake
macros have one timing corner, which is used at both.

The target prints the cell count, the macro count and the worst setup and
hold slack. It fails when the wrapper testbench fails, when synthesis or
timing stops, and when the cell count, a macro, the slack figures or the path
table are missing. Negative slack is reported, not failed on. The reports are
in ``build/synth/timing``:

=======================  ================================================
File                     Contents
=======================  ================================================
``summary.txt``          worst and total negative slack, setup and hold
``setup_paths_wc.tsv``   worst 300 setup endpoints of each path group
                         (input, output, core) with slack and logic levels
``unit_slack_wc.tsv``    worst setup endpoint of each unit
``hold_paths_bc.tsv``    50 worst hold endpoints
``setup_detail_wc.txt``  full reports of the 20 worst setup paths
``check_setup.txt``      unclocked, unconstrained and looped pins
=======================  ================================================
