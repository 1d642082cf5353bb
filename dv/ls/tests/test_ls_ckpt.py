# =============================================================================
# test_ls_ckpt.py : checkpoint, restore and their timing
# =============================================================================

import cocotb

from ls_env import CAUSE_CRC, CAUSE_LIMIT, EV_CKPT_DIFF, EV_CKPT_DONE, EV_FATAL, EV_SELFTEST_FAIL, LsEnv

LS_CONFIGS = {
    "test_hidden_upset":          ["default"],
    "test_restores_match_record": ["default", "short", "delay1", "delay3"],
    "test_mismatch_in_ckpt":      ["default", "delay1", "delay3"],
    "test_mismatch_in_restore":   ["default"],
    "test_corrupted_bank":        ["default", "chain2", "chain1"],
    "test_partial_word":          ["chain2", "chain1", "wide", "pad1", "pad2", "pad4"],
    "test_meet_in_one_cycle":     ["default"],
    "test_ckpt_during_selftest":  ["default"],
    "test_ckpt_figures":          ["default", "wide", "chain2", "chain1", "pad1", "pad2", "pad4"],
}

WAIT = 200000


# =============================================================================
# Core state record
# =============================================================================

def in_reset(env, cycle):
    """True when the subsystem is in reset in a cycle, from rst_n as its two flops sample it."""
    samples = env.samples
    return cycle < 2 or not (samples[cycle - 2].rst_n and samples[cycle - 1].rst_n)


class StateRecord:
    """Both cores' state when a checkpoint starts shifting, checked after every restore."""

    def __init__(self, env):
        self.env = env
        self.shifting = None
        self.taken = None
        self.committed = None
        self.checkpoints = 0
        self.restores = 0
        self.restoring = False
        self.enabled = True
        self.allowed = {}
        env.hooks.append(self._hook)

    def _hook(self, env, cycle):
        dut = env.dut
        scan_en = int(dut.main_scan_en.value)
        request = int(dut.main_quiesce_req.value)
        if in_reset(env, cycle):
            self.committed = None
            self.taken = None
            self.shifting = None
            self.restoring = False
            return

        # checkpoint shift start and commit
        if scan_en and request and self.shifting is None:
            self.shifting = cycle
            self.taken = (env.core_state("main"), env.core_state("checker"))
            if self.taken[0] != self.taken[1]:
                self.taken = (self.taken[0], None)
        if self.shifting is not None and not request:
            if not int(dut.fault_event.value) and self.taken is not None:
                if self.taken[1] is None:
                    env.errors.append(f"cycle {cycle}: a checkpoint committed while the cores differed")
                self.committed = self.taken[0]
                self.checkpoints += 1
            self.shifting = None
            self.taken = None

        # restore end
        if scan_en and not request:
            self.restoring = True
        elif self.restoring:
            self.restoring = False
            self.restores += 1
            self.check(cycle)

    def check(self, cycle):
        allowed, self.allowed = self.allowed, {}
        if not self.enabled:
            return
        if self.committed is None:
            self.env.errors.append(f"cycle {cycle}: a restore ran with no committed checkpoint on record")
            return
        for core in ("main", "checker"):
            seen = self.env.core_state(core) ^ allowed.get(core, 0)
            if seen != self.committed:
                flops = [i for i in range(self.env.layout.flops) if (seen ^ self.committed) >> i & 1]
                self.env.errors.append(f"cycle {cycle}: {core} core after a restore differs from the record "
                                       f"at flops {flops[:8]}")


# =============================================================================
# Helpers
# =============================================================================

async def begin(env, ack_lag=0):
    release = await env.start(ack_lag=ack_lag)
    record = StateRecord(env)
    await env.tick(env.p.delay + 4)
    return release, record


def zero_lag_responder(env):
    """Answers recovery_req in the same cycle, so that the rollback has no SoC wait."""

    def hook(env, cycle):
        env.recovery_value = int(env.dut.recovery_req.value)

    env.recovery("hold")
    env.hooks.append(hook)


async def checkpoint(env):
    """Runs one checkpoint by command; returns (quiesce request cycle, end cycle, committed)."""
    error, access = await env.command("CKPT")
    assert not error, f"CKPT refused in cycle {access}"
    start = await env.until(lambda s: s.main_quiesce_req, WAIT, "quiesce request")
    end = await env.until(lambda s: not s.main_quiesce_req, WAIT, "end of the checkpoint")
    return start.cycle, end.cycle, not end.fault_event


