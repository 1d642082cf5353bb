# ============================================================================
# test_mlb_mbist.py : March engine and collar unit tests
# ============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import march_gen as mg

NUM_MEMS = int(os.environ.get("MLB_NUM_MEMS", "2"))
ADDR_WIDTH = int(os.environ.get("MLB_ADDR_WIDTH", "6"))
DATA_WIDTH = int(os.environ.get("MLB_DATA_WIDTH", "32"))
READ_LATENCY = int(os.environ.get("MLB_READ_LATENCY", "1"))

CLK_PERIOD_PS = 3124
WORDS = 1 << ADDR_WIDTH
DATA_MASK = (1 << DATA_WIDTH) - 1
ADDR_MASK = WORDS - 1
ALL_MEMS = (1 << NUM_MEMS) - 1
RESULT_BITS = 4
COUNT_BITS = 16

# request to compare strobe, and request to fail record
COMPARE_DELAY = READ_LATENCY + 1
RECORD_DELAY = READ_LATENCY + 2

MARCH_C_MINUS = mg.registers_to_program(mg.MARCH_C_MINUS_REGISTERS)

# six operations in one element, down order, inverse writes first
PROGRAM_LONG = mg.encode_program([
    (False, [mg.W1]),
    (True, [mg.R1, mg.W0, mg.R0, mg.W1, mg.R1, mg.W0]),
    (False, [mg.R0, mg.R0]),
    (True, [mg.W1, mg.R1]),
])

# all eight elements, alternating order, one to three operations
PROGRAM_EIGHT = mg.encode_program([
    (True, [mg.W0]),
    (False, [mg.R0, mg.W1, mg.R1]),
    (True, [mg.R1]),
    (True, [mg.W0, mg.R0]),
    (False, [mg.R0, mg.W1]),
    (False, [mg.R1, mg.W1]),
    (True, [mg.R1, mg.W0, mg.W0]),
    (False, [mg.R0]),
])

# every read expects the inverse of what was written
PROGRAM_READ_FAILS = mg.encode_program([(False, [mg.W0]), (True, [mg.R1])])

# a read of the inverse in every operation after the first write
PROGRAM_ALL_FAIL = mg.encode_program([(False, [mg.W0])] + [(False, [mg.R1] * 6)] * 7)

