# Telesto-PCIe

Telesto-PCIe is a PCI Express Gen4 switch core in SystemVerilog. It has one x8
upstream port and N x4 downstream ports (N = 4 in the default build), forwards
TLPs cut-through over one virtual channel, and ends at each port's data link
layer: every port exchanges whole TLPs, flow-control credits and a link-power
handshake with a DLL and LTSSM outside the core.

```
                 upstream DLL (x8, 256 bit)
                          |
              +-----------+-----------+
              |   tls_ingress (0)     |--- tls_cfg (bridge registers)
              |   tls_credit (0)      |
              +-----------+-----------+
                          |  links, reads, releases
   +----------+    +------+------+    +-----------+
   | tls_order|<---|  tls_xbar   |--->| tls_msg   |  completions, messages
   | per port |--->| arbitration |    +-----------+
   +----------+    | 256-bit xbar|    +-----------+
                   +------+------+    | tls_pm    |  ASPM, resets, clock gates
                          |           +-----------+
     +----------+---------+---------+----------+
     | port 1   | port 2  | port 3  | port 4   |  upsize 128->256, ingress,
     | ingress  | ingress | ingress | ingress  |  credit, downsize 256->128
     +----------+---------+---------+----------+
                 downstream DLLs (x4, 128 bit)
```

## Features

The list below is filled in from the test results of this tree.

## Repository

| Path | Contents |
| --- | --- |
| `rtl/` | the RTL, `rtl/tls.f` lists it, `rtl/lib/` holds the RAM, register-file, FIFO, clock-gate and reset-synchronizer wrappers |
| `dv/tb/` | module-based testbench: root, DLL/LTSSM and endpoint BFMs, reference model, checkers |
| `dv/unit/` | unit testbenches of the ordering queues and the source buffer |
| `dv/cocotb/` | cocotb test with cocotbext-pcie's root complex and endpoints |
| `dv/tests/cases/` | regression list and known failures |
| `model/` | Murphi models of the ordering rules and the queue pipeline |
| `doc/` | interface specification, registers, microarchitecture, verification, design review |
| `sw/tls_regs.h` | register header for software |
| `syn/` | elaboration checks |

## Running

```
make lint elab test
```

This is the command continuous integration runs (`.ci/run`). `make model`
runs the Murphi models with rumur, outside continuous integration.

## Known issues

Filled in from the test results of this tree.
