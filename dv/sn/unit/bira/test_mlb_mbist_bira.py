# ============================================================================
# test_mlb_mbist_bira.py : redundancy analysis and repair register tests
# ============================================================================

import os
import random
from itertools import product

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import bira_ref as ref

ADDR_WIDTH = int(os.environ.get("MLB_ADDR_WIDTH", "10"))
DATA_WIDTH = int(os.environ.get("MLB_DATA_WIDTH", "32"))
REPAIR_MEMS = int(os.environ.get("MLB_REPAIR_MEMS", "2"))
RANDOM_MAPS = int(os.environ.get("MLB_RANDOM_MAPS", "300"))

CLK_PERIOD_PS = 3124
MAX_SPARES = 2
SETTINGS = [(rows, cols) for rows in range(MAX_SPARES + 1) for cols in range(MAX_SPARES + 1)]
ALL_DONE = (1 << len(SETTINGS)) - 1
WORDS = 1 << ADDR_WIDTH
LAST_ADDR = WORDS - 1
LAST_BIT = DATA_WIDTH - 1
ADDR_MASK = WORDS - 1
INDEX_MASK = (1 << ref.BIT_INDEX_WIDTH) - 1
REG_MASK = (1 << 32) - 1
INDEX_COUNT = 8

# stored width of a spare column's bit index, clog2(DW)
COLUMN_INDEX_WIDTH = (DATA_WIDTH - 1).bit_length()
COLUMN_INDEX_MASK = (1 << COLUMN_INDEX_WIDTH) - 1

# cycles from pass_end to done, above the search of any build
DONE_LIMIT = 100


def bit_list(bits):
    return [position for position in range(DATA_WIDTH) if (bits >> position) & 1]


def map_text(fault_map):
    return "{" + ", ".join(f"{addr:#x}: {bits:#x}" for addr, bits in sorted(fault_map.items())) + "}"


# ----------------------------------------------------------------------------
# Fault maps and records
# ----------------------------------------------------------------------------
def add_cell(fault_map, addr, bit):
    fault_map[addr] = fault_map.get(addr, 0) | (1 << bit)


def pick_addr(rng):
    return rng.choice([0, LAST_ADDR, rng.randrange(WORDS), rng.randrange(WORDS)])


def pick_bit(rng):
    return rng.choice([0, LAST_BIT, rng.randrange(DATA_WIDTH), rng.randrange(DATA_WIDTH)])


def random_map(rng):
    """Sparse cells, a covered set near the spares' limit, a small dense
    window, or whole-word and whole-column faults."""
    fault_map = {}
    style = rng.randrange(4)
    if style == 0:
        for _ in range(rng.randint(0, 10)):
            add_cell(fault_map, pick_addr(rng), pick_bit(rng))
    elif style == 1:
        rows = [pick_addr(rng) for _ in range(rng.randint(0, MAX_SPARES))]
        cols = [pick_bit(rng) for _ in range(rng.randint(0, MAX_SPARES))]
        for addr in rows:
            for _ in range(rng.choice([1, 2, 3, DATA_WIDTH])):
                add_cell(fault_map, addr, rng.randrange(DATA_WIDTH))
        for bit in cols:
            for _ in range(rng.choice([1, 2, 3, 6])):
                add_cell(fault_map, pick_addr(rng), bit)
        for _ in range(rng.choice([0, 0, 1, 2])):
            add_cell(fault_map, pick_addr(rng), pick_bit(rng))
    elif style == 2:
        addrs = rng.sample(range(WORDS), 4)
        bits = rng.sample(range(DATA_WIDTH), 4)
        for addr, bit in product(addrs, bits):
            if rng.random() < 0.35:
                add_cell(fault_map, addr, bit)
    else:
        if rng.random() < 0.7:
            fault_map[pick_addr(rng)] = rng.getrandbits(DATA_WIDTH) | 1
        bit = pick_bit(rng)
        for _ in range(rng.randint(1, 5)):
            add_cell(fault_map, pick_addr(rng), bit)
        for _ in range(rng.randint(0, 3)):
            add_cell(fault_map, pick_addr(rng), pick_bit(rng))
    return fault_map