async def rollback(env, group=0):
    """Injects a mismatch and waits for the pair to run again; returns the fault_event cycle."""
    error, access = await env.command("INJECT", group)
    assert not error, f"INJECT refused in cycle {access}"
    fault = await env.until(lambda s: s.fault_event, 20, "fault_event after INJECT")
    await env.until_running()
    return fault.cycle


def pulse_cycles(env, start, end):
    return [s.cycle for s in env.samples[start:end] if s.main_scan_en and s.main_edge]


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


def assert_events(events, expected, message):
    assert events & expected == expected, f"{message}: EVENTS reads 0x{events:x}"


# =============================================================================
# Soft error found only by the checkpoint
# =============================================================================

@cocotb.test()
async def test_hidden_upset(dut):
    env = LsEnv(dut)
    _, record = await begin(env)
    _, _, committed = await checkpoint(env)
    assert committed, "first checkpoint did not commit"
    first_bank = (await env.status())["bank_current"]
    saved = record.committed
    await env.tick(200)

    # one slow flop of the main core, seen by no output until its counter wraps
    await wait_hidden_window(env, 4 * env.p.length + 2000)
    upset = env.now + 2
    env.flip("main", env.layout.slow(17), upset)
    await env.tick(50)
    faults_before = env.fault_pulses()
    assert not [c for c in faults_before if c > upset], "the hidden upset reached an output"

    _, end, committed = await checkpoint(env)
    assert not committed, f"checkpoint ending in cycle {end} committed with a state difference"
    await env.until_running()
    status = await env.status()
    assert status["bank_current"] == first_bank and status["bank_valid"], f"bank changed: {status}"
    assert_events(await env.reg("EVENTS"), 1 << EV_CKPT_DIFF, "state difference not reported")
    assert (await env.reg("CKPT_COUNT"), await env.reg("ROLLBACK_COUNT"), await env.reg("MISMATCH_COUNT")) \
        == (1, 1, 1), "counts after a state difference"
    assert record.restores == 1 and record.committed == saved
    env.finish()


# =============================================================================
# Restored state
# =============================================================================

@cocotb.test()
async def test_restores_match_record(dut):
    env = LsEnv(dut)
    _, record = await begin(env)
    await env.set_reg("CTRL", 4)
    rounds = 3
    for index in range(rounds):
        _, _, committed = await checkpoint(env)
        assert committed, f"checkpoint {index} did not commit"
        await env.tick(60 + 37 * index)
        await rollback(env, group=index % env.p.groups)
        await env.tick(20)
    assert record.checkpoints == rounds and record.restores == rounds, \
        f"{record.checkpoints} checkpoints and {record.restores} restores seen"
    assert await env.reg("ROLLBACK_COUNT") == rounds
    assert env.checker.compared > 0
    env.finish()


# =============================================================================
# Mismatch in each step of a checkpoint
# =============================================================================

