# ============================================================================
# wsp_model.py : wrapper reference model, port driver and responder
# ============================================================================

import os
import random

from cocotb.triggers import RisingEdge, Timer

# ============================================================================
# Constants
# ============================================================================
WIR_WIDTH = 4
WIR_CAPTURE_VALUE = 0b0001

WS_BYPASS = 0x0
WS_PRELOAD = 0x1
WS_EXTEST_IN = 0x2
WP_EXTEST_IN = 0x3
WS_EXTEST_OUT = 0x4
WP_EXTEST_OUT = 0x5
WS_REG_ACCESS = 0x8
WS_ISOLATE_BYPASS = 0x9

RACC_WIDTH = 39
DATA_WIDTH = 32
ADDR_WIDTH = 6
PAR_WIDTH = 8

BUSY_BIT = 32
DONE_BIT = 33
ERROR_BIT = 34
OVERRUN_BIT = 35

HALF_PERIOD_NS = 10
CLK_PERIOD_PS = 3125


class Config:
    def __init__(self):
        self.num_in = int(os.environ.get("MLB_NUM_FUNC_IN", "12"))
        self.num_out = int(os.environ.get("MLB_NUM_FUNC_OUT", "12"))
        self.safe_in = int(os.environ.get("MLB_SAFE_IN", "0"), 0)
        self.safe_out = int(os.environ.get("MLB_SAFE_OUT", "0"), 0)
        self.par = os.environ.get("MLB_PAR_PORT_EN", "1") == "1"
        self.num_cells = self.num_in + self.num_out
        self.segment = self.num_cells // PAR_WIDTH


def bits_of(value, width):
    return [(value >> n) & 1 for n in range(width)]


def value_of(bits):
    return sum(bit << n for n, bit in enumerate(bits))


def frame(write, addr, data):
    return (write << (DATA_WIDTH + ADDR_WIDTH)) | (addr << DATA_WIDTH) | data


# ============================================================================
# Mode decode, as listed in the instruction table
# ============================================================================
def decode(cfg, opcode):
    mode = dict(extest_in=0, extest_out=0, safe=0, wbr=0, parallel=0, racc=0)
    parallel_ok = cfg.par
    if opcode == WS_PRELOAD:
        mode["wbr"] = 1
    elif opcode == WS_EXTEST_IN:
        mode.update(wbr=1, extest_in=1)
    elif opcode == WS_EXTEST_OUT:
        mode.update(wbr=1, extest_out=1)
    elif opcode == WP_EXTEST_IN and parallel_ok:
        mode.update(wbr=1, parallel=1, extest_in=1)
    elif opcode == WP_EXTEST_OUT and parallel_ok:
        mode.update(wbr=1, parallel=1, extest_out=1)
    elif opcode == WS_REG_ACCESS:
        mode["racc"] = 1
    elif opcode == WS_ISOLATE_BYPASS:
        mode["safe"] = 1
    return mode


