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

====================  ===========  ====================================================
Unit                  Instances    Job
====================  ===========  ====================================================
tls_xbar_upsize       per dn port  pairs 128-bit receive beats into 256-bit words
tls_xbar_early_fail   per port     receive failures on their way to the source buffer
tls_ingress           per port     word-0 decode, checks, routing, descriptor
tls_credit            per port     header store, payload chunks, free lists, credits
tls_order             per egress   linked-list queues per source and class, eligibility
tls_xbar              one          arbitration, read scheduling, crossbar, output FIFOs
tls_xbar_downsize     per dn port  splits 256-bit words into 128-bit transmit beats
tls_cfg               one          Type 1 configuration space of every bridge
tls_msg               one          completions built by the switch, generated messages, MSI
tls_pm                one          link power, port resets, clock enables
====================  ===========  ====================================================

Conventions
-----------

* Every stream is valid/ready. A word moves in a cycle where both are high.
  Once valid is high, neither valid nor the data may change until the word
  moves. Ready may depend on valid, never the other way round. There are two
  exceptions. The offer of generated messages to egress 0 can be withdrawn
  (Internal source). A port's edge closes in the cycle a reset condition
  appears, before the units behind it are reset (one cycle later for a
  whole-switch reset, after the drain for a port reset), and takes away a
  receive beat offered to the upsizer or to port 0's ingress and a transmit
  beat offered to the DLL. The edge then stays closed until that reset. The
  stream assertions of ``tls_ingress``, ``tls_xbar_upsize`` and ``tls_switch``
  allow exactly this.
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
buffers, the early failure check, queues, configuration and power management
run on ``clk_i``.

The enable of port ``p`` is the OR of receive valid, ``upsize_busy``,
``ingress_busy``, ``queued``, ``eg_busy``, the 8-cycle drain before a port
reset, the first cycle of ``port_rst``, and a clear clock gate enable bit.
``buf_holds`` and ``fc_pending`` stay out of it, because the source buffer
and the credit logic run on ``clk_i``. A module on a gated clock therefore
raises ``busy_o`` whenever it holds anything that must move without a new
input, and a port in reset gets one edge to clear its gated registers.

Main path
---------

1. ``tls_xbar_upsize`` pairs two 128-bit beats into one ``tls_beat_t``. A
   beat with ``eop`` ends the word early. In the cycle it completes a word it
   also records ``port_open`` and passes it on with the word (``out_open_o``),
   because for routing the first 256 bits of a TLP are taken there. At port
   0 the DLL's beats are used as they are, with ``port_open`` of the cycle.
2. ``tls_ingress`` decodes word 0 in three stages and delays the whole word
   stream to match. Its output carries word 0 together with ``tls_desc_t``
   and then the other words. It converts Type 1 to Type 0 in word 0 and, for
   a configuration read of the switch, writes the read data into dword 3 of
   word 0 before passing it on. The skid holds two words and the stages one
   each, so the receive edge keeps taking words while word 0 waits at the
   buffer input, until five words are inside.
3. ``tls_credit`` writes word 0 into the header store entry it allocates and
   the other words into 64-byte payload chunks. One cycle after the word is
   taken it presents ``link_o`` to every egress.
4. ``tls_order(e)`` appends the entry to the list of ``(source, class)``.
   Its head registers show the head entry, its ``tls_qinfo_t`` and whether
   the ordering rules let it go.
5. ``tls_xbar`` picks a source and class at each egress, checks and consumes
   the partner's credits, and streams the words through the source's read
   port into the egress FIFO.
6. After the last word is read (or the TLP is dropped) the egress sends a
   release to the source, which frees the entry and its chunks once every
   egress in the mask has released it and returns the credits.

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
ACT_CPL_GEN     stored and linked at its last word, only without ``fail``
ACT_CONSUME     stored and linked at its last word, only without ``fail``
ACT_DROP        never stored, its credits are returned at its last word
==============  ====================================================================

A PME_Turn_Off or Unlock whose header gives one word but whose word 0 is not
its last word has the wrong length. The buffer handles it as ``ACT_DROP``,
because an egress acts on its link or grant in a way an unlink could not take
back. One whose Length gives data is a broadcast like any other. For a
PME_Turn_Off longer than word 0 the buffer clears ``info.turn_off`` in its
link, so the link opens no PME_TO_Ack collection. An Unlock with data keeps
``info.unlock``, so it releases the lock when an egress grants it, also when
it then fails and the egress nullifies it. A TLP that ends with ``rx_err``
returns no credits and is taken back out of the received count. A TLP that ends without ``rx_err`` returns its credits when it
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

Buffer writes and chunks
------------------------

The source buffer is split into ``tls_credit`` (word accept, links, reset
marker, credits), ``tls_credit_store`` (header store, payload banks, chunk
table, free list of chunks) and ``tls_credit_track`` (per-entry state and
frees). Word 0 of a stored TLP goes into a header entry. The payload memory is
two one-port banks of ``CFG.up_chunks`` or ``CFG.dn_chunks`` words each, and
chunk ``c`` is word ``c`` of both banks. Word ``k > 0`` of a TLP is payload
word ``k-1``, in bank ``(k-1) mod 2`` of the chunk in column ``(k-1)/2`` of the
entry's chunk table row. A row has ``MPS/64`` columns.

* Word 0 is taken only when a header entry is free and the chunk room (chunks
  neither in use nor reserved) covers ``min(nwords/2, MPS/64)``. That many
  chunks are reserved at word 0, whatever the TLP's outcome.
* The first word of each column takes a chunk from the free list and writes
  its index into the row, in the cycle the word is taken. The reserve
  guarantees that one is there, and an assertion checks it.
* When the TLP ends, by its last word or by a port reset, the reserved chunks
  it did not use go back to the room.
* The chunk table is held in flops and is read on every payload read with the
  request's entry and word index, so a read never waits for a pointer. A word
  is read only after it counts as written, and its column was written earlier.

