import logging
import random
from collections import deque

import cocotb
from cocotb.queue import Queue
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.pcie.core.port import SimPort
from cocotbext.pcie.core.tlp import Tlp
from cocotbext.pcie.core.dllp import FcType

CREDIT_CLASSES = (FcType.P, FcType.NP, FcType.CPL)
HDR_MODULUS = 1 << 8
DATA_MODULUS = 1 << 12
LINK_L0 = 1
MAX_ERRORS = 20
TYPE_CPL = 0x0A
TYPE_CPL_LOCKED = 0x0B
TYPE_MSG_MASK = 0x18
TYPE_MSG = 0x10
# cocotbext-pcie has 0x1A for PME_TO_Ack, where the PCI Express Base Specification has 0x1B
MSG_CODES_TO_SWITCH = {0x1A: 0x1B}
MSG_CODES_TO_MODEL = {0x1B: 0x1A}

# Data and dword-count widths are filled in per port group
INPUT_FIELDS = {
    "rx_valid": 1,
    "rx_sop": 1,
    "rx_eop": 1,
    "rx_dw_count": None,
    "rx_err": 1,
    "rx_data": None,
    "tx_ready": 1,
    "fc_in_valid": 1,
    "fc_in_init": 1,
    "fc_in_type": 2,
    "fc_in_hdr": 8,
    "fc_in_data": 12,
    "fc_out_ready": 1,
    "link_up": 1,
    "link_state": 3,
    "pm_accept": 1,
    "pm_refuse": 1,
    "hot_reset": 1,
}

OUTPUT_FIELDS = {
    "rx_ready": 1,
    "tx_valid": 1,
    "tx_sop": 1,
    "tx_eop": 1,
    "tx_dw_count": None,
    "tx_poison": 1,
    "tx_data": None,
    "fc_out_valid": 1,
    "fc_out_type": 2,
    "fc_out_hdr": 8,
    "fc_out_data": 12,
    "fc_init_ready": 1,
    "pm_req": 2,
    "hot_reset_out": 1,
}

CONTROL_FIELDS = (
    "rx_ready",
    "tx_valid",
    "fc_out_valid",
    "fc_init_ready",
    "pm_req",
    "hot_reset_out",
)
TX_FIELDS = ("tx_sop", "tx_eop", "tx_dw_count", "tx_poison", "tx_data")
FC_FIELDS = ("fc_out_type", "fc_out_hdr", "fc_out_data")


def tlp_class(dword0):
    """Credit class and data credits of a TLP from its first header dword."""
    fmt = dword0 >> 29
    tlp_type = (dword0 >> 24) & 0x1F
    length = dword0 & 0x3FF
    has_data = bool(fmt & 0x2)
    if (tlp_type & TYPE_MSG_MASK) == TYPE_MSG:
        cls = FcType.P
    elif tlp_type in (TYPE_CPL, TYPE_CPL_LOCKED):
        cls = FcType.CPL
    elif has_data and tlp_type == 0:
        cls = FcType.P
    else:
        cls = FcType.NP
    data_credits = 0
    if has_data:
        data_credits = ((length or 1024) + 3) // 4
    return cls, data_credits


def translate_message_code(dwords, codes):
    """Swap the message code of a message TLP, given as dwords, where the two sides differ."""
    if ((dwords[0] >> 24) & TYPE_MSG_MASK) == TYPE_MSG:
        code = dwords[1] & 0xFF
        if code in codes:
            dwords[1] = (dwords[1] & ~0xFF) | codes[code]


def tlp_size_dw(dword0):
    fmt = dword0 >> 29
    header = 4 if fmt & 0x1 else 3
    if fmt & 0x2:
        return header + ((dword0 & 0x3FF) or 1024)
    return header


class SignalBank:
    """One group of switch ports whose fields share a flat vector in the wrapper."""

    def __init__(self, dut, prefix, ports, data_width, dw_count_width):
        self.ports = ports
        self.data_width = data_width
        self.inputs = {}
        self.outputs = {}
        self.widths = {}
        for fields, handles in ((INPUT_FIELDS, self.inputs), (OUTPUT_FIELDS, self.outputs)):
            for name, width in fields.items():
                handles[name] = getattr(dut, f"{prefix}_{name}")
                if width is None:
                    width = data_width if name.endswith("data") else dw_count_width
                self.widths[name] = width
        self.driven = {name: [0] * ports for name in self.inputs}
        self.seen = {name: [0] * ports for name in self.outputs}
        self.written = {name: None for name in self.inputs}

    def flush(self):
        for name, handle in self.inputs.items():
            width = self.widths[name]
            packed = 0
            for port, value in enumerate(self.driven[name]):
                packed |= value << (port * width)
            if packed != self.written[name]:
                handle.value = packed
                self.written[name] = packed

    def sample(self):
        # Beat and credit fields are read only when some port offers one, to save VPI reads
        for name in CONTROL_FIELDS:
            self._read(name)
        if any(self.seen["tx_valid"]):
            for name in TX_FIELDS:
                self._read(name)
        if any(self.seen["fc_out_valid"]):
            for name in FC_FIELDS:
                self._read(name)

    def _read(self, name):
        width = self.widths[name]
        mask = (1 << width) - 1
        raw = int(self.outputs[name].value)
        self.seen[name] = [(raw >> (port * width)) & mask for port in range(self.ports)]


