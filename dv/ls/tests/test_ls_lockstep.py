# =============================================================================
# test_ls_lockstep.py : soft errors, compare, escalation and figures
# =============================================================================

import cocotb
from cocotb.handle import Force, Release

from ls_env import (
    CAUSE_LIMIT, EV_CKPT_DONE, EV_CKPT_LATE, EV_FATAL, EV_ROLLBACK_DONE, EV_SELFTEST_FAIL, ST_CKPT_QUIESCE,
    ST_FATAL, ST_RB_WAIT_LOW, ST_RUN, LsEnv, status_fields,
)

LS_CONFIGS = {
    "test_soft_error_main":        ["default", "delay1", "delay3", "no_scan", "short", "chain2", "chain1",
                                    "groups16", "odd", "wide"],
    "test_soft_error_checker":     ["default", "delay1", "delay3", "no_scan", "short", "chain2", "chain1",
                                    "groups16", "odd"],
    "test_inject_every_group":     ["default", "no_scan", "groups16", "odd", "chain1"],
    "test_selftest_pass":          ["default", "groups16", "odd", "delay1", "delay3"],
    "test_selftest_stuck_group":   ["default", "groups16", "odd"],
    "test_selftest_cut_short":     ["default", "groups16", "odd", "delay1"],
    "test_escalation_limit0":      ["default", "no_scan"],
    "test_escalation_limit1":      ["short", "no_scan"],
    "test_escalation_limit3":      ["short", "no_scan"],
    "test_second_mismatch":        ["default", "no_scan", "delay1", "delay3"],
    "test_transient_at_resume":    ["default", "no_scan", "delay1", "delay3"],
    "test_late_quiesce":           ["short", "delay3"],
    "test_mismatch_in_stop":       ["short", "delay1", "delay3", "chain2"],
    "test_figures":                ["default", "delay1", "delay3", "no_scan", "odd", "wide"],
}


async def settle(env):
    """Lets the checker leave reset so that the compare is live."""
    await env.tick(env.p.delay + 4)


async def expect_counts(env, mismatches, rollbacks, checkpoints=None):
    seen = (await env.reg("MISMATCH_COUNT"), await env.reg("ROLLBACK_COUNT"))
    assert seen == (mismatches, rollbacks), \
        f"MISMATCH_COUNT, ROLLBACK_COUNT read {seen}, expected {(mismatches, rollbacks)}"
    if checkpoints is not None:
        count = await env.reg("CKPT_COUNT")
        assert count == checkpoints, f"CKPT_COUNT reads {count}, expected {checkpoints}"


async def run_clean(env, cycles):
    """Runs a number of cycles and fails on any fault pulse or output difference."""
    start = env.now
    await env.tick(cycles)
    faults = env.fault_pulses(start)
    assert not faults, f"fault_event in cycles {faults} of a clean run"
    differing = env.running_window_ok(start, env.now)
    assert not differing, f"soc_out differs from main_out while running, cycles {differing[:5]}"


# =============================================================================
# Soft errors
# =============================================================================

async def soft_error(env, core):
    p = env.p
    await settle(env)
    checkpoints = 0
    if p.chains:
        cycles = await env.checkpoint()
        assert cycles["fault"] is None, f"first checkpoint found a difference: {cycles}"
        checkpoints = 1
        await run_clean(env, p.delay + 40)

    # one upset in a mixing flop, which reaches the outputs in the next cycle
    bit = env.visible_bit()
    flip_cycle = env.now + env.random.randrange(20, 60)
    env.flip(core, env.layout.mix(bit), flip_cycle)
    await env.until_cycle(flip_cycle + 1)
    first_compare = flip_cycle + 1 + (p.delay if core == "main" else 0)
    fault = await env.until(lambda s: s.fault_event, 20, "fault_event after the upset")
    assert fault.cycle == first_compare + 2, \
        f"fault_event in cycle {fault.cycle}, expected {first_compare + 2} for a {core} upset"
    assert fault.soc_out == p.safe_out, f"soc_out 0x{fault.soc_out:x} with fault_event, not SAFE_OUT"

    await env.recovered()
    await run_clean(env, 300)
    resume = env.resume_cycle(fault.cycle)
    assert len(env.fault_pulses(fault.cycle)) == 1, f"fault pulses {env.fault_pulses(fault.cycle)}"
    await expect_counts(env, 1, 1, checkpoints)
    first = await env.reg("FIRST_MISMATCH")
    assert first == env.mix_mask(bit), f"FIRST_MISMATCH 0x{first:x}, expected 0x{env.mix_mask(bit):x}"
    events = await env.reg("EVENTS")
    assert events & 1 << EV_ROLLBACK_DONE and not events & 1 << EV_FATAL, f"EVENTS 0x{events:x}"
    status = await env.status()
    assert status["state"] == ST_RUN and status["rollbacks"] == 1, status
    if p.chains:
        assert env.restores == 1, f"{env.restores} restores seen"
    isolated = [s.cycle for s in env.samples[fault.cycle:resume] if s.soc_out != p.safe_out]
    assert not isolated, f"soc_out left SAFE_OUT in the rollback, cycles {isolated[:5]}"
    env.finish()


