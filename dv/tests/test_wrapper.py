# =============================================================================
# test_wrapper.py : 1500 wrapper paths and single resets at the top level
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from mlb_env import (
    CLK_PERIOD_PS, CMD_START, CODE_ERR_CHAIN_LENGTH, ID_VALUE, RACC_BUSY, RACC_WIDTH, REG, ST_BUSY,
    ST_DONE, ST_EXTEST_IN, ST_ISOLATE, WP_EXTEST_IN, WP_EXTEST_OUT, WRCK_PERIOD_PS, WS_BYPASS,
    WS_EXTEST_IN, WS_EXTEST_OUT, WS_ISOLATE_BYPASS, WS_PRELOAD, WS_REG_ACCESS,
    MlbEnv, SerialPort, status_code,
)
from mlb_env_extra import EdgeApb, EdgeRecorder, FunctionalPath, InputStirrer, WrapperChain, first_edge


# =============================================================================
# Helpers
# =============================================================================

async def setup(dut, seed, watchdog_cycles=300000, **kwargs):
    env = MlbEnv(dut, watchdog_cycles=watchdog_cycles)
    await env.start(**kwargs)
    env.path = FunctionalPath(dut, env.num_func_in, env.num_func_out)
    env.stirrer = InputStirrer(dut, env.num_func_in, seed)
    env.chain = WrapperChain(dut, env.serial, env.num_func_in, env.num_func_out)
    env.path.mode = "transparent"
    return env


async def switch(env, opcode, mode, update=None):
    """Loads an instruction with the path check paused over the update edge."""
    env.path.mode = None
    await env.serial.load_wir(opcode)
    if update is not None:
        env.path.update = update
    env.path.mode = mode


async def status_after_sync(env, cycles=8):
    await env.clk_cycles(cycles)
    return await env.read_ok(env.apb, "STATUS")


async def core_clk_rows(env, cycles):
    dut = env.dut
    rows = []
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        rows.append(int(dut.core_clk.value))
    await RisingEdge(dut.clk)
    return rows


async def frozen_inputs(env):
    """Stops the stirrer and returns the soc_func_in value it leaves."""
    env.stirrer.enabled = False
    await FallingEdge(env.dut.clk)
    await FallingEdge(env.dut.clk)
    return int(env.dut.soc_func_in.value)


class HoldCheck:
    """Called once per shift cycle: the functional outputs must not move."""

    def __init__(self, env, signal, value):
        self.signal = signal
        self.value = value
        self.errors = []

    def __call__(self, cycle):
        seen = int(self.signal.value)
        if seen != self.value and len(self.errors) < 4:
            self.errors.append(f"shift cycle {cycle}: {self.signal._name} 0x{seen:x}, update stage 0x{self.value:x}")


def random_vector(rng, env, avoid_out=()):
    while True:
        vector = rng.getrandbits(env.chain.length)
        outputs = vector >> env.num_func_in
        if outputs not in avoid_out and outputs != env.safe_out and outputs != 0:
            return vector


# =============================================================================
# Transparency under WIR and WBR activity
# =============================================================================

@cocotb.test()
async def test_wrapper_transparency(dut):
    env = await setup(dut, seed=0x7A01)
    serial = env.serial
    rng = random.Random(0x7A01)
    opcodes = [WS_BYPASS, WS_PRELOAD, WS_REG_ACCESS, 0x6, 0x7, 0xA, 0xB, 0xC, 0xD, 0xE, 0xF]
    for step in range(60):
        action = rng.choice(("wir", "wir", "scan", "scan", "racc", "wir_shift", "select_drop"))
        if action == "wir":
            await serial.load_wir(rng.choice(opcodes))
        elif action == "scan" and serial.instruction != WS_REG_ACCESS:
            await serial.scan_dr(rng.getrandbits(80), rng.randrange(1, 80), capture=rng.random() < 0.7,
                                 update=rng.random() < 0.6)
        elif action in ("scan", "racc"):
            await serial.select_racc()
            status = await serial.poll()
            if not status & RACC_BUSY:
                await serial.scan_dr(SerialPort.frame(0, REG["ID"], 0), RACC_WIDTH, capture=True, update=True)
        elif action == "wir_shift":
            await serial.cycle(1, capture=1)
            for _ in range(rng.randrange(1, 9)):
                await serial.cycle(1, shift=1, wsi=rng.getrandbits(1))
            await serial.cycle(0)
        else:
            await serial.cycle(1, capture=1)
            await serial.cycle(1, shift=1, wsi=0)
            await serial.cycle(1, shift=1, wsi=1)
            for _ in range(rng.randrange(1, 6)):
                await serial.cycle(0, shift=1, wsi=rng.getrandbits(1))
            # an update of a partial RACC frame would execute it
            await serial.cycle(0, update=int(serial.instruction != WS_REG_ACCESS))
            await serial.cycle(0)
        if step % 10 == 9:
            assert int(dut.WPO.value) == 0, f"step {step}: WPO 0x{int(dut.WPO.value):x} with no parallel instruction"
    await env.clk_cycles(10)
    env.path.assert_clean("transparent instructions")
    status = await env.read_ok(env.apb, "STATUS")
    assert not status & (ST_EXTEST_IN | ST_ISOLATE), f"STATUS 0x{status:x} after transparent instructions"
    rows = await core_clk_rows(env, 16)
    assert all(rows), "core_clk stopped under transparent instructions"
    dut._log.info("%d path checks, %d input and %d output changes", env.path.checks, env.path.in_changes,
                  env.path.out_changes)
    assert env.path.checks > 2000 and env.path.in_changes > 100 and env.path.out_changes > 100