def make_records(fault_map, rng):
    """Reads that together show every failing bit, in random order, some of
    them repeated as a March test repeats reads."""
    records = []
    for addr, bits in fault_map.items():
        reads = [0] * rng.randint(1, 3)
        for position in bit_list(bits):
            reads[rng.randrange(len(reads))] |= 1 << position
            if rng.random() < 0.2:
                reads[rng.randrange(len(reads))] |= 1 << position
        records += [(addr, read) for read in reads if read]
    rng.shuffle(records)
    for _ in range(rng.randint(0, 3)):
        if records:
            records.insert(rng.randrange(len(records) + 1), rng.choice(records))
    return records


def address_order(fault_map):
    return [(addr, fault_map[addr]) for addr in sorted(fault_map)]


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.models = [ref.RepairModel(REPAIR_MEMS, ADDR_WIDTH, DATA_WIDTH, rows, cols) for rows, cols in SETTINGS]
        self.allocations = [self.zero_allocation(setting) for setting in range(len(SETTINGS))]
        self.passes = 0
        self.longest = 0

    @staticmethod
    def zero_allocation(setting):
        rows, cols = SETTINGS[setting]
        return [(0, 0)] * rows, [(0, 0)] * cols

    async def start(self):
        self.dut.rst_n.value = 0
        self.idle()
        cocotb.start_soon(Clock(self.dut.clk, CLK_PERIOD_PS, unit="ps").start(start_high=False))
        await self.reset()

    def idle(self):
        dut = self.dut
        for name in ["pass_start", "pass_end", "fail_valid", "clear", "load", "commit", "restore",
                     "write", "apply", "bist_active", "repair_shift", "repair_si"]:
            getattr(dut, name).value = 0
        dut.mem.value = 0
        dut.fail_addr.value = 0
        dut.fail_bits.value = 0
        dut.index.value = 0
        dut.wdata.value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.idle()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for model in self.models:
            model.reset()
        self.allocations = [self.zero_allocation(setting) for setting in range(len(SETTINGS))]

    # ------------------------------------------------------------------------
    # Analysis
    # ------------------------------------------------------------------------
    async def run_pass(self, fault_map, records, gap=0.0, rng=None, end_with_last=False, mem=0):
        """One test pass: pass_start, the records with idle cycles between
        them, pass_end, then the allocation of every setting is checked."""
        dut = self.dut
        await self.start_pass(mem)
        for position, (addr, bits) in enumerate(records):
            while rng is not None and rng.random() < gap:
                dut.fail_valid.value = 0
                await FallingEdge(dut.clk)
            dut.fail_valid.value = 1
            dut.fail_addr.value = addr
            dut.fail_bits.value = bits
            if end_with_last and position == len(records) - 1:
                dut.pass_end.value = 1
            await FallingEdge(dut.clk)
        dut.fail_valid.value = 0
        if not (end_with_last and records):
            dut.pass_end.value = 1
            await FallingEdge(dut.clk)
        dut.pass_end.value = 0
        await self.wait_done(fault_map)
        self.check_allocation(fault_map)

    async def start_pass(self, mem=0):
        dut = self.dut
        dut.pass_start.value = 1
        dut.mem.value = mem
        await FallingEdge(dut.clk)
        dut.pass_start.value = 0
        assert int(dut.done.value) == 0, "done stays high after pass_start"

    async def wait_done(self, fault_map):
        dut = self.dut
        for cycle in range(DONE_LIMIT):
            if int(dut.done.value) == ALL_DONE:
                self.longest = max(self.longest, cycle)
                return
            await FallingEdge(dut.clk)
        raise AssertionError(f"no done within {DONE_LIMIT} cycles of pass_end, map {map_text(fault_map)}, "
                             f"done {int(dut.done.value):#x}")

    def read_allocation(self, setting):
        dut = self.dut
        repairable = (int(dut.repairable.value) >> setting) & 1
        row_enable = int(dut.row_enable.value)
        row_addr = int(dut.row_addr.value)
        col_enable = int(dut.col_enable.value)
        col_index = int(dut.col_index.value)
        rows = []
        cols = []
        for slot in range(MAX_SPARES):
            port = setting * MAX_SPARES + slot
            rows.append(((row_enable >> port) & 1, (row_addr >> (port * ADDR_WIDTH)) & ADDR_MASK))
            cols.append(((col_enable >> port) & 1, (col_index >> (port * ref.BIT_INDEX_WIDTH)) & INDEX_MASK))
        return repairable, rows, cols

    def check_allocation(self, fault_map):
        self.passes += 1
        for setting, (spare_rows, spare_cols) in enumerate(SETTINGS):
            repair = ref.best_repair(fault_map, spare_rows, spare_cols)
            row_slots, col_slots = ref.allocation_slots(repair, spare_rows, spare_cols)
            expected = (
                int(repair is not None),
                row_slots + [(0, 0)] * (MAX_SPARES - spare_rows),
                col_slots + [(0, 0)] * (MAX_SPARES - spare_cols),
            )
            seen = self.read_allocation(setting)
            assert seen == expected, (
                f"spares {spare_rows}R{spare_cols}C, map {map_text(fault_map)}: "
                f"expected {expected}, seen {seen}"
            )
            self.allocations[setting] = (row_slots, col_slots)

    # ------------------------------------------------------------------------
    # Repair registers, one clk cycle with the given inputs
    # ------------------------------------------------------------------------
    async def cycle(self, shift=0, si=0, bist_active=0, index=0, write=0, wdata=0, apply=0, mem=0, clear=0,
                    load=0, commit=0, restore=0):
        dut = self.dut
        dut.repair_shift.value = shift
        dut.repair_si.value = si
        dut.bist_active.value = bist_active
        dut.index.value = index
        dut.write.value = write
        dut.wdata.value = wdata
        dut.apply.value = apply
        dut.mem.value = mem
        dut.clear.value = clear
        dut.load.value = load
        dut.commit.value = commit
        dut.restore.value = restore
        await FallingEdge(dut.clk)
        for setting, model in enumerate(self.models):
            model.step(shift=shift, si=si, bist_active=bist_active, index=index, write=write, wdata=wdata,
                       apply=apply, mem=mem, clear=clear, load=load, commit=commit, restore=restore,
                       alloc=self.allocations[setting])
        self.check_registers(index, wdata, shift)
        for name in ["repair_shift", "write", "apply", "clear", "load", "commit", "restore"]:
            getattr(dut, name).value = 0

    async def strobe(self, mem, name):
        """One engine strobe for memory mem while the BIST runs."""
        await self.cycle(mem=mem, bist_active=1, index=2 * mem, **{name: 1})

    def check_registers(self, index, wdata, shift):
        dut = self.dut
        rdata = int(dut.rdata.value)
        wdata_valid = int(dut.wdata_valid.value)
        shifting = int(dut.shifting.value)
        repair_so = int(dut.repair_so.value)
        ports = self.read_ports()
        for setting, model in enumerate(self.models):
            label = f"spares {model.spare_rows}R{model.spare_cols}C"
            seen = (rdata >> (setting * 32)) & REG_MASK
            assert seen == model.rdata(index), f"{label} rdata of index {index}: expected {model.rdata(index):#x}, seen {seen:#x}"
            assert (wdata_valid >> setting) & 1 == model.wdata_valid(index, wdata), (
                f"{label} wdata_valid of {wdata:#x} at index {index}"
            )
            assert (shifting >> setting) & 1 == shift, f"{label} shifting"
            assert (repair_so >> setting) & 1 == model.repair_so(), f"{label} repair_so"
            expected_ports = []
            for rows, cols in model.ports():
                expected_ports.append((rows + [(0, 0)] * (MAX_SPARES - len(rows)), cols + [(0, 0)] * (MAX_SPARES - len(cols))))
            assert ports[setting] == expected_ports, f"{label} repair ports: expected {expected_ports}, seen {ports[setting]}"

    def read_ports(self):
        dut = self.dut
        row_en = int(dut.mem_row_en.value)
        row_addr = int(dut.mem_row_addr.value)
        col_en = int(dut.mem_col_en.value)
        col_idx = int(dut.mem_col_idx.value)
        result = []
        for setting in range(len(SETTINGS)):
            memories = []
            for mem in range(REPAIR_MEMS):
                rows = []
                cols = []
                for slot in range(MAX_SPARES):
                    port = (setting * REPAIR_MEMS + mem) * MAX_SPARES + slot
                    rows.append(((row_en >> port) & 1, (row_addr >> (port * ADDR_WIDTH)) & ADDR_MASK))
                    cols.append(((col_en >> port) & 1, (col_idx >> (port * ref.BIT_INDEX_WIDTH)) & INDEX_MASK))
                memories.append((rows, cols))
            result.append(memories)
        return result


