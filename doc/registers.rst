Registers
=========

Every port of the switch is a virtual PCI-to-PCI bridge with its own Type 1
configuration space. Function 0 is the upstream bridge (port 0, Device/Port
Type 0101b) and functions 1 to N are the downstream bridges (ports 1 to N,
Device/Port Type 0110b). The downstream bridge of port ``p`` sits on the
upstream bridge's secondary bus as device ``p-1``, function 0. The header and
the PM, PCI Express, MSI and AER capabilities follow the layout and register
semantics of cocotbext-pcie, so its root complex enumerates the switch as it
would its own switch model. A vendor-specific extended capability holds the
power policy, arbitration weights, ACS controls and credit status of each
port.

Both bridge types share one layout. Where a field differs between them the
tables give both values. ``CFG`` names the configuration struct of the build,
and the value in parentheses is that of the default build (four downstream
ports, 256-byte Max_Payload_Size).

Access
------

Configuration requests reach the switch through the upstream port only. A
request selects a bridge, a dword (``reg_num``, byte offset divided by four)
and, for a write, four byte enables. Data is in register order: bit 0 of the
write and read data is bit 0 of the register, and byte enable ``i`` covers
bits ``8i+7:8i``. The answer comes three cycles after the request.

* A dword that no table lists reads 0 and ignores writes. This covers both
  BARs, the Expansion ROM Base Address and everything from 0x164 to 0xFFF.
* Bits a table does not list are reserved. They read 0 and ignore writes.
* A write changes only the bytes whose enables are set.
* A write is applied, and visible on the routing outputs, by the cycle of its
  answer.
* When hardware sets a status bit in the same cycle as a write clears it, the
  bit stays set.
* A Type 0 configuration write to the upstream bridge captures its bus number
  (``target_id[15:8]``) and device number (``target_id[7:3]``). Reads capture
  nothing. The captured pair and the function number form the upstream
  bridge's ID. A downstream bridge's ID is the upstream bridge's Secondary Bus
  Number, device ``p-1`` and function 0.

Access types:

======  ====================================================================
Type    Meaning
======  ====================================================================
RO      read-only, writes are ignored
RW      read-write
RW1C    read, write 1 to clear, writing 0 has no effect
RWS     RW, sticky
RW1CS   RW1C, sticky
ROS     RO, sticky, set by hardware
======  ====================================================================

Sticky fields reset on the power-on reset (``por_rst_ni``) only. Every other
field resets on the core reset (``rst_ni``). While the upstream bridge's
Secondary Bus Reset bit is set, every downstream bridge holds its non-sticky
fields at their reset values and ignores writes, because the downstream
bridges sit on the upstream bridge's secondary bus. Sticky fields and the
captured bus and device numbers are not affected by a Secondary Bus Reset.

Capability map
--------------

======  =======================  ========  =======  ==========================
Offset  Structure                ID        Version  Next
======  =======================  ========  =======  ==========================
0x000   Type 1 header            ---       ---      Capabilities Pointer 0x40
0x040   Power Management         0x01      3        0x48
0x048   PCI Express              0x10      2        0x84
0x084   MSI (64-bit)             0x05      ---      0x00
0x100   AER                      0x0001    2        0x140
0x140   Vendor-specific          0x000B    1        0x000
======  =======================  ========  =======  ==========================

The AER structure is the 44-byte form of a port that is not a Root Port. It
ends at 0x12B, and 0x12C to 0x13F read 0.

Type 1 header
-------------

0x00 Vendor ID and Device ID

=====  ==========  ======  ============================
Bits   Field       Access  Reset
=====  ==========  ======  ============================
15:0   Vendor ID   RO      CFG.vendor_id (0x1D0F)
31:16  Device ID   RO      CFG.device_id (0x7E50)
=====  ==========  ======  ============================

0x04 Command and Status

=====  ============================  ======  =====  ===============================
Bits   Field                         Access  Reset  Notes
=====  ============================  ======  =====  ===============================
0      I/O Space Enable              RW      0
1      Memory Space Enable           RW      0
2      Bus Master Enable             RW      0
6      Parity Error Response         RW      0      enables bit 24
8      SERR# Enable                  RW      0      enables own ERR_FATAL, ERR_NONFATAL
10     Interrupt Disable             RW      0
19     Interrupt Status              RO      0
20     Capabilities List             RO      1
24     Master Data Parity Error      RW1C    0      see Error logging
27     Signaled Target Abort         RW1C    0      see Error logging
28     Received Target Abort         RO      0      the switch issues no requests
29     Received Master Abort         RO      0      the switch issues no requests
30     Signaled System Error         RW1C    0      see Error logging
31     Detected Parity Error         RW1C    0      see Error logging
=====  ============================  ======  =====  ===============================