@cocotb.test()
async def test_soft_error_main(dut):
    env = LsEnv(dut)
    await env.start()
    await soft_error(env, "main")


@cocotb.test()
async def test_soft_error_checker(dut):
    env = LsEnv(dut)
    await env.start()
    await soft_error(env, "checker")


# =============================================================================
# Injection
# =============================================================================

@cocotb.test()
async def test_inject_every_group(dut):
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await settle(env)
    await env.set_reg("CTRL", 15)
    if p.chains:
        await env.checkpoint()

    for group in range(p.groups):
        await env.write("FIRST_MISMATCH", 0xFFFF)
        error, access = await env.command("INJECT", group=group)
        assert not error, f"INJECT {group} refused in cycle {access}"
        fault = await env.until(lambda s: s.fault_event, 10, f"fault_event after INJECT {group}")
        assert fault.cycle == access + 3, f"INJECT {group} in cycle {access} gave fault_event in {fault.cycle}"
        await env.recovered()
        first = await env.reg("FIRST_MISMATCH")
        assert first == 1 << group, f"FIRST_MISMATCH 0x{first:x} after INJECT {group}"
        await expect_counts(env, group + 1, group + 1)
        error, _ = await env.command("CLEAR_ROLLBACKS")
        assert not error, "CLEAR_ROLLBACKS refused"
        await run_clean(env, p.delay + 4)
    env.finish()


# =============================================================================
# Self-test
# =============================================================================

async def selftest(env, probes):
    """SELFTEST with reads at the given offsets from its access cycle; returns the reads."""
    error, access = await env.command("SELFTEST")
    assert not error, f"SELFTEST refused in cycle {access}"
    reads = {}
    for offset, name in probes:
        data, error, cycle = await env.read(name, at=access + offset)
        assert not error and cycle == access + offset, f"{name} read at {cycle}, PSLVERR {error}"
        reads[offset, name] = data
    await env.tick(env.p.groups + 4)
    return access, reads


@cocotb.test()
async def test_selftest_pass(dut):
    env = LsEnv(dut)
    await env.start()
    p = env.p
    g = p.groups
    everyone = (1 << g) - 1
    await settle(env)
    start = env.now

    _, reads = await selftest(env, [(g + 1, "SELFTEST_RESULT"), (g + 3, "STATUS")])
    assert reads[g + 1, "SELFTEST_RESULT"] == 0, "SELFTEST_RESULT loaded before 2 + G cycles"
    assert not status_fields(reads[g + 3, "STATUS"])["selftest_busy"], "SELFTEST_BUSY high after the load"

    _, reads = await selftest(env, [(2, "STATUS"), (g + 1, "STATUS"), (g + 3, "SELFTEST_RESULT")])
    assert status_fields(reads[2, "STATUS"])["selftest_busy"], "SELFTEST_BUSY low during the self-test"
    assert status_fields(reads[g + 1, "STATUS"])["selftest_busy"], "SELFTEST_BUSY low in cycle G + 1"
    assert reads[g + 3, "SELFTEST_RESULT"] == everyone, f"SELFTEST_RESULT 0x{reads[g + 3, 'SELFTEST_RESULT']:x}"

    _, reads = await selftest(env, [(g + 2, "STATUS"), (g + 4, "EVENTS")])
    assert not status_fields(reads[g + 2, "STATUS"])["selftest_busy"], "SELFTEST_BUSY high in cycle G + 2"
    assert reads[g + 4, "EVENTS"] == 0, f"EVENTS 0x{reads[g + 4, 'EVENTS']:x} after passing self-tests"

    # the flips are not mismatch events
    assert not env.fault_pulses(start), f"fault_event in a self-test, cycles {env.fault_pulses(start)}"
    await expect_counts(env, 0, 0)
    assert await env.reg("FIRST_MISMATCH") == 0
    env.finish()


