# =============================================================================
# sn_model.py : transaction model of the scan network node
# =============================================================================

import copy
import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from mlb_core_model import CoreConfig, CoreModel  # noqa: E402

__all__ = [
    "BridgeModel", "BridgePacket", "ChainCore", "EdgeTimes", "MacCore", "ModelUncertain", "SliceRecord", "SnChain",
    "SnNode", "SnParams",
    "decode_header", "decode_status", "encode_header", "packet_length", "payload_bits", "payload_words",
    "read_packet", "scan_ctrl_word", "scan_packet", "slice_length", "split_word", "join_words", "write_packet",
]


# =============================================================================
# Constants
# =============================================================================

HEADER_BITS    = 16
DATA_BITS      = 32
NODE_ID_WIDTH  = 6
BROADCAST      = 63

TYPE_RESERVED  = 0
TYPE_WRITE     = 1
TYPE_READ      = 2
TYPE_SCAN      = 3

STATUS_TAKEN   = 1 << 0
STATUS_REFUSED = 1 << 1

REG_ID                 = 0x00
REG_CONFIG             = 0x01
REG_STATUS             = 0x02
REG_COMMAND            = 0x03
REG_SCAN_CTRL          = 0x04
REG_SCAN_PACKETS       = 0x05
REG_SCAN_FAILS         = 0x06
REG_SCAN_FIRST_FAIL    = 0x07
REG_SCAN_FAIL_CHANNELS = 0x08
REG_MBIST_CTRL         = 0x09
REG_MBIST_RESULT       = 0x0A
REG_MBIST_FIRST        = 0x0B
REG_MBIST_FIRST_BITS0  = 0x0C
REG_MBIST_FIRST_BITS1  = 0x0D
REG_MBIST_FAILS0       = 0x0E
REG_MBIST_FAILS1       = 0x0F
REG_MARCH0             = 0x10
REG_REPAIR_ROWS0       = 0x18
REG_REPAIR_COLS0       = 0x19
REG_LIMIT              = 0x80

# ID, block code "SN" and release 1.0
ID_BLOCK        = 0x534E
ID_MAJOR        = 1
ID_MINOR        = 0
ID_VALUE        = ID_BLOCK << 8 | ID_MAJOR << 4 | ID_MINOR
SCAN_CTRL_RESET = 0x00000088
MARCH_C_MINUS   = (0x200C1002, 0xA00C2009, 0x1000A009, 0x00000000)

STATUS_SCAN_READY   = 1 << 0
STATUS_BIST_ACTIVE  = 1 << 1
STATUS_BUSY         = 1 << 2
STATUS_BIST_PASS    = 1 << 3
STATUS_BIST_FAIL    = 1 << 4
STATUS_BIST_DONE    = 1 << 8
STATUS_SCAN_FAIL    = 1 << 9
STATUS_OVERRUN      = 1 << 10
STATUS_OVERFLOW     = 1 << 11
STATUS_REPAIR_STRAY = 1 << 12
STATUS_W1C          = (STATUS_BIST_DONE | STATUS_SCAN_FAIL | STATUS_OVERRUN | STATUS_OVERFLOW
                       | STATUS_REPAIR_STRAY)

CMD_BIST_START = 1 << 0
CMD_ABORT      = 1 << 1
CMD_APPLY      = 1 << 2
CMD_BITS       = CMD_BIST_START | CMD_ABORT | CMD_APPLY

SCAN_ENABLE       = 1 << 0
SCAN_MODE_COMPARE = 1 << 1
SETTLE_LSB        = 2
SETTLE_MASK       = 0x7
PACKET_WORDS_LSB  = 5
PACKET_WORDS_MASK = 0x3F
OFFSET_LSB        = 11
OFFSET_MASK       = 0x7FF
SCAN_CTRL_MASK    = (1 << 22) - 1
SETTLE_MIN        = 1
SETTLE_MAX        = 6

MODE_UNLOAD  = 0
MODE_COMPARE = 1

PACKETS_MAX = (1 << 24) - 1
FAILS_MAX   = 0xFFFF

# spacing after the last payload word L of a taken slice
SPACING_SHIFT   = 4
SPACING_CAPTURE = 6

# SCAN_READY rises this many edges after scan_mode
READY_AFTER_SCAN_MODE = 2

# phases of the core handshakes
RELEASE = "release"
IDLE    = "idle"
ENTRY   = "entry"
LEAVE   = "leave"
SCAN    = "scan"
EXIT    = "exit"
BIST    = "bist"
APPLY   = "apply"
TRANSIENT = (RELEASE, ENTRY, LEAVE, EXIT, APPLY)


class ModelUncertain(Exception):
    """The stimulus depends on timing that the datasheet leaves open."""


# =============================================================================
# Parameters
# =============================================================================