def random_register_word(rng, index):
    """A staging register word, often with valid fields and sometimes with
    column indices past the data width or bits outside every field."""
    if rng.random() < 0.2:
        return rng.getrandbits(32)
    word = 0
    if index & 1 == 0:
        for slot in range(2):
            word |= (rng.getrandbits(1) << (slot * ref.ROW_ENTRY_WIDTH + ref.ROW_ENABLE)) | (
                rng.randrange(WORDS) << (slot * ref.ROW_ENTRY_WIDTH))
    else:
        for slot in range(4):
            bit = rng.randrange(DATA_WIDTH) if rng.random() < 0.9 else rng.randrange(64)
            word |= (rng.getrandbits(1) << (slot * ref.COL_ENTRY_WIDTH + ref.COL_ENABLE)) | (
                bit << (slot * ref.COL_ENTRY_WIDTH))
    return word


# ----------------------------------------------------------------------------
# Analysis tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_must_repair_word(dut):
    """A word with more failing bits than spare columns takes a spare row."""
    bench = Bench(dut)
    await bench.start()
    addr = 5 % WORDS
    for bits in [0b111, 0b1011, (1 << DATA_WIDTH) - 1, 0b11]:
        fault_map = {addr: bits}
        await bench.run_pass(fault_map, [(addr, bits)])
        # with two spare rows and columns the row is the only choice past two bits
        repairable, rows, cols = bench.read_allocation(SETTINGS.index((2, 2)))
        if bin(bits).count("1") > 2:
            assert (repairable, rows, cols) == (1, [(1, addr), (0, 0)], [(0, 0), (0, 0)])
    # the bits of one word split over several reads add up
    fault_map = {addr: 0b10101}
    await bench.run_pass(fault_map, [(addr, 0b1), (addr, 0b100), (addr, 0b10000), (addr, 0b100)])
    assert bench.read_allocation(SETTINGS.index((1, 2)))[1][0] == (1, addr)
    assert bench.read_allocation(SETTINGS.index((0, 2)))[0] == 0


