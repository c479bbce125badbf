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
   | per egress |      | arbitration,   |      |          messages     |
   +------------+      | 256-bit xbar,  |      +-----------------------+
                       | output FIFOs   |      | tls_pm   ASPM, resets,|
                       +-------+--------+      |          clock gates  |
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
ordering queues.

* Memory, I/O, configuration, completion and message TLPs forwarded
  cut-through, with split completions, peer-to-peer traffic, and
  unroutable requests answered with UR completions.
* Address routing against the memory, 64-bit prefetchable and I/O windows,
  ID routing against the bus numbers, Type 1 to Type 0 conversion, and the
  configuration space of every bridge with PM, PCI Express, MSI and AER
  capabilities and a vendor-specific capability for power policy,
  arbitration weights, ACS controls and credit status.
* Header checks with deferred error handling: a TLP that ends with the RX
  error flag is discarded silently and replayed, and a malformed TLP is
  dropped and logged. A TLP that fails after cut-through began leaves
  poisoned.
* Per-egress ordering queues over the source's header entries, with RO and
  IDO, so posted writes and completions pass a blocked non-posted request.
* Fixed per-type credits, receiver overflow detection, and partner credit
  tracking with infinite credits.
* Per-port ASPM with L0s and L1 entry timers and hysteresis, coordinated
  upstream L1, wake on traffic, and per-port datapath clock gates.
* Resets: power-on, upstream link down and hot reset, and downstream link
  down and Secondary Bus Reset as port resets, each tested under traffic
  with an access right after it (Secondary Bus Reset with the known issue
  below).
* Builds with 2, 4 and 8 downstream ports and Max_Payload_Size of 128, 256
  and 512 bytes.

## Measured results

| Target | Required | Measured | Make target (test) |
| --- | --- | --- | --- |
| uncontended cut-through latency, first beat in to first beat out | at most 16 cycles | 11 to 12 cycles, both directions | `make test` (latency) |
| max-payload posted writes from port 0 over four downstream ports | at least 95% of offered beats | 100% (3591 of 3591 beats) | `make test` (throughput) |
| upstream L1 requested after the switch goes idle | within 32 cycles | 19 cycles worst | `make test` (power) |
| idle ports' clock enables off with one port at half load | at least 95% of cycles | not measured | none |

## Repository

| Path | Contents |
| --- | --- |
| `rtl/` | the RTL, listed in `rtl/tls.f`; `rtl/lib/` holds the RAM, register-file, FIFO, clock-gate and reset-synchronizer wrappers |
| `dv/tb/` | module-based testbench: root, DLL and LTSSM, and endpoint BFMs, reference model, checkers |
| `dv/unit/` | unit testbenches of the ordering queues and the source buffer |
| `dv/cocotb/` | cocotb test with cocotbext-pcie's root complex and endpoints |
| `dv/tests/cases/` | regression list and known failures |
| `dv/mutants/` | the mutant table, deliberate one-line test bugs, and its waivers |
| `model/` | Murphi models of the ordering rules and the queue pipeline |
| `doc/` | interface specification with registers, microarchitecture, verification, design review |
| `sw/tls_regs.h` | register header for software |
| `syn/` | elaboration checks |

## Running

```
make lint elab test mutants
```

This is the command continuous integration runs (`.ci/run`, which first
installs cocotb and cocotbext-pcie with pip). `make lint` runs Verilator
`-Wall` and slang on all five builds, `make elab` reads the design with
Yosys and fails on latches, loops, undriven or multiply driven nets, `make
test` runs the unit testbenches, the top-level regression and the cocotb
test, and `make mutants` runs the mutants of the units whose own tests pass.
`make model` runs the Murphi models with rumur (`apt-get install rumur`),
outside continuous integration.

## Known issues

* Fixed per-type credits cover about half of a 1 us credit round trip (448
  P data credits, 7 KB, upstream and 192, 3 KB, downstream), so a single
  type reaches about half of line rate at that round trip. Credit loans were
  removed because credits lent to an idle type cannot be taken back.
* Every TLP longer than one word takes a whole Max_Payload_Size slot, so
  128-byte TLPs use half of the payload memory.
* Non-posted requests queued for a downstream port when it resets are
  released without the UR completion the specification requires. The three
  `reset_sbr` runs fail for this reason and are listed in
  `dv/tests/cases/known_failures.list`.
* PME_Turn_Off with no live downstream port is never acknowledged, and the
  PME_TO_Ack collection cannot see which ports owe an acknowledgement.
* Reset markers are not built, so a reset port's INTx wires are not released
  and its owed PME_TO_Ack is not counted in order.
* The clock-enable target (95% off on idle ports) has no test yet.
* No synthesis or timing run exists yet (`make synth`, `make pnr`), and no
  SymbiYosys proofs or coverage measurement. The Murphi models cover the
  ordering rules and the queue pipeline, not L1 coordination.
* `tls_cfg_bridge.sv` holds a little over 600 lines of logic in one module.
* Continuous integration took 14 minutes on an 8-core machine, over its
  ten-minute aim. Most of it builds the testbench for the five builds.
* Only the mutants of the ordering queues and the source buffer run; those of
  the other units wait for unit tests of their own. Mutant m13 survives and
  is waived as equivalent (reason in `dv/mutants/waivers.tsv`).