Entries are freed in round-robin order, one per cycle, from the set of entries
that every egress in the mask has released and whose last word has been
taken. A port receives at most one TLP per cycle, so this set drains. In the
cycle after an entry is picked it returns to the entry free list, and its row
is read. One cycle later its chunks return to the chunk free list and the
room, and the credits it holds reach the credit counters in the same cycle.
An entry is therefore back in its free list three cycles after its last
release, or later when several entries finish together.

Chunk budget, in chunks of 64 bytes, with ``H`` header and ``D`` data credits
of a class and ``C = MPS/64`` (``MPS`` is ``TLS_MPS``):

==============  ===========================  =========================================
Share           Chunks                       Reason
==============  ===========================  =========================================
posted          min((D + 3H) / 4, H x C)     a four-dword header and a digest leave
                                             three data dwords in word 0, so ``k``
                                             credits take at most ceil(k/4) chunks
completion      min((D + 2H) / 4, H x C)     three-dword headers, so at most
                                             ceil((k-1)/4) chunks
non-posted      NP data credits              at most one chunk per data credit
spares          4 x C                        four TLPs discarded for ``rx_err`` that
                                             egresses chose before the failure was
                                             known
==============  ===========================  =========================================

Header entries are the three header credits plus four spares, and a
downstream port has one more, its marker entry, which never enters the entry
free list.

Reset marker
------------

A downstream port links a reset marker behind everything it linked before a
reset, and egress 0 applies the reset's INTx release and PME_TO_Ack answer when
it consumes the marker. The marker is entry ``ENTRIES-1``, with egress mask
port 0 and ``tls_qinfo_t`` zero except ``action = ACT_CONSUME``, ``cls =
CLS_P``, ``nwords = 1``, ``last_dwc = 4`` and ``marker = 1``. It returns no
credits.

Whether a reset needs a marker of its own is decided in the cycle its
condition appears, when ``tls_pm`` pulses ``rst_begin_i``. It needs none
while the previous marker is still owed, because that marker will be linked
behind everything the port linked. Every other reset needs one, also while
the previous marker still waits for egress 0, because the port may have set
INTx wires or been given a PME_Turn_Off since that marker was linked. The
decision cannot wait for ``port_rst_i``, because an owed marker may be linked
during the drain.

When ``port_rst_i`` rises at the end of the drain, a reset that needs a marker
makes the buffer owe one. The buffer links it when the marker entry is free and
no TLP is linked or ended in that cycle. A marker owed while the previous one
still waits for egress 0 therefore waits until that one is released and its
entry is back, at least three cycles later, so a port has at most one marker
in flight.

While a marker is owed, ``fc_init_ready_o`` stays low and ``marker_owed_o``
keeps the port out of live in ``tls_pm``. The second matters for
PME_Turn_Off, because a copy given to the port in that window would otherwise
be answered by a marker whose reset began before the copy.

Buffer reads
------------

Each source buffer has one read port, driven by the crossbar's read scheduler
for that source. ``rd_req_i.widx == 0`` reads the header store, and word
``k > 0`` reads payload word ``k-1`` of the entry, which sits in bank
``(k-1) mod 2`` of its chunk. Data returns one cycle after ``rd_valid_i``.

The scheduler issues a read only when:

* the word is written: the entry is not the one being written
  (``wr_active_o`` low or ``wr_entry_o`` differs), or ``k < wr_words_o``
  and ``k`` is not the TLP's last word. The last word waits until the
  ingress has finished the entry, because a TLP that arrives longer than
  its header says must end poisoned and not with a clean last word;
* the bank is free: bit ``(k-1) mod 2`` of ``bank_busy_o`` is low (header
  reads never conflict);
* the egress FIFO has room for the word counting reads in flight.

Word 0 of a TLP that is still arriving at a port that is closing for a reset
(``eg_drain_i`` of that port high) is not read, so no egress starts a TLP that
the reset will cut off. An egress that started it earlier ends it poisoned.
Word 0 of a TLP still arriving is also not read while ``fail_ahead`` of its
port is high (below).

A failure reaches ``aborted_o`` only after the failing word has passed the
upsizer, the ingress skid and the three ingress stages, which is four cycles or
more after the receive edge took it. ``tls_xbar_early_fail`` gives the egresses
an earlier notice. At the receive edge it applies the ingress rule for a failed
TLP a second time: the last beat has the RX error flag, or the dwords received
differ from the count that header dword 0 gives (Length if Fmt has data, plus
three or four header dwords and one for TD). Per port it then keeps, in
registers, what lies between the edge and the buffer input:

* the verdict of every last beat taken at the edge and not yet by the buffer,
  oldest first. The buffer input pops one at each last word, and an assertion
  checks it against that word's ``fail``;
* the count of first beats taken at the edge whose word 0 the buffer has not
  taken yet.

``fail_ahead`` is high while a verdict on its way is failed. ``fail_writing``
is high when, in addition, the count is zero. Every TLP started at the edge
then has its word 0 in the buffer, so the failed beat belongs to the entry
being written (``wr_entry_o``), and the egresses treat that entry as aborted.
They do so only while ``wr_active_o`` is high. A TLP that is never stored
(dropped at ingress or a receiver overflow) starts no write, so
``wr_entry_o`` still names the last stored entry, whose last word has
landed, and no egress takes it for the failed one.
When a failed TLP's word 0 is still on its way as well, ``fail_writing`` stays
low. No egress has read that TLP, and ``fail_ahead`` keeps its word 0 from
being read until ``aborted_o`` shows the failure.

With the failing last beat taken at the edge in cycle T, ``fail_writing`` is
high in T+1 and the egress slot holding the entry is marked aborted in T+2.
From T+2 a first word not yet offered is held back and dropped (Crossbar), so
port 0 offers a failed TLP's first beat no later than T+1 and a downstream
port, one downsizer stage later, no later than T+2.

