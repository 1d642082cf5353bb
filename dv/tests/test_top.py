# =============================================================================
# test_top.py : top-level tests of the LBIST controller
# =============================================================================

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mlb_env import (
    apb_raw_write,
    CMD_ABORT, CMD_ARM, CMD_START, CODE_ABORTED, CODE_ERR_CHAIN_LENGTH,
    CODE_ERR_MODE, CODE_ERR_SETTLE, CODE_ERR_WINDOW_COUNT,
    CODE_ERR_WINDOW_PATTERNS, CODE_ERR_ZERO_SEED, CODE_PASS, CTRL_MODE,
    ID_VALUE, IRQ_DONE, RACC_BUSY, RACC_DONE, RACC_ERROR,
    RACC_OVERRUN, RACC_WIDTH, REG, ST_ARMED, ST_BUSY, ST_DONE, ST_EXTEST_IN,
    ST_FAIL, ST_ISOLATE, ST_PASS, ST_RELOADED, WRCK_PERIOD_PS, WS_BYPASS,
    WS_EXTEST_IN, WS_REG_ACCESS, MlbEnv, SerialPort, status_code,
)
from mlb_env_extra import EdgeRecorder, first_edge


# =============================================================================
# Helpers
# =============================================================================

async def setup(dut, **kwargs):
    env = MlbEnv(dut, watchdog_cycles=kwargs.pop("watchdog_cycles", 400000))
    await env.start(**kwargs)
    return env


def pick_fault(env, run, chains, cells, values=(1, 0)):
    """First fault of the candidates that the model says this run detects."""
    for chain in chains:
        for cell in cells:
            for value in values:
                fault = (chain, cell, value)
                _, result = env.expect(run, fault)
                if not result.passed:
                    return fault, result
    raise AssertionError("no candidate fault is detected by the model, so the test would prove nothing")


def unmasked_chains(env):
    mask = env.x_mask()
    return [c for c in range(env.num_chains) if not mask >> c & 1]


async def wait_edge(env, index):
    while True:
        await RisingEdge(env.dut.clk)
        if len(env.monitor.samples) >= index:
            return


async def wait_signal(env, signal, value, max_cycles=20000):
    for cycle in range(max_cycles):
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if int(signal.value) == value:
            await RisingEdge(env.dut.clk)
            return cycle
    raise AssertionError(f"{signal._name} never became {value}")


async def first_load_edge(env, max_cycles=20000):
    for _ in range(max_cycles):
        await RisingEdge(env.dut.clk)
        samples = env.monitor.samples
        for e in range(max(1, len(samples) - 2), len(samples)):
            if samples[e][1] and not samples[e - 1][1]:
                return e
    raise AssertionError("first load never began")


async def sample_cycles(env, cycles, fields):
    """Samples the named signals after each of the next clk edges."""
    dut = env.dut
    rows = []
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        rows.append({name: int(getattr(dut, name).value) for name in fields})
    await RisingEdge(dut.clk)
    return rows


# =============================================================================
# Runs over the 1500 register access
# =============================================================================

@cocotb.test()
async def test_racc_run_good(dut):
    env = await setup(dut)
    run, result = env.expect(env.run_config(windows=4, patterns=8, seed=0x5EED0001))
    assert result.passed
    apb_before = len(env.apb.completions)
    await env.full_run(env.serial, run, result, label="good core over 1500")
    assert len(env.apb.completions) == apb_before, "APB was used in a 1500-only run"
    dut._log.info("1500 run passed, signatures %s", [hex(s) for s in result.signatures])


@cocotb.test()
async def test_racc_run_fault(dut):
    env = await setup(dut)
    run = env.run_config(windows=4, patterns=8, seed=0x5EED0002)
    run, _ = env.expect(run)
    fault, result = pick_fault(env, run, unmasked_chains(env)[3:6], range(env.chain_length))
    apb_before = len(env.apb.completions)
    await env.full_run(env.serial, run, result, fault=fault, label=f"fault {fault} over 1500")
    assert len(env.apb.completions) == apb_before, "APB was used in a 1500-only run"
    dut._log.info("fault %s: fail map 0x%x first %d", fault, result.fail_map, result.first_fail)


# =============================================================================
# Pattern count, chain lengths and ring use
# =============================================================================

@cocotb.test()
async def test_patterns_128(dut):
    env = await setup(dut)
    for windows, patterns, weight in ((4, 32, 0), (16, 8, 0xE4E4)):
        run, result = env.expect(env.run_config(windows=windows, patterns=patterns, weight=weight,
                                                seed=0xC0FFEE00 + windows))
        assert result.passed
        trace = await env.full_run(env.apb, run, result, label=f"W={windows} P={patterns}")
        dut._log.info("W=%d P=%d: %d loads cross-checked against the model", windows, patterns, len(trace.loads))


@cocotb.test()
async def test_last_cell_fault(dut):
    env = await setup(dut)
    length = env.chain_length
    run, good = env.expect(env.run_config(windows=2, patterns=8, seed=0x0BADCE11))
    assert good.passed
    await env.full_run(env.apb, run, good, label="no fault")
    fault, result = pick_fault(env, run, unmasked_chains(env), [length - 1])
    await env.full_run(env.apb, run, result, fault=fault, label=f"last-cell fault {fault}")
    dut._log.info("L=%d fault %s fails with map 0x%x", length, fault, result.fail_map)
    await env.full_run(env.apb, run, good, label="fault removed")


@cocotb.test()
async def test_ring_partial_rewrite(dut):
    env = await setup(dut)
    run16, result16 = env.expect(env.run_config(windows=16, patterns=2, seed=0x16161616))
    await env.full_run(env.apb, run16, result16, label="16 windows")
    run4, result4 = env.expect(env.run_config(windows=4, patterns=3, seed=0x44444444))
    await env.full_run(env.apb, run4, result4, ring_words=list(run4.expected), label="4 windows, 4 words written")


@cocotb.test()
async def test_reload_arm(dut):
    env = await setup(dut)
    chains = env.num_chains
    x_mask = env.x_mask()
    rng = random.Random(7)
    for patterns in (1, 3):
        seeds = [rng.getrandbits(32) | 1 for _ in range(4)]
        masks = [x_mask | (rng.getrandbits(chains) & rng.getrandbits(chains)) for _ in range(4)]
        run, result = env.expect(env.run_config(windows=4, patterns=patterns, reload=True, seeds=seeds, masks=masks))
        assert result.passed
        trace = await env.full_run(env.apb, run, result, label=f"reload P={patterns}")
        assert not (await env.read_ok(env.apb, "STATUS")) & ST_ARMED, "ARMED left set after the run"
        dut._log.info("reload run with P=%d passed, %d captures", patterns, len(trace.captures))


@cocotb.test()
async def test_no_mask_x_known(dut):
    """Known X-source values let an unmasked run pass against the model."""
    env = await setup(dut)
    run, result = env.expect(env.run_config(windows=2, patterns=16, mask=0, seed=0xA5A5F00D))
    assert result.passed
    await env.full_run(env.apb, run, result, label="unmasked, X sources known")


