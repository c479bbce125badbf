Verification
============

The switch is verified against its interface specification by one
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
* a root BFM behind port 0, which enumerates the hierarchy depth first and
  issues configuration, memory and I/O requests;
* memory-backed endpoint BFMs behind the downstream ports, which answer reads
  with completions split on RCB boundaries and issue their own writes and
  reads upstream and to peers;
* the reference model, which predicts for every TLP entering the switch
  where it goes, the completion the switch builds, or that it is dropped,
  with its ordering class, and which mirrors the bridge registers from the
  configuration writes it sees.

The link BFM can also pace a port at its link rate (63 of every 68 cycles
carry a beat, which is 126 of 136 Gb/s upstream and 63 of 68 Gb/s
downstream), stop a TLP before a chosen beat, send a corrupted first copy of
a TLP that ends with the RX error flag, and hold every UpdateFC of the switch
for a number of cycles before the sender sees it.

The model keeps the bridge registers as they were before each recent
configuration write. A TLP entering a downstream port is routed with the
state its first 256 bits saw, following the specification's rule for a
configuration write and TLPs entering downstream ports. Where the write falls
inside that TLP's 16-cycle window and the states give different egresses,
either egress is accepted and exactly one must be taken. Where they differ
in anything else (a log, a completion or a drop), the test is ambiguous and
stops, so tests keep such TLPs out of the window.

Every test runs these checks:

* no TLP is lost, duplicated or misrouted, and every forwarded TLP matches
  the prediction byte for byte;
* for each source and egress, nothing passes what the ordering rules forbid;
* credits never go negative in either direction, and at the end of the test
  every port's credits allocated minus received equal its advertised values;
* no port stays in L0s or L1 while the model holds a TLP for it for longer
  than the exit bound;
* every TLP that leaves with ``tx_poison`` failed at ingress (RX error flag,
  wrong length, or cut off by a port reset), at most once per egress, and
  its first beat was offered at that egress no later than the cycle after
  its failing beat was taken (the specification does not count this in
  cycles, and the failure taken with a beat can act from the next cycle);
* nothing queued for a port when it resets is sent on that port afterwards,
  and each non-posted request among them gets exactly one UR completion
  (a request cut off in transmission may go without one);
* an egress locked by an MRdLk from port 0 sends nothing from another port
  until the Unlock message has passed it;
* a cycle watchdog ends a hung test.

Assertions in the RTL are on in every run, and every run starts from random
register contents (``+verilator+rand+reset+2``).

Tests
-----

==================  ==========================================================
Test                What it does
==================  ==========================================================
smoke               configuration read of the upstream bridge
enum                enumeration, every listed register of every bridge and
                    the capability chain
cfg                 configuration reads and writes of the switch and through
                    it, Type 1 to Type 0 conversion
mem_down, mem_up    memory writes and reads with split completions, down,
                    up and to peers
ur                  unroutable requests answered with UR completions
cross4k             a request crossing a 4 KB boundary is dropped and logged
msg                 INTx wires, power messages and error messages
latency             single TLPs through an idle switch in both directions,
                    16-cycle target
throughput          max-payload posted writes from port 0 spread over the
                    downstream ports, 95% target
random              mixed random traffic with backpressure from every agent
rx_err              TLPs ended with the RX error flag on every port, replays
order_np            NP credits withheld at one port while posted writes and
                    completions must pass
power, power_refuse ASPM entry and exit, refused and delayed requests, the
                    32-cycle upstream L1 target
reset_link_down     a downstream link drops under traffic
reset_sbr           Secondary Bus Reset under traffic
reset_hot           upstream hot reset under traffic
reset_core          ``rst_ni`` under traffic
reset_np            non-posted requests (memory and I/O reads, I/O writes,
                    configuration reads, peer reads) held at a port by
                    withheld credits while it resets, once by Secondary Bus
                    Reset and once by link down, with the endpoint's own
                    completions and writes in flight
