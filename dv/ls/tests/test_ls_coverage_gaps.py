# =============================================================================
# test_ls_coverage_gaps.py : saturation and corner cases the regression missed
# =============================================================================

import cocotb
from cocotb.handle import Force, Release

from ls_env import (
    CAUSE_LIMIT, EV_CKPT_DIFF, EV_CKPT_DONE, EV_CKPT_LATE, EV_FATAL, EV_ROLLBACK_DONE, ST_FATAL, ST_RUN, LsEnv,
)

LS_CONFIGS = {
    "test_rollbacks_saturate":                ["short", "no_scan"],
    "test_counts_saturate":                   ["short"],
    "test_inject_and_clear_meet_timer":       ["short"],
    "test_inject_and_clear_meet_mismatch":    ["short", "no_scan"],
    "test_selftest_refusals":                 ["short"],
    "test_events_clear_each":                 ["short"],
    "test_state_difference_at_limit":         ["short"],
    "test_first_mismatch_clear_meets_event":  ["short"],
    "test_selftest_meets_timer_and_mismatch": ["short"],
}

WAIT_CKPT = 200000
COUNT_MAX = 0xFFFF
ROLLBACKS_MAX = 15

# register, design index of its counter in the register file, model attribute
COUNTERS = {
    "CKPT_COUNT":     (0, "ckpt_count"),
    "ROLLBACK_COUNT": (1, "rollback_count"),
    "MISMATCH_COUNT": (2, "mismatch_count"),
}


async def settle(env):
    await env.tick(env.p.delay + 4)


async def inject_rollback(env, group):
    error, access = await env.command("INJECT", group=group)
    assert not error, f"INJECT refused in cycle {access}"
    return await env.until(lambda s: s.fault_event, 10, "fault_event after INJECT")


# =============================================================================
# STATUS.ROLLBACKS
# =============================================================================

@cocotb.test()
async def test_rollbacks_saturate(dut):
    """Fifteen rollbacks under ROLLBACK_LIMIT 15 fill STATUS.ROLLBACKS, and the next mismatch is fatal."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await settle(env)
    await env.set_reg("CTRL", ROLLBACKS_MAX)

    for round_number in range(ROLLBACKS_MAX):
        fault = await inject_rollback(env, round_number % p.groups)
        assert (fault.alarm_p, fault.alarm_n) == (0, 1), f"alarm in round {round_number} below the limit"
        await env.recovered()
        await env.tick(p.delay + 3)
        status = await env.status()
        assert status["rollbacks"] == round_number + 1, status

    fault = await inject_rollback(env, p.groups - 1)
    assert (fault.alarm_p, fault.alarm_n) == (1, 0), "no alarm with the mismatch at ROLLBACKS = 15"
    await env.tick(p.delay + 8)
    status = await env.status()
    assert status["state"] == ST_FATAL and status["fatal_cause"] == CAUSE_LIMIT, status
    assert status["rollbacks"] == ROLLBACKS_MAX, status
    assert await env.reg("EVENTS") & 1 << EV_FATAL
    assert await env.reg("MISMATCH_COUNT") == ROLLBACKS_MAX + 1
    assert await env.reg("ROLLBACK_COUNT") == ROLLBACKS_MAX
    env.finish()


# =============================================================================
# Saturating counts
# =============================================================================

def preload(env, register, value):
    """Loads a count in the register file and in the checker's model alike.

    Reaching the top by real events would take some 65,000 rollbacks, so the
    count is written through the hierarchy in an idle cycle, and the model
    is given the same value so that the cycle checker keeps comparing.
    """
    index, attribute = COUNTERS[register]
    env.dut.u_dut.u_regs.g_count[index].g_counter.count.value = value
    setattr(env.checker.model, attribute, value)


@cocotb.test()
async def test_counts_saturate(dut):
    """Every count stops at 0xFFFF and holds there through further events."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await settle(env)
    await env.set_reg("CTRL", ROLLBACKS_MAX)
    assert env.checker is not None and not env.errors, env.errors

    # The register checker sees the preload as a count that jumped, so it
    # is suspended for the preload and the two cycles after it.
    start = COUNT_MAX - 1
    suspended = dut.u_dut.u_regs.u_mlb_ls_regs_chk.suspended
    suspended.value = Force(1)
    await env.tick(1)
    for register in COUNTERS:
        preload(env, register, start)
    await env.tick(2)
    suspended.value = Release()
    for register in COUNTERS:
        assert await env.reg(register) == start, f"{register} did not take the preload"

    # three checkpoints, the last two at the top
    for round_number in range(3):
        cycles = await env.checkpoint()
        assert cycles["fault"] is None, f"checkpoint {round_number} found a difference"
        count = await env.reg("CKPT_COUNT")
        assert count == min(start + round_number + 1, COUNT_MAX), f"CKPT_COUNT 0x{count:x}"

    # three rollbacks, each one mismatch event and one completed rollback
    for round_number in range(3):
        await inject_rollback(env, round_number % p.groups)
        await env.recovered()
        await env.tick(p.delay + 3)
        expected = min(start + round_number + 1, COUNT_MAX)
        for register in ("ROLLBACK_COUNT", "MISMATCH_COUNT"):
            count = await env.reg(register)
            assert count == expected, f"{register} 0x{count:x} after rollback {round_number}"
    env.finish()


