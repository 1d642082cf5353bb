# =============================================================================
# test_coverage_gaps.py : abort in the check cycle, ring pop collision
# =============================================================================

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mlb_env import (
    apb_raw_write,
    CMD_ABORT, CMD_START, CODE_ABORTED, RACC_ERROR, RACC_WIDTH, REG, ST_BUSY, ST_DONE,
    MlbEnv, SerialPort, status_code,
)


# =============================================================================
# Helpers
# =============================================================================

async def setup(dut, **kwargs):
    env = MlbEnv(dut, watchdog_cycles=kwargs.pop("watchdog_cycles", 400000))
    await env.start(**kwargs)
    return env


async def watch_high(dut, names, flags):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in names:
            if int(getattr(dut, name).value):
                flags.add(name)


async def finish_run(env, max_polls=20000):
    """Aborts a run that is still going and returns STATUS once DONE."""
    status = await env.read_ok(env.apb, "STATUS")
    if status & ST_BUSY:
        await env.write_ok(env.apb, "CMD", CMD_ABORT)
    for _ in range(max_polls):
        if status & ST_DONE:
            return status
        await env.clk_cycles(4)
        status = await env.read_ok(env.apb, "STATUS")
    raise AssertionError("run never reported DONE")


# =============================================================================
# Abort taken in the configuration check cycle
# =============================================================================

@cocotb.test()
async def test_abort_in_check_cycle(dut):
    """A 1500 ABORT executed right after an APB START ends the run without any handshake."""
    env = await setup(dut)
    serial = env.serial
    # A long run, so that one the ABORT missed is still going when it is aborted over APB
    expected = [0] if env.window_sig_en else 0
    run = env.run_config(windows=1, patterns=4000, seed=0x5EED0C4E, expected=expected)
    await env.program(env.apb, run, ring_words=[0] * 16)
    await serial.select_racc()

    watched = ("quiesce_req", "core_reset_req", "core_scan_en")
    landed = []
    for offset in list(range(24)) * 2:
        await env.wait_idle()
        status = await env.read_ok(env.apb, "STATUS")
        if status & ST_DONE:
            await env.write_ok(env.apb, "STATUS", ST_DONE)

        await serial.scan_dr(SerialPort.frame(1, REG["CMD"], CMD_ABORT), RACC_WIDTH, capture=True, update=False)
        flags = set()
        watcher = cocotb.start_soon(watch_high(dut, watched, flags))
        update = cocotb.start_soon(serial.cycle(0, update=1))
        await env.clk_cycles(offset)
        assert not await apb_raw_write(env, REG["CMD"], CMD_START), f"offset {offset}: START refused"
        await update
        racc_status = await serial.complete()
        assert not racc_status & RACC_ERROR, f"offset {offset}: 1500 ABORT refused"

        status = await finish_run(env)
        watcher.cancel()
        assert status_code(status) == CODE_ABORTED, f"offset {offset}: CODE {status_code(status)}"
        if "quiesce_req" not in flags:
            assert not flags, f"offset {offset}: {sorted(flags)} raised by a run aborted before quiesce"
            landed.append(offset)

    assert landed, "no offset put the 1500 ABORT in the configuration check cycle"
    dut._log.info(f"ABORT taken in the check cycle at offsets {landed}")


# =============================================================================
# 1500 ring pop meeting APB pops
# =============================================================================

@cocotb.test()
async def test_ring_pop_collision(dut):
    """APB and 1500 reads of SIG_DATA each pop the ring exactly once."""
    env = await setup(dut)
    serial = env.serial
    await serial.select_racc()
    rng = random.Random(11)
    for attempt in range(8):
        known = [rng.getrandbits(32) for _ in range(16)]
        for word in known:
            await env.write_ok(env.apb, "SIG_DATA", word)

        await serial.scan_dr(SerialPort.frame(0, REG["SIG_DATA"], 0), RACC_WIDTH, capture=True, update=False)
        update = cocotb.start_soon(serial.cycle(0, update=1))
        await env.clk_cycles(attempt)
        apb_words = [await env.read_ok(env.apb, "SIG_DATA") for _ in range(10)]
        await update
        status = await serial.complete()
        assert not status & RACC_ERROR, f"attempt {attempt}: 1500 read refused"
        serial_word = status & 0xFFFFFFFF

        rest = [await env.read_ok(env.apb, "SIG_DATA") for _ in range(16 - len(apb_words) - 1)]
        orders = [apb_words[:position] + [serial_word] + apb_words[position:] for position in range(11)]
        assert any(order + rest == known for order in orders), (
            f"attempt {attempt}: pops {[hex(w) for w in apb_words]} and 1500 {serial_word:#x} "
            f"lost or repeated a word")