``bank_busy_o`` does not depend on ``rd_valid_i``. At port 0 the writer takes
its bank whenever it has a payload word, so ``bank_busy_o`` shows that bank.
At a downstream port a payload word whose bank is read in that cycle waits in
a holding register and is written in the next cycle with priority, so
``bank_busy_o`` shows the held word's bank. While the holding register is
full, ``in_ready_o`` is low. A word counts in ``wr_words_o`` only once it is
in the RAM.

``aborted_o[h]`` is set when entry ``h`` ended with ``fail`` and stays set
until the entry is freed. It is set in the same cycle the entry stops being
the one written. Payload words beyond the header's length, or beyond
``MPS/64`` chunks, are not written. A one-word ``ACT_FORWARD`` TLP that
arrives with ``fail``, and an ``ACT_CPL_GEN`` or ``ACT_CONSUME`` TLP that ends
with ``fail``, are never linked and are freed at once.
An entry is freed, and its credits returned, only after its last word has
arrived and every egress in its mask has released it. A port reset ends the
entry being written as failed with ``rx_err``.

Unlink of a failed TLP
----------------------

A stored ``ACT_FORWARD`` TLP that ends with ``fail``, at its last word or at a
port reset, is taken out of every queue that still holds it. Its source links
nothing between its word 0 and its end, so in every list that still holds it
the TLP is the tail, and no list has to be searched.

* In the cycle after the end, when a link of that word would leave, the
  buffer drives ``unlink_valid_o`` with the TLP's source, entry, egress mask
  and ``tls_qinfo_t`` on ``unlink_o``. Links and unlinks leave the same
  register stage. The next word 0 of the port is taken one cycle after the
  failing word at the earliest, so its link always follows the unlink, also
  when it arrives in the cycle the failure is known. A reset marker is never
  linked in the cycle of an end, so it follows as well.
* ``tls_order(e)`` with ``egress_mask[e]`` set compares the entry with the
  tail of list ``(src, cls)``. The TLP is unlinked there when the list is not
  empty, its tail is the entry and the list is not popped to empty in that
  cycle. A pop of a list of two or more in the same cycle takes the head and
  the unlink takes the tail.
* Each list keeps the entry linked before its tail, and an unlink makes that
  entry the tail again. An unlink matches only a tail linked after the last
  unlink of the list, so that register is always known when it is used.
* A pop and a link of the same cycle see the list as it stands without the
  unlinked tail. The head loaded after a pop takes its validity from that
  count, never from the next pointer of the new tail, which still names the
  unlinked entry until the next link overwrites it. An unlink that empties a
  list clears its head and the head's eligibility, an unlink of the second
  entry drops the successor (also one still on its way from the store), and
  the step counts of the oldest entries are cut to the new length.
* An unlinked P is also taken back out of the P-linked count and the
  ID-based ordering table of its source at that egress. At each insert the
  table saves the row it overwrites, that row's rank and the newest evicted
  P. The unlink restores them and moves back the ranks the insert moved.
  Retires reach the saved copies while they wait, and a retire in the cycle
  of the unlink reaches the restored row. Nothing is inserted between the
  link and the unlink, so the restore is exact, and no NP or Cpl ever waits
  for a P that will not be popped.
* One cycle after the unlink, ``unlink_done_o[s]`` of every order that
  unlinked the TLP reaches the buffer of source ``s``, which clears those
  egresses from the entry's pending mask as if they had released it. The
  entry is then freed once the egresses that had popped the TLP release it,
  and a TLP of the wrong length returns its credits then. The pending mask is held in flops and
  takes a release and an unlink answer of different entries from one egress
  in the same cycle.

An egress that popped the TLP before the unlink, to send it, to drop it as
aborted, or in a drain, releases it as before. A request popped by a drain
while it still arrives waits in the relink register until it ends (Requests
cut off by a port reset), so a relinked UR never belongs to a failed request.

The arbiter registers its choice one cycle before the grant. A choice whose
list was unlinked to empty in between is cancelled at the grant stage, like a
choice cancelled by a hold or a drain, and still counts as a grant for the
weighted round robin and the class rotation. Between choice and grant the head of a
list changes only by an unlink, because the chosen list is excluded from the
next choice, so the grant stage checks ``head_valid`` of the chosen list and
asserts that the head entry is the chosen one.

The unlink happens at the buffer input, four cycles or more after the
failing beat was taken at the edge, and only removes copies that no egress
has chosen. Such a copy is never offered, so the third-cycle rule of the
early failure check holds as before, and egresses that chose the TLP in
between still drop it or end it poisoned as described above. A TLP of the
wrong length holds its own credits until its free, so the spare entries and
chunks of the budget cover only TLPs discarded for ``rx_err`` that egresses
chose before the unlink. An egress releases such a TLP when it takes it out
of its stream, without waiting for credits, a hold or ``tx_ready``, except a
non-posted request whose first beat it has offered (Held entries). That
request is held until its first beat leaves, so while links stall more than
four can be held at once, and the port then waits for those links.

Memories
--------

Per port, with the chunk counts of the budget above. The RAM and register-file
wrappers in ``rtl/lib`` take plain depth and width parameters.

==================  ===========================  ===========  ===========  ===========
Memory              Organization                 MPS 128      MPS 256      MPS 512
==================  ===========================  ===========  ===========  ===========
upstream payload    2 banks x chunks x 256 bits  460 words    672 words    688 words
downstream payload  2 banks x chunks x 256 bits  236 words    346 words    362 words
upstream header     entries x 256 bits, 1R1W     244          244          244
downstream header   entries x 256 bits, 1R1W     125          125          125
chunk table         entries x MPS/64 indices,    2 x 9 bits   4 x 10 bits  8 x 10 bits
(upstream)          flops
chunk table         entries x MPS/64 indices,    2 x 8 bits   4 x 9 bits   8 x 9 bits
(downstream)        flops
==================  ===========================  ===========  ===========  ===========

