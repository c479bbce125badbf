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
  chosen for sending, and is withdrawn if its enables fall before that.
* Per-egress ordering queues over the source's header entries, with RO and
  IDO, so posted writes and completions pass a blocked non-posted request.
  Weighted round robin over sources at each egress, in runs of each
  source's weight.
* Fixed per-type credits that cover a 1 us credit round trip for posted
  writes and for completions of 128 bytes or more (112 header and 1024 data
  credits each upstream, 56 and 512 downstream), backed by payload memory in
  64-byte chunks sized for the worst mix the credits allow. Receiver
  overflow detection and partner credit tracking with infinite credits.
* Per-port ASPM with L0s and L1 entry timers and hysteresis, coordinated
  upstream L1, wake on traffic, on an owed credit update and of port 0 by a
  downstream L1 exit, each within its stated bound, PME_Turn_Off broadcast
  with one PME_TO_Ack after every owing port has answered or been reset,
  PM_PME forwarding, D3hot with L1 entry, and per-port datapath clock
  gates.
* Resets: power-on, upstream link down and hot reset, and downstream link
  down and Secondary Bus Reset as port resets, each tested under traffic
  with an access right after it. Non-posted requests queued for a resetting
  port get UR completions, except those whose own source port has reset
  since, which get none. A port comes back only once everything queued for
  it before the reset is gone, and a reset marker applies the port's INTx
  release and PME_TO_Ack in order behind its earlier posted writes. An
  upstream link down or hot reset link state sends a hot reset on every
  downstream port. The core reset synchronizer is cleared from a flop,
  never from a decode of the link inputs, and the sticky AER registers hold
  while a whole-switch reset can fall. The ports' handshakes open from a
  flop of their own after a core reset, so the reset net is never data. A
  TLP sees a port as it was when its own port took the TLP's first 256
  bits, however long it then waits ahead of the buffer, so a TLP taken
  before a peer's reset never reaches the device that comes up after it.
* Builds with 2, 4 and 8 downstream ports and Max_Payload_Size of 128, 256
  and 512 bytes.

## Measured results

| Target | Required | Measured | Make target (test) |
| --- | --- | --- | --- |
| uncontended cut-through latency, first beat in to first beat out | at most 16 cycles | 11 to 12 cycles, both directions | `make test` (latency) |
| max-payload posted writes from port 0 over four downstream ports | at least 95% of offered beats | 100% (3591 of 3591 beats) | `make test` (throughput) |
| idle ports' clock enables off, one downstream port at half load | at least 95% of cycles | 100% on every idle port (N = 4 and N = 2) | `make test` (clock_gate) |
| upstream L1 requested after the switch goes idle | within 32 cycles | worst 23 cycles with ASPM L1 on port 0, 30 with L0s and L1 | `make test` (up_l1) |
| posted writes alone or completions alone, 128 bytes to MPS, with credit updates delayed 1 us | at least 95% of offered beats | 97.8% to 100% into port 0 and port 1, MPS 128, 256 and 512 | `make test` (credit_rtt) |
| max-payload posted writes from every downstream port to port 0 at link rate | at least 95% of port 0's link rate | 98% (N = 4), 97% (N = 2) | `make test` (upstream_rate) |
| `pm_exit` after a TLP's first 256 bits enter for a port in L0s or L1 | within 12 cycles | worst 5 cycles from L0s and from L1 | `make test` (wake_traffic) |
| `pm_exit` for a credit update owed by a port in L0s | within 12 cycles of the credits' return, so at most 12 after the freeing TLP's last beat leaves | worst 3 cycles after that last beat (downstream port); port 0 asserts it 2 cycles before that beat leaves | `make test` (wake_credit) |
| port 0's `pm_exit` after a downstream link leaves L1 | within 12 cycles | worst 1 cycle | `make test` (wake_up_link) |