# =============================================================================
# Back-to-back runs and abort
# =============================================================================

@cocotb.test()
async def test_back_to_back(dut):
    env = await setup(dut)
    for index, seed in enumerate((0x11111111, 0x22222222, 0x22222222)):
        run, result = env.expect(env.run_config(windows=2, patterns=5, seed=seed))
        await env.full_run(env.apb, run, result, label=f"back-to-back run {index}")
    run, result = env.expect(env.run_config(windows=1, patterns=7, seed=0x33333333))
    for index in range(2):
        await env.full_run(env.apb, run, result, label=f"repeat run {index}")


@cocotb.test()
async def test_run_after_abort(dut):
    env = await setup(dut)
    run, _ = env.expect(env.run_config(windows=1, patterns=2000, seed=0x0AB0A7ED))
    await env.program(env.apb, run)
    await env.start_run(env.apb)
    await first_load_edge(env)
    await env.clk_cycles(200)
    await env.write_ok(env.apb, "CMD", CMD_ABORT)
    status = await env.wait_done(env.apb)
    assert status_code(status) == CODE_ABORTED, f"CODE {status_code(status)} after abort"
    assert not status & (ST_PASS | ST_FAIL), "abort set PASS or FAIL"
    assert not int(dut.lbist_pass.value) and not int(dut.lbist_fail.value)
    env.ring = None
    run, result = env.expect(env.run_config(windows=3, patterns=4, seed=0x600DF00D))
    await env.full_run(env.apb, run, result, label="run after abort")


@cocotb.test()
async def test_abort_phases(dut):
    """ABORT completing at every edge of one pattern period."""
    env = await setup(dut)
    length = env.chain_length
    settle = 2
    period = 4 * length + settle + 2
    run, _ = env.expect(env.run_config(windows=1, patterns=50, settle=settle, seed=0xAB0B7000))
    problems = []
    for offset in range(period):
        await env.program(env.apb, run)
        await env.start_run(env.apb)
        first = await first_load_edge(env)
        target = first + 2 * period + offset
        await wait_edge(env, target - 2)
        await apb_raw_write(env, REG["CMD"], CMD_ABORT)
        status = await env.wait_done(env.apb)
        assert status_code(status) == CODE_ABORTED, f"offset {offset}: CODE {status_code(status)}"
        samples = env.monitor.samples
        pulse = [s[0] for s in samples]
        enable = [s[1] for s in samples]
        free = next((e for e in range(target + 1, len(samples) - 2) if pulse[e] and pulse[e + 1] and pulse[e + 2]), None)
        assert free is not None, f"offset {offset}: core_clk never ran free after the abort"
        extra = [e for e in range(target + 1, free) if pulse[e]]
        low = [e for e in range(first + 1, free) if pulse[e] and not enable[e - 1]]
        runs = []
        for e in low:
            if runs and runs[-1][-1] == e - 1:
                runs[-1].append(e)
            else:
                runs.append([e])
        # a launch right before the exit has its capture pulse as the first free-running pulse
        if runs and len(runs[-1]) == 1 and runs[-1][0] == free - 1:
            runs[-1].append(free)
        if any(len(r) != 2 for r in runs):
            problems.append(f"offset {offset}: capture pulses split {runs}")
        shift_extra = [e for e in extra if enable[e - 1]]
        capture_extra = [e for e in extra if not enable[e - 1]]
        if len(shift_extra) > 1 or (shift_extra and shift_extra[0] > target + 4):
            problems.append(f"offset {offset}: shift pulses {shift_extra} after ABORT at edge {target}")
        if shift_extra and capture_extra:
            problems.append(f"offset {offset}: shift and capture pulses after ABORT {extra}")
        if len(capture_extra) == 2 and enable[target]:
            problems.append(f"offset {offset}: new capture {capture_extra} started after ABORT in a load")
        last = max([target] + extra)
        if free > last + 8:
            problems.append(f"offset {offset}: exit began {free - last} edges after the last pulse")
    assert not problems, "\n".join(problems)
    env.ring = None
    run, result = env.expect(env.run_config(windows=1, patterns=4, seed=0x600DF00D))
    await env.full_run(env.apb, run, result, label="run after aborts")


# =============================================================================
# 1500 register access
# =============================================================================

@cocotb.test()
async def test_racc_poll_pending(dut):
    env = await setup(dut)
    serial = env.serial
    await serial.select_racc()
    rng = random.Random(5)
    seen_pending = 0
    seen_overrun = 0
    for sweep in range(16):
        phase = (sweep * 1311) % WRCK_PERIOD_PS
        env.clocks.stop_wrck()
        await env.clk_cycles(3)
        await env.clocks.start_wrck(phase)
        gap = sweep % 4

        # write, then polls that shift in a different frame
        value = rng.getrandbits(32) | 1
        await serial.scan_dr(SerialPort.frame(1, REG["SEED"], value), RACC_WIDTH, capture=True, update=True)
        for _ in range(gap):
            await serial.cycle(0)
        for poll in range(3):
            decoy = SerialPort.frame(1, REG["SEED"], value ^ 0xFFFF0000)
            status = await serial.poll(shift_in=decoy)
            if not status & RACC_DONE:
                seen_pending += 1
                assert status & RACC_BUSY, f"poll {poll}: neither busy nor done 0x{status:010x}"
                assert status & 0xFFFFFFFF == 0, f"poll {poll}: data 0x{status & 0xFFFFFFFF:x} before done"
            else:
                assert not status & RACC_ERROR, "write to SEED reported an error"
        status = await serial.complete()
        seed, error = await env.apb.read(REG["SEED"])
        assert not error and seed == value, f"SEED 0x{seed:08x} after 1500 write of 0x{value:08x} and polls"

        # read, with the first capture at a varying distance from the update
        await serial.scan_dr(SerialPort.frame(0, REG["SEED"], 0), RACC_WIDTH, capture=True, update=True)
        for _ in range(gap):
            await serial.cycle(0)
        for poll in range(4):
            status = await serial.poll(shift_in=rng.getrandbits(RACC_WIDTH))
            data = status & 0xFFFFFFFF
            if status & RACC_DONE:
                assert data == value, f"read data 0x{data:08x} with done, expected 0x{value:08x}"
                assert not status & RACC_ERROR
            else:
                seen_pending += 1
                assert data == 0, f"read data 0x{data:08x} visible before done"

        # update while busy after a one-bit shift: ignored with overrun, or a new access
        first = rng.getrandbits(32)
        frame = SerialPort.frame(1, REG["SEED"], first)
        await serial.scan_dr(frame, RACC_WIDTH, capture=True, update=False)
        await serial.cycle(0, update=1)
        await serial.cycle(0, shift=1, wsi=1)
        await serial.cycle(0, update=1)
        await serial.cycle(0)
        status = await serial.complete()
        seed, _ = await env.apb.read(REG["SEED"])
        assert seed == first, f"SEED 0x{seed:08x} after the update pair, expected 0x{first:08x}"
        if status & RACC_OVERRUN:
            seen_overrun += 1
            assert not status & RACC_ERROR, "ignored update reported the error of an access"
        else:
            # the shifted frame addresses an unmapped word, so an accepted second update must fail
            assert status & RACC_ERROR, f"second update neither flagged overrun nor executed, 0x{status:010x}"
    dut._log.info("polls before done: %d, overruns: %d", seen_pending, seen_overrun)
    assert seen_pending > 0, "no poll fell inside a pending access, so the hazard was not exercised"