The payload memory is 29,440, 43,008 and 44,032 bytes upstream and 15,104,
22,144 and 23,168 bytes at each downstream port, for Max_Payload_Size 128, 256
and 512.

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
* A relinked entry (below) is appended to the Cpl list of its own source at
  the egress equal to that source, and waits for no P. That list takes one
  append per cycle, so ``relink_ready_o`` is low while the source links an
  entry to the same egress in that cycle.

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
``ACT_CONSUME`` heads need no credits. Generated TLPs from ``tls_msg``
compete at egress 0 as one more source with P class. ``msg_info`` gives their
length and data credits: a message is four dwords with none, an MSI write four
or five dwords with one.

The list chosen in one cycle still shows its old head in the next and is
excluded from that choice. A source whose turn is not used up keeps it through
that cycle even if it has no other candidate, and the arbiter then makes no
choice and waits for the new head, so short TLPs get runs of the full weight.
The wait needs both stream slots empty and a weight above one.

A granted TLP consumes its credits through ``eg_consume_*`` in the grant
cycle. Its words leave in order, and the last word's dword count is
``last_dwc``. An ``ACT_CPL_GEN`` TLP reads word 0 of its entry, shows it on
``cpl_req_word_o[e]`` with ``cpl_status_o[e]`` and sends ``cpl_word_i[e]``
instead (four dwords with data, three without).

* A head whose entry is aborted before word 0 is read is popped and released
  with no credits. That includes an entry that ``fail_writing`` marks, so no
  egress starts reading a TLP once its failure is known. Such a head is
  unlinked a few cycles later (Unlink of a failed TLP) if no egress chose it
  first, so it waits for credits or a hold at most until then.
* A TLP whose entry is aborted after word 0 was read, but before its first
  word was offered, is dropped. Its words are taken out of the output FIFO as
  they reach the head, it is released, and its credits are refunded through
  ``eg_refund_*``. Port 0 offers a word when it is at the FIFO head, and a
  downstream port when its downsizer takes it. Nothing is read at that egress
  until the dropped words are gone.
* A TLP whose entry is aborted after its first word was offered ends with a
  word that has ``eop`` and the poison flag (``err`` of ``tls_beat_t``), and
  its credits are refunded through ``eg_refund_*``.
* When ``eg_hold_i[e]`` is high no new TLP starts at egress e, and
  ``eg_wake_o[e]`` is high while an eligible head waits there.
* While egress e drains (``eg_drain_i[e]`` high, and afterwards until its
  old requests are gone, see below) it pops P and Cpl heads and releases
  them without credits or transmission. An NP head, or an NP granted but not
  yet started, is relinked instead.
* The arbiter uses ``eg_drain_i[e]`` and ``eg_hold_i[e]`` in the cycle they
  change. The egress stream registers ``eg_drain_i[e]`` first, so it ends its
  current TLP one cycle later and the link status inputs stay off the read
  request path. A read issued in that cycle is ended like any other.
* A TLP that the egress has started when the drain reaches it ends there with
  no further word, and no poison word either. The words read before are
  cleared in the first cycle of ``port_rst`` with the read stages, the output
  FIFO and the downsizer. Nothing is read while the egress drains, so nothing
  reaches the downsizer between that clear and the end of the drain.
* An ``MRdLk`` granted from source 0 locks egress e to source 0 until an
  Unlock message from source 0 passes it.
* At egress 0 an ``ACT_CONSUME`` head is popped, shown on ``consume_o`` for
  one cycle, and released.

The round-robin pick is one module, ``tls_xbar_rr``, used by the egress
arbiters, the read schedulers and the relink and proxy-release arbiters. It
grants the lowest request above the last pick, else the lowest request.

Requests cut off by a port reset
--------------------------------

A non-posted request that egress e drops while draining gets a UR completion
built by the switch, sent on the port the request came from. We do this
without new storage, by reusing the request's header entry:

1. Egress e does not release the entry. It loads ``(src, entry)`` into its
   relink register, one at a time.
2. A relink arbiter per source picks one egress (round robin) and appends
   the entry to the Cpl list of source ``src`` at egress ``src``, with the
   ``tls_qinfo_t`` of a switch-built UR: ``ACT_CPL_GEN``, class Cpl, no data
   credits, three dwords, status UR, ``relinked`` set and ``owner`` = e.
3. Egress ``src`` serves it like any ``ACT_CPL_GEN`` head: Cpl credits,
   word 0 read from the header store, completion from ``tls_msg``. The entry
   is always completely written and clean by then (below).
4. However the relinked head leaves egress ``src`` (sent, dropped as
   aborted, or popped by a drain of that egress), egress ``src`` loads
   ``(src, entry)`` and ``owner`` into its proxy register and never
   releases the entry itself. The release goes out on egress e's release
   port in a cycle where e releases nothing of its own. The source buffer
   then frees the entry and returns the request's credits as usual. It
   asserts that every release comes from an egress in the entry's mask.

Neither the dropped request nor its UR is logged in AER, and the same holds
for posted requests and completions dropped from a draining queue.

Old entries
~~~~~~~~~~~

A source port that has been reset since it received a request gets no
completion for it, because the device that came up after the reset never
sent it. A downstream source buffer raises ``old_o`` from the first cycle of
``port_rst_i`` until it opens again. It takes nothing while closed, and it
opens only once every entry is freed, so while ``old_o`` is high every entry
it holds predates the reset. A relink register whose source shows
``old_o`` is never offered to the relink arbiter. Egress e releases the entry
on its own port instead, with no UR, in a cycle where it has no other
release.

A relink register whose entry its source still writes is not offered either,
until the entry ends. A request that then ends failed will be replayed, so
egress e releases it in the same way, with no UR. The drain waits for an
empty relink register, and the wait ends at the request's last word or at
its source's reset.

A relinked UR can also become old while it waits at egress ``src``. Port
``src`` is then in reset, so egress ``src`` drains and pops the UR, which
step 4 turns into a proxy release. No UR is relinked for a source after it
becomes old, so none is left at egress ``src`` once its drain ends.