# =============================================================================
# Commands meeting the timer and a mismatch
# =============================================================================

async def due_cycle(env, interval):
    """Sets CKPT_INTERVAL in RUN and returns the first cycle in which the timer is due."""
    model = env.checker.model
    await env.set_reg("CKPT_INTERVAL", interval)
    await env.tick(2)
    assert model.state == "RUN", f"model in {model.state}"
    due = env.now + interval - model.timer
    assert due - 3 > env.now + 2, "timer due too soon"
    return due


@cocotb.test()
async def test_inject_and_clear_meet_timer(dut):
    """INJECT and CLEAR_ROLLBACKS accepted in the cycle in which the timer starts a checkpoint."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await settle(env)
    await env.set_reg("CTRL", 4)
    interval = 300

    # INJECT flips in the cycle after the start, so the mismatch is taken in the checkpoint
    due = await due_cycle(env, interval)
    error, access = await env.command("INJECT", p.groups - 1, at=due)
    assert not error and access == due, f"INJECT access in cycle {access}, due in {due}"
    request = await env.until(lambda s: s.main_quiesce_req, 5, "quiesce request of the timer checkpoint")
    fault = await env.until(lambda s: s.fault_event, 10 + p.delay, "fault_event of the injection")
    assert request.cycle <= fault.cycle, "the injection was taken before the checkpoint started"
    await env.until_running()
    await env.set_reg("CKPT_INTERVAL", 0)
    assert await env.reg("CKPT_COUNT") == 0, "the checkpoint cut by the mismatch committed"
    assert (await env.status())["rollbacks"] == 1

    # CLEAR_ROLLBACKS takes effect and the checkpoint runs
    due = await due_cycle(env, interval)
    error, access = await env.command("CLEAR_ROLLBACKS", at=due)
    assert not error and access == due, f"CLEAR_ROLLBACKS access in cycle {access}, due in {due}"
    assert (await env.status())["rollbacks"] == 0
    await env.until(lambda s: not s.main_quiesce_req, WAIT_CKPT, "end of the timer checkpoint")
    await env.set_reg("CKPT_INTERVAL", 0)
    assert await env.reg("CKPT_COUNT") == 1
    env.finish()


@cocotb.test()
async def test_inject_and_clear_meet_mismatch(dut):
    """INJECT and CLEAR_ROLLBACKS accepted in the cycle of a mismatch event have no effect."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await settle(env)
    await env.set_reg("CTRL", 4)

    # a first rollback, so that a CLEAR that took effect would show
    await inject_rollback(env, 0)
    await env.until_running()
    assert (await env.status())["rollbacks"] == 1

    # An INJECT accepted in cycle a flips in a + 1, and its mismatch event is in a + 2.
    for command in ("CLEAR_ROLLBACKS", "INJECT"):
        first = env.now + 4
        inject = cocotb.start_soon(env.command("INJECT", 1, at=first))
        other = cocotb.start_soon(env.command(command, p.groups - 1, at=first + 2))
        error, access = await inject
        assert not error and access == first
        error, access = await other
        assert not error and access == first + 2, f"{command} access in cycle {access}, not {first + 2}"
        fault = await env.until(lambda s: s.fault_event, 10, "fault_event")
        assert fault.cycle == first + 3, f"mismatch event in cycle {fault.cycle - 1}, expected {first + 2}"
        await env.until_running()
        await env.tick(p.delay + 8)
        assert env.fault_pulses(fault.cycle + 1) == [], f"{command} in the mismatch cycle made a mismatch"

    status = await env.status()
    assert status["rollbacks"] == 3, f"CLEAR_ROLLBACKS in the mismatch cycle took effect: {status}"
    assert await env.reg("MISMATCH_COUNT") == 3
    env.finish()