@cocotb.test()
async def test_must_repair_column(dut):
    """A bit position failing at more addresses than spare rows takes a
    spare column, also when the addresses arrive far apart."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11)
    bit = 3
    addrs = [1, 7 % WORDS, 9 % WORDS, LAST_ADDR]
    fault_map = {addr: 1 << bit for addr in addrs}
    await bench.run_pass(fault_map, [(addr, 1 << bit) for addr in addrs])
    assert bench.read_allocation(SETTINGS.index((2, 2))) == (1, [(0, 0), (0, 0)], [(1, bit), (0, 0)])
    assert bench.read_allocation(SETTINGS.index((2, 0)))[0] == 0
    # a column fault mixed with sparse cells and a word fault
    fault_map = {addr: 1 << bit for addr in addrs}
    add_cell(fault_map, 2, LAST_BIT)
    fault_map[4] = fault_map.get(4, 0) | 0b1110001
    await bench.run_pass(fault_map, make_records(fault_map, rng), gap=0.3, rng=rng)


@cocotb.test()
async def test_last_address_and_bit(dut):
    """Faults in the last word and the last bit, alone and together."""
    bench = Bench(dut)
    await bench.start()
    cases = [
        {LAST_ADDR: 1 << LAST_BIT},
        {LAST_ADDR: 1 << LAST_BIT, 0: 1},
        {LAST_ADDR: (1 << LAST_BIT) | 1, 0: 1 << LAST_BIT},
        {LAST_ADDR: (1 << LAST_BIT) | (1 << (LAST_BIT - 1)) | 1},
        {addr: 1 << LAST_BIT for addr in [0, 1, LAST_ADDR - 1, LAST_ADDR]},
        {LAST_ADDR: 1 << LAST_BIT, LAST_ADDR - 1: 1 << LAST_BIT, 0: 1, 1: 2},
    ]
    for fault_map in cases:
        await bench.run_pass(fault_map, address_order(fault_map))
    # the last map needs column LAST_BIT and rows 0 and 1
    assert bench.read_allocation(SETTINGS.index((1, 1)))[0] == 0
    assert bench.read_allocation(SETTINGS.index((2, 1))) == (1, [(1, 0), (1, 1)], [(1, LAST_BIT), (0, 0)])


@cocotb.test()
async def test_passes_repeat(dut):
    """The same map over several passes in different orders gives the same
    allocation, and nothing of a pass reaches the next one."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(23)
    fault_map = {3: 0b100, 9 % WORDS: 0b100, 12 % WORDS: 0b1, LAST_ADDR: 1 << LAST_BIT}
    first = None
    for _ in range(3):
        await bench.run_pass(fault_map, make_records(fault_map, rng), gap=0.2, rng=rng)
        seen = [bench.read_allocation(setting) for setting in range(len(SETTINGS))]
        assert first is None or seen == first
        first = seen
    for _ in range(20):
        fault_map = random_map(rng)
        await bench.run_pass(fault_map, make_records(fault_map, rng), mem=rng.randrange(REPAIR_MEMS))
    await bench.run_pass({}, [])
    assert int(dut.repairable.value) == ALL_DONE


