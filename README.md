# Telesto-PCIe

Telesto-PCIe is a PCI Express Gen4 switch core in SystemVerilog. It has one x8
upstream port and N x4 downstream ports (N = 4 in the default build, 2 and 8
in test builds), forwards TLPs cut-through over one virtual channel, and ends
at each port's data link layer: every port exchanges whole TLPs,
flow-control credits and a link-power handshake with a DLL and LTSSM outside
the core. Software sees N+1 PCI-to-PCI bridges.

```
                     upstream DLL (x8, 256 bit)
                               |
                  +------------+------------+
   tls_cfg <------| tls_ingress, tls_credit |  port 0
   bridges        +------------+------------+
                               |  links, reads, releases
   +------------+      +-------+--------+      +-----------------------+
   | tls_order  |<---->|    tls_xbar    |<---->| tls_msg  completions, |
   | per egress |      | arbitration,   |      |   messages, MSI       |
   +------------+      | 256-bit xbar,  |      +-----------------------+
                       | output FIFOs   |      | tls_pm   ASPM, resets,|
                       +-------+--------+      |   PME, clock gates    |
                               |               +-----------------------+
        +-------------+--------+-----+-------------+
        | port 1      | port 2       | port 3      | port 4
        | upsize 128->256, tls_ingress, tls_credit, downsize 256->128
        +-------------+--------------+-------------+
                    downstream DLLs (x4, 128 bit)
```

## Features

Each item below is exercised by the top-level regression against the
reference model, or by the unit testbenches of the source buffer and the
ordering queues. Runs that still fail are in the known issues.

* Memory, I/O, configuration, completion and message TLPs forwarded
  cut-through, with split completions, peer-to-peer traffic, locked reads
  (MRdLk locks its egress to port 0 until Unlock), and unroutable requests
  answered with UR completions.
* Address routing against the memory, 64-bit prefetchable and I/O windows,
  ID routing against the bus numbers (also while they are rewritten under
  traffic), Type 1 to Type 0 conversion, and the configuration space of
  every bridge with PM, PCI Express (with a hot-plug slot on downstream
  bridges), MSI and AER capabilities and a vendor-specific capability for
  power policy, arbitration weights, ACS controls and credit status.
* Header checks with deferred error handling: a TLP that ends with the RX
  error flag is discarded silently and replayed, and a malformed TLP is
  dropped and logged. A TLP that fails after cut-through began leaves
  poisoned at the egresses that had offered its first beat, unicast or
  broadcast, and the others drop it, also when they had begun reading it.
  A failed TLP that no egress has taken is unlinked from the tail of every
  queue that holds it a cycle after its end and freed, so failed TLPs never
  make receive wait behind a blocked non-posted request.
* Receiver overflow: a TLP beyond the advertised credits is dropped, counts
  no credits and is logged in AER, and an overflowing PME_Turn_Off is not
  answered.
* AER in every bridge (sticky status, mask, severity, first error pointer,
  header log), ERR_COR, ERR_NONFATAL and ERR_FATAL under the reporting
  enables, error messages from below forwarded under Bridge Control SERR#
  Enable, ACS source validation and peer-to-peer redirects, INTx virtual
  wires with swizzling, and MSI for a downstream link's Data Link Layer
  State Changed event. A waiting MSI follows its registers until it is
  chosen for sending.
* Per-egress ordering queues over the source's header entries, with RO and
  IDO, so posted writes and completions pass a blocked non-posted request.
* Fixed per-type credits that cover a 1 us credit round trip for posted
  writes and for completions of 128 bytes or more (112 header and 1024 data
  credits each upstream, 56 and 512 downstream), backed by payload memory in
  64-byte chunks sized for the worst mix the credits allow. Receiver
  overflow detection and partner credit tracking with infinite credits.
