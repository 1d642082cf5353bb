# =============================================================================
# test_ls_review.py : cases of the design review table
# =============================================================================

import cocotb

from ls_env import CAUSE_TIMEOUT, EV_CKPT_DONE, EV_FATAL, EV_SELFTEST_FAIL, ST_FATAL, ST_RUN, LsEnv

LS_CONFIGS = {
    "test_l1_frozen_mismatch":        ["default", "no_scan", "delay3", "short"],
    "test_l2_core_reset_rollback":    ["default", "no_scan", "delay1", "delay3", "chain1"],
    "test_l4_ack_stuck_high":         ["default", "no_scan"],
    "test_l4_ack_stuck_after_rise":   ["short", "no_scan"],
    "test_l4_ack_stuck_low":          ["default", "no_scan"],
    "test_l5_selftest_first_cycle":   ["default", "delay1", "delay3", "groups16"],
    "test_l5_selftest_meets_timer":   ["short", "groups16"],
    "test_l5_selftest_meets_mismatch": ["default", "groups16", "odd"],
}


# =============================================================================
# L1: frozen mismatch through a long acknowledge wait
# =============================================================================

@cocotb.test()
async def test_l1_frozen_mismatch(dut):
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await env.tick(p.delay + 4)
    if p.chains:
        await env.checkpoint()
    await env.tick(30)

    # the main core stops with the upset inside, and the SoC answers late
    env.recovery("auto", rise=(600, 700), fall=(200, 300))
    env.flip("main", env.layout.mix(env.visible_bit()), env.now + 5)
    fault = await env.until(lambda s: s.fault_event, 30, "fault_event after the upset")
    await env.recovered(limit=20000)
    env.recovery("auto", rise=(1, 6), fall=(1, 6))
    start = env.now
    await env.tick(500)

    assert env.fault_pulses() == [fault.cycle], f"fault_event pulses {env.fault_pulses()}, expected one"
    waited = env.count(lambda s: s.recovery_req and not s.recovery_ack, fault.cycle)
    assert waited >= 600, f"the rollback waited only {waited} cycles for recovery_ack"
    assert (await env.reg("MISMATCH_COUNT"), await env.reg("ROLLBACK_COUNT")) == (1, 1)
    status = await env.status()
    assert status["state"] == ST_RUN and status["rollbacks"] == 1, status
    differing = env.running_window_ok(start, env.now)
    assert not differing, f"soc_out not main_out after the resume, cycles {differing[:5]}"
    env.finish()


# =============================================================================
# L2: rollback by core reset, seen by the core
# =============================================================================