locked              MRdLk and CplDLk, peer traffic held at the locked egress
                    while the root's passes, Unlock, the lock cleared by a
                    port reset, and MRdLk from a downstream port answered UR
bus_rewrite         bus ranges of the downstream bridges rewritten 40 times
                    while completions, ID-routed messages and configuration
                    requests flow from the root and the endpoints
cfg_rx_err          configuration writes to every bridge that end with the
                    RX error flag, with a corrupted first copy that would set
                    Secondary Bus Reset, move a window or capture another
                    bus, and their replays, under traffic
cfg_late_beat       a peer write whose second beat arrives 16 or more cycles
                    after a write to P2P request redirect, one whose first
                    256 bits arrived before it, and one inside the window
ct_err              a broadcast with data and unicast writes down and up
                    that fail after cut-through began (RX error flag, two
                    dwords short or long, a beat short or long), with egresses
                    started, short of credits and with ``tx_ready`` low, and
                    the partner's credits counted after a poisoned end
upstream_rate       every downstream port writing upstream at its link rate,
                    then one port at a beat every cycle read cut-through by
                    the upstream egress, throughput printed
credit_rtt          UpdateFC values held 533 cycles (1 us) while the sender
                    offers posted writes alone or completions alone of 128,
                    256 and Max_Payload_Size bytes at its link rate, into
                    port 0 and into port 1, failing below 95% of the
                    offered beats
==================  ==========================================================

Each reset test sends a request in the first cycle the port accepts after
the reset. ``dv/tests/cases/regression.list`` gives the seeds and builds of
every run. The main tests run in the default build and with two downstream
ports. Smoke, enumeration and random traffic also run with eight downstream
ports and with 128-byte and 512-byte payloads.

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
The buffer testbench drives every action, failed and overlong TLPs, releases
in random order from several egresses, port resets and flow control, and
checks data, bank use, credit returns and that no entry leaks.

cocotb
------

``dv/cocotb`` runs cocotbext-pcie's root complex on port 0 and its endpoint
models on the downstream ports through a thin TLP adapter. The root complex
enumerates the hierarchy, the test compares the bus numbers and windows read
back from the bridges with a prediction written from the specification's
topology, and memory writes and reads reach every endpoint.

Models
------

``make model`` runs two Murphi models with rumur, outside continuous
integration.

* ``order_msg`` checks the ordering rules of one source toward one egress at
  the level of TLPs: four TLPs with every class, RO and IDO setting and two
  IDs, an IDO table of one entry so IDs are evicted, errors that abort queued
  TLPs, and partner credits that come and go. Every delivery is checked
  against the PCI Express passing rules. It leaves out multiple sources and
  egresses, broadcast and the arbiter's fairness.
* ``order_pipe`` checks one source's queues cycle by cycle: registered heads,
  a next-pointer store with a one-cycle read, links and pops in the same
  cycle, and the posted stamp. It checks that nothing is lost or reordered,
  that a successor shows one cycle after a pop, and that an eligible head has
  no earlier posted TLP left. It uses four entries and six TLPs of two
  classes, and it leaves out IDO, RO and counter wrap. Counter wrap was found
  by the unit testbench of the queues and is handled there.

Mutants
-------

``dv/mutants/mutants.tsv`` lists thirty deliberate one-line faults in the
RTL, drawn with ``scripts/mutants.py`` from a fixed list of operators, half
in control logic. They are test bugs for measuring the tests and never part
of the design. Each is applied to a copy of the tree and run against the test
named in its row. A mutant counts as killed only when that test fails by a
check or the cycle watchdog. A build error or a wall-clock timeout is no kill.

Continuous integration runs the mutants of the units whose own tests pass,
the source buffer (m06 to m10) and the ordering queues (m11 to m14). All of
them are killed except m13, which is waived as equivalent with the reason in
``dv/mutants/waivers.tsv``. The mutants of the other units (m01 to m05 and
m15 to m30) have not been run.