@cocotb.test()
async def test_back_to_back_and_gaps(dut):
    """Records on every cycle, with idle cycles between, and with pass_end
    in the cycle of the last record."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(37)
    for trial in range(60):
        fault_map = random_map(rng)
        records = make_records(fault_map, rng)
        mode = trial % 3
        await bench.run_pass(fault_map, records, gap=0.0 if mode == 0 else 0.5, rng=rng, end_with_last=mode == 2)


@cocotb.test()
async def test_list_limit(dut):
    """Sparse cells that fill the fail list exactly, and one more."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(41)
    for _ in range(40):
        # two rows of two cells and two columns of two cells, no line shared
        addrs = rng.sample(range(WORDS), 6)
        bits = rng.sample(range(DATA_WIDTH), 6)
        fault_map = {}
        for addr in addrs[:2]:
            for bit in rng.sample(bits[2:], 2):
                add_cell(fault_map, addr, bit)
        for bit in bits[:2]:
            for addr in rng.sample(addrs[2:], 2):
                add_cell(fault_map, addr, bit)
        await bench.run_pass(fault_map, make_records(fault_map, rng), gap=0.2, rng=rng)
        extra = dict(fault_map)
        add_cell(extra, rng.randrange(WORDS), rng.randrange(DATA_WIDTH))
        await bench.run_pass(extra, make_records(extra, rng), gap=0.2, rng=rng)


@cocotb.test()
async def test_restart_and_reset(dut):
    """pass_start in mid-pass and in mid-search starts afresh, and a reset
    in mid-pass clears the analysis."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(53)
    for trial in range(12):
        junk = random_map(rng)
        await bench.start_pass()
        for addr, bits in make_records(junk, rng)[: rng.randint(0, 6)]:
            dut.fail_valid.value = 1
            dut.fail_addr.value = addr
            dut.fail_bits.value = bits
            await FallingEdge(dut.clk)
        dut.fail_valid.value = 0
        if trial % 3 == 1:
            dut.pass_end.value = 1
            await FallingEdge(dut.clk)
            dut.pass_end.value = 0
            for _ in range(rng.randint(0, 12)):
                await FallingEdge(dut.clk)
        if trial % 3 == 2:
            await bench.reset(cycles=1)
            assert int(dut.done.value) == 0 and int(dut.row_enable.value) == 0 and int(dut.col_enable.value) == 0
        fault_map = random_map(rng)
        await bench.run_pass(fault_map, make_records(fault_map, rng))


@cocotb.test()
async def test_random_maps(dut):
    """Random fault maps on a fixed seed against the exhaustive search."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(20419)
    for _ in range(RANDOM_MAPS):
        fault_map = random_map(rng)
        await bench.run_pass(fault_map, make_records(fault_map, rng), gap=rng.choice([0.0, 0.0, 0.3]), rng=rng,
                             end_with_last=rng.random() < 0.2)
    dut._log.info("%d passes, longest allocation %d cycles after pass_end", bench.passes, bench.longest)


@cocotb.test()
async def test_enumerated_windows(dut):
    """Every fault map inside a window of four words by three bits and of
    three words by four bits, the first and last word and bit included."""
    bench = Bench(dut)
    await bench.start()
    windows = [
        ([0, 6, 9, LAST_ADDR], [0, 4, LAST_BIT]),
        ([0, 5, LAST_ADDR], [0, 2, 5, LAST_BIT]),
    ]
    for addrs, bits in windows:
        cells = list(product(addrs, bits))
        for pattern in range(1 << len(cells)):
            fault_map = {}
            for position, (addr, bit) in enumerate(cells):
                if (pattern >> position) & 1:
                    add_cell(fault_map, addr, bit)
            await bench.run_pass(fault_map, address_order(fault_map))
    dut._log.info("%d passes, longest allocation %d cycles after pass_end", bench.passes, bench.longest)