@cocotb.test()
async def test_mismatch_in_ckpt(dut):
    env = LsEnv(dut)
    _, record = await begin(env, ack_lag=5)
    await env.set_reg("CTRL", 8)
    p = env.p
    mix = env.layout.mix(3)
    _, _, committed = await checkpoint(env)
    assert committed
    expected_rollbacks = 0

    # CKPT_QUIESCE: the main core differs while the request waits for its acknowledge
    await env.tick(30)
    await env.command("CKPT")
    request = await env.until(lambda s: s.main_quiesce_req, WAIT, "quiesce request")
    env.flip("main", mix, request.cycle + 1)
    fault = await env.until(lambda s: s.fault_event, 40, "fault_event in CKPT_QUIESCE")
    acknowledge = env.first(lambda s: s.main_quiesce_ack, request.cycle)
    assert acknowledge is None or acknowledge.cycle >= fault.cycle - 1, \
        f"mismatch not taken in CKPT_QUIESCE (ack {acknowledge.cycle}, fault {fault.cycle})"
    await env.until_running()
    expected_rollbacks += 1

    # CKPT_STOP: the checker differs after its last edge before the stop
    await env.tick(40)
    await env.command("CKPT")
    acknowledge = await env.until(lambda s: s.main_quiesce_ack and s.main_quiesce_req, WAIT, "acknowledge")
    env.flip("checker", mix, acknowledge.cycle + p.delay)
    fault = await env.until(lambda s: s.fault_event, 40, "fault_event in CKPT_STOP")
    assert fault.cycle == acknowledge.cycle + p.delay + 3, \
        f"fault_event in cycle {fault.cycle}, acknowledge in cycle {acknowledge.cycle}"
    assert not env.first(lambda s: s.main_scan_en, acknowledge.cycle), "shifting started"
    await env.until_running()
    expected_rollbacks += 1

    # CKPT_SHIFT: a checker upset at a shift pulse makes a state difference
    await env.tick(40)
    await env.command("CKPT")
    shift = await env.until(lambda s: s.main_scan_en, WAIT, "checkpoint shifting")
    pulse = shift.cycle + p.settle + 4 * (p.length // 2) + 3
    env.flip("checker", 0, pulse)
    end = await env.until(lambda s: not s.main_quiesce_req, WAIT, "end of the checkpoint")
    assert end.fault_event, f"no state difference found, checkpoint ended in cycle {end.cycle}"
    assert pulse in pulse_cycles(env, shift.cycle, end.cycle)
    await env.until_running()
    expected_rollbacks += 1
    assert_events(await env.reg("EVENTS"), 1 << EV_CKPT_DIFF, "state difference not reported")

    # a clean checkpoint after all three
    _, _, committed = await checkpoint(env)
    assert committed
    assert await env.reg("ROLLBACK_COUNT") == expected_rollbacks
    assert await env.reg("MISMATCH_COUNT") == expected_rollbacks
    assert await env.reg("CKPT_COUNT") == 2
    assert record.restores == expected_rollbacks
    env.finish()


# =============================================================================
# Mismatch in each step of a restore
# =============================================================================

@cocotb.test()
async def test_mismatch_in_restore(dut):
    env = LsEnv(dut)
    _, record = await begin(env)
    p = env.p
    mix = env.layout.mix(5)
    await env.set_reg("CTRL", 2)

    # before any checkpoint the rollback resets both cores
    await env.tick(20)
    env.flip("main", mix, env.now + 1)
    await env.until(lambda s: s.fault_event, 20, "fault_event before the first checkpoint")
    await env.until_running()
    assert await env.reg("ROLLBACK_COUNT") == 1
    await env.command("CLEAR_ROLLBACKS")
    _, _, committed = await checkpoint(env)
    assert committed

    # RB_WAIT_LOW and RB_WAIT_HIGH: a frozen difference through long SoC waits
    await env.tick(30)
    env.recovery("high")
    env.flip("main", mix, env.now + 1)
    fault = await env.until(lambda s: s.fault_event, 20, "fault_event with recovery_ack high")
    await env.tick(40)
    env.recovery("auto", rise=(30, 40), fall=(30, 40))
    await env.until(lambda s: s.main_scan_en, WAIT, "restore shifting")

    # RB_RELEASE: a checker flop upset and put back while both cores are stopped
    release = await env.until(lambda s: not s.recovery_req, WAIT, "release")
    state = dut.u_checker.state_q
    flop = 1 << env.layout.mix(2)
    state.value = int(state.value) ^ flop
    await env.tick(10)
    state.value = int(state.value) ^ flop
    await env.tick(1)
    changed = [s.cycle for s in env.samples[release.cycle:] if s.checker_out != release.checker_out]
    assert changed, "the upset during RB_RELEASE changed no checker output"
    assert not env.first(lambda s: s.recovery_ack == 0, release.cycle), "release too short for the difference"
    await env.until_running()
    assert len(env.fault_pulses(fault.cycle)) == 1, "a difference during the rollback started another one"
    assert await env.reg("MISMATCH_COUNT") == 2
    await env.command("CLEAR_ROLLBACKS")

    # RB_RESTORE: a checker upset at the last pulse leaves a visible difference
    env.recovery("auto", rise=(1, 3), fall=(1, 3))
    await env.tick(30)
    await env.command("INJECT", 1)
    shift = await env.until(lambda s: s.main_scan_en and not s.main_quiesce_req, WAIT, "restore shifting")
    last = shift.cycle + p.settle + 4 * p.length - 1
    target = env.layout.mix(0)
    env.flip("checker", target, last)
    env.check_restores = False
    record.allowed = {"checker": 1 << target}
    await env.until(lambda s: not s.main_scan_en, WAIT, "end of the restore")
    second = await env.until(lambda s: s.fault_event, 200, "mismatch after the corrupted restore")
    env.check_restores = True
    assert last in pulse_cycles(env, shift.cycle, second.cycle)
    await env.until_running()
    assert await env.reg("ROLLBACK_COUNT") == 4
    status = await env.status()
    assert status["rollbacks"] == 2, f"rollbacks since checkpoint {status}"

    # an upset in the cycles after the resume is taken once the compare opens, and escalates
    await env.command("CKPT")
    await env.until(lambda s: s.main_quiesce_req, WAIT, "checkpoint")
    end = await env.until(lambda s: not s.main_quiesce_req, WAIT, "end of the checkpoint")
    assert not end.fault_event
    await env.tick(p.delay + 4)
    error, access = await env.command("INJECT", 2)
    assert not error, f"INJECT refused in cycle {access}"
    await env.until(lambda s: s.fault_event, 20, "fault_event")
    await env.until(lambda s: s.main_scan_en, WAIT, "restore shifting")
    resume = await env.until(lambda s: not s.main_scan_en and s.soc_out == s.main_out, WAIT, "resume")
    env.flip("main", mix, env.now)
    fault = await env.until(lambda s: s.fault_event, 20, "fault_event after the resume")
    assert fault.cycle - resume.cycle <= p.delay + 5, f"resume {resume.cycle}, fault_event {fault.cycle}"
    await env.until_running()
    status = await env.status()
    assert status["rollbacks"] == 2, f"rollbacks since checkpoint {status}"
    error, access = await env.command("INJECT", 3)
    assert not error, f"INJECT refused in cycle {access}"
    await env.until(lambda s: s.alarm_p, 20, "alarm")
    status = await env.status()
    assert status["state"] == 15 and status["fatal_cause"] == CAUSE_LIMIT, f"not fatal by limit: {status}"
    assert record.restores >= 4
    env.finish()


# =============================================================================
# Corrupted bank
# =============================================================================

@cocotb.test()
async def test_corrupted_bank(dut):
    env = LsEnv(dut)
    _, record = await begin(env)
    p = env.p
    _, _, committed = await checkpoint(env)
    assert committed
    status = await env.status()
    bank = status["bank_current"]
    address_bits = (p.words - 1).bit_length() if p.words > 1 else 0
    word = p.words // 2
    bit = 7
    address = (bank << address_bits) + word
    memory = dut.u_dut.g_scan.u_store.u_ram.memory
    env.check_restores = False
    record.enabled = False
    value = int(memory[address].value)
    memory[address].value = value ^ (1 << bit)
    env.checker.model.flip_store_bit(address, bit)
    await env.tick(2)
    assert int(memory[address].value) == value ^ (1 << bit), "RAM write through public access failed"

    await env.tick(30)
    error, access = await env.command("INJECT", 0)
    assert not error, f"INJECT refused in cycle {access}"
    fault = await env.until(lambda s: s.fault_event, 20, "fault_event")
    await env.until(lambda s: s.alarm_p, 4 * p.length + 400, "alarm after the restore")
    status = await env.status()
    assert status["state"] == 15 and status["fatal_cause"] == CAUSE_CRC, f"STATUS {status}"
    assert_events(await env.reg("EVENTS"), 1 << EV_FATAL, "fatal event")
    alarm = env.samples[-1]
    assert (alarm.alarm_p, alarm.alarm_n) == (1, 0)
    assert fault.cycle < alarm.cycle
    env.finish()


# =============================================================================
# Streams that do not fill whole words
# =============================================================================

@cocotb.test()
async def test_partial_word(dut):
    env = LsEnv(dut)
    _, record = await begin(env)
    p = env.p
    for index in range(2):
        _, _, committed = await checkpoint(env)
        assert committed
        await env.tick(25 + 13 * index)
        await rollback(env, group=index)
        await env.set_reg("COMMAND", 1 << 3)
    assert record.checkpoints == 2 and record.restores == 2
    bank = (await env.status())["bank_current"]
    address_bits = (p.words - 1).bit_length() if p.words > 1 else 0
    memory = dut.u_dut.g_scan.u_store.u_ram.memory
    last = int(memory[(bank << address_bits) + p.words - 1].value)
    if p.pad:
        assert last >> (32 - p.pad) == 0, f"pad bits of the last word are not zero: 0x{last:08x}"
    model_words = env.checker.model.bank_words(bank)
    stored = [int(memory[(bank << address_bits) + w].value) for w in range(p.words)]
    assert stored == model_words, "bank contents differ from the model"
    env.finish()


# =============================================================================
# Requests meeting in one cycle
# =============================================================================

@cocotb.test()
async def test_meet_in_one_cycle(dut):
    env = LsEnv(dut)
    _, record = await begin(env)
    model = env.checker.model
    _, _, committed = await checkpoint(env)
    assert committed
    interval = 400
    await env.set_reg("CKPT_INTERVAL", interval)
    await env.tick(2)
    assert model.state == "RUN"
    due = env.now + interval - model.timer
    assert due - 3 > env.now + 2

    # INJECT flips in due - 1, so its mismatch event is in the cycle of the CKPT access and the due timer
    inject = cocotb.start_soon(env.command("INJECT", 1, at=due - 2))
    ckpt = cocotb.start_soon(env.command("CKPT", at=due))
    error, access = await inject
    assert not error and access == due - 2
    error, access = await ckpt
    assert not error and access == due, f"CKPT access in cycle {access}, due in {due}"
    fault = await env.until(lambda s: s.fault_event, 10, "fault_event")
    assert fault.cycle == due + 1, f"mismatch event in cycle {fault.cycle - 1}, expected {due}"
    await env.until_running()
    assert not env.first(lambda s: s.main_quiesce_req, due), "a checkpoint started"
    status = await env.status()
    assert not status["ckpt_pending"], f"checkpoint pending after the rollback: {status}"
    assert await env.reg("CKPT_COUNT") == 1
    assert await env.reg("ROLLBACK_COUNT") == 1

    # the timer runs again from the resume and starts one checkpoint
    resume = env.resume_cycle(fault.cycle)
    start = await env.until(lambda s: s.main_quiesce_req, 2 * interval, "timer checkpoint")
    assert start.cycle == resume + interval + 1, \
        f"timer checkpoint requested in cycle {start.cycle}, RUN entered in {resume}"
    end = await env.until(lambda s: not s.main_quiesce_req, WAIT, "end of the timer checkpoint")
    assert not end.fault_event and start.cycle < end.cycle
    await env.set_reg("CKPT_INTERVAL", 0)
    assert await env.reg("CKPT_COUNT") == 2
    assert record.restores == 1
    env.finish()


@cocotb.test()
async def test_ckpt_during_selftest(dut):
    env = LsEnv(dut)
    _, record = await begin(env)
    p = env.p
    error, access = await env.command("SELFTEST")
    assert not error, f"SELFTEST refused in cycle {access}"
    error, pending_access = await env.command("CKPT")
    assert not error and pending_access <= access + p.groups, "CKPT not accepted during the self-test"
    request = await env.until(lambda s: s.main_quiesce_req, WAIT, "checkpoint after the self-test")
    assert request.cycle == access + p.groups + 3, \
        f"checkpoint requested in cycle {request.cycle}, self-test access in cycle {access}"
    end = await env.until(lambda s: not s.main_quiesce_req, WAIT, "end of the checkpoint")
    assert not end.fault_event
    assert await env.reg("SELFTEST_RESULT") == (1 << p.groups) - 1
    events = await env.reg("EVENTS")
    assert not events >> EV_SELFTEST_FAIL & 1 and events >> EV_CKPT_DONE & 1, f"EVENTS 0x{events:x}"
    assert record.checkpoints == 1
    env.finish()


# =============================================================================
# Figures
# =============================================================================

@cocotb.test()
async def test_ckpt_figures(dut):
    env = LsEnv(dut)
    _, record = await begin(env)
    p = env.p
    expected = 4 * p.length + p.settle + env.checker.model.post + p.delay + 4
    zero_lag_responder(env)
    await env.tick(20)

    # checkpoint: main core acknowledge to its run enable
    start, _, committed = await checkpoint(env)
    assert committed
    await env.tick(4)
    acknowledge = env.first(lambda s: s.main_quiesce_ack, start).cycle
    shift_end = env.first(lambda s: not s.main_scan_en, env.first(lambda s: s.main_scan_en, start).cycle).cycle
    resume = env.first(lambda s: s.main_edge and not s.main_scan_en, shift_end).cycle
    bound = 4 * p.length + 2 * p.settle + 2 * p.delay + 16
    env.figure("ckpt_time", resume - acknowledge, bound)
    assert resume - acknowledge == expected, f"checkpoint time {resume - acknowledge}, expected {expected}"
    assert resume - acknowledge <= bound, f"checkpoint time {resume - acknowledge} above the plan's {bound}"

    # rollback: mismatch event to run enable, the SoC answering at once
    await env.tick(50)
    fault = await rollback(env, group=p.groups - 1)
    event = fault - 1
    shift = env.first(lambda s: s.main_scan_en, fault).cycle
    shift_end = env.first(lambda s: not s.main_scan_en, shift).cycle
    resume = env.first(lambda s: s.main_edge and not s.main_scan_en, shift_end).cycle
    bound = 4 * p.length + 2 * p.settle + 2 * p.delay + 24
    env.figure("rollback_time", resume - event, bound)
    assert resume - event == expected, f"rollback time {resume - event}, expected {expected}"
    assert resume - event <= bound, f"rollback time {resume - event} above the plan's {bound}"
    assert record.restores == 1
    env.finish()
