# =============================================================================
# test_windows.py : windows, per-window reload, signatures and abort
# =============================================================================

import itertools
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from mlb_env import (
    CMD_ABORT, CMD_ARM, CODE_ABORTED, CODE_ERR_ZERO_SEED, ID_VALUE, IRQ_DONE,
    IRQ_RELOADED, RACC_BUSY, RACC_DONE, RACC_ERROR, RACC_WIDTH, REG, ST_ARMED,
    ST_BUSY, ST_DONE, ST_FAIL, ST_PASS, ST_RELOADED, MlbEnv, SerialPort,
    status_code,
)
from mlb_env_extra import EdgeApb, ReloadDriver


# =============================================================================
# Helpers
# =============================================================================

async def setup(dut, watchdog_cycles=300000, **kwargs):
    env = MlbEnv(dut, watchdog_cycles=watchdog_cycles)
    await env.start(**kwargs)
    env.edge_apb = EdgeApb(dut, env.monitor)
    return env


def reload_run(env, windows, patterns, seeds, masks, settle=3, chain_length=None):
    return env.run_config(windows=windows, patterns=patterns, reload=True, seeds=seeds, masks=masks,
                          settle=settle, chain_length=chain_length)


async def run_reload(env, run, result, phases, rng, label, skip_seed=(), fault=None):
    """One reload run with ARM written in the given phases, checked against the model."""
    dut = env.dut
    env.set_fault(fault)
    await env.program(env.apb, run, irq_enable=IRQ_RELOADED)
    await env.start_run(env.apb)
    driver = ReloadDriver(env, env.edge_apb, run, phases, rng, skip_seed)
    await driver.drive()
    status = await env.wait_done(env.apb)

    # the last boundary (or the entry when W = 1) leaves RELOADED and its interrupt set
    assert status & ST_RELOADED, f"{label}: RELOADED clear after the last boundary"
    assert int(dut.irq.value) == 1, f"{label}: irq low with RELOADED set and enabled"
    await env.write_ok(env.apb, "STATUS", ST_RELOADED)
    await env.clk_cycles(2)
    assert int(dut.irq.value) == 0, f"{label}: irq high after RELOADED was cleared, DONE not enabled"
    await env.write_ok(env.apb, "IRQ_EN", IRQ_DONE)
    await env.clk_cycles(2)
    assert int(dut.irq.value) == 1, f"{label}: irq low with DONE set and enabled"
    assert not status & ST_ARMED, f"{label}: ARMED set when idle"

    await env.check_verdict(env.apb, run, result, label)
    env.check_trace(run, result, label)
    env.set_fault(None)
    return driver


def window_seeds(rng, count):
    return [rng.getrandbits(32) | 1 for _ in range(count)]


def window_masks(env, rng, count):
    chains = env.num_chains
    return [env.x_mask() | (rng.getrandbits(chains) & rng.getrandbits(chains)) for _ in range(count)]


async def first_load_edge(env, max_cycles=20000):
    for _ in range(max_cycles):
        await RisingEdge(env.dut.clk)
        samples = env.monitor.samples
        for e in range(max(1, len(samples) - 2), len(samples)):
            if samples[e][1] and not samples[e - 1][1]:
                return e
    raise AssertionError("first load never began")


async def wait_irq(env, max_cycles=20000):
    for _ in range(max_cycles):
        await FallingEdge(env.dut.clk)
        if int(env.dut.irq.value):
            return
    raise AssertionError("interrupt never came")


# =============================================================================
# Reload with ARM at random times
# =============================================================================