# =============================================================================
# Inward EXTEST
# =============================================================================

@cocotb.test()
async def test_wrapper_extest_inward(dut):
    env = await setup(dut, seed=0x7A02)
    chain = env.chain
    rng = random.Random(0x7A02)

    # preload, still transparent
    await env.serial.load_wir(WS_PRELOAD)
    first = random_vector(rng, env)
    await chain.scan(first)
    await env.clk_cycles(20)
    env.path.assert_clean("preload")

    await switch(env, WS_EXTEST_IN, "extest_in", chain.split(first))
    status = await status_after_sync(env)
    assert status & ST_EXTEST_IN and not status & ST_ISOLATE, f"STATUS 0x{status:x} under WS_EXTEST_IN"
    rows = await core_clk_rows(env, 32)
    assert not any(rows), "core_clk runs under inward EXTEST outside a run"

    # two captures of a static core agree
    soc_in = await frozen_inputs(env)
    core_out = int(dut.core_func_out.value)
    hold = HoldCheck(env, dut.core_func_in, chain.split(first)[0])
    captured = [chain.split(await chain.scan(rng.getrandbits(chain.length), update=False, watch=hold))
                for _ in range(2)]
    assert captured[0] == captured[1], f"two captures differ {captured}"
    assert captured[0] == (soc_in, core_out), (
        f"captured inputs 0x{captured[0][0]:x} outputs 0x{captured[0][1]:x}, "
        f"expected 0x{soc_in:x} and 0x{core_out:x}"
    )
    assert not hold.errors, f"update stage moved during shift: {hold.errors}"
    assert int(dut.core_func_out.value) == core_out, "core outputs moved with core_clk stopped"

    # new update values, held during the shift
    env.stirrer.enabled = True
    second = random_vector(rng, env)
    env.path.mode = None
    hold = HoldCheck(env, dut.core_func_in, chain.split(first)[0])
    await chain.scan(second, watch=hold)
    assert not hold.errors, f"update stage moved during shift: {hold.errors}"
    env.path.update = chain.split(second)
    env.path.mode = "extest_in"
    await env.clk_cycles(40)
    env.path.assert_clean("inward EXTEST")

    # back to bypass
    await switch(env, WS_BYPASS, "transparent")
    status = await status_after_sync(env)
    assert not status & ST_EXTEST_IN, f"EXTEST_IN still set, STATUS 0x{status:x}"
    rows = await core_clk_rows(env, 16)
    assert all(rows), "core_clk not free after inward EXTEST"
    await env.clk_cycles(20)
    env.path.assert_clean("bypass after inward EXTEST")