RUN_LIMIT = 200_000


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.models = {}
        self.repairable = lambda mem: True
        self.repair_fixes = lambda mem: True
        self.analysis_delay = 3
        self.done_due = None
        self.done_clear = False
        self.faults_off = None
        self.clear_log()

    def clear_log(self):
        self.ops = []
        self.op_stages = []
        self.strobes = []
        self.stages = mg.StageTracker(NUM_MEMS)
        self.start_cycle = None
        self.compares = []
        self.records = []
        self.pass_starts = []
        self.pass_ends = []
        self.loads = []
        self.dones = []
        self.answer_cycle = None
        self.abort_cycle = None

    def now(self):
        """The cycle whose inputs are being driven."""
        return self.cycle + 1

    # ------------------------------------------------------------------------
    # Set-up
    # ------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start())
        dut.rst_n.value = 0
        dut.hold.value = 1
        for name in ["start", "abort", "repair_en", "ra_done", "ra_repairable", "wipe",
                     "stuck_en", "stuck_value", "couple_en", "couple_rise", "couple_value"]:
            getattr(dut, name).value = 0
        for name in ["stuck_addr", "stuck_bit", "couple_aggressor_addr", "couple_aggressor_bit",
                     "couple_victim_addr", "couple_victim_bit", "fault_mem", "background"]:
            getattr(dut, name).value = 0
        dut.select.value = ALL_MEMS
        dut.march.value = MARCH_C_MINUS
        dut.func_en.value = 0
        dut.func_we.value = 0
        dut.func_addr.value = 0
        dut.func_wdata.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._monitor())
        await self.wipe()

    async def wipe(self):
        self.dut.wipe.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.wipe.value = 0
        self.models = {m: mg.FaultyMemory(DATA_WIDTH) for m in range(NUM_MEMS)}

    def set_stuck(self, mem, addr, bit, value):
        dut = self.dut
        dut.fault_mem.value = mem
        dut.stuck_en.value = 1
        dut.stuck_addr.value = addr
        dut.stuck_bit.value = bit
        dut.stuck_value.value = value
        self.models[mem].set_stuck(addr, bit, value)

    def set_couple(self, mem, aggressor, aggressor_bit, rise, victim, victim_bit, value):
        dut = self.dut
        dut.fault_mem.value = mem
        dut.couple_en.value = 1
        dut.couple_aggressor_addr.value = aggressor
        dut.couple_aggressor_bit.value = aggressor_bit
        dut.couple_rise.value = int(rise)
        dut.couple_victim_addr.value = victim
        dut.couple_victim_bit.value = victim_bit
        dut.couple_value.value = value
        self.models[mem].set_couple(aggressor, aggressor_bit, rise, victim, victim_bit, value)

    def clear_faults(self):
        self.dut.stuck_en.value = 0
        self.dut.couple_en.value = 0

    # ------------------------------------------------------------------------
    # Monitor and analysis stand-in
    # ------------------------------------------------------------------------
    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)

            # stand-in drives first, the samples below see its values
            if self.done_clear:
                dut.ra_done.value = 0
                self.done_clear = False
            if self.done_due is not None and self.now() >= self.done_due:
                dut.ra_done.value = 1
                dut.ra_repairable.value = int(bool(self.repairable(self.pass_ends[-1][1])))
                self.done_due = None
            if self.faults_off is not None:
                if int(dut.fault_mem.value) == self.faults_off:
                    self.clear_faults()
                self.faults_off = None

            await ReadOnly()
            self.cycle += 1
            if not int(dut.activity.value):
                continue
            cycle = self.cycle

            enables = int(dut.mem_en.value)
            if enables:
                mem = enables.bit_length() - 1
                assert enables == 1 << mem, f"cycle {cycle}: requests to several memories"
                write = bool((int(dut.mem_we.value) >> mem) & 1)
                addr = (int(dut.mem_addr.value) >> (mem * ADDR_WIDTH)) & ADDR_MASK
                data = (int(dut.mem_wdata.value) >> (mem * DATA_WIDTH)) & DATA_MASK
                self.ops.append((cycle, mem, write, addr, data if write else None))
                self.op_stages.append(self.stages.active[mem])

            # a strobe changes the stages at the edge that ends its cycle
            strobes = [kind for kind in mg.STROBES if int(getattr(dut, f"ra_{kind}").value)]
            assert len(strobes) <= 1, f"cycle {cycle}: strobes {strobes} together"
            if strobes:
                mem = int(dut.ra_mem.value)
                self.strobes.append((cycle, strobes[0], mem))
                self.stages.strobe(strobes[0], mem)
            if int(dut.cmp_valid.value):
                self.compares.append((cycle, int(dut.cmp_sel.value), int(dut.expected.value)))
            if int(dut.ra_fail_valid.value):
                self.records.append((cycle, int(dut.ra_mem.value), int(dut.ra_fail_addr.value),
                                     int(dut.ra_fail_bits.value)))
            if int(dut.ra_pass_start.value):
                self.pass_starts.append((cycle, int(dut.ra_mem.value), int(dut.ra_clear.value)))
                self.done_clear = True
            else:
                assert not int(dut.ra_clear.value), f"cycle {cycle}: clear without pass start"
            if int(dut.ra_pass_end.value):
                mem = int(dut.ra_mem.value)
                self.pass_ends.append((cycle, mem))
                if self.analysis_delay is not None:
                    self.done_due = cycle + self.analysis_delay
                    self.answer_cycle = self.done_due
            if int(dut.ra_load.value):
                mem = int(dut.ra_mem.value)
                self.loads.append((cycle, mem))
                if self.repair_fixes(mem):
                    self.faults_off = mem
            if int(dut.done.value):
                self.dones.append(cycle)

    # ------------------------------------------------------------------------
    # Runs
    # ------------------------------------------------------------------------
    async def run(self, select=ALL_MEMS, program=MARCH_C_MINUS, background=mg.SOLID,
                  repair_en=False, abort=None, limit=RUN_LIMIT):
        """Starts a run and waits for done. abort(bench) may return a cycle."""
        dut = self.dut
        self.clear_log()
        dut.select.value = select
        dut.march.value = program
        dut.background.value = background
        dut.repair_en.value = int(repair_en)
        self.start_cycle = self.now()
        if abort is not None:
            cocotb.start_soon(self._abort(abort))
        dut.start.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if self.dones:
                break
        assert self.dones, "run did not finish"
        for _ in range(RECORD_DELAY + 4):
            await FallingEdge(dut.clk)

    async def _abort(self, when):
        dut = self.dut
        while True:
            if when(self):
                break
            await FallingEdge(dut.clk)
        dut.abort.value = 1
        self.abort_cycle = self.now()
        await FallingEdge(dut.clk)
        dut.abort.value = 0

    def expect(self, select=ALL_MEMS, program=MARCH_C_MINUS, background=mg.SOLID,
               repair_en=False):
        return mg.run(self.models, select, program, ADDR_WIDTH, DATA_WIDTH, background,
                      repair_en, self.repairable, self.repair_fixes)

    # ------------------------------------------------------------------------
    # Register file reads
    # ------------------------------------------------------------------------
    def result(self, mem):
        return (int(self.dut.result.value) >> (RESULT_BITS * mem)) & 0xF

    def fail_count(self, mem):
        return (int(self.dut.fail_count.value) >> (COUNT_BITS * mem)) & 0xFFFF

    def first(self):
        dut = self.dut
        if not int(dut.first_valid.value):
            return None
        return (int(dut.first_mem.value), int(dut.first_addr.value), int(dut.first_bits.value))


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def observed_stream(bench):
    """Recorded operations, reads carrying the expected word of their compare."""
    reads = [op for op in bench.ops if not op[2]]
    assert len(reads) == len(bench.compares), (
        f"{len(reads)} reads but {len(bench.compares)} compares")
    stream = []
    compares = iter(bench.compares)
    for cycle, mem, write, addr, data in bench.ops:
        if not write:
            compare_cycle, compare_mem, expected = next(compares)
            assert compare_cycle == cycle + COMPARE_DELAY, (
                f"read at {cycle} compared at {compare_cycle}")
            assert compare_mem == mem
            data = expected
        stream.append(mg.Op(mem, write, addr, data))
    return stream