The dword reads 0x0010_0000 after reset.

0x08 Revision ID and Class Code

=====  ===========  ======  =========================
Bits   Field        Access  Reset
=====  ===========  ======  =========================
7:0    Revision ID  RO      CFG.revision_id (0x01)
31:8   Class Code   RO      0x060400
=====  ===========  ======  =========================

0x0C Cache Line Size, Latency Timer, Header Type, BIST

=====  =====================  ======  =====
Bits   Field                  Access  Reset
=====  =====================  ======  =====
7:0    Cache Line Size        RW      0x00
15:8   Primary Latency Timer  RO      0x00
22:16  Header Layout          RO      0x01
23     Multi-Function Device  RO      0
31:24  BIST                   RO      0x00
=====  =====================  ======  =====

0x18 Bus Numbers

=====  ========================  ======  =====
Bits   Field                     Access  Reset
=====  ========================  ======  =====
7:0    Primary Bus Number        RW      0x00
15:8   Secondary Bus Number      RW      0x00
23:16  Subordinate Bus Number    RW      0x00
31:24  Secondary Latency Timer   RO      0x00
=====  ========================  ======  =====

0x1C I/O Base, I/O Limit and Secondary Status

=====  ==================================  ======  =====  ==========================
Bits   Field                               Access  Reset  Notes
=====  ==================================  ======  =====  ==========================
3:0    I/O Addressing Capability           RO      0x1    32-bit I/O window
7:4    I/O Base address bits 15:12         RW      0x0
11:8   I/O Addressing Capability           RO      0x1
15:12  I/O Limit address bits 15:12        RW      0x0
24     Master Data Parity Error            RW1C    0      see Error logging
27     Signaled Target Abort               RW1C    0      see Error logging
28     Received Target Abort               RO      0
29     Received Master Abort               RO      0
30     Received System Error               RW1C    0      see Received error messages
31     Detected Parity Error               RW1C    0      see Error logging
=====  ==================================  ======  =====  ==========================

The dword reads 0x0000_0101 after reset.

0x20 Memory Base and Limit

=====  ====================================  ======  =====
Bits   Field                                 Access  Reset
=====  ====================================  ======  =====
3:0    reserved                              RO      0x0
15:4   Memory Base address bits 31:20        RW      0x000
19:16  reserved                              RO      0x0
31:20  Memory Limit address bits 31:20       RW      0x000
=====  ====================================  ======  =====

0x24 Prefetchable Memory Base and Limit

=====  ========================================  ======  =====  ==================
Bits   Field                                     Access  Reset  Notes
=====  ========================================  ======  =====  ==================
3:0    Prefetchable Addressing Capability        RO      0x1    64-bit window
15:4   Prefetchable Base address bits 31:20      RW      0x000
19:16  Prefetchable Addressing Capability        RO      0x1
31:20  Prefetchable Limit address bits 31:20     RW      0x000
=====  ========================================  ======  =====  ==================

The dword reads 0x0001_0001 after reset.

0x28 to 0x30 Upper Base and Limit

======  =====  ===================================  ======  ===========
Offset  Bits   Field                                Access  Reset
======  =====  ===================================  ======  ===========
0x28    31:0   Prefetchable Base Upper 32 Bits      RW      0x0000_0000
0x2C    31:0   Prefetchable Limit Upper 32 Bits     RW      0x0000_0000
0x30    15:0   I/O Base Upper 16 Bits               RW      0x0000
0x30    31:16  I/O Limit Upper 16 Bits              RW      0x0000
======  =====  ===================================  ======  ===========

0x34 Capabilities Pointer

=====  ====================  ======  =====
Bits   Field                 Access  Reset
=====  ====================  ======  =====
7:0    Capabilities Pointer  RO      0x40
=====  ====================  ======  =====

0x3C Interrupt Line, Interrupt Pin and Bridge Control