@cocotb.test()
async def test_racc_during_reset(dut):
    """A 1500 request raised during rst_n completes with the error bit, unexecuted."""
    env = await setup(dut)
    serial = env.serial
    await serial.select_racc()
    await env.write_ok(env.apb, "SEED", 0x12345678)
    dut.rst_n.value = 0
    await env.clk_cycles(4)
    await serial.issue(1, REG["SEED"], 0xCAFEF00D)
    await serial.idle(4)
    dut.rst_n.value = 1
    status = await serial.complete()
    assert status & RACC_ERROR, f"request raised in reset completed without error, 0x{status:010x}"
    await env.wait_idle()
    seed = await env.read_ok(env.apb, "SEED")
    assert seed == 0, f"SEED 0x{seed:08x} after reset, expected the reset value"
    error = await serial.write(REG["SEED"], 0x0BEEF001)
    assert not error
    assert await env.read_ok(env.apb, "SEED") == 0x0BEEF001


@cocotb.test()
async def test_racc_errors(dut):
    env = await setup(dut)
    serial = env.serial
    data, error = await serial.read(0x48)
    assert error, "1500 read of an unmapped offset reported no error"
    error = await serial.write(REG["CMD"], CMD_START | CMD_ABORT)
    assert error, "1500 write of two command bits reported no error"
    data, error = await serial.read(REG["ID"])
    assert not error and data == ID_VALUE, f"ID 0x{data:08x} over 1500"


# =============================================================================
# Resets
# =============================================================================

async def check_in_reset(env, label):
    dut = env.dut
    rows = await sample_cycles(env, 8, ("core_clk", "core_scan_en", "core_reset_req", "quiesce_req",
                                        "lbist_pass", "lbist_fail", "irq", "PREADY", "soc_func_out",
                                        "core_func_in"))
    for index, row in enumerate(rows):
        assert row["core_clk"], f"{label}: core_clk stopped in reset (cycle {index})"
        assert row["core_reset_req"], f"{label}: core_reset_req low in reset"
        assert not row["core_scan_en"], f"{label}: core_scan_en high in reset"
        assert not row["quiesce_req"], f"{label}: quiesce_req high in reset"
        assert not (row["lbist_pass"] or row["lbist_fail"] or row["irq"]), f"{label}: verdict or irq in reset"
        assert not row["PREADY"], f"{label}: PREADY high in reset"
        assert row["soc_func_out"] == env.safe_out, (
            f"{label}: soc_func_out 0x{row['soc_func_out']:x} in reset, SAFE_OUT 0x{env.safe_out:x}"
        )
        assert row["core_func_in"] == 0, f"{label}: core_func_in 0x{row['core_func_in']:x} with the PRPG at reset"


async def release_and_check(env, label):
    """rst_n release: handshake order, BUSY and START refusal, then idle."""
    dut = env.dut
    env.core_reset.auto = False
    env.core_reset.set_ack(1)
    dut.rst_n.value = 1
    await env.clk_cycles(6)
    status, error = await env.apb.read(REG["STATUS"])
    assert not error and status & ST_BUSY, f"{label}: BUSY 0 during the release handshake"
    error = await env.apb.write(REG["CMD"], CMD_START)
    assert error, f"{label}: START accepted during the release handshake"

    # isolation released while core_reset_req is still high
    env.core_reset.auto = True
    seen_release = False
    for _ in range(200):
        await RisingEdge(dut.clk)
        await ReadOnly()
        isolated = int(dut.soc_func_out.value) == env.safe_out and int(dut.core_func_out.value) != env.safe_out
        if not int(dut.core_reset_req.value):
            assert not isolated, f"{label}: core_reset_req dropped before isolation was released"
            seen_release = True
            break
    assert seen_release, f"{label}: core_reset_req never dropped"
    await RisingEdge(dut.clk)
    status = await env.wait_idle()
    assert status_code(status) == 0 and not status & (ST_DONE | ST_PASS | ST_FAIL), f"{label}: STATUS 0x{status:x}"
    for name, value in (("CHAIN_LENGTH", env.max_chain_length), ("WINDOW_COUNT", 1),
                        ("WINDOW_PATTERNS", 1), ("SE_SETTLE", 2), ("SEED", 0), ("IRQ_EN", 0), ("CTRL", 0)):
        read = await env.read_ok(env.apb, name)
        assert read == value, f"{label}: {name} 0x{read:x} after reset, reset value 0x{value:x}"


async def good_run(env, label, seed=0x7E577E57):
    env.ring = None
    run, result = env.expect(env.run_config(windows=2, patterns=4, seed=seed))
    await env.full_run(env.apb, run, result, label=label)


@cocotb.test()
async def test_reset_mid_load(dut):
    env = await setup(dut)
    run, _ = env.expect(env.run_config(windows=1, patterns=500, seed=0x13579BDF))
    await env.program(env.apb, run)
    await env.start_run(env.apb)
    await first_load_edge(env)
    await env.clk_cycles(4 * env.chain_length * 3 + 2)
    dut.rst_n.value = 0
    await env.clk_cycles(3)
    await check_in_reset(env, "reset in a load")
    await release_and_check(env, "reset in a load")
    await good_run(env, "run after reset in a load")


@cocotb.test()
async def test_reset_quiesce_wait(dut):
    env = await setup(dut)
    env.quiesce.auto = False
    run, _ = env.expect(env.run_config(windows=1, patterns=4, seed=0x2468ACE1))
    await env.program(env.apb, run)
    await env.start_run(env.apb)
    await wait_signal(env, dut.quiesce_req, 1)
    await env.clk_cycles(10)
    dut.rst_n.value = 0
    await env.clk_cycles(3)
    await check_in_reset(env, "reset in the quiesce wait")
    env.quiesce.auto = True
    await release_and_check(env, "reset in the quiesce wait")
    await good_run(env, "run after reset in the quiesce wait")


@cocotb.test()
async def test_reset_core_reset_wait(dut):
    env = await setup(dut)
    run, _ = env.expect(env.run_config(windows=1, patterns=4, seed=0x2468ACE3))
    await env.program(env.apb, run)
    env.core_reset.auto = False
    await env.start_run(env.apb)
    await wait_signal(env, dut.core_reset_req, 1)
    await env.clk_cycles(20)
    assert not int(dut.irq.value), "DONE before core_reset_ack"
    dut.rst_n.value = 0
    await env.clk_cycles(3)
    await check_in_reset(env, "reset in the core-reset wait")
    await release_and_check(env, "reset in the core-reset wait")
    await good_run(env, "run after reset in the core-reset wait")


