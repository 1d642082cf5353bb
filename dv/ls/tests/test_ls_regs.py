# =============================================================================
# test_ls_regs.py : register map, access rules, counts and interrupt
# =============================================================================

import cocotb

from ls_env import (
    CAUSE_LIMIT, CMD, EV_CKPT_DONE, EV_FATAL, EV_ROLLBACK_DONE, ID_VALUE, REG, ST_FATAL, ST_RB_WAIT_HIGH,
    ST_RUN, LsEnv, status_fields,
)

LS_CONFIGS = {
    "test_reset_values":      ["default", "no_scan", "odd", "groups16", "chain1"],
    "test_access_rules":      ["default", "no_scan", "odd"],
    "test_refused_in_states": ["short", "no_scan"],
    "test_counts_and_irq":    ["short", "no_scan"],
}

WRITABLE = {
    "CTRL":             0x3F0F,
    "CKPT_INTERVAL":    0xFFFFFF,
    "QUIESCE_TIMEOUT":  0xFFFF,
    "RECOVERY_TIMEOUT": 0xFFFF,
}


# =============================================================================
# Reset values
# =============================================================================

@cocotb.test()
async def test_reset_values(dut):
    env = LsEnv(dut)
    first_read = cocotb.start_soon(env.in_reset(env.read, "STATUS"))
    release = await env.start()
    p = env.p

    # a read started in reset completes in cycle R against the reset values
    data, error, cycle = await first_read
    assert cycle == release, f"the read started in reset completed in cycle {cycle}, not R = {release}"
    assert not error and data == 0, f"STATUS read in cycle R gave 0x{data:x}, PSLVERR {error}"
    for s in env.samples[2:release]:
        assert not (s.pready or s.irq), f"pready or irq high in reset, cycle {s.cycle}"

    # The flops show their reset values from cycle 3, the second reset cycle,
    # and the checker's reset arrives through its line D cycles later.
    for s in env.samples[3 + p.delay:release + 1]:
        assert not s.checker_rst_n, f"checker_rst_n high in cycle {s.cycle}, in reset"

    # core resets leave in R + 1 and R + 1 + D, and COMPARE_ON follows the checker's
    for s in env.samples[3:release + 1]:
        assert not s.main_rst_n, f"main_rst_n high in cycle {s.cycle}, in reset"
        assert s.soc_out == p.safe_out, f"soc_out 0x{s.soc_out:x} in reset, cycle {s.cycle}"
        assert (s.alarm_p, s.alarm_n) == (0, 1), f"alarm pair {s.alarm_p}{s.alarm_n} in reset"
        assert not (s.recovery_req or s.fault_event or s.irq or s.main_scan_en or s.main_quiesce_req)
    if p.delay > 1:
        data, _, cycle = await env.read("STATUS", at=release + p.delay)
        assert not data >> 14 & 1, f"COMPARE_ON high in cycle R + D ({cycle}), STATUS 0x{data:x}"
    data, _, cycle = await env.read("STATUS")
    assert data >> 14 & 1, f"COMPARE_ON low in cycle {cycle} after the checker left reset, STATUS 0x{data:x}"
    main_high = env.first(lambda s: s.main_rst_n, release)
    checker_high = env.first(lambda s: s.checker_rst_n, release)
    assert main_high.cycle == release + 1, f"main_rst_n high from cycle {main_high.cycle}, R = {release}"
    assert checker_high.cycle == release + 1 + p.delay, \
        f"checker_rst_n high from cycle {checker_high.cycle}, R = {release}"

    expected = {
        "ID":               ID_VALUE,
        "CONFIG":           p.config_word(),
        "CTRL":             0x1,
        "CKPT_INTERVAL":    0,
        "QUIESCE_TIMEOUT":  0x3FF,
        "RECOVERY_TIMEOUT": 0x3FF,
        "COMMAND":          0,
        "EVENTS":           0,
        "FIRST_MISMATCH":   0,
        "SELFTEST_RESULT":  0,
        "CKPT_COUNT":       0,
        "ROLLBACK_COUNT":   0,
        "MISMATCH_COUNT":   0,
    }
    for name, value in expected.items():
        seen = await env.reg(name)
        assert seen == value, f"{name} reads 0x{seen:x} after reset, expected 0x{value:x}"
    env.finish()