End of the drain
~~~~~~~~~~~~~~~~

``tls_pm`` asks for a drain (``eg_drain_i[e]``) while port e is not live.
The crossbar keeps the drain on until nothing from before the reset is left
at the egress or on its way there:

* nothing queued at egress e and no link into its lists in this cycle
  (``occupied_o`` of ``tls_order``);
* no TLP in the egress slots;
* an empty relink register and held list;
* no proxy release owed to egress e;
* no ingress holding a word 0 that is routed to e, or that was taken while
  e was open and is not routed yet, and that its source buffer has not taken
  (``routed_o`` of ``tls_ingress``);
* no upsizer holding in its output register a word 0 completed while e was
  open (``held_o`` of ``tls_xbar_upsize``).

Until then the crossbar shows the port as closed (``eg_closed_o``), and the
switch gates its transmit and receive edges. A port is open while
``port_live_o`` of ``tls_pm`` is high and ``eg_closed_o`` is low. The drain
request is ``~port_live``, so ``eg_closed_o`` already covers a port that is
not live and ``port_open`` is its inverse. Routing, the upsizers and the
ingress read only ``port_open``. If they read ``port_live`` instead, a word 0
taken after ``port_live`` rises but before the drain ends would be counted,
extend the drain and then be dropped, and steady traffic could keep the
drain on for good.

The open ports of a word are those of the cycle in which its port took it,
which at a downstream port is the cycle the upsizer completed it. The
upsizer holds them in its output register and the ingress keeps them with
the word through the skid and the first two stages, and routing reads those
rather than the ports open at stage 3. A word 0 taken during the drain is therefore
routed as to a port that is not live, and one taken before it still names e
when it is routed during the drain, so it is linked while the egress drains
and is dropped. Only TLPs taken before the reset are dropped, also after a
reset shorter than the queue, and a new request never meets a held entry or
a relink of the previous reset.

The last condition covers a TLP that waits longer than the drain between
routing and its queue. Word 0 waits at the input of its source buffer while
no header entry or chunk room is free there, for example while the credits
are taken by TLPs for a blocked egress and failed requests held at stalled
links take the spare entries. The words behind it then wait in the skid and
the first two stages, where a word 0 is not routed yet. ``routed_o`` is the
egress mask of the word 0 in the ingress output register, from the routing
cycle until the buffer takes it, together with every port that was open when
a word 0 still ahead of stage 3 was taken (one count per port, at most four
words). The switch ORs in ``held_o`` of the port's upsizer, so a downstream
port can hold five such word 0s. The upsizer drops ``held_o`` in the cycle
after the ingress takes the word, which is the first cycle the ingress count
includes it, so the two never leave a gap. ``occupied_o`` covers the cycle of
the link that follows. Such a TLP is
therefore linked while the egress still drains. It is dropped, and a
non-posted request among them is relinked for its UR as above.

``occupied_o`` is built from the head registers and the links of the cycle.
A head register is valid exactly while its list holds an entry, which
``tls_order_list`` asserts, so the cycle after a pop never ends the drain
with an entry still in a list. A routed word 0 names only ports open at its
take, the upstream port and the source port itself, which ``tls_ingress``
asserts at routing. A bit for the source port belongs to a completion that
the switch builds for that port, which is linked at its last word, and the
port's own ``port_rst`` clears that TLP from the upsizer, the ingress and
the buffer input, so ``routed_o`` keeps no count for the source port and the
switch masks that bit of ``held_o``. A ``port_rst`` also clears every count of
its own ingress, so when two ports reset together the drain of each no longer
waits for the word 0s the other had taken.

A PME_Turn_Off copy routed to the port before its reset can still be linked
while the egress drains, and the drain drops it. The switch therefore passes
``tls_pm`` the link's egress mask restricted to open ports, and the port owes
no PME_TO_Ack for that copy.

``fc_init_ready`` of port e also waits for the answers of the requests cut
off at egress e. The crossbar counts, per egress, the relinks granted into a
Cpl list and not yet released by proxy, and ``cut_owed_o[e]`` is high while
the egress is closed or that count is not zero. The source buffer of port e
does not open while it is high. A UR is relinked only for a source port
that has not been reset since, so it waits for nothing but that port's
ordinary Cpl credits, and the wait ends.

Proxy releases
~~~~~~~~~~~~~~

Egress ``src`` holds a relinked head that ends while its proxy register is
still full, and ends it when the register empties. Egress e takes no new
choice, drain pops included, while a proxy release for it waits, because its
own releases would keep the release port busy.

Held entries
~~~~~~~~~~~~

A request whose first beat has not left the port when the reset comes was
never seen by the link partner, so it counts as queued. A downstream egress
therefore holds back the release of every non-posted request whose last word
has been read but whose first beat is still in the read stages, the output
FIFO or the downsizer. Its first word carries a mark through those stages,
the downsizer pulses ``mark_sent_o`` when that word's first beat is taken,
and the held entry is released then. Pulses come in read order, so each one
belongs to the oldest held entry, or to the request being read when none is
held. A request that ends poisoned before its first beat has left still owns
the mark on its first word, so it is held in the same way and released by its
own pulse. A request that fails before its first word has left the output
FIFO is released at once, because that word is dropped with its mark. Once the egress drains, held entries are relinked one per cycle, and a
request being read whose first beat has not left is relinked as well. At most
``out_fifo_words + 2`` entries are held.

A request whose first beat was taken before the drain began is released as
sent, also when the drain cuts it off while it is still being read, and gets
no completion.
The transmit edge of a port is closed from the first cycle of its drain, so
no first beat is taken after the held entries start to be relinked.

The relink register, the held list, the proxy register, the release ports
and the counts run on ``clk_i``. Only the read stages and the output FIFO of
an egress run on its gated clock, and they are cleared in the first cycle of
``port_rst``, so a stopped datapath clock never holds back a relink or a
release.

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

Configuration space
-------------------