def check_core_reset_release(rows, idle, label):
    """Four-phase order of core_reset_req and core_reset_ack around each release."""
    def changes(name, value):
        return [e for e in range(1, len(rows)) if rows[e][name] == value and rows[e - 1][name] != value]

    rises = changes("core_reset_req", 1)
    for rise in rises:
        assert not rows[rise]["core_reset_ack"], f"{label}: core_reset_req rose at edge {rise} with core_reset_ack high"
    releases = changes("isolated", 0)
    assert releases, f"{label}: isolation never released"
    for released in releases:
        answer = first_edge(rows, "core_reset_ack", 1, max([e for e in rises if e < released], default=-1))
        assert answer is not None and answer < released and rows[released]["core_reset_req"], (
            f"{label}: isolation released at edge {released}, request rises {rises}, acknowledge after them at "
            f"{answer}"
        )
        dropped = first_edge(rows, "core_reset_req", 0, released)
        assert dropped == released + 1, f"{label}: core_reset_req dropped at edge {dropped}, released at {released}"
    after = [e for e in range(idle, len(rows)) if rows[e]["core_reset_req"] or rows[e]["core_reset_ack"]]
    assert not after, f"{label}: core reset handshake active at edges {after[:8]} after idle at {idle}"


@cocotb.test()
async def test_reset_old_core_reset_ack(dut):
    env = await setup(dut)
    soc = env.core_reset
    recorder = EdgeRecorder(dut, ("core_reset_req", "core_reset_ack"), env.safe_out)
    run, _ = env.expect(env.run_config(windows=1, patterns=2, seed=0x0AC1D5E7))

    # rst_n start in cycles after the exit raises or drops core_reset_req,
    # its length, and the rise and fall lags of the SoC, the first case from
    # the field
    rng = random.Random(0x0AC1D5E7)
    cases = [(0, 3, 8, 3, 14)]
    for fall_lag in (2, 6, 14, 40):
        for delay in (1, 2, 3, 5, 10):
            cases.append((0, delay, rng.choice((1, 2, 5, 8, 20)), rng.choice((0, 2, 6)), fall_lag))
    for rise_lag in (0, 4):
        for delay in (1, 3, 5, 7, 9, 11):
            cases.append((1, delay, rng.choice((1, 2, 5, 8, 20)), rise_lag, rng.choice((2, 14))))

    for from_rise, delay, length, rise_lag, fall_lag in cases:
        edge = "rise" if from_rise else "drop"
        label = f"rst_n {delay} cycles after the {edge} for {length}, lags {rise_lag} and {fall_lag}"
        soc.rise_delay = rise_lag
        soc.fall_delay = fall_lag
        await env.program(env.apb, run)
        await env.start_run(env.apb)
        await wait_signal(env, dut.core_reset_req, 1)
        if not from_rise:
            await wait_signal(env, dut.core_reset_req, 0)
        await env.clk_cycles(delay - 1)
        if not from_rise and delay < fall_lag:
            assert int(dut.core_reset_ack.value), f"{label}: core_reset_ack fell before rst_n"
        env.monitor.stop()
        recorder.start()
        dut.rst_n.value = 0
        await env.clk_cycles(length)
        dut.rst_n.value = 1
        await env.wait_idle()
        idle = len(recorder.rows)
        await env.clk_cycles(20)
        check_core_reset_release(recorder.stop(), idle, label)

    await good_run(env, "run after the resets with an old core_reset_ack")


@cocotb.test()
async def test_power_up_core_reset_ack(dut):
    """Power-up from random flop values with core_reset_ack high throughout
    rst_n, then rst_n again three cycles after the release drops core_reset_req."""
    env = MlbEnv(dut, watchdog_cycles=400000)
    recorder = EdgeRecorder(dut, ("rst_n", "core_reset_req", "core_reset_ack"), env.safe_out)
    recorder.start()

    async def reset_after_drop():
        await wait_signal(env, dut.rst_n, 0)
        await wait_signal(env, dut.rst_n, 1)
        await wait_signal(env, dut.core_reset_req, 1)
        await wait_signal(env, dut.core_reset_req, 0)
        await env.clk_cycles(2)
        dut.rst_n.value = 0
        await env.clk_cycles(8)
        dut.rst_n.value = 1

    second = cocotb.start_soon(reset_after_drop())
    await env.start(reset_delay=(3, 14), reset_ack=1)
    assert second.done(), "the release after power-up never dropped core_reset_req"
    idle = len(recorder.rows)
    await env.clk_cycles(20)
    rows = recorder.stop()

    resets = [e for e in range(1, len(rows)) if not rows[e]["rst_n"] and rows[e - 1]["rst_n"]]
    assert len(resets) == 1, f"second rst_n not seen, falls at edges {resets}"
    for name, edges in (("power-up", range(resets[0])), ("second", range(resets[0], len(rows)))):
        in_reset = [rows[e]["core_reset_ack"] for e in edges if not rows[e]["rst_n"]]
        assert in_reset and all(in_reset), f"{name} rst_n: core_reset_ack not high throughout, {in_reset}"
    check_core_reset_release(rows, idle, "power-up")
    await good_run(env, "run after power-up with core_reset_ack high")


@cocotb.test()
async def test_reset_old_quiesce_ack(dut):
    env = await setup(dut, quiesce_delay=(3, 400))
    run, _ = env.expect(env.run_config(windows=1, patterns=20, seed=0x51A1E0AC))
    await env.program(env.apb, run)
    await env.start_run(env.apb)
    await first_load_edge(env)
    assert int(dut.quiesce_ack.value), "quiesce_ack low in the first load"
    env.monitor.stop()
    recorder = EdgeRecorder(dut, ("quiesce_req", "quiesce_ack"), env.safe_out)
    recorder.start()
    dut.rst_n.value = 0
    await env.clk_cycles(8)
    dut.rst_n.value = 1

    # software starts the next run as soon as BUSY falls
    for _ in range(2000):
        status, error = await env.apb.read(REG["STATUS"])
        if not error and not status & ST_BUSY:
            break
    else:
        raise AssertionError("BUSY never fell after rst_n")
    idle = len(recorder.rows)
    env.ring = None
    run, result = env.expect(env.run_config(windows=1, patterns=4, seed=0x51A1E0AD))
    await env.full_run(env.apb, run, result, label="run started as BUSY fell")
    rows = recorder.stop()

    reset_drop = first_edge(rows, "quiesce_req", 0)
    old_fall = first_edge(rows, "quiesce_ack", 0)
    assert None not in (reset_drop, old_fall), f"quiesce edges {reset_drop}, {old_fall}"
    assert idle > old_fall, f"BUSY fell at edge {idle}, before the old quiesce_ack fell at {old_fall}"
    request = first_edge(rows, "quiesce_req", 1, reset_drop)
    assert request > old_fall, f"quiesce_req rose at edge {request} with the old quiesce_ack high until {old_fall}"
    answer = first_edge(rows, "quiesce_ack", 1, request)
    isolated = first_edge(rows, "isolated", 1, first_edge(rows, "isolated", 0))
    assert isolated > answer + 2, f"core isolated at edge {isolated}, quiesce_ack answered at {answer}"


