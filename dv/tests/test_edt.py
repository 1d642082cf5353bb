# =============================================================================
# test_edt.py : production-scan mode tests at the top level
# =============================================================================

import copy
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from mlb_env import (
    CMD_ABORT, CMD_START, CODE_ABORTED, CODE_FAIL, CODE_PASS, CTRL_MODE, CTRL_RELOAD, REG,
    ST_BUSY, ST_DONE, ST_FAIL, ST_PASS, ST_RELOADED, MlbEnv, status_code,
)

import mlb_model

MARKER_MIN   = 24
FREE_RUN_MAX = 8

# sample fields
CORE_CLK, SCAN_EN, SCAN_IN, WPO, WPI, SOC_OUT, CORE_OUT, CELLS, RESET_REQ = range(9)


# =============================================================================
# Tester
# =============================================================================

class EdtTester:
    """Drives WPI as a tester would and samples the block after every clk edge.

    Channel words are put on WPI[3:0] only for the edges at which the PRPG
    advances, and random words everywhere else, so a sample at any other edge
    corrupts the load. WPI[7:5] and, outside the marker window, WPI[4] carry
    random values as well.
    """

    def __init__(self, env, rng):
        self.env = env
        self.dut = env.dut
        self.rng = rng
        self.recording = False
        self.reset()
        self._task = cocotb.start_soon(self._run())

    def reset(self, words=None, marker_offset=MARKER_MIN, send_marker=True):
        self.samples = []
        self.words = words or []
        self.marker_offset = marker_offset
        self.send_marker = send_marker
        self.session_start = None
        self.marker_edge = None
        self.load_starts = []

    def start(self, words=None, marker_offset=MARKER_MIN, send_marker=True):
        self.reset(words, marker_offset, send_marker)
        self.recording = True

    def stop(self):
        self.recording = False

    async def _run(self):
        dut = self.dut
        previous = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            sample = (
                int(dut.core_clk.value),
                int(dut.core_scan_en.value),
                int(dut.core_scan_in.value),
                int(dut.WPO.value),
                int(dut.WPI.value),
                int(dut.soc_func_out.value),
                int(dut.core_func_out.value),
                int(dut.u_core.cell_q.value),
                int(dut.core_reset_req.value),
            )
            quiesce = int(dut.quiesce_req.value)
            edge = None
            if self.recording:
                edge = len(self.samples)
                self.samples.append(sample)
                if self.session_start is None and sample[WPO] >> 4 & 1:
                    self.session_start = edge
                if sample[SCAN_EN] and previous is not None and not previous[SCAN_EN]:
                    self.load_starts.append(edge)
            previous = sample
            await FallingEdge(dut.clk)
            dut.WPI.value = self._next_wpi(edge, quiesce)

    def _next_wpi(self, edge, quiesce):
        junk = self.rng.getrandbits(8)
        if edge is None:
            return junk
        target = edge + 1

        # marker, and WPI[4] held low from the quiesce request to the marker
        marker = junk >> 4 & 1
        if self.session_start is None:
            if quiesce:
                marker = 0
        elif self.marker_edge is None:
            marker = 0
            if self.send_marker and target == self.session_start + self.marker_offset:
                marker = 1
                self.marker_edge = target
        word = junk & 0xF

        # channel word for an advance edge R + 4i
        if self.load_starts:
            load = len(self.load_starts) - 1
            offset = target - self.load_starts[-1]
            length = self.env.chain_length
            if offset % 4 == 0 and 4 <= offset <= 4 * length and load < len(self.words):
                word = self.words[load][offset // 4 - 1]
        return (junk & 0xE0) | (marker << 4) | word


# =============================================================================
# Helpers
# =============================================================================

async def setup(dut):
    env = MlbEnv(dut, watchdog_cycles=300000)
    await env.start()
    env.problems = []
    env.tester = EdtTester(env, random.Random(0xED7))
    return env


def pulses(samples, first, last):
    return [e for e in range(max(first, 0), min(last, len(samples))) if samples[e][CORE_CLK]]


def first_free_run(samples, begin):
    return next((e for e in range(begin, len(samples) - 2)
                 if samples[e][CORE_CLK] and samples[e + 1][CORE_CLK] and samples[e + 2][CORE_CLK]), None)


def session_end(samples, begin):
    """Edge at which isolate clears: the edge before core_reset_req falls."""
    for e in range(max(begin, 1), len(samples)):
        if samples[e - 1][RESET_REQ] and not samples[e][RESET_REQ]:
            return e - 1
    return None


def cube_density_first(env):
    # with one-shift loads the phase shifter reaches the state bits of the
    # channels only after several loads, so the early patterns carry no care bits
    return 1 if env.chain_length >= 4 else 4


def draw_cubes(env, rng, patterns, density, tries=20):
    first = cube_density_first(env)
    for attempt in range(tries):
        cubes = mlb_model.random_cubes(rng, patterns, env.num_chains, env.chain_length, density, first)
        words = mlb_model.solve_channels(cubes, env.num_chains, env.chain_length, rng)
        if words is not None:
            return cubes, words, attempt
    raise AssertionError(f"no encodable cube set at density {density} in {tries} draws")


def random_words(env, run, rng):
    loads = run.window_count * run.window_patterns + 1
    return [[rng.getrandbits(4) for _ in range(run.chain_length)] for _ in range(loads)]


def edt_config(env, windows, patterns, settle=2, weight=0xB1E4, reload=False, masks=None):
    """Run settings for EDT mode: SEED is written as zero to show it is ignored."""
    run = env.run_config(windows=windows, patterns=patterns, settle=settle, seed=0, weight=weight,
                         reload=reload, masks=masks)
    if reload:
        run.seeds = [0] * len(run.masks)
    return run


def edt_expect(env, run, words, fault=None):
    good = mlb_model.simulate_edt_run(run, env.core_config(), words)
    run = copy.copy(run)
    run.expected = list(good.signatures) if env.window_sig_en else good.misr_final
    return run, mlb_model.simulate_edt_run(run, env.core_config(fault), words)


async def program_edt(env, run):
    await env.program(env.apb, run)
    await env.write_ok(env.apb, "CTRL", CTRL_MODE | (CTRL_RELOAD if run.reload else 0))


async def start_edt(env, words, marker_offset=MARKER_MIN, send_marker=True):
    status = await env.read_ok(env.apb, "STATUS")
    if status & (ST_DONE | ST_RELOADED):
        await env.write_ok(env.apb, "STATUS", ST_DONE | ST_RELOADED)
    env.monitor.start()
    env.tester.start(words, marker_offset, send_marker)
    await env.write_ok(env.apb, "CMD", CMD_START)


async def wait_session(env, max_cycles=2000):
    for _ in range(max_cycles):
        await RisingEdge(env.dut.clk)
        if env.tester.session_start is not None:
            return env.tester.session_start
    raise AssertionError("WPO[4] never rose after START in EDT mode")


async def raw_abort(env):
    """ABORT over zero-wait APB; returns the edge at which it executes."""
    dut = env.dut
    dut.PSEL.value = 1
    dut.PENABLE.value = 0
    dut.PWRITE.value = 1
    dut.PADDR.value = REG["CMD"]
    dut.PWDATA.value = CMD_ABORT
    dut.PSTRB.value = 0xF
    await RisingEdge(dut.clk)
    dut.PENABLE.value = 1
    await RisingEdge(dut.clk)
    error = int(dut.PSLVERR.value)
    edge = len(env.tester.samples)
    dut.PSEL.value = 0
    dut.PENABLE.value = 0
    dut.PWRITE.value = 0
    assert not error, "ABORT refused"
    return edge


async def wait_tester_edge(env, edge):
    while len(env.tester.samples) < edge:
        await RisingEdge(env.dut.clk)


# =============================================================================
# Session checks
# =============================================================================

def check_entry(env, label):
    """Session start, marker and first load, with the core clock stopped between."""
    tester = env.tester
    samples = tester.samples
    start = tester.session_start
    marker = tester.marker_edge
    problems = []
    assert start is not None, f"{label}: WPO[4] never rose"
    assert marker == start + tester.marker_offset, f"{label}: marker not driven at A + {tester.marker_offset}"

    if any(s[WPO] for s in samples[:start]):
        problems.append(f"WPO nonzero before the session at edges {[e for e in range(start) if samples[e][WPO]][:5]}")
    if samples[start][SOC_OUT] != env.safe_out:
        problems.append(f"edge {start}: WPO[4] rose but soc_func_out is not isolated")
    if start > 0 and samples[start - 1][CORE_OUT] != env.safe_out and samples[start - 1][SOC_OUT] == env.safe_out:
        problems.append(f"edge {start - 1}: soc_func_out isolated before WPO[4] rose")
    if not (samples[start][CORE_CLK] and samples[start + 1][CORE_CLK]):
        problems.append(f"core_clk pulses at A={start} and A+1 missing")

    ready = [e for e in range(start, len(samples)) if samples[e][WPO] >> 4 & 1]
    expected_ready = list(range(start, marker))
    if ready[:len(expected_ready) + 1] != expected_ready:
        problems.append(f"WPO[4] high at {ready[:3]}..{ready[-3:]}, expected edges {start} to {marker - 1}")

    first = tester.load_starts[0] if tester.load_starts else None
    if first != marker + 1:
        problems.append(f"first load at edge {first}, marker sampled at {marker}, expected {marker + 1}")
    stop = first if first is not None else len(samples)
    stray = pulses(samples, start + 2, stop + 3)
    if stray:
        problems.append(f"core_clk pulses {stray[:5]} between the clock stop and the first shift")
    if any(samples[e][SCAN_EN] for e in range(start, stop)):
        problems.append("core_scan_en high before the first load")
    assert not problems, f"{label}: " + "; ".join(problems)


def check_spacing(env, run, label):
    """One load per pattern plus the final unload, 4L + S + 2 edges apart."""
    starts = env.tester.load_starts
    patterns = run.window_count * run.window_patterns
    period = 4 * run.chain_length + run.settle + 2
    assert len(starts) == patterns + 1, f"{label}: {len(starts)} loads, expected {patterns + 1}"
    problems = []
    for load, begin in enumerate(starts[1:], 1):
        boundary = run.reload and load % run.window_patterns == 0 and load < patterns
        if not boundary and begin - starts[load - 1] != period:
            problems.append(f"load {load} at edge {begin}, {begin - starts[load - 1]} after the previous, "
                            f"expected {period}")
    assert not problems, f"{label}: " + "; ".join(problems[:4])


def check_care_bits(env, run, cubes, label):
    """Every care bit, in the scan-in words and in the chains after the load."""
    samples = env.tester.samples
    starts = env.tester.load_starts
    length = run.chain_length
    num_chains = env.num_chains
    assert len(starts) >= len(cubes), f"{label}: {len(starts)} loads for {len(cubes)} cubes"
    problems = []
    checked = 0
    for pattern, cube in enumerate(cubes):
        begin = starts[pattern]
        words = [samples[begin + 4 * i - 2][SCAN_IN] for i in range(1, length + 1)]
        cells = samples[begin + 4 * length][CELLS]
        for (chain, cell), value in cube.items():
            sent = mlb_model.loaded_cell(words, chain, cell)
            held = cells >> (cell * num_chains + chain) & 1
            if sent != value or held != value:
                problems.append(f"pattern {pattern} chain {chain} cell {cell}: care bit {value}, "
                                f"sent {sent}, held {held}")
            checked += 1
    assert not problems, f"{label}: {len(problems)} of {checked} care bits lost: " + "; ".join(problems[:4])
    return checked


def check_folds(env, run, result, label):
    """WPO[3:0] holds the fold of d_i from edge R + 4i - 3 to edge R + 4i."""
    samples = env.tester.samples
    starts = env.tester.load_starts
    length = run.chain_length
    patterns = run.window_count * run.window_patterns
    assert len(starts) > patterns, f"{label}: {len(starts)} loads, expected {patterns + 1}"
    problems = []
    phases = {}
    checked = 0
    for load in range(1, patterns + 1):
        begin = starts[load]
        for shift in range(1, length + 1):
            value, known = result.folds[load][shift - 1]
            for e in range(begin + 4 * shift - 3, begin + 4 * shift + 1):
                seen = samples[e][WPO]
                if (seen & known) != value or seen >> 4:
                    phase = e - begin - 4 * shift
                    phases[phase] = phases.get(phase, 0) + 1
                    problems.append(f"load {load} shift {shift} edge R+{e - begin}: WPO 0x{seen:02x}, "
                                    f"fold 0x{value:x}")
                checked += 1
    if problems:
        begin = starts[1]
        seen = " ".join(f"{samples[e][WPO] & 0xF:x}" for e in range(begin - 2, begin + 4 * length + 3))
        model = " ".join(f"{value:x}" for value, _ in result.folds[1])
        by_phase = ", ".join(f"R+4i{phase:+d}: {count}" for phase, count in sorted(phases.items()))
        raise AssertionError(
            f"{label}: {len(problems)} of {checked} WPO samples differ ({by_phase}); "
            f"WPO[3:0] of load 1 from edge R-2: {seen}; folds d_1..d_L: {model}; first: {problems[0]}")
    return checked


def check_exit(env, label, after):
    """WPO is zero from the edge at which isolate clears."""
    samples = env.tester.samples
    end = session_end(samples, after)
    assert end is not None, f"{label}: core_reset_req never fell after the run"
    problems = []
    if samples[end][SOC_OUT] == env.safe_out and samples[end][CORE_OUT] != env.safe_out:
        problems.append(f"edge {end}: soc_func_out still isolated when core_reset_req falls next")
    if samples[end - 1][SOC_OUT] != env.safe_out:
        problems.append(f"edge {end - 1}: soc_func_out not isolated before the session end")
    late = [e for e in range(end, len(samples)) if samples[e][WPO]]
    if late:
        problems.append(f"WPO nonzero after the session at edges {late[:5]}")
    # WPO[4] stays high until the marker, which an aborted session may never see
    marker = env.tester.marker_edge
    wrong = [e for e in range(after, end)
             if samples[e][WPO] >> 5 or (samples[e][WPO] >> 4 & 1) != int(marker is None or e < marker)]
    if wrong:
        problems.append(f"WPO[7:4] wrong before the session end at edges {wrong[:5]}, marker at {marker}")
    assert not problems, f"{label}: " + "; ".join(problems)
    return end


async def edt_run(env, run, result, words, cubes=None, label="EDT run", marker_offset=MARKER_MIN,
                  fault=None, arm_masks=None):
    """Programs, runs and checks one production-scan run against the model.

    Failed checks are collected in env.problems, so that one run reports every
    kind of mismatch and later runs still execute. Returns the numbers of care
    bits and WPO samples that matched.
    """
    env.set_fault(fault)
    await program_edt(env, run)
    await start_edt(env, words, marker_offset)
    await wait_session(env)
    arm_sets = [(0, mask) for mask in arm_masks] if arm_masks else None
    await env.wait_done(env.apb, arm_sets=arm_sets)
    await env.clk_cycles(4)
    env.tester.stop()
    env.set_fault(None)

    try:
        await env.check_verdict(env.apb, run, result, label)
    except AssertionError as error:
        env.problems.append(str(error))
        env.ring = None
    soft(env, env.check_trace, run, result, label)
    soft(env, check_entry, env, label)
    soft(env, check_spacing, env, run, label)
    checked = soft(env, check_care_bits, env, run, cubes or [], label) or 0
    folds = soft(env, check_folds, env, run, result, label) or 0
    soft(env, check_exit, env, label, env.tester.marker_edge + 1)
    return checked, folds


def soft(env, check, *args):
    try:
        return check(*args)
    except AssertionError as error:
        env.problems.append(str(error))
        return None


def finish(env):
    assert not env.problems, (f"{len(env.problems)} failed checks, first: {env.problems[0][:160]}\n"
                              + "\n".join(env.problems))


# =============================================================================
# Care bits, fold and verdict
# =============================================================================

async def cube_run(dut, density, windows, patterns, runs):
    env = await setup(dut)
    rng = random.Random(int(density * 1000) + env.num_chains)
    for index in range(runs):
        run = edt_config(env, windows, patterns)
        cubes, words, rejected = draw_cubes(env, rng, windows * patterns, density)
        run, result = edt_expect(env, run, words)
        assert result.passed
        assert sum(len(cube) for cube in cubes) > 0
        offset = MARKER_MIN + rng.randrange(0, 16) * index
        label = f"density {density:.0%} run {index}"
        checked, folds = await edt_run(env, run, result, words, cubes, label, marker_offset=offset)
        dut._log.info("%s: %d care bits and %d WPO samples checked clean, marker at A+%d, %d cube sets "
                      "not encodable", label, checked, folds, offset, rejected)
    finish(env)


@cocotb.test()
async def test_edt_sparse_cubes(dut):
    """Care bits at 5% of the cells reach their cells, and WPO follows the model."""
    await cube_run(dut, 0.05, windows=2, patterns=4, runs=2)


@cocotb.test()
async def test_edt_dense_cubes(dut):
    """Care bits at 15% of the cells, for builds with at most 16 chains."""
    await cube_run(dut, 0.15, windows=2, patterns=4, runs=2)


@cocotb.test()
async def test_edt_fault_verdict(dut):
    """A fault shows in FAIL_INFO and in the WPO stream as the model predicts."""
    env = await setup(dut)
    rng = random.Random(0xFA17)
    run = edt_config(env, windows=4, patterns=2)
    words = random_words(env, run, rng)
    run, good = edt_expect(env, run, words)
    assert good.passed
    await edt_run(env, run, good, words, label="good core")

    mask = env.x_mask()
    chains = [c for c in range(env.num_chains) if not mask >> c & 1]
    candidates = []
    for chain in chains[:8]:
        for cell in range(env.chain_length):
            for value in (0, 1):
                _, result = edt_expect(env, run, words, (chain, cell, value))
                if not result.passed:
                    candidates.append(((chain, cell, value), result))
    assert candidates, "no fault is detected by the model"
    partial = [c for c in candidates if c[1].fail_map != (1 << run.window_count) - 1]
    fault, result = (partial or candidates)[0]
    assert result.code == CODE_FAIL
    await edt_run(env, run, result, words, label=f"fault {fault}", fault=fault)
    dut._log.info("fault %s: FAIL_MAP 0x%x, first failing window %d", fault, result.fail_map, result.first_fail)

    await edt_run(env, run, good, words, label="fault removed")
    finish(env)


# =============================================================================
# Session entry and exit
# =============================================================================

@cocotb.test()
async def test_edt_session_edges(dut):
    """WPO outside a session, marker timing and a return to LBIST mode."""
    env = await setup(dut)
    rng = random.Random(0x5E55)
    tester = env.tester

    # idle with random WPI
    tester.start()
    await env.clk_cycles(64)
    tester.stop()
    busy = [e for e, s in enumerate(tester.samples) if s[WPO]]
    assert not busy, f"WPO nonzero while idle at edges {busy[:5]}"
    assert len({s[WPI] for s in tester.samples}) > 8, "WPI was not exercised while idle"

    # marker at the earliest edge and later
    for offset in (MARKER_MIN, MARKER_MIN + 1, MARKER_MIN + 13):
        run = edt_config(env, windows=1, patterns=3, settle=1 + offset % 6)
        words = random_words(env, run, rng)
        run, result = edt_expect(env, run, words)
        await edt_run(env, run, result, words, label=f"marker at A+{offset}", marker_offset=offset)
        status = await env.read_ok(env.apb, "STATUS")
        assert status_code(status) == CODE_PASS

    # back in LBIST mode no session runs
    lbist, expected = env.expect(env.run_config(windows=2, patterns=3, seed=0x1B157ED0))
    assert expected.passed
    tester.start()
    await env.full_run(env.apb, lbist, expected, label="LBIST after EDT")
    await env.clk_cycles(16)
    tester.stop()
    assert tester.session_start is None, "WPO[4] rose in an LBIST run"
    busy = [e for e, s in enumerate(tester.samples) if s[WPO]]
    assert not busy, f"WPO nonzero in an LBIST run at edges {busy[:5]}"

    # and back to EDT mode
    run = edt_config(env, windows=2, patterns=2)
    words = random_words(env, run, rng)
    run, result = edt_expect(env, run, words)
    await edt_run(env, run, result, words, label="EDT after LBIST")
    finish(env)


@cocotb.test()
async def test_edt_reload_mask(dut):
    """An armed boundary takes MASK_NEXT only, and a zero SEED is no error."""
    env = await setup(dut)
    rng = random.Random(0x4E10)
    mask = env.x_mask()
    masks = [mask, mask | 0x0F0F0F0F & ((1 << env.num_chains) - 1), mask]
    run = edt_config(env, windows=3, patterns=2, reload=True, masks=masks)
    words = random_words(env, run, rng)
    run, result = edt_expect(env, run, words)
    unmasked = mlb_model.simulate_edt_run(edt_config(env, windows=3, patterns=2), env.core_config(), words)
    assert result.passed
    assert result.signatures[1] != unmasked.signatures[1], "the mask change would go unseen"
    await edt_run(env, run, result, words, label="reload in EDT mode", arm_masks=masks[1:])
    finish(env)


# =============================================================================
# Abort
# =============================================================================

async def aborted_session(env, label, abort_at):
    """Aborts at the edge abort_at returns, then checks the exit and the code."""
    samples = env.tester.samples
    edge = await abort_at()
    status = await env.wait_done(env.apb)
    await env.clk_cycles(4)
    env.tester.stop()
    assert status_code(status) == CODE_ABORTED, f"{label}: CODE {status_code(status)}"
    assert not status & (ST_PASS | ST_FAIL | ST_BUSY), f"{label}: STATUS 0x{status:x}"
    assert not int(env.dut.lbist_pass.value) and not int(env.dut.lbist_fail.value), f"{label}: verdict pins set"

    free = first_free_run(samples, edge)
    assert free is not None, f"{label}: core_clk never ran free"
    extra = pulses(samples, edge + 1, free)
    shift_extra = [e for e in extra if samples[e - 1][SCAN_EN]]
    capture_extra = [e for e in extra if not samples[e - 1][SCAN_EN]]
    assert not capture_extra, f"{label}: capture pulses {capture_extra} after ABORT at edge {edge}"
    assert len(shift_extra) <= 1 and all(e <= edge + 4 for e in shift_extra), (
        f"{label}: shift pulses {shift_extra} after ABORT at edge {edge}")
    last = max([edge] + extra)
    assert free <= last + FREE_RUN_MAX + 2, f"{label}: core_clk free {free - last} edges after the last pulse"
    soft(env, check_exit, env, label, edge)
    env.ring = None
    return edge, free


@cocotb.test()
async def test_edt_abort_marker(dut):
    """ABORT while the session waits for the marker, with no marker and with a late one."""
    env = await setup(dut)
    rng = random.Random(0xAB01)
    run = edt_config(env, windows=1, patterns=4)
    words = random_words(env, run, rng)
    run, _ = edt_expect(env, run, words)

    # abort at A + wait + 2, with a marker one edge later in the last case
    for wait, send_marker in ((2, False), (MARKER_MIN + 10, False), (MARKER_MIN, True)):
        label = f"abort {wait + 2} edges into the session"
        await program_edt(env, run)
        await start_edt(env, words, marker_offset=wait + 3, send_marker=send_marker)
        start = await wait_session(env)

        async def abort_at(start=start, wait=wait):
            await wait_tester_edge(env, start + wait)
            return await raw_abort(env)

        edge, free = await aborted_session(env, label, abort_at)
        assert free <= edge + FREE_RUN_MAX + 2, f"{label}: exit began {free - edge} edges after ABORT"
        assert not env.tester.load_starts, f"{label}: a load began after ABORT"
        assert not send_marker or env.tester.marker_edge == edge + 1
        dut._log.info("%s: core_clk free at +%d", label, free - edge)

    words = random_words(env, run, rng)
    run, result = edt_expect(env, run, words)
    await edt_run(env, run, result, words, label="run after marker aborts")
    finish(env)


@cocotb.test()
async def test_edt_abort_load(dut):
    """ABORT inside the first load and inside a later load, at each phase of a shift cycle."""
    env = await setup(dut)
    rng = random.Random(0xAB02)
    length = env.chain_length
    run = edt_config(env, windows=1, patterns=6)
    words = random_words(env, run, rng)
    run, _ = edt_expect(env, run, words)

    for load, shift_offset in ((0, 4), (0, 6), (2, 5), (2, 6), (2, 7), (2, 4 * length)):
        label = f"abort in load {load} at R+{shift_offset}"
        await program_edt(env, run)
        await start_edt(env, words)
        await wait_session(env)

        async def abort_at(load=load, shift_offset=shift_offset):
            while len(env.tester.load_starts) <= load:
                await RisingEdge(dut.clk)
            # raw_abort executes two edges after it is called
            await wait_tester_edge(env, env.tester.load_starts[load] + shift_offset - 2)
            return await raw_abort(env)

        edge, free = await aborted_session(env, label, abort_at)
        loads = len(env.tester.load_starts)
        assert loads == load + 1, f"{label}: {loads} loads began"
        dut._log.info("%s: ABORT at edge %d, core_clk free at %d", label, edge, free)

    words = random_words(env, run, rng)
    run, result = edt_expect(env, run, words)
    await edt_run(env, run, result, words, label="run after load aborts")
    finish(env)


# =============================================================================
# Reset
# =============================================================================

@cocotb.test()
async def test_edt_reset_load(dut):
    """rst_n in each of the first eight cycles of the second load, then a good run."""
    env = await setup(dut)
    rng = random.Random(0x4E57)
    run = edt_config(env, windows=2, patterns=2, settle=2)
    words = random_words(env, run, rng)
    run, _ = edt_expect(env, run, words)

    for cycle in range(8):
        label = f"rst_n at R+{cycle} of the second load"
        await program_edt(env, run)
        await start_edt(env, words)
        await wait_session(env)
        while len(env.tester.load_starts) < 2:
            await RisingEdge(dut.clk)
        await wait_tester_edge(env, env.tester.load_starts[1] + cycle)
        dut.rst_n.value = 0
        await env.clk_cycles(6)
        dut.rst_n.value = 1
        status = await env.wait_idle()
        await env.clk_cycles(4)
        env.tester.stop()
        env.monitor.stop()
        env.ring = None
        assert status == 0, f"{label}: STATUS 0x{status:x} after reset"
        assert not int(dut.lbist_pass.value) and not int(dut.lbist_fail.value), f"{label}: verdict pins set"
        assert not int(dut.WPO.value), f"{label}: WPO 0x{int(dut.WPO.value):02x} after reset"
        assert len(env.tester.load_starts) == 2, f"{label}: {len(env.tester.load_starts)} loads began"

    words = random_words(env, run, rng)
    run, result = edt_expect(env, run, words)
    await edt_run(env, run, result, words, label="run after resets in a load")
    finish(env)