@cocotb.test()
async def test_reload_arm_timing(dut):
    env = await setup(dut)
    rng = random.Random(0x7A11)
    landed = set()
    refusals = 0
    probes = 0
    cases = [
        (4, 1, ("first_load", "capture", "stall"), ()),
        (4, 1, ("stall", "immediate", "random"), (2,)),
        (3, 3, ("immediate", "stall"), ()),
        (3, 3, ("random", "first_load"), (1,)),
        (5, 1, ("random", "first_load", "stall", "capture"), ()),
    ]
    for index, (windows, patterns, phases, skip_seed) in enumerate(cases):
        seeds = window_seeds(rng, windows)
        for window in skip_seed:
            seeds[window] = seeds[window - 1]
        masks = window_masks(env, rng, windows)
        # loads longer than the chains leave room for the set and ARM inside one load
        run, result = env.expect(reload_run(env, windows, patterns, seeds, masks, chain_length=3 * env.chain_length))
        assert result.passed
        label = f"case {index}: W={windows} P={patterns} ARM {phases}"
        driver = await run_reload(env, run, result, phases, rng, label, skip_seed=skip_seed)
        landed.update(where for _, _, where, _ in driver.arm_edges)
        refusals += driver.refusals
        probes += driver.first_load_probes
        dut._log.info("%s: ARM landed %s", label, [(w, p, where) for w, p, where, _ in driver.arm_edges])

    # the same run twice with ARM at opposite ends of the window gives the same signatures
    seeds = window_seeds(rng, 4)
    masks = window_masks(env, rng, 4)
    run, result = env.expect(reload_run(env, 4, 1, seeds, masks, chain_length=3 * env.chain_length))
    for phases in (("first_load",), ("stall",)):
        label = f"repeat with ARM in {phases[0]}"
        driver = await run_reload(env, run, result, phases, rng, label)
        landed.update(where for _, _, where, _ in driver.arm_edges)
        refusals += driver.refusals
        probes += driver.first_load_probes

    dut._log.info("ARM phases covered: %s, refused writes while ARMED: %d, ARM in a first load: %d",
                  sorted(landed), refusals, probes)
    assert {"entry", "load", "gap", "stall"} <= landed, f"ARM phases not all covered: {landed}"
    assert probes >= 4 and refusals >= 8, "too few ARM writes inside a first load or refused writes"


@cocotb.test()
async def test_arm_refusals(dut):
    env = await setup(dut, quiesce_delay=(60, 3))
    apb = env.apb
    status = await env.read_ok(apb, "STATUS")
    assert not status & ST_BUSY

    # idle
    assert await apb.write(REG["CMD"], CMD_ARM), "ARM while idle not refused"
    assert not (await env.read_ok(apb, "STATUS")) & ST_ARMED

    # RELOAD clear
    run, _ = env.expect(env.run_config(windows=2, patterns=40, seed=0x0A4A0001))
    await env.program(apb, run)
    await env.start_run(apb)
    await env.clk_cycles(100)
    assert await apb.write(REG["CMD"], CMD_ARM), "ARM with CTRL.RELOAD clear not refused"
    assert not (await env.read_ok(apb, "STATUS")) & ST_ARMED
    await env.write_ok(apb, "CMD", CMD_ABORT)
    status = await env.wait_done(apb)
    assert status_code(status) == CODE_ABORTED

    # RELOAD set, between START and the entry, which waits 60 cycles for quiesce_ack
    run, _ = env.expect(reload_run(env, 3, 4, [0x0A4A0003, 0x0A4A0005, 0x0A4A0007], [0, 0, 0]))
    await env.program(apb, run)
    await env.start_run(apb)
    assert int(dut.quiesce_req.value) == 0 or int(dut.quiesce_ack.value) == 0
    assert await apb.write(REG["CMD"], CMD_ARM), "ARM before the entry took the set not refused"
    assert await apb.write(REG["SEED"], 0x0BAD0001), "SEED write before the entry took the set not refused"
    assert await apb.write(REG["MASK_NEXT0"], 0xFF), "MASK_NEXT0 write before the entry took the set not refused"
    status = await env.read_ok(apb, "STATUS")
    assert status & ST_BUSY and not status & (ST_ARMED | ST_RELOADED), f"STATUS 0x{status:x} before the entry"
    assert not int(dut.quiesce_ack.value), "quiesce_ack already high, the check above proves nothing"
    assert await env.read_ok(apb, "SEED") == 0x0A4A0003, "refused SEED write changed SEED"
    assert await env.read_ok(apb, "MASK_NEXT0") == 0, "refused MASK_NEXT0 write changed MASK_NEXT0"

    # after the entry the set is free again and ARM is accepted
    for _ in range(2000):
        status = await env.read_ok(apb, "STATUS")
        if status & ST_RELOADED:
            break
    assert status & ST_RELOADED, "entry never set RELOADED"
    await env.write_ok(apb, "SEED", 0x0A4A0009)
    await env.write_ok(apb, "CMD", CMD_ARM)
    status = await env.read_ok(apb, "STATUS")
    assert status & ST_ARMED, f"ARMED not set after an accepted ARM, STATUS 0x{status:x}"
    await env.write_ok(apb, "CMD", CMD_ABORT)
    status = await env.wait_done(apb)
    assert status_code(status) == CODE_ABORTED and not status & ST_ARMED


