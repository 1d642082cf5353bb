# ============================================================================
# march_gen.py : March operation generator and faulty memory model
# ============================================================================

from dataclasses import dataclass, field

ELEMENT_BITS = 16
NUM_ELEMENTS = 8
FAIL_COUNT_MAX = 0xFFFF

# result codes
NOT_RUN = 0
GOOD = 1
FAIL = 2
REPAIRED = 3
UNREPAIRABLE = 4
FAIL_AFTER_REPAIR = 5

# backgrounds
SOLID = 0
CHECKERBOARD = 1
ROW_STRIPE = 2
COLUMN_STRIPE = 3

# operation names: (write, inverse)
R0 = (False, False)
R1 = (False, True)
W0 = (True, False)
W1 = (True, True)

# MARCH0 to MARCH3 after reset
MARCH_C_MINUS_REGISTERS = [0x200C1002, 0xA00C2009, 0x1000A009, 0x00000000]


@dataclass(frozen=True)
class Op:
    mem: int
    write: bool
    addr: int
    data: int


@dataclass
class MemoryResult:
    test_ops: list = field(default_factory=list)
    verify_ops: list = field(default_factory=list)
    test_fails: list = field(default_factory=list)
    verify_fails: list = field(default_factory=list)
    loaded: bool = False
    code: int = NOT_RUN


# ----------------------------------------------------------------------------
# Program encoding
# ----------------------------------------------------------------------------
def encode_element(down, ops):
    """One 16-bit element: DOWN, COUNT and the operations, first in bits 1:0."""
    word = (int(down) << 15) | (len(ops) << 12)
    for k, (write, inverse) in enumerate(ops):
        word |= ((int(write) << 1) | int(inverse)) << (2 * k)
    return word


def encode_program(elements):
    """Element list of (down, ops) into the 128-bit program."""
    value = 0
    for e, (down, ops) in enumerate(elements):
        value |= encode_element(down, ops) << (ELEMENT_BITS * e)
    return value


def registers_to_program(registers):
    value = 0
    for k, word in enumerate(registers):
        value |= word << (32 * k)
    return value


def decode_program(program):
    """The program ends at the first element whose count is zero."""
    elements = []
    for e in range(NUM_ELEMENTS):
        word = (program >> (ELEMENT_BITS * e)) & 0xFFFF
        count = (word >> 12) & 0x7
        if count == 0:
            break
        ops = []
        for k in range(count):
            code = (word >> (2 * k)) & 0x3
            ops.append((bool(code & 0x2), bool(code & 0x1)))
        elements.append((bool(word >> 15), ops))
    return elements


# ----------------------------------------------------------------------------
# Data backgrounds
# ----------------------------------------------------------------------------
def background_bit(code, addr, bit):
    if code == SOLID:
        return 0
    if code == CHECKERBOARD:
        return (addr % 2) ^ (bit % 2)
    if code == ROW_STRIPE:
        return addr % 2
    return bit % 2


def background_word(code, addr, width, inverse):
    word = 0
    for bit in range(width):
        word |= (background_bit(code, addr, bit) ^ int(inverse)) << bit
    return word


def pass_operations(mem, elements, addr_width, data_width, code):
    """Every operation of one pass, in issue order."""
    words = 1 << addr_width
    ops = []
    for down, element_ops in elements:
        addresses = range(words - 1, -1, -1) if down else range(words)
        for addr in addresses:
            for write, inverse in element_ops:
                data = background_word(code, addr, data_width, inverse)
                ops.append(Op(mem, write, addr, data))
    return ops


# ----------------------------------------------------------------------------
# Memory with faults
# ----------------------------------------------------------------------------
class FaultyMemory:
    """Word array starting from zero, with one stuck cell and one coupling."""

    def __init__(self, data_width):
        self.data_width = data_width
        self.cells = {}
        self.stuck = None
        self.couple = None

    def set_stuck(self, addr, bit, value):
        self.stuck = (addr, bit, value)

    def set_couple(self, aggressor, aggressor_bit, rise, victim, victim_bit, value):
        self.couple = (aggressor, aggressor_bit, rise, victim, victim_bit, value)

    def clear_faults(self):
        self.stuck = None
        self.couple = None

    def read(self, addr):
        word = self.cells.get(addr, 0)
        if self.stuck and self.stuck[0] == addr:
            bit, value = self.stuck[1], self.stuck[2]
            word = (word & ~(1 << bit)) | (value << bit)
        return word

    def write(self, addr, data):
        old = self.cells.get(addr, 0)
        self.cells[addr] = data
        if self.couple:
            aggressor, aggressor_bit, rise, victim, victim_bit, value = self.couple
            before = (old >> aggressor_bit) & 1
            after = (data >> aggressor_bit) & 1
            if addr == aggressor and before != after and after == int(rise):
                word = self.cells.get(victim, 0)
                self.cells[victim] = (word & ~(1 << victim_bit)) | (value << victim_bit)