@cocotb.test()
async def test_apb_first_cycle_after_reset(dut):
    """An APB read issued in the first cycle after rst_n rises returns reset values."""
    env = await setup(dut)
    await env.write_ok(env.apb, "SEED", 0xFEEDBEEF)
    dut.rst_n.value = 0
    await env.clk_cycles(5)
    dut.rst_n.value = 1
    data, error = await env.apb.read(REG["SEED"])
    assert not error and data == 0, f"first read after reset: SEED 0x{data:08x} error {error}"
    data, error = await env.apb.read(REG["ID"])
    assert not error and data == ID_VALUE
    await env.wait_idle()


# =============================================================================
# Quiesce handshake and abort
# =============================================================================

@cocotb.test()
async def test_abort_before_quiesce_ack(dut):
    env = await setup(dut)
    env.quiesce.auto = False
    run, _ = env.expect(env.run_config(windows=1, patterns=4, seed=0x0DDBA11))
    await env.program(env.apb, run, irq_enable=IRQ_DONE)
    await env.start_run(env.apb)
    await wait_signal(env, dut.quiesce_req, 1)
    await env.write_ok(env.apb, "CMD", CMD_ABORT)
    fields = ("quiesce_req", "core_reset_req", "core_clk", "core_scan_en", "soc_func_out",
              "core_func_out", "irq")

    def check_untouched(rows, label):
        for row in rows:
            assert not row["core_reset_req"], f"{label}: core_reset_req raised"
            assert row["core_clk"], f"{label}: core_clk stopped"
            assert not row["core_scan_en"], f"{label}: scan enable raised"
            assert row["soc_func_out"] == row["core_func_out"], f"{label}: wrapper isolated"
            assert not row["irq"], f"{label}: DONE interrupt before quiesce_ack fell"

    rows = await sample_cycles(env, 40, fields)
    check_untouched(rows, "abort before ack")
    assert all(r["quiesce_req"] for r in rows), "quiesce_req dropped before quiesce_ack was seen"
    status = await env.read_ok(env.apb, "STATUS")
    assert status & ST_BUSY and not status & ST_DONE

    env.quiesce.set_ack(1)
    rows = await sample_cycles(env, 30, fields)
    check_untouched(rows, "ack high")
    assert not rows[-1]["quiesce_req"], "quiesce_req still high 30 cycles after quiesce_ack"
    status = await env.read_ok(env.apb, "STATUS")
    assert status & ST_BUSY and not status & ST_DONE, "DONE while quiesce_ack is still high"

    env.quiesce.set_ack(0)
    rows = await sample_cycles(env, 12, fields)
    assert rows[-1]["irq"], "no DONE interrupt after quiesce_ack fell"
    assert not rows[0]["irq"], "DONE interrupt in the cycle quiesce_ack fell"
    status = await env.read_ok(env.apb, "STATUS")
    assert status & ST_DONE and status_code(status) == CODE_ABORTED, f"STATUS 0x{status:x}"
    assert not status & (ST_PASS | ST_FAIL)
    assert env.core_reset.rises == 1, "abort before the acknowledge reset the core"
    env.quiesce.auto = True
    await good_run(env, "run after abort in the quiesce wait")


@cocotb.test()
async def test_start_after_done_slow_ack(dut):
    env = await setup(dut, quiesce_delay=(3, 150))
    # sixteen windows leave the ring in compare order, so the second run needs no ring writes
    run, result = env.expect(env.run_config(windows=16, patterns=1, seed=0x51011ACC))
    await env.program(env.apb, run, irq_enable=IRQ_DONE)
    await env.start_run(env.apb)

    # DONE only after quiesce_ack has fallen
    seen_high = False
    ack_fall = None
    cycle = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        assert cycle < 40000, "run never ended"
        if int(dut.quiesce_ack.value):
            seen_high = True
            ack_fall = None
        elif seen_high and ack_fall is None:
            ack_fall = cycle
        if int(dut.irq.value):
            break
    assert seen_high and ack_fall is not None, "DONE interrupt while quiesce_ack was still high"
    assert cycle - ack_fall >= 2, f"DONE {cycle - ack_fall} cycles after quiesce_ack fell, inside the synchronizer"
    await RisingEdge(dut.clk)
    env.monitor.stop()
    await env.check_verdict(env.apb, run, result, "first run")

    # START from the interrupt, with a slow rising acknowledge
    env.quiesce.rise_delay = 60
    await env.write_ok(env.apb, "STATUS", ST_DONE)
    env.monitor.start()
    await env.write_ok(env.apb, "CMD", CMD_START)
    ack_rise = None
    for cycle in range(400):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if ack_rise is None and int(dut.quiesce_ack.value):
            ack_rise = cycle
        isolated = int(dut.soc_func_out.value) == env.safe_out and int(dut.core_func_out.value) != env.safe_out
        if isolated or not int(dut.core_clk.value):
            assert ack_rise is not None and cycle - ack_rise >= 2, (
                f"entry went on at cycle {cycle} before the new quiesce_ack (rose at {ack_rise})"
            )
            break
    else:
        raise AssertionError("the run started from the interrupt never isolated the core")
    await RisingEdge(dut.clk)
    await env.wait_done(env.apb)
    await env.check_verdict(env.apb, run, result, "run started from the interrupt")
    env.check_trace(run, result, "run started from the interrupt")


# =============================================================================
# Scan timing
# =============================================================================

@cocotb.test()
async def test_pattern_overhead(dut):
    env = await setup(dut)
    length = env.chain_length
    figures = []
    for settle in range(1, 7):
        run, result = env.expect(env.run_config(windows=1, patterns=6, settle=settle, seed=0x0E0E0E00 + settle))
        trace = await env.full_run(env.apb, run, result, label=f"S={settle}")
        launches = [c.launch for c in trace.captures]
        periods = {b - a for a, b in zip(launches, launches[1:])}
        assert periods == {4 * length + settle + 2}, (
            f"S={settle}: capture-to-capture {sorted(periods)}, expected {4 * length + settle + 2}"
        )
        figures.append((settle, 4 * length + settle + 2, settle + 2))
    for settle, period, overhead in figures:
        dut._log.info("SE_SETTLE %d: pattern period %d cycles at L=%d, overhead %d cycles", settle, period, length,
                      overhead)
    assert max(f[2] for f in figures) <= 8