# =============================================================================
# Faults seen in some windows only
# =============================================================================

def partial_fault(env, make_run, chains, wanted):
    """First fault whose model fail map is a nonempty proper subset with wanted(fail_map)."""
    for chain in chains:
        run = make_run(chain)
        run, _ = env.expect(run)
        full = (1 << run.window_count) - 1
        for cell in range(env.chain_length):
            for value in (1, 0):
                fault = (chain, cell, value)
                _, result = env.expect(run, fault)
                if result.fail_map not in (0, full) and wanted(result.fail_map):
                    return run, fault, result
    raise AssertionError("no fault fails in only some windows, so the test would prove nothing")


@cocotb.test()
async def test_window_partial_fault(dut):
    env = await setup(dut)
    rng = random.Random(0x0FA1)
    x_mask = env.x_mask()
    open_chains = [c for c in range(env.num_chains) if not x_mask >> c & 1]
    rng.shuffle(open_chains)

    # the faulty chain is masked in windows 0 and 2, so only windows 1 and 3 may fail
    seeds = window_seeds(rng, 4)

    def masked_run(chain):
        masks = [x_mask | (1 << chain if w in (0, 2) else 0) for w in range(4)]
        return reload_run(env, 4, 2, seeds, masks)

    run, fault, result = partial_fault(env, masked_run, open_chains[:8], lambda m: not m & 0b0101)
    assert result.first_fail in (1, 3)
    dut._log.info("masked windows: fault %s, fail map 0x%x, first %d", fault, result.fail_map, result.first_fail)
    await run_reload(env, run, result, ("random",), rng, f"fault {fault} masked in windows 0 and 2", fault=fault)

    # no masking and no reload: the PRPG moves on, and only some windows detect the fault
    def plain_run(_chain):
        return env.run_config(windows=6, patterns=1, seed=seeds[0])

    run, fault, result = partial_fault(env, plain_run, open_chains, lambda m: m & 1 == 0)
    dut._log.info("plain windows: fault %s, fail map 0x%x, first %d", fault, result.fail_map, result.first_fail)
    await env.full_run(env.apb, run, result, fault=fault, label=f"fault {fault} in some windows")


# =============================================================================
# Zero seed
# =============================================================================