def check_order(bench, results):
    expected = mg.expected_stream(results)
    observed = observed_stream(bench)
    for position, (seen, want) in enumerate(zip(observed, expected)):
        assert seen == want, f"operation {position}: expected {want}, seen {seen}"
    assert len(observed) == len(expected), (
        f"{len(observed)} operations, expected {len(expected)}")


def check_timing(bench, results, program):
    """One operation per cycle in an element and at most two idle cycles between."""
    elements = mg.decode_program(program)
    sizes = [WORDS * len(ops) for _, ops in elements]
    cycles = [op[0] for op in bench.ops]
    position = 0
    for mem in sorted(results):
        for ops in (results[mem].test_ops, results[mem].verify_ops):
            if not ops:
                continue
            span = cycles[position:position + len(ops)]
            index = 0
            for size in sizes:
                element = span[index:index + size]
                for earlier, later in zip(element, element[1:]):
                    assert later == earlier + 1, f"gap inside an element at {earlier}"
                if index:
                    gap = element[0] - span[index - 1] - 1
                    assert gap <= 2, f"{gap} idle cycles between elements at {element[0]}"
                index += size
            limit = len(ops) + 2 * len(elements)
            assert span[-1] - span[0] <= limit, f"pass took {span[-1] - span[0]} cycles"
            position += len(ops)


def check_records(bench, results):
    """Fail records of the test passes only, each at the fixed latency."""
    expected = []
    offset = 0
    for mem in sorted(results):
        outcome = results[mem]
        for index, addr, bits in outcome.test_fails:
            expected.append((bench.ops[offset + index][0] + RECORD_DELAY, mem, addr, bits))
        offset += len(outcome.test_ops) + len(outcome.verify_ops)
    assert bench.records == expected, f"records {bench.records[:4]}, expected {expected[:4]}"


def check_analysis(bench, results, repair_en):
    tested = [mem for mem in sorted(results) if results[mem].test_ops]
    starts = [(mem, clear) for _, mem, clear in bench.pass_starts]
    assert starts == [(mem, int(repair_en)) for mem in tested], f"pass starts {starts}"
    ends = [mem for _, mem in bench.pass_ends]
    assert ends == tested, f"pass ends {ends}"
    loads = [mem for _, mem in bench.loads]
    assert loads == [mem for mem in tested if results[mem].loaded], f"loads {loads}"

    # each pass start comes before its first request, each end after its last record
    offset = 0
    for (start_cycle, mem, _), (end_cycle, _) in zip(bench.pass_starts, bench.pass_ends):
        ops = results[mem].test_ops
        first = bench.ops[offset][0]
        last = bench.ops[offset + len(ops) - 1][0]
        assert start_cycle < first, f"pass start {start_cycle} after request {first}"
        assert end_cycle > last + RECORD_DELAY, f"pass end {end_cycle}, last request {last}"
        offset += len(ops) + len(results[mem].verify_ops)