``tls_cfg`` holds one ``tls_cfg_bridge`` per port. Each bridge keeps its
Type 1 header and capabilities in flops and builds every readable dword from
them, so a read is one mux of 128 words. ``tls_cfg_aer`` inside each bridge
holds the sticky AER state on ``por_rst_ni`` and logs the errors of the
port's ingress and source buffer one cycle after they arrive. It returns the
Device Status and Status bits to set in that cycle, and requests an error
message with a one-cycle ``err_report_o`` pulse one cycle later.

The bridges see a TLP their port receives only through ``rx_valid_i``: one
cycle for each one-word TLP that the source buffer takes, ends without
``fail`` and carries no ingress error, with header dwords 0 and 1. A
downstream bridge sets Received System Error from it. ``tls_cfg_slot`` in
each downstream bridge holds Slot Control and Slot Status. Data Link Layer
State Changed compares ``link_up`` with its value one cycle earlier. That
flop is not cleared by a Secondary Bus Reset, so a change that happens during
one is dropped with the rest of the slot state. The MSI request is the
registered rising edge of the AND of the enables and that status bit, and the
bridge passes its MSI address and data beside it. The slot also forms the
same AND from the next-state values of its terms (``msi_cond_next_o``), taken
from the bridge's register inputs and its own, so that ``tls_msg`` can act on
a fall of the AND in the cycle it happens with a registered flag.

Internal source
---------------

``tls_msg`` builds completions combinationally from the request's word 0:
Fmt and Type Cpl (CplD for a successful configuration read), the request's
TC, attributes, requester ID and tag, the completer ID of the bridge that
answers, status, byte count and lower address as the interface specification
states.

Messages and MSI writes come from pending flags: one per port and severity
for error messages, one for PME_TO_Ack, a change count per upstream INTx wire
and one per port for MSI. Each kind has a fixed place in the priority order
of the interface specification, and the highest pending kind is loaded into
the output register. The MSI address and data are read from the bridge at
that load. Every generated TLP is one word.

The output register is offered to egress 0 with a handshake that, unlike the
streams, lets ``tls_msg`` withdraw an offer that has not been chosen:

=================  =========  ===============================================
Signal             Direction  Meaning
=================  =========  ===============================================
``msg_valid_o``    out        a message is offered on ``msg_word_o`` and
                              ``msg_info_o``
``msg_chosen_i``   in         egress 0 chose the offer in the previous cycle
                              and grants or drops it in this one
``msg_ready_i``    in         the grant, the message has begun
=================  =========  ===============================================

* An offer that is not granted is unchanged in the next cycle, whether it is
  still offered or not.
* While ``msg_chosen_i`` is high the offer stays valid. In any other cycle
  ``msg_valid_o`` can be low with the register full, and the register loads
  another message at the end of that cycle.
* ``msg_ready_i`` is high only with ``msg_chosen_i``. The arbiter never
  chooses the message in two cycles in a row, so a choice that is dropped
  leaves a cycle in which the offer can be withdrawn.

The kind in the output register keeps its pending flag until the grant, so a
request of that kind while it waits merges into it. A request in the grant
cycle sets the flag again, because the granted message has begun. Two
PME_TO_Ack requests before the first is granted therefore give one message.

When a kind of higher priority than the staged one becomes pending, the
staged message is withdrawn in the next cycle in which it is not chosen, and
the higher one is loaded. The comparison is registered, so a withdrawal costs
one cycle with no offer and the priority logic stays off the arbiter's
path. The order is fixed when egress 0 chooses a message: a request that
reaches ``tls_msg`` in the cycle of the choice or later leaves after the
chosen message.

A staged MSI is withdrawn for two more reasons, each from a registered flag:

* Its bridge's MSI address, data or ID no longer match the output register.
  The MSI is loaded again with the current values, so it carries the
  registers of at most one cycle before the choice.
* The AND of its bridge's MSI terms is 0. The flag is registered from
  ``msi_cond_next_i`` and so equals the AND in every cycle in which egress 0
  can choose the MSI. The pending flag is cleared, and the MSI is not loaded
  again.

The pending flag of an MSI that is not staged is already clear in the first
cycle in which its AND is 0, so no MSI waits without its AND. The
higher-priority flag counts an MSI only while its AND is 1. A request that
arrives as the AND falls is dropped with it, and a later rise of the AND
makes a new request.

Each upstream INTx wire keeps the level last granted at egress 0 and the
number of changes not yet granted, at most two. A change adds one, and a
change that finds two leaves one, which cancels the oldest two. The next
message of a wire always moves it away from the granted level, so a staged
INTx message stays correct when changes are cancelled behind it and never
needs a withdrawal for that reason. The grant flips the granted level and
removes one change. A change reaches the count two cycles after egress 0
consumes the downstream message that caused it, so a change consumed in
either of the two cycles before a grant counts as coming after it.

Power and resets
----------------

``tls_pm`` holds ``port_rst_o[p]`` for a downstream port while its link is
down, while its bridge's Secondary Bus Reset bit is set, and while its
partner is in hot reset. Each reset starts with a drain of at least 8 cycles
from the appearance of its condition, and ``rst_begin_o[p]`` pulses in the
first of them. The drain goes on while a TLP that the port received
completely is still in its upsizer output register or ingress pipeline
(``rx_complete_i[p]``), because its word 0 can wait at the buffer input for
a header entry for any time and the clear would lose it. ``complete_o`` of
``tls_ingress`` counts the last words between its input and the buffer. A
drain, once started, runs to the end even if the condition goes away, and
the port is then in reset for one cycle. ``port_live_o[p]`` is high when
the link is up, the port is neither draining nor in reset, and its buffer owes
no reset marker. Port 0 never has ``port_rst_o`` set, because upstream link
down or hot reset resets the whole switch through the core reset.
``eg_hold_o[e]`` is high whenever the link of port e is not in L0 and from the
cycle a power request is raised until it is refused or the link is back in
L0. A port reset clears the egress lock of that port.