# =============================================================================
# Refusals and EVENTS
# =============================================================================

@cocotb.test()
async def test_selftest_refusals(dut):
    """SELFTEST and INJECT are refused while a self-test runs and while COMPARE_ON is low in RUN."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await settle(env)

    error, access = await env.command("SELFTEST")
    assert not error, f"SELFTEST refused in cycle {access}"
    for command in ("SELFTEST", "INJECT"):
        error, cycle = await env.command(command, at=env.now + 2)
        assert cycle <= access + p.groups, "the self-test ended before the second command"
        assert error, f"{command} accepted in cycle {cycle} during a self-test"
    await env.tick(p.groups + 4)
    assert await env.reg("SELFTEST_RESULT") == (1 << p.groups) - 1

    # After a rollback RUN is entered before the checker's compare is live
    # again, so a SELFTEST is tried every other cycle from the mismatch on.
    fault = await inject_rollback(env, 0)
    tries = []
    while True:
        error, cycle = await env.command("SELFTEST", at=env.now + 1)
        tries.append((cycle, error))
        if not error:
            break
        assert cycle - fault.cycle < 400, "SELFTEST never accepted after the rollback"
    status = await env.status()
    assert status["state"] == ST_RUN and status["compare_on"], status
    assert len(tries) > 1, "the first SELFTEST after the mismatch was accepted"
    await env.tick(p.groups + 4)
    assert await env.reg("SELFTEST_RESULT") == (1 << p.groups) - 1
    env.finish()


@cocotb.test()
async def test_events_clear_each(dut):
    """Each EVENTS bit clears alone, and a set in the cycle of its clearing write wins."""
    env = LsEnv(dut)
    await env.start(ack_lag=7)
    p = env.p
    await settle(env)

    # a late checkpoint sets CKPT_DONE and CKPT_LATE
    await env.set_reg("QUIESCE_TIMEOUT", 2)
    await env.checkpoint()
    assert await env.reg("EVENTS") == 1 << EV_CKPT_DONE | 1 << EV_CKPT_LATE
    await env.set_reg("EVENTS", 1 << EV_CKPT_LATE)
    assert await env.reg("EVENTS") == 1 << EV_CKPT_DONE
    await env.set_reg("EVENTS", 1 << EV_CKPT_DONE)
    assert await env.reg("EVENTS") == 0

    # ROLLBACK_LIMIT 0 makes the next mismatch event fatal, in cycle access + 2
    await env.set_reg("CTRL", 0)
    access = env.now + 4
    inject = cocotb.start_soon(env.command("INJECT", 0, at=access))
    clear = cocotb.start_soon(env.write("EVENTS", 0x3F, at=access + 2))
    error, cycle = await inject
    assert not error and cycle == access
    error, cycle = await clear
    assert not error and cycle == access + 2
    fault = await env.until(lambda s: s.fault_event, 10, "fault_event")
    assert fault.cycle == access + 3
    assert (fault.alarm_p, fault.alarm_n) == (1, 0)
    assert await env.reg("EVENTS") == 1 << EV_FATAL, "FATAL lost to the write in its set cycle"
    await env.set_reg("EVENTS", 1 << EV_FATAL)
    assert await env.reg("EVENTS") == 0
    status = await env.status()
    assert status["state"] == ST_FATAL and status["fatal_cause"] == CAUSE_LIMIT, status
    env.finish()


# =============================================================================
# State difference at the limit and FIRST_MISMATCH
# =============================================================================

async def wait_hidden_window(env, margin):
    """Waits until the core's counter is far enough from its wrap for a hidden upset to stay hidden."""
    layout = env.layout
    period = 1 << layout.count_width
    while True:
        state = env.core_state("main")
        count = (state >> layout.count_lsb) & (period - 1)
        if period - 1 - count > margin:
            return
        await env.tick(period - count + 4)