@cocotb.test()
async def test_selftest_stuck_group(dut):
    """The compare of one group is held at zero through its flip cycle."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    everyone = (1 << p.groups) - 1
    await settle(env)
    await env.set_reg("CTRL", 1 << (8 + EV_SELFTEST_FAIL) | 1)
    error, access = await env.command("SELFTEST")
    assert not error, "first SELFTEST refused"
    await env.tick(p.groups + 4)
    assert await env.reg("SELFTEST_RESULT") == everyone

    # The cycle model cannot follow a forced net, so it stops before the force.
    if env.checker is not None:
        env.finish()
        env.checker = None
    stuck = env.random.randrange(p.groups)
    compare = dut.u_dut.u_cmp.group_diff
    error, access = await env.command("SELFTEST", at=env.now + 2)
    assert not error, "second SELFTEST refused"

    # The compare checker is suspended from the forced cycle through the one
    # that shows it, and every other checker stays on.
    suspended = dut.u_dut.u_cmp.u_mlb_ls_cmp_chk.suspended

    def hold(env_, cycle):
        if cycle == access + 1 + stuck:
            suspended.value = Force(1)
            compare.value = Force(0)
        elif cycle == access + 2 + stuck:
            compare.value = Release()
        elif cycle == access + 3 + stuck:
            suspended.value = Release()
            return False
        return True

    env.hooks.append(hold)
    await env.tick(p.groups + 4)
    result = await env.reg("SELFTEST_RESULT")
    assert result == everyone & ~(1 << stuck), f"SELFTEST_RESULT 0x{result:x} with group {stuck} held"
    events = await env.reg("EVENTS")
    assert events == 1 << EV_SELFTEST_FAIL, f"EVENTS 0x{events:x}, expected SELFTEST_FAIL only"
    assert env.samples[-1].irq, "irq low with SELFTEST_FAIL set and enabled"

    # sticky until cleared
    await env.tick(20)
    assert await env.reg("EVENTS") == 1 << EV_SELFTEST_FAIL
    await env.write("EVENTS", 1 << EV_SELFTEST_FAIL)
    await env.tick(1)
    assert not env.samples[-1].irq, "irq high after SELFTEST_FAIL was cleared"
    await expect_counts(env, 0, 0)
    env.finish()


@cocotb.test()
async def test_selftest_cut_short(dut):
    """Real differences of one or two cycles end a self-test with a flip made in the entry cycle."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    assert p.groups >= 4, "the cases need groups 0 to 3"
    await settle(env)
    await env.set_reg("CTRL", 15)

    def lowest(group):
        return 1 << p.group_bits(group)[0]

    # (case, checker_out masks by offset from the SELFTEST access, entry
    # offset, FIRST_MISMATCH). The last case runs at ROLLBACK_LIMIT 0.
    cases = [
        ("group 3 with the flip of group 2", {3: lowest(3)}, 4, 0b1100),
        ("group 1 with its flip and after", {2: lowest(1) << 1, 3: lowest(1) << 1}, 4, 0b0110),
        ("the last group in the access cycle", {0: lowest(p.groups - 1)}, 1, 1 << (p.groups - 1)),
    ]
    for number, (what, masks, entry, first) in enumerate(cases):
        fatal = number == len(cases) - 1
        if fatal:
            await env.set_reg("CTRL", 0)
        access = env.now + 6
        for offset, mask in masks.items():
            env.flip_checker_out(mask, access + offset)
        command = cocotb.start_soon(env.command("SELFTEST", at=access))
        status_read = cocotb.start_soon(env.read("STATUS", at=access + entry + 1))
        error, cycle = await command
        assert not error and cycle == access, f"{what}: SELFTEST in cycle {cycle} refused or late"
        data, error, _ = await status_read
        fault = env.first(lambda s: s.fault_event, access)
        assert fault is not None and fault.cycle == access + entry + 1, \
            f"{what}: fault_event in cycle {fault and fault.cycle}, expected {access + entry + 1}"

        # the self-test is dropped at the entry, and the flip of that cycle starts nothing
        status = status_fields(data)
        state = ST_FATAL if fatal else ST_RB_WAIT_LOW
        assert not error and status["state"] == state and not status["selftest_busy"], \
            f"{what}: STATUS {status} after the entry"
        await env.tick(p.delay + 8)
        pulses = env.fault_pulses(access)
        assert pulses == [fault.cycle], f"{what}: fault pulses in cycles {pulses}"
        if not fatal:
            await env.recovered()
        seen = await env.reg("FIRST_MISMATCH")
        assert seen == first, f"{what}: FIRST_MISMATCH 0x{seen:x}, expected 0x{first:x}"
        assert await env.reg("MISMATCH_COUNT") == number + 1
        assert await env.reg("SELFTEST_RESULT") == 0, f"{what}: an aborted self-test loaded its result"
        events = await env.reg("EVENTS")
        assert not events & 1 << EV_SELFTEST_FAIL, f"{what}: EVENTS 0x{events:x}"
        if not fatal:
            await env.write("FIRST_MISMATCH", 0xFFFF)
            error, _ = await env.command("CLEAR_ROLLBACKS")
            assert not error, f"{what}: CLEAR_ROLLBACKS refused"
    env.finish()


