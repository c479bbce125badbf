import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.pcie.core import Device, MemoryEndpoint, RootComplex
from cocotbext.pcie.core.dllp import FcType
from cocotbext.pcie.core.utils import PcieId

from tlp_adapter import SwitchHarness

NUM_DSP = int(os.environ.get("TLS_NUM_DSP", "4"))
MPS = int(os.environ.get("TLS_MPS", "256"))
SEED = int(os.environ.get("TLS_SEED", "1"))

CLOCK_NS = 2
RESET_CYCLES = 10
LINK_UP_CYCLES = 2000
IDLE_CYCLES = 200
SETTLE_CYCLES = 5000
REQUEST_TIMEOUT_NS = 20000
IDLE_CHANCE = 0.1
STRESS_IDLE_CHANCE = 0.4
STRESS_ROUNDS = 8

# Credits of the link partners, the package's own port defaults
ROOT_PORT_CREDITS = (64, 1024, 64, 64, 64, 1024)
ENDPOINT_CREDITS = (64, 1024, 64, 64, 0, 0)
# Room for two max-payload TLPs per class, so the switch often waits for credits
TIGHT_CREDITS = (2, 2 * MPS // 16, 2, 2, 2, 2 * MPS // 16)

# BARs of every endpoint in BAR order: 32-bit memory, 64-bit prefetchable, I/O
MEM_BAR_SIZE = 64 * 1024
PREF_BAR_SIZE = 1024 * 1024
IO_BAR_SIZE = 256
ENDPOINT_BARS = (("mem", MEM_BAR_SIZE), ("pref", PREF_BAR_SIZE), ("io", IO_BAR_SIZE))
BAR_NUMBER = {"mem": 0, "pref": 1, "io": 3}  # the 64-bit BAR takes BAR1 and BAR2

# Private byte ranges of the concurrent flows, so that none overwrites another
ROOT_SPAN = 0x8000
PEER_SPAN = (MEM_BAR_SIZE - ROOT_SPAN) // NUM_DSP
HOST_SPAN = 0x4000

# Device/Port Type of the switch's bridges
UPSTREAM_PORT_TYPE = 0x5
DOWNSTREAM_PORT_TYPE = 0x6

# Where the root complex model opens its windows and how it rounds bridge windows
RC_WINDOW_START = {"io": 0x8000_0000, "mem": 0xC000_0000, "pref": 0x8000_0000_0000_0000}
WINDOW_GRAIN = {"io": 0x1000, "mem": 0x10_0000, "pref": 0x10_0000}
WINDOW_MASK = {"io": (1 << 32) - 1, "mem": (1 << 32) - 1, "pref": (1 << 64) - 1}


# PREDICTION
@dataclass
class PredictedFunction:
    bars: tuple
    addresses: dict = field(default_factory=dict)


@dataclass
class PredictedBridge:
    children: list
    primary: int = 0
    secondary: int = 0
    subordinate: int = 0
    windows: dict = field(default_factory=dict)


def round_up(value, grain):
    return -(-value // grain) * grain


def number_buses(bridge, primary, secondary):
    """Depth-first numbering: each bridge takes the next bus and covers all below it."""
    bridge.primary = primary
    bridge.secondary = secondary
    last = secondary
    for child in bridge.children:
        if isinstance(child, PredictedBridge):
            last = number_buses(child, secondary, last + 1)
    bridge.subordinate = last
    return last


def open_windows(bridge, cursor):
    """Allocate BARs in device order, each aligned to its size, then round the window up."""
    base = dict(cursor)
    for child in bridge.children:
        if isinstance(child, PredictedBridge):
            open_windows(child, cursor)
            continue
        for kind, size in child.bars:
            address = round_up(cursor[kind], size)
            child.addresses[kind] = address
            cursor[kind] = address + size
    for kind, grain in WINDOW_GRAIN.items():
        cursor[kind] = round_up(cursor[kind], grain)
        bridge.windows[kind] = (base[kind], cursor[kind] - 1)


def predict_hierarchy(num_dsp):
    """Root port, upstream bridge, N downstream bridges as devices 0..N-1, one endpoint each."""
    endpoints = [PredictedFunction(ENDPOINT_BARS) for _ in range(num_dsp)]
    downstream = [PredictedBridge([endpoint]) for endpoint in endpoints]
    upstream = PredictedBridge(downstream)
    root_port = PredictedBridge([upstream])
    number_buses(root_port, 0, 1)
    open_windows(root_port, dict(RC_WINDOW_START))
    return root_port, upstream, downstream, endpoints


def window_readback(kind, window):
    """A window as the bridge registers can hold it."""
    base, limit = window
    grain = WINDOW_GRAIN[kind]
    return base & ~(grain - 1) & WINDOW_MASK[kind], (limit | (grain - 1)) & WINDOW_MASK[kind]


def decode_windows(regs):
    """Bridge windows as byte addresses (Registers, Window decode)."""
    io_base = ((regs[0x30] & 0xFFFF) << 16) | (((regs[0x1C] >> 4) & 0xF) << 12)
    io_limit = ((regs[0x30] >> 16) << 16) | (((regs[0x1C] >> 12) & 0xF) << 12) | 0xFFF
    mem_base = ((regs[0x20] >> 4) & 0xFFF) << 20
    mem_limit = (((regs[0x20] >> 20) & 0xFFF) << 20) | 0xFFFFF
    pref_base = (regs[0x28] << 32) | (((regs[0x24] >> 4) & 0xFFF) << 20)
    pref_limit = (regs[0x2C] << 32) | (((regs[0x24] >> 20) & 0xFFF) << 20) | 0xFFFFF
    return {
        "io": (io_base, io_limit),
        "mem": (mem_base, mem_limit),
        "pref": (pref_base, pref_limit),
    }


def advertised_credits(port):
    """InitFC values of a switch port (Interface specification, Flow control), the same in every build."""
    if port == 0:
        return {FcType.P: (112, 1024), FcType.NP: (16, 4), FcType.CPL: (112, 1024)}
    return {FcType.P: (56, 512), FcType.NP: (8, 4), FcType.CPL: (56, 512)}


# TESTBENCH
class BarEndpoint(MemoryEndpoint):
    def __init__(self, number):
        super().__init__()
        self.vendor_id = 0x1234
        self.device_id = 0x5000 + number
        self.class_code = 0x058000
        self.mem = self.add_mem_region(MEM_BAR_SIZE)
        self.pref = self.add_prefetchable_mem_region(PREF_BAR_SIZE)
        self.io = self.add_io_region(IO_BAR_SIZE)
        self.region = {"mem": self.mem, "pref": self.pref, "io": self.io}


class Testbench:
    def __init__(
        self, dut, up_credits=ROOT_PORT_CREDITS, dn_credits=ENDPOINT_CREDITS, idle=IDLE_CHANCE
    ):
        self.dut = dut
        self.rng = random.Random(SEED)
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        self.harness = SwitchHarness(dut, NUM_DSP, up_credits, dn_credits, SEED, idle)

        self.rc = RootComplex()
        self.rc.max_payload_size = (MPS // 128).bit_length() - 1
        self.rc.make_port().connect(self.harness.links[0].port)

        self.endpoints = []
        for link in self.harness.links[1:]:
            endpoint = BarEndpoint(link.number)
            Device(endpoint).connect(link.port)
            self.endpoints.append(endpoint)

        self.root_port, self.upstream, self.downstream, self.predicted = predict_hierarchy(NUM_DSP)

    async def start(self):
        self.dut.test_en_i.value = 0
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, RESET_CYCLES)
        self.dut.rst_ni.value = 1

        for _ in range(LINK_UP_CYCLES):
            await RisingEdge(self.dut.clk_i)
            if all(link.ready for link in self.harness.links):
                break
        silent = [link.number for link in self.harness.links if not link.ready]
        assert not silent, f"no InitFC from ports {silent} within {LINK_UP_CYCLES} cycles"

    async def enumerate(self):
        await self.rc.enumerate(timeout=REQUEST_TIMEOUT_NS, timeout_unit="ns")

    def bridge_ids(self):
        ids = [PcieId(self.root_port.secondary, 0, 0)]
        ids += [PcieId(self.upstream.secondary, d, 0) for d in range(NUM_DSP)]
        return list(zip(ids, [self.upstream] + self.downstream))

    def endpoint_id(self, index):
        return PcieId(self.downstream[index].secondary, 0, 0)

    async def enable_endpoints(self):
        for index in range(NUM_DSP):
            device = self.rc.find_device(self.endpoint_id(index))
            assert device is not None, f"no endpoint found at {self.endpoint_id(index)}"
            await device.enable_device()
            await device.set_master()

    async def settle(self):
        """Wait for the links to drain, then long enough for the last credit updates."""
        for _ in range(SETTLE_CYCLES):
            await RisingEdge(self.dut.clk_i)
            if self.harness.idle():
                break
        await ClockCycles(self.dut.clk_i, IDLE_CYCLES)

    def check_links(self):
        """Adapter errors, and every credit back at its InitFC value once idle."""
        for link in self.harness.links:
            self.dut._log.info(
                "port %d: %d TLPs in, %d out, %d messages, %d power requests refused",
                link.number,
                link.tlps_in,
                link.tlps_out,
                len(link.messages),
                link.pm_refusals,
            )
        problems = list(self.harness.errors)
        if not self.harness.idle():
            problems.append(f"TLPs still queued {SETTLE_CYCLES} cycles after the traffic")
        for link in self.harness.links:
            problems += [
                f"port {link.number}: {name} credits shown {shown}, advertised {init}"
                for name, (shown, init) in link.credit_differences().items()
            ]
        assert not problems, "\n".join(problems)

    def payload(self, length):
        return bytes(self.rng.randrange(256) for _ in range(length))


# TESTS
@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_link_init(dut):
    """Every port sends its InitFC values in order, with the specified credits."""
    tb = Testbench(dut)
    await tb.start()

    mismatches = []
    for link in tb.harness.links:
        for cls, value in advertised_credits(link.number).items():
            if link.partner_init.get(cls) != value:
                mismatches.append(
                    f"port {link.number} InitFC {cls.name}: "
                    f"{link.partner_init.get(cls)}, expected {value}"
                )
    assert not mismatches, "\n".join(mismatches)

    await tb.settle()
    tb.check_links()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_enumeration(dut):
    """The root complex assigns the predicted bus numbers and windows."""
    tb = Testbench(dut)
    await tb.start()
    await tb.enumerate()

    mismatches = []

    for bridge_id, bridge in tb.bridge_ids():
        device = tb.rc.find_device(bridge_id)
        port_type = UPSTREAM_PORT_TYPE if bridge is tb.upstream else DOWNSTREAM_PORT_TYPE
        if device is None or not device.is_bridge() or device.pcie_type() != port_type:
            mismatches.append(f"no bridge of port type {port_type:#x} found at {bridge_id}")

        buses = await tb.rc.config_read_dword(bridge_id, 0x18, timeout=REQUEST_TIMEOUT_NS)
        expected = bridge.primary | (bridge.secondary << 8) | (bridge.subordinate << 16)
        if buses & 0xFFFFFF != expected:
            mismatches.append(
                f"{bridge_id} buses 0x{buses & 0xFFFFFF:06x}, expected 0x{expected:06x}"
            )

        regs = {}
        for offset in (0x1C, 0x20, 0x24, 0x28, 0x2C, 0x30):
            regs[offset] = await tb.rc.config_read_dword(
                bridge_id, offset, timeout=REQUEST_TIMEOUT_NS
            )
        seen = decode_windows(regs)
        for kind, window in bridge.windows.items():
            expected_window = window_readback(kind, window)
            if seen[kind] != expected_window:
                mismatches.append(
                    f"{bridge_id} {kind} window {seen[kind][0]:#x}-{seen[kind][1]:#x}, "
                    f"expected {expected_window[0]:#x}-{expected_window[1]:#x}"
                )

    for index, predicted in enumerate(tb.predicted):
        endpoint_id = tb.endpoint_id(index)
        device = tb.rc.find_device(endpoint_id)
        if device is None:
            mismatches.append(f"endpoint of port {index + 1} not found at {endpoint_id}")
            continue
        if device.device_id != tb.endpoints[index].device_id:
            mismatches.append(f"{endpoint_id} has device ID {device.device_id:#06x}")
        assigned = {kind: device.bar_addr[number] for kind, number in BAR_NUMBER.items()}
        if assigned != predicted.addresses:
            mismatches.append(f"{endpoint_id} BARs {assigned}, predicted {predicted.addresses}")

    assert not mismatches, "\n".join(mismatches)
    await tb.settle()
    tb.check_links()


async def check_endpoint_from_root(tb, index):
    endpoint = tb.endpoints[index]
    addresses = tb.predicted[index].addresses
    cases = ((0x0, 4), (0x101, 13), (0x200, MPS), (0x1000, 1024))

    for kind in ("mem", "pref"):
        region = endpoint.region[kind]
        for offset, length in cases:
            data = tb.payload(length)
            address = addresses[kind] + offset
            await tb.rc.mem_write(address, data, timeout=REQUEST_TIMEOUT_NS)
            readback = await tb.rc.mem_read(address, length, timeout=REQUEST_TIMEOUT_NS)
            assert readback == data, f"port {index + 1} {kind} read at {address:#x} differs"
            assert region[offset : offset + length] == data, (
                f"port {index + 1} {kind} write at {address:#x} did not reach the endpoint"
            )

    data = tb.payload(4)
    address = addresses["io"] + 0x10
    await tb.rc.io_write(address, data, timeout=REQUEST_TIMEOUT_NS)
    readback = await tb.rc.io_read(address, 4, timeout=REQUEST_TIMEOUT_NS)
    assert readback == data, f"port {index + 1} I/O read at {address:#x} differs"
    assert endpoint.io[0x10:0x14] == data, f"port {index + 1} I/O write did not reach the endpoint"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_root_to_endpoints(dut):
    """Memory and I/O writes and reads from the root complex to every endpoint's BARs."""
    tb = Testbench(dut)
    await tb.start()
    await tb.enumerate()
    await tb.enable_endpoints()

    tasks = [cocotb.start_soon(check_endpoint_from_root(tb, index)) for index in range(NUM_DSP)]
    for task in tasks:
        await task

    await tb.settle()
    tb.check_links()


async def check_endpoint_to_host(tb, index, host_base, host_memory):
    endpoint = tb.endpoints[index]
    offset = index * 0x2000
    for delta, length in ((0x0, 4), (0x43, 29), (0x400, MPS), (0x1000, 2048)):
        data = tb.payload(length)
        address = host_base + offset + delta
        await endpoint.mem_write(address, data, timeout=REQUEST_TIMEOUT_NS)
        readback = await endpoint.mem_read(address, length, timeout=REQUEST_TIMEOUT_NS)
        assert readback == data, f"port {index + 1} host read at {address:#x} differs"
        start = offset + delta
        assert host_memory[start : start + length] == data, (
            f"port {index + 1} host write at {address:#x} did not reach host memory"
        )


async def check_peer(tb, source, target):
    requester = tb.endpoints[source]
    region = tb.endpoints[target].mem
    offset = 0x8000 + source * 0x400
    data = tb.payload(MPS)
    address = tb.predicted[target].addresses["mem"] + offset
    await requester.mem_write(address, data, timeout=REQUEST_TIMEOUT_NS)
    readback = await requester.mem_read(address, MPS, timeout=REQUEST_TIMEOUT_NS)
    assert readback == data, f"port {source + 1} peer read of port {target + 1} differs"
    assert region[offset : offset + MPS] == data, (
        f"port {source + 1} peer write did not reach port {target + 1}"
    )


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_endpoints_upstream_and_peer(dut):
    """Endpoint writes and reads of host memory, then peer-to-peer between endpoints."""
    tb = Testbench(dut)
    await tb.start()
    await tb.enumerate()
    await tb.enable_endpoints()

    host_base, host_memory = tb.rc.alloc_region(NUM_DSP * 0x2000)
    tasks = [
        cocotb.start_soon(check_endpoint_to_host(tb, index, host_base, host_memory))
        for index in range(NUM_DSP)
    ]
    for task in tasks:
        await task

    tasks = [
        cocotb.start_soon(check_peer(tb, index, (index + 1) % NUM_DSP)) for index in range(NUM_DSP)
    ]
    for task in tasks:
        await task

    await tb.settle()
    tb.check_links()


def random_access(tb, span):
    """Offset and length of one access inside a span, up to four max-payload TLPs long."""
    length = tb.rng.randrange(1, 4 * MPS + 1)
    return tb.rng.randrange(0, span - length + 1), length


async def root_flow(tb, index):
    endpoint = tb.endpoints[index]
    for _ in range(STRESS_ROUNDS):
        kind = tb.rng.choice(("mem", "pref"))
        offset, length = random_access(tb, ROOT_SPAN)
        data = tb.payload(length)
        address = tb.predicted[index].addresses[kind] + offset
        await tb.rc.mem_write(address, data, timeout=REQUEST_TIMEOUT_NS)
        readback = await tb.rc.mem_read(address, length, timeout=REQUEST_TIMEOUT_NS)
        assert readback == data, f"port {index + 1} {kind} read at {address:#x} differs"
        assert endpoint.region[kind][offset : offset + length] == data


async def host_flow(tb, index, host_base, host_memory):
    endpoint = tb.endpoints[index]
    for _ in range(STRESS_ROUNDS):
        offset, length = random_access(tb, HOST_SPAN)
        start = index * HOST_SPAN + offset
        data = tb.payload(length)
        await endpoint.mem_write(host_base + start, data, timeout=REQUEST_TIMEOUT_NS)
        readback = await endpoint.mem_read(host_base + start, length, timeout=REQUEST_TIMEOUT_NS)
        assert readback == data, f"port {index + 1} host read at {host_base + start:#x} differs"
        assert host_memory[start : start + length] == data


async def peer_flow(tb, source, target):
    requester = tb.endpoints[source]
    region = tb.endpoints[target].mem
    for _ in range(STRESS_ROUNDS):
        offset, length = random_access(tb, PEER_SPAN)
        start = ROOT_SPAN + source * PEER_SPAN + offset
        data = tb.payload(length)
        address = tb.predicted[target].addresses["mem"] + start
        await requester.mem_write(address, data, timeout=REQUEST_TIMEOUT_NS)
        readback = await requester.mem_read(address, length, timeout=REQUEST_TIMEOUT_NS)
        assert readback == data, f"port {source + 1} peer read at {address:#x} differs"
        assert region[start : start + length] == data


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_concurrent_traffic(dut):
    """Root, host and peer flows at once, with tight link credits and frequent back-pressure."""
    tb = Testbench(dut, TIGHT_CREDITS, TIGHT_CREDITS, STRESS_IDLE_CHANCE)
    await tb.start()
    await tb.enumerate()
    await tb.enable_endpoints()

    host_base, host_memory = tb.rc.alloc_region(NUM_DSP * HOST_SPAN)
    tasks = []
    for index in range(NUM_DSP):
        tasks.append(cocotb.start_soon(root_flow(tb, index)))
        tasks.append(cocotb.start_soon(host_flow(tb, index, host_base, host_memory)))
        tasks.append(cocotb.start_soon(peer_flow(tb, index, (index + 1) % NUM_DSP)))
    for task in tasks:
        await task

    await tb.settle()
    tb.check_links()