@cocotb.test()
async def test_wrapper_extest_inward_run(dut):
    env = await setup(dut, seed=0x7A0A)
    env.path.mode = None
    await env.serial.load_wir(WS_EXTEST_IN)
    status = await status_after_sync(env)
    assert status & ST_EXTEST_IN, f"STATUS 0x{status:x} under WS_EXTEST_IN"
    names = ("core_clk", "core_scan_en", "quiesce_req", "core_reset_req", "irq")
    recorder = EdgeRecorder(dut, names, env.safe_out)

    # a refused START moves nothing
    recorder.start()
    await env.write_ok(env.apb, "SEED", 0x5EED0E57)
    await env.write_ok(env.apb, "CHAIN_LENGTH", 0)
    await env.write_ok(env.apb, "CMD", CMD_START)
    await env.clk_cycles(20)
    rows = recorder.stop()
    status = await env.read_ok(env.apb, "STATUS")
    assert status & ST_DONE and status_code(status) == CODE_ERR_CHAIN_LENGTH, f"STATUS 0x{status:x}"
    moved = [e for e, row in enumerate(rows) if row["core_clk"] or row["quiesce_req"] or row["isolated"]]
    assert not moved, f"refused START moved the core side at edges {moved[:8]}"

    # a run keeps core_clk free through its handshakes
    run, result = env.expect(env.run_config(windows=1, patterns=1, settle=2, seed=0x5EED0E57, chain_length=4))
    recorder.start()
    await env.full_run(env.apb, run, result, label="run under inward EXTEST")
    await env.clk_cycles(24)
    rows = recorder.stop()
    request = first_edge(rows, "quiesce_req", 1)
    isolate = first_edge(rows, "isolated", 1)
    reset = first_edge(rows, "core_reset_req", 1, isolate or 0)
    done = first_edge(rows, "irq", 1, reset or 0)
    assert None not in (request, isolate, reset, done), f"edges {request}, {isolate}, {reset}, {done}"
    pulses = [e for e, row in enumerate(rows) if row["core_clk"]]
    dut._log.info("quiesce_req %d, isolate %d, core_reset_req %d, DONE %d, pulses %d to %d", request, isolate,
                  reset, done, pulses[0], pulses[-1])
    early = [e for e in pulses if e <= request]
    assert not early, f"core_clk pulses at {early} before quiesce_req rose at edge {request}"
    entry = [e for e in range(request + 1, isolate + 2) if not rows[e]["core_clk"]]
    assert not entry, f"core_clk stopped at edges {entry[:8]} of the entry (quiesce_req {request}, isolate {isolate})"
    assert not rows[isolate + 2]["core_clk"], f"core_clk pulse two edges after isolate rose at {isolate}"
    exit_stops = [e for e in range(reset + 1, done + 1) if not rows[e]["core_clk"]]
    assert not exit_stops, f"core_clk stopped at edges {exit_stops[:8]} of the exit (request {reset}, DONE {done})"
    late = [e for e in pulses if e > done]
    assert not late, f"core_clk pulses at {late[:8]} after DONE at edge {done}"
    status = await env.read_ok(env.apb, "STATUS")
    assert status & ST_EXTEST_IN and not status & ST_BUSY, f"STATUS 0x{status:x} after the run"


@cocotb.test()
async def test_wrapper_extest_inward_reset(dut):
    env = await setup(dut, seed=0x7A0B)
    env.path.mode = None
    env.core_reset.rise_delay = 6
    await env.serial.load_wir(WS_EXTEST_IN)
    status = await status_after_sync(env)
    assert status & ST_EXTEST_IN, f"STATUS 0x{status:x} under WS_EXTEST_IN"
    rows = await core_clk_rows(env, 16)
    assert not any(rows), "core_clk runs under inward EXTEST before rst_n"

    # the release handshake runs core_clk free until the controller is idle
    dut.rst_n.value = 0
    await env.clk_cycles(8)
    recorder = EdgeRecorder(dut, ("core_clk", "core_reset_req", "core_reset_ack"))
    recorder.start()
    dut.rst_n.value = 1
    await env.clk_cycles(80)
    rows = recorder.stop()
    answer = first_edge(rows, "core_reset_ack", 1)
    fall = first_edge(rows, "core_reset_ack", 0, answer)
    assert None not in (answer, fall), f"release acknowledge edges {answer}, {fall}"
    stops = [e for e in range(0, fall + 4) if not rows[e]["core_clk"]]
    assert not stops, f"core_clk stopped at edges {stops[:8]} of the release (acknowledge {answer} to {fall})"
    late = [e for e in range(fall + 4, len(rows)) if rows[e]["core_clk"]]
    assert not late, f"core_clk pulses at {late[:8]} after the release ended (acknowledge fell at {fall})"
    status = await env.read_ok(env.apb, "STATUS")
    assert status & ST_EXTEST_IN and not status & ST_BUSY, f"STATUS 0x{status:x} after the release"