# =============================================================================
# Escalation
# =============================================================================

async def escalation(env, limit):
    p = env.p
    await settle(env)
    await env.set_reg("CTRL", limit)
    for round_number in range(limit + 1):
        error, access = await env.command("INJECT", group=round_number % p.groups)
        assert not error, f"INJECT {round_number} refused"
        fault = await env.until(lambda s: s.fault_event, 10, "fault_event after INJECT")
        if round_number < limit:
            assert (fault.alarm_p, fault.alarm_n) == (0, 1), f"alarm in round {round_number} below the limit"
            await env.recovered()
            await run_clean(env, p.delay + 4)
            continue
        assert (fault.alarm_p, fault.alarm_n) == (1, 0), \
            f"alarm pair {fault.alarm_p}{fault.alarm_n} with the fault pulse at the limit {limit}"
    await env.tick(p.delay + 8)
    status = await env.status()
    assert status["state"] == ST_FATAL and status["fatal_cause"] == CAUSE_LIMIT, status
    events = await env.reg("EVENTS")
    assert events & 1 << EV_FATAL, f"EVENTS 0x{events:x} in FATAL"
    await expect_counts(env, limit + 1, limit)
    recent = env.samples[fault.cycle:]
    assert all(s.soc_out == p.safe_out for s in recent), "soc_out left SAFE_OUT in FATAL"
    assert all((s.alarm_p, s.alarm_n) == (1, 0) for s in recent), "alarm pair left its fatal code"
    assert not any(s.main_rst_n or s.recovery_req or s.main_scan_en for s in recent)
    assert not any(s.checker_rst_n for s in recent[p.delay + 1:]), "checker left reset in FATAL"
    # The first FATAL cycle is also the cycle after the entry, which stops the core.
    assert all(s.main_edge for s in recent[1:-1]), "main core clock stopped in FATAL"
    env.finish()


@cocotb.test()
async def test_escalation_limit0(dut):
    env = LsEnv(dut)
    await env.start()
    await escalation(env, 0)


@cocotb.test()
async def test_escalation_limit1(dut):
    env = LsEnv(dut)
    await env.start()
    await escalation(env, 1)


@cocotb.test()
async def test_escalation_limit3(dut):
    env = LsEnv(dut)
    await env.start()
    await escalation(env, 3)


