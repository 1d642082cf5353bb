# =============================================================================
# test_netlist.py : gate-level run and reset from unknown state
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from mlb_env import CLK_PERIOD_PS, RACC_DONE, WRCK_PERIOD_PS, MlbEnv, SerialPort

CONTROL_OUTPUTS = (
    "core_clk", "core_scan_en", "quiesce_req", "core_reset_req", "lbist_pass", "lbist_fail",
    "irq", "PREADY", "PSLVERR", "WSO", "WPO",
)

# Every input that carries a level during reset. The data buses (PADDR,
# PWDATA, PSTRB, PPROT, WPI, WSI, soc_func_in) stay unknown until the end.
IDLE_INPUTS = ("PSEL", "PENABLE", "SelectWIR", "ShiftWR", "CaptureWR", "UpdateWR",
               "quiesce_ack", "core_reset_ack", "fault_enable")

RESET_CYCLES = 32
CHECK_CYCLES = 400
ACK_DELAY = 3


# =============================================================================
# Helpers
# =============================================================================

def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


async def hold_reset(dut, cycles=RESET_CYCLES):
    """Both resets low for a number of clk cycles with both clocks running."""
    dut.rst_n.value = 0
    dut.WRSTN.value = 0
    dut.rst.value = 1
    dut.x_source.value = 0
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    clk = Clock(dut.clk, CLK_PERIOD_PS, unit="ps", period_high=CLK_PERIOD_PS // 2)
    wrck = Clock(dut.WRCK, WRCK_PERIOD_PS, unit="ps")
    clk.start(start_high=False)
    wrck.start(start_high=False)
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    return clk, wrck


async def follow(dut, req, ack, core_rst=None):
    """Four-phase acknowledge after a few clk cycles, held while req is unknown."""
    count = 0
    value = 0
    while True:
        await RisingEdge(dut.clk)
        if not req.value.is_resolvable or int(req.value) == value:
            count = 0
            continue
        count += 1
        if count > ACK_DELAY:
            value = int(req.value)
            ack.value = value
            if core_rst is not None:
                core_rst.value = value
            count = 0


class NetlistSerial(SerialPort):
    """1500 driver that accepts an unknown data field after a done write.

    The read data of a write access is not defined, and the netlist shows the
    signature ring, which has no reset, in that field. Every other WSO bit must
    be known.
    """

    DATA_BITS = (1 << 32) - 1

    def __init__(self, dut):
        super().__init__(dut)
        self.writing = False
        self.unknown_writes = 0

    async def sample(self, select, capture=0, shift=0, update=0, wsi=0):
        dut = self.dut
        await FallingEdge(dut.WRCK)
        wso = dut.WSO.value
        dut.SelectWIR.value = select
        dut.CaptureWR.value = capture
        dut.ShiftWR.value = shift
        dut.UpdateWR.value = update
        dut.WSI.value = wsi
        await RisingEdge(dut.WRCK)
        return wso

    async def cycle(self, select, capture=0, shift=0, update=0, wsi=0):
        wso = await self.sample(select, capture, shift, update, wsi)
        assert wso.is_resolvable, f"WSO is {wso} under instruction 0x{self.instruction:x}"
        return int(wso)

    async def scan_dr(self, data_in, length, capture=True, update=False):
        out = 0
        unknown = 0
        if capture:
            await self.cycle(0, capture=1)
        for k in range(length):
            wso = await self.sample(0, shift=1, wsi=(data_in >> k) & 1)
            if wso.is_resolvable:
                out |= int(wso) << k
            else:
                unknown |= 1 << k
        if update:
            await self.cycle(0, update=1)
        await self.cycle(0)
        if unknown:
            allowed = self.writing and out & RACC_DONE and not unknown & ~self.DATA_BITS
            assert allowed, f"unknown RACC bits 0x{unknown:010x} in status 0x{out:010x}"
            self.unknown_writes += 1
        return out

    async def issue(self, write, addr, data=0):
        status = await super().issue(write, addr, data)
        self.writing = bool(write)
        return status


# =============================================================================
# Reset from unknown state
# =============================================================================

@cocotb.test()
async def test_reset_from_x(dut):
    # nothing driven yet
    await Timer(1, unit="ns")
    start = unknown_outputs(dut)
    assert start, "every control output is known before reset, so the netlist did not start from X"
    dut._log.info("unknown at time zero: %s", " ".join(start))

    await hold_reset(dut)
    cocotb.start_soon(follow(dut, dut.quiesce_req, dut.quiesce_ack))
    cocotb.start_soon(follow(dut, dut.core_reset_req, dut.core_reset_ack, core_rst=dut.rst))

    # release and watch both clk phases
    dut.rst_n.value = 1
    dut.WRSTN.value = 1
    failures = []
    for cycle in range(CHECK_CYCLES):
        for edge in (RisingEdge(dut.clk), FallingEdge(dut.clk)):
            await edge
            await ReadOnly()
            missing = unknown_outputs(dut)
            if missing:
                failures.append((cycle, missing))
    assert not failures, (
        f"{len(failures)} samples with unknown control outputs, first at cycle {failures[0][0]}: "
        f"{' '.join(failures[0][1])}"
    )
    dut._log.info("all control outputs known for %d cycles after reset", CHECK_CYCLES)


# =============================================================================
# Good-core run over the 1500 register access
# =============================================================================

@cocotb.test()
async def test_run_good(dut):
    clk, wrck = await hold_reset(dut)
    clk.stop()
    wrck.stop()

    env = MlbEnv(dut, watchdog_cycles=400000)
    await env.start()

    # The netlist is built with the mlb_top defaults, so its safe values are
    # zero rather than the pattern the RTL harness passes down.
    env.safe_in = 0
    env.safe_out = 0
    env.monitor.safe_out = 0
    env.serial = NetlistSerial(dut)

    run, result = env.expect(env.run_config(windows=4, patterns=8, seed=0x5EED0001))
    assert result.passed, "the model fails a good core"
    await env.full_run(env.serial, run, result, label="netlist good core over 1500")
    dut._log.info("netlist run passed, signatures %s, %d write statuses with unknown data",
                  [hex(s) for s in result.signatures], env.serial.unknown_writes)