# =============================================================================
# Outward EXTEST
# =============================================================================

@cocotb.test()
async def test_wrapper_extest_outward(dut):
    env = await setup(dut, seed=0x7A03)
    chain = env.chain
    rng = random.Random(0x7A03)

    await env.serial.load_wir(WS_PRELOAD)
    first = random_vector(rng, env)
    await chain.scan(first)
    await switch(env, WS_EXTEST_OUT, "extest_out", chain.split(first))
    changes = env.path.out_changes
    status = await status_after_sync(env, 60)
    assert not status & (ST_EXTEST_IN | ST_ISOLATE), f"STATUS 0x{status:x} under WS_EXTEST_OUT"
    rows = await core_clk_rows(env, 16)
    assert all(rows), "core_clk stopped under outward EXTEST"
    assert env.path.out_changes > changes, "core outputs never changed, so outward EXTEST was not tested"

    # input cells capture soc_func_in
    soc_in = await frozen_inputs(env)
    hold = HoldCheck(env, dut.soc_func_out, chain.split(first)[1])
    captured = chain.split(await chain.scan(rng.getrandbits(chain.length), update=False, watch=hold))
    assert captured[0] == soc_in, f"input cells captured 0x{captured[0]:x}, soc_func_in 0x{soc_in:x}"
    assert not hold.errors, f"update stage moved during shift: {hold.errors}"

    # new update values
    env.stirrer.enabled = True
    second = random_vector(rng, env, avoid_out=(chain.split(first)[1],))
    env.path.mode = None
    hold = HoldCheck(env, dut.soc_func_out, chain.split(first)[1])
    await chain.scan(second, watch=hold)
    assert not hold.errors, f"update stage moved during shift: {hold.errors}"
    env.path.update = chain.split(second)
    env.path.mode = "extest_out"
    await env.clk_cycles(60)
    env.path.assert_clean("outward EXTEST")

    await switch(env, WS_BYPASS, "transparent")
    await env.clk_cycles(30)
    env.path.assert_clean("bypass after outward EXTEST")


# =============================================================================
# Parallel configuration
# =============================================================================

@cocotb.test()
async def test_wrapper_parallel(dut):
    env = await setup(dut, seed=0x7A04)
    chain = env.chain
    rng = random.Random(0x7A04)
    assert chain.length % 8 == 0

    # inward: capture over WPO, update from WPI
    env.path.mode = None
    await env.serial.load_wir(WP_EXTEST_IN)
    status = await status_after_sync(env)
    assert status & ST_EXTEST_IN, f"EXTEST_IN clear under WP_EXTEST_IN, STATUS 0x{status:x}"
    rows = await core_clk_rows(env, 16)
    assert not any(rows), "core_clk runs under WP_EXTEST_IN outside a run"
    soc_in = await frozen_inputs(env)
    core_out = int(dut.core_func_out.value)
    first = random_vector(rng, env)
    seen = await chain.parallel_scan(first)
    assert chain.split(seen) == (soc_in, core_out), (
        f"WPO showed inputs 0x{chain.split(seen)[0]:x} outputs 0x{chain.split(seen)[1]:x}, "
        f"expected 0x{soc_in:x} and 0x{core_out:x}"
    )
    env.path.update = chain.split(first)
    env.path.mode = "extest_in"
    env.stirrer.enabled = True
    await env.clk_cycles(30)

    # WSO shows WBY under a parallel instruction
    pattern = [1, 1, 0, 1, 0, 0, 1, 0, 1]
    out = [await env.serial.cycle(0, shift=1, wsi=bit) for bit in pattern]
    await env.serial.cycle(0)
    assert out[1:] == pattern[:-1], f"WSO {out} for WSI {pattern} under WP_EXTEST_IN, WBY expected"

    # the shift stage round trip, with the update stage held
    second = random_vector(rng, env)
    hold = HoldCheck(env, dut.core_func_in, chain.split(first)[0])
    await chain.parallel_scan(second, capture=False, update=False, watch=hold)
    seen = await chain.parallel_scan(first, capture=False, update=False, watch=hold)
    assert seen == second, f"segments returned 0x{seen:x}, shifted in 0x{second:x}"
    assert not hold.errors, f"update stage moved during parallel shift: {hold.errors}"
    env.path.assert_clean("WP_EXTEST_IN")

    # outward
    await switch(env, WP_EXTEST_OUT, None)
    third = random_vector(rng, env, avoid_out=(chain.split(first)[1],))
    await chain.parallel_scan(third)
    env.path.update = chain.split(third)
    env.path.mode = "extest_out"
    status = await status_after_sync(env, 40)
    assert not status & ST_EXTEST_IN, f"EXTEST_IN set under WP_EXTEST_OUT, STATUS 0x{status:x}"
    env.path.assert_clean("WP_EXTEST_OUT")

    await switch(env, WS_BYPASS, "transparent")
    await env.clk_cycles(20)
    assert int(dut.WPO.value) == 0, "WPO not zero after leaving the parallel instructions"
    env.path.assert_clean("bypass after the parallel instructions")