@cocotb.test()
async def test_capture_shape(dut):
    """Every capture is two consecutive pulses after exactly S low cycles."""
    env = await setup(dut)
    lengths = [env.chain_length, env.chain_length, max(1, env.chain_length - 1), env.chain_length + 2]
    for settle, chain_length in zip((1, 6, 3, 4), lengths):
        if chain_length > env.max_chain_length:
            continue
        run, result = env.expect(env.run_config(windows=2, patterns=5, settle=settle, chain_length=chain_length,
                                                seed=0x5E771E00 + settle))
        label = f"S={settle} L={chain_length}"
        if None in result.signatures:
            # cells beyond a short load keep unknown values, so only the shape and the loads are checked
            run.expected = [0] * run.window_count
            await env.program(env.apb, run)
            await env.start_run(env.apb)
            status = await env.wait_done(env.apb)
            assert status_code(status) in (CODE_PASS, 2), f"{label}: CODE {status_code(status)}"
            env.ring = None
            trace = env.check_trace(run, result, label)
        else:
            trace = await env.full_run(env.apb, run, result, label=label)
        pulses = sum(len(load.pulses) for load in trace.loads) + 2 * len(trace.captures)
        dut._log.info("%s: %d captures, %d core_clk pulses in the run", label, len(trace.captures), pulses)


# =============================================================================
# Configuration and access errors
# =============================================================================

async def start_expect_error(env, label, code, settings, ctrl=0):
    dut = env.dut
    await env.write_ok(env.apb, "CTRL", ctrl)
    good = {"SEED": 0x1234567, "CHAIN_LENGTH": env.chain_length, "WINDOW_COUNT": 2, "WINDOW_PATTERNS": 3,
            "SE_SETTLE": 2}
    good.update(settings)
    for name, value in good.items():
        await env.write_ok(env.apb, name, value)
    await env.write_ok(env.apb, "STATUS", ST_DONE)
    rises = env.quiesce.rises
    env.monitor.start()
    error = await env.apb.write(REG["CMD"], CMD_START)
    assert not error, f"{label}: START refused by the bus"
    status = await env.wait_done(env.apb)
    assert status_code(status) == code, f"{label}: CODE {status_code(status)}, expected {code}"
    assert not status & (ST_BUSY | ST_PASS | ST_FAIL)
    assert env.quiesce.rises == rises and not int(dut.quiesce_req.value), f"{label}: quiesce_req raised"
    for sample in env.monitor.samples:
        assert sample[0] and not sample[1], f"{label}: core clock or scan enable moved"
        assert sample[4] == sample[5], f"{label}: wrapper isolated"


@cocotb.test()
async def test_config_errors(dut):
    env = await setup(dut)
    top = env.max_chain_length
    cases = [
        ("zero seed", CODE_ERR_ZERO_SEED, {"SEED": 0}),
        ("L zero", CODE_ERR_CHAIN_LENGTH, {"CHAIN_LENGTH": 0}),
        ("L above max", CODE_ERR_CHAIN_LENGTH, {"CHAIN_LENGTH": top + 1}),
        ("W zero", CODE_ERR_WINDOW_COUNT, {"WINDOW_COUNT": 0}),
        ("W 17", CODE_ERR_WINDOW_COUNT, {"WINDOW_COUNT": 17}),
        ("P zero", CODE_ERR_WINDOW_PATTERNS, {"WINDOW_PATTERNS": 0}),
        ("S zero", CODE_ERR_SETTLE, {"SE_SETTLE": 0}),
        ("S 7", CODE_ERR_SETTLE, {"SE_SETTLE": 7}),
        ("seed and L", CODE_ERR_ZERO_SEED, {"SEED": 0, "CHAIN_LENGTH": 0}),
        ("L and W", CODE_ERR_CHAIN_LENGTH, {"CHAIN_LENGTH": 0, "WINDOW_COUNT": 0}),
        ("W and P", CODE_ERR_WINDOW_COUNT, {"WINDOW_COUNT": 0, "WINDOW_PATTERNS": 0}),
        ("P and S", CODE_ERR_WINDOW_PATTERNS, {"WINDOW_PATTERNS": 0, "SE_SETTLE": 0}),
    ]
    if top + 1 >= 1 << 11:
        cases = [c for c in cases if c[0] != "L above max"]
    for label, code, settings in cases:
        await start_expect_error(env, label, code, settings)
    if not env.params["EDT_EN"]:
        await start_expect_error(env, "EDT mode", CODE_ERR_MODE, {}, ctrl=CTRL_MODE)
        await start_expect_error(env, "S and mode", CODE_ERR_SETTLE, {"SE_SETTLE": 0}, ctrl=CTRL_MODE)
    await good_run(env, "run after refused starts")


@cocotb.test()
async def test_access_errors(dut):
    env = await setup(dut)
    apb = env.apb
    window_sig = env.window_sig_en

    # unmapped offsets
    unmapped = [0x48, 0x4C, 0x80, 0xFC]
    if env.num_chains <= 32:
        unmapped.append(REG["MASK_NEXT1"])
    unmapped.append(REG["EXPECTED"] if window_sig else REG["SIG_DATA"])
    for offset in unmapped:
        _, error = await apb.read(offset)
        assert error, f"read of unmapped 0x{offset:02x} not refused"
        error = await apb.write(offset, 0xFFFFFFFF)
        assert error, f"write of unmapped 0x{offset:02x} not refused"

    # strobes
    await env.write_ok(apb, "SEED", 0x11223344)
    for strobe in (0x0, 0x1, 0x7, 0xE):
        error = await apb.write(REG["SEED"], 0xAABBCCDD, strb=strobe)
        assert error, f"write with PSTRB 0x{strobe:x} not refused"
    assert await env.read_ok(apb, "SEED") == 0x11223344, "refused write changed SEED"

    # read-only registers
    assert not await apb.write(REG["ID"], 0)
    assert await env.read_ok(apb, "ID") == ID_VALUE
    assert not await apb.write(REG["FAIL_INFO"], 0xFFFFFFFF)
    assert not await apb.write(REG["MISR"], 0xFFFFFFFF)

    # commands while idle
    for value in (0x3, 0x5, 0x6, 0x7):
        assert await apb.write(REG["CMD"], value), f"CMD 0x{value:x} not refused"
    assert not await apb.write(REG["CMD"], 0), "CMD zero refused"
    assert await apb.write(REG["CMD"], CMD_ARM), "ARM while idle not refused"
    assert not await apb.write(REG["CMD"], CMD_ABORT), "ABORT while idle refused"
    status = await env.read_ok(apb, "STATUS")
    assert status == 0, f"refused accesses changed STATUS to 0x{status:x}"

    # during a run
    run, _ = env.expect(env.run_config(windows=1, patterns=400, seed=0x0E770E77))
    await env.program(apb, run)
    await env.start_run(apb)
    await first_load_edge(env)
    config = {"CTRL": 1, "CHAIN_LENGTH": 3, "WINDOW_COUNT": 3, "WINDOW_PATTERNS": 9, "SE_SETTLE": 5,
              "WEIGHT": 0xFF}
    if not window_sig:
        config["EXPECTED"] = 0x1
    for name, value in config.items():
        before = await env.read_ok(apb, name)
        assert await apb.write(REG[name], value), f"write of {name} during a run not refused"
        assert await env.read_ok(apb, name) == before, f"refused write changed {name}"
    assert await apb.write(REG["CMD"], CMD_START), "START during a run not refused"
    assert await apb.write(REG["CMD"], CMD_ARM), "ARM without RELOAD not refused"
    if window_sig:
        _, error = await apb.read(REG["SIG_DATA"])
        assert error, "SIG_DATA read during a run not refused"
        assert await apb.write(REG["SIG_DATA"], 0), "SIG_DATA write during a run not refused"
    assert not await apb.write(REG["SEED"], 0x0F0F0F0F), "SEED write refused although no set is held"
    assert not await apb.write(REG["IRQ_EN"], 0x3), "IRQ_EN write during a run refused"
    await env.write_ok(apb, "CMD", CMD_ABORT)
    status = await env.wait_done(apb)
    assert status_code(status) == CODE_ABORTED

    # set held under ARM
    run, _ = env.expect(env.run_config(windows=3, patterns=200, reload=True, seeds=[0x1, 0x2, 0x3],
                                       masks=[0, 0, 0]))
    await env.program(apb, run)
    await env.start_run(apb)
    for _ in range(2000):
        if (await env.read_ok(apb, "STATUS")) & ST_RELOADED:
            break
    await env.write_ok(apb, "STATUS", ST_RELOADED)
    await env.write_ok(apb, "SEED", 0x55)
    await env.write_ok(apb, "CMD", CMD_ARM)
    status = await env.read_ok(apb, "STATUS")
    assert status & ST_ARMED, f"ARMED not set after ARM, STATUS 0x{status:x}"
    assert await apb.write(REG["SEED"], 0x66), "SEED write while ARMED not refused"
    assert await apb.write(REG["MASK_NEXT0"], 0x1), "MASK_NEXT0 write while ARMED not refused"
    assert await env.read_ok(apb, "SEED") == 0x55, "refused SEED write changed SEED"
    assert not await apb.write(REG["CMD"], CMD_ARM), "ARM while ARMED refused"
    await env.write_ok(apb, "CMD", CMD_ABORT)
    status = await env.wait_done(apb)
    assert status_code(status) == CODE_ABORTED
    assert not status & ST_ARMED, "ARMED still set when idle"


