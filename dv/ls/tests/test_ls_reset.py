# =============================================================================
# test_ls_reset.py : rst_n alone in each sequence, access right after it
# =============================================================================

import cocotb

from ls_env import CAUSE_NONE, ST_FATAL, ST_RB_WAIT_HIGH, ST_RUN, LsEnv

LS_CONFIGS = {
    "test_reset_mid_run":        ["default", "no_scan", "delay1", "delay3"],
    "test_reset_mid_checkpoint": ["short", "delay3"],
    "test_reset_mid_rollback":   ["short", "no_scan", "delay1"],
    "test_reset_in_fatal":       ["default", "no_scan"],
}

RESET_CYCLES = 8


async def reset_with_access(env, value=0x3):
    """rst_n low for 8 cycles with a CTRL write waiting in reset; returns R.

    The write completes in R, so it is accepted against the reset state.
    """
    p = env.p
    start = env.now + 1
    release = env.reset(cycles=RESET_CYCLES, at=start)
    await env.until_cycle(start + 3)
    error, cycle = await env.write("CTRL", value)
    assert cycle == release, f"the write waiting in reset completed in cycle {cycle}, R = {release}"
    assert not error, "the CTRL write in cycle R was refused"

    # In reset from start + 2 until R. The flops show their reset values from
    # start + 3, and the cycle checker follows the first reset cycle itself.
    def expect(condition, text):
        if not condition:
            env.errors.append(text)

    first = start + 2
    for s in env.samples[first:release]:
        expect(not (s.pready or s.irq), f"pready or irq high in reset, cycle {s.cycle}")
    for s in env.samples[first + 1:release]:
        expect(not (s.main_rst_n or s.recovery_req or s.main_scan_en or s.main_quiesce_req),
               f"core-side outputs not at their reset values in cycle {s.cycle} (main_rst_n {s.main_rst_n}, "
               f"recovery_req {s.recovery_req}, main_scan_en {s.main_scan_en}, "
               f"main_quiesce_req {s.main_quiesce_req}), reset from cycle {first}")
        expect(s.soc_out == p.safe_out, f"soc_out 0x{s.soc_out:x} in reset, cycle {s.cycle}")
        expect((s.alarm_p, s.alarm_n) == (0, 1), f"alarm pair {s.alarm_p}{s.alarm_n} in reset, cycle {s.cycle}")
        expect(not (s.fault_event or s.pslverr), f"fault_event or pslverr in cycle {s.cycle}")
        expect(s.main_edge, f"main core clock stopped in reset, cycle {s.cycle}")
    for s in env.samples[first + 1 + p.delay:release]:
        expect(not s.checker_rst_n, f"checker_rst_n high in reset, cycle {s.cycle}")
        expect(s.checker_edge, f"checker core clock stopped in reset, cycle {s.cycle}")
    return release


async def after_reset(env, release, ctrl=0x3):
    """Registers after a reset, and a clean run that ends with an injected rollback."""
    p = env.p
    await env.tick(p.delay + 4)
    main_high = env.first(lambda s: s.main_rst_n, release)
    checker_high = env.first(lambda s: s.checker_rst_n, release)
    assert main_high.cycle == release + 1, f"main_rst_n high from {main_high.cycle}, R = {release}"
    assert checker_high.cycle == release + 1 + p.delay, f"checker_rst_n high from {checker_high.cycle}"
    assert await env.reg("CTRL") == ctrl, "the write of cycle R did not take effect"
    status = await env.status()
    assert status["state"] == ST_RUN and not status["bank_valid"] and status["fatal_cause"] == CAUSE_NONE, \
        status
    for name in ("EVENTS", "FIRST_MISMATCH", "CKPT_COUNT", "ROLLBACK_COUNT", "MISMATCH_COUNT"):
        value = await env.reg(name)
        assert value == 0, f"{name} reads 0x{value:x} after reset"
    start = env.now
    await env.tick(50)
    assert not env.fault_pulses(start), "fault_event after reset"

    # the pair recovers by core reset, because no bank is valid
    error, _ = await env.command("INJECT", group=0)
    assert not error, "INJECT refused after reset"
    await env.until(lambda s: s.fault_event, 10, "fault_event after INJECT")
    await env.recovered()
    assert env.count(lambda s: not s.main_rst_n, start) >= 4, "no core reset in the rollback after reset"
    assert await env.reg("ROLLBACK_COUNT") == 1