* Per-port ASPM with L0s and L1 entry timers and hysteresis, coordinated
  upstream L1, wake on traffic, on an owed credit update and of port 0 by a
  downstream L1 exit, each within its stated bound, PME_Turn_Off broadcast
  with one PME_TO_Ack
  after every owing port has answered or been reset, PM_PME forwarding,
  D3hot with L1 entry, and per-port datapath clock gates.
* Resets: power-on, upstream link down and hot reset, and downstream link
  down and Secondary Bus Reset as port resets, each tested under traffic
  with an access right after it. Non-posted requests queued for a resetting
  port get UR completions, except those whose own source port has reset
  since, which get none. A port comes back only once everything queued for
  it before the reset is gone, and a reset marker applies the port's INTx
  release and PME_TO_Ack in order behind its earlier posted writes. The
  ports' handshakes open from a flop of their own after a core reset, so the
  reset net is never data.
* Builds with 2, 4 and 8 downstream ports and Max_Payload_Size of 128, 256
  and 512 bytes.

## Measured results

| Target | Required | Measured | Make target (test) |
| --- | --- | --- | --- |
| uncontended cut-through latency, first beat in to first beat out | at most 16 cycles | 11 to 12 cycles, both directions | `make test` (latency) |
| max-payload posted writes from port 0 over four downstream ports | at least 95% of offered beats | 100% (3591 of 3591 beats) | `make test` (throughput) |
| idle ports' clock enables off, one downstream port at half load | at least 95% of cycles | 100% on every idle port (N = 4 and N = 2) | `make test` (clock_gate) |
| upstream L1 requested after the switch goes idle | within 32 cycles | worst 24 cycles with ASPM L1 on port 0, 29 with L0s and L1 | `make test` (up_l1) |
| posted writes alone or completions alone, 128 bytes to MPS, with credit updates delayed 1 us | at least 95% of offered beats | 97.8% to 100% into port 0 and port 1, MPS 128, 256 and 512 | `make test` (credit_rtt) |
| max-payload posted writes from every downstream port to port 0 at link rate | at least 95% of port 0's link rate | 98% (N = 4), 97% (N = 2) | `make test` (upstream_rate) |
| `pm_exit` after a TLP's first 256 bits enter for a port in L0s or L1 | within 12 cycles | worst 7 cycles from L0s and from L1 | `make test` (wake_traffic) |
| `pm_exit` for a credit update owed by a port in L0s | within 12 cycles of the credits' return, so at most 12 after the freeing TLP's last beat leaves | worst 3 cycles after that last beat (downstream port), 0 (port 0) | `make test` (wake_credit) |
| port 0's `pm_exit` after a downstream link leaves L1 | within 12 cycles | worst 1 cycle | `make test` (wake_up_link) |

| Check | Target | Result | Make target |
| --- | --- | --- | --- |
| RTL line coverage over the regression | 90% | 99.7% (1461 of 1466 measured lines), branches 99.0% | `make coverage` |
| functional cover bins | 90% | 93.1% (761 of 817) | `make coverage` |
| proofs of the ordering queue, credit counters and L1 coordination | unbounded | L1 coordination unbounded (abc pdr); ordering and credits bounded at 6 steps (abc bmc3); nine deliberate test bugs each fail their proof | `make formal` |
| mutants, each against the test in its row | every one killed, at most two waived | 70 rows: 67 killed, 1 proved equivalent, 2 waived | `make mutants` |

The coverage figures come from a run before this round's RTL changes and
new tests were merged (verification document, Coverage).

Synthesis of the default build for ASAP7 at 533 MHz (`make synth`, before
placement, ideal clocks). The figures below come from the RTL as it stood
before this round's unlink of failed TLPs, staged MSI refresh and open flag
of the core reset, and the last two rows from a run before that. A run of
`make synth` on this RTL was started and had not finished when this was
written.