``queued_i[e]``, which wakes port e and keeps it out of L0s and L1, is high
while its queues hold an entry and also while a word 0 routed to it waits in
any ingress output register for a buffer entry. A TLP can wait there for as
long as the links ahead of it stall, and the exit bound counts from its
routing. The switch shows ``fc_init_ready`` of a port only while the port is
open, so it falls in the cycle a reset condition appears, together with
``rx_ready`` and ``fc_out_valid``, and not at the end of the drain when the
source buffer closes.

``tls_pm_ack`` collects the PME_TO_Ack answers. It keeps one owes bit per
downstream port and a pending flag:

* Every link of a PME_Turn_Off from port 0 (``info.turn_off``) sets the
  pending flag, whether it was forwarded or dropped for want of a live port.
  A dropped one arrives as a link with ``ACT_DROP`` and an empty mask.
* The link sets the owes bit of every port in its egress mask. Port 0's
  buffer masks a PME_Turn_Off's egress mask with ``port_live`` in the cycle
  it takes the word, for the entry and the link alike, so a port that left
  live after routing gets no copy and owes nothing. The owes bits are set
  from that mask and ``port_open`` again in the link cycle, so a port whose
  reset condition appears between the take and the link owes nothing
  either.
* An owes bit is cleared when egress 0 consumes that port's PME_TO_Ack, or a
  reset marker of that port that is not stale. A set in the same cycle wins
  over a clear, because the consumed answer is older than the copy.
* In every cycle where the pending flag is set and no owes bit is, a
  PME_TO_Ack request goes to ``tls_msg`` one cycle later and the flag is
  cleared.

A PME_Turn_Off that finds no port owing and no collection outstanding is
therefore answered at once, and one that arrives during a collection joins
it. ``tls_msg`` keeps one PME_TO_Ack flag, and a request that arrives before
egress 0 has taken the previous PME_TO_Ack from its output register merges
into it. Egress 0 takes a generated message only with posted credits, so
collections that complete while port 0 lacks them share one PME_TO_Ack.

A port has at most one marker in flight (Reset marker above). A copy given
to the port while its marker is in flight, or in the cycle the marker is
linked, makes that marker stale. Its reset began before the copy, so
consuming it clears nothing. Only the ports whose owes bits the copy sets are
affected. If the port resets again, its next marker answers the copy.

Some PME_Turn_Off messages set nothing at all. A malformed one is dropped
with an error and has no ``info.turn_off``, and one beyond the advertised
credits is never stored or linked. One whose word 0 is not its last word
is linked without ``info.turn_off``, as a plain broadcast, or dropped at word
0 without a link when its header gives one word. A one-word one
that ends with ``rx_err`` or the wrong length is never linked, and the replay
of the first is linked when it arrives.

The core reset ``core_rst_n`` comes from a two-flop synchronizer whose
asynchronous clear is the flop ``core_run_q``. That flop is cleared by the
synchronized power-on reset and loads, every cycle, the inverse of the
upstream link's reset conditions (``link_reset``). The decode of
``link_state`` never reaches the clear directly, because a skewed change
such as recovery (100) to L0 (001) can show the hot reset code (101) for a
moment, and that glitch would clear the core. ``core_rst_n`` is the
asynchronous reset of every core register and is never used as data,
because before placement it has no buffer tree and after placement its tree
would sit in the port handshakes. The port handshakes are gated instead by
``core_open_q``, a flop that ``core_rst_n`` clears and the first clock after
it sets, by ``core_run_q`` and by ``link_reset`` itself. A port therefore
closes in the cycle a reset condition appears, one cycle before the core
registers are cleared, and opens one cycle after the core leaves reset.
``core_run_q`` keeps it closed in the next cycle, so the handshakes do not
wait for the clear of ``core_open_q`` through the reset tree, which is not
timed. The transfers of the first cycle are blocked at the ports, and
whatever else the core does in it is cleared with the rest.
The clock gates are held open by ``gate_force``, which is made from
``link_reset`` and a shift register of its own, through the first cycle with
``core_rst_n`` high.

The sticky AER state in ``tls_cfg_aer`` is reset by ``por_rst_ni`` only, but
its next value depends on ``err_valid_q`` and the configuration write
request, which the core reset clears part way through a cycle. The switch
therefore passes ``sticky_hold_i`` (``core_run_q`` low) to every bridge, and
``aer_q`` does not load while it is high. That covers every cycle in which
``core_rst_n`` can fall. In the following cycles up to the release the core
is in reset and nothing is logged or written.

An upstream DL_Down must send a hot reset on every downstream port. The flop
``dn_hot_reset_q`` is set by upstream ``link_up`` low and by a two-flop
history of it, so it is high from the cycle after ``link_up`` falls through
the last cycle before the core leaves the reset that the drop caused. It is
cleared by the power-on reset and is ORed into ``hot_reset_out`` with the
Secondary Bus Reset bits and the upstream ``hot_reset`` input.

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
held at all ones. Both wrappers take their plan from the constant function
``tile_plan`` in ``tls_tile_pkg``, given their own macro table, and their
read data from ``tls_tile_read``, which holds the row register.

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
timing stops, when the cell count, a macro, the slack figures, the path table
or the setup check report are missing, when the setup check reports a pin,
and on negative setup slack at the slow corner. Hold at the fast corner comes
before hold repair and is reported only. The reports are in
``build/synth/timing``:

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

``make gate`` loads the netlist of ``make synth`` into Icarus with the PDK's
RVT cell models and the macro models of ``rtl/lib/asap7``, so every register
starts unknown. ``dv/gate/tb_tls_gate.sv`` holds the power-on reset for four
cycles, brings every link up in L0 with the DLLs idle and runs 200 cycles. It
fails if any handshake, credit, power or reset output of a port (``rx_ready``,
``tx_valid``, ``fc_out_valid``, ``fc_init_ready``, ``pm_req``, ``pm_exit``,
``hot_reset_out``) is unknown in any cycle, or if port 0 is not ready for
InitFC at the end.