# =============================================================================
# Access rules
# =============================================================================

async def expect_refused(env, write, addr, data=0, strb=0xF, what=""):
    transfer = await env.transfer(write, addr, data, strb)
    assert transfer.error, f"{what or hex(addr)}: transfer accepted in cycle {transfer.cycle}, expected PSLVERR"


async def expect_accepted(env, write, addr, data=0, strb=0xF, what=""):
    transfer = await env.transfer(write, addr, data, strb)
    assert not transfer.error, f"{what or hex(addr)}: transfer refused in cycle {transfer.cycle}"
    return transfer


@cocotb.test()
async def test_access_rules(dut):
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await env.tick(p.delay + 4)

    # unmapped and unaligned addresses, both directions
    for addr in (0x38, 0x3C, 0x80, 0xFC, 0x01, 0x02, 0x03, 0x09, 0x1E):
        await expect_refused(env, False, addr, what=f"read 0x{addr:02x}")
        await expect_refused(env, True, addr, 0xFFFFFFFF, what=f"write 0x{addr:02x}")

    # read-only registers
    for name in ("ID", "CONFIG", "STATUS", "SELFTEST_RESULT", "CKPT_COUNT", "ROLLBACK_COUNT", "MISMATCH_COUNT"):
        before = await env.reg(name)
        await expect_refused(env, True, REG[name], 0xA5A5A5A5, what=f"write {name}")
        after = await env.reg(name)
        assert after == before or name == "STATUS", f"{name} changed by a refused write"

    # field widths of the writable registers
    for name, mask in WRITABLE.items():
        before = await env.reg(name)
        await expect_accepted(env, True, REG[name], 0xFFFFFFFF, what=f"write {name}")
        seen = await env.reg(name)
        expected = 0 if name == "CKPT_INTERVAL" and not p.chains else mask
        assert seen == expected, f"{name} reads 0x{seen:x} after writing all ones, expected 0x{expected:x}"
        await env.set_reg(name, before)

    # partial strobes change nothing
    for strb in (0x0, 0x1, 0x7, 0xE):
        await expect_refused(env, True, REG["CTRL"], 0x3F03, strb, what=f"CTRL with pstrb 0x{strb:x}")
        assert await env.reg("CTRL") == 0x1, f"CTRL changed by a write with pstrb 0x{strb:x}"

    # COMMAND reads zero and takes exactly one command bit
    data, error, _ = await env.read("COMMAND")
    assert not error and data == 0, f"COMMAND read gave 0x{data:x}, PSLVERR {error}"
    for word in (0x0, 0x3, 0x5, 0xC, 0xF, 0x10, 0x100):
        await expect_refused(env, True, REG["COMMAND"], word, what=f"COMMAND 0x{word:x}")
    await expect_refused(env, True, REG["COMMAND"], 1 << CMD["CKPT"], 0x3, what="COMMAND with pstrb 0x3")
    if p.groups < 16:
        for group in (p.groups, 15):
            await expect_refused(env, True, REG["COMMAND"], 1 << CMD["INJECT"] | group << 8,
                                 what=f"INJECT with GROUP {group}")
    if not p.chains:
        await expect_refused(env, True, REG["COMMAND"], 1 << CMD["CKPT"], what="CKPT without chains")
        assert await env.reg("CKPT_COUNT") == 0

    # nothing above started a sequence or counted
    status = status_fields(await env.reg("STATUS"))
    assert status["state"] == ST_RUN and not status["ckpt_pending"] and not status["selftest_busy"], status
    for name in ("EVENTS", "MISMATCH_COUNT", "ROLLBACK_COUNT", "CKPT_COUNT"):
        assert await env.reg(name) == 0, f"{name} changed by refused transfers"
    assert not env.fault_pulses(), f"fault_event pulsed in cycles {env.fault_pulses()}"
    env.finish()


# =============================================================================
# Writes refused in a rollback, accepted in FATAL
# =============================================================================