@cocotb.test()
async def test_zero_seed(dut):
    env = await setup(dut)
    apb = env.apb
    rng = random.Random(0x2E80)

    # at START: refused start, nothing on the core side
    run = reload_run(env, 3, 2, [0, 1, 2], [0, 0, 0])
    run.expected = [0, 0, 0]
    await env.program(apb, run)
    rises = (env.quiesce.rises, env.core_reset.rises)
    await env.start_run(apb)
    status = await env.wait_done(apb)
    assert status_code(status) == CODE_ERR_ZERO_SEED, f"CODE {status_code(status)} for a zero SEED at START"
    assert not status & (ST_BUSY | ST_PASS | ST_FAIL | ST_ARMED | ST_RELOADED), f"STATUS 0x{status:x}"
    assert (env.quiesce.rises, env.core_reset.rises) == rises, "handshake raised for a zero SEED"
    assert env.monitor.samples, "no cycles monitored"
    for sample in env.monitor.samples:
        assert sample[0] and not sample[1], "core_clk stopped or scan enable raised for a zero SEED"
        assert sample[4] == sample[5], "wrapper isolated for a zero SEED"

    # as an armed reseed at boundary 2, with a fault that windows 0 and 1 both detect
    seeds = [0x2E800001, 0x2E800003, 0, 0x2E800007]
    masks = [env.x_mask()] * 4
    zero_run = reload_run(env, 4, 2, seeds, masks)
    full = reload_run(env, 4, 2, seeds[:2] + [0x2E800005, seeds[3]], masks)
    full, _ = env.expect(full)
    open_chains = [c for c in range(env.num_chains) if not env.x_mask() >> c & 1]
    candidates = itertools.product(open_chains, range(env.chain_length), (1, 0))
    chosen = next((fault for fault in candidates if env.expect(full, fault)[1].fail_map & 0b11 == 0b11), None)
    assert chosen, "no fault fails windows 0 and 1"
    zero_run.expected = list(full.expected)
    _, result = env.expect(zero_run, chosen)
    assert result.code == CODE_ERR_ZERO_SEED and result.fail_map == 0b01, (
        f"model: code {result.code}, fail map 0x{result.fail_map:x}"
    )

    env.set_fault(chosen)
    await env.program(apb, zero_run, irq_enable=IRQ_RELOADED)
    reset_rises = env.core_reset.rises
    await env.start_run(apb)
    for window in (1, 2):
        await wait_irq(env)
        await env.edge_apb.write_ok("STATUS", ST_RELOADED)
        await env.edge_apb.write_ok("SEED", seeds[window])
        await env.edge_apb.write_ok("CMD", CMD_ARM)
    status = await env.wait_done(apb)
    env.set_fault(None)
    label = "zero SEED armed at boundary 2"
    assert status_code(status) == CODE_ERR_ZERO_SEED, f"{label}: CODE {status_code(status)}"
    assert not status & (ST_PASS | ST_FAIL | ST_ARMED | ST_BUSY), f"{label}: STATUS 0x{status:x}"
    assert not int(dut.lbist_pass.value) and not int(dut.lbist_fail.value), f"{label}: verdict pin set"
    fail_info = await env.read_ok(apb, "FAIL_INFO")
    assert fail_info == result.fail_map | (result.first_fail << 16), (
        f"{label}: FAIL_INFO 0x{fail_info:x}, model 0x{result.fail_map | (result.first_fail << 16):x}"
    )
    assert env.core_reset.rises == reset_rises + 1, f"{label}: exit sequence did not reset the core once"

    # the trace: windows 0 and 1 only, then the exit
    trace = env.monitor.analyze()
    assert not trace.errors, f"{label}: scan-side errors {trace.errors[:4]}"
    assert len(trace.loads) == 2 * zero_run.window_patterns, f"{label}: {len(trace.loads)} loads before the exit"
    for index, load in enumerate(trace.loads):
        assert load.words == list(result.loads[index]), f"{label}: load {index} differs from the model"
    assert trace.exit_edge is not None, f"{label}: core_clk never ran free"

    # SEED can be corrected afterwards and a new run passes
    await env.write_ok(apb, "SEED", 0x2E80000B)
    env.ring = None
    seeds = [0x2E80000B, 0x2E80000D, 0x2E80000F]
    run, result = env.expect(reload_run(env, 3, 2, seeds, [env.x_mask()] * 3))
    await run_reload(env, run, result, ("immediate",), rng, "run after the zero-seed exit")


# =============================================================================
# Abort between launch and capture
# =============================================================================