# =============================================================================
# Isolating bypass
# =============================================================================

@cocotb.test()
async def test_wrapper_isolate_bypass(dut):
    env = await setup(dut, seed=0x7A05)
    serial = env.serial
    await switch(env, WS_ISOLATE_BYPASS, "isolate_bypass")
    status = await status_after_sync(env)
    assert status & ST_ISOLATE and not status & ST_EXTEST_IN, f"STATUS 0x{status:x} under WS_ISOLATE_BYPASS"

    # WBY captures zero and delays WSI by one cycle
    pattern = [1, 0, 1, 1, 1, 0, 0, 1]
    await serial.cycle(0, capture=1)
    out = [await serial.cycle(0, shift=1, wsi=bit) for bit in pattern]
    await serial.cycle(0)
    assert out == [0] + pattern[:-1], f"WSO {out} for WSI {pattern}, WBY expected"
    await env.clk_cycles(50)
    env.path.assert_clean("isolating bypass")

    await switch(env, WS_BYPASS, "transparent")
    status = await status_after_sync(env)
    assert not status & ST_ISOLATE, f"ISOLATE still set, STATUS 0x{status:x}"
    await env.clk_cycles(20)
    env.path.assert_clean("bypass after the isolating bypass")


# =============================================================================
# Isolation during a run
# =============================================================================

@cocotb.test()
async def test_wrapper_run_isolation(dut):
    env = await setup(dut, seed=0x7A06)
    chain = env.chain
    rng = random.Random(0x7A06)
    env.path.mode = None
    run, result = env.expect(env.run_config(windows=2, patterns=12, seed=0x150A7E01))
    await env.program(env.apb, run)
    await env.start_run(env.apb)

    # preload during the run must not reach the outputs
    await env.serial.load_wir(WS_PRELOAD)
    preload = random_vector(rng, env)
    await chain.scan(preload)
    await env.wait_done(env.apb)
    await env.check_verdict(env.apb, run, result, "run with a preload")
    trace = env.check_trace(run, result, "run with a preload")
    samples = env.monitor.samples
    bad = [e for e in range(trace.stop_edge, trace.exit_edge) if samples[e][4] != env.safe_out]
    assert not bad, f"soc_func_out not SAFE_OUT at edges {bad[:5]} of the run"

    # preload then EXTEST after the run
    await switch(env, WS_EXTEST_OUT, "extest_out", chain.split(preload))
    await env.clk_cycles(40)
    env.path.assert_clean("outward EXTEST from values preloaded during a run")
    await switch(env, WS_BYPASS, "transparent")
    await env.clk_cycles(20)
    env.path.assert_clean("bypass after the run")


# =============================================================================
# Single resets in mid-traffic
# =============================================================================

@cocotb.test()
async def test_wrstn_mid_run(dut):
    env = await setup(dut, seed=0x7A07)
    serial = env.serial
    env.path.mode = None
    run, result = env.expect(env.run_config(windows=2, patterns=30, seed=0x3E570001))
    await env.program(env.apb, run)
    await env.start_run(env.apb)
    await serial.load_wir(WS_EXTEST_IN)
    await serial.reset(cycles=1)

    # bypass in the first WRCK cycles after WRSTN
    pattern = [1, 0, 0, 1, 1, 0, 1]
    out = [await serial.cycle(0, shift=1, wsi=bit) for bit in pattern]
    assert out[1:] == pattern[:-1], f"WSO {out} after WRSTN, WBY expected"
    data, error = await serial.read(REG["ID"])
    assert not error and data == ID_VALUE, f"1500 read after WRSTN in a run: 0x{data:08x} error {error}"
    status = await env.read_ok(env.apb, "STATUS")
    assert status & ST_BUSY and not status & ST_EXTEST_IN, f"STATUS 0x{status:x} after WRSTN in a run"

    await env.wait_done(env.apb)
    await env.check_verdict(env.apb, run, result, "run with WRSTN")
    env.check_trace(run, result, "run with WRSTN")
    env.path.mode = "transparent"
    await env.clk_cycles(20)
    env.path.assert_clean("transparent after a run with WRSTN")