class SwitchLink:
    """Data link layer stand-in for one switch port, facing a cocotbext-pcie port."""

    def __init__(self, bank, index, number, fc_init, rng, idle_chance):
        self.bank = bank
        self.index = index
        self.number = number
        self.beat_dw = bank.data_width // 32
        self.rng = rng
        self.idle_chance = idle_chance
        self.log = logging.getLogger(f"cocotb.tls.port{number}")
        self.errors = []

        # model side
        self.port = SimPort(fc_init=[list(fc_init)] * 8)
        self.port.rx_handler = self._from_model
        self.to_model = Queue()

        # receive stream into the switch
        self.ingress = deque()
        self.rx_beats = deque()
        self.rx_tlp = None
        self.rx_hold = False

        # credits the switch advertises
        self.partner_init = {}
        self.partner_limit = {}
        self.consumed = {cls: [0, 0] for cls in CREDIT_CLASSES}
        self.fc_values = 0

        # credits we advertise to the switch
        self.own_init = {
            cls: (fc_init[2 * k], fc_init[2 * k + 1]) for k, cls in enumerate(CREDIT_CLASSES)
        }
        self.allocated = {cls: list(self.own_init[cls]) for cls in CREDIT_CLASSES}
        self.received = {cls: [0, 0] for cls in CREDIT_CLASSES}
        self.init_sent = 0
        self.updates_owed = deque()

        # transmit stream out of the switch
        self.tx_dwords = []
        self.tx_open = False
        self.tx_stalled = None
        self.fc_stalled = None
        self.messages = []
        self.pm_refused = False
        self.pm_refusals = 0
        self.hot_reset_seen = False
        self.tlps_in = 0
        self.tlps_out = 0

        cocotb.start_soon(self._run_to_model())

    def error(self, text):
        if len(self.errors) < MAX_ERRORS:
            self.log.error("port %d: %s", self.number, text)
            self.errors.append(f"port {self.number}: {text}")

    def seen(self, name):
        return self.bank.seen[name][self.index]

    def driven(self, name):
        return self.bank.driven[name][self.index]

    def drive(self, name, value):
        self.bank.driven[name][self.index] = value

    @property
    def ready(self):
        return len(self.partner_init) == len(CREDIT_CLASSES)

    def idle(self):
        return not (self.ingress or self.rx_beats or self.tx_open or self.to_model.qsize())

    def credit_differences(self):
        """Classes whose credits shown by the switch differ from its InitFC values."""
        differing = {}
        for cls in CREDIT_CLASSES:
            if cls not in self.partner_init:
                differing[cls.name] = (None, None)
                continue
            hdr, data = self.available(cls)
            init_hdr, init_data = self.partner_init[cls]
            if (init_hdr and hdr != init_hdr) or (init_data and data != init_data):
                differing[cls.name] = ((hdr, data), (init_hdr, init_data))
        return differing

    def available(self, cls):
        limit = self.partner_limit[cls]
        used = self.consumed[cls]
        return (limit[0] - used[0]) % HDR_MODULUS, (limit[1] - used[1]) % DATA_MODULUS

    # MODEL TO SWITCH
    async def _from_model(self, tlp):
        self.ingress.append(tlp)

    def _has_credit(self, tlp):
        cls = tlp.get_fc_type()
        if not self.ready:
            return False
        init_hdr, init_data = self.partner_init[cls]
        hdr, data = self.available(cls)
        hdr_ok = init_hdr == 0 or hdr >= 1
        data_ok = init_data == 0 or data >= tlp.get_data_credits()
        return hdr_ok and data_ok

    def _start_tlp(self):
        tlp = self.ingress.popleft()
        cls = tlp.get_fc_type()
        used = self.consumed[cls]
        used[0] = (used[0] + 1) % HDR_MODULUS
        used[1] = (used[1] + tlp.get_data_credits()) % DATA_MODULUS
        packed = tlp.pack()
        dwords = [int.from_bytes(packed[k : k + 4], "big") for k in range(0, len(packed), 4)]
        translate_message_code(dwords, MSG_CODES_TO_SWITCH)
        for first in range(0, len(dwords), self.beat_dw):
            chunk = dwords[first : first + self.beat_dw]
            data = 0
            for k, dword in enumerate(chunk):
                data |= dword << (32 * k)
            last = first + self.beat_dw >= len(dwords)
            self.rx_beats.append((first == 0, last, len(chunk), data))
        self.rx_tlp = tlp

    # SWITCH TO MODEL
    def _take_beat(self):
        sop = self.seen("tx_sop")
        eop = self.seen("tx_eop")
        count = self.seen("tx_dw_count")
        data = self.seen("tx_data")
        if sop:
            if self.tx_open:
                self.error("start of a TLP inside another TLP")
            self.tx_dwords = []
            self.tx_open = True
        elif not self.tx_open:
            self.error("transmit beat outside a TLP")
            return
        if not 1 <= count <= self.beat_dw or (count < self.beat_dw and not eop):
            self.error(f"transmit beat with {count} dwords, end of TLP {eop}")
            count = min(max(count, 1), self.beat_dw)
        self.tx_dwords.extend((data >> (32 * k)) & 0xFFFFFFFF for k in range(count))
        if eop:
            self.tx_open = False
            self._finish_tlp(self.tx_dwords, bool(self.seen("tx_poison")))

    def _finish_tlp(self, dwords, poison):
        cls, data_credits = tlp_class(dwords[0])
        self.tlps_out += 1

        got = self.received[cls]
        got[0] += 1
        got[1] += data_credits
        init_hdr, init_data = self.own_init[cls]
        limit = self.allocated[cls]
        if (init_hdr and got[0] > limit[0]) or (init_data and got[1] > limit[1]):
            self.error(f"{cls.name} TLP sent beyond the advertised credits")

        if poison:
            self.error(f"nullified TLP {[hex(d) for d in dwords[:4]]}")
            self._return_credits(cls, data_credits)
            return
        if len(dwords) != tlp_size_dw(dwords[0]):
            self.error(f"TLP of {len(dwords)} dwords, header says {tlp_size_dw(dwords[0])}")
            self._return_credits(cls, data_credits)
            return
        if ((dwords[0] >> 24) & TYPE_MSG_MASK) == TYPE_MSG:
            # The package has no message TLPs, so messages are kept here
            translate_message_code(dwords, MSG_CODES_TO_MODEL)
            self.messages.append(dwords)
            self.log.info("port %d: message %s", self.number, [hex(d) for d in dwords[:4]])
            self._return_credits(cls, data_credits)
            return
        packed = b"".join(dword.to_bytes(4, "big") for dword in dwords)
        self.to_model.put_nowait((Tlp.unpack(packed), cls, data_credits))

    async def _run_to_model(self):
        while True:
            tlp, cls, data_credits = await self.to_model.get()
            await self.port.send(tlp)
            self._return_credits(cls, data_credits)

    def _return_credits(self, cls, data_credits):
        limit = self.allocated[cls]
        limit[0] += 1
        limit[1] += data_credits
        init_hdr, init_data = self.own_init[cls]
        if (init_hdr or init_data) and cls not in self.updates_owed:
            self.updates_owed.append(cls)

    def _take_credit(self):
        code = self.seen("fc_out_type")
        if code > 2:
            self.error(f"credit value of type {code}")
            return
        cls = CREDIT_CLASSES[code]
        value = [self.seen("fc_out_hdr"), self.seen("fc_out_data")]
        if self.fc_values < len(CREDIT_CLASSES):
            if cls != CREDIT_CLASSES[self.fc_values]:
                self.error(f"InitFC {self.fc_values} is {cls.name}")
            self.partner_init[cls] = tuple(value)
        elif cls not in self.partner_init:
            self.error(f"UpdateFC of {cls.name} before its InitFC")
            return
        self.partner_limit[cls] = value
        self.fc_values += 1

    # CYCLE
    def update(self):
        """Apply the handshakes of the clock edge just passed."""
        if self.driven("rx_valid"):
            self.rx_hold = not self.seen("rx_ready")
            if self.seen("rx_ready"):
                self.rx_beats.popleft()
                if not self.rx_beats:
                    self.tlps_in += 1
                    self.rx_tlp.release_fc()
                    self.rx_tlp = None

        # A stalled beat or credit value must stay offered unchanged until it is taken
        tx_beat = tuple(self.seen(name) for name in ("tx_valid",) + TX_FIELDS)
        # Idle cycles inside a TLP are allowed, because a TLP forwarded cut-through from a slower
        # port leaves with gaps.
        if self.tx_stalled and tx_beat != self.tx_stalled:
            self.error("transmit beat changed or withdrawn before it was taken")
        credit = tuple(self.seen(name) for name in ("fc_out_valid",) + FC_FIELDS)
        if self.fc_stalled and credit != self.fc_stalled:
            self.error("credit value changed or withdrawn before it was taken")

        self.tx_stalled = tx_beat if tx_beat[0] and not self.driven("tx_ready") else None
        self.fc_stalled = credit if credit[0] and not self.driven("fc_out_ready") else None
        if tx_beat[0] and self.driven("tx_ready"):
            self._take_beat()
        if credit[0] and self.driven("fc_out_ready"):
            self._take_credit()
        if self.seen("hot_reset_out") and not self.hot_reset_seen:
            self.hot_reset_seen = True
            self.error("hot reset requested of the link partner")

    def drive_cycle(self):
        """Drive the port inputs for the next clock edge."""
        self.drive("link_up", 1)
        self.drive("link_state", LINK_L0)
        self.drive("hot_reset", 0)
        self.drive("rx_err", 0)
        self.drive("pm_accept", 0)

        # receive stream
        if not self.rx_beats and self.ingress and self._has_credit(self.ingress[0]):
            self._start_tlp()
        offer = bool(self.rx_beats) and (self.rx_hold or self.rng.random() >= self.idle_chance)
        sop, eop, count, data = self.rx_beats[0] if offer else (0, 0, 0, 0)
        self.drive("rx_valid", int(offer))
        self.drive("rx_sop", int(sop))
        self.drive("rx_eop", int(eop))
        self.drive("rx_dw_count", count)
        self.drive("rx_data", data)

        # transmit and credit stream back-pressure
        self.drive("tx_ready", int(self.rng.random() >= self.idle_chance))
        self.drive("fc_out_ready", int(self.rng.random() >= self.idle_chance))

        # credits of this side
        fc_valid = 0
        fc_init = 0
        cls = FcType.P
        value = (0, 0)
        if self.seen("fc_init_ready"):
            if self.init_sent < len(CREDIT_CLASSES):
                cls = CREDIT_CLASSES[self.init_sent]
                value = self.own_init[cls]
                fc_valid = 1
                fc_init = 1
                self.init_sent += 1
            elif self.updates_owed:
                cls = self.updates_owed.popleft()
                init_hdr, init_data = self.own_init[cls]
                limit = self.allocated[cls]
                value = (
                    limit[0] % HDR_MODULUS if init_hdr else 0,
                    limit[1] % DATA_MODULUS if init_data else 0,
                )
                fc_valid = 1
        self.drive("fc_in_valid", fc_valid)
        self.drive("fc_in_init", fc_init)
        self.drive("fc_in_type", cls.value)
        self.drive("fc_in_hdr", value[0])
        self.drive("fc_in_data", value[1])

        # every power request is refused, so the link stays in L0
        refuse = 0
        if self.seen("pm_req"):
            if not self.pm_refused:
                refuse = 1
                self.pm_refused = True
                self.pm_refusals += 1
        else:
            self.pm_refused = False
        self.drive("pm_refuse", refuse)


class SwitchHarness:
    """Every port of the switch, driven once per clock cycle."""

    def __init__(self, dut, num_dsp, up_fc_init, dn_fc_init, seed, idle_chance):
        rng = random.Random(seed)
        self.clock = dut.clk_i
        self.banks = (
            SignalBank(dut, "up", 1, 256, 4),
            SignalBank(dut, "dn", num_dsp, 128, 3),
        )
        self.links = [SwitchLink(self.banks[0], 0, 0, up_fc_init, rng, idle_chance)]
        for index in range(num_dsp):
            self.links.append(
                SwitchLink(self.banks[1], index, index + 1, dn_fc_init, rng, idle_chance)
            )
        cocotb.start_soon(self._run())

    @property
    def errors(self):
        return [text for link in self.links for text in link.errors]

    def idle(self):
        return all(link.idle() for link in self.links)

    async def _run(self):
        while True:
            await FallingEdge(self.clock)
            for link in self.links:
                link.update()
            for link in self.links:
                link.drive_cycle()
            for bank in self.banks:
                bank.flush()
            await ReadOnly()
            for bank in self.banks:
                bank.sample()