@dataclass
class SnParams:
    bus_width: int = 16
    num_channels: int = 8
    num_mems: int = 2
    mem_addr_width: int = 10
    mem_data_width: int = 32
    mem_read_latency: int = 1
    spare_rows: int = 2
    spare_cols: int = 2
    in_async: int = 0

    @property
    def header_words(self):
        return max(1, HEADER_BITS // self.bus_width)

    @property
    def data_words(self):
        return DATA_BITS // self.bus_width

    @property
    def word_mask(self):
        return (1 << self.bus_width) - 1

    def config_value(self):
        bus = {8: 0, 16: 1, 32: 2}[self.bus_width]
        return (bus
                | self.in_async << 2
                | self.num_channels << 3
                | self.num_mems << 9
                | self.mem_addr_width << 12
                | self.mem_data_width << 16
                | int(self.mem_read_latency == 2) << 23
                | self.spare_rows << 24
                | self.spare_cols << 26)

    def mapped(self, reg):
        if reg in (REG_ID, REG_CONFIG, REG_STATUS, REG_COMMAND):
            return True
        if REG_SCAN_CTRL <= reg <= REG_SCAN_FAIL_CHANNELS:
            return self.num_channels > 0
        if REG_MBIST_CTRL <= reg <= REG_MARCH0 + 3:
            return self.num_mems > 0
        if REG_REPAIR_ROWS0 <= reg < REG_REPAIR_ROWS0 + 2 * self.num_mems:
            return True
        return False


def slice_length(num_channels, mode):
    return 3 * num_channels if mode == MODE_COMPARE else num_channels


def scan_ctrl_word(enable=0, mode=MODE_UNLOAD, settle=2, packet_words=4, offset=0):
    return (int(enable)
            | int(mode) << 1
            | (settle & SETTLE_MASK) << SETTLE_LSB
            | (packet_words & PACKET_WORDS_MASK) << PACKET_WORDS_LSB
            | (offset & OFFSET_MASK) << OFFSET_LSB)


# =============================================================================
# Packets
# =============================================================================

def encode_header(kind, node, reg=0, capture=0):
    return (kind & 3) << 14 | (node & 0x3F) << 8 | (capture & 1) << 7 | (reg & 0x7F)


def decode_header(header):
    return dict(kind=(header >> 14) & 3, node=(header >> 8) & 0x3F, capture=(header >> 7) & 1,
                reg=header & 0x7F)


def split_word(value, bits, width):
    """Least significant word first."""
    mask = (1 << width) - 1
    return [(value >> (width * k)) & mask for k in range(max(1, bits // width))]


def join_words(words, width):
    value = 0
    for index, word in enumerate(words):
        value |= (word & ((1 << width) - 1)) << (width * index)
    return value


def header_words(params, header, reserved=0):
    """The header words, with the reserved upper half of a 32-bit header word."""
    if params.bus_width == 32:
        return [(header & 0xFFFF) | (reserved & 0xFFFF) << 16]
    return split_word(header, HEADER_BITS, params.bus_width)


def write_packet(params, node, reg, value, status=0):
    return (header_words(params, encode_header(TYPE_WRITE, node, reg))
            + split_word(value & 0xFFFFFFFF, DATA_BITS, params.bus_width) + [status])


def read_packet(params, node, reg, filler=0, status=0):
    return (header_words(params, encode_header(TYPE_READ, node, reg))
            + split_word(filler & 0xFFFFFFFF, DATA_BITS, params.bus_width) + [status])


def payload_words(bits, width, count):
    return [(bits >> (width * k)) & ((1 << width) - 1) for k in range(count)]


def payload_bits(words, width):
    return join_words(words, width)


def scan_packet(params, payload, packet_words, capture=False, node=0):
    return (header_words(params, encode_header(TYPE_SCAN, node, 0, int(capture)))
            + payload_words(payload, params.bus_width, packet_words))


def packet_length(params, kind, packet_words):
    if kind in (TYPE_WRITE, TYPE_READ):
        return params.header_words + params.data_words + 1
    if kind == TYPE_SCAN:
        return params.header_words + packet_words
    return params.header_words


def decode_status(word):
    return bool(word & STATUS_TAKEN), bool(word & STATUS_REFUSED)


# =============================================================================
# Cores behind the scan channels
# =============================================================================

class ChainCore:
    """The stand-in core: plain chains of equal length, linear capture.

    A capture clock replaces row i with row i xor row i+1 (modulo the
    length) rotated up by one channel. Zero is a fixed point, so a core that
    leaves reset and runs free keeps zero in every cell.
    """

    def __init__(self, num_channels, length):
        self.num_channels = num_channels
        self.length = length
        self.mask = (1 << num_channels) - 1
        self.rows = [0] * length

    def reset(self):
        self.rows = [0] * self.length

    def tails(self):
        return self.rows[-1]

    def shift(self, scan_in):
        self.rows = [scan_in & self.mask] + self.rows[:-1]

    def rotate(self, row):
        if self.num_channels == 1:
            return row
        return ((row << 1) | (row >> (self.num_channels - 1))) & self.mask

    def clock(self, func_in=0):
        rows = self.rows
        self.rows = [rows[i] ^ self.rotate(rows[(i + 1) % self.length]) for i in range(self.length)]

    def capture_pair(self, func_in=0):
        self.clock(func_in)
        self.clock(func_in)


class MacCore:
    """The LBIST testbench core on the scan channels, a thin adapter."""

    def __init__(self, config: CoreConfig):
        config = copy.copy(config)
        self.config = config
        self.model = CoreModel(config, reset=True)
        self.num_channels = config.num_chains

    def set_fault(self, fault):
        self.config.fault = fault

    def reset(self):
        self.model.reset()

    def tails(self):
        value, known = self.model.scan_out()
        if known != self.model.row_mask:
            raise ModelUncertain("an unknown cell reached a chain tail")
        return value

    def shift(self, scan_in):
        self.model.shift(scan_in)

    def clock(self, func_in=0):
        self.model.clock(func_in)

    def capture_pair(self, func_in=0):
        self.model.clock(func_in)
        self.model.clock(func_in)


# =============================================================================
# Node
# =============================================================================

@dataclass
class SliceRecord:
    """One slice taken and shifted, with the node's own cycle numbers."""
    last: int
    capture: bool
    settle: int
    scan_in: int
    scan_out: int
    failing: int = 0


@dataclass
class _Packet:
    start: int
    count: int = 0
    header: int = 0
    kind: int | None = None
    length: int | None = None
    acting: bool = False
    addressed: bool = False
    reg: int = 0
    data: list = field(default_factory=list)
    snapshot: int = 0
    snapshot_dont_care: int = 0
    refused: bool = False
    capture: bool = False
    slice_state: str | None = None
    slice_words: tuple = ()
    slice_bits: int = 0
    scan_out: int = 0

    @property
    def complete(self):
        return self.length is not None and self.count >= self.length


class SnNode:
    """One node: registers, framing, slices and the spacing rule.

    step() takes one rising edge of the node's own clock with the values
    sampled at it and returns the output word that leaves just after that
    edge as (valid, sop, data, dont_care).
    """

    def __init__(self, params: SnParams, node_id, core=None):
        self.params = params
        self.node_id = node_id
        self.core = core
        self.func_in = 0
        self.sync = [0, 0]
        self.in_reset = True
        self.commits = []
        self.slices = []
        self.events = []
        self.mbist = None
        self.status_dont_care = 0
        self.reset_core_on_exit = True
        self.busy_may_fall = False
        self.now = 0
        self._phase = RELEASE
        self.phase_edge = 0
        self.reset()

    # ------------------------------------------------------------------------
    # Reset and handshake phases
    # ------------------------------------------------------------------------
    def reset(self):
        params = self.params
        self.scan_ctrl = SCAN_CTRL_RESET
        self.scan_packets = 0
        self.scan_fails = 0
        self.scan_first_fail = 0
        self.scan_fail_channels = 0
        self.first_fail_seen = False
        self.sticky = 0
        self.mbist_ctrl = (1 << params.num_mems) - 1
        self.mbist_result = 0
        self.mbist_first = 0
        self.mbist_first_bits = [0, 0]
        self.mbist_fails = [0, 0]
        self.march = list(MARCH_C_MINUS)
        self.repair_rows = [0] * params.num_mems
        self.repair_cols = [0] * params.num_mems
        self.active_rows = [0] * params.num_mems
        self.active_cols = [0] * params.num_mems
        self.bist_active = False
        self.bist_pass = False
        self.bist_fail = False
        self.phase = RELEASE
        self.ready_edge = None
        self.stopped = False
        self.next_allowed = None
        self.forwarding = False
        self.packet = None
        if self.core is not None and self.reset_core_on_exit:
            self.core.reset()

    @property
    def phase(self):
        return self._phase

    @phase.setter
    def phase(self, value):
        if value != self._phase:
            self.phase_edge = self.now
            self.busy_may_fall = False
        self._phase = value

    def settle(self):
        """The running handshake sequence has ended at the ports."""
        if self.phase in (RELEASE, LEAVE, EXIT, APPLY):
            self.phase = IDLE
        elif self.phase == ENTRY:
            raise ModelUncertain("an entry settles through entry_done()")

    def bist_end(self, passed, failed):
        """A run ended without abort: BIST_DONE and the verdict, then the exit."""
        self.bist_active = False
        self.bist_pass = passed
        self.bist_fail = failed
        self.sticky |= STATUS_BIST_DONE
        self.phase = EXIT

    def entry_done(self, ready_edge):
        """The entry took the core; SCAN_READY rises at ready_edge."""
        if self.phase == ENTRY:
            self.phase = SCAN
            self.ready_edge = ready_edge

    @property
    def busy(self):
        return self.phase != IDLE

    @property
    def scan_enabled(self):
        return bool(self.scan_ctrl & SCAN_ENABLE)

    @property
    def mode(self):
        return (self.scan_ctrl >> 1) & 1

    @property
    def settle_cycles(self):
        return (self.scan_ctrl >> SETTLE_LSB) & SETTLE_MASK

    @property
    def packet_words(self):
        return (self.scan_ctrl >> PACKET_WORDS_LSB) & PACKET_WORDS_MASK

    @property
    def slice_offset(self):
        return (self.scan_ctrl >> OFFSET_LSB) & OFFSET_MASK

    def ready(self, edge):
        if self.phase != SCAN or self.stopped:
            return False
        return self.ready_edge is not None and self.ready_edge < edge

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------
    def status(self):
        value = self.sticky
        if self.phase == SCAN and not self.stopped and self.ready_edge is not None and self.ready_edge <= self.now:
            value |= STATUS_SCAN_READY
        if self.bist_active:
            value |= STATUS_BIST_ACTIVE
        if self.busy:
            value |= STATUS_BUSY
        if self.bist_pass:
            value |= STATUS_BIST_PASS
        if self.bist_fail:
            value |= STATUS_BIST_FAIL
        dont_care = self.status_dont_care
        if self.phase in TRANSIENT and self.busy_may_fall:
            dont_care |= STATUS_BUSY
        if self.phase == BIST and self.mbist is None:
            dont_care |= (STATUS_BUSY | STATUS_BIST_ACTIVE | STATUS_BIST_PASS | STATUS_BIST_FAIL
                          | STATUS_BIST_DONE)
        return value, dont_care

    def read_reg(self, reg):
        """(value, refused, dont_care) of a READ."""
        params = self.params
        if not params.mapped(reg):
            return 0, True, 0
        if reg == REG_STATUS:
            value, dont_care = self.status()
            return value, False, dont_care
        values = {
            REG_ID: ID_VALUE,
            REG_CONFIG: params.config_value(),
            REG_COMMAND: 0,
            REG_SCAN_CTRL: self.scan_ctrl,
            REG_SCAN_PACKETS: self.scan_packets,
            REG_SCAN_FAILS: self.scan_fails,
            REG_SCAN_FIRST_FAIL: self.scan_first_fail,
            REG_SCAN_FAIL_CHANNELS: self.scan_fail_channels,
            REG_MBIST_CTRL: self.mbist_ctrl,
            REG_MBIST_RESULT: self.mbist_result,
            REG_MBIST_FIRST: self.mbist_first,
            REG_MBIST_FIRST_BITS0: self.mbist_first_bits[0],
            REG_MBIST_FIRST_BITS1: self.mbist_first_bits[1],
            REG_MBIST_FAILS0: self.mbist_fails[0],
            REG_MBIST_FAILS1: self.mbist_fails[1],
        }
        if reg in values:
            return values[reg], False, 0
        if REG_MARCH0 <= reg < REG_MARCH0 + 4:
            return self.march[reg - REG_MARCH0], False, 0
        mem, cols = divmod(reg - REG_REPAIR_ROWS0, 2)
        return (self.repair_cols[mem] if cols else self.repair_rows[mem]), False, 0

    def rows_mask(self):
        params = self.params
        mask = 0
        for row in range(params.spare_rows):
            mask |= 1 << (16 * row + 15) | ((1 << params.mem_addr_width) - 1) << (16 * row)
        return mask

    def cols_mask(self):
        mask = 0
        for col in range(self.params.spare_cols):
            mask |= 1 << (8 * col + 7) | 0x3F << (8 * col)
        return mask

    def write_reg(self, reg, value, repair_shift=False):
        """Commits one WRITE and returns True when it is refused."""
        params = self.params
        value &= 0xFFFFFFFF
        if not params.mapped(reg):
            return True
        if reg == REG_STATUS:
            self.sticky &= ~(value & STATUS_W1C)
            return False
        if reg == REG_COMMAND:
            return self.command(value & CMD_BITS)
        if reg == REG_SCAN_CTRL:
            return self.write_scan_ctrl(value)
        if reg == REG_MBIST_CTRL:
            if self.bist_active:
                return True
            select = value & 0xF & ((1 << params.num_mems) - 1)
            self.mbist_ctrl = select | (value & 0x70)
            return False
        if REG_MARCH0 <= reg < REG_MARCH0 + 4:
            counts = ((value >> 12) & 7, (value >> 28) & 7)
            if self.bist_active or 7 in counts:
                return True
            self.march[reg - REG_MARCH0] = value
            return False
        if REG_REPAIR_ROWS0 <= reg < REG_REPAIR_ROWS0 + 2 * params.num_mems:
            if self.bist_active or repair_shift:
                return True
            mem, cols = divmod(reg - REG_REPAIR_ROWS0, 2)
            if cols:
                for col in range(params.spare_cols):
                    if value >> (8 * col + 7) & 1 and (value >> (8 * col)) & 0x3F >= params.mem_data_width:
                        return True
                self.repair_cols[mem] = value & self.cols_mask()
            else:
                self.repair_rows[mem] = value & self.rows_mask()
            return False
        # ID, CONFIG and the counters are read only
        return True

    def write_scan_ctrl(self, value):
        params = self.params
        if self.scan_enabled:
            if value & SCAN_ENABLE:
                return True
            self.scan_ctrl &= ~SCAN_ENABLE
            self.disable()
            return False
        settle = (value >> SETTLE_LSB) & SETTLE_MASK
        words = (value >> PACKET_WORDS_LSB) & PACKET_WORDS_MASK
        offset = (value >> OFFSET_LSB) & OFFSET_MASK
        length = slice_length(params.num_channels, (value >> 1) & 1)
        if not SETTLE_MIN <= settle <= SETTLE_MAX or words == 0:
            return True
        if offset + length > words * params.bus_width:
            return True
        if value & SCAN_ENABLE and (self.busy or self.bist_active):
            return True
        self.scan_ctrl = value & SCAN_CTRL_MASK
        if value & SCAN_ENABLE:
            self.scan_packets = 0
            self.scan_fails = 0
            self.scan_first_fail = 0
            self.scan_fail_channels = 0
            self.first_fail_seen = False
            self.sticky &= ~(STATUS_SCAN_FAIL | STATUS_OVERRUN)
            self.stopped = False
            self.next_allowed = None
            self.ready_edge = None
            self.phase = ENTRY
        return False

    def disable(self):
        # A stop in the entry waits for quiesce_ack, then leaves without the core.
        self.phase = LEAVE if self.phase == ENTRY else EXIT
        self.ready_edge = None
        if self.phase == EXIT and self.core is not None and self.reset_core_on_exit:
            self.core.reset()

    def command(self, bits):
        params = self.params
        if bits not in (CMD_BIST_START, CMD_ABORT, CMD_APPLY):
            return True
        if bits == CMD_BIST_START:
            if params.num_mems == 0 or self.busy or self.mbist_ctrl & 0xF == 0:
                return True
            if (self.march[0] >> 12) & 7 == 0:
                return True
            self.sticky &= ~STATUS_BIST_DONE
            self.bist_pass = False
            self.bist_fail = False
            if self.mbist is not None:
                self.mbist.start(self)
            else:
                self.phase = BIST
                self.bist_active = True
            return False
        if bits == CMD_ABORT:
            if self.bist_active:
                if self.mbist is not None:
                    self.mbist.abort(self)
                return False
            if self.scan_enabled:
                self.scan_ctrl &= ~SCAN_ENABLE
                self.disable()
                return False
            return True
        if params.num_mems == 0 or self.busy:
            return True
        self.active_rows = list(self.repair_rows)
        self.active_cols = list(self.repair_cols)
        self.phase = APPLY
        return False

    # ------------------------------------------------------------------------
    # Bus, one edge
    # ------------------------------------------------------------------------
    def step(self, edge, rst_n, valid, sop, data):
        """The word sampled at this edge; returns the word driven after it."""
        self.now = edge
        internal_reset = not self.sync[1]
        self.sync = [int(rst_n), self.sync[0]]
        if internal_reset:
            if not self.in_reset:
                self.events.append(("reset", edge))
            self.in_reset = True
            self.reset()
            return (0, 0, 0, 0)
        if self.in_reset:
            self.events.append(("release", edge))
            self.in_reset = False
        if not valid:
            return (0, 0, 0, 0)
        if sop:
            if self.packet is not None and not self.packet.complete:
                self.events.append(("short", edge, self.packet.start))
            self.forwarding = True
            self.packet = _Packet(start=edge)
        if not self.forwarding:
            return (0, 0, 0, 0)
        packet = self.packet
        if packet is None or packet.complete:
            return (1, int(sop), data, 0)
        packet.count += 1
        out, dont_care = self.word(edge, packet, packet.count - 1, data)
        return (1, int(sop), out, dont_care)

    def word(self, edge, packet, index, data):
        params = self.params
        width = params.bus_width
        header_count = params.header_words
        if index < header_count:
            packet.header |= (data & 0xFFFF) << (width * index) if width < 16 else data & 0xFFFF
            if index == header_count - 1:
                self.decode(edge, packet)
            return data, 0
        if packet.kind in (TYPE_WRITE, TYPE_READ):
            position = index - header_count
            if position < params.data_words:
                packet.data.append(data)
                if packet.kind == TYPE_READ and packet.acting:
                    part = (packet.snapshot >> (width * position)) & params.word_mask
                    part_dont_care = (packet.snapshot_dont_care >> (width * position)) & params.word_mask
                    return part, part_dont_care
                return data, 0
            if not packet.acting:
                return data, 0
            if packet.kind == TYPE_WRITE:
                value = join_words(packet.data, width)
                refused = self.write_reg(packet.reg, value, self.repair_shift_at(edge))
                self.commits.append((edge, packet.reg, value, refused))
            else:
                refused = packet.refused
            return data | STATUS_TAKEN | (STATUS_REFUSED if refused else 0), 0
        if packet.kind == TYPE_SCAN:
            return self.scan_word(edge, packet, index - header_count, data), 0
        return data, 0

    def repair_shift_at(self, edge):
        """repair_shift sampled at the commit edge; the env overrides it."""
        return False

    def decode(self, edge, packet):
        params = self.params
        fields = decode_header(packet.header)
        packet.kind = fields["kind"]
        packet.reg = fields["reg"]
        packet.capture = bool(fields["capture"])
        packet.addressed = fields["node"] == self.node_id
        packet.length = packet_length(params, packet.kind, self.packet_words)
        if packet.kind == TYPE_WRITE:
            packet.acting = packet.addressed or fields["node"] == BROADCAST
        elif packet.kind == TYPE_READ:
            packet.acting = packet.addressed
            if packet.acting:
                value, refused, dont_care = self.read_reg(packet.reg)
                packet.snapshot = 0 if refused else value
                packet.snapshot_dont_care = dont_care
                packet.refused = refused
        elif packet.kind == TYPE_SCAN:
            if self.scan_enabled and params.num_channels > 0:
                start = self.slice_offset
                stop = start + slice_length(params.num_channels, self.mode) - 1
                packet.slice_words = (start // params.bus_width, stop // params.bus_width)
        else:
            packet.length = packet.count

    # ------------------------------------------------------------------------
    # Slices
    # ------------------------------------------------------------------------
    def scan_word(self, edge, packet, position, data):
        params = self.params
        width = params.bus_width
        out = data
        if packet.slice_words:
            first, last = packet.slice_words
            if position == first and not self.stopped:
                # a slice that meets the entry would leave its core one shift behind
                if not self.ready(edge):
                    packet.slice_state = "overrun"
                elif self.next_allowed is not None and edge < self.next_allowed:
                    packet.slice_state = "overrun"
                else:
                    packet.slice_state = "take"
                    packet.scan_out = self.core.tails() if self.core is not None else 0
                self.events.append(("slice", edge, packet.slice_state, self.ready_edge))
            if first <= position <= last:
                packet.slice_bits |= data << (width * position)
                if packet.slice_state == "take" and self.mode == MODE_UNLOAD:
                    base = width * position
                    for channel in range(params.num_channels):
                        bit = self.slice_offset + channel
                        if base <= bit < base + width:
                            out &= ~(1 << (bit - base))
                            out |= ((packet.scan_out >> channel) & 1) << (bit - base)
        if position == packet.length - params.header_words - 1:
            self.finish_slice(edge, packet)
        return out

    def finish_slice(self, edge, packet):
        params = self.params
        channels = params.num_channels
        mask = (1 << channels) - 1
        if packet.slice_state == "overrun":
            self.sticky |= STATUS_OVERRUN | STATUS_SCAN_FAIL
            self.stopped = True
            self.events.append(("overrun", edge))
            return
        if packet.slice_state != "take":
            return
        bits = packet.slice_bits >> self.slice_offset
        scan_in = bits & mask
        failing = 0
        if self.mode == MODE_COMPARE:
            expected = (bits >> channels) & mask
            care = (bits >> (2 * channels)) & mask
            failing = care & (packet.scan_out ^ expected)
            if failing:
                self.sticky |= STATUS_SCAN_FAIL
                self.scan_fails = min(self.scan_fails + 1, FAILS_MAX)
                if not self.first_fail_seen:
                    self.first_fail_seen = True
                    self.scan_first_fail = self.scan_packets
                    self.scan_fail_channels = failing
        self.scan_packets = min(self.scan_packets + 1, PACKETS_MAX)
        settle = self.settle_cycles
        self.slices.append(SliceRecord(edge, packet.capture, settle, scan_in, packet.scan_out, failing))
        if self.core is not None:
            self.core.shift(scan_in)
            if packet.capture:
                self.core.capture_pair(self.func_in)
        spacing = SPACING_CAPTURE + settle if packet.capture else SPACING_SHIFT
        self.next_allowed = edge + spacing


# =============================================================================
# Chain of nodes
# =============================================================================

class SnChain:
    """Nodes head to tail on one clock, each one edge behind the one before."""

    def __init__(self, params_list, node_ids, cores=None):
        cores = cores or [None] * len(node_ids)
        self.nodes = [SnNode(p, n, c) for p, n, c in zip(params_list, node_ids, cores)]
        self.outputs = [(0, 0, 0, 0)] * len(self.nodes)
        self.edge = 0

    def node(self, node_id):
        return next(n for n in self.nodes if n.node_id == node_id)

    def step(self, edge, rst_n, valid, sop, data):
        """One edge for every node. rst_n is a list, one level per node."""
        previous = self.outputs
        outputs = []
        for index, node in enumerate(self.nodes):
            if index == 0:
                word = (valid, sop, data)
            else:
                word = previous[index - 1][:3]
            outputs.append(node.step(edge, rst_n[index], *word))
        self.outputs = outputs
        self.edge = edge
        return outputs

    def run(self, items, rst_n=None, start=None):
        """Feeds a list of (valid, sop, data) and drains the chain.

        Returns the tail's valid words as (sop, data, dont_care).
        """
        rst_n = rst_n or [1] * len(self.nodes)
        edge = self.edge + 1 if start is None else start
        tail = []
        for item in list(items) + [(0, 0, 0)] * len(self.nodes):
            outputs = self.step(edge, rst_n, *item)
            if outputs[-1][0]:
                tail.append(outputs[-1][1:])
            edge += 1
        return tail

    def power_up(self):
        """Reset then release every node, all of them idle."""
        low = [0] * len(self.nodes)
        high = [1] * len(self.nodes)
        for _ in range(4):
            self.step(self.edge + 1, low, 0, 0, 0)
        for _ in range(4):
            self.step(self.edge + 1, high, 0, 0, 0)
        for node in self.nodes:
            node.settle()


def packet_items(words, gaps=None):
    """(valid, sop, data) items for one packet, gaps[i] idle cycles before word i."""
    items = []
    for index, word in enumerate(words):
        gap = gaps[index] if gaps is not None and index < len(gaps) else 0
        items += [(0, 0, 0)] * gap
        items.append((1, int(index == 0), word))
    return items


# =============================================================================
# Input bridge
# =============================================================================

BRIDGE_DEPTH = 8

# a word sampled into an empty FIFO leaves sn_out just after this clk edge
BRIDGE_OUT_EDGES = 4

# sn_in_rst_n takes effect this many sn_in_clk edges after it is sampled low
IN_RESET_EDGES = 2

# clk cycles in which the read side may still pass words after sn_in_rst_n
IN_RESET_DRAIN = 3

# (sn_in_clk cycles, clk cycles) until the input takes words again
RESUME_AFTER_IN_RESET   = (8, 6)
RESUME_AFTER_NODE_RESET = (7, 2)

# (sn_in_clk cycles, clk cycles) until the reset handshake has ended
HANDSHAKE_AFTER_IN_RESET   = (8, 9)
HANDSHAKE_AFTER_NODE_RESET = (7, 5)

# what the resets allow for one word of a packet, the lowest of them counting
MUST  = 2
MAY   = 1
NEVER = 0


@dataclass(frozen=True)
class EdgeTimes:
    """Rising edges of a free-running clock, in integer picoseconds."""
    period: int
    phase: int

    def at_or_after(self, time):
        return self.phase + -((self.phase - time) // self.period) * self.period

    def after(self, time, count=1):
        """The count-th edge strictly after time."""
        return self.at_or_after(time + 1) + (count - 1) * self.period



@dataclass
class BridgePacket:
    """Sampling times of one packet's words at the bridge input.

    overflow, where an overflow may cut the packet, is the (first, last)
    range of the number of its words that pass.
    """
    name: str
    samples: list
    words: list = field(default_factory=list)
    overflow: tuple | None = None

    @property
    def start(self):
        return self.samples[0]


class BridgeModel:
    """Timing and loss rules of the input bridge, seen at the node's ports.

    A word's time is the sn_in_clk edge that samples it, and an output time
    is the clk edge just after which the word is on sn_out. For a packet,
    allowed() gives the counts of its first words that may leave the node,
    since a reset or an overflow only ever cuts a packet's tail.
    """

    def __init__(self, clk: EdgeTimes, in_clk: EdgeTimes):
        self.clk = clk
        self.in_clk = in_clk
        self.in_resets = []
        self.node_resets = []

    def cycles(self, pair):
        in_cycles, clk_cycles = pair
        return in_cycles * self.in_clk.period + clk_cycles * self.clk.period

    # ------------------------------------------------------------------------
    # Latency and rate
    # ------------------------------------------------------------------------
    def out_edge(self, sample):
        return self.clk.after(sample, BRIDGE_OUT_EDGES)

    def schedule(self, samples):
        """Output edges of words written into an empty FIFO, one word per clk cycle at most."""
        edges = []
        for sample in samples:
            edge = self.out_edge(sample)
            if edges and edge < edges[-1] + self.clk.period:
                edge = edges[-1] + self.clk.period
            edges.append(edge)
        return edges

    def latency(self, sample):
        """(earliest, latest) output edge of a word on its own.

        A word taken while a reset handshake is still running may wait for
        its end, and then crosses as if it were sampled there.
        """
        earliest = self.out_edge(sample)
        latest = earliest
        for reset in self.in_resets + self.node_resets:
            if reset["start"] <= sample < reset["done"]:
                latest = max(latest, self.clk.after(reset["done"], BRIDGE_OUT_EDGES))
        return earliest, latest

    def keeps_pacing(self, samples):
        return all(later - earlier >= self.clk.period for earlier, later in zip(samples, samples[1:]))

    def paced_step(self):
        """sn_in_clk cycles between valid words at the pacing rule."""
        return -(-self.clk.period // self.in_clk.period)

    def certain_overflow(self, samples):
        """First word of a burst into an empty FIFO that cannot find room, or None.

        A slot is counted free from two clk edges before its word leaves
        sn_out, which is as early as any read can free it, so a word that
        meets eight held words here meets a full FIFO in every design.
        """
        edges = self.schedule(samples)
        for index, sample in enumerate(samples):
            held = sum(1 for edge in edges[:index] if edge - 2 * self.clk.period > sample)
            if held >= BRIDGE_DEPTH:
                return index
        return None

    # ------------------------------------------------------------------------
    # Resets
    # ------------------------------------------------------------------------
    def in_reset(self, first_low, first_high):
        """sn_in_rst_n sampled low first at first_low and high again first at first_high."""
        effect = first_low + IN_RESET_EDGES * self.in_clk.period
        # a word that reaches the link in the drain cycles leaves sn_out one edge later
        self.in_resets.append(dict(start=first_low, effect=effect, rise=first_high,
                                   resume=first_high + self.cycles(RESUME_AFTER_IN_RESET),
                                   drain=self.clk.after(effect, IN_RESET_DRAIN + 1),
                                   done=first_high + self.cycles(HANDSHAKE_AFTER_IN_RESET)))
        return self.in_resets[-1]

    def node_reset(self, first_low, first_high, rise=None):
        """rst_n sampled low first at clk edge first_low and high again first at first_high.

        rise is the time rst_n rose at the port, by default the earliest it
        can be, one clk period before first_high.
        """
        enter = first_low + 2 * self.clk.period
        leave = max(first_high + 2 * self.clk.period, enter + self.clk.period)
        rise = first_high - self.clk.period if rise is None else rise
        self.node_resets.append(dict(start=first_low, enter=enter, leave=leave, rise=rise,
                                     resume=leave + self.cycles(RESUME_AFTER_NODE_RESET),
                                     done=leave + self.cycles(HANDSHAKE_AFTER_NODE_RESET)))
        return self.node_resets[-1]

    def resume(self):
        """Time from which every packet start is carried again."""
        times = [r["resume"] for r in self.in_resets + self.node_resets]
        return max(times) if times else None

    def handshake_done(self):
        times = [r["done"] for r in self.in_resets + self.node_resets]
        return max(times) if times else None

    def _word_rule(self, sample, start):
        """What the resets that a packet started before allow for one of its words."""
        rule = MUST
        for reset in self.in_resets:
            if start >= reset["effect"]:
                continue
            if sample >= reset["effect"] or self.out_edge(sample) > reset["drain"]:
                rule = NEVER
            elif self.out_edge(sample) > reset["effect"]:
                rule = min(rule, MAY)
        for reset in self.node_resets:
            if start < reset["enter"] and self.out_edge(sample) >= reset["enter"]:
                rule = NEVER
        return rule

    def allowed(self, packet: BridgePacket):
        """Counts of the packet's first words that may leave the node.

        A packet that started before a reset took effect may lose its tail,
        and one that starts while a reset holds the input is lost. One that
        starts after a reset ended and before the input takes words again
        is carried whole or not at all.
        """
        length = len(packet.samples)
        start = packet.start
        rules = [self._word_rule(sample, start) for sample in packet.samples]
        highest = next((k for k, rule in enumerate(rules) if rule == NEVER), length)
        held = any(r["effect"] <= start < r["rise"] for r in self.in_resets) or any(
            r["enter"] <= start < r["leave"] for r in self.node_resets)
        waiting = any(r["rise"] <= start < r["resume"] for r in self.in_resets + self.node_resets)
        if held:
            return {0}
        if waiting:
            return {0, length} if highest == length else {0}
        if packet.overflow is not None:
            first, last = packet.overflow
            return set(range(first, min(last, highest) + 1))
        lowest = max((k + 1 for k, rule in enumerate(rules) if rule == MUST), default=0)
        return set(range(lowest, highest + 1))