# ============================================================================
# Reference model of the WRCK side
# ============================================================================
class Model:
    """Bits that the model cannot know are None and are not compared."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.wir = [None] * WIR_WIDTH
        self.mode = None
        self.wby = None
        self.shift = [None] * cfg.num_cells
        self.update = [None] * cfg.num_cells
        self.racc = [None] * RACC_WIDTH

    def async_reset(self):
        self.mode = decode(self.cfg, WS_BYPASS)

    def rise(self, wrstn, sel, shift, capture, update, wsi, wpi, cfi):
        if not wrstn:
            self.async_reset()
            self.wir = bits_of(WS_BYPASS, WIR_WIDTH)
            self.wby = 0
            self.racc = [0] * RACC_WIDTH
            return
        shift_op = shift and not capture
        update_op = update and not shift and not capture
        mode = self.mode
        if sel:
            if capture:
                self.wir = bits_of(WIR_CAPTURE_VALUE, WIR_WIDTH)
            elif shift_op:
                self.wir = self.wir[1:] + [wsi]
            elif update_op:
                opcode = None if None in self.wir else value_of(self.wir)
                self.mode = None if opcode is None else decode(self.cfg, opcode)
            return
        if mode is None:
            self.wby = None
            self.shift = [None] * self.cfg.num_cells
            self.racc = [None] * RACC_WIDTH
            return
        if mode["racc"]:
            if capture:
                self.racc = [None] * RACC_WIDTH
            elif shift_op:
                self.racc = self.racc[1:] + [wsi]
        elif mode["wbr"]:
            if capture:
                self.shift = list(cfi)
            elif shift_op:
                self.shift_wbr(wsi, wpi)
            elif update_op:
                # the update latches open in the high phase after this edge
                self.update = list(self.shift)
            if mode["parallel"]:
                self.wby = 0 if capture else wsi if shift_op else self.wby
        else:
            if capture:
                self.wby = 0
            elif shift_op:
                self.wby = wsi

    def shift_wbr(self, wsi, wpi):
        # cell 0 is at the head, the last cell at the tail
        heads = {0: wsi}
        if self.mode["parallel"]:
            seg = self.cfg.segment
            heads = {k * seg: (wpi >> k) & 1 for k in range(PAR_WIDTH)}
        shifted = [None] * self.cfg.num_cells
        for n in range(self.cfg.num_cells):
            shifted[n] = heads[n] if n in heads else self.shift[n - 1]
        self.shift = shifted

    def wso(self, sel):
        if sel:
            return self.wir[0]
        if self.mode is None:
            return None
        if self.mode["racc"]:
            return self.racc[0]
        if self.mode["wbr"] and not self.mode["parallel"]:
            return self.shift[-1]
        return self.wby

    def wpo(self):
        if self.mode is None:
            return [None] * PAR_WIDTH
        if not self.mode["parallel"]:
            return [0] * PAR_WIDTH
        seg = self.cfg.segment
        return [self.shift[(k + 1) * seg - 1] for k in range(PAR_WIDTH)]

    def functional(self, isolate, run_bits, soc_in, core_out):
        """Expected core_func_in and soc_func_out bit lists."""
        cfg = self.cfg
        mode = self.mode
        core_in = []
        for i in range(cfg.num_in):
            if isolate:
                core_in.append((run_bits >> i) & 1)
            elif mode is None:
                core_in.append(None)
            elif mode["safe"]:
                core_in.append((cfg.safe_in >> i) & 1)
            elif mode["extest_in"]:
                core_in.append(self.update[i])
            else:
                core_in.append((soc_in >> i) & 1)
        soc_out = []
        for j in range(cfg.num_out):
            if isolate:
                soc_out.append((cfg.safe_out >> j) & 1)
            elif mode is None:
                soc_out.append(None)
            elif mode["safe"]:
                soc_out.append((cfg.safe_out >> j) & 1)
            elif mode["extest_out"]:
                soc_out.append(self.update[cfg.num_in + j])
            else:
                soc_out.append((core_out >> j) & 1)
        return core_in, soc_out


def compare_bits(name, got, expected):
    for n, (g, e) in enumerate(zip(got, expected)):
        if e is not None:
            assert g == e, f"{name}[{n}] is {g}, expected {e} (got {got}, expected {expected})"


# ============================================================================
# Port driver with model checks in both WRCK phases
# ============================================================================
class Port:
    def __init__(self, dut, cfg, seed):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(seed)
        self.model = Model(cfg)
        self.wrstn = 1
        self.isolate = 0
        self.run_bits = 0
        self.soc_in = 0
        self.core_out = 0

    def drive_idle(self):
        dut = self.dut
        dut.wrck.value = 0
        dut.wrstn.value = 1
        dut.select_wir.value = 0
        dut.shift_wr.value = 0
        dut.capture_wr.value = 0
        dut.update_wr.value = 0
        dut.wsi.value = 0
        dut.wpi.value = 0
        dut.isolate.value = 0
        dut.run_bits.value = 0
        dut.soc_func_in.value = 0
        dut.core_func_out.value = 0
        dut.racc_ack.value = 0
        dut.racc_rdata.value = 0
        dut.racc_error.value = 0

    def set_functional(self, soc_in=None, core_out=None, isolate=None, run_bits=None):
        if soc_in is not None:
            self.soc_in = soc_in
            self.dut.soc_func_in.value = soc_in
        if core_out is not None:
            self.core_out = core_out
            self.dut.core_func_out.value = core_out
        if isolate is not None:
            self.isolate = isolate
            self.dut.isolate.value = isolate
        if run_bits is not None:
            self.run_bits = run_bits
            self.dut.run_bits.value = run_bits

    def randomize_functional(self):
        self.set_functional(
            soc_in=self.rng.getrandbits(self.cfg.num_in),
            core_out=self.rng.getrandbits(self.cfg.num_out),
            run_bits=self.rng.getrandbits(self.cfg.num_in),
        )

    def read_bits(self, signal, width):
        return bits_of(signal.value.to_unsigned(), width)

    def check_functional(self):
        core_in, soc_out = self.model.functional(
            self.isolate, self.run_bits, self.soc_in, self.core_out
        )
        compare_bits("core_func_in", self.read_bits(self.dut.core_func_in, self.cfg.num_in), core_in)
        compare_bits("soc_func_out", self.read_bits(self.dut.soc_func_out, self.cfg.num_out), soc_out)

    def cfi(self):
        return bits_of(self.soc_in, self.cfg.num_in) + bits_of(self.core_out, self.cfg.num_out)

    async def set_wrstn(self, value):
        self.wrstn = value
        self.dut.wrstn.value = value
        await Timer(1, unit="ns")
        if not value:
            self.model.async_reset()

    async def cycle(self, sel=0, shift=0, capture=0, update=0, wsi=0, wpi=0):
        """One WRCK period from the falling edge. Returns WSO and WPO as seen
        before the rising edge."""
        dut = self.dut
        dut.select_wir.value = sel
        dut.shift_wr.value = shift
        dut.capture_wr.value = capture
        dut.update_wr.value = update
        dut.wsi.value = wsi
        dut.wpi.value = wpi
        await Timer(HALF_PERIOD_NS, unit="ns")

        # end of the low phase
        wso = int(dut.wso.value)
        wpo = dut.wpo.value.to_unsigned()
        if self.wrstn:
            expected = self.model.wso(sel)
            if expected is not None:
                assert wso == expected, f"WSO is {wso}, expected {expected}"
            compare_bits("wpo", bits_of(wpo, PAR_WIDTH), self.model.wpo())
        self.check_functional()

        # rising edge and high phase
        dut.wrck.value = 1
        self.model.rise(self.wrstn, sel, shift, capture, update, wsi, wpi, self.cfi())
        await Timer(HALF_PERIOD_NS, unit="ns")
        self.check_functional()

        # falling edge
        dut.wrck.value = 0
        await Timer(1, unit="ps")
        return wso, wpo

    async def reset(self):
        await self.set_wrstn(0)
        await self.cycle()
        await self.cycle()
        await self.set_wrstn(1)

    async def ir_scan(self, opcode, update=True):
        out = []
        await self.cycle(sel=1, capture=1)
        for bit in bits_of(opcode, WIR_WIDTH):
            wso, _ = await self.cycle(sel=1, shift=1, wsi=bit)
            out.append(wso)
        if update:
            await self.cycle(sel=1, update=1)
        return out

    async def dr_scan(self, bits_in, capture=True, update=True):
        out = []
        if capture:
            await self.cycle(capture=1)
        for bit in bits_in:
            wso, _ = await self.cycle(shift=1, wsi=bit)
            out.append(wso)
        if update:
            await self.cycle(update=1)
        return out

    async def par_scan(self, words, capture=True, update=True):
        out = []
        if capture:
            await self.cycle(capture=1)
        for word in words:
            _, wpo = await self.cycle(shift=1, wpi=word)
            out.append(wpo)
        if update:
            await self.cycle(update=1)
        return out

    def mode_outputs(self):
        dut = self.dut
        return dict(
            extest_in=int(dut.extest_in.value),
            extest_out=int(dut.extest_out.value),
            safe=int(dut.safe.value),
            wbr=int(dut.wbr_select.value),
            parallel=int(dut.wbr_parallel.value),
        )


# ============================================================================
# clk-side responder of the register-access crossing
# ============================================================================
class Responder:
    """Acknowledges each rising request after a random delay, with read
    data and error taken from its own generator, and checks the bundle."""

    def __init__(self, dut, seed, min_delay=1, max_delay=40):
        self.dut = dut
        self.rng = random.Random(seed)
        self.min_delay = min_delay
        self.max_delay = max_delay
        self.requests = []
        self.responses = []
        self.errors = []

    def bundle(self):
        dut = self.dut
        return (
            int(dut.racc_write.value),
            dut.racc_addr.value.to_unsigned(),
            dut.racc_wdata.value.to_unsigned(),
        )

    async def run(self):
        dut = self.dut
        meta = 0
        req_sync = 0
        req_seen_low = False
        ack = 0
        delay = 0
        held = None
        prev_req = 0
        while True:
            await RisingEdge(dut.clk)
            req = int(dut.racc_req.value)

            # bundle held while the raw request is high
            if req and prev_req and held is not None and self.bundle() != held:
                self.errors.append(f"bundle changed under req: {held} -> {self.bundle()}")
            if req and not prev_req:
                held = self.bundle()
                if ack:
                    self.errors.append("request raised while ack high")
            prev_req = req

            # two-flop synchronizer
            req_now = req_sync
            req_sync = meta
            meta = req

            if not ack:
                if not req_now:
                    req_seen_low = True
                    delay = 0
                elif req_seen_low:
                    if delay == 0:
                        delay = self.rng.randint(self.min_delay, self.max_delay)
                    delay -= 1
                    if delay == 0:
                        rdata = self.rng.getrandbits(DATA_WIDTH)
                        error = self.rng.getrandbits(1)
                        self.requests.append(self.bundle())
                        self.responses.append((rdata, error))
                        dut.racc_rdata.value = rdata
                        dut.racc_error.value = error
                        ack = 1
                        dut.racc_ack.value = 1
                        req_seen_low = False
            elif not req_now:
                ack = 0
                dut.racc_ack.value = 0
                req_seen_low = True