def check_results(bench, results):
    for mem in range(NUM_MEMS):
        outcome = results[mem]
        assert bench.result(mem) == outcome.code, (
            f"memory {mem} result {bench.result(mem)}, expected {outcome.code}")
        assert bench.fail_count(mem) == mg.fail_count(outcome), (
            f"memory {mem} count {bench.fail_count(mem)}, expected {mg.fail_count(outcome)}")
    for mem in range(NUM_MEMS, 4):
        assert bench.result(mem) == mg.NOT_RUN and bench.fail_count(mem) == 0
    assert bench.first() == mg.first_fail(results), (
        f"first fail {bench.first()}, expected {mg.first_fail(results)}")
    assert len(bench.dones) == 1, f"done pulses {bench.dones}"


def check_stages(bench, results, repair_en, finished, stopped=None):
    """Strobe order and timing, the stage each request saw, and the stages
    the run leaves, against the datasheet's rules. finished lists the
    memories that got a result, stopped the one an ABORT cut."""
    done = bench.dones[0]
    late = [strobe for strobe in bench.strobes if strobe[0] >= done]
    assert not late, f"strobes at or after done {done}: {late}"
    if not repair_en:
        assert not bench.strobes, f"strobes without REPAIR_EN: {bench.strobes[:4]}"

    # strobe sequence, memory by memory
    expected = []
    for mem in finished:
        expected += [(kind, mem) for kind in mg.stage_sequence(results[mem].code)] if repair_en else []
    if repair_en and stopped is not None:
        loaded = any(kind == mg.LOAD and mem == stopped for _, kind, mem in bench.strobes)
        expected += [(kind, stopped) for kind in mg.stage_sequence(mg.NOT_RUN, loaded)]
    seen = [(kind, mem) for _, kind, mem in bench.strobes]
    assert seen == expected, f"strobes {seen}, expected {expected}"

    # the test pass sees the bare array and the verify pass the found repair
    position = 0
    for mem in sorted(results):
        outcome = results[mem]
        for phase, ops in (("test", outcome.test_ops), ("verify", outcome.verify_ops)):
            want = (mg.BARE if phase == "test" else mg.found_token(mem)) if repair_en else mg.active_token(mem)
            for index in range(len(ops)):
                if position + index >= len(bench.ops):
                    break
                assert bench.op_stages[position + index] == want, (
                    f"memory {mem} {phase} request {index}: active stage {bench.op_stages[position + index]}, "
                    f"expected {want}")
            position += len(ops)

    # the last strobe of a memory follows its last fail record
    for mem in list(finished) + ([stopped] if stopped is not None else []):
        own = [strobe for strobe in bench.strobes if strobe[2] == mem]
        requests = [op[0] for op in bench.ops if op[1] == mem]
        if own and requests:
            assert own[-1][0] > requests[-1] + RECORD_DELAY, (
                f"memory {mem}: {own[-1][1]} at {own[-1][0]}, last request at {requests[-1]}")

    # what the run leaves
    tested = set(finished) | ({stopped} if stopped is not None else set())
    for mem in range(NUM_MEMS):
        code = results[mem].code if mem in finished else mg.NOT_RUN
        want = mg.stages_after(mem, code, mem in tested, repair_en)
        have = (bench.stages.staging[mem], bench.stages.active[mem])
        assert have == want, f"memory {mem}: stages {have}, expected {want}"


def check_run(bench, results, program=MARCH_C_MINUS, repair_en=False):
    check_order(bench, results)
    check_timing(bench, results, program)
    check_records(bench, results)
    check_analysis(bench, results, repair_en)
    check_results(bench, results)
    check_stages(bench, results, repair_en, [m for m in sorted(results) if results[m].test_ops])
    last = max([bench.ops[-1][0] + RECORD_DELAY] + [r[0] for r in bench.records])
    assert bench.dones[0] > last, f"done at {bench.dones[0]} before the drain at {last}"