@cocotb.test()
async def test_wrstn_mid_access(dut):
    env = await setup(dut, seed=0x7A08)
    serial = env.serial
    rng = random.Random(0x7A08)
    outcomes = []
    for delay in range(8):
        old = rng.getrandbits(32) | 1
        new = rng.getrandbits(32) | 1
        await env.write_ok(env.apb, "SEED", old)
        await serial.select_racc()
        await serial.scan_dr(SerialPort.frame(1, REG["SEED"], new), RACC_WIDTH, capture=True, update=False)
        await serial.cycle(0, update=1)
        await serial.idle(delay)
        if delay % 4 == 3:
            env.clocks.stop_wrck()
            await serial.reset(cycles=1)
            await env.clocks.start_wrck(1700 * delay)
        else:
            await serial.reset(cycles=1)

        # first WRCK cycles after WRSTN: a new instruction and an access
        out = await serial.load_wir(WS_REG_ACCESS)
        assert out == 0b0001, f"delay {delay}: WIR captured {out:04b} after WRSTN"
        seed = await env.read_ok(env.apb, "SEED")
        assert seed in (old, new), f"delay {delay}: SEED 0x{seed:08x} is neither value"
        data, error = await serial.read(REG["SEED"])
        assert not error and data == seed, f"delay {delay}: 1500 read 0x{data:08x} error {error}, SEED 0x{seed:08x}"
        outcomes.append(seed == new)
        final = rng.getrandbits(32) | 1
        assert await serial.write(REG["SEED"], final) == 0, f"delay {delay}: 1500 write after WRSTN failed"
        assert await env.read_ok(env.apb, "SEED") == final
    dut._log.info("access executed before WRSTN at delays: %s", [d for d, hit in enumerate(outcomes) if hit])
    env.path.assert_clean("register access with WRSTN")


async def wrstn_after_update(dut, seed, clk_period_ps, delays_ps):
    """WRSTN falls each delay after a SEED write's UpdateWR edge and rises one WRCK cycle later."""
    env = await setup(dut, seed=seed, watchdog_cycles=2000000, wrck_phase_ps=700, clk_period_ps=clk_period_ps)
    serial = env.serial
    rng = random.Random(seed)
    withdrawn_executed = []
    for delay in delays_ps:
        old = rng.getrandbits(32) | 1
        new = old ^ (rng.getrandbits(31) << 1 | 2)
        await env.write_ok(env.apb, "SEED", old)
        await serial.select_racc()
        await serial.scan_dr(SerialPort.frame(1, REG["SEED"], new), RACC_WIDTH, capture=True, update=False)
        await serial.cycle(0, update=1)

        # WRSTN is synchronous to WRCK, so it falls and rises the same time after a WRCK edge
        async def pulse():
            await Timer(delay % WRCK_PERIOD_PS, unit="ps")
            dut.WRSTN.value = 0
            await RisingEdge(dut.WRCK)
            await Timer(delay % WRCK_PERIOD_PS, unit="ps")
            dut.WRSTN.value = 1

        cycles = delay // WRCK_PERIOD_PS
        await serial.idle(cycles)
        task = cocotb.start_soon(pulse())
        await serial.idle(2)
        await task
        serial.instruction = WS_BYPASS

        label = f"clk {clk_period_ps} ps, WRSTN {delay} ps after UpdateWR"
        out = await serial.load_wir(WS_REG_ACCESS)
        assert out == 0b0001, f"{label}: WIR captured {out:04b}"
        status = await serial.poll()
        assert status == 0, f"{label}: first RACC capture 0x{status:010x}, expected all clear"
        seed_now = await env.read_ok(env.apb, "SEED")
        assert seed_now in (old, new), f"{label}: SEED 0x{seed_now:08x} is neither 0x{old:08x} nor 0x{new:08x}"
        if delay > clk_period_ps:
            assert seed_now == new, f"{label}: access not executed"
        else:
            withdrawn_executed.append(seed_now == new)

        # next access
        data, error = await serial.read(REG["SEED"])
        assert not error and data == seed_now, f"{label}: 1500 read 0x{data:08x} error {error}"
        final = rng.getrandbits(32) | 1
        assert await serial.write(REG["SEED"], final) == 0, f"{label}: 1500 write refused"
        assert await env.read_ok(env.apb, "SEED") == final, f"{label}: 1500 write lost"
    assert any(withdrawn_executed), "no request withdrawn by WRSTN reached the clk side"
    dut._log.info("withdrawn requests executed: %d of %d", sum(withdrawn_executed), len(withdrawn_executed))
    env.path.assert_clean("register access with WRSTN after UpdateWR")