@cocotb.test()
async def test_l2_core_reset_rollback(dut):
    """A soft error before the first checkpoint recovers through a core reset."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    reset_state = env.layout.reset_state
    await env.tick(p.delay + 60)
    seen = {}

    # Each core's state is read in the cycle in which its reset rises again.
    def watch(env_, cycle):
        if not env_.samples:
            return True
        for core, port in (("main", "main_rst_n"), ("checker", "checker_rst_n")):
            if core in seen or cycle < started:
                continue
            if int(getattr(env_.dut, port).value) and not getattr(env_.samples[-1], port):
                seen[core] = (cycle, env_.core_state(core))
        return len(seen) < 2

    started = env.now
    env.hooks.append(watch)
    env.flip("main", env.layout.mix(env.visible_bit()), env.now + 3)
    fault = await env.until(lambda s: s.fault_event, 30, "fault_event after the upset")
    await env.recovered()
    await env.tick(300)

    # the core reset: reset with clocks for four cycles, then stopped in the reset state
    low = [s for s in env.samples[fault.cycle:] if not s.main_rst_n]
    assert len(low) == 4, f"main_rst_n low in {len(low)} cycles of the rollback, expected 4"
    assert all(s.main_edge for s in low), "main core clock stopped while its reset was low"
    release = low[-1].cycle + 1
    for core in ("main", "checker"):
        assert core in seen, f"{core} core reset never released"
        cycle, state = seen[core]
        assert state == reset_state, f"{core} core state after its release in cycle {cycle} is not its reset state"
    assert seen["checker"][0] == seen["main"][0] + p.delay, f"checker released at {seen['checker'][0]}"
    resume = env.resume_cycle(release)
    assert not any(s.main_edge for s in env.samples[release:resume]), "main core clocked between release and resume"
    assert env.fault_pulses() == [fault.cycle], f"fault_event pulses {env.fault_pulses()}"
    assert (await env.reg("MISMATCH_COUNT"), await env.reg("ROLLBACK_COUNT")) == (1, 1)
    status = await env.status()
    assert status["state"] == ST_RUN and not status["bank_valid"], status
    env.finish()


# =============================================================================
# L4: stuck recovery_ack
# =============================================================================

async def stuck_ack(env, timeout):
    p = env.p
    await env.tick(p.delay + 4)
    if p.chains:
        await env.checkpoint()
    await env.set_reg("RECOVERY_TIMEOUT", timeout)
    await env.set_reg("CTRL", 3 | 1 << (8 + EV_FATAL))
    error, _ = await env.command("INJECT", group=0)
    assert not error
    return await env.until(lambda s: s.fault_event, 10, "fault_event after INJECT")


async def expect_timeout_fatal(env, fatal_cycle):
    await env.until_cycle(fatal_cycle + env.p.delay + 10)
    alarm = env.first(lambda s: s.alarm_p or not s.alarm_n, max(env.first_release, fatal_cycle - 200))
    assert alarm is not None and alarm.cycle == fatal_cycle, \
        f"alarm from cycle {alarm.cycle if alarm else None}, expected {fatal_cycle}"
    assert all((s.alarm_p, s.alarm_n) == (1, 0) for s in env.samples[fatal_cycle:]), "alarm pair not 10 in FATAL"
    assert not any(s.recovery_req for s in env.samples[fatal_cycle:]), "recovery_req high in FATAL"
    status = await env.status()
    assert status["state"] == ST_FATAL and status["fatal_cause"] == CAUSE_TIMEOUT, status
    assert (await env.reg("EVENTS")) & 1 << EV_FATAL
    assert env.samples[-1].irq, "irq low with FATAL set and enabled"
    env.finish()


@cocotb.test()
async def test_l4_ack_stuck_high(dut):
    """recovery_ack high before the request: RB_WAIT_LOW runs out."""
    env = LsEnv(dut)
    await env.start()
    timeout = 25
    env.recovery("high")
    fault = await stuck_ack(env, timeout)
    assert not any(s.recovery_req for s in env.samples[fault.cycle:]), "recovery_req raised with the ack high"
    await expect_timeout_fatal(env, fault.cycle + 1 + timeout)


@cocotb.test()
async def test_l4_ack_stuck_after_rise(dut):
    """recovery_ack never falls after the request: RB_RELEASE runs out."""
    env = LsEnv(dut)
    await env.start()
    timeout = 40

    def stick(env_, cycle):
        if env_.recovery_value:
            env_.recovery("high")
            return False
        return True

    fault = await stuck_ack(env, timeout)
    env.hooks.append(stick)
    fall = await env.until(lambda s: s.recovery_req == 0 and s.recovery_ack, 100000, "recovery_req falling")
    await expect_timeout_fatal(env, fall.cycle + 1 + timeout)


@cocotb.test()
async def test_l4_ack_stuck_low(dut):
    """recovery_ack never rises: RB_WAIT_HIGH runs out."""
    env = LsEnv(dut)
    await env.start()
    timeout = 30
    env.recovery("low")
    fault = await stuck_ack(env, timeout)
    request = await env.until(lambda s: s.recovery_req, 10, "recovery_req")
    assert request.cycle == fault.cycle + 1, f"recovery_req from {request.cycle}, fault_event in {fault.cycle}"
    await expect_timeout_fatal(env, request.cycle + 1 + timeout)


# =============================================================================
# L5: self-test against reset, the timer and a real mismatch
# =============================================================================

@cocotb.test()
async def test_l5_selftest_first_cycle(dut):
    env = LsEnv(dut)
    early = cocotb.start_soon(env.in_reset(env.command, "SELFTEST"))
    release = await env.start()
    p = env.p
    everyone = (1 << p.groups) - 1

    # refused in R and while the checker is still in reset
    error, cycle = await early
    assert cycle == release and error, f"SELFTEST in cycle {cycle} (R = {release}) gave PSLVERR {error}"
    if p.delay > 1:
        error, cycle = await env.command("SELFTEST", at=release + p.delay)
        assert error, f"SELFTEST in cycle R + D ({cycle}) accepted with the compare masked"
    await env.tick(p.groups + 4)
    status = await env.status()
    assert not status["selftest_busy"], status
    assert await env.reg("SELFTEST_RESULT") == 0, "a refused SELFTEST loaded a result"
    assert await env.reg("EVENTS") == 0, "a refused SELFTEST set an event"

    # accepted once the compare is live, and every group passes
    error, cycle = await env.command("SELFTEST")
    assert not error, f"SELFTEST refused in cycle {cycle} with the compare live"
    await env.tick(p.groups + 4)
    assert await env.reg("SELFTEST_RESULT") == everyone
    assert await env.reg("EVENTS") == 0
    env.finish()


@cocotb.test()
async def test_l5_selftest_meets_timer(dut):
    """The interval timer falls due during a self-test, and the checkpoint waits for its end."""
    env = LsEnv(dut)
    release = await env.start()
    p = env.p
    everyone = (1 << p.groups) - 1
    await env.tick(p.delay + 20)

    # the timer counts RUN cycles from R, so it falls due two cycles into the self-test
    access = env.now + 6
    interval = access + 2 - release
    await env.set_reg("CKPT_INTERVAL", interval)
    error, cycle = await env.command("SELFTEST", at=access)
    assert not error and cycle == access, f"SELFTEST in cycle {cycle} refused or late"
    sample = await env.until(lambda s: s.main_quiesce_req, 200, "checkpoint after the self-test")
    assert sample.cycle >= access + 2 + p.groups, \
        f"checkpoint started in cycle {sample.cycle}, inside the self-test of cycle {access}"

    # SELFTEST is refused while the checkpoint runs
    error, cycle = await env.command("SELFTEST")
    assert error, f"SELFTEST accepted in cycle {cycle}, inside the checkpoint"
    await env.until(lambda s: not s.main_quiesce_req, 100000, "end of the checkpoint")
    await env.tick(p.delay + 3)
    assert await env.reg("SELFTEST_RESULT") == everyone
    events = await env.reg("EVENTS")
    assert events == 1 << EV_CKPT_DONE, f"EVENTS 0x{events:x}, expected CKPT_DONE only"
    assert await env.reg("CKPT_COUNT") >= 1
    env.finish()


@cocotb.test()
async def test_l5_selftest_meets_mismatch(dut):
    """A real mismatch in another group ends the self-test without a result."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await env.tick(p.delay + 10)

    # an upset in the checker whose groups miss the group flipped in its first compare cycle
    access = env.now + 6
    compare = access + 3
    flipped = compare - access - 1
    bit = next(b for b in range(env.layout.mix_width)
               if env.mix_mask(b) and not env.mix_mask(b) >> flipped & 1)
    env.flip("checker", env.layout.mix(bit), compare - 1)
    error, cycle = await env.command("SELFTEST", at=access)
    assert not error and cycle == access, "SELFTEST refused or late"
    fault = await env.until(lambda s: s.fault_event, 20, "fault_event in the self-test")
    assert fault.cycle == compare + 2, f"fault_event in {fault.cycle}, compare difference in {compare}"
    await env.recovered()
    await env.tick(p.groups + 4)
    assert await env.reg("SELFTEST_RESULT") == 0, "an aborted self-test loaded its result"
    events = await env.reg("EVENTS")
    assert not events & 1 << EV_SELFTEST_FAIL, f"EVENTS 0x{events:x} after an aborted self-test"
    # the flip of the entry cycle stands in the loaded group register
    first = await env.reg("FIRST_MISMATCH")
    expected = env.mix_mask(bit) | 1 << flipped
    assert first == expected, f"FIRST_MISMATCH 0x{first:x}, expected 0x{expected:x}"
    assert (await env.reg("MISMATCH_COUNT"), await env.reg("ROLLBACK_COUNT")) == (1, 1)
    status = await env.status()
    assert not status["selftest_busy"], status
    env.finish()