# ----------------------------------------------------------------------------
# Repair register tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_repair_registers(dut):
    """Writes and reads of every staging register, the column index check,
    and the active stage untouched until APPLY."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(61)
    before = bench.read_ports()
    for _ in range(200):
        index = rng.randrange(INDEX_COUNT)
        await bench.cycle(index=index, write=1, wdata=random_register_word(rng, index))
        await bench.cycle(index=rng.randrange(INDEX_COUNT), wdata=random_register_word(rng, index))
    assert bench.read_ports() == before, "staging writes reached the repair ports"
    await bench.cycle(apply=1)
    await bench.cycle()
    await bench.reset(cycles=1)
    await bench.cycle()


@cocotb.test()
async def test_repair_chain(dut):
    """The chain order from repair_so, a full shift in and out, and no shift
    while the BIST is active."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(67)
    model = bench.models[SETTINGS.index((2, 2))]

    # one spare at a time, so the position of its bits shows the order
    for index in range(2 * REPAIR_MEMS):
        word = (1 << ref.ROW_ENABLE) | 1 if index % 2 == 0 else (1 << ref.COL_ENABLE) | 1
        await bench.cycle(index=index, write=1, wdata=word)
        ones = [position for position, bit in enumerate(model.chain()) if bit]
        per_mem = 2 * (ADDR_WIDTH + 1) + 2 * (COLUMN_INDEX_WIDTH + 1)
        base = (index // 2) * per_mem + (0 if index % 2 == 0 else 2 * (ADDR_WIDTH + 1))
        expected = [base, base + (ADDR_WIDTH if index % 2 == 0 else COLUMN_INDEX_WIDTH)]
        assert ones == expected, f"chain bits {ones}, expected {expected}"
        out = []
        for _ in range(model.chain_length()):
            out.append(int(dut.repair_so.value) >> SETTINGS.index((2, 2)) & 1)
            await bench.cycle(shift=1, si=0)
        assert [position for position, bit in enumerate(out) if bit] == expected

    longest = max(m.chain_length() for m in bench.models)
    for _ in range(3):
        for _ in range(longest + 3):
            await bench.cycle(shift=1, si=rng.getrandbits(1), bist_active=int(rng.random() < 0.2))
        for index in range(INDEX_COUNT):
            await bench.cycle(index=index)
    for _ in range(20):
        await bench.cycle(shift=1, si=1, bist_active=1)


# ----------------------------------------------------------------------------
# Stage outcomes of a BIST run, stated from the datasheet rules
# ----------------------------------------------------------------------------
def padded(slots):
    return list(slots) + [(0, 0)] * (MAX_SPARES - len(slots))


def rows_word(slots):
    word = 0
    for slot, (enable, addr) in enumerate(slots):
        word |= (enable << (slot * ref.ROW_ENTRY_WIDTH + ref.ROW_ENABLE)) | (addr << (slot * ref.ROW_ENTRY_WIDTH))
    return word


def cols_word(slots):
    word = 0
    for slot, (enable, bit) in enumerate(slots):
        word |= (enable << (slot * ref.COL_ENTRY_WIDTH + ref.COL_ENABLE)) | (bit << (slot * ref.COL_ENTRY_WIDTH))
    return word


def valid_repair_words(rng):
    """REPAIR_ROWS and REPAIR_COLS words that every setting takes."""
    rows = [(rng.getrandbits(1), rng.randrange(WORDS)) for _ in range(MAX_SPARES)]
    cols = [(rng.getrandbits(1), rng.randrange(DATA_WIDTH)) for _ in range(MAX_SPARES)]
    return rows_word(rows), cols_word(cols)


# Strobe sequence of every outcome after the clear at the test pass start,
# and whether the run keeps the found repair (True), clears both stages
# (None) or goes back to the staging stage it started with (False).
OUTCOMES = {
    "repaired": (["load", "commit"], True),
    "good": (["commit"], None),
    "unrepairable": (["restore"], False),
    "fail after repair": (["load", "restore"], False),
    "abort in the test pass": (["restore"], False),
    "abort as the repair is found": (["restore"], False),
    "abort in the verify pass": (["load", "restore"], False),
}


@cocotb.test()
async def test_repair_stage_outcomes(dut):
    """clear, load, commit and restore for every outcome of a memory's run:
    the test pass sees a bare array, the verify pass the found repair, and
    the run leaves the repair, both stages clear or the staging stage."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(71)
    names = list(OUTCOMES)
    for trial in range(4 * len(names)):
        name = names[trial % len(names)]
        strobes, keeps = OUTCOMES[name]
        mem = rng.randrange(REPAIR_MEMS)

        # a previous repair in staging, applied or not
        rows, cols = valid_repair_words(rng)
        await bench.cycle(index=2 * mem, write=1, wdata=rows)
        await bench.cycle(index=2 * mem + 1, write=1, wdata=cols)
        if rng.random() < 0.6:
            await bench.cycle(apply=1)
        await bench.cycle(index=2 * mem)
        previous = bench.read_ports()
        staged = []
        for setting, (spare_rows, spare_cols) in enumerate(SETTINGS):
            model = bench.models[setting]
            staged.append((model.rdata(2 * mem), model.rdata(2 * mem + 1),
                           (padded(model.staging[mem]["rows"]), padded(model.staging[mem]["cols"]))))

        # test pass on the bare array, with shifts ignored during the run
        await bench.strobe(mem, "clear")
        for setting in range(len(SETTINGS)):
            ports = bench.read_ports()[setting][mem]
            assert ports == ([(0, 0)] * MAX_SPARES, [(0, 0)] * MAX_SPARES), f"{name}: active stage not bare"
        await bench.cycle(shift=1, si=1, bist_active=1, index=2 * mem + 1)
        fault_map = random_map(rng)
        await bench.run_pass(fault_map, make_records(fault_map, rng), mem=mem)
        for step in strobes:
            await bench.strobe(mem, step)
            if step == "load":
                for setting in range(len(SETTINGS)):
                    row_slots, col_slots = bench.allocations[setting]
                    assert bench.read_ports()[setting][mem] == (padded(row_slots), padded(col_slots)), (
                        f"{name}: verify pass without the found repair")
            await bench.cycle(bist_active=1, index=2 * mem + rng.getrandbits(1))

        # what the run leaves in memory mem, and nothing in the others
        for setting, (spare_rows, spare_cols) in enumerate(SETTINGS):
            label = f"{name}, spares {spare_rows}R{spare_cols}C, memory {mem}"
            if keeps is True:
                row_slots, col_slots = bench.allocations[setting]
                ports = (padded(row_slots), padded(col_slots))
                words = (rows_word(row_slots), cols_word(col_slots))
            elif keeps is None:
                ports = ([(0, 0)] * MAX_SPARES, [(0, 0)] * MAX_SPARES)
                words = (0, 0)
            else:
                ports = staged[setting][2]
                words = staged[setting][:2]
            assert bench.read_ports()[setting][mem] == ports, f"{label}: active stage {bench.read_ports()[setting][mem]}"
            for kind in range(2):
                await bench.cycle(index=2 * mem + kind)
                seen = int(dut.rdata.value) >> (setting * 32) & REG_MASK
                assert seen == words[kind], f"{label}: staging register {kind} {seen:#x}, expected {words[kind]:#x}"
            for other in range(REPAIR_MEMS):
                if other != mem:
                    assert bench.read_ports()[setting][other] == previous[setting][other], (
                        f"{label}: memory {other} changed")


@cocotb.test()
async def test_repair_meets(dut):
    """An update in the cycle of a register write or a shift copies the
    staging stage as it was before the write or the shift."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(73)
    for trial in range(20):
        mem = rng.randrange(REPAIR_MEMS)
        kind = rng.getrandbits(1)
        first = valid_repair_words(rng)[kind]
        second = valid_repair_words(rng)[kind]
        await bench.cycle(index=2 * mem + kind, write=1, wdata=first)
        staged = [[(list(s["rows"]), list(s["cols"])) for s in model.staging] for model in bench.models]

        # write and update together
        await bench.cycle(index=2 * mem + kind, write=1, wdata=second, apply=1)
        for setting, memories in enumerate(staged):
            for m, (rows, cols) in enumerate(memories):
                assert bench.read_ports()[setting][m] == (padded(rows), padded(cols)), (
                    f"write and update: memory {m} took the written word")
        seen = int(dut.rdata.value) >> (SETTINGS.index((2, 2)) * 32) & REG_MASK
        assert seen == second, f"write and update: staging {seen:#x}, expected {second:#x}"

        # shift and update together
        staged = [[(list(s["rows"]), list(s["cols"])) for s in model.staging] for model in bench.models]
        await bench.cycle(shift=1, si=rng.getrandbits(1), apply=1, index=2 * mem)
        for setting, memories in enumerate(staged):
            for m, (rows, cols) in enumerate(memories):
                assert bench.read_ports()[setting][m] == (padded(rows), padded(cols)), (
                    f"shift and update: memory {m} took the shifted stage")


@cocotb.test()
async def test_column_index_width(dut):
    """Column indices are stored in clog2(DW) bits in the stages and the
    chain, the chain has the datasheet length, and an enabled index of DW or
    more is refused."""
    bench = Bench(dut)
    await bench.start()

    # chain length: a single one shifted in reaches repair_so after exactly
    # the chain length of each setting
    lengths = [REPAIR_MEMS * (rows * (ADDR_WIDTH + 1) + cols * (COLUMN_INDEX_WIDTH + 1)) for rows, cols in SETTINGS]
    if (ADDR_WIDTH, DATA_WIDTH, REPAIR_MEMS) == (10, 32, 2):
        assert lengths[SETTINGS.index((2, 2))] == 68
    longest = max(lengths)
    for _ in range(longest + 2):
        await bench.cycle(shift=1, si=0)
    arrival = [None] * len(SETTINGS)
    for shifts in range(longest + 2):
        await bench.cycle(shift=1, si=int(shifts == 0))
        so = int(dut.repair_so.value)
        for setting in range(len(SETTINGS)):
            if arrival[setting] is None and (so >> setting) & 1:
                arrival[setting] = shifts
    for setting, (rows, cols) in enumerate(SETTINGS):
        expected = lengths[setting] - 1 if lengths[setting] else None
        assert arrival[setting] == expected, (
            f"spares {rows}R{cols}C: one bit reached repair_so after {arrival[setting]} shifts, chain "
            f"{lengths[setting]} bits")

    for mem in range(REPAIR_MEMS):
        # an index past the stored width in a disabled column reads back cut
        high = (1 << ref.BIT_INDEX_WIDTH) - 1
        word = cols_word([(1, DATA_WIDTH - 1), (0, high)])
        await bench.cycle(index=2 * mem + 1, write=1, wdata=word)
        assert int(dut.wdata_valid.value) == (1 << len(SETTINGS)) - 1, "a disabled column's index was judged"
        await bench.cycle(index=2 * mem + 1, apply=1)
        for setting, (rows, cols) in enumerate(SETTINGS):
            seen = int(dut.rdata.value) >> (setting * 32) & REG_MASK
            expected = cols_word([(1, DATA_WIDTH - 1), (0, high & COLUMN_INDEX_MASK)][:cols])
            assert seen == expected, f"spares {rows}R{cols}C: REPAIR_COLS {seen:#x}, expected {expected:#x}"
            ports = bench.read_ports()[setting][mem][1]
            assert ports == padded([(1, DATA_WIDTH - 1), (0, high & COLUMN_INDEX_MASK)][:cols])

        # an enabled index of DW or more is refused where the column exists
        for slot in range(MAX_SPARES):
            for bit in sorted({DATA_WIDTH, high}):
                if not DATA_WIDTH <= bit <= high:
                    continue
                entries = [(0, 0), (0, 0)]
                entries[slot] = (1, bit)
                await bench.cycle(index=2 * mem + 1, wdata=cols_word(entries))
                for setting, (rows, cols) in enumerate(SETTINGS):
                    valid = (int(dut.wdata_valid.value) >> setting) & 1
                    assert valid == int(slot >= cols), (
                        f"spares {rows}R{cols}C: index {bit} in column {slot}, wdata_valid {valid}")


@cocotb.test()
async def test_repair_random(dut):
    """Random mixes of shifts, writes, APPLY and the engine's stage strobes
    against the model every cycle, with resets in between."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(79)
    for block in range(6):
        fault_map = random_map(rng)
        await bench.run_pass(fault_map, make_records(fault_map, rng))
        for _ in range(400):
            index = rng.randrange(INDEX_COUNT)
            choice = rng.random()
            bist_active = int(rng.random() < 0.15)
            if choice < 0.35:
                await bench.cycle(shift=1, si=rng.getrandbits(1), bist_active=bist_active, index=index)
            elif choice < 0.6:
                await bench.cycle(index=index, write=1, wdata=random_register_word(rng, index))
            elif choice < 0.65:
                await bench.cycle(apply=1, index=index, shift=int(rng.random() < 0.3), si=rng.getrandbits(1))
            elif choice < 0.78:
                strobe = rng.choice(["clear", "load", "commit", "restore"])
                await bench.cycle(mem=rng.randrange(4), bist_active=1, index=index, **{strobe: 1})
            else:
                await bench.cycle(index=index, wdata=random_register_word(rng, index))
        if block % 2 == 1:
            await bench.reset(cycles=1)
            await bench.cycle(index=0)