@cocotb.test()
async def test_abort_launch_capture(dut):
    env = await setup(dut, reset_delay=(5, 4), quiesce_delay=(3, 6))
    length = env.chain_length
    settle = 3
    period = 4 * length + settle + 2
    fields = ("core_clk", "core_scan_en", "core_reset_req", "core_reset_ack", "quiesce_req", "quiesce_ack",
              "irq", "soc_func_out", "core_func_out", "core_func_in", "soc_func_in")
    for offset in (0, 1):
        env.ring = None
        run, _ = env.expect(env.run_config(windows=1, patterns=60, settle=settle, seed=0xAB0C0001 + offset))
        await env.program(env.apb, run, irq_enable=IRQ_DONE)
        await env.start_run(env.apb)
        first = await first_load_edge(env)
        launch = first + 3 * period + 4 * length + settle
        while len(env.monitor.samples) < launch + offset - 3:
            await RisingEdge(dut.clk)
        error, edge = await env.edge_apb.write(REG["CMD"], CMD_ABORT)
        assert error == 0
        assert edge == launch + offset, f"ABORT completed at edge {edge}, aimed at {launch + offset}"

        rows = []
        for _ in range(400):
            await RisingEdge(dut.clk)
            await ReadOnly()
            rows.append({name: int(getattr(dut, name).value) for name in fields})
            if rows[-1]["irq"]:
                break
        await RisingEdge(dut.clk)
        env.monitor.stop()
        label = f"ABORT at launch + {offset}"
        samples = env.monitor.samples
        assert samples[launch][0] == 1 and samples[launch + 1][0] == 1, f"{label}: launch and capture not at the edges"
        assert samples[launch - 1][0] == 0, f"{label}: pulse before the launch"
        # rows[i] is edge edge + 1 + i
        pulses = [i for i, r in enumerate(rows) if r["core_clk"]]
        free = next(i for i in pulses if i + 2 < len(rows) and rows[i + 1]["core_clk"] and rows[i + 2]["core_clk"])
        early = [edge + 1 + i for i in pulses if i < free]
        # the free run may start with the capture pulse itself
        assert early in ([], [launch + 1]), f"{label}: pulses {early} between ABORT and the free run"
        assert edge + 1 + free >= launch + 1, f"{label}: free run before the capture pulse"
        assert all(not r["core_scan_en"] for r in rows), f"{label}: scan enable raised after ABORT"
        assert edge + 1 + free <= launch + 1 + 8, f"{label}: core_clk free at edge {edge + 1 + free}"

        # exit order
        def first_index(predicate, start=0):
            return next((i for i in range(start, len(rows)) if predicate(rows[i])), None)

        req_rise = first_index(lambda r: r["core_reset_req"])
        ack_rise = first_index(lambda r: r["core_reset_ack"], req_rise)
        transparent = first_index(lambda r: r["soc_func_out"] == r["core_func_out"]
                                  and r["core_func_in"] == r["soc_func_in"], req_rise)
        req_fall = first_index(lambda r: not r["core_reset_req"], req_rise)
        ack_fall = first_index(lambda r: not r["core_reset_ack"], ack_rise)
        quiesce_fall = first_index(lambda r: not r["quiesce_req"])
        quiesce_ack_fall = first_index(lambda r: not r["quiesce_ack"], quiesce_fall)
        irq_rise = first_index(lambda r: r["irq"])
        order = dict(req_rise=req_rise, ack_rise=ack_rise, transparent=transparent, req_fall=req_fall,
                     ack_fall=ack_fall, quiesce_fall=quiesce_fall, quiesce_ack_fall=quiesce_ack_fall, irq=irq_rise)
        assert None not in order.values(), f"{label}: exit step missing {order}"
        assert req_rise >= free - 1, f"{label}: core_reset_req before the free run {order}"
        assert all(r["soc_func_out"] == env.safe_out for r in rows[:ack_rise + 1]), (
            f"{label}: isolation released before core_reset_ack"
        )
        assert transparent > ack_rise, f"{label}: isolation released before core_reset_ack {order}"
        assert req_fall == transparent + 1, f"{label}: core_reset_req not dropped in the cycle after isolate {order}"
        assert quiesce_fall > ack_fall, f"{label}: quiesce_req dropped before core_reset_ack fell {order}"
        assert all(r["quiesce_req"] for r in rows[:quiesce_fall]), f"{label}: quiesce_req dropped early"
        assert irq_rise > quiesce_ack_fall, f"{label}: DONE before quiesce_ack fell {order}"

        status = await env.read_ok(env.apb, "STATUS")
        assert status & ST_DONE and status_code(status) == CODE_ABORTED, f"{label}: STATUS 0x{status:x}"
        assert not status & (ST_PASS | ST_FAIL), f"{label}: PASS or FAIL after an abort"
        assert not int(dut.lbist_pass.value) and not int(dut.lbist_fail.value), f"{label}: verdict pin set"
        dut._log.info("%s: exit steps %s", label, order)

    env.ring = None
    run, result = env.expect(env.run_config(windows=2, patterns=3, seed=0xAB0C00FF))
    await env.full_run(env.apb, run, result, label="run after the aborts")