@cocotb.test()
async def test_reset_mid_run(dut):
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await env.tick(p.delay + 4)
    if p.chains:
        await env.checkpoint()
    await env.tick(env.random.randrange(20, 80))
    release = await reset_with_access(env)

    # RUN goes on through the first reset cycle
    first = env.samples[release - RESET_CYCLES]
    assert first.main_rst_n and first.checker_rst_n, "a core reset in the first reset cycle"
    assert first.soc_out == first.main_out, f"soc_out isolated in the first reset cycle {first.cycle}"
    await after_reset(env, release)
    env.finish()


@cocotb.test()
async def test_reset_mid_checkpoint(dut):
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await env.tick(p.delay + 4)
    await env.checkpoint()
    error, _ = await env.command("CKPT")
    assert not error
    await env.until(lambda s: s.main_scan_en, 200, "scan enable of the second checkpoint")
    await env.tick(env.random.randrange(2, 4 * p.length))
    assert env.samples[-1].main_scan_en, "the checkpoint ended before the reset"
    release = await reset_with_access(env)
    await after_reset(env, release)

    # a checkpoint after the reset commits into bank 1 and becomes current
    await env.tick(p.delay + 4)
    cycles = await env.checkpoint()
    assert cycles["fault"] is None, "checkpoint after reset found a difference"
    await env.tick(p.delay + 3)
    status = await env.status()
    assert status["bank_valid"] and status["bank_current"] == 1, status
    env.finish()


@cocotb.test()
async def test_reset_mid_rollback(dut):
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await env.tick(p.delay + 4)
    if p.chains:
        await env.checkpoint()

    # reset while the rollback waits for recovery_ack
    env.recovery("hold")
    error, _ = await env.command("INJECT", group=0)
    assert not error
    await env.until_state(ST_RB_WAIT_HIGH, limit=100)
    release = await reset_with_access(env)
    env.recovery("auto")
    await after_reset(env, release)

    # reset in the middle of a restore, or of a core reset without chains
    if p.chains:
        await env.tick(p.delay + 4)
        await env.checkpoint()
        await env.write("CTRL", 0x3)
        error, _ = await env.command("INJECT", group=p.groups - 1)
        assert not error
        await env.until(lambda s: s.recovery_req and s.main_scan_en, 200, "restore shifting")
        await env.tick(env.random.randrange(2, 4 * p.length))
        assert env.samples[-1].main_scan_en, "the restore ended before the reset"
    else:
        error, _ = await env.command("INJECT", group=p.groups - 1)
        assert not error
        await env.until(lambda s: s.recovery_req and not s.main_rst_n, 200, "core reset of the rollback")
    release = await reset_with_access(env, 0x5)
    await after_reset(env, release, 0x5)
    env.finish()


@cocotb.test()
async def test_reset_in_fatal(dut):
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await env.tick(p.delay + 4)
    await env.set_reg("CTRL", 0)
    error, _ = await env.command("INJECT", group=0)
    assert not error
    await env.until(lambda s: s.alarm_p, 10, "alarm after INJECT at ROLLBACK_LIMIT 0")
    await env.tick(20)
    status = await env.status()
    assert status["state"] == ST_FATAL, status
    release = await reset_with_access(env)

    # FATAL shows through the first reset cycle
    first = env.samples[release - RESET_CYCLES]
    assert (first.alarm_p, first.alarm_n) == (1, 0), \
        f"alarm pair {first.alarm_p}{first.alarm_n} in cycle {first.cycle}"
    assert not first.main_rst_n and first.soc_out == p.safe_out, f"FATAL outputs lost in cycle {first.cycle}"
    await after_reset(env, release)
    assert all((s.alarm_p, s.alarm_n) == (0, 1) for s in env.samples[release:]), "alarm after reset"
    env.finish()
