# ============================================================================
# test_mlb_wsp.py : unit tests of the 1500 port and boundary register
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Timer

from wsp_model import (
    BUSY_BIT,
    CLK_PERIOD_PS,
    DATA_WIDTH,
    DONE_BIT,
    ERROR_BIT,
    OVERRUN_BIT,
    PAR_WIDTH,
    RACC_WIDTH,
    WIR_CAPTURE_VALUE,
    WP_EXTEST_IN,
    WP_EXTEST_OUT,
    WS_BYPASS,
    WS_EXTEST_IN,
    WS_EXTEST_OUT,
    WS_ISOLATE_BYPASS,
    WS_PRELOAD,
    WS_REG_ACCESS,
    Config,
    Port,
    Responder,
    bits_of,
    decode,
    frame,
    value_of,
)

ALL_OPCODES = range(16)
TEST_OPCODES = [WS_EXTEST_IN, WP_EXTEST_IN, WS_EXTEST_OUT, WP_EXTEST_OUT, WS_ISOLATE_BYPASS]
QUIET_OPCODES = [WS_BYPASS, WS_PRELOAD, WS_REG_ACCESS, 0x6, 0x7, 0xA, 0xF]


# ============================================================================
# Helpers
# ============================================================================
async def setup(dut, seed, min_delay=1, max_delay=40, reset=True):
    cfg = Config()
    port = Port(dut, cfg, seed)
    port.drive_idle()
    Clock(dut.clk, CLK_PERIOD_PS, unit="ps", period_high=CLK_PERIOD_PS // 2).start()
    responder = Responder(dut, seed + 1, min_delay, max_delay)
    cocotb.start_soon(responder.run())
    await Timer(5, unit="ns")
    if reset:
        await port.reset()
    return port, responder


def bit(value, n):
    return (value >> n) & 1


def data_field(status):
    return status & ((1 << DATA_WIDTH) - 1)


def register_length(cfg, opcode):
    mode = decode(cfg, opcode)
    if mode["racc"]:
        return RACC_WIDTH
    if mode["wbr"] and not mode["parallel"]:
        return cfg.num_cells
    return 1


def check_responder(responder):
    assert not responder.errors, responder.errors


async def racc_poll(port):
    """Capture and shift out the status frame, shifting in zeros."""
    out = await port.dr_scan([0] * RACC_WIDTH, capture=True, update=False)
    return value_of(out)


async def racc_send(port, write, addr, data):
    await port.dr_scan(bits_of(frame(write, addr, data), RACC_WIDTH), capture=False, update=True)


async def racc_wait_done(port, limit=40):
    for _ in range(limit):
        status = await racc_poll(port)
        if bit(status, DONE_BIT) and not bit(status, BUSY_BIT):
            return status
        if not bit(status, DONE_BIT):
            assert data_field(status) == 0, f"data without done: {status:#x}"
    raise AssertionError("register access never completed")


def check_status_frame(status):
    assert status >> (OVERRUN_BIT + 1) == 0, f"bits 38:36 not zero: {status:#x}"
    if not bit(status, DONE_BIT):
        assert data_field(status) == 0, f"data without done: {status:#x}"


# ============================================================================
# WIR
# ============================================================================
@cocotb.test()
async def test_wir_capture_and_shift(dut):
    port, responder = await setup(dut, 101)

    # captured value appears LSB first
    out = await port.ir_scan(WS_EXTEST_IN)
    assert value_of(out) == WIR_CAPTURE_VALUE, f"WIR captured {out}"
    assert port.mode_outputs()["extest_in"] == 1

    # shift without capture returns the previous content
    pattern = 0b1011
    await port.cycle(sel=1, capture=1)
    for bit in bits_of(pattern, 4):
        await port.cycle(sel=1, shift=1, wsi=bit)
    out = []
    for bit in bits_of(WS_PRELOAD, 4):
        wso, _ = await port.cycle(sel=1, shift=1, wsi=bit)
        out.append(wso)
    assert value_of(out) == pattern, f"WIR shifted out {out}"

    # the shift stage alone does not change the instruction
    assert port.mode_outputs()["extest_in"] == 1
    await port.cycle(sel=1, update=1)
    assert port.mode_outputs() == {k: v for k, v in decode(port.cfg, WS_PRELOAD).items() if k != "racc"}
    check_responder(responder)


@cocotb.test()
async def test_every_opcode(dut):
    port, responder = await setup(dut, 102)
    cfg = port.cfg
    for opcode in ALL_OPCODES:
        out = await port.ir_scan(opcode)
        assert value_of(out) == WIR_CAPTURE_VALUE
        expected = decode(cfg, opcode)
        got = port.mode_outputs()
        for key, value in got.items():
            assert value == expected[key], f"opcode {opcode:#x}: {key} is {value}"

        # register length from WSI to WSO
        length = register_length(cfg, opcode)
        bits_in = [port.rng.getrandbits(1) for _ in range(length + 8)]
        out = await port.dr_scan(bits_in, capture=True, update=False)
        assert out[length:] == bits_in[:8], f"opcode {opcode:#x}: length is not {length}"
        if length == 1:
            assert out[0] == 0, "WBY must capture zero"
    check_responder(responder)


@cocotb.test()
async def test_unknown_opcodes_bypass(dut):
    port, responder = await setup(dut, 103)
    for opcode in [0x6, 0x7, 0xA, 0xB, 0xC, 0xD, 0xE, 0xF]:
        await port.ir_scan(WS_EXTEST_OUT)
        await port.ir_scan(opcode)
        assert all(v == 0 for v in port.mode_outputs().values()), f"opcode {opcode:#x}"
        bits_in = [1, 0, 1, 1, 0]
        out = await port.dr_scan(bits_in, capture=True, update=True)
        assert out == [0, 1, 0, 1, 1], f"opcode {opcode:#x} is not WBY: {out}"
    check_responder(responder)


@cocotb.test()
async def test_wby(dut):
    port, responder = await setup(dut, 104)
    await port.ir_scan(WS_BYPASS)
    bits_in = [port.rng.getrandbits(1) for _ in range(32)]
    out = await port.dr_scan(bits_in, capture=True, update=True)
    assert out == [0] + bits_in[:-1]

    # shift without capture keeps the last bit
    out = await port.dr_scan([0, 0], capture=False, update=False)
    assert out[0] == bits_in[-1]
    check_responder(responder)


@cocotb.test()
async def test_select_wir_falls_mid_shift(dut):
    port, responder = await setup(dut, 105)
    cfg = port.cfg
    await port.ir_scan(WS_EXTEST_IN)
    await port.dr_scan([0] * cfg.num_cells, capture=True, update=True)

    # two bits into the WIR leave 0100 in its shift stage, then SelectWIR drops
    await port.cycle(sel=1, capture=1)
    await port.cycle(sel=1, shift=1, wsi=1)
    await port.cycle(sel=1, shift=1, wsi=0)
    bits_in = [port.rng.getrandbits(1) for _ in range(cfg.num_cells)]
    out = []
    for bit in bits_in:
        wso, _ = await port.cycle(sel=0, shift=1, wsi=bit)
        out.append(wso)
    await port.cycle(sel=0, update=1)
    assert port.mode_outputs()["extest_in"] == 1, "instruction changed"

    # the bits went into the WBR and reached the input cells
    assert out == [0] * cfg.num_cells
    got = bits_of(dut.core_func_in.value.to_unsigned(), cfg.num_in)
    expected = list(reversed(bits_in))[: cfg.num_in]
    assert got == expected, f"core_func_in {got}, expected {expected}"

    # UpdateWR with SelectWIR high decodes the untouched shift stage
    await port.cycle(sel=1, update=1)
    mode = port.mode_outputs()
    assert mode["extest_in"] == 0 and mode["extest_out"] == 1, mode
    check_responder(responder)


# ============================================================================
# WRSTN
# ============================================================================
@cocotb.test()
async def test_wrstn_clears_without_wrck(dut):
    port, responder = await setup(dut, 106, max_delay=200, reset=False)
    cfg = port.cfg

    # from the random initial state, WRSTN alone makes the wrapper transparent
    await port.set_wrstn(0)
    assert all(v == 0 for v in port.mode_outputs().values()), port.mode_outputs()
    assert int(dut.racc_req.value) == 0
    for _ in range(4):
        port.randomize_functional()
        await Timer(5, unit="ns")
        port.check_functional()
    await port.cycle()
    await port.cycle()
    await port.set_wrstn(1)
    requests_cut = 0

    for round_index in range(8):
        # random activity and a test instruction
        for _ in range(port.rng.randint(0, 30)):
            await port.cycle(
                sel=port.rng.getrandbits(1),
                shift=port.rng.getrandbits(1),
                capture=port.rng.getrandbits(1),
                update=port.rng.getrandbits(1),
                wsi=port.rng.getrandbits(1),
                wpi=port.rng.getrandbits(PAR_WIDTH),
            )
        if round_index % 2:
            await port.ir_scan(WS_REG_ACCESS)
            await racc_send(port, 1, 0x10, 0x12345678)
            pending = True
        else:
            opcode = port.rng.choice(TEST_OPCODES)
            await port.ir_scan(opcode)
            await port.dr_scan(
                [port.rng.getrandbits(1) for _ in range(cfg.num_cells)], capture=False, update=True
            )
            pending = False
        port.randomize_functional()
        await Timer(3, unit="ns")
        port.check_functional()

        # WRCK idle low, WRSTN falls in the low phase
        await Timer(port.rng.randint(1, 50), unit="ns")
        if pending and int(dut.racc_req.value):
            requests_cut += 1
        await port.set_wrstn(0)
        assert all(v == 0 for v in port.mode_outputs().values()), port.mode_outputs()
        assert int(dut.racc_req.value) == 0, "request not dropped"
        for _ in range(4):
            port.randomize_functional()
            await Timer(7, unit="ns")
            port.check_functional()
            assert dut.core_func_in.value.to_unsigned() == port.soc_in
            assert dut.soc_func_out.value.to_unsigned() == port.core_out

        # isolate still wins while in reset
        port.set_functional(isolate=1)
        await Timer(2, unit="ns")
        port.check_functional()
        port.set_functional(isolate=0)

        await port.cycle()
        await port.cycle()
        await port.set_wrstn(1)
        await Timer(2000, unit="ns")

    assert requests_cut > 0, "no round reset a pending request"

    # a short instruction right after WRSTN rises takes effect
    await port.set_wrstn(0)
    await port.cycle()
    await port.set_wrstn(1)
    await port.ir_scan(WS_EXTEST_OUT)
    assert port.mode_outputs()["extest_out"] == 1
    check_responder(responder)


# ============================================================================
# Register access
# ============================================================================
@cocotb.test()
async def test_racc_write_and_read(dut):
    port, responder = await setup(dut, 107)
    await port.ir_scan(WS_REG_ACCESS)

    # idle status
    status = await racc_poll(port)
    assert status == 0, f"idle status {status:#x}"

    accesses = [(1, 0x02, 0xCAFEF00D), (0, 0x11, 0), (0, 0x3F, 0), (1, 0x00, 0xFFFFFFFF)]
    for index, (write, addr, data) in enumerate(accesses):
        await racc_send(port, write, addr, data)
        status = await racc_poll(port)
        assert bit(status, BUSY_BIT) or bit(status, DONE_BIT), "request not raised"
        check_status_frame(status)
        status = await racc_wait_done(port)
        check_status_frame(status)
        assert len(responder.requests) == index + 1
        assert responder.requests[-1] == (write, addr, data), responder.requests[-1]
        rdata, error = responder.responses[-1]
        assert data_field(status) == rdata, f"read data {status:#x}"
        assert bit(status, ERROR_BIT) == error
        assert bit(status, OVERRUN_BIT) == 0

        # the result holds across further polls
        again = await racc_poll(port)
        assert again == status
    check_responder(responder)


@cocotb.test()
async def test_racc_overrun(dut):
    port, responder = await setup(dut, 108, min_delay=400, max_delay=500)
    await port.ir_scan(WS_REG_ACCESS)

    await racc_send(port, 1, 0x05, 0x00000001)
    await racc_send(port, 1, 0x06, 0x00000002)
    status = await racc_poll(port)
    assert bit(status, BUSY_BIT), "second update should meet a busy request"
    assert bit(status, OVERRUN_BIT), "overrun not set"
    assert bit(status, DONE_BIT) == 0

    status = await racc_wait_done(port, limit=60)
    assert bit(status, OVERRUN_BIT), "overrun cleared before the next accepted update"
    assert len(responder.requests) == 1
    assert responder.requests[0] == (1, 0x05, 0x00000001)

    # the next accepted update clears done, error and overrun
    await racc_send(port, 0, 0x07, 0)
    status = await racc_poll(port)
    assert bit(status, OVERRUN_BIT) == 0
    assert bit(status, DONE_BIT) == 0
    status = await racc_wait_done(port, limit=60)
    assert responder.requests[-1] == (0, 0x07, 0)
    assert bit(status, OVERRUN_BIT) == 0
    check_responder(responder)


@cocotb.test()
async def test_racc_poll_while_pending(dut):
    port, responder = await setup(dut, 109, min_delay=300, max_delay=900)
    await port.ir_scan(WS_REG_ACCESS)
    for index in range(3):
        write, addr, data = 1, index + 1, port.rng.getrandbits(DATA_WIDTH)
        await racc_send(port, write, addr, data)
        polls = 0
        while True:
            # poll with random frames shifted in, no update
            bits_in = [port.rng.getrandbits(1) for _ in range(RACC_WIDTH)]
            status = value_of(await port.dr_scan(bits_in, capture=True, update=False))
            check_status_frame(status)
            polls += 1
            if bit(status, DONE_BIT) and not bit(status, BUSY_BIT):
                break
            assert polls < 40, "register access never completed"
        assert polls > 1, "access finished before any poll saw it pending"
        assert responder.requests[-1] == (write, addr, data)
        assert data_field(status) == responder.responses[-1][0]
    check_responder(responder)


@cocotb.test()
async def test_racc_other_instructions_ignored(dut):
    port, responder = await setup(dut, 110)
    await port.ir_scan(WS_PRELOAD)
    await port.dr_scan([1] * port.cfg.num_cells, capture=True, update=True)
    await port.ir_scan(WS_BYPASS)
    await port.dr_scan([1, 1, 1], capture=True, update=True)
    await Timer(500, unit="ns")
    assert not responder.requests, "request raised outside WS_REG_ACCESS"
    assert int(dut.racc_req.value) == 0
    check_responder(responder)


# ============================================================================
# Boundary register
# ============================================================================
@cocotb.test()
async def test_wbr_serial(dut):
    port, responder = await setup(dut, 111)
    cfg = port.cfg
    for opcode in [WS_PRELOAD, WS_EXTEST_IN, WS_EXTEST_OUT]:
        await port.ir_scan(opcode)
        for _ in range(3):
            port.randomize_functional()
            cfi = port.cfi()
            bits_in = [port.rng.getrandbits(1) for _ in range(cfg.num_cells)]
            out = await port.dr_scan(bits_in, capture=True, update=True)

            # captured CFI leaves tail first
            assert out == list(reversed(cfi)), f"opcode {opcode:#x} capture"
            await port.cycle()
            port.randomize_functional()
            await Timer(1, unit="ns")
            update = list(reversed(bits_in))
            core_in = bits_of(dut.core_func_in.value.to_unsigned(), cfg.num_in)
            soc_out = bits_of(dut.soc_func_out.value.to_unsigned(), cfg.num_out)
            if opcode == WS_EXTEST_IN:
                assert core_in == update[: cfg.num_in]
                assert soc_out == bits_of(port.core_out, cfg.num_out)
            elif opcode == WS_EXTEST_OUT:
                assert core_in == bits_of(port.soc_in, cfg.num_in)
                assert soc_out == update[cfg.num_in :]
            else:
                assert core_in == bits_of(port.soc_in, cfg.num_in)
                assert soc_out == bits_of(port.core_out, cfg.num_out)
    check_responder(responder)


@cocotb.test()
async def test_wbr_parallel(dut):
    port, responder = await setup(dut, 112)
    cfg = port.cfg
    if not cfg.par:
        # the parallel instructions are bypass
        for opcode in [WP_EXTEST_IN, WP_EXTEST_OUT]:
            await port.ir_scan(opcode)
            assert all(v == 0 for v in port.mode_outputs().values())
            for _ in range(20):
                port.randomize_functional()
                _, wpo = await port.cycle(
                    shift=1, capture=port.rng.getrandbits(1), wpi=port.rng.getrandbits(PAR_WIDTH)
                )
                assert wpo == 0
            await port.cycle(update=1)
        check_responder(responder)
        return

    seg = cfg.segment
    for opcode in [WP_EXTEST_IN, WP_EXTEST_OUT]:
        await port.ir_scan(opcode)
        port.randomize_functional()
        cfi = port.cfi()
        words = [port.rng.getrandbits(PAR_WIDTH) for _ in range(seg)]
        out = await port.par_scan(words, capture=True, update=True)

        # segment k returns its captured cells tail first
        for step in range(seg):
            for k in range(PAR_WIDTH):
                expected = cfi[(k + 1) * seg - 1 - step]
                assert bit(out[step], k) == expected, f"WPO[{k}] step {step}"

        # WPI[k] filled segment k, first word at the tail
        await port.cycle()
        update = [0] * cfg.num_cells
        for k in range(PAR_WIDTH):
            for step in range(seg):
                update[k * seg + seg - 1 - step] = (words[step] >> k) & 1
        core_in = bits_of(dut.core_func_in.value.to_unsigned(), cfg.num_in)
        soc_out = bits_of(dut.soc_func_out.value.to_unsigned(), cfg.num_out)
        if opcode == WP_EXTEST_IN:
            assert core_in == update[: cfg.num_in]
            assert soc_out == bits_of(port.core_out, cfg.num_out)
        else:
            assert soc_out == update[cfg.num_in :]
            assert core_in == bits_of(port.soc_in, cfg.num_in)

    # WPO is zero again under a serial instruction
    await port.ir_scan(WS_PRELOAD)
    _, wpo = await port.cycle(shift=1, wpi=0xFF)
    assert wpo == 0
    check_responder(responder)


@cocotb.test()
async def test_update_holds_while_shifting(dut):
    port, responder = await setup(dut, 113)
    cfg = port.cfg
    for opcode in [WS_EXTEST_IN, WS_EXTEST_OUT]:
        await port.ir_scan(opcode)
        await port.dr_scan([port.rng.getrandbits(1) for _ in range(cfg.num_cells)], True, True)
        await port.cycle()
        held_in = dut.core_func_in.value.to_unsigned()
        held_out = dut.soc_func_out.value.to_unsigned()

        # long shift and capture with CFI fixed: the test outputs must hold
        for _ in range(3 * cfg.num_cells):
            await port.cycle(
                shift=1, capture=port.rng.getrandbits(1), wsi=port.rng.getrandbits(1)
            )
            if opcode == WS_EXTEST_IN:
                assert dut.core_func_in.value.to_unsigned() == held_in
            else:
                assert dut.soc_func_out.value.to_unsigned() == held_out
    check_responder(responder)


@cocotb.test()
async def test_transparency_random(dut):
    port, responder = await setup(dut, 114, max_delay=20)
    cfg = port.cfg
    for _ in range(12):
        opcode = port.rng.choice(QUIET_OPCODES)
        await port.ir_scan(opcode)
        for _ in range(60):
            if port.rng.random() < 0.3:
                port.randomize_functional()
            await port.cycle(
                sel=int(port.rng.random() < 0.1),
                shift=port.rng.getrandbits(1),
                capture=int(port.rng.random() < 0.2),
                update=int(port.rng.random() < 0.2),
                wsi=port.rng.getrandbits(1),
                wpi=port.rng.getrandbits(PAR_WIDTH),
            )
            # a random WIR update may load a test instruction
            mode = port.mode_outputs()
            if not (mode["extest_in"] or mode["extest_out"] or mode["safe"]):
                assert dut.core_func_in.value.to_unsigned() == port.soc_in
                assert dut.soc_func_out.value.to_unsigned() == port.core_out
    check_responder(responder)


@cocotb.test()
async def test_isolate_priority(dut):
    port, responder = await setup(dut, 115)
    cfg = port.cfg
    for opcode in [WS_BYPASS, WS_ISOLATE_BYPASS, WS_EXTEST_IN, WS_EXTEST_OUT, WS_PRELOAD]:
        await port.ir_scan(opcode)
        await port.dr_scan([port.rng.getrandbits(1) for _ in range(cfg.num_cells)], False, True)
        await port.cycle()
        for _ in range(6):
            port.randomize_functional()
            port.set_functional(isolate=1)
            await Timer(3, unit="ns")
            assert dut.core_func_in.value.to_unsigned() == port.run_bits
            assert dut.soc_func_out.value.to_unsigned() == cfg.safe_out
            port.check_functional()
            port.set_functional(isolate=0)
            await Timer(3, unit="ns")
            port.check_functional()
            if opcode == WS_ISOLATE_BYPASS:
                assert dut.core_func_in.value.to_unsigned() == cfg.safe_in
                assert dut.soc_func_out.value.to_unsigned() == cfg.safe_out

        # isolate toggling while the WBR shifts
        for _ in range(20):
            port.set_functional(isolate=port.rng.getrandbits(1))
            await port.cycle(shift=1, wsi=port.rng.getrandbits(1))
        port.set_functional(isolate=0)
    check_responder(responder)