def apply_pass(memory, ops):
    """Runs the operations and returns the failing reads as (index, addr, bits)."""
    fails = []
    for position, op in enumerate(ops):
        if op.write:
            memory.write(op.addr, op.data)
        else:
            bits = memory.read(op.addr) ^ op.data
            if bits:
                fails.append((position, op.addr, bits))
    return fails


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def run(memories, select, program, addr_width, data_width, code, repair_en,
        repairable, repair_fixes):
    """Results of a whole run. memories maps index to FaultyMemory.

    repairable(mem) is the analysis stand-in's answer, and repair_fixes(mem)
    tells whether the repair load removes the memory's faults.
    """
    elements = decode_program(program)
    results = {}
    for mem in sorted(memories):
        outcome = MemoryResult()
        results[mem] = outcome
        if not (select >> mem) & 1:
            continue
        memory = memories[mem]
        outcome.test_ops = pass_operations(mem, elements, addr_width, data_width, code)
        outcome.test_fails = apply_pass(memory, outcome.test_ops)
        if not outcome.test_fails:
            outcome.code = GOOD
        elif not repair_en:
            outcome.code = FAIL
        elif not repairable(mem):
            outcome.code = UNREPAIRABLE
        else:
            outcome.loaded = True
            if repair_fixes(mem):
                memory.clear_faults()
            outcome.verify_ops = list(outcome.test_ops)
            outcome.verify_fails = apply_pass(memory, outcome.verify_ops)
            outcome.code = FAIL_AFTER_REPAIR if outcome.verify_fails else REPAIRED
    return results


def expected_stream(results):
    """Every memory operation of the run in order."""
    stream = []
    for mem in sorted(results):
        stream += results[mem].test_ops + results[mem].verify_ops
    return stream


def first_fail(results):
    for mem in sorted(results):
        if results[mem].test_fails:
            _, addr, bits = results[mem].test_fails[0]
            return (mem, addr, bits)
    return None


def fail_count(outcome):
    return min(len(outcome.test_fails), FAIL_COUNT_MAX)


# ----------------------------------------------------------------------------
# Repair stages
# ----------------------------------------------------------------------------
# Strobes that the engine gives memory mem, each a one-cycle copy:
# clear empties the active stage, load fills it with the found repair,
# commit copies active into staging and restore copies staging into active.
CLEAR = "clear"
LOAD = "load"
COMMIT = "commit"
RESTORE = "restore"
STROBES = [CLEAR, LOAD, COMMIT, RESTORE]

BARE = "bare"


def staged_token(mem):
    """The staging stage that memory mem had when the run started."""
    return ("staged", mem)


def active_token(mem):
    """The active stage that memory mem had when the run started."""
    return ("active", mem)


def found_token(mem):
    """The repair that the analysis found for memory mem."""
    return ("found", mem)


class StageTracker:
    """Symbolic stages of every memory, moved by the strobes as they are seen."""

    def __init__(self, num_mems):
        self.staging = {m: staged_token(m) for m in range(num_mems)}
        self.active = {m: active_token(m) for m in range(num_mems)}

    def strobe(self, kind, mem):
        if kind == CLEAR:
            self.active[mem] = BARE
        elif kind == LOAD:
            self.active[mem] = found_token(mem)
        elif kind == COMMIT:
            self.staging[mem] = self.active[mem]
        else:
            self.active[mem] = self.staging[mem]


def stage_sequence(code, aborted_after_load=False):
    """Strobes of one tested memory with REPAIR_EN. A memory stopped by ABORT
    reads NOT_RUN and gets a restore, after the load if one was given."""
    if code == GOOD:
        return [CLEAR, COMMIT]
    if code == REPAIRED:
        return [CLEAR, LOAD, COMMIT]
    if code == UNREPAIRABLE:
        return [CLEAR, RESTORE]
    if code == FAIL_AFTER_REPAIR:
        return [CLEAR, LOAD, RESTORE]
    return [CLEAR, LOAD, RESTORE] if aborted_after_load else [CLEAR, RESTORE]


def stages_after(mem, code, tested, repair_en):
    """(staging, active) that a run leaves in memory mem: a REPAIRED memory
    keeps the found repair in both stages, a GOOD one has both clear, every
    other tested memory goes back to its staging stage, and a memory that
    was not tested, or a run without REPAIR_EN, leaves both untouched."""
    if not repair_en or not tested:
        return staged_token(mem), active_token(mem)
    if code == REPAIRED:
        return found_token(mem), found_token(mem)
    if code == GOOD:
        return BARE, BARE
    return staged_token(mem), staged_token(mem)
