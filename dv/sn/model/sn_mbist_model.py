# =============================================================================
# sn_mbist_model.py : March, memory fault and repair reference model
# =============================================================================

import random
from dataclasses import dataclass, field
from itertools import combinations

__all__ = [
    "Element", "Fail", "Fault", "MemoryModel", "Operation", "PassResult", "Repair", "RepairStage",
    "RunResult", "background_word", "brute_force_repair", "chain_bits", "chain_length", "cols_mask",
    "column_index_width", "decode_program", "encode_element", "encode_program", "failing_cells",
    "first_fail_words", "fails_words", "mbist_ctrl_word", "mbist_result_word", "operation_count", "operations",
    "pass_cycle_limit", "random_fault_map", "repair_cols_word", "repair_reference", "repair_rows_word",
    "run_pass", "simulate_run", "stage_from_words", "stages_from_chain",
]


# =============================================================================
# Registers and fields
# =============================================================================

REG_ID            = 0x00
REG_CONFIG        = 0x01
REG_STATUS        = 0x02
REG_COMMAND       = 0x03
REG_SCAN_CTRL     = 0x04
REG_MBIST_CTRL    = 0x09
REG_MBIST_RESULT  = 0x0A
REG_MBIST_FIRST   = 0x0B
REG_FIRST_BITS0   = 0x0C
REG_FIRST_BITS1   = 0x0D
REG_MBIST_FAILS0  = 0x0E
REG_MBIST_FAILS1  = 0x0F
REG_MARCH0        = 0x10
REG_REPAIR_ROWS0  = 0x18
REG_REPAIR_COLS0  = 0x19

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

CMD_BIST_START = 1 << 0
CMD_ABORT      = 1 << 1
CMD_APPLY      = 1 << 2

SCAN_CTRL_ENABLE = 1 << 0

CTRL_SELECT_LSB     = 0
CTRL_BACKGROUND_LSB = 4
CTRL_REPAIR_EN      = 1 << 6

MARCH_WORDS     = 4
MAX_ELEMENTS    = 8
MAX_OPERATIONS  = 6
FAIL_COUNT_MAX  = 0xFFFF
MAX_MEMS        = 4
ROW_ADDR_BITS   = 14
COL_FIELD_BITS  = 6

# Reset program, March C-
MARCH_C_MINUS = (0x200C1002, 0xA00C2009, 0x1000A009, 0x00000000)


def repair_rows_reg(mem):
    return REG_REPAIR_ROWS0 + 2 * mem


def repair_cols_reg(mem):
    return REG_REPAIR_COLS0 + 2 * mem


# =============================================================================
# Result codes
# =============================================================================

NOT_RUN           = 0
GOOD              = 1
FAIL              = 2
REPAIRED          = 3
UNREPAIRABLE      = 4
FAIL_AFTER_REPAIR = 5

CODE_NAMES = {
    NOT_RUN:           "NOT_RUN",
    GOOD:              "GOOD",
    FAIL:              "FAIL",
    REPAIRED:          "REPAIRED",
    UNREPAIRABLE:      "UNREPAIRABLE",
    FAIL_AFTER_REPAIR: "FAIL_AFTER_REPAIR",
}


# =============================================================================
# Backgrounds
# =============================================================================

SOLID         = 0
CHECKERBOARD  = 1
ROW_STRIPE    = 2
COLUMN_STRIPE = 3


def background_word(code, addr, data_width):
    """Background word at an address, bit b from the datasheet's table."""
    word = 0
    for bit in range(data_width):
        if code == SOLID:
            value = 0
        elif code == CHECKERBOARD:
            value = (addr % 2) ^ (bit % 2)
        elif code == ROW_STRIPE:
            value = addr % 2
        elif code == COLUMN_STRIPE:
            value = bit % 2
        else:
            raise ValueError(f"background code {code}")
        word |= value << bit
    return word


# =============================================================================
# March program
# =============================================================================

@dataclass(frozen=True)
class Element:
    down: bool
    ops: tuple  # (write, inverse) per operation


