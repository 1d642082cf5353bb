# =============================================================================
# test_fourstate.py : unknown values at the MISR and at power-up
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.types import LogicArray

from mlb_env import (
    CMD_START, CODE_FAIL, CODE_PASS, ID_VALUE, IRQ_DONE, REG, ST_BUSY, ST_DONE,
    ST_FAIL, ST_PASS, MlbEnv, build_params, status_code,
)
from mlb_env_extra import EdgeApb, FourStateBench, known

import mlb_model

FOUR_STATE = "icarus" in cocotb.SIM_NAME.lower()


# =============================================================================
# Helpers
# =============================================================================

def model_env(dut, x_values):
    env = MlbEnv(dut)
    env.x_values = x_values
    return env


async def bring_up(dut, seed):
    params = build_params()
    bench = FourStateBench(dut, params, watchdog_cycles=60000)
    rng = random.Random(seed)
    bench.idle_inputs()
    dut.rst_n.value = 0
    dut.WRSTN.value = 0
    dut.WRCK.value = 0
    for name in ("SelectWIR", "ShiftWR", "CaptureWR", "UpdateWR", "WSI"):
        getattr(dut, name).value = 0
    dut.soc_func_in.value = rng.getrandbits(bench.num_func_in)
    bench.start_core_side()
    bench.clocks.start_clk()
    bench.apb = EdgeApb(dut)
    return bench


async def wait_released(bench, max_cycles=2000):
    """Waits for the rst_n release handshake to end and BUSY to clear."""
    dut = bench.dut
    for _ in range(max_cycles):
        await RisingEdge(dut.clk)
        if known(dut.core_reset_req) == 0 and known(dut.core_reset_ack) == 0:
            status, error, _ = await bench.apb.read(REG["STATUS"])
            if error == 0 and status is not None and not status & ST_BUSY:
                return status
    raise AssertionError("controller never became idle after rst_n")


async def program_and_run(bench, run):
    apb = bench.apb
    settings = (("CTRL", 0), ("SEED", run.seeds[0]), ("CHAIN_LENGTH", run.chain_length),
                ("WINDOW_COUNT", run.window_count), ("WINDOW_PATTERNS", run.window_patterns),
                ("SE_SETTLE", run.settle), ("WEIGHT", run.weight), ("MASK_NEXT0", run.masks[0]),
                ("IRQ_EN", IRQ_DONE))
    for name, value in settings:
        await apb.write_ok(name, value)
    filler = random.Random(1)
    words = [filler.getrandbits(32) for _ in range(16 - run.window_count)] + list(run.expected)
    for word in words:
        await apb.write_ok("SIG_DATA", word)
    await apb.write_ok("CMD", CMD_START)

    # lbist_pass on every cycle until DONE, None where unknown
    dut = bench.dut
    passes = []
    for _ in range(20000):
        await FallingEdge(dut.clk)
        passes.append(known(dut.lbist_pass))
        if known(dut.irq) == 1:
            return passes
    raise AssertionError("run never raised the DONE interrupt")


def run_for(env, mask):
    run = env.run_config(windows=2, patterns=4, mask=mask, seed=0x4E5A11ED)
    run.masks = [mask]
    return run


# =============================================================================
# X sources at the MISR
# =============================================================================

@cocotb.test(skip=not FOUR_STATE)
async def test_x_unmasked_fail(dut):
    bench = await bring_up(dut, 0xF001)
    dut.x_source.value = LogicArray("XX")
    await bench.clocks.start_wrck()
    for _ in range(12):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.WRSTN.value = 1
    await wait_released(bench)

    env = model_env(dut, None)
    run = run_for(env, 0)
    unknown = mlb_model.simulate_run(run, env.core_config())
    assert None in unknown.signatures and not unknown.passed, "model does not see the unknown signature"
    env.x_values = (1, 0)
    run, _ = env.expect(run)

    passes = await program_and_run(bench, run)
    status, _, _ = await bench.apb.read(REG["STATUS"])
    status_bits = bench.apb.raw
    fail_info, _, _ = await bench.apb.read(REG["FAIL_INFO"])
    seen = (f"STATUS {status_bits}, FAIL_INFO {bench.apb.raw}, lbist_pass {dut.lbist_pass.value}, "
            f"lbist_fail {dut.lbist_fail.value}")
    assert status is not None and status & ST_DONE, f"DONE unknown or clear: {seen}"
    assert status_code(status) == CODE_FAIL and status & ST_FAIL and not status & ST_PASS, f"not FAIL: {seen}"
    assert known(dut.lbist_fail) == 1 and known(dut.lbist_pass) == 0, f"verdict pins wrong: {seen}"
    assert all(value == 0 for value in passes), "lbist_pass was high or unknown during the run"
    expected = unknown.fail_map | (unknown.first_fail << 16)
    assert fail_info == expected, f"FAIL_INFO, model 0x{expected:x}: {seen}"