=====  ===================================  ======  =====  ===============================
Bits   Field                                Access  Reset  Notes
=====  ===================================  ======  =====  ===============================
7:0    Interrupt Line                       RW      0x00
15:8   Interrupt Pin                        RO      0x00
16     Parity Error Response Enable         RW      0      enables Secondary Status bit 24
17     SERR# Enable                         RW      0      forwards error messages from below
22     Secondary Bus Reset                  RW      0      see below
=====  ===================================  ======  =====  ===============================

Secondary Bus Reset of a downstream bridge holds that port in reset and sends
hot reset on its link for as long as the bit is set. Secondary Bus Reset of
the upstream bridge resets every downstream bridge as described under Access.

Window decode
~~~~~~~~~~~~~

Routing sees the windows as byte addresses, decoded from the registers alone.
Memory Space Enable, I/O Space Enable and Bus Master Enable are passed on
beside them. A window whose base is above its limit is empty.

==================  ============================================================
Window              Decode
==================  ============================================================
Memory base         ``{0x20[15:4], 20'h00000}``
Memory limit        ``{0x20[31:20], 20'hFFFFF}``
Prefetchable base   ``{0x28, 0x24[15:4], 20'h00000}``, 64 bits
Prefetchable limit  ``{0x2C, 0x24[31:20], 20'hFFFFF}``, 64 bits
I/O base            ``{0x30[15:0], 0x1C[7:4], 12'h000}``
I/O limit           ``{0x30[31:16], 0x1C[15:12], 12'hFFF}``
==================  ============================================================

Power Management capability
---------------------------

======  =====  ====================  ======  =====  ======================================
Offset  Bits   Field                 Access  Reset  Notes
======  =====  ====================  ======  =====  ======================================
0x40    7:0    Capability ID         RO      0x01
0x40    15:8   Next Pointer          RO      0x48
0x40    18:16  Version               RO      3
0x40    31:19  PME, D1, D2 support   RO      0      no PME generation, no D1 or D2
0x44    1:0    PowerState            RW      00b    writes of 01b and 10b are ignored
0x44    3      No_Soft_Reset         RO      1      D3hot to D0 keeps the configuration
0x44    8      PME_En                RW      0
0x44    12:9   Data_Select           RO      0
0x44    14:13  Data_Scale            RO      0
0x44    15     PME_Status            RO      0
0x44    31:24  Data                  RO      0x00
======  =====  ====================  ======  =====  ======================================

PowerState 11b puts the bridge in D3hot, which is passed to power management
and routing of its port.

PCI Express capability
----------------------

PCI Express Capabilities (0x48)

=====  ============================  ======  =======================================
Bits   Field                         Access  Reset
=====  ============================  ======  =======================================
7:0    Capability ID                 RO      0x10
15:8   Next Pointer                  RO      0x84
19:16  Capability Version            RO      2
23:20  Device/Port Type              RO      0x5 upstream, 0x6 downstream
24     Slot Implemented              RO      0 upstream, 1 downstream
29:25  Interrupt Message Number      RO      0
=====  ============================  ======  =======================================

Device Capabilities (0x4C)

=====  ==================================  ======  ==================================
Bits   Field                               Access  Reset
=====  ==================================  ======  ==================================
2:0    Max_Payload_Size Supported          RO      log2(CFG.mps_bytes / 128) (001b)
4:3    Phantom Functions Supported         RO      0
5      Extended Tag Field Supported        RO      1
8:6    Endpoint L0s Acceptable Latency     RO      0
11:9   Endpoint L1 Acceptable Latency      RO      0
15     Role-Based Error Reporting          RO      1
27:18  Captured Slot Power Limit           RO      0
28     Function Level Reset Capability     RO      0
=====  ==================================  ======  ==================================

Device Control and Device Status (0x50)

=====  ===========================================  ======  =====  ==============================
Bits   Field                                        Access  Reset  Notes
=====  ===========================================  ======  =====  ==============================
0      Correctable Error Reporting Enable           RW      0
1      Non-Fatal Error Reporting Enable             RW      0
2      Fatal Error Reporting Enable                 RW      0
3      Unsupported Request Reporting Enable         RW      0
4      Enable Relaxed Ordering                      RW      1
7:5    Max_Payload_Size                             RW      000b   must not exceed bits 2:0 of 0x4C
8      Extended Tag Field Enable                    RW      0
9      Phantom Functions Enable                     RO      0
10     Aux Power PM Enable                          RO      0
11     Enable No Snoop                              RW      1
14:12  Max_Read_Request_Size                        RW      010b
15     Bridge Configuration Retry Enable            RO      0
16     Correctable Error Detected                   RW1C    0      see Error logging
17     Non-Fatal Error Detected                     RW1C    0      see Error logging
18     Fatal Error Detected                         RW1C    0      see Error logging
19     Unsupported Request Detected                 RW1C    0      see Error logging
20     Aux Power Detected                           RO      0
21     Transactions Pending                         RO      0
=====  ===========================================  ======  =====  ==============================

The dword reads 0x0000_2810 after reset.

Link Capabilities (0x54)

=====  =========================================  ======  =============================
Bits   Field                                      Access  Reset
=====  =========================================  ======  =============================
3:0    Max Link Speed                             RO      0x4 (16 GT/s)
9:4    Maximum Link Width                         RO      8 upstream, 4 downstream
11:10  ASPM Support                               RO      11b (L0s and L1)
14:12  L0s Exit Latency                           RO      011b
17:15  L1 Exit Latency                            RO      010b
18     Clock Power Management                     RO      0
19     Surprise Down Error Reporting Capable      RO      0
20     Data Link Layer Link Active Reporting      RO      0 upstream, 1 downstream
21     Link Bandwidth Notification Capability     RO      0
22     ASPM Optionality Compliance                RO      1
31:24  Port Number                                RO      port index ``p``
=====  =========================================  ======  =============================

The dword reads 0x0041_3C84 in the upstream bridge and 0x0p51_3C44 in the
downstream bridge of port ``p``.

Link Control and Link Status (0x58)

=====  ======================================  ======  =====  =========================================
Bits   Field                                   Access  Reset  Notes
=====  ======================================  ======  =====  =========================================
1:0    ASPM Control                            RW      00b    bit 0 enables L0s, bit 1 enables L1
6      Common Clock Configuration              RW      0
7      Extended Synch                          RW      0
19:16  Current Link Speed                      RO      ---    0x4 while the link is up, else 0
25:20  Negotiated Link Width                   RO      ---    8 or 4 while the link is up, else 0
27     Link Training                           RO      ---    downstream: link in Recovery, upstream: 0
29     Data Link Layer Link Active             RO      ---    downstream: link up, upstream: 0
=====  ======================================  ======  =====  =========================================

Read Completion Boundary, Link Disable, Retrain Link, Enable Clock Power
Management and the bandwidth notification bits are not implemented. They read
0 and ignore writes.

Slot Capabilities (0x5C)

Every downstream bridge has a hot-plug slot whose only event is Data Link
Layer State Changed. In the upstream bridge the dwords at 0x5C and 0x60 read
0 and ignore writes.

=====  ===================================  ======  ================================
Bits   Field                                Access  Reset
=====  ===================================  ======  ================================
4:0    buttons, controllers and indicators  RO      0
5      Hot-Plug Surprise                    RO      1
6      Hot-Plug Capable                     RO      1
16:7   Slot Power Limit Value and Scale     RO      0
17     Electromechanical Interlock Present  RO      0
18     No Command Completed Support         RO      1
31:19  Physical Slot Number                 RO      port index ``p``
=====  ===================================  ======  ================================

The dword reads ``0x0004_0060 | (p << 19)`` in the bridge of port ``p``.

Slot Control and Slot Status (0x60)

=====  ========================================  ======  =====  ==================================
Bits   Field                                     Access  Reset  Notes
=====  ========================================  ======  =====  ==================================
5      Hot-Plug Interrupt Enable                 RW      0
12     Data Link Layer State Changed Enable      RW      0
22     Presence Detect State                     RO      ---    the port's ``link_up``
24     Data Link Layer State Changed             RW1C    0      see Hot-plug events and MSI
=====  ========================================  ======  =====  ==================================

Every other bit of the dword reads 0 and ignores writes. Presence is detected
in band only, so Presence Detect State follows the link.

Root and Device Capabilities 2 (0x64 to 0x70)

Root Control and Capabilities (0x64), Root Status (0x68), Device
Capabilities 2 (0x6C) and Device Control 2 and Status 2 (0x70) read 0 and
ignore writes.

Link Capabilities 2 (0x74)

=====  =============================  ======  ================================
Bits   Field                          Access  Reset
=====  =============================  ======  ================================
7:1    Supported Link Speeds Vector   RO      0001111b (2.5 to 16 GT/s)
8      Crosslink Supported            RO      0
=====  =============================  ======  ================================

Link Control 2 and Link Status 2 (0x78)

=====  ===================  ======  =====  ====================================
Bits   Field                Access  Reset  Notes
=====  ===================  ======  =====  ====================================
3:0    Target Link Speed    RW      0x4    held for software, the link ignores it
31:4   other fields         RO      0
=====  ===================  ======  =====  ====================================

Slot Capabilities 2 (0x7C) and Slot Control 2 and Status 2 (0x80) read 0.

MSI capability
--------------

The structure is the 64-bit form with one vector and without per-vector
masking. A downstream bridge sends an MSI for its slot event as described
under Hot-plug events and MSI. The upstream bridge has no event and never
sends one.

======  =====  ============================  ======  ======
Offset  Bits   Field                         Access  Reset
======  =====  ============================  ======  ======
0x84    7:0    Capability ID                 RO      0x05
0x84    15:8   Next Pointer                  RO      0x00
0x84    16     MSI Enable                    RW      0
0x84    19:17  Multiple Message Capable      RO      000b
0x84    22:20  Multiple Message Enable       RW      000b
0x84    23     64-bit Address Capable        RO      1
0x84    31:24  other fields                  RO      0
0x88    1:0    reserved                      RO      0
0x88    31:2   Message Address bits 31:2     RW      0
0x8C    31:0   Message Upper Address         RW      0
0x90    15:0   Message Data                  RW      0
0x90    31:16  Extended Message Data         RO      0
======  =====  ============================  ======  ======

The dword at 0x84 reads 0x0080_0005 after reset.

AER capability
--------------

Only the errors that the ingress and the source buffer detect are
implemented. Status, mask and severity bits of every other error read 0 and
ignore writes.

=====  ========================  =========================================
Bit    Error                     Detected as
=====  ========================  =========================================
12     Poisoned TLP Received     ``ERR_POISONED``
15     Completer Abort           ``ERR_COMPLETER_ABORT``
16     Unexpected Completion     ``ERR_UNEXPECTED_CPL``
17     Receiver Overflow         ``ERR_OVERFLOW``
18     Malformed TLP             ``ERR_MALFORMED``
20     Unsupported Request       ``ERR_UNSUPPORTED``
21     ACS Violation             ``ERR_ACS``
=====  ========================  =========================================

======  =====  =======================================  ======  ===========
Offset  Bits   Field                                    Access  Reset
======  =====  =======================================  ======  ===========
0x100   15:0   Extended Capability ID                   RO      0x0001
0x100   19:16  Capability Version                       RO      2
0x100   31:20  Next Capability Offset                   RO      0x140
0x104   31:0   Uncorrectable Error Status               RW1CS   0x0000_0000
0x108   31:0   Uncorrectable Error Mask                 RWS     0x0000_0000
0x10C   31:0   Uncorrectable Error Severity             RWS     0x0006_0000
0x110   13     Advisory Non-Fatal Error Status          RW1CS   0
0x114   13     Advisory Non-Fatal Error Mask            RWS     1
0x118   4:0    First Error Pointer                      ROS     0
0x118   31:5   ECRC and multiple header fields          RO      0
0x11C   31:0   Header Log dword 0                       ROS     0x0000_0000
0x120   31:0   Header Log dword 1                       ROS     0x0000_0000
0x124   31:0   Header Log dword 2                       ROS     0x0000_0000
0x128   31:0   Header Log dword 3                       ROS     0x0000_0000
======  =====  =======================================  ======  ===========

The default severities are those of the PCI Express Base Specification:
Receiver Overflow and Malformed TLP are fatal, the other five are non-fatal.
The dword at 0x100 reads 0x1402_0001. The Header Log holds the first four
header dwords of the logged TLP as they were received, byte 0 of each dword
in bits 31:24. A three-dword header with data leaves dword 3 as the TLP
carried it, and one without data leaves dword 3 undefined.

No unit of this design reports ``ERR_COMPLETER_ABORT``, because the only
request the switch answers with CA is an ACS violation, which is logged as
ACS Violation. Bit 15 of the status register therefore stays 0, and its mask
and severity bits are held for software.

Vendor-specific capability
--------------------------

======  =====  ===========================  ======  ========================================
Offset  Bits   Field                        Access  Reset
======  =====  ===========================  ======  ========================================
0x140   15:0   Extended Capability ID       RO      0x000B
0x140   19:16  Capability Version           RO      1
0x140   31:20  Next Capability Offset       RO      0x000
0x144   15:0   VSEC ID                      RO      0x0001
0x144   19:16  VSEC Revision                RO      1
0x144   31:20  VSEC Length                  RO      0x024 (bytes)
0x148   7:0    L0s Entry Timer              RW      CFG.l0s_entry (16)
0x148   15:8   L1 Entry Timer               RW      CFG.l1_entry (8), upstream CFG.up_l1_entry (12)
0x148   23:16  Hysteresis                   RW      CFG.pm_hysteresis (16)
0x148   24     Clock Gate Enable            RW      1
0x14C   31:0   Weights of sources 0 to 7    RW      CFG.arb_weight (1) per implemented source
0x150   3:0    Weight of source 8           RW      CFG.arb_weight (1) when N is 8
0x154   0      ACS Source Validation        RW      0
0x154   1      ACS P2P Request Redirect     RW      0
0x154   2      ACS P2P Completion Redirect  RW      0
0x158   7:0    Posted header credits        RO      CFG.up_ph (112) or CFG.dn_ph (56)
0x158   19:8   Posted data credits          RO      CFG.up_pd (1024) or CFG.dn_pd (512)
0x15C   7:0    Non-posted header credits    RO      CFG.up_nph (16) or CFG.dn_nph (8)
0x15C   19:8   Non-posted data credits      RO      CFG.up_npd (4) or CFG.dn_npd (4)
0x160   7:0    Completion header credits    RO      CFG.up_cplh (112) or CFG.dn_cplh (56)
0x160   19:8   Completion data credits      RO      CFG.up_cpld (1024) or CFG.dn_cpld (512)
======  =====  ===========================  ======  ========================================

The timers count idle cycles of the core clock. The weight of source ``s``
sits in bits ``4s+3:4s`` of 0x14C for ``s`` below 8 and in bits 3:0 of 0x150
for source 8. It sets how many TLPs in a row this bridge's egress grants to
port ``s``, and 0 counts as 1. Weights of sources above N read 0 and ignore
writes. The credit fields show what this port advertises to its link partner.

Error logging
-------------

Errors arrive from the ingress and from the source buffer of each port and are
logged in that port's bridge. Two errors of one port in the same cycle are
both logged. Each error is handled in this order:

1. The error's bit in Uncorrectable Error Status is set, whatever the mask.
2. The error is advisory when its severity bit is 0 and it is one of:
   Unexpected Completion, Poisoned TLP Received, or an Unsupported Request or
   Completer Abort on a non-posted request (Fmt/Type of header dword 0 is
   neither a memory write nor a message). A switch passes poisoned TLPs on,
   and the requester of a non-posted request sees the UR or CA completion, so
   these need no uncorrectable report.
3. Device Status is set: Correctable Error Detected for an advisory error,
   otherwise Fatal or Non-Fatal Error Detected by severity, and Unsupported
   Request Detected for every Unsupported Request. Masks do not affect these
   bits.
4. An advisory error sets Advisory Non-Fatal Error Status.
5. When the error's mask bit is 0 and the Uncorrectable Error Status bit that
   First Error Pointer names, as it was before step 1, is 0, First Error
   Pointer takes the error's bit number and the Header Log takes the TLP's
   header. When two errors qualify in one cycle, the ingress error is logged.
6. Poisoned TLP Received sets Detected Parity Error. Completer Abort, and an
   ACS Violation of a non-posted request (which is answered with CA), set
   Signaled Target Abort. Port 0 sets these bits in Status (0x04), a
   downstream port in Secondary Status (0x1C). A poisoned TLP also sets Master
   Data Parity Error in the same register when Parity Error Response (Command
   bit 6 for port 0, Bridge Control bit 16 for a downstream port) is set.

An error message is requested for the port with a one-cycle pulse per kind,
in the cycle the error is logged (Checks and error outcomes):

============  =================================================================
Message       Condition
============  =================================================================
ERR_COR       advisory, Advisory Non-Fatal Error Mask 0, Correctable Error
              Reporting Enable 1
ERR_NONFATAL  not advisory, severity 0, mask 0, Non-Fatal Error Reporting
              Enable or SERR# Enable 1, and for an Unsupported Request also
              Unsupported Request Reporting Enable 1
ERR_FATAL     severity 1, mask 0, Fatal Error Reporting Enable or SERR#
              Enable 1, and for an Unsupported Request also Unsupported
              Request Reporting Enable 1
============  =================================================================

Signaled System Error in Status is set when ERR_NONFATAL or ERR_FATAL is
requested and SERR# Enable is 1. Two errors of one port that ask for the same
message in one cycle give one pulse.

Received error messages
-----------------------

Error messages that arrive at a downstream port ``s`` with routing 000 are
forwarded to port 0 unchanged when Bridge Control SERR# Enable (0x3C bit 17)
of that port's bridge is 1, and dropped silently otherwise. Command SERR#
Enable plays no part in forwarding, and a forwarded message sets no bit in
the Status register.

Received System Error in Secondary Status (0x1C bit 30) of bridge ``s`` is set
when port ``s`` receives ERR_NONFATAL or ERR_FATAL, forwarded or not. The
message must have the 4-dword header without data (Fmt 001, Type 10000), end
without ``rx_err`` or a length mismatch, and pass every ingress check (an
ACS violation, for example, leaves the bit clear). ERR_COR does not set it,
and the upstream bridge never sets it.

Hot-plug events and MSI
-----------------------

Data Link Layer State Changed (0x60 bit 24) of the bridge of port ``p`` is set
in the cycle after the port's ``link_up`` differs from its value one cycle
earlier, so both link up and link down set it. ``link_up`` counts as 0 during
the core reset, so a link that is up when the core reset ends sets the bit
one cycle later. While the upstream bridge's Secondary Bus Reset holds a
downstream bridge at its reset values, the bit stays 0, and a change seen in
that time is lost.

The bridge requests an MSI when the AND of these terms goes from 0 to 1:

* MSI Enable (0x84 bit 16)
* Bus Master Enable (0x04 bit 2)
* PowerState D0 (0x44 bits 1:0 equal to 00b)
* Hot-Plug Interrupt Enable (0x60 bit 5)
* Data Link Layer State Changed Enable (0x60 bit 12)
* Data Link Layer State Changed (0x60 bit 24)

Software clears the status bit to allow the next MSI. Enabling a term last,
for example returning to D0 or setting MSI Enable while the status bit is
set, also sends one. Requests of one bridge that have not been sent yet are
merged into one MSI.

The MSI is a memory write sent from port 0 with these fields:

==============  ============================================================
Field           Value
==============  ============================================================
Fmt, Type       MWr, 3-dword header when 0x8C is 0, else 4-dword header
TC, Attr, TH    0
Length          1
Requester ID    the bridge's ID
Tag             0
First, Last BE  1111b, 0000b
Address         ``{0x8C, 0x88[31:2], 2'b00}``
Data            Message Data (0x90 bits 15:0), byte 0 of the dword holding
                bits 7:0 and byte 1 bits 15:8, bytes 2 and 3 zero
==============  ============================================================

An MSI takes one posted header and one posted data credit of port 0's link
partner. Its order against forwarded TLPs is free.

An MSI waits in the switch until port 0 has those credits, and its address,
header form, data and Requester ID follow the registers while it waits. They are fixed
when port 0's egress chooses the MSI for sending, and are then those of the
registers at most one cycle earlier. The MSI leaves in the next cycle, or
once port 0's link is back in L0. A configuration write whose completion has
left port 0 before the MSI's first beat is therefore always seen by it.

An MSI that has been requested is withdrawn, and is not sent, when the AND
falls to 0 before port 0's egress chooses it. Any term can cause the fall,
including the reset of the bridge's registers by the upstream bridge's
Secondary Bus Reset, and a core reset withdraws every waiting MSI. Unlike the
fields above, the AND is taken without delay: an MSI begins to leave only if
its AND was 1 in the cycle before, and a fall in the cycle in which it begins
to leave does not stop it. A configuration write that clears a term and whose
completion has left port 0 before the MSI's first beat therefore always
withdraws it. When the AND rises again, a new MSI is requested as above.