@cocotb.test()
async def test_random_apb(dut):
    env = await setup(dut)
    apb = env.apb
    rng = random.Random(11)
    chain_mask = (1 << min(env.num_chains, 32)) - 1
    fields = {
        "CTRL": 0x3, "IRQ_EN": 0x3, "SEED": 0xFFFFFFFF, "CHAIN_LENGTH": 0x7FF, "WINDOW_COUNT": 0x1F,
        "WINDOW_PATTERNS": 0xFFFF, "SE_SETTLE": 0x7, "WEIGHT": 0xFFFF, "MASK_NEXT0": chain_mask,
    }
    if env.num_chains > 32:
        fields["MASK_NEXT1"] = (1 << (env.num_chains - 32)) - 1
    if not env.window_sig_en:
        fields["EXPECTED"] = 0xFFFFFFFF
    model = {"CTRL": 0, "IRQ_EN": 0, "SEED": 0, "CHAIN_LENGTH": env.max_chain_length, "WINDOW_COUNT": 1,
             "WINDOW_PATTERNS": 1, "SE_SETTLE": 2, "WEIGHT": 0, "MASK_NEXT0": 0, "MASK_NEXT1": 0, "EXPECTED": 0}
    constants = {"ID": ID_VALUE, "STATUS": 0, "FAIL_INFO": 0, "MISR": 0}
    config_word = (env.num_chains | (env.max_chain_length << 8) | (env.params["PAR_PORT_EN"] << 24)
                   | (env.params["WINDOW_SIG_EN"] << 25) | (env.params["EDT_EN"] << 26))
    constants["CONFIG"] = config_word
    names = list(fields) + list(constants)
    for step in range(400):
        name = rng.choice(names)
        if rng.random() < 0.5 and name in fields:
            value = rng.getrandbits(32)
            strobe = 0xF if rng.random() < 0.85 else rng.choice([0x0, 0x1, 0x3, 0x8, 0xE])
            error = await apb.write(REG[name], value, strb=strobe)
            assert error == (strobe != 0xF), f"step {step}: write {name} strobe 0x{strobe:x} error {error}"
            if not error:
                model[name] = value & fields[name]
        elif rng.random() < 0.2 and name in constants and name != "STATUS":
            error = await apb.write(REG[name], rng.getrandbits(32))
            assert not error, f"step {step}: write to read-only {name} refused"
        else:
            data, error = await apb.read(REG[name])
            assert not error, f"step {step}: read of {name} refused"
            expected = model[name] if name in fields else constants[name]
            assert data == expected, f"step {step}: {name} reads 0x{data:08x}, model 0x{expected:08x}"
        if rng.random() < 0.05:
            error = await apb.write(REG["CMD"], 0)
            assert not error
    assert int(dut.irq.value) == 0


# =============================================================================
# WRCK and wrapper under a run
# =============================================================================

@cocotb.test()
async def test_wrck_stop_run(dut):
    env = await setup(dut)
    serial = env.serial
    run, result = env.expect(env.run_config(windows=2, patterns=6, seed=0x57095709))
    await env.program(serial, run)
    await env.write_ok(serial, "STATUS", ST_DONE | ST_RELOADED)
    env.monitor.start()

    # START over 1500, then stop WRCK right after the update edge
    await serial.select_racc()
    await serial.scan_dr(SerialPort.frame(1, REG["CMD"], CMD_START), RACC_WIDTH, capture=True, update=False)
    await serial.cycle(0, update=1)
    env.clocks.stop_wrck()
    for _ in range(40000):
        await RisingEdge(dut.clk)
        if int(dut.lbist_pass.value) or int(dut.lbist_fail.value):
            break
    assert int(dut.lbist_pass.value), "run started over 1500 did not pass with WRCK stopped"
    await env.clk_cycles(5)
    env.monitor.stop()
    status = await env.read_ok(env.apb, "STATUS")
    assert status & ST_DONE and status_code(status) == CODE_PASS

    # the WRCK side sees the completion when WRCK resumes
    await env.clocks.start_wrck(777)
    status = await serial.complete()
    assert not status & RACC_ERROR, f"START access reported an error 0x{status:010x}"
    await env.check_verdict(serial, run, result, "run with WRCK stopped")
    env.check_trace(run, result, "run with WRCK stopped")

    # WRCK stopped in mid-run with an APB start, and WRSTN pulsed while it is stopped
    await env.clocks.start_wrck(0)
    run, result = env.expect(env.run_config(windows=2, patterns=6, seed=0x57095711))
    await env.program(env.apb, run)
    await env.start_run(env.apb)
    await first_load_edge(env)
    env.clocks.stop_wrck()
    await serial.reset()
    await env.wait_done(env.apb)
    await env.check_verdict(env.apb, run, result, "run with WRCK stopped and WRSTN pulsed")
    env.check_trace(run, result, "run with WRCK stopped and WRSTN pulsed")