@cocotb.test()
async def test_state_difference_at_limit(dut):
    """Under ROLLBACK_LIMIT 0 a checkpoint that finds a state difference ends in FATAL."""
    env = LsEnv(dut)
    await env.start()
    await settle(env)
    await env.set_reg("CTRL", 0)

    await wait_hidden_window(env, 4 * env.p.length + 2000)
    upset = env.now + 2
    env.flip("main", env.layout.slow(17), upset)
    await env.tick(50)
    assert not env.fault_pulses(), "the hidden upset reached an output"

    cycles = await env.checkpoint()
    assert cycles["fault"] is not None, f"no state difference found: {cycles}"
    fault = env.samples[cycles["fault"]]
    assert (fault.alarm_p, fault.alarm_n) == (1, 0), "no alarm with the state difference at the limit"
    status = await env.status()
    assert status["state"] == ST_FATAL and status["fatal_cause"] == CAUSE_LIMIT, status
    assert not status["bank_valid"], f"the differing checkpoint was kept: {status}"
    assert await env.reg("EVENTS") == 1 << EV_CKPT_DIFF | 1 << EV_FATAL
    assert (await env.reg("CKPT_COUNT"), await env.reg("MISMATCH_COUNT")) == (0, 1)
    assert await env.reg("FIRST_MISMATCH") == 0, "a state difference loaded FIRST_MISMATCH"
    await env.set_reg("EVENTS", 1 << EV_CKPT_DIFF)
    assert await env.reg("EVENTS") == 1 << EV_FATAL
    env.finish()


@cocotb.test()
async def test_first_mismatch_clear_meets_event(dut):
    """A write that empties FIRST_MISMATCH in the cycle of a mismatch event lets the event load it."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await settle(env)
    await env.set_reg("CTRL", 4)
    await inject_rollback(env, 0)
    await env.until_running()
    assert await env.reg("FIRST_MISMATCH") == 1

    # the INJECT of cycle a makes its mismatch event in a + 2
    last = p.groups - 1
    access = env.now + 4
    inject = cocotb.start_soon(env.command("INJECT", last, at=access))
    clear = cocotb.start_soon(env.write("FIRST_MISMATCH", 1, at=access + 2))
    error, cycle = await inject
    assert not error and cycle == access
    error, cycle = await clear
    assert not error and cycle == access + 2
    fault = await env.until(lambda s: s.fault_event, 10, "fault_event")
    assert fault.cycle == access + 3
    await env.until_running()
    first = await env.reg("FIRST_MISMATCH")
    assert first == 1 << last, f"FIRST_MISMATCH 0x{first:x}, expected group {last} alone"
    env.finish()


# =============================================================================
# SELFTEST meeting the timer and a mismatch
# =============================================================================

@cocotb.test()
async def test_selftest_meets_timer_and_mismatch(dut):
    """SELFTEST in the cycle the timer falls due runs first, and SELFTEST in a mismatch cycle does nothing."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    everyone = (1 << p.groups) - 1
    await settle(env)
    await env.set_reg("CTRL", 4)

    # the checkpoint that falls due waits for the self-test
    due = await due_cycle(env, 300)
    error, access = await env.command("SELFTEST", at=due)
    assert not error and access == due, f"SELFTEST access in cycle {access}, due in {due}"
    request = await env.until(lambda s: s.main_quiesce_req, 200, "checkpoint after the self-test")
    assert request.cycle > access + p.groups, \
        f"checkpoint requested in cycle {request.cycle}, inside the self-test of cycle {access}"
    await env.until(lambda s: not s.main_quiesce_req, WAIT_CKPT, "end of the checkpoint")
    await env.set_reg("CKPT_INTERVAL", 0)
    assert await env.reg("SELFTEST_RESULT") == everyone
    assert await env.reg("EVENTS") == 1 << EV_CKPT_DONE
    assert await env.reg("CKPT_COUNT") == 1

    # a SELFTEST accepted with the mismatch event of an INJECT starts nothing
    await env.set_reg("EVENTS", 0x3F)
    first = env.now + 4
    inject = cocotb.start_soon(env.command("INJECT", 0, at=first))
    selftest = cocotb.start_soon(env.command("SELFTEST", at=first + 2))
    error, cycle = await inject
    assert not error and cycle == first
    error, cycle = await selftest
    assert not error and cycle == first + 2, f"SELFTEST access in cycle {cycle}, not {first + 2}"
    fault = await env.until(lambda s: s.fault_event, 10, "fault_event")
    assert fault.cycle == first + 3, f"mismatch event in cycle {fault.cycle - 1}, expected {first + 2}"
    await env.until_running()
    await env.tick(p.groups + p.delay + 4)
    status = await env.status()
    assert not status["selftest_busy"], status
    assert env.fault_pulses(fault.cycle + 1) == [], "a self-test flip was taken as a mismatch"
    assert await env.reg("EVENTS") == 1 << EV_ROLLBACK_DONE
    env.finish()