def encode_element(down, ops):
    word = (int(down) << 15) | (len(ops) << 12)
    for index, (write, inverse) in enumerate(ops):
        word |= ((int(write) << 1) | int(inverse)) << (2 * index)
    return word


def encode_program(elements):
    """MARCH0 to MARCH3 for a list of elements, unused elements zero."""
    if len(elements) > MAX_ELEMENTS:
        raise ValueError("more than eight elements")
    halves = [encode_element(e.down, e.ops) for e in elements]
    halves += [0] * (MAX_ELEMENTS - len(halves))
    return tuple(halves[2 * k] | (halves[2 * k + 1] << 16) for k in range(MARCH_WORDS))


def decode_program(words):
    """Elements up to the first one whose operation count is zero."""
    elements = []
    for index in range(MAX_ELEMENTS):
        half = (words[index // 2] >> (16 * (index % 2))) & 0xFFFF
        count = (half >> 12) & 0x7
        if count == 0:
            break
        if count > MAX_OPERATIONS:
            raise ValueError(f"element {index} has operation count {count}")
        ops = tuple((bool((half >> (2 * k + 1)) & 1), bool((half >> (2 * k)) & 1)) for k in range(count))
        elements.append(Element(down=bool(half >> 15), ops=ops))
    return elements


def march_word_refused(word):
    """A MARCHk write is refused when either element has count 7."""
    return any(((word >> (16 * half + 12)) & 0x7) == 7 for half in range(2))


def program_startable(words):
    return (words[0] >> 12) & 0x7 != 0


def operation_count(elements, addr_width):
    return sum(len(e.ops) for e in elements) << addr_width


def pass_cycle_limit(elements, addr_width):
    """Cycles from the first to the last request of one pass, at most."""
    return operation_count(elements, addr_width) + 2 * len(elements)


@dataclass(frozen=True)
class Operation:
    element: int
    addr: int
    write: bool
    data: int  # written word, or the expected word of a read


def operations(elements, addr_width, data_width, background):
    """Memory requests of one pass, in issue order."""
    words = 1 << addr_width
    mask = (1 << data_width) - 1
    for index, element in enumerate(elements):
        order = range(words - 1, -1, -1) if element.down else range(words)
        for addr in order:
            base = background_word(background, addr, data_width)
            for write, inverse in element.ops:
                yield Operation(index, addr, write, (base ^ mask) if inverse else base)


# =============================================================================
# Faults
# =============================================================================
# A cell is (region, index, bit). Array cells are (ARRAY, word, bit), spare row
# cells (ROW, spare, bit) and spare column cells (COLUMN, address, spare).
# Aggressors of coupling faults are array cells.

ARRAY  = 0
ROW    = 1
COLUMN = 2

STUCK           = 0  # value bit 0: stuck value
TRANSITION      = 1  # value bit 0: the value the cell cannot change to
COUPLING_INVERT = 2  # value bit 1: aggressor value after its transition
COUPLING_FORCE  = 3  # value bit 1 as above, value bit 0: forced victim value
DECODER_ALSO    = 4  # value bit 0: reads combine by OR, else by AND
DECODER_INSTEAD = 5

KIND_NAMES = {
    STUCK: "stuck", TRANSITION: "transition", COUPLING_INVERT: "coupling-invert",
    COUPLING_FORCE: "coupling-force", DECODER_ALSO: "decoder-also", DECODER_INSTEAD: "decoder-instead",
}

FAULT_SLOTS      = 16
FIELD_KIND       = 3
FIELD_REGION     = 2
FIELD_ADDR       = 14
FIELD_BIT        = 6
FIELD_VALUE      = 2


@dataclass(frozen=True)
class Fault:
    kind: int
    addr: int = 0
    bit: int = 0
    region: int = ARRAY
    agg_addr: int = 0
    agg_bit: int = 0
    value: int = 0

    @property
    def cell(self):
        return (self.region, self.addr, self.bit)

    @property
    def aggressor(self):
        return (ARRAY, self.agg_addr, self.agg_bit)

    def __str__(self):
        text = f"{KIND_NAMES[self.kind]} {('array', 'row', 'column')[self.region]} {self.addr}.{self.bit}"
        if self.kind in (COUPLING_INVERT, COUPLING_FORCE):
            text += f" by {self.agg_addr}.{self.agg_bit}"
        if self.kind in (DECODER_ALSO, DECODER_INSTEAD):
            text = f"{KIND_NAMES[self.kind]} {self.addr} -> {self.agg_addr}"
        return f"{text} value {self.value}"


def stuck_at(addr, bit, value, region=ARRAY):
    return Fault(STUCK, addr, bit, region, value=value)


def transition(addr, bit, rising, region=ARRAY):
    return Fault(TRANSITION, addr, bit, region, value=int(rising))


def coupling_invert(victim, aggressor, rising):
    return Fault(COUPLING_INVERT, victim[0], victim[1], ARRAY, aggressor[0], aggressor[1], int(rising) << 1)


def coupling_force(victim, aggressor, rising, forced):
    return Fault(COUPLING_FORCE, victim[0], victim[1], ARRAY, aggressor[0], aggressor[1],
                 (int(rising) << 1) | forced)


def decoder_also(addr, other, wired_or=False):
    return Fault(DECODER_ALSO, addr, 0, ARRAY, other, 0, int(wired_or))


def decoder_instead(addr, other):
    return Fault(DECODER_INSTEAD, addr, 0, ARRAY, other, 0, 0)


def fault_fields(faults):
    """Packed values of the fault table signals of mlb_sn_tb_mem."""
    if len(faults) > FAULT_SLOTS:
        raise ValueError(f"more than {FAULT_SLOTS} faults")
    fields = dict(fault_enable=0, fault_kind=0, fault_region=0, fault_addr=0, fault_bit=0,
                  fault_agg_addr=0, fault_agg_bit=0, fault_value=0)
    for slot, fault in enumerate(faults):
        fields["fault_enable"] |= 1 << slot
        fields["fault_kind"] |= fault.kind << (FIELD_KIND * slot)
        fields["fault_region"] |= fault.region << (FIELD_REGION * slot)
        fields["fault_addr"] |= fault.addr << (FIELD_ADDR * slot)
        fields["fault_bit"] |= fault.bit << (FIELD_BIT * slot)
        fields["fault_agg_addr"] |= fault.agg_addr << (FIELD_ADDR * slot)
        fields["fault_agg_bit"] |= fault.agg_bit << (FIELD_BIT * slot)
        fields["fault_value"] |= fault.value << (FIELD_VALUE * slot)
    return fields


# =============================================================================
# Repair stages
# =============================================================================

@dataclass(frozen=True)
class RepairStage:
    """Enable and address of every spare row, enable and index of every spare column."""
    rows: tuple = ()
    cols: tuple = ()

    @staticmethod
    def empty(spare_rows, spare_cols):
        return RepairStage(((0, 0),) * spare_rows, ((0, 0),) * spare_cols)

    @staticmethod
    def from_repair(repair, spare_rows, spare_cols):
        rows = [(1, a) for a in repair.rows] + [(0, 0)] * (spare_rows - len(repair.rows))
        cols = [(1, c) for c in repair.cols] + [(0, 0)] * (spare_cols - len(repair.cols))
        return RepairStage(tuple(rows), tuple(cols))


def repair_rows_word(stage):
    word = 0
    for r, (enable, addr) in enumerate(stage.rows):
        word |= (enable << (16 * r + 15)) | (addr << (16 * r))
    return word


def repair_cols_word(stage):
    word = 0
    for c, (enable, index) in enumerate(stage.cols):
        word |= (enable << (8 * c + 7)) | (index << (8 * c))
    return word


def column_index_width(data_width):
    """CW = clog2(DW), the index bits a column entry holds."""
    return max(1, (data_width - 1).bit_length())


def cols_mask(data_width, spare_cols):
    """REPAIR_COLS bits that a taken write keeps; index bits at and above CW read zero."""
    index_mask = (1 << column_index_width(data_width)) - 1
    mask = 0
    for c in range(spare_cols):
        mask |= (1 << (8 * c + 7)) | (index_mask << (8 * c))
    return mask


def stage_from_words(rows_word, cols_word, addr_width, data_width, spare_rows, spare_cols):
    """Stage that REPAIR_ROWS and REPAIR_COLS words describe."""
    index_mask = (1 << column_index_width(data_width)) - 1
    rows = tuple(((rows_word >> (16 * r + 15)) & 1, (rows_word >> (16 * r)) & ((1 << addr_width) - 1))
                 for r in range(spare_rows))
    cols = tuple(((cols_word >> (8 * c + 7)) & 1, (cols_word >> (8 * c)) & index_mask) for c in range(spare_cols))
    return RepairStage(rows, cols)


def chain_length(num_mems, addr_width, data_width, spare_rows, spare_cols):
    return num_mems * (spare_rows * (addr_width + 1) + spare_cols * (column_index_width(data_width) + 1))


def chain_bits(stages, addr_width, data_width):
    """Chain contents from bit 0, the bit that repair_so shows."""
    index_width = column_index_width(data_width)
    bits = []
    for stage in stages:
        for enable, addr in stage.rows:
            bits += [(addr >> k) & 1 for k in range(addr_width)] + [enable]
        for enable, index in stage.cols:
            bits += [(index >> k) & 1 for k in range(index_width)] + [enable]
    return bits


def stages_from_chain(bits, addr_width, data_width, spare_rows, spare_cols):
    index_width = column_index_width(data_width)
    stages = []
    position = 0

    def take(width):
        nonlocal position
        value = sum(bits[position + k] << k for k in range(width))
        enable = bits[position + width]
        position += width + 1
        return enable, value

    while position < len(bits):
        rows = tuple(take(addr_width) for _ in range(spare_rows))
        cols = tuple(take(index_width) for _ in range(spare_cols))
        stages.append(RepairStage(rows, cols))
    return stages


# =============================================================================
# Behavioural memory
# =============================================================================

class MemoryModel:
    """The bare array, the spares' own cells, the active repair and the faults."""

    def __init__(self, addr_width, data_width, spare_rows, spare_cols, faults=(), array=None, row_cells=None,
                 col_cells=None, rng=None):
        self.addr_width = addr_width
        self.data_width = data_width
        self.spare_rows = spare_rows
        self.spare_cols = spare_cols
        self.words = 1 << addr_width
        rng = rng or random.Random(0)
        self.array = list(array) if array is not None else [rng.getrandbits(data_width) for _ in range(self.words)]
        self.row_cells = (list(row_cells) if row_cells is not None
                          else [rng.getrandbits(data_width) for _ in range(max(spare_rows, 1))])
        self.col_cells = (list(col_cells) if col_cells is not None
                          else [rng.getrandbits(self.words) for _ in range(max(spare_cols, 1))])
        self.faults = faults
        self.stage = RepairStage.empty(spare_rows, spare_cols)

    @property
    def faults(self):
        return self._faults

    @faults.setter
    def faults(self, faults):
        # Stuck and transition faults by storage word, for the word-wide accesses
        self._faults = list(faults)
        self._stuck = {}
        self._blocks = {}
        seen = set()
        for fault in self._faults:
            word = fault.cell[:2]
            if fault.kind == STUCK and fault.cell not in seen:
                seen.add(fault.cell)
                self._stuck.setdefault(word, []).append((fault.bit, fault.value & 1))
            elif fault.kind == TRANSITION:
                self._blocks.setdefault(word, []).append((fault.bit, fault.value & 1))
        self._couplings = [f for f in self._faults if f.kind in (COUPLING_INVERT, COUPLING_FORCE)]

    def copy(self):
        other = MemoryModel(self.addr_width, self.data_width, self.spare_rows, self.spare_cols, self.faults,
                            self.array, self.row_cells, self.col_cells)
        other.stage = self.stage
        return other

    # Repair mapping, the lowest spare wins when two match
    def row_hit(self, addr):
        for r, (enable, row_addr) in enumerate(self.stage.rows):
            if enable and row_addr == addr:
                return r
        return None

    def col_hit(self, bit):
        for c, (enable, index) in enumerate(self.stage.cols):
            if enable and index == bit:
                return c
        return None

    # Cells
    def _get(self, cell):
        region, index, bit = cell
        if region == ARRAY:
            return (self.array[index] >> bit) & 1
        if region == ROW:
            return (self.row_cells[index] >> bit) & 1
        return (self.col_cells[bit] >> index) & 1

    def _set(self, cell, value):
        region, index, bit = cell
        if region == ARRAY:
            self.array[index] = (self.array[index] & ~(1 << bit)) | (value << bit)
        elif region == ROW:
            self.row_cells[index] = (self.row_cells[index] & ~(1 << bit)) | (value << bit)
        else:
            self.col_cells[bit] = (self.col_cells[bit] & ~(1 << index)) | (value << index)

    def _read_cell(self, cell):
        for fault in self.faults:
            if fault.kind == STUCK and fault.cell == cell:
                return fault.value & 1
        return self._get(cell)

    def _blocked(self, cell, value):
        return any(f.kind == TRANSITION and f.cell == cell and (f.value & 1) == value for f in self.faults)

    # Decoder, the first matching fault wins
    def _decode(self, addr):
        for fault in self.faults:
            if fault.addr == addr and fault.kind == DECODER_INSTEAD:
                return [fault.agg_addr], 0
            if fault.addr == addr and fault.kind == DECODER_ALSO:
                return [addr, fault.agg_addr], fault.value & 1
        return [addr], 0

    def _locate(self, addr, bit, row, word):
        column = self.col_hit(bit)
        if column is not None:
            return (COLUMN, addr, column)
        if row is not None:
            return (ROW, row, bit)
        return (ARRAY, word, bit)

    def _targets(self, addr):
        row = self.row_hit(addr)
        if row is not None:
            return row, [None], 0
        words, wired_or = self._decode(addr)
        return None, words, wired_or

    # Word-wide accesses
    def _columns(self):
        columns = {}
        for c, (enable, index) in enumerate(self.stage.cols):
            if enable and index < self.data_width and index not in columns:
                columns[index] = c
        return columns

    def _storage(self, row, word):
        return (ROW, row) if row is not None else (ARRAY, word)

    def _get_word(self, region, index):
        return self.row_cells[index] if region == ROW else self.array[index]

    def _set_word(self, region, index, value):
        if region == ROW:
            self.row_cells[index] = value
        else:
            self.array[index] = value

    def write(self, addr, data):
        row, words, _ = self._targets(addr)
        columns = self._columns()
        column_mask = sum(1 << bit for bit in columns)
        transitions = []
        for word in words:
            region, index = self._storage(row, word)
            old = self._get_word(region, index)
            new = (old & column_mask) | (data & ~column_mask & ((1 << self.data_width) - 1))
            for bit, value in self._blocks.get((region, index), ()):
                if (old ^ new) >> bit & 1 and (new >> bit & 1) == value:
                    new ^= 1 << bit
            self._set_word(region, index, new)
            if region == ARRAY:
                transitions.append((word, old ^ new, new))
            for bit, column in columns.items():
                cell = (COLUMN, addr, column)
                old_bit = self._get(cell)
                new_bit = (data >> bit) & 1
                if new_bit != old_bit and self._blocked(cell, new_bit):
                    new_bit = old_bit
                self._set(cell, new_bit)

        # Coupling after the whole word, no cascade
        for fault in self._couplings:
            for word, changed, new in transitions:
                if word == fault.agg_addr and changed >> fault.agg_bit & 1 \
                        and (new >> fault.agg_bit & 1) == (fault.value >> 1) & 1:
                    if fault.kind == COUPLING_INVERT:
                        self._set(fault.cell, self._get(fault.cell) ^ 1)
                    else:
                        self._set(fault.cell, fault.value & 1)

    def read(self, addr):
        row, words, wired_or = self._targets(addr)
        columns = self._columns()
        values = []
        for word in words:
            region, index = self._storage(row, word)
            value = self._get_word(region, index)
            for bit, stuck in self._stuck.get((region, index), ()):
                value = (value & ~(1 << bit)) | (stuck << bit)
            for bit, column in columns.items():
                value = (value & ~(1 << bit)) | (self._read_cell((COLUMN, addr, column)) << bit)
            values.append(value)
        if len(values) == 1:
            return values[0]
        return values[0] | values[1] if wired_or else values[0] & values[1]

    # Bit by bit, the plain statement of the rules that the word-wide
    # accesses above must match
    def write_bits(self, addr, data):
        row, words, _ = self._targets(addr)
        transitions = []
        for word in words:
            for bit in range(self.data_width):
                cell = self._locate(addr, bit, row, word)
                old = self._get(cell)
                new = (data >> bit) & 1
                if new != old and self._blocked(cell, new):
                    new = old
                self._set(cell, new)
                if cell[0] == ARRAY and new != old:
                    transitions.append((cell, new))

        # Coupling after the whole word, no cascade
        for fault in self.faults:
            if fault.kind not in (COUPLING_INVERT, COUPLING_FORCE):
                continue
            for cell, new in transitions:
                if cell == fault.aggressor and new == (fault.value >> 1) & 1:
                    if fault.kind == COUPLING_INVERT:
                        self._set(fault.cell, self._get(fault.cell) ^ 1)
                    else:
                        self._set(fault.cell, fault.value & 1)

    def read_bits(self, addr):
        row, words, wired_or = self._targets(addr)
        result = 0
        for bit in range(self.data_width):
            values = [self._read_cell(self._locate(addr, bit, row, word)) for word in words]
            value = max(values) if wired_or else min(values)
            result |= value << bit
        return result


# =============================================================================
# Passes and runs
# =============================================================================

@dataclass(frozen=True)
class Fail:
    index: int  # operation number within the pass
    addr: int
    bits: int


@dataclass
class PassResult:
    requests: list = field(default_factory=list)
    fails: list = field(default_factory=list)
    complete: bool = True


def run_pass(memory, elements, background, limit=None):
    """Runs one pass on the memory, at most limit requests."""
    result = PassResult()
    for index, op in enumerate(operations(elements, memory.addr_width, memory.data_width, background)):
        if limit is not None and index >= limit:
            result.complete = False
            break
        result.requests.append(op)
        if op.write:
            memory.write(op.addr, op.data)
        else:
            seen = memory.read(op.addr)
            if seen != op.data:
                result.fails.append(Fail(index, op.addr, seen ^ op.data))
    return result


def failing_cells(fails):
    return {(fail.addr, bit) for fail in fails for bit in range(fail.bits.bit_length()) if fail.bits >> bit & 1}


@dataclass
class RunResult:
    codes: list
    fail_counts: list
    first: tuple  # (mem, addr, bits) or None
    test_passes: list
    verify_passes: list
    repairs: list  # Repair, or None
    stages: list  # active stage of every memory after the run
    staging: list  # staging stage of every memory after the run
    aborted: bool
    passed: bool
    failed: bool

    def requests(self, mem):
        test = self.test_passes[mem]
        verify = self.verify_passes[mem]
        return (test.requests if test else []) + (verify.requests if verify else [])


def simulate_run(memories, select, background, repair_en, elements, limits=None, staging=None):
    """One BIST run over the memories, each a MemoryModel with its active stage set.

    staging gives the staging stage of every memory before the run, by
    default equal to its active stage. limits gives, per memory, how many
    requests the engine issued before an abort. A memory that did not get
    every request of its passes is NOT_RUN.
    """
    num_mems = len(memories)
    staging = list(staging) if staging is not None else [m.stage for m in memories]
    codes = [NOT_RUN] * num_mems
    counts = [0] * num_mems
    test_passes = [None] * num_mems
    verify_passes = [None] * num_mems
    repairs = [None] * num_mems
    first = None
    aborted = False
    for mem, memory in enumerate(memories):
        if not select >> mem & 1:
            continue
        budget = None if limits is None else limits[mem]
        if aborted:
            if budget:
                raise ValueError(f"memory {mem} has requests after the abort point")
            continue
        if budget == 0:
            # stopped before its first request, its stages untouched
            aborted = True
            continue
        empty = RepairStage.empty(memory.spare_rows, memory.spare_cols)
        if repair_en:
            memory.stage = empty

        # Test pass on the bare array
        test = run_pass(memory, elements, background, budget)
        test_passes[mem] = test
        counts[mem] = min(len(test.fails), FAIL_COUNT_MAX)
        if first is None and test.fails:
            first = (mem, test.fails[0].addr, test.fails[0].bits)
        if not test.complete:
            aborted = True
        elif not test.fails:
            codes[mem] = GOOD
            if repair_en:
                staging[mem] = empty
        elif not repair_en:
            codes[mem] = FAIL
        else:
            repairs[mem] = repair_reference(failing_cells(test.fails), memory.spare_rows, memory.spare_cols)
            if repairs[mem] is None:
                codes[mem] = UNREPAIRABLE
        if aborted or codes[mem] != NOT_RUN:
            if repair_en and codes[mem] != GOOD:
                memory.stage = staging[mem]
            continue

        # Verify pass with the repair in the active stage
        memory.stage = RepairStage.from_repair(repairs[mem], memory.spare_rows, memory.spare_cols)
        if budget is not None:
            budget -= len(test.requests)
        verify = run_pass(memory, elements, background, budget)
        verify_passes[mem] = verify
        if not verify.complete:
            aborted = True
            memory.stage = staging[mem]
        elif verify.fails:
            codes[mem] = FAIL_AFTER_REPAIR
            memory.stage = staging[mem]
        else:
            codes[mem] = REPAIRED
            staging[mem] = memory.stage

    if limits is not None:
        for mem in range(num_mems):
            issued = len(test_passes[mem].requests if test_passes[mem] else [])
            issued += len(verify_passes[mem].requests if verify_passes[mem] else [])
            if issued != limits[mem]:
                raise ValueError(f"memory {mem}: {limits[mem]} requests seen, the program has only {issued}")
    selected = [m for m in range(num_mems) if select >> m & 1]
    passed = not aborted and all(codes[m] in (GOOD, REPAIRED) for m in selected)
    return RunResult(codes=codes, fail_counts=counts, first=first, test_passes=test_passes,
                     verify_passes=verify_passes, repairs=repairs, stages=[m.stage for m in memories],
                     staging=staging, aborted=aborted, passed=passed, failed=not aborted and not passed)


# =============================================================================
# Register images of a run
# =============================================================================

def mbist_ctrl_word(select, background=SOLID, repair_en=False):
    return (select << CTRL_SELECT_LSB) | (background << CTRL_BACKGROUND_LSB) | (CTRL_REPAIR_EN if repair_en else 0)


def mbist_result_word(codes):
    return sum(code << (4 * mem) for mem, code in enumerate(codes))


def first_fail_words(first):
    """MBIST_FIRST, MBIST_FIRST_BITS0 and MBIST_FIRST_BITS1."""
    if first is None:
        return 0, 0, 0
    mem, addr, bits = first
    return 1 | (mem << 1) | (addr << 4), bits & 0xFFFFFFFF, (bits >> 32) & 0xFFFFFFFF


def fails_words(counts):
    """MBIST_FAILS0 and MBIST_FAILS1."""
    padded = [min(c, FAIL_COUNT_MAX) for c in counts] + [0] * (MAX_MEMS - len(counts))
    return padded[0] | (padded[1] << 16), padded[2] | (padded[3] << 16)


# =============================================================================
# Repair reference
# =============================================================================

@dataclass(frozen=True)
class Repair:
    rows: tuple  # spare row addresses, ascending
    cols: tuple  # spare column bit indices, ascending

    @property
    def key(self):
        """Datasheet order: fewest spares, more rows, lowest rows, lowest columns."""
        return (len(self.rows) + len(self.cols), -len(self.rows), self.rows, self.cols)

    def covers(self, cells):
        return all(addr in self.rows or bit in self.cols for addr, bit in cells)


def repair_reference(cells, spare_rows, spare_cols):
    """Best covering set of spare rows and columns, or None.

    Every row set is tried, and for each the columns left uncovered are
    the only column set worth taking. Two facts cut the row sets without
    losing the best one. A bit failing at more addresses than there are
    spare rows is uncovered by every row set, so it is in every cover's
    columns. A row whose failing bits all lie in those columns adds a spare
    and covers nothing new, so the best cover never holds one.
    """
    cells = set(cells)
    if not cells:
        return Repair((), ())
    masks = {}
    for addr, bit in cells:
        masks[addr] = masks.get(addr, 0) | (1 << bit)
    width = max(bit for _, bit in cells) + 1
    counts = [sum(1 for mask in masks.values() if mask >> bit & 1) for bit in range(width)]

    must_cols = sum(1 << bit for bit in range(width) if counts[bit] > spare_rows)
    if bin(must_cols).count("1") > spare_cols:
        return None
    candidates = sorted(addr for addr, mask in masks.items() if mask & ~must_cols)

    best = None
    for size in range(min(spare_rows, len(candidates)) + 1):
        for rows in combinations(candidates, size):
            left = list(counts)
            for addr in rows:
                mask = masks[addr]
                for bit in range(width):
                    left[bit] -= mask >> bit & 1
            cols = tuple(bit for bit in range(width) if left[bit] > 0)
            if len(cols) > spare_cols:
                continue
            repair = Repair(tuple(rows), cols)
            if best is None or repair.key < best.key:
                best = repair
    return best


def brute_force_repair(cells, spare_rows, spare_cols, addr_width, data_width):
    """Every allocation of every address and bit, for small geometries only."""
    best = None
    for row_count in range(spare_rows + 1):
        for rows in combinations(range(1 << addr_width), row_count):
            for col_count in range(spare_cols + 1):
                for cols in combinations(range(data_width), col_count):
                    repair = Repair(rows, cols)
                    if repair.covers(cells) and (best is None or repair.key < best.key):
                        best = repair
    return best


# =============================================================================
# Random fault maps
# =============================================================================

def random_fault_map(rng, addr_width, data_width, spare_rows, spare_cols, max_faults=FAULT_SLOTS):
    """Stuck-at faults shaped around the spare counts: rows, columns and scatter."""
    words = 1 << addr_width
    cells = set()
    shape = rng.randrange(5)
    lines = spare_rows + spare_cols + rng.randrange(0, 2)
    if shape == 0:
        # scattered cells
        for _ in range(rng.randrange(1, spare_rows + spare_cols + 3)):
            cells.add((rng.randrange(words), rng.randrange(data_width)))
    else:
        # full-ish rows and columns, plus a few strays
        for _ in range(lines):
            if rng.random() < 0.5:
                addr = rng.randrange(words)
                for _ in range(rng.randrange(1, spare_cols + 3)):
                    cells.add((addr, rng.randrange(data_width)))
            else:
                bit = rng.randrange(data_width)
                for _ in range(rng.randrange(1, spare_rows + 3)):
                    cells.add((rng.randrange(words), bit))
        for _ in range(rng.randrange(0, 2)):
            cells.add((rng.randrange(words), rng.randrange(data_width)))
    cells = sorted(cells)
    rng.shuffle(cells)
    cells = cells[:max_faults]
    return [stuck_at(addr, bit, rng.randrange(2)) for addr, bit in sorted(cells)]