async def new_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


def last_mem():
    return NUM_MEMS - 1


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_march_c_minus_backgrounds(dut):
    """March C- on every memory with each background, fault free."""
    bench = await new_bench(dut)
    for background in [mg.SOLID, mg.CHECKERBOARD, mg.ROW_STRIPE, mg.COLUMN_STRIPE]:
        await bench.run(background=background)
        results = bench.expect(background=background)
        check_run(bench, results)
        assert all(results[m].code == mg.GOOD for m in range(NUM_MEMS))


@cocotb.test()
async def test_custom_programs(dut):
    """Two custom programs, a subset of memories and every background."""
    bench = await new_bench(dut)
    select = ALL_MEMS & 0b1101 if NUM_MEMS > 1 else 1
    for program in [PROGRAM_LONG, PROGRAM_EIGHT]:
        for background in [mg.SOLID, mg.CHECKERBOARD, mg.ROW_STRIPE, mg.COLUMN_STRIPE]:
            await bench.run(select=select, program=program, background=background)
            results = bench.expect(select=select, program=program, background=background)
            check_run(bench, results, program)


@cocotb.test()
async def test_stuck_at(dut):
    """Stuck-at cells in the last memory: records, counts, first fail and FAIL."""
    bench = await new_bench(dut)
    mem = last_mem()
    cases = [
        (WORDS - 1, DATA_WIDTH - 1, 1, mg.SOLID),
        (0, 0, 0, mg.CHECKERBOARD),
        (WORDS // 2 + 1, DATA_WIDTH // 2, 1, mg.ROW_STRIPE),
    ]
    for addr, bit, value, background in cases:
        await bench.wipe()
        bench.set_stuck(mem, addr, bit, value)
        await bench.run(background=background)
        results = bench.expect(background=background)
        check_run(bench, results)
        assert results[mem].code == mg.FAIL
        bench.clear_faults()


@cocotb.test()
async def test_coupling(dut):
    """Coupling faults in both address orders and inside one word."""
    bench = await new_bench(dut)
    mem = 0
    cases = [
        (3, 1, True, WORDS - 2, 2, 1),
        (WORDS - 1, DATA_WIDTH - 1, False, 1, 0, 1),
        (5, 4, True, 5, 6, 0),
    ]
    for program in [MARCH_C_MINUS, PROGRAM_LONG]:
        for aggressor, aggressor_bit, rise, victim, victim_bit, value in cases:
            await bench.wipe()
            bench.set_couple(mem, aggressor & ADDR_MASK, aggressor_bit % DATA_WIDTH, rise,
                             victim & ADDR_MASK, victim_bit % DATA_WIDTH, value)
            await bench.run(program=program, background=mg.CHECKERBOARD)
            results = bench.expect(program=program, background=mg.CHECKERBOARD)
            check_run(bench, results, program)
            assert results[mem].code == mg.FAIL, "coupling fault not detected"
            bench.clear_faults()


@cocotb.test()
async def test_repair_outcomes(dut):
    """REPAIRED, FAIL_AFTER_REPAIR, UNREPAIRABLE and GOOD with REPAIR_EN."""
    bench = await new_bench(dut)
    mem = last_mem()
    cases = [
        ("repaired", True, True, True),
        ("fail after repair", True, False, True),
        ("unrepairable", False, True, True),
        ("good", True, True, False),
    ]
    for name, repairable, fixes, faulty in cases:
        await bench.wipe()
        bench.repairable = lambda m, answer=repairable: answer
        bench.repair_fixes = lambda m, answer=fixes: answer
        if faulty:
            bench.set_stuck(mem, WORDS // 3, 1 % DATA_WIDTH, 1)
        await bench.run(repair_en=True, background=mg.COLUMN_STRIPE)
        results = bench.expect(repair_en=True, background=mg.COLUMN_STRIPE)
        check_run(bench, results, repair_en=True)
        dut._log.info(f"{name}: memory {mem} result {bench.result(mem)}")
        expected_code = {"repaired": mg.REPAIRED, "fail after repair": mg.FAIL_AFTER_REPAIR,
                         "unrepairable": mg.UNREPAIRABLE, "good": mg.GOOD}[name]
        assert results[mem].code == expected_code
        bench.clear_faults()


@cocotb.test()
async def test_start_clears(dut):
    """A fault-free run after a failing one reads clean results."""
    bench = await new_bench(dut)
    bench.set_stuck(0, 2, 0, 1)
    await bench.run()
    results = bench.expect()
    check_run(bench, results)
    assert bench.first() is not None
    bench.clear_faults()
    await bench.wipe()
    await bench.run()
    results = bench.expect()
    check_run(bench, results)
    assert bench.first() is None and bench.fail_count(0) == 0


def after_ops(count):
    return lambda bench: len(bench.ops) >= count


def after_mem_ops(mem, count):
    return lambda bench: sum(1 for op in bench.ops if op[1] == mem) >= count


def check_abort(bench, full, finished, repair_en=False):
    """Requests form a prefix of the full run and stop after the abort cycle."""
    abort_cycle = bench.abort_cycle
    assert abort_cycle is not None
    late = [op for op in bench.ops if op[0] > abort_cycle + 1]
    assert not late, f"requests after the abort at {abort_cycle}: {late[:3]}"
    expected = mg.expected_stream(full)
    observed = observed_stream(bench)
    assert observed == expected[:len(observed)], "aborted run is not a prefix"
    assert len(bench.dones) == 1
    for mem in range(NUM_MEMS):
        code = full[mem].code if mem in finished else mg.NOT_RUN
        assert bench.result(mem) == code, f"memory {mem} result {bench.result(mem)}"

    # every failing read that was issued counts, also in the drain
    issued = len(bench.ops)
    offset = 0
    first = None
    for mem in sorted(full):
        outcome = full[mem]
        fails = [f for f in outcome.test_fails if offset + f[0] < issued]
        assert bench.fail_count(mem) == len(fails), f"memory {mem} count after abort"
        if fails and first is None:
            first = (mem, fails[0][1], fails[0][2])
        offset += len(outcome.test_ops) + len(outcome.verify_ops)
    assert bench.first() == first

    # the memories whose test pass started, in order, the last one cut
    started = [mem for _, mem, _ in bench.pass_starts]
    tested = [mem for mem in sorted(full) if full[mem].test_ops]
    assert started == tested[:len(started)], f"pass starts {started}"
    assert started[:len(finished)] == list(finished), f"pass starts {started}, finished {finished}"
    requested = sorted({op[1] for op in bench.ops})
    assert set(requested) <= set(started), f"requests to {requested}, pass starts {started}"
    stopped = started[-1] if len(started) > len(finished) else None
    check_stages(bench, full, repair_en, finished, stopped)


@cocotb.test()
async def test_abort(dut):
    """ABORT in an element, between elements, in the drain and with start."""
    bench = await new_bench(dut)

    # mid-element of the first memory, with a fault already seen
    bench.set_stuck(0, 0, 0, 1)
    full = bench.expect()
    await bench.wipe()
    bench.set_stuck(0, 0, 0, 1)
    await bench.run(abort=after_ops(WORDS + 5))
    check_abort(bench, full, finished=[])
    bench.clear_faults()

    # the idle cycle after the first element
    await bench.wipe()
    full = bench.expect()
    await bench.run(abort=after_ops(WORDS))
    check_abort(bench, full, finished=[])
    assert len(bench.ops) == WORDS, "a request followed an abort in the element gap"

    # right after the last request of the first pass, in the drain
    await bench.wipe()
    full = bench.expect()
    await bench.run(abort=after_ops(len(full[0].test_ops)))
    check_abort(bench, full, finished=[])

    # in the cycle of the start
    await bench.wipe()
    full = bench.expect()
    await bench.run(abort=lambda b: True)
    check_abort(bench, full, finished=[])
    assert not bench.ops and not bench.pass_starts


@cocotb.test(skip=NUM_MEMS < 2)
async def test_abort_later_memory(dut):
    """ABORT in the second memory keeps the first memory's code."""
    bench = await new_bench(dut)
    bench.set_stuck(0, 1, 1 % DATA_WIDTH, 0)
    full = bench.expect()
    await bench.wipe()
    bench.set_stuck(0, 1, 1 % DATA_WIDTH, 0)
    await bench.run(abort=after_mem_ops(1, 7))
    check_abort(bench, full, finished=[0])
    assert bench.result(0) == mg.FAIL
    bench.clear_faults()


@cocotb.test()
async def test_abort_repair(dut):
    """ABORT in the verify pass, while the analysis works, as it answers
    with and without a repair, and in the cycle of the first pass start."""
    bench = await new_bench(dut)
    mem = 0

    # verify pass
    bench.set_stuck(mem, 3, 0, 1)
    full = bench.expect(repair_en=True)
    await bench.wipe()
    bench.set_stuck(mem, 3, 0, 1)
    test_length = len(full[mem].test_ops)
    await bench.run(repair_en=True, abort=after_ops(test_length + 9))
    check_abort(bench, full, finished=[], repair_en=True)
    assert bench.loads, "no repair load before the verify pass"
    bench.clear_faults()

    # analysis never answers
    await bench.wipe()
    bench.analysis_delay = None
    bench.set_stuck(mem, 3, 0, 1)
    full = bench.expect(repair_en=True)
    await bench.wipe()
    bench.set_stuck(mem, 3, 0, 1)
    await bench.run(repair_en=True, abort=lambda b: len(b.pass_ends) > 0)
    check_abort(bench, full, finished=[], repair_en=True)
    assert not bench.loads
    bench.clear_faults()
    bench.analysis_delay = 3

    def answering(b):
        return b.answer_cycle is not None and b.now() == b.answer_cycle

    # in the cycle the last memory's analysis answers, its result stands
    await bench.wipe()
    select = 1
    full = bench.expect(select=select, repair_en=True)
    await bench.run(select=select, repair_en=True, abort=answering)
    assert bench.abort_cycle == bench.pass_ends[0][0] + bench.analysis_delay
    check_abort(bench, full, finished=[mem], repair_en=True)
    assert bench.result(mem) == mg.GOOD

    # in the cycle a repair is found: no load, NOT_RUN and a restore
    await bench.wipe()
    bench.set_stuck(mem, 3, 0, 1)
    full = bench.expect(select=select, repair_en=True)
    await bench.wipe()
    bench.set_stuck(mem, 3, 0, 1)
    await bench.run(select=select, repair_en=True, abort=answering)
    assert bench.abort_cycle == bench.pass_ends[0][0] + bench.analysis_delay
    check_abort(bench, full, finished=[], repair_en=True)
    assert not bench.loads and bench.result(mem) == mg.NOT_RUN
    bench.clear_faults()

    # in the cycle of the first pass start, the memory is cleared and restored
    await bench.wipe()
    full = bench.expect(repair_en=True)
    await bench.run(repair_en=True, abort=lambda b: b.now() == b.start_cycle + 1)
    assert bench.pass_starts and bench.pass_starts[0][0] == bench.abort_cycle
    check_abort(bench, full, finished=[], repair_en=True)
    assert not bench.ops

    # with the start, nothing is tested and no stage is touched
    await bench.wipe()
    await bench.run(repair_en=True, abort=lambda b: True)
    check_abort(bench, full, finished=[], repair_en=True)
    assert not bench.strobes


@cocotb.test()
async def test_repair_stages_memories(dut):
    """REPAIR_EN over every memory of a run: one REPAIRED among GOOD ones,
    then UNREPAIRABLE and FAIL_AFTER_REPAIR in turn, then an ABORT in a later
    memory's verify pass."""
    bench = await new_bench(dut)
    mem = last_mem()
    bench.set_stuck(mem, WORDS // 2, DATA_WIDTH - 1, 0)
    await bench.run(repair_en=True, background=mg.CHECKERBOARD)
    results = bench.expect(repair_en=True, background=mg.CHECKERBOARD)
    check_run(bench, results, repair_en=True)
    assert results[mem].code == mg.REPAIRED
    bench.clear_faults()

    # every read fails in both passes, so the answer alone decides the code
    await bench.wipe()
    bench.repairable = lambda m: m % 2 == 1
    await bench.run(program=PROGRAM_READ_FAILS, repair_en=True)
    results = bench.expect(program=PROGRAM_READ_FAILS, repair_en=True)
    check_run(bench, results, PROGRAM_READ_FAILS, repair_en=True)
    codes = [results[m].code for m in range(NUM_MEMS)]
    assert codes == [mg.FAIL_AFTER_REPAIR if m % 2 else mg.UNREPAIRABLE for m in range(NUM_MEMS)], codes

    if NUM_MEMS < 2:
        return
    await bench.wipe()
    bench.repairable = lambda m: True
    full = bench.expect(select=0b11, program=PROGRAM_READ_FAILS, repair_en=True)
    verify_start = len(full[1].test_ops) + 3
    await bench.run(select=0b11, program=PROGRAM_READ_FAILS, repair_en=True,
                    abort=after_mem_ops(1, verify_start))
    check_abort(bench, full, finished=[0], repair_en=True)
    assert bench.result(0) == mg.FAIL_AFTER_REPAIR and bench.result(1) == mg.NOT_RUN


@cocotb.test()
async def test_march_c_minus_cycles(dut):
    """March C- pass length from the first to the last request."""
    bench = await new_bench(dut)
    await bench.run(select=1)
    results = bench.expect(select=1)
    check_run(bench, results)
    span = bench.ops[-1][0] - bench.ops[0][0]
    limit = 10 * WORDS + 2 * 6
    dut._log.info(f"March C- on {WORDS} words: {span} cycles from first to last request, "
                  f"limit {limit}")
    assert span <= limit
    if WORDS == 1024:
        assert span <= 10 * 1024 + 12


@cocotb.test()
async def test_functional_path(dut):
    """With hold low every collar passes functional requests unchanged."""
    bench = await new_bench(dut)
    dut.hold.value = 0
    rng = random.Random(7)
    written = {}
    for step in range(60):
        mem = rng.randrange(NUM_MEMS)
        addr = rng.randrange(WORDS)
        data = rng.getrandbits(DATA_WIDTH)
        write = step < 20 or rng.random() < 0.4
        enables = 1 << mem
        dut.func_en.value = enables
        dut.func_we.value = enables if write else 0
        dut.func_addr.value = addr << (mem * ADDR_WIDTH)
        dut.func_wdata.value = data << (mem * DATA_WIDTH)
        await ReadOnly()
        assert int(dut.mem_en.value) == enables
        assert int(dut.mem_we.value) == (enables if write else 0)
        assert (int(dut.mem_addr.value) >> (mem * ADDR_WIDTH)) & ADDR_MASK == addr
        assert (int(dut.mem_wdata.value) >> (mem * DATA_WIDTH)) & DATA_MASK == data
        await FallingEdge(dut.clk)
        dut.func_en.value = 0
        if write:
            written[(mem, addr)] = data
            continue
        for _ in range(READ_LATENCY - 1):
            await FallingEdge(dut.clk)
        await ReadOnly()
        seen = (int(dut.func_rdata.value) >> (mem * DATA_WIDTH)) & DATA_MASK
        assert seen == int(dut.mem_rdata.value) >> (mem * DATA_WIDTH) & DATA_MASK
        assert seen == written.get((mem, addr), 0), f"read {mem}:{addr:#x}"
        await FallingEdge(dut.clk)
    dut.hold.value = 1


@cocotb.test()
async def test_reset_mid_run(dut):
    """rst_n in mid-run stops requests and clears results, and a start follows at once."""
    bench = await new_bench(dut)
    bench.set_stuck(0, 1, 0, 1)
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    for _ in range(WORDS + 20):
        await FallingEdge(dut.clk)
    assert bench.records, "no fail record before the reset"
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    count = len(bench.ops)
    bench.clear_faults()
    await bench.wipe()
    await ReadOnly()
    assert len(bench.ops) == count, "request during reset"
    assert int(dut.result.value) == 0 and int(dut.fail_count.value) == 0
    assert not int(dut.first_valid.value) and not int(dut.done.value)

    # the start is sampled in the first cycle with rst_n high
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await bench.run()
    check_run(bench, bench.expect())


@cocotb.test()
async def test_fail_count_saturates(dut):
    """Every read fails, so the count saturates with enough words."""
    bench = await new_bench(dut)
    await bench.run(select=1, program=PROGRAM_ALL_FAIL, limit=400_000)
    results = bench.expect(select=1, program=PROGRAM_ALL_FAIL)
    check_run(bench, results, PROGRAM_ALL_FAIL)
    reads = len(results[0].test_fails)
    dut._log.info(f"{reads} failing reads, count {bench.fail_count(0):#x}")
    if reads > mg.FAIL_COUNT_MAX:
        assert bench.fail_count(0) == mg.FAIL_COUNT_MAX