| Check | Target | Result | Make target |
| --- | --- | --- | --- |
| RTL line coverage over the regression | 90% | 99.7% (1553 of 1557 measured lines), branches 99.4% (682 of 686), over all 370 runs | `make coverage` |
| functional cover bins | 90% | 99.9% (815 of 816), and every cover window hit | `make coverage` |
| proofs of the ordering queue, credit counters and L1 coordination | proved, a bounded proof stating its depth | unbounded: L1 coordination (abc pdr), receive credit counters (k-induction, in `make formal`), ordering lists, unlink, hold and pass rules (k-induction, `make formal-long`). Bounded at 7 steps: the partner credit counters. The ordering pass rules also hold to 12 steps (abc bmc3, `make formal-long`). 84 deliberate test bugs each fail their proof | `make formal`, `make formal-long` |
| mutants, each against the test in its row | every one killed, at most two waived | 70 rows: 67 killed, 1 proved equivalent, 2 waived | `make mutants` |
| synthesized netlist from unknown state, through reset and a short traffic test | passes | passes on the netlist of this RTL: 362 cycles, 60 of 60 TLPs, 14 reads checked | `make gate` |

The coverage figures come from a run of this RTL over every run of the
regression list (verification document, Coverage).

Synthesis of the default build for ASAP7 at 533 MHz (`make synth`, before
placement, ideal clocks), on this RTL. The run meets the setup target at the
slow corner, and OpenSTA's setup check finds no unclocked or unconstrained
path. The RTL changed after this run only inside its simulation-only
sections (stream assertions and their helper registers). Preprocessed with
`SYNTHESIS` defined, every RTL file reads the same as for the run, so the
netlist, the gate-level run and the unit layouts below stand for it. The
netlist and the gate-level run were not run again. The layout settings
changed after this run, but `make synth` does not read them (`syn/pnr.mk`,
`syn/pnr_repair.tcl`), so it was not run again either.