@cocotb.test()
async def test_select_wir_drop(dut):
    env = await setup(dut)
    serial = env.serial
    run, result = env.expect(env.run_config(windows=2, patterns=20, seed=0x5E1EC7ED))
    await env.program(env.apb, run)
    await env.start_run(env.apb)
    await first_load_edge(env)

    # shift half of EXTEST_IN into the WIR, drop SelectWIR, finish with an update
    await serial.cycle(1, capture=1)
    await serial.cycle(1, shift=1, wsi=WS_EXTEST_IN & 1)
    await serial.cycle(1, shift=1, wsi=WS_EXTEST_IN >> 1 & 1)
    for bit in (0, 0, 1, 1):
        await serial.cycle(0, shift=1, wsi=bit)
    await serial.cycle(0, update=1)
    await serial.cycle(0)
    status = await env.read_ok(env.apb, "STATUS")
    assert not status & (ST_EXTEST_IN | ST_ISOLATE), f"active instruction changed, STATUS 0x{status:x}"

    # WBY still selected: one cycle of delay from WSI to WSO
    pattern = [1, 0, 1, 1, 0, 0, 1, 0]
    out = [await serial.cycle(0, shift=1, wsi=bit) for bit in pattern]
    await serial.cycle(0)
    assert out[1:] == pattern[:-1], f"WSO {out} for WSI {pattern}, bypass register expected"
    await env.wait_done(env.apb)
    await env.check_verdict(env.apb, run, result, "run with a SelectWIR drop")
    env.check_trace(run, result, "run with a SelectWIR drop")

    # positive control: a full WIR load does change the instruction
    await serial.load_wir(WS_EXTEST_IN)
    await env.clk_cycles(10)
    status = await env.read_ok(env.apb, "STATUS")
    assert status & ST_EXTEST_IN, f"EXTEST_IN not active after a full WIR load, STATUS 0x{status:x}"
    rows = await sample_cycles(env, 8, ("core_clk",))
    assert not any(r["core_clk"] for r in rows), "core_clk runs under inward EXTEST outside a run"
    await serial.load_wir(WS_BYPASS)
    await env.clk_cycles(10)
    status = await env.read_ok(env.apb, "STATUS")
    assert not status & ST_EXTEST_IN


# =============================================================================
# Resets and collisions on the register access
# =============================================================================

@cocotb.test()
async def test_reset_mid_capture(dut):
    env = await setup(dut)
    length = env.chain_length
    settle = 3
    period = 4 * length + settle + 2
    run, _ = env.expect(env.run_config(windows=1, patterns=50, settle=settle, seed=0x13579BD1))
    await env.program(env.apb, run)
    await env.start_run(env.apb)
    first = await first_load_edge(env)
    await wait_edge(env, first + 2 * period + 4 * length + settle)
    dut.rst_n.value = 0
    await env.clk_cycles(3)
    await check_in_reset(env, "reset between launch and capture")
    await release_and_check(env, "reset between launch and capture")
    await good_run(env, "run after reset in a capture")


@cocotb.test()
async def test_racc_reset_sweep(dut):
    """rst_n at every distance from a 1500 ring push: never executed twice."""
    env = await setup(dut)
    serial = env.serial
    await serial.select_racc()
    rng = random.Random(3)
    outcomes = set()
    for delay in range(0, 40, 2):
        known = [rng.getrandbits(32) for _ in range(16)]
        for word in known:
            await env.write_ok(env.apb, "SIG_DATA", word)
        word = rng.getrandbits(32)
        await serial.scan_dr(SerialPort.frame(1, REG["SIG_DATA"], word), RACC_WIDTH, capture=True, update=False)
        await serial.cycle(0, update=1)
        await env.clk_cycles(delay)
        dut.rst_n.value = 0
        await env.clk_cycles(6)
        dut.rst_n.value = 1
        status = await serial.complete()
        await env.wait_idle()
        ring = [await env.read_ok(env.apb, "SIG_DATA") for _ in range(16)]
        if ring == known:
            pushes = 0
        elif ring == known[1:] + [word]:
            pushes = 1
        else:
            raise AssertionError(f"delay {delay}: ring {[hex(w) for w in ring]} is neither untouched nor one push")
        error = bool(status & RACC_ERROR)
        assert error or pushes == 1, f"delay {delay}: access reported success but was not executed"
        outcomes.add((pushes, error))
    dut._log.info("outcomes (pushes, error bit): %s", sorted(outcomes))


@cocotb.test()
async def test_wrstn_first_access(dut):
    env = await setup(dut)
    serial = env.serial
    await serial.select_racc()
    await env.write_ok(serial, "SEED", 0x0000F00D)

    # WRSTN right after an update, then an instruction in the first WRCK cycles after WRSTN
    await serial.scan_dr(SerialPort.frame(1, REG["SEED"], 0xD00D0001), RACC_WIDTH, capture=True, update=False)
    await serial.cycle(0, update=1)
    await serial.reset(cycles=1)
    await env.clk_cycles(20)
    seed = await env.read_ok(env.apb, "SEED")
    assert seed in (0x0000F00D, 0xD00D0001), f"SEED 0x{seed:08x} after WRSTN"
    out = await serial.load_wir(WS_REG_ACCESS)
    assert out == 0b0001, f"WIR capture value {out:04b} after WRSTN"
    data, error = await serial.read(REG["ID"])
    assert not error and data == ID_VALUE, f"first access after WRSTN: 0x{data:08x} error {error}"
    assert await serial.write(REG["SEED"], 0x0C0FFEE1) == 0
    assert await env.read_ok(env.apb, "SEED") == 0x0C0FFEE1


@cocotb.test()
async def test_ring_push_collision(dut):
    """APB and 1500 pushes on SIG_DATA both land, each exactly once."""
    env = await setup(dut)
    serial = env.serial
    await serial.select_racc()
    rng = random.Random(9)
    for attempt in range(4):
        known = [rng.getrandbits(32) for _ in range(16)]
        for word in known:
            await env.write_ok(env.apb, "SIG_DATA", word)
        serial_word = rng.getrandbits(32)
        apb_words = [rng.getrandbits(32) for _ in range(10)]
        await serial.scan_dr(SerialPort.frame(1, REG["SIG_DATA"], serial_word), RACC_WIDTH, capture=True,
                             update=False)
        update = cocotb.start_soon(serial.cycle(0, update=1))
        await env.clk_cycles(attempt)
        for word in apb_words:
            await env.write_ok(env.apb, "SIG_DATA", word)
        await update
        status = await serial.complete()
        assert not status & RACC_ERROR
        ring = [await env.read_ok(env.apb, "SIG_DATA") for _ in range(16)]
        candidates = []
        for position in range(len(apb_words) + 1):
            order = apb_words[:position] + [serial_word] + apb_words[position:]
            candidates.append((known + order)[-16:])
        assert ring in candidates, f"attempt {attempt}: ring {[hex(w) for w in ring]} lost or repeated a push"