@cocotb.test()
async def test_refused_in_states(dut):
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await env.tick(p.delay + 4)
    env.recovery("hold")

    # a rollback that waits for recovery_ack
    error, _ = await env.command("INJECT", group=0)
    assert not error, "INJECT refused while running"
    await env.until_state(ST_RB_WAIT_HIGH, limit=200)
    for name in WRITABLE:
        before = await env.reg(name)
        await expect_refused(env, True, REG[name], 0x2, what=f"write {name} in a rollback")
        assert await env.reg(name) == before, f"{name} changed in a rollback"
    for command in CMD:
        await expect_refused(env, True, REG["COMMAND"], 1 << CMD[command], what=f"{command} in a rollback")
    await expect_accepted(env, True, REG["EVENTS"], 0x3F, what="EVENTS write in a rollback")
    await expect_accepted(env, True, REG["FIRST_MISMATCH"], 0xFFFF, what="FIRST_MISMATCH write in a rollback")

    # finish the rollback, then a second injection ends fatal at the limit
    env.recovery("auto")
    await env.until_running()
    error, _ = await env.command("INJECT", group=p.groups - 1)
    assert not error, "second INJECT refused"
    await env.until_state(ST_FATAL, limit=200)
    status = await env.status()
    assert status["fatal_cause"] == CAUSE_LIMIT, status
    for command in CMD:
        await expect_refused(env, True, REG["COMMAND"], 1 << CMD[command], what=f"{command} in FATAL")
    ctrl = 1 << (8 + EV_FATAL) | 3
    await expect_accepted(env, True, REG["CTRL"], ctrl, what="CTRL write in FATAL")
    assert await env.reg("CTRL") == ctrl
    assert env.samples[-1].irq, "irq low with FATAL set and enabled"
    env.finish()


# =============================================================================
# Counts, events and interrupt
# =============================================================================

@cocotb.test()
async def test_counts_and_irq(dut):
    env = LsEnv(dut)
    await env.start()
    p = env.p
    await env.tick(p.delay + 4)
    await env.set_reg("CTRL", 0x3F00 | 15)

    if p.chains:
        assert not env.samples[-1].irq
        await env.checkpoint()
        assert await env.reg("CKPT_COUNT") == 1
        assert await env.reg("EVENTS") == 1 << EV_CKPT_DONE
        assert env.samples[-1].irq, "irq low with CKPT_DONE set and enabled"
        status = await env.status()
        assert status["bank_valid"] and status["bank_current"] == 1, status

    # three injections, each a rollback with its own counts
    for round_number in range(3):
        await env.write("EVENTS", 0x3F)
        error, _ = await env.command("INJECT", group=round_number % p.groups)
        assert not error, f"INJECT {round_number} refused"
        await env.until(lambda s: s.fault_event, 50, "fault_event after INJECT")
        await env.until_running()
        await env.tick(p.delay + 3)
        assert await env.reg("MISMATCH_COUNT") == round_number + 1
        assert await env.reg("ROLLBACK_COUNT") == round_number + 1
        status = await env.status()
        assert status["rollbacks"] == round_number + 1, status
        events = await env.reg("EVENTS")
        assert events & 1 << EV_ROLLBACK_DONE, f"EVENTS 0x{events:x} after a rollback"

    # FIRST_MISMATCH keeps the first vector until cleared
    first = await env.reg("FIRST_MISMATCH")
    assert first == 1, f"FIRST_MISMATCH 0x{first:x}, expected group 0 only"
    await env.write("FIRST_MISMATCH", first)
    assert await env.reg("FIRST_MISMATCH") == 0

    # W1C and the level interrupt
    await env.write("EVENTS", 0x3F)
    assert await env.reg("EVENTS") == 0
    await env.tick(1)
    assert not env.samples[-1].irq, "irq high with EVENTS clear"

    # CLEAR_ROLLBACKS
    error, _ = await env.command("CLEAR_ROLLBACKS")
    assert not error, "CLEAR_ROLLBACKS refused while running"
    status = await env.status()
    assert status["rollbacks"] == 0, status
    assert not (await env.reg("EVENTS")) & 1 << EV_FATAL
    env.finish()