| Figure | Value |
| --- | --- |
| cells | 644,080 |
| macros | 106 (22 fakeram7_256x256, 84 fakeregfile_128x64) |
| worst setup slack, slow corner | +30.1 ps (an input path, port 1 `dn_req_i` `link_up` through its reset condition to egress 1's arbiter, 28 levels), no negative slack |
| worst setup slack of the next units | +113.6 ps (`tls_credit`, into a macro address), +145.3 ps (`tls_order`) |
| worst hold slack, fast corner | -1.4 ps (flop outputs straight into macro write data, before hold repair) |

Layout of single units of the default build (`make pnr`, ASAP7, 1875 ps at
both corners, port budgets as in synthesis). The switch as a whole, about
646,000 cells, is too large to place and route on the 24 GB machines we use,
so units are laid out one at a time: the units under 40,000 cells whole,
`tls_credit` at a reduced size and `tls_xbar` unit by unit, as the
microarchitecture document describes (Layout). The figures come from the
flow's reports, read by `scripts/pnr_table.py`. The constraints clock the
gated datapath clock port of `tls_xbar_egress` (`eg_clk_i`) with `clk_i`,
and `make pnr` fails on an unclocked register or an unconstrained endpoint
(OpenSTA `check_setup`, last column).

The rows below were laid out from this RTL, apart from simulation-only
assertions and cover properties, with the layout settings in `syn/` as they
are now. They ran one unit at a time with the flow command of `make pnr`
(`make pnr PNR_UNITS=<unit>` gives the same), not as one `make pnr`. The
repair hook then differed from the committed one only in its comments and,
for some of them, in its check that the hold buffer cell exists, and some
units without macros ran with the 10 um macro halo given on the command
line, which only macro placement reads.

| Unit | Setup WC | Hold WC | Setup BC | Hold BC | Cells | Area (um2) | Utilization | Router DRC | Unclocked or unconstrained |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tls_credit_track` (port 0) | +149.1 ps | +81.5 ps | +732.7 ps | +38.7 ps | 34,751 | 4,392.6 | 43.0% | 0 | 0 |
| `tls_cfg` | +69.1 ps | +72.3 ps | +485.4 ps | +35.9 ps | 34,005 | 4,222.8 | 36.5% | 0 | 0 |
| `tls_ingress` (port 0) | +301.1 ps | +30.3 ps | +560.5 ps | +36.7 ps | 13,306 | 1,736.3 | 45.0% | 0 | 0 |
| `tls_msg` | +126.1 ps | +57.7 ps | +440.6 ps | +36.0 ps | 8,070 | 606.9 | 2.8% | 0 | 0 |
| `tls_order` (port 1) | +26.9 ps | +66.5 ps | +422.6 ps | +29.2 ps | 33,447 | 7,367.9 | 43.4% | 0 | 0 |
| `tls_pm` | +328.9 ps | +9.8 ps | +561.3 ps | +36.4 ps | 1,982 | 221.3 | 48.1% | 0 | 0 |
| `tls_xbar_arb` | +46.6 ps | +23.1 ps | +602.0 ps | +37.4 ps | 4,666 | 463.5 | 51.2% | 0 | 0 |
| `tls_xbar_egress` (port 1) | +281.3 ps | +32.3 ps | +780.0 ps | +32.9 ps | 20,774 | 2,364.3 | 21.2% | 0 | 0 |
| `tls_xbar_sched` | +311.1 ps | +32.6 ps | +548.8 ps | +38.2 ps | 304 | 25.9 | 59.6% | 0 | 0 |
| `tls_xbar_upsize` | +525.5 ps | +18.4 ps | +649.1 ps | +48.7 ps | 2,217 | 297.1 | 47.6% | 0 | 0 |
| `tls_xbar_downsize` | +509.0 ps | +17.1 ps | +646.3 ps | +49.2 ps | 1,993 | 244.5 | 54.7% | 0 | 0 |
| `tls_xbar_early_fail` | +735.6 ps | +24.2 ps | +1,053.8 ps | +37.6 ps | 563 | 59.1 | 43.5% | 0 | 0 |

`tls_credit` (port 1) does not pass yet; the known issues give its best
figures.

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
lint` runs Verilator `-Wall` and slang on all five builds, and a slang
warning fails it. `make elab` reads the design with Yosys and fails on
latches, loops, undriven or multiply driven nets. `make test` runs the unit
testbenches, the top-level regression and the cocotb test, and the
regression also fails where a listed known failure passes or names no run.
`make mutants` runs each test of the mutant table once unmutated, then
every mutant against the test named in its row, and a mutant counts as
killed only where that test fails by a check or the cycle watchdog
(verification document, Mutants). `make formal` runs the SymbiYosys proofs,
their random Verilator run and their deliberate test bugs.

Outside continuous integration:

| Target | What it does |
| --- | --- |
| `make coverage` | the whole regression with Verilator line, branch and covergroup coverage, merged and checked against the exclusion list, and the count of every cover window; fails on a covergroup missing from the data |
| `make formal-long` | the unbounded proofs of the ordering queue by k-induction (`prove_fifo` 203 s, `prove_unlink` 217 s, `prove_hold` 1,303 s, `prove_pass` 6 s) and the pass rules to 12 steps (`pass_deep`, 1,840 s) |
| `make model` | the Murphi models with rumur (`apt-get install rumur`) |
| `make synth` | synthesis and timing of the default build with OpenROAD-flow-scripts (`FLOW_HOME`); fails on a negative setup slack at the slow corner, while hold at the fast corner is before hold repair and only reported (`make synth-check` repeats this last step on the reports) |
| `make pnr` | place and route of the default build's units (`PNR_UNITS`), one at a time on every core unless `PNR_JOBS` says more, each to its end, and a table of their slack, size, router DRC, routing and timing checks; a unit fails on a negative slack, a router DRC violation, a route log that does not show every net routed, or an unclocked register or unconstrained endpoint |
| `make gate` | the synthesized netlist from unknown state in Icarus through reset and a short traffic test (`GATE_NETLIST` names another netlist); 62 s to build and 148 s to run in the last run |

## Known issues

* Non-posted requests that fail after their first beat was offered, at
  links that hold `tx_ready` low, can hold more than the four spare entries
  of a port. Receive then waits for those links to move, and so can the
  drain of another port whose TLP waits behind them, with its
  `fc_init_ready` (interface specification, Resets). The wait ends when the
  stalled data link layers take their next beat, so it is a stall that
  lasts as long as theirs and not a lock of the switch's own making.
* Take-time routing review (design review): `reset_held_upsize` passes
  with and without the width converter's record of the open ports, so no
  test fails without that record (row 1). `review_window_wait`,
  `review_exit_routed` and `review_init_wait` reach their case only with
  eight downstream ports.
* Design review rows that no test reaches, or reaches only in part, apart
  from those listed below: IDO completions keyed by completer ID (random
  runs only, second reading, row 1), a full buffer refilled as its credits
  return (revised buffer, row 8), 64-byte completions at a 1 us round trip
  (revised buffer, row 10) and the egress that had chosen a TLP before its
  unlink (unlink, rows 4 and 6). The bounds of `review_read_stream` (three
  later TLPs) and `review_reset_rx` (64 cycles) are the tests' own, because
  the specification gives none.
* Two errors of one TLP in one cycle (a poisoned request that is also UR)
  have no test, so the rule the interface specification gives for them
  (logged once, UR first) and the merged message are not checked.
* `reset_aer_tear` sweeps an upstream link drop across the logging of an
  error and a mask write and finds the sticky AER registers whole, but in
  zero-delay simulation the asynchronous clear never tore them before the
  hold was added either, so the test does not show the tear. The hold is
  checked by the assertion `a_sticky_held`, and the registered core reset
  request by `a_core_reset_from_flop`. No simulation shows the glitch of the
  link inputs that the registered request removes.
* `pm_req` and `pm_exit` keep their values in the cycle a whole-switch
  reset condition appears and fall in the next cycle with the core reset.
  The link BFM accepts `pm_req` falling in any cycle while its port or the
  switch is in reset or `fc_init_ready` is low, so the cycle that the
  interface specification gives is not checked.
* A downstream port's `rx_ready` can be held low under an offered beat only
  with eight downstream ports (five stalled links holding failed requests),
  so the `close_dn_rx` tests, which close a port in that state, run only in
  that build. With fewer ports the buffer has room for every failed request
  a port can hold.
* Reads that a downstream port took whole before its own reset are still
  forwarded, and their completions reach the device that came up after the
  reset. The interface specification rules out only the switch's own UR
  completions in that case, and the `close_dn_rx` tests accept the stray
  completions at the new device.
* The link BFM's transmit side keeps its record of an offered first beat
  (cycle, header, busy flag, latency start) when a reset takes away a first
  beat it never took, until the next TLP at that port ends. Nothing in the
  testbench checks its own receive beats for stability while they wait,
  because the BFM holds them by construction.
* With a weight above 1, an egress that could choose in consecutive cycles
  waits one cycle when the source whose turn it is runs out of TLPs in
  mid-turn.
* An Unlock with data that fails after an egress has granted it has already
  released that egress's lock, and the egress ends it poisoned. The
  interface specification does not state this case.
* The gate-level testbench checks only that a downstream `hot_reset_out`
  stays low outside the three cycles after an upstream link down, not that
  it rises.
* The `tls_credit` unit testbench fails its first cycles on `a_addr_in_range`
  in `tls_ram_1p` with `+verilator+seed+3` or `+verilator+seed+5` under
  random initial state, as the gate-level run does. Its make target runs
  the default seed.
* The faults in the last table of the design review were fixed without a
  second review from the documents alone.
* In the interface specification, simple tables whose first column wraps
  (malformed checks, configuration and memory routing) render the wrapped
  line as a row of its own.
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
* An owed credit update of the switch is tested only from L0s, because a
  port that holds a TLP is not idle for L1.
* The six fault runs of the PME_TO_Ack model have top-level tests only
  where the design review's last tables name one. Near the model's
  same-cycle points the reference model accepts either outcome the
  specification allows.
* `reset_core_phase` lowers the core reset on a rising edge, because the
  coverage monitor notices a power-on reset only at the next falling edge.
* Proofs: `credit-partner` is bounded at 7 steps (54 s in `make formal`)
  after three attempts at k-induction and one with abc pdr. The third, on a
  rebuilt shadow, proved six of nine groups of assertions but not the link
  to the RTL, the data sum and the data bound, which equate the unit's
  12-bit counters with sums of the shadow counts. A full credit cycle
  (every header credit consumed, sent, freed, carried by an UpdateFC and
  shown again) takes 8 steps, and the eighth step returned neither within
  12 minutes with abc bmc3 nor within 20 minutes with yices. No bounded run
  reaches the wrap of a credit field. Three credit invariants read only the
  harness's shadow, so their test bugs change the harness, not the RTL.
  `prove_pass` takes the stamp invariants that `prove_hold` proves as
  assumptions, so it shows the passing rules only together with
  `prove_hold`. The ordering proofs in `make formal` stay bounded at 6
  steps, and the 12 steps of `pass_deep` (1,840 s) drain both sources after
  an unlink but not after a relink into a full source, which needs 14.
  Every invariant of the unbounded tasks has a deliberate test bug, but no
  bounded task reaches an epoch of the posted stamps (step 9 at the
  earliest), so the test bugs of the two aging bounds age entries without
  one (Verification, Deliberate test bugs). `make formal-long` has not been
  run end to end (its tasks were run one at a time). The proofs leave out
  more than two sources, an IDO table of more than one row,
  `tls_credit_track`, the PME_TO_Ack collection and the routing time before
  `tls_pm`.
* `make gate` ran on the netlist of this RTL with the default build only
  and without resets in mid-traffic, errors, power states or messages. Two
  assertions (`a_addr_in_range` in `tls_ram_1p`, `a_last_in_range` in
  `tls_xbar_sched`) fail at the first clock edge under random initial
  state in the gate testbench's RTL run while the reset is still low, so
  that run masks them for two cycles, as the regression does.
* Layout: `make pnr` fails, because one unit of its list does not pass.
  `tls_credit` of port 1 (81,824 cells after global routing) stops in
  detailed routing (the flow command of `make pnr` for `tls_credit:1`,
  detailed routing on six cores). With the 10 um macro halo and the hold buffer cell, global
  routing routes it with no overflow in 33 minutes (without them it gave up
  on congestion after 9 h 27 min), and the repair that follows leaves no
  setup or hold violation on the global routes (worst +2.2 ps setup, +3.1 ps
  hold). Detailed routing then used up the machine's 24 GB: the kernel
  stopped it at 24.4 GB, 60% through its first pass. Detailed routing here
  takes about 0.3 MB per cell (10.9 GB for the 34,005 cells of `tls_cfg`),
  so the unit needs more memory than these machines have. Laying it out by
  its parts, which the requirements allow past 40,000 cells, was not tried.
  Port 0's `tls_credit_store` (about 88,000 cells) is not laid out. Hold
  misses on input paths come from port budgets timed from the ideal clock
  while a unit's flops and macros sit at the end of its clock tree, 530 to
  580 ps after the clock port at the slow corner in `tls_credit`; the repair
  hook answers them with hold buffers. In `tls_credit` the clock tree step
  takes 86 minutes, most of it in that repair, and ends with hold estimated
  from placement still 184.7 ps short at the header store's read address;
  timed on the global routes, 37 endpoints miss hold, and the repair after
  global routing closes them. The flow also warns that the BC arcs of
  the XOR and XNOR cells do not match the WC ones (STA-1111), which may
  leave those arcs untimed at BC.
* One functional bin is not hit (a Secondary Bus Reset of an idle
  downstream port), which `aer_enables` and `reset_hot_phase` hit before
  the take-time routing changes, for a reason not yet found.
* Mutants m03 and m13 survive and are waived as equivalent, and m15
  survives and is proved equivalent at the ports its handshakes qualify
  (reasons and proof in `dv/mutants`). That proof is a SymbiYosys miter
  from reset, not eqy or mcy as the requirements name, because eqy compares
  matched state without a reset state and cannot close a changed reset
  value. No mutant row falls in the RTL of the take-time routing, the
  cover windows, the wake and `fc_init_ready` changes or the fixes of the
  design review's last table, because no draw was made after them.
* `make coverage` runs outside continuous integration (5 minutes with
  eight jobs on an otherwise idle machine in the last run), although the
  requirements place coverage in it, to keep continuous integration near
  half an hour.
* Continuous integration aims at half an hour on 8 cores. The last
  `.ci/run` on a fresh clone with an empty home folder and compiler cache
  passed in 984 s (16 minutes) on the 8-core machine, which two builds of
  another run shared for its first minutes. It has not been timed on a
  2-core machine. Nearly all of the time is compiling Verilator models, 70
  of them for mutants.