# =============================================================================
# Verdict and interrupt timing
# =============================================================================

@cocotb.test()
async def test_done_irq_timing(dut):
    env = await setup(dut)
    run, result = env.expect(env.run_config(windows=1, patterns=2, seed=0x1E0D0001))
    await env.program(env.apb, run, irq_enable=IRQ_DONE)
    await env.start_run(env.apb)
    rows = []
    for _ in range(20000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        rows.append((int(dut.lbist_pass.value), int(dut.irq.value)))
        if rows[-1][1]:
            break
    pass_rise = next(i for i, row in enumerate(rows) if row[0])
    irq_rise = len(rows) - 1
    assert pass_rise == irq_rise, f"lbist_pass rose at cycle {pass_rise}, the DONE interrupt at {irq_rise}"
    await RisingEdge(dut.clk)
    await env.wait_done(env.apb)
    await env.check_verdict(env.apb, run, result, "interrupt timing run")

    # irq follows the W1C of DONE in the same cycle
    error, edge = await env.edge_apb.write(REG["STATUS"], ST_DONE)
    assert error == 0
    await ReadOnly()
    assert int(dut.irq.value) == 0, "irq still high in the cycle after DONE was cleared"


# =============================================================================
# WRCK stopping during a register access
# =============================================================================

@cocotb.test()
async def test_wrck_stop_racc(dut):
    env = await setup(dut)
    serial = env.serial
    await serial.select_racc()
    rng = random.Random(0x57A0)
    for attempt in range(3):
        value = rng.getrandbits(32) | 1
        await env.write_ok(env.apb, "SEED", 0x0000CAFE)

        # write, WRCK stopped right after the update edge
        await serial.scan_dr(SerialPort.frame(1, REG["SEED"], value), RACC_WIDTH, capture=True, update=False)
        await serial.cycle(0, update=1)
        env.clocks.stop_wrck()
        await env.clk_cycles(60 + 37 * attempt)
        seed = await env.read_ok(env.apb, "SEED")
        assert seed == value, f"attempt {attempt}: SEED 0x{seed:08x} with WRCK stopped, access not executed"
        await env.clocks.start_wrck(3100 * attempt + 500)
        await serial.idle(4)
        status = await serial.poll(shift_in=SerialPort.frame(1, REG["SEED"], 0))
        assert status & RACC_DONE and not status & (RACC_BUSY | RACC_ERROR), (
            f"attempt {attempt}: write status 0x{status:010x} after WRCK resumed"
        )

        # read, WRCK stopped right after the update edge
        for address, want in ((REG["SEED"], value), (REG["ID"], ID_VALUE)):
            await serial.scan_dr(SerialPort.frame(0, address, 0), RACC_WIDTH, capture=True, update=False)
            await serial.cycle(0, update=1)
            env.clocks.stop_wrck()
            await env.clk_cycles(50 + 11 * attempt)
            await env.clocks.start_wrck(777 * attempt + 100)
            await serial.idle(4)
            status = await serial.poll(shift_in=SerialPort.frame(0, address, 0))
            data = status & 0xFFFFFFFF
            assert status & RACC_DONE and not status & (RACC_BUSY | RACC_ERROR), (
                f"attempt {attempt}: read status 0x{status:010x} after WRCK resumed"
            )
            assert data == want, f"attempt {attempt}: read 0x{data:08x} of 0x{address:02x}, expected 0x{want:08x}"
            status = await serial.poll()
            assert status & 0xFFFFFFFF == want, "read data not stable until the next update"