| Figure | Value |
| --- | --- |
| cells | 604,403 |
| macros | 106 (22 fakeram7_256x256, 84 fakeregfile_128x64) |
| worst setup slack, slow corner | -179,253 ps on paths that used the core reset net as data (through the ports' open gating to the downstream outputs). The open flag replaces that gating, which no synthesis run has confirmed yet |
| worst setup slack of every other path | +56.3 ps (an input path, port 3 `link_state` to the egress arbiter) |
| worst hold slack, fast corner | -1.4 ps (flop outputs straight into macro write data, before hold repair) |

Layout of single units of the default build (`make pnr PNR_UNITS=<unit>`,
ASAP7, 1875 ps at both corners, port budgets as in synthesis). The switch
as a whole, about 604,000 cells, is too large to place and route on the
24 GB machines we use, so units are laid out one at a time. Both runs below
are of the RTL before this round, which these two units have not changed
since. The `tls_ingress_p0` run was interrupted during detailed routing and
resumed from its global route.

| Unit | Setup slack, WC | Hold slack, BC | Cells | Area (um2) | Utilization | Router DRC |
| --- | --- | --- | --- | --- | --- | --- |
| `tls_ingress` (port 0) | +455.2 ps | +36.7 ps | 13,598 | 1,736.3 | 45.7% | 0 |
| `tls_pm` | +367.1 ps | +38.4 ps | 2,028 | 227.7 | 48.2% | 0 |

## Repository

| Path | Contents |
| --- | --- |
| `rtl/` | the RTL, listed in `rtl/tls.f`; `rtl/lib/` holds the RAM, register-file, FIFO, clock-gate and reset-synchronizer wrappers, and `rtl/lib/asap7/` the simulation models of the PDK macros they map to |
| `dv/tb/` | module-based testbench: root, DLL and LTSSM, and endpoint BFMs, reference model, checkers, tests |
| `dv/unit/` | unit testbenches of the ordering queues, the source buffer and the RAM wrappers |
| `dv/cocotb/` | cocotb test with cocotbext-pcie's root complex and endpoints |
| `dv/tests/cases/` | regression list and known failures |
| `dv/mutants/` | the mutant table, deliberate one-line test bugs, and its waivers |
| `dv/formal/` | SymbiYosys harnesses of the ordering queue, the credit counters and L1 coordination, their random simulation, and the proofs' deliberate test bugs |
| `dv/gate/` | testbench that runs the synthesized netlist from unknown state in Icarus |
| `model/` | Murphi models of the ordering rules, the queue pipeline, L1 coordination and the PME_TO_Ack collection |
| `doc/` | interface specification with registers, microarchitecture, verification, design review |
| `sw/tls_regs.h` | register header for software |
| `syn/` | elaboration checks, synthesis and layout configs, constraints and timing scripts |
| `scripts/` | regression, mutant, coverage and layout-table scripts |

## Running

```
make lint elab test mutants formal
```

This is the command continuous integration runs (`.ci/run`, which first
installs cocotb and cocotbext-pcie with pip and ccache with apt). `make
lint` runs Verilator `-Wall` and slang on all five builds, `make elab`
reads the design with Yosys and fails on latches, loops, undriven or
multiply driven nets, `make test` runs the unit testbenches, the top-level
regression and the cocotb test, `make mutants` runs every mutant of the
table against the test named in its row, and `make formal` runs the
SymbiYosys proofs, their random Verilator run and their deliberate test
bugs.

Outside continuous integration:

| Target | What it does |
| --- | --- |
| `make coverage` | the whole regression with Verilator line, branch and covergroup coverage, merged and checked against the exclusion list |
| `make model` | the Murphi models with rumur (`apt-get install rumur`) |
| `make synth` | synthesis and timing of the default build with OpenROAD-flow-scripts (`FLOW_HOME`) |
| `make pnr` | place and route of the default build's units one at a time (`PNR_UNITS`), and a table of their slack, size and router DRC |
| `make gate` | the synthesized netlist from unknown state in Icarus through reset |

## Known issues

* `reset_held_route` and `reset_held_peer` (eight runs, listed as known
  failures) no longer reach their case. They filled the spare entries with
  failed TLPs behind a blocked head, which are now unlinked and freed at
  once. Their stimulus must hold the spares with failed requests that
  egresses have already taken at stalled links.
* Non-posted requests that fail after their first beat was offered, at
  links that hold `tx_ready` low, can hold more than the four spare entries
  of a port, and receive then waits for those links to move.
* A request popped by a drain while it is still arriving, then failing, is
  released without a UR (design review, unlink table, row 3). No top-level
  test reaches that case.
* `reset_poison_np` passes, but the fault it was written for (a non-posted
  request that ends poisoned after its first word was offered releasing the
  next held request early) was found already handled by reading the RTL,
  and the ports cannot show whether the test reaches that window.
* Take-time routing review (design review): the word 0 held in a
  downstream port's width converter (row 1) has no top-level test yet, and
  `reset_held_upsize` is being written for it. Rows 2 to 7 were settled in
  the specification or the notes, and no test checks them yet.
* An INTx change reaches the message unit two cycles after egress 0 has
  consumed the downstream message, so a change consumed in the two cycles
  before a grant counts as coming after it.
* The testbench does not check the priority order of generated messages,
  because the cycle of a request is not visible at the ports.
* 112 completion header credits cover a 1 us round trip only for
  completions of 128 bytes or more. Completions of 64 bytes reach about 61%
  of line rate at that round trip.
* The chunk tables are held in flops (about 28 kbit in the default build,
  55 kbit at MPS 512 and 46 kbit with eight downstream ports).
* An owed credit update is tested only from L0s, because a port that holds
  a TLP is not idle for L1.
* The six fault runs of the PME_TO_Ack model have top-level tests only
  where the design review's last tables name one. The three same-cycle
  points of that model are reached by sweeps (`pme_take_reset`,
  `pme_ack_link`, `pme_marker_copy`), and near those points the reference
  model accepts either outcome the specification allows.
* Proofs: the ordering-queue and credit-counter proofs are bounded at 6
  steps (abc bmc3). abc pdr ran 7 to 14 minutes on them and k-induction 5
  minutes without a result, so the target stays missed with that depth.
  Only L1 coordination is proved unbounded. The proofs leave out more than
  two sources, broadcast masks, the unlink of failed TLPs, an IDO table of
  more than one row, `tls_credit_track`, the PME_TO_Ack collection and the
  routing time before `tls_pm`.
* Coverage was measured before the unlink, the staged MSI refresh, the
  reset open flag and this round's tests were merged (verification
  document, Coverage). 56 functional bins were unhit then, among them links
  going down in L0s, L1 or during a power request, whole-switch resets in
  several traffic phases and I/O toward port 0.
* Synthesis and layout: `make synth` has not finished on this round's RTL,
  so the synthesis table is of older RTL and the open flag's removal of the
  reset-net paths is unconfirmed. Of the units, only `tls_ingress` (port 0)
  and `tls_pm` have been laid out. `tls_order` (port 1) stopped in clock
  tree synthesis (the resizer's buffer limit), `tls_msg` and `tls_cfg`
  first stopped at pin placement (since given a lower utilization),
  `tls_xbar` (87,163 cells) is too large for one run, and the downstream
  `tls_credit` and the rest were not run to the end. `make gate` has not
  been run.
* Mutants m03 and m13 survive and are waived as equivalent, and m15
  survives and is proved equivalent at the ports its handshakes qualify
  (reasons and proof in `dv/mutants`). The other 67 of the 70 are killed.
* Continuous integration misses its ten-minute aim. The last `.ci/run` on a
  fresh clone took 4215 s on the 8-core machine while synthesis and two
  layouts ran beside it. Nearly all of its time is compiling the 78
  Verilator models, 70 of them mutants.