@cocotb.test()
async def test_x_masked_pass(dut):
    if not FOUR_STATE:
        env = MlbEnv(dut, watchdog_cycles=100000)
        await env.start()
        reference = None
        for x_values in ((1, 0), (0, 1)):
            env.x_values = x_values
            env.dut.x_source.value = x_values[0] | (x_values[1] << 1)
            run, result = env.expect(run_for(env, env.x_mask()))
            assert result.passed
            reference = reference or result.signatures
            assert result.signatures == reference, "masked signatures depend on the X-source values"
            await env.full_run(env.apb, run, result, label=f"X sources {x_values}, masked")
        return

    bench = await bring_up(dut, 0xF002)
    dut.x_source.value = LogicArray("XX")
    await bench.clocks.start_wrck()
    for _ in range(12):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.WRSTN.value = 1
    await wait_released(bench)

    env = model_env(dut, None)
    run = run_for(env, env.x_mask())
    run, result = env.expect(run)
    assert result.passed and None not in result.signatures, "model: masked run has unknown signatures"
    passes = await program_and_run(bench, run)
    status = await bench.apb.read_ok("STATUS")
    assert status_code(status) == CODE_PASS, f"masked X sources: STATUS 0x{status:x}, expected PASS"
    assert known(dut.lbist_pass) == 1 and known(dut.lbist_fail) == 0
    rise = passes.index(1) if 1 in passes else len(passes)
    assert passes[rise:] == [1] * (len(passes) - rise) and rise < len(passes), f"lbist_pass {passes[-8:]}"
    assert all(value == 0 for value in passes[:rise]), "lbist_pass unknown or high before the verdict"
    assert await bench.apb.read_ok("FAIL_INFO") == 0
    ring = [await bench.apb.read_ok("SIG_DATA") for _ in range(run.window_count)]
    assert ring == result.signatures, f"ring {[hex(w) for w in ring]}, model {[hex(w) for w in result.signatures]}"


# =============================================================================
# Power-up from unknown values
# =============================================================================

RESET_VALUES = (
    ("ID", ID_VALUE), ("CTRL", 0), ("SEED", 0), ("STATUS", 0), ("IRQ_EN", 0), ("WINDOW_COUNT", 1),
    ("WINDOW_PATTERNS", 1), ("SE_SETTLE", 2), ("WEIGHT", 0), ("MASK_NEXT0", 0), ("FAIL_INFO", 0), ("MISR", 0),
)


async def check_idle_path(bench, label, cycles=120):
    dut = bench.dut
    rng = random.Random(label)
    changes = [0, 0]
    last = None
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        dut.soc_func_in.value = rng.getrandbits(bench.num_func_in)
        await RisingEdge(dut.clk)
        await ReadOnly()
        values = {name: known(getattr(dut, name)) for name in (
            "core_clk", "soc_func_in", "core_func_in", "core_func_out", "soc_func_out", "quiesce_req",
            "core_reset_req", "core_scan_en", "lbist_pass", "lbist_fail", "irq", "WPO")}
        unknown = [name for name, value in values.items() if value is None]
        assert not unknown, f"{label}, cycle {cycle}: unknown {unknown}"
        assert values["core_clk"] == 1, f"{label}, cycle {cycle}: core_clk not running free"
        assert values["core_func_in"] == values["soc_func_in"], f"{label}, cycle {cycle}: core_func_in opaque"
        assert values["soc_func_out"] == values["core_func_out"], f"{label}, cycle {cycle}: soc_func_out not transparent"
        for name in ("quiesce_req", "core_reset_req", "core_scan_en", "lbist_pass", "lbist_fail", "irq", "WPO"):
            assert values[name] == 0, f"{label}, cycle {cycle}: {name} is {values[name]}"
        if last is not None:
            changes[0] += values["soc_func_in"] != last[0]
            changes[1] += values["core_func_out"] != last[1]
        last = (values["soc_func_in"], values["core_func_out"])
    assert changes[0] > cycles // 2 and changes[1] > 0, f"{label}: functional values barely changed {changes}"


async def check_reset_values(bench, label):
    for name, value in RESET_VALUES + (("CHAIN_LENGTH", bench.params["MAX_CHAIN_LENGTH"]),):
        data, error, _ = await bench.apb.read(REG[name])
        assert error == 0, f"{label}: read of {name} refused or unknown"
        assert data == value, f"{label}: {name} reads {data if data is None else hex(data)}, reset value 0x{value:x}"


@cocotb.test(skip=not FOUR_STATE)
async def test_power_up_unknown(dut):
    bench = await bring_up(dut, 0xF003)
    dut.x_source.value = 0
    await Timer(1, unit="ps")
    unknown = [name for name in ("PREADY", "irq", "lbist_pass", "quiesce_req", "core_reset_req", "WSO")
               if known(getattr(dut, name)) is None]
    assert unknown, "every output is known at time zero, so the start from unknown values is not simulated"
    dut._log.info("unknown at time zero: %s", unknown)
    for _ in range(12):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await wait_released(bench)

    # WRCK has never run and WRSTN is still low
    await check_idle_path(bench, "after rst_n")
    await check_reset_values(bench, "after rst_n")

    # WRSTN rises with WRCK still stopped
    dut.WRSTN.value = 1
    for _ in range(40):
        await RisingEdge(dut.clk)
    await check_idle_path(bench, "after WRSTN")
    await check_reset_values(bench, "after WRSTN")
    assert bench.core_reset.rises == 1, f"core reset requested {bench.core_reset.rises} times"
    assert bench.quiesce.rises == 0, "quiesce requested at power-up"