@cocotb.test()
async def test_second_mismatch(dut):
    """A second soft error after a rollback, with no checkpoint between, is fatal."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await settle(env)
    for round_number in range(2):
        env.flip("main", env.layout.mix(round_number), env.now + 10)
        fault = await env.until(lambda s: s.fault_event, 40, "fault_event after the upset")
        if round_number == 0:
            await env.recovered()
            await run_clean(env, 100)
    assert (fault.alarm_p, fault.alarm_n) == (1, 0), "no alarm with the second mismatch"
    await env.tick(5)
    status = await env.status()
    assert status["state"] == ST_FATAL and status["fatal_cause"] == CAUSE_LIMIT, status
    await expect_counts(env, 2, 1)
    env.finish()


# =============================================================================
# Output transient at a resume
# =============================================================================

class ResumeGlitch:
    """Hook that glitches one main output in the first cycle of each of the next resumes.

    The resume is found at the ports. After a checkpoint it is the cycle in
    which main_quiesce_req falls without fault_event. After a rollback it is
    the cycle after recovery_ack is seen low in RB_RELEASE, whose cycles
    have recovery_req low after its fall.
    """

    def __init__(self, bit):
        self.bit = bit
        self.left = 0
        self.releasing = False
        self.cycles = []

    def __call__(self, env, cycle):
        if cycle < 2:
            return True
        dut = env.dut
        last, before = env.samples[cycle - 1], env.samples[cycle - 2]
        commit = last.main_quiesce_req and not int(dut.main_quiesce_req.value) and not int(dut.fault_event.value)
        if before.recovery_req and not last.recovery_req:
            self.releasing = True
        release = self.releasing and not last.recovery_req and not last.recovery_ack
        if release:
            self.releasing = False
        if (commit or release) and self.left:
            self.left -= 1
            self.cycles.append(cycle)
            env.glitch(self.bit, cycle)
        return True


async def glitched_resume(env, glitch, what):
    """Waits for the fault of a glitch in a resume cycle r and checks it against r + D + 2."""
    p = env.p
    fault = await env.until(lambda s: s.fault_event, 20000, f"fault_event after the glitch at the {what}")
    assert glitch.cycles, f"fault_event in cycle {fault.cycle} before any glitch at the {what}"
    resume = glitch.cycles[-1]
    first = env.samples[resume]
    before = env.samples[resume - 1]
    assert first.main_edge and not first.main_scan_en and first.main_rst_n, \
        f"glitch cycle {resume} is not a functional cycle of the main core"
    assert not (before.main_edge and before.main_rst_n and not before.main_scan_en), \
        f"the main core ran in cycle {resume - 1}, before the glitch at the {what}"
    assert first.soc_out == first.main_out, f"soc_out not main_out in the resume cycle {resume}"
    assert fault.cycle == resume + p.delay + 2, \
        f"fault_event in cycle {fault.cycle} after a glitch in the resume cycle {resume} of the {what}, " \
        f"expected {resume + p.delay + 2}"
    assert fault.soc_out == p.safe_out, f"soc_out 0x{fault.soc_out:x} with fault_event, not SAFE_OUT"
    return fault


@cocotb.test()
async def test_transient_at_resume(dut):
    """A main output that differs only in the first cycle after a resume is isolated and rolled back."""
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await settle(env)
    await env.set_reg("CTRL", 3)
    glitch = ResumeGlitch(env.random.randrange(p.outputs))
    env.hooks.append(glitch)

    # rollback by core reset, before any checkpoint
    glitch.left = 1
    error, access = await env.command("INJECT", group=0)
    assert not error, f"INJECT refused in cycle {access}"
    await env.until(lambda s: s.fault_event, 10, "fault_event after INJECT")
    await glitched_resume(env, glitch, "core reset rollback")
    await env.recovered()
    await run_clean(env, 50)
    rounds = 2

    # checkpoint, then rollback by restore
    if p.chains:
        glitch.left = 2
        error, access = await env.command("CKPT")
        assert not error, f"CKPT refused in cycle {access}"
        await glitched_resume(env, glitch, "checkpoint")
        await glitched_resume(env, glitch, "restore rollback")
        await env.recovered()
        await run_clean(env, 50)
        rounds = 4

    assert len(glitch.cycles) == rounds - 1, f"glitches in cycles {glitch.cycles}"
    assert env.restores == (2 if p.chains else 0), f"{env.restores} restores"
    await expect_counts(env, rounds, rounds, 1 if p.chains else 0)
    env.finish()


# =============================================================================
# Quiesce
# =============================================================================

@cocotb.test()
async def test_late_quiesce(dut):
    """The acknowledge comes after QUIESCE_TIMEOUT: CKPT_LATE is set and the wait goes on."""
    env = LsEnv(dut)
    await env.start(ack_lag=7)
    timeout = 2
    await settle(env)
    await env.set_reg("QUIESCE_TIMEOUT", timeout)
    error, access = await env.command("CKPT")
    assert not error, "CKPT refused"
    early = await env.read("EVENTS", at=access + 2)
    late = await env.read("EVENTS", at=access + 6)
    waiting = await env.read("STATUS", at=access + 8)
    sample = await env.until(lambda s: not s.main_quiesce_req, 20000, "end of the checkpoint")
    cycles = env.checkpoint_cycles(access, sample.cycle)
    q = cycles["q"]
    assert cycles["a"] == q + 8, f"acknowledge in cycle {cycles['a']}, the core lag gives {q + 8}"
    for data, _, cycle in (early, late):
        expected = 1 << EV_CKPT_LATE if cycle >= q + timeout + 1 else 0
        assert data == expected, f"EVENTS 0x{data:x} in cycle {cycle}, q = {q}, QUIESCE_TIMEOUT {timeout}"
    if waiting[2] <= cycles["a"]:
        assert status_fields(waiting[0])["state"] == ST_CKPT_QUIESCE, f"STATUS 0x{waiting[0]:x}"
    await env.tick(env.p.delay + 3)
    events = await env.reg("EVENTS")
    assert events == 1 << EV_CKPT_LATE | 1 << EV_CKPT_DONE, f"EVENTS 0x{events:x} after a late checkpoint"
    await expect_counts(env, 0, 0, 1)
    await run_clean(env, 100)
    env.finish()


# =============================================================================
# Mismatch in each cycle of the stop
# =============================================================================

@cocotb.test()
async def test_mismatch_in_stop(dut):
    """A mismatch event in every cycle of CKPT_QUIESCE and CKPT_STOP in which one can be taken."""
    env = LsEnv(dut)
    await env.start(ack_lag=3)
    p = env.p
    d = p.delay
    await settle(env)
    await env.set_reg("CTRL", 15)
    first = await env.checkpoint()
    assert first["fault"] is None, "first checkpoint found a difference"
    committed = env.checkpoint_state

    # (core, flip offset from a, expected fault_event offset from a), with a = q + 4 at a lag of 3
    cases = [("checker", offset, offset + 3) for offset in range(-3, d + 1)]
    cases += [("main", offset, offset + d + 3) for offset in (-1, 0)]
    for number, (core, offset, expected) in enumerate(cases):
        await env.write("EVENTS", 0x3F)
        bit = env.visible_bit()
        marks = {}

        def at_request(env_, cycle, core=core, offset=offset, bit=bit, marks=marks):
            if int(env_.dut.main_quiesce_req.value):
                marks["a"] = cycle + 4
                env_.flip(core, env_.layout.mix(bit), cycle + 4 + offset)
                return False
            return True

        env.hooks.append(at_request)
        error, access = await env.command("CKPT")
        assert not error, f"case {number}: CKPT refused"
        fault = await env.until(lambda s: s.fault_event, 200, f"case {number}: fault_event")
        a = marks["a"]
        assert env.samples[a].main_quiesce_ack and not env.samples[a - 1].main_quiesce_ack, \
            f"case {number}: acknowledge not first high in cycle {a}"
        assert fault.cycle == a + expected, \
            f"case {number} ({core} upset at a{offset:+d}): fault_event at a{fault.cycle - a:+d}, " \
            f"expected a{expected:+d}"
        assert not any(s.main_scan_en for s in env.samples[a:fault.cycle + 1]), \
            f"case {number}: shifting started before the mismatch was taken"
        await env.recovered()
        await run_clean(env, d + 20)
        assert env.checkpoint_state == committed, f"case {number}: a cut checkpoint was committed"
        await expect_counts(env, number + 1, number + 1, 1)
        error, _ = await env.command("CLEAR_ROLLBACKS")
        assert not error
    env.finish()


# =============================================================================
# Figures
# =============================================================================

def added_latency(pairs, most=4):
    """Smallest k for which every output equals its input k cycles earlier, 99 when none fits."""
    for k in range(most):
        if all(out == pairs[i - k][0] for i, (_, out) in enumerate(pairs) if i >= k):
            return k
    return 99


@cocotb.test()
async def test_figures(dut):
    env = LsEnv(dut)
    release = await env.start()
    p = env.p
    await settle(env)
    await env.tick(400)

    # no added latency while the pair runs
    running = env.samples[release + 1:env.now]
    env.figure("main_in_latency", added_latency([(s.soc_in, s.main_in) for s in running]), 0)
    env.figure("soc_out_latency", added_latency([(s.main_out, s.soc_out) for s in running]), 0)

    # first differing main output to SAFE_OUT and fault_event
    bit = env.visible_bit()
    flip_cycle = env.now + 7
    env.flip("main", env.layout.mix(bit), flip_cycle)
    fault = await env.until(lambda s: s.fault_event, 40, "fault_event")
    samples = env.samples
    t0 = next(t for t in range(flip_cycle - 5, fault.cycle)
              if samples[t].main_out != samples[t + p.delay].checker_out)
    isolated = next(s.cycle for s in samples[t0:] if s.soc_out == p.safe_out and s.fault_event)
    env.figure("mismatch_to_isolation", isolated - t0, p.delay + 2)
    assert isolated - t0 == p.delay + 2, f"isolation {isolated - t0} cycles after the first difference"
    late = [t for t in range(t0, isolated) if samples[t].soc_out != samples[t].main_out]
    assert not late, f"soc_out not main_out before the isolation, cycles {late}"

    await env.recovered()
    await run_clean(env, 50)
    env.finish()