@cocotb.test()
async def test_wrstn_after_update(dut):
    """Rated clocks, WRSTN within the WRCK input delays after the update and one WRCK cycle later."""
    delays = list(range(400, 6001, 200)) + list(range(WRCK_PERIOD_PS + 400, WRCK_PERIOD_PS + 6001, 1400))
    await wrstn_after_update(dut, 0x7A0A, CLK_PERIOD_PS, delays)


@cocotb.test()
async def test_wrstn_after_update_slow_clk(dut):
    """clk at 80 MHz, so that the same delays fall within one or two clk cycles."""
    delays = [cycles * WRCK_PERIOD_PS + offset for cycles in (0, 1) for offset in range(400, 6001, 400)]
    await wrstn_after_update(dut, 0x7A0B, 12500, delays)


@cocotb.test()
async def test_rst_n_apb_burst(dut):
    env = await setup(dut, seed=0x7A09)
    env.path.mode = None
    apb = EdgeApb(dut)
    rng = random.Random(0x7A09)
    for trial, (start_after, low_cycles) in enumerate(((3, 5), (6, 9), (2, 3))):
        edges = {}

        async def pulse():
            while apb.edges < begin + start_after * 3:
                await RisingEdge(dut.clk)
            dut.rst_n.value = 0
            edges["fall"] = apb.edges
            preadies = []
            for _ in range(low_cycles):
                await RisingEdge(dut.clk)
                await ReadOnly()
                preadies.append(int(dut.PREADY.value))
            await RisingEdge(dut.clk)
            dut.rst_n.value = 1
            edges["rise"] = apb.edges
            edges["pready"] = preadies

        begin = apb.edges
        cocotb.start_soon(pulse())
        done = []
        for index in range(12):
            value = rng.getrandbits(32)
            error, edge = await apb.write(REG["SEED"], value)
            done.append((edge, error, value))
        label = f"trial {trial}"
        assert "rise" in edges, f"{label}: reset pulse did not finish inside the burst"
        fall, rise = edges["fall"], edges["rise"]
        assert not any(edges["pready"][2:]), f"{label}: PREADY high in the synchronized reset {edges['pready']}"
        held = [edge for edge, _, _ in done if fall + 3 <= edge <= rise + 1]
        assert not held, f"{label}: transfers completed at edges {held} inside the reset ({fall} to {rise})"
        assert all(error == 0 for _, error, _ in done), f"{label}: SEED write refused in the burst"

        # the last write after the reset stays, every earlier one is lost
        after = [value for edge, _, value in done if edge > rise]
        want = after[-1] if after else 0
        seed, error, _ = await apb.read(REG["SEED"])
        assert error == 0 and seed == want, f"{label}: SEED 0x{seed:08x}, expected 0x{want:08x}"
        ident, error, _ = await apb.read(REG["ID"])
        assert error == 0 and ident == ID_VALUE
        await env.wait_idle()

    # a write that starts in the first cycle after rst_n rises completes against reset values
    await apb.write(REG["IRQ_EN"], 0x3)
    dut.rst_n.value = 0
    await env.clk_cycles(5)
    dut.rst_n.value = 1
    error, _, _ = await apb.transfer(1, REG["SEED"], 0x5EED5EED, at_edge=True)
    assert error == 0, "write in the first cycle after rst_n refused"
    irq_enable, _, _ = await apb.read(REG["IRQ_EN"])
    seed, _, _ = await apb.read(REG["SEED"])
    assert irq_enable == 0, f"IRQ_EN 0x{irq_enable:x} after rst_n, reset value 0"
    assert seed == 0x5EED5EED, f"SEED 0x{seed:08x}, the write issued right after rst_n was lost"
    await env.wait_idle()