Layout
------

The default build is about 604,000 cells after synthesis, more than the flow
can place and route within the memory of a 24 GB machine, so ``make pnr``
lays out the units one at a time with the stock OpenROAD-flow-scripts flow.
``syn/pnr.mk`` reuses ``syn/config.mk`` and sets the top from ``TLS_UNIT`` and,
for a unit with a port, its ``PORT`` parameter from ``TLS_PORT``. The unit
takes its configuration from ``CFG_DEFAULT``, which ``TLS_NUM_DSP`` and
``TLS_MPS`` choose as in synthesis, so no wrapper is needed. ``syn/pnr.sdc``
gives every unit the clock and the port budgets of ``syn/constraint.sdc``,
both corners at 1875 ps. The clock is defined on ``clk_i`` and on the gated
datapath clock port of ``tls_xbar_egress`` (``eg_clk_i``) as one clock,
because the top level drives that port from ``clk_i`` through a clock gate,
and neither port gets an input delay. The unit reset comes from the core reset
synchronizer at the top level and is timed like any other input.

``PNR_UNITS`` lists the units, a per-port unit with its port after a colon
(``tls_credit:1``). A submodule of a unit is named the same way, since every
unit and submodule top takes only ``CFG`` and ``PORT``. Each unit has its own
work folder ``build/pnr/<unit>`` (``tls_credit_p1``). Units under 40,000
cells are laid out whole at the port with the most logic: ``tls_ingress``
(port 0), ``tls_order`` (port 1), ``tls_cfg``, ``tls_msg`` and ``tls_pm``. The
two larger units are laid out as the requirements allow past that size:

* ``tls_credit`` at a reduced size: the downstream instance (port 1, 8 KB of
  buffer, about 66,000 cells) whole, the same RTL as the upstream instance
  (16 KB, about 127,000 cells) with half its entries and chunks. Of the
  upstream instance its per-entry state ``tls_credit_track`` (port 0, about
  31,000 cells) is laid out at full size; its ``tls_credit_store`` (about
  88,000 cells) is not.
* ``tls_xbar`` (about 100,000 cells) unit by unit: the egress arbiter
  ``tls_xbar_arb``, the egress datapath ``tls_xbar_egress`` (port 1, the
  larger of its two forms) and the source read scheduler
  ``tls_xbar_sched``, and with them the width converters ``tls_xbar_upsize``
  and ``tls_xbar_downsize`` and the cut-through fail tracker
  ``tls_xbar_early_fail``, which the top level instantiates per port. The
  wiring and the two round-robin pickers of ``tls_xbar`` itself are not laid
  out on their own.

``make pnr`` runs every unit to its end even when another has failed, so
that the table shows all of them, and prints the end of the flow log of a
unit whose flow step fails. By default it runs one unit at a time with one
thread per core (``PNR_CORES``). Detailed routing takes about 0.3 MB per
cell and at least 1 GB: 10.9 GB for the 34,005 cells of ``tls_cfg``, and
more than a 24 GB machine has for the 81,824 of ``tls_credit`` (Telesto-PCIe
overview, Known issues), so ``PNR_JOBS`` runs several units side by side
only where the memory allows. The flow's final report step also writes the
worst setup and hold paths at WC and at BC.
``scripts/pnr_table.py`` then reads the flow's reports of every unit and prints
one line each:

======================  ===================================================
Column                  Source
======================  ===================================================
setup WC, setup BC      ``6_setup_wc.rpt``, ``6_setup_bc.rpt``, after
                        routing and extraction
hold WC, hold BC        ``6_hold_wc.rpt``, ``6_hold_bc.rpt``
cells                   standard cells of ``6_report.json``
area, utilization       ``6_report.json``
DRC                     router violations of ``5_2_route.json``
untimed                 pins that OpenSTA ``check_setup -verbose`` flags
                        (unclocked registers, unconstrained endpoints,
                        loops), written to ``6_check_setup.rpt`` by the
                        final report step
======================  ===================================================

A unit fails when a slack is negative, when the router left a violation or
an unrouted net, or when the setup check flags a pin or its report is
missing or cannot be read.

The setup and hold reports hold one path for each path group (clock and
asynchronous), and the table takes the worst of them. Every path of a report
must be of that report's corner. Units are placed at 40% core utilization,
except ``tls_msg`` (2%), ``tls_cfg`` (30%) and ``tls_xbar_egress`` (17%),
whose ports would not fit on the edge of a smaller core.

The payload RAMs of ``tls_credit`` carry 520 signal pins each along one
84 um edge. With the 2 um macro halo of the synthesis config the macro placer
set such an edge facing a neighbouring macro across a channel a few microns
wide, so ``syn/pnr.mk`` gives ``tls_credit`` and ``tls_credit_store`` the
platform's 10 um halo.

``syn/pnr_repair.tcl`` runs before clock tree synthesis and before global
routing. The port budgets start at the ideal clock on ``clk_i``, while the
unit's flops and macros sit at the end of its clock tree, so after clock tree
synthesis thousands of input paths miss hold: by up to 200 ps in ``tls_cfg``,
280 ps in ``tls_order`` and 470 ps in ``tls_credit``, whose clock tree has
seven levels. The script therefore sets the resizer's buffer cap to 100% of
the instances instead of 20%, and lets the resizer use the kit's hold buffer
``HB4xp67`` while it repairs timing. The platform bars every fractional-drive
cell, and that one with them; it delays about three times as much as
``BUFx2`` in 1.4 times its area, so the repair places about a third as many
buffers. It is barred again when the repair ends. The script also lets the
legalizer move a cell up to 200 um, because a leaf buffer of the macro clock
can land inside a macro cluster, beyond the default reach.

A unit passes with no negative setup or hold slack and no router violation.
The target fails when a flow step fails, when a report is missing or a line
cannot be parsed, and when a unit does not pass.
