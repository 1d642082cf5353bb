# =============================================================================
# test_ls_model.py : self-checks of the lockstep subsystem model
# =============================================================================

import random
import sys
import zlib
from pathlib import Path

import pytest

MODEL_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(MODEL_DIR))

import ls_model as lm  # noqa: E402
from ls_model import LsModel, crc32_bits, crc32_words, derived_constants  # noqa: E402


# =============================================================================
# Pair of scan cores around the model
# =============================================================================

class Core:
    """Core with every flop on a chain, numbered in scan-out order.

    Flop 0 is the quiesce acknowledge, then come a counter and a mixing
    register that drive the outputs, and a slow register that no output sees.
    """

    def __init__(self, chains, length, num_outputs, seed):
        self.chains = max(chains, 1)
        self.length = length
        self.flops = self.chains * length
        self.count_width = min(4, (self.flops - 1) // 3)
        self.mix_width = min(12, (self.flops - 1) // 3)
        self.visible = self.count_width + self.mix_width
        self.num_outputs = num_outputs
        self.reset_value = sum(1 << i for i in range(3, self.flops, 3))
        self.state = random.Random(seed).getrandbits(self.flops)
        self.pending_flip = None
        self.ack_lag = 0
        self.lag_count = 0
        self.stuck_ack = False

    @property
    def ack(self):
        return 1 if self.stuck_ack else self.state & 1

    @property
    def scan_out(self):
        return self.state & ((1 << self.chains) - 1)

    @property
    def outputs(self):
        value = 0
        for bit in range(self.num_outputs):
            value |= ((self.state >> (1 + bit % self.visible)) & 1) << bit
        return value

    def field(self, low, width):
        return (self.state >> low) & ((1 << width) - 1)

    def edge(self, reset_n, scan_en, scan_in, func_in, quiesce_req):
        if not reset_n:
            self.state = self.reset_value
        elif scan_en:
            self.state = (self.state >> self.chains) | ((scan_in or 0) << (self.flops - self.chains))
        elif quiesce_req and self.ack:
            pass
        else:
            count = (self.field(1, self.count_width) + 1) & ((1 << self.count_width) - 1)
            mix_low = 1 + self.count_width
            mix = self.field(mix_low, self.mix_width)
            top = (mix >> (self.mix_width - 1)) & 1
            parity = bin(func_in).count("1") & 1
            mix = ((mix << 1) | (top ^ parity)) & ((1 << self.mix_width) - 1)
            slow = self.state >> (mix_low + self.mix_width)
            acknowledge = 0
            if quiesce_req:
                acknowledge = int(self.lag_count >= self.ack_lag)
                self.lag_count += 1
            else:
                self.lag_count = 0
            self.state = ((slow << (mix_low + self.mix_width)) | (mix << mix_low) | (count << 1)
                          | acknowledge)
        if self.pending_flip is not None:
            self.state ^= 1 << self.pending_flip
            self.pending_flip = None


class Pair:
    """Model, two cores and a SoC that answers the recovery handshake at once."""

    def __init__(self, seed=1, **params):
        self.model = LsModel(**params)
        self.params = params
        self.rng = random.Random(seed)
        chains = params.get("num_chains", 8)
        length = params.get("chain_length", 512) if chains else 16
        outputs = params.get("num_outputs", 64)
        self.main = Core(chains, length, outputs, seed)
        self.checker = Core(chains, length, outputs, seed + 1)
        self.num_inputs = params.get("num_inputs", 64)
        self.rst_n = 0
        self.apb = dict(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0, pstrb=0)
        self.ack_mode = "follow"
        self.ack_value = 0
        self.checker_out_flip = 0
        self.cycle = 0
        self.trace = []
        self.last = None

    # -------------------------------------------------------------------------
    # One clk cycle
    # -------------------------------------------------------------------------
    def inputs(self, recovery_ack=0):
        ins = dict(self.apb)
        ins.update(
            rst_n=self.rst_n, pprot=0, soc_in=self.rng.getrandbits(self.num_inputs),
            recovery_ack=recovery_ack,
            main_out=self.main.outputs, main_quiesce_ack=self.main.ack, main_scan_out=self.main.scan_out,
            checker_out=self.checker.outputs ^ self.checker_out_flip, checker_quiesce_ack=self.checker.ack,
            checker_scan_out=self.checker.scan_out,
        )
        return ins

    def tick(self):
        ins = self.inputs()
        if self.ack_mode == "follow":
            ins["recovery_ack"] = self.model.outputs(ins)["recovery_req"] or 0
        else:
            ins["recovery_ack"] = self.ack_value
        out = self.model.outputs(ins)
        record = dict(cycle=self.cycle, state=self.model.state, ins=ins, out=out,
                      compare_on=self.model.compare_on(ins), event=self.model.mismatch_event(ins),
                      busy=self.model.selftest_busy, events=self.model.events, main_state=self.main.state,
                      checker_state=self.checker.state)
        self.trace.append(record)
        self.last = record
        self.model.step(ins)

        def value(name, default):
            return default if out[name] is None else out[name]

        if value("main_clock_enable", 1):
            self.main.edge(value("main_rst_n", 0), value("main_scan_en", 0), out["main_scan_in"],
                           out["main_in"], value("main_quiesce_req", 0))
        if value("checker_clock_enable", 1):
            self.checker.edge(value("checker_rst_n", 0), value("checker_scan_en", 0), out["checker_scan_in"],
                              value("checker_in", 0), value("checker_quiesce_req", 0))
        self.cycle += 1
        return record

    def run(self, cycles):
        for _ in range(cycles):
            self.tick()

    def run_until(self, predicate, limit=20000):
        for _ in range(limit):
            record = self.tick()
            if predicate(record):
                return record
        raise AssertionError("condition not reached")

    def reset(self, cycles=10):
        self.rst_n = 0
        self.run(cycles)
        self.rst_n = 1
        return self.run_until(lambda r: r["out"]["pready"] == 1)

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def transfer(self, address, data=0, write=True, strobe=0xF):
        self.apb = dict(psel=1, penable=0, pwrite=int(write), paddr=address, pwdata=data,
                        pstrb=strobe if write else 0)
        self.tick()
        self.apb["penable"] = 1
        while True:
            record = self.tick()
            if record["out"]["pready"]:
                break
        self.apb = dict(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0, pstrb=0)
        return record

    def write(self, address, data, strobe=0xF):
        record = self.transfer(address, data, True, strobe)
        return record["out"]["pslverr"]

    def read(self, address):
        record = self.transfer(address, write=False)
        assert record["out"]["pslverr"] == 0
        return record["out"]["prdata"]

    def command(self, bits, group=0):
        return self.write(lm.REG_COMMAND, bits | group << 8)

    def settle(self):
        """Run until the compare is live after reset or a resume."""
        return self.run_until(lambda r: r["compare_on"])


def pair(seed=1, **params):
    harness = Pair(seed, **params)
    harness.reset()
    return harness


SMALL = dict(num_inputs=8, num_outputs=16, delay=2, compare_groups=4, num_chains=4, chain_length=6, se_settle=2)


def first(trace, predicate, start=0):
    for record in trace[start:]:
        if predicate(record):
            return record["cycle"]
    raise AssertionError("no such cycle")


# =============================================================================
# Constants and CRC
# =============================================================================

@pytest.mark.parametrize("chains, length, settle, expected", [
    (8, 512, 4, dict(WORDS=128, AW=7, R=2, PAD=0, POST=4)),
    (8, 2, 4, dict(WORDS=1, AW=0, R=2, PAD=16, POST=4)),
    (1, 50, 1, dict(WORDS=2, AW=1, R=1, PAD=14, POST=2)),
    (1, 33, 4, dict(WORDS=2, AW=1, R=1, PAD=31, POST=4)),
    (64, 1024, 4, dict(WORDS=2048, AW=11, R=16, PAD=0, POST=4)),
])
def test_derived_constants(chains, length, settle, expected):
    assert derived_constants(chains, length, settle) == expected


def test_times_within_plan():
    """Checkpoint and rollback times of every legal build against the plan's figures."""
    for chains in (1, 2, 4, 8, 16, 32, 64):
        for length in range(2, 1025):
            for settle in range(1, 16):
                post = derived_constants(chains, length, settle)["POST"]
                for delay in (1, 2, 3):
                    time = 4 * length + settle + post + delay + 4
                    assert time <= 4 * length + 2 * settle + 2 * delay + 16, (chains, length, settle, delay)


def test_crc_against_zlib():
    rng = random.Random(5)
    for count in (1, 2, 7, 128):
        words = [rng.getrandbits(32) for _ in range(count)]
        data = b"".join(word.to_bytes(4, "little") for word in words)
        assert crc32_words(words) == zlib.crc32(data) ^ 0xFFFFFFFF


def test_crc_bit_rule():
    assert crc32_bits([1]) == (0xFFFFFFFF >> 1)
    assert crc32_bits([0]) == (0xFFFFFFFF >> 1) ^ 0xEDB88320


def crc_by_division(bits):
    """The same CRC as the remainder of a polynomial division, for streams
    that are not whole bytes. The reflected register holds the mirrored
    remainder, and the preset of all ones is its own mirror."""
    count = len(bits)
    message = 0
    for bit in bits:
        message = message << 1 | bit
    remainder = (message << 32) ^ (0xFFFFFFFF << count)
    while remainder.bit_length() > 32:
        remainder ^= 0x104C11DB7 << (remainder.bit_length() - 33)
    return int(f"{remainder:032b}"[::-1], 2)


def test_crc_of_partial_streams():
    rng = random.Random(9)
    for count in (1, 7, 31, 33, 100, 1600):
        bits = [rng.getrandbits(1) for _ in range(count)]
        assert crc32_bits(bits) == crc_by_division(bits)


# =============================================================================
# Reset
# =============================================================================

def test_reset_release_order():
    harness = Pair(**SMALL)
    harness.rst_n = 0
    harness.run(10)
    trace = harness.trace
    assert all(r["out"]["pready"] == 0 and r["out"]["irq"] == 0 for r in trace[2:10])
    assert trace[2]["out"]["main_rst_n"] is None
    assert all(r["out"]["main_rst_n"] == 0 and r["out"]["soc_out"] == 0 for r in trace[3:10])
    assert all(r["out"]["alarm_n"] == 1 and r["out"]["alarm_p"] == 0 for r in trace[3:10])
    harness.rst_n = 1
    harness.run(12)
    release = first(trace, lambda r: r["out"]["pready"] == 1, 10)
    assert release == 12
    assert trace[release]["state"] == "RUN"
    assert trace[release]["out"]["main_rst_n"] == 0
    assert trace[release + 1]["out"]["main_rst_n"] == 1
    assert first(trace, lambda r: r["out"]["checker_rst_n"] == 1, release) == release + 1 + SMALL["delay"]
    assert first(trace, lambda r: r["compare_on"], release) == release + 1 + SMALL["delay"]


def test_selftest_refused_in_first_cycle():
    harness = Pair(**SMALL)
    harness.rst_n = 0
    harness.run(10)
    harness.rst_n = 1
    harness.apb = dict(psel=1, penable=0, pwrite=1, paddr=lm.REG_COMMAND, pwdata=lm.CMD_SELFTEST, pstrb=0xF)
    harness.run(3)
    harness.apb["penable"] = 1
    record = harness.run_until(lambda r: r["out"]["pready"] == 1)
    assert record["out"]["pslverr"] == 1
    assert not harness.model.selftest_busy


def test_register_reset_values():
    harness = pair(**SMALL)
    harness.settle()
    assert harness.read(lm.REG_ID) == 0x4D4C5301
    assert harness.read(lm.REG_CONFIG) == 2 | 3 << 4 | 4 << 8 | 6 << 16 | 2 << 28
    assert harness.read(lm.REG_CTRL) == 1
    assert harness.read(lm.REG_QUIESCE_TIMEOUT) == 0x3FF
    assert harness.read(lm.REG_RECOVERY_TIMEOUT) == 0x3FF
    assert harness.read(lm.REG_STATUS) == 1 << 14
    for address in (lm.REG_CKPT_INTERVAL, lm.REG_COMMAND, lm.REG_EVENTS, lm.REG_FIRST_MISMATCH,
                    lm.REG_SELFTEST_RESULT, lm.REG_CKPT_COUNT, lm.REG_ROLLBACK_COUNT, lm.REG_MISMATCH_COUNT):
        assert harness.read(address) == 0


# =============================================================================
# Checkpoint
# =============================================================================

def checkpoint(harness):
    start = harness.cycle
    assert harness.command(lm.CMD_CKPT) == 0
    harness.run_until(lambda r: r["state"] == "RUN" and harness.model.state == "RUN"
                      and r["cycle"] > start + 3 and harness.trace[-2]["state"] == "CKPT_SHIFT")
    return start


@pytest.mark.parametrize("params", [
    SMALL,
    dict(SMALL, delay=1, se_settle=5),
    dict(SMALL, delay=3, num_chains=1, chain_length=20),
    dict(SMALL, delay=2, num_chains=1, chain_length=33, se_settle=4),
])
def test_checkpoint_timing(params):
    harness = pair(**params)
    harness.settle()
    delay, settle, length = params["delay"], params["se_settle"], params["chain_length"]
    post = derived_constants(params["num_chains"], length, settle)["POST"]
    begin = len(harness.trace)
    checkpoint(harness)
    trace = harness.trace
    q = first(trace, lambda r: r["state"] == "CKPT_QUIESCE", begin)
    a = first(trace, lambda r: r["ins"]["main_quiesce_ack"] == 1, q)
    assert trace[q]["out"]["main_quiesce_req"] == 1
    assert trace[a + 1]["state"] == "CKPT_STOP"
    assert trace[a]["out"]["main_clock_enable"] == 1
    assert trace[a + 1]["out"]["main_clock_enable"] == 0
    assert trace[a + 1]["out"]["soc_out"] == trace[a + 1]["ins"]["main_out"]
    assert trace[a + 2]["out"]["soc_out"] == trace[a + 1]["ins"]["main_out"]
    assert trace[a + delay]["out"]["checker_clock_enable"] == 1
    assert trace[a + delay + 1]["out"]["checker_clock_enable"] == 0
    shift = a + delay + 3
    assert trace[shift - 1]["state"] == "CKPT_STOP" and trace[shift]["state"] == "CKPT_SHIFT"
    assert trace[shift - 1]["out"]["main_scan_en"] == 0 and trace[shift]["out"]["main_scan_en"] == 1
    pulses = [r["cycle"] for r in trace[shift:] if r["out"]["main_scan_en"] and r["out"]["main_clock_enable"]]
    assert pulses == [shift + settle + 4 * k + 3 for k in range(length)]
    assert all(trace[p]["out"]["checker_clock_enable"] == 1 for p in pulses)
    assert first(trace, lambda r: r["out"]["main_scan_en"] == 0, shift) == shift + settle + 4 * length
    c = shift + settle + 4 * length + post
    assert trace[c]["state"] == "CKPT_SHIFT" and trace[c + 1]["state"] == "RUN"
    assert trace[c + 1]["out"]["main_clock_enable"] == 1 and trace[c + 1]["out"]["main_quiesce_req"] == 0
    assert (c + 1) - a == 4 * length + settle + post + delay + 4
    assert (c + 1) - a <= 4 * length + 2 * settle + 2 * delay + 16
    harness.run(delay + 1)
    assert not any(r["compare_on"] for r in trace[c + 1:c + 1 + delay])
    assert trace[c + 1 + delay]["compare_on"]
    assert harness.model.ckpt_count == 1 and harness.model.bank_valid and harness.model.current_bank == 1


def test_checkpoint_store_matches_core_state():
    harness = pair(**SMALL)
    harness.settle()
    harness.run(5)
    begin = len(harness.trace)
    checkpoint(harness)
    trace = harness.trace
    shift = first(trace, lambda r: r["state"] == "CKPT_SHIFT", begin)
    saved = trace[shift]["main_state"]
    assert trace[shift]["checker_state"] == saved
    stream = harness.model.bank_stream(harness.model.current_bank)
    flops = SMALL["num_chains"] * SMALL["chain_length"]
    assert stream == [(saved >> i) & 1 for i in range(flops)]
    assert trace[-1]["main_state"] == saved
    assert harness.model.stored_crc == crc_by_division(stream)


def test_checkpoint_late_event():
    harness = pair(**SMALL)
    harness.settle()
    assert harness.write(lm.REG_QUIESCE_TIMEOUT, 0) == 0
    begin = len(harness.trace)
    harness.command(lm.CMD_CKPT)
    harness.run_until(lambda r: harness.model.ckpt_count == 1)
    q = first(harness.trace, lambda r: r["state"] == "CKPT_QUIESCE", begin)
    assert harness.trace[q]["ins"]["main_quiesce_ack"] == 0
    assert harness.trace[q]["out"]["irq"] == 0
    assert harness.trace[q + 1]["state"] == "CKPT_QUIESCE"
    assert harness.model.events & lm.EV_CKPT_LATE


def test_timer_starts_checkpoint():
    harness = pair(**SMALL)
    harness.settle()
    interval = 30
    assert harness.write(lm.REG_CKPT_INTERVAL, interval) == 0
    harness.run_until(lambda r: r["state"] == "CKPT_QUIESCE")
    harness.run_until(lambda r: r["state"] == "RUN")
    resume = harness.last["cycle"]
    start = harness.run_until(lambda r: r["state"] == "CKPT_QUIESCE")["cycle"]
    assert start == resume + interval + 1
    assert harness.model.ckpt_count == 1


def test_ckpt_command_pending_for_one_cycle():
    harness = pair(**SMALL)
    harness.settle()
    assert harness.command(lm.CMD_CKPT) == 0
    access = harness.last["cycle"]
    pending = harness.tick()
    assert pending["state"] == "RUN" and harness.model.state == "CKPT_QUIESCE"
    assert harness.model.status() & 1 << 13 == 0
    assert pending["cycle"] == access + 1


def test_ckpt_pending_waits_for_acknowledge_low():
    harness = pair(**SMALL)
    harness.settle()
    harness.main.stuck_ack = True
    harness.run(SMALL["delay"])
    harness.checker.stuck_ack = True
    assert harness.command(lm.CMD_CKPT) == 0
    harness.run(5)
    assert harness.model.state == "RUN" and harness.model.pending
    assert harness.read(lm.REG_STATUS) & 1 << 13
    harness.main.stuck_ack = False
    harness.run(SMALL["delay"])
    harness.checker.stuck_ack = False
    harness.run_until(lambda r: r["state"] == "CKPT_QUIESCE")
    assert not harness.model.pending


@pytest.mark.parametrize("lag, timeout, late", [(6, 3, True), (2, 3, False), (3, 3, True)])
def test_late_event_cycle(lag, timeout, late):
    harness = pair(**SMALL)
    harness.settle()
    harness.main.ack_lag = lag
    harness.checker.ack_lag = lag
    harness.write(lm.REG_QUIESCE_TIMEOUT, timeout)
    harness.command(lm.CMD_CKPT)
    q = harness.run_until(lambda r: r["state"] == "CKPT_QUIESCE")["cycle"]
    harness.run_until(lambda r: r["state"] == "CKPT_STOP")
    trace = harness.trace
    a = first(trace, lambda r: r["ins"]["main_quiesce_ack"] == 1, q)
    assert a == q + lag + 1
    if late:
        assert first(trace, lambda r: r["events"] & lm.EV_CKPT_LATE, q) == q + timeout + 1
    else:
        assert not harness.model.events & lm.EV_CKPT_LATE


# =============================================================================
# Rollback
# =============================================================================

def test_rollback_restore_steps():
    params = SMALL
    harness = pair(**params)
    harness.settle()
    checkpoint(harness)
    saved = harness.trace[-1]["main_state"]
    harness.settle()
    harness.run(7)
    begin = len(harness.trace)
    assert harness.command(lm.CMD_INJECT, group=2) == 0
    harness.run(3)
    trace = harness.trace
    e = first(trace, lambda r: r["event"], begin)
    assert e == begin + 1 + 2
    harness.run_until(lambda r: r["state"] == "RUN")
    trace = harness.trace
    assert trace[e + 1]["out"]["fault_event"] == 1 and trace[e + 2]["out"]["fault_event"] == 0
    delay, settle, length = params["delay"], params["se_settle"], params["chain_length"]
    post = derived_constants(params["num_chains"], length, settle)["POST"]
    assert trace[e + 1]["state"] == "RB_WAIT_LOW"
    assert trace[e + 1]["out"]["soc_out"] == 0
    assert trace[e + 2]["state"] == "RB_WAIT_HIGH" and trace[e + 2]["out"]["recovery_req"] == 1
    y = e + delay + 2
    assert trace[y - 1]["state"] == "RB_WAIT_HIGH" and trace[y]["state"] == "RB_RESTORE"
    pulses = [r["cycle"] for r in trace[y:] if r["out"]["main_scan_en"] and r["out"]["main_clock_enable"]]
    assert pulses == [y + settle + 4 * k + 3 for k in range(length)]
    c = y + settle + 4 * length + post
    assert trace[c + 1]["state"] == "RB_RELEASE" and trace[c + 1]["out"]["recovery_req"] == 0
    assert trace[c + 2]["state"] == "RUN" and trace[c + 2]["out"]["main_clock_enable"] == 1
    assert c + 2 - e == 4 * length + settle + post + delay + 4
    assert trace[c + 2]["main_state"] == saved and trace[c + 2]["checker_state"] == saved
    model = harness.model
    assert model.rollback_count == 1 and model.mismatch_count == 1 and model.rollbacks == 1
    assert model.events & lm.EV_ROLLBACK_DONE and model.first_mismatch == 1 << 2


def test_rollback_by_core_reset():
    harness = pair(**SMALL)
    harness.settle()
    begin = len(harness.trace)
    harness.command(lm.CMD_INJECT, group=0)
    harness.run_until(lambda r: r["state"] == "RUN" and r["cycle"] > begin + 4)
    trace = harness.trace
    y = first(trace, lambda r: r["state"] == "RB_CORE_RESET", begin)
    for cycle in range(y, y + 4):
        assert trace[cycle]["out"]["main_rst_n"] == 0 and trace[cycle]["out"]["main_clock_enable"] == 1
    assert trace[y + 4]["state"] == "RB_RELEASE" and trace[y + 4]["out"]["main_clock_enable"] == 0
    assert trace[y + 4]["out"]["main_rst_n"] == 1
    delay = SMALL["delay"]
    assert trace[y + delay]["out"]["checker_rst_n"] == 0
    resume = trace[-1]
    assert resume["main_state"] == harness.main.reset_value == resume["checker_state"]


def test_second_mismatch_is_fatal():
    harness = pair(**SMALL)
    harness.settle()
    checkpoint(harness)
    harness.settle()
    harness.command(lm.CMD_INJECT, group=1)
    harness.run_until(lambda r: r["state"] == "RB_WAIT_LOW")
    harness.run_until(lambda r: r["state"] == "RUN")
    harness.settle()
    begin = len(harness.trace)
    assert harness.command(lm.CMD_INJECT, group=3) == 0
    harness.run(6)
    e = first(harness.trace, lambda r: r["event"], begin)
    trace = harness.trace
    assert trace[e + 1]["state"] == "FATAL"
    assert trace[e + 1]["out"]["alarm_p"] == 1 and trace[e + 1]["out"]["alarm_n"] == 0
    assert trace[e]["out"]["alarm_p"] == 0
    assert trace[e + 1]["out"]["main_rst_n"] == 0 and trace[e + 1]["out"]["main_clock_enable"] == 1
    assert harness.model.fatal_cause == lm.CAUSE_LIMIT and harness.model.events & lm.EV_FATAL
    assert harness.read(lm.REG_STATUS) & 0x30F == 15 | 1 << 8


def test_limit_zero_is_fatal_at_once():
    harness = pair(**SMALL)
    harness.settle()
    harness.write(lm.REG_CTRL, 0)
    harness.command(lm.CMD_INJECT, group=2)
    record = harness.run_until(lambda r: r["state"] != "RUN")
    assert record["state"] == "FATAL" and record["out"]["fault_event"] == 1
    assert harness.model.fatal_cause == lm.CAUSE_LIMIT and harness.model.mismatch_count == 1


def test_limit_fifteen_and_first_mismatch_keeps():
    harness = pair(**SMALL)
    harness.settle()
    harness.write(lm.REG_CTRL, 15)
    for index in range(15):
        harness.command(lm.CMD_INJECT, group=index % 4)
        harness.run_until(lambda r: r["state"] == "RB_WAIT_LOW")
        harness.run_until(lambda r: r["state"] == "RUN")
        harness.settle()
    assert harness.read(lm.REG_STATUS) >> 16 == 15
    harness.command(lm.CMD_INJECT, group=2)
    harness.run_until(lambda r: r["state"] == "FATAL")
    assert harness.model.fatal_cause == lm.CAUSE_LIMIT and harness.model.rollback_count == 15
    assert harness.read(lm.REG_FIRST_MISMATCH) == 1


def test_first_mismatch_clear_and_reload():
    harness = pair(**SMALL)
    harness.settle()
    harness.write(lm.REG_CTRL, 4)
    harness.command(lm.CMD_INJECT, group=1)
    harness.run_until(lambda r: r["state"] == "RB_WAIT_LOW")
    harness.run_until(lambda r: r["state"] == "RUN")
    harness.settle()
    harness.command(lm.CMD_INJECT, group=3)
    harness.run_until(lambda r: r["state"] == "RB_WAIT_LOW")
    harness.run_until(lambda r: r["state"] == "RUN")
    harness.settle()
    assert harness.read(lm.REG_FIRST_MISMATCH) == 1 << 1
    assert harness.write(lm.REG_FIRST_MISMATCH, 1 << 1) == 0
    assert harness.read(lm.REG_FIRST_MISMATCH) == 0
    harness.command(lm.CMD_INJECT, group=3)
    harness.run_until(lambda r: r["state"] == "RB_WAIT_LOW")
    assert harness.read(lm.REG_FIRST_MISMATCH) == 1 << 3
    assert harness.model.mismatch_count == 3


def test_reset_leaves_fatal():
    harness = pair(**SMALL)
    harness.settle()
    harness.write(lm.REG_CTRL, 0)
    harness.command(lm.CMD_INJECT, group=0)
    harness.run_until(lambda r: r["state"] == "FATAL")
    harness.run(20)
    assert harness.model.state == "FATAL"
    harness.rst_n = 0
    trace = harness.trace
    start = len(trace)
    harness.run(10)
    delay = SMALL["delay"]

    # the first reset cycle still shows FATAL, the second the reset values
    kept = trace[start + 2]["out"]
    assert (kept["alarm_p"], kept["alarm_n"], kept["main_rst_n"]) == (1, 0, 0)
    assert kept["pready"] == 0 and kept["irq"] == 0
    for record in trace[start + 3:start + 10]:
        assert (record["out"]["alarm_p"], record["out"]["alarm_n"]) == (0, 1)
        assert record["out"]["main_rst_n"] == 0

    # the checker's reset follows the main core's through the line
    for cycle in range(start, start + 10):
        assert trace[cycle]["out"]["checker_rst_n"] == trace[cycle - delay]["out"]["main_rst_n"]
    harness.rst_n = 1
    harness.run_until(lambda r: r["out"]["pready"] == 1)
    assert harness.model.state == "RUN" and harness.model.fatal_cause == 0 and harness.model.events == 0


def test_clear_rollbacks_avoids_escalation():
    harness = pair(**SMALL)
    harness.settle()
    harness.command(lm.CMD_INJECT, group=1)
    harness.run_until(lambda r: r["state"] == "RB_WAIT_LOW")
    harness.run_until(lambda r: r["state"] == "RUN")
    harness.settle()
    assert harness.model.rollbacks == 1
    assert harness.command(lm.CMD_CLEAR) == 0
    assert harness.model.rollbacks == 0
    harness.command(lm.CMD_INJECT, group=1)
    harness.run_until(lambda r: r["state"] == "RB_WAIT_LOW")


@pytest.mark.parametrize("stuck, wait_state", [(1, "RB_WAIT_LOW"), (0, "RB_WAIT_HIGH")])
def test_recovery_timeout(stuck, wait_state):
    harness = pair(**SMALL)
    harness.settle()
    harness.write(lm.REG_RECOVERY_TIMEOUT, 5)
    harness.ack_mode = "fixed"
    harness.ack_value = stuck
    begin = len(harness.trace)
    harness.command(lm.CMD_INJECT, group=0)
    harness.run_until(lambda r: r["state"] == "FATAL")
    trace = harness.trace
    waits = [r for r in trace[begin:] if r["state"] == wait_state]
    assert len(waits) == 6
    assert harness.model.fatal_cause == lm.CAUSE_TIMEOUT


def test_release_timeout():
    harness = pair(**SMALL)
    harness.settle()
    harness.write(lm.REG_RECOVERY_TIMEOUT, 3)
    begin = len(harness.trace)
    harness.command(lm.CMD_INJECT, group=0)
    harness.run_until(lambda r: r["state"] == "RB_CORE_RESET")
    harness.ack_mode = "fixed"
    harness.ack_value = 1
    harness.run_until(lambda r: r["state"] == "FATAL")
    assert len([r for r in harness.trace[begin:] if r["state"] == "RB_RELEASE"]) == 4
    assert harness.model.fatal_cause == lm.CAUSE_TIMEOUT


def test_corrupted_bank_is_fatal():
    harness = pair(**SMALL)
    harness.settle()
    checkpoint(harness)
    harness.settle()
    harness.model.flip_store_bit(1 << derived_constants(4, 6, 2)["AW"], 3)
    harness.command(lm.CMD_INJECT, group=0)
    record = harness.run_until(lambda r: r["state"] in ("FATAL", "RB_RELEASE"))
    assert record["state"] == "FATAL" and harness.model.fatal_cause == lm.CAUSE_CRC
    assert harness.trace[-2]["state"] == "RB_RESTORE"


@pytest.mark.parametrize("chains, length, settle", [(8, 2, 4), (1, 50, 1)])
def test_pad_checkpoint_and_restore(chains, length, settle):
    params = dict(num_inputs=8, num_outputs=16, delay=2, compare_groups=4, num_chains=chains,
                  chain_length=length, se_settle=settle)
    harness = pair(**params)
    harness.settle()
    harness.run(9)
    checkpoint(harness)
    saved = harness.trace[-1]["main_state"]
    constants = derived_constants(chains, length, settle)
    words = harness.model.bank_words(1)
    assert len(words) == constants["WORDS"]
    assert words[-1] >> (32 - constants["PAD"]) == 0
    bits = harness.model.bank_stream(1)
    assert harness.model.stored_crc == crc_by_division(bits)
    stream = sum(bit << i for i, bit in enumerate(bits))
    assert stream == saved
    harness.settle()
    harness.run(11)
    assert harness.main.state != saved
    harness.command(lm.CMD_INJECT, group=0)
    harness.run_until(lambda r: r["state"] == "RB_RESTORE")
    resume = harness.run_until(lambda r: r["state"] == "RUN")
    assert resume["main_state"] == saved and resume["checker_state"] == saved


def test_state_difference_rolls_back():
    harness = pair(**SMALL)
    harness.settle()
    checkpoint(harness)
    saved = harness.trace[-1]["main_state"]
    harness.settle()
    harness.run(4)
    flop = SMALL["num_chains"] * SMALL["chain_length"] - 1
    harness.checker.pending_flip = flop
    harness.run(1)
    begin = len(harness.trace)
    harness.command(lm.CMD_CKPT)
    harness.run_until(lambda r: r["state"] == "RUN" and r["cycle"] > begin + 3)
    trace = harness.trace
    c = first(trace, lambda r: r["state"] == "RB_WAIT_LOW", begin) - 1
    assert trace[c]["state"] == "CKPT_SHIFT"
    assert trace[c + 1]["out"]["fault_event"] == 1
    model = harness.model
    assert model.events & lm.EV_CKPT_DIFF
    assert model.ckpt_count == 1 and model.current_bank == 1 and model.mismatch_count == 1
    assert model.first_mismatch == 0
    assert trace[-1]["main_state"] == saved and trace[-1]["checker_state"] == saved


def test_mismatch_held_through_rollback_counts_once():
    harness = pair(**SMALL)
    harness.settle()
    harness.ack_mode = "fixed"
    harness.ack_value = 1
    harness.checker_out_flip = 1 << 5
    harness.run_until(lambda r: r["state"] == "RB_WAIT_LOW")
    harness.run(40)
    harness.ack_value = 0
    harness.run(3)
    harness.ack_mode = "follow"
    harness.run_until(lambda r: r["state"] == "RB_CORE_RESET")
    harness.checker_out_flip = 0
    harness.run_until(lambda r: r["state"] == "RUN")
    harness.run(20)
    assert harness.model.mismatch_count == 1 and harness.model.rollback_count == 1
    assert harness.model.state == "RUN"


# =============================================================================
# Self-test and injection
# =============================================================================

def test_selftest_timing_and_result():
    harness = pair(**SMALL)
    harness.settle()
    begin = len(harness.trace)
    assert harness.command(lm.CMD_SELFTEST) == 0
    access = len(harness.trace) - 1
    groups = SMALL["compare_groups"]
    harness.run(groups + 4)
    trace = harness.trace
    assert not any(r["event"] for r in trace[begin:])
    busy = [r["cycle"] for r in trace[access:] if r["busy"]]
    assert busy == list(range(access + 1, access + 2 + groups))
    assert harness.model.selftest_result == (1 << groups) - 1
    assert not harness.model.events & lm.EV_SELFTEST_FAIL
    assert harness.model.mismatch_count == 0


def test_selftest_result_loads_as_busy_falls():
    harness = pair(**SMALL)
    harness.settle()
    harness.command(lm.CMD_SELFTEST)
    groups = SMALL["compare_groups"]
    seen = []
    for _ in range(groups + 3):
        seen.append((harness.model.selftest_busy, harness.model.selftest_result))
        harness.tick()
    assert seen == [(True, 0)] * (groups + 1) + [(False, (1 << groups) - 1)] * 2


def test_selftest_fail_on_stuck_compare():
    harness = pair(**SMALL)
    harness.settle()
    harness.command(lm.CMD_SELFTEST)
    harness.tick()
    harness.checker_out_flip = 1 << 4
    harness.tick()
    harness.checker_out_flip = 0
    harness.run(8)
    assert harness.model.state == "RUN" and harness.model.mismatch_count == 0
    assert harness.model.selftest_result == 0b1101
    assert harness.model.events & lm.EV_SELFTEST_FAIL


def test_selftest_refused_while_running_and_inject_group_range():
    harness = pair(**SMALL)
    harness.settle()
    assert harness.command(lm.CMD_INJECT, group=SMALL["compare_groups"]) == 1
    assert harness.command(lm.CMD_SELFTEST) == 0
    assert harness.command(lm.CMD_SELFTEST) == 1
    assert harness.command(lm.CMD_INJECT, group=0) == 1


def test_selftest_ends_on_real_mismatch():
    harness = pair(**SMALL)
    harness.settle()
    harness.command(lm.CMD_SELFTEST)
    harness.run(1)
    harness.checker_out_flip = 1 << 12
    harness.run(3)
    harness.checker_out_flip = 0
    harness.run_until(lambda r: r["state"] == "RUN")
    assert harness.model.mismatch_count == 1 and not harness.model.selftest_busy
    assert harness.model.selftest_result == 0
    assert not harness.model.events & lm.EV_SELFTEST_FAIL
    assert harness.model.first_mismatch & 1 << 3


# =============================================================================
# Registers and refusals
# =============================================================================

def test_refusals():
    harness = pair(**SMALL)
    harness.settle()
    assert harness.write(0x38, 1) == 1
    assert harness.write(0x09, 1) == 1
    assert harness.transfer(0x40, write=False)["out"]["pslverr"] == 1
    assert harness.write(lm.REG_ID, 0) == 1
    assert harness.write(lm.REG_STATUS, 0) == 1
    assert harness.write(lm.REG_CTRL, 5, strobe=0x7) == 1
    assert harness.read(lm.REG_CTRL) == 1
    assert harness.command(lm.CMD_CKPT | lm.CMD_SELFTEST) == 1
    assert harness.command(0) == 1
    assert harness.read(lm.REG_COMMAND) == 0
    assert harness.write(lm.REG_CTRL, 0xFFFFFFFF) == 0
    assert harness.read(lm.REG_CTRL) == 0x3F0F
    assert harness.write(lm.REG_CKPT_INTERVAL, 0xFFFFFFFF) == 0
    assert harness.read(lm.REG_CKPT_INTERVAL) == 0xFFFFFF


def test_config_writes_refused_in_checkpoint():
    harness = pair(**SMALL)
    harness.settle()
    harness.command(lm.CMD_CKPT)
    harness.tick()
    assert harness.model.state != "RUN"
    assert harness.write(lm.REG_CTRL, 2) == 1
    assert harness.write(lm.REG_RECOVERY_TIMEOUT, 2) == 1
    assert harness.command(lm.CMD_CKPT) == 1
    assert harness.command(lm.CMD_CLEAR) == 1
    assert harness.write(lm.REG_EVENTS, 0x3F) == 0
    assert harness.read(lm.REG_CTRL) == 1


def test_no_chains_build():
    params = dict(SMALL, num_chains=0)
    harness = pair(**params)
    harness.settle()
    assert harness.command(lm.CMD_CKPT) == 1
    assert harness.write(lm.REG_CKPT_INTERVAL, 9) == 0
    assert harness.read(lm.REG_CKPT_INTERVAL) == 0
    harness.command(lm.CMD_INJECT, group=1)
    harness.run_until(lambda r: r["state"] == "RB_CORE_RESET")
    harness.run_until(lambda r: r["state"] == "RUN")
    assert all(r["out"]["main_scan_en"] == 0 and r["out"]["main_scan_in"] == 0 for r in harness.trace[20:])
    assert harness.model.rollback_count == 1 and not harness.model.bank_valid


def test_irq_follows_enable():
    harness = pair(**SMALL)
    harness.settle()
    checkpoint(harness)
    assert harness.model.events & lm.EV_CKPT_DONE
    assert harness.last["out"]["irq"] == 0
    harness.write(lm.REG_CTRL, 1 | lm.EV_CKPT_DONE << 8)
    assert harness.tick()["out"]["irq"] == 1
    harness.write(lm.REG_EVENTS, lm.EV_CKPT_DONE)
    assert harness.tick()["out"]["irq"] == 0


# =============================================================================
# Requests meeting in one cycle
# =============================================================================

def access_cycle_command(harness, bits, group=0):
    """Put a command's access phase in the cycle after the call."""
    harness.apb = dict(psel=1, penable=0, pwrite=1, paddr=lm.REG_COMMAND, pwdata=bits | group << 8, pstrb=0xF)
    harness.tick()
    harness.apb["penable"] = 1


def test_mismatch_beats_ckpt_command():
    harness = pair(**SMALL)
    harness.settle()
    harness.command(lm.CMD_INJECT, group=1)
    access_cycle_command(harness, lm.CMD_CKPT)
    record = harness.tick()
    harness.apb = dict(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0, pstrb=0)
    assert record["event"] and record["out"]["pslverr"] == 0
    assert not harness.model.pending and harness.model.state == "RB_WAIT_LOW"
    harness.run_until(lambda r: r["state"] == "RUN")
    harness.run(40)
    assert harness.model.ckpt_count == 0


def test_ckpt_command_and_timer_start_one_checkpoint():
    harness = pair(**SMALL)
    harness.settle()
    harness.write(lm.REG_CKPT_INTERVAL, 60)
    harness.run_until(lambda r: harness.model.timer == 59)
    access_cycle_command(harness, lm.CMD_CKPT)
    record = harness.tick()
    harness.apb = dict(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0, pstrb=0)
    assert record["state"] == "RUN" and harness.model.state == "CKPT_QUIESCE"
    assert not harness.model.pending
    harness.run_until(lambda r: r["state"] == "RUN")
    harness.run(20)
    assert harness.model.state == "RUN" and harness.model.ckpt_count == 1


def test_selftest_delays_due_checkpoint():
    harness = pair(**SMALL)
    harness.settle()
    harness.write(lm.REG_CKPT_INTERVAL, 40)
    harness.run_until(lambda r: harness.model.timer == 39)
    access_cycle_command(harness, lm.CMD_SELFTEST)
    record = harness.tick()
    harness.apb = dict(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0, pstrb=0)
    assert record["out"]["pslverr"] == 0 and harness.model.state == "RUN"
    groups = SMALL["compare_groups"]
    for _ in range(groups + 2):
        assert harness.tick()["state"] == "RUN"
    assert harness.model.state == "CKPT_QUIESCE"
    assert harness.model.selftest_result == (1 << groups) - 1


def test_inject_taken_in_checkpoint():
    harness = pair(**SMALL)
    harness.settle()
    harness.write(lm.REG_CKPT_INTERVAL, 40)
    harness.run_until(lambda r: harness.model.timer == 39)
    access_cycle_command(harness, lm.CMD_INJECT, group=3)
    record = harness.tick()
    harness.apb = dict(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0, pstrb=0)
    assert record["out"]["pslverr"] == 0 and harness.model.state == "CKPT_QUIESCE"
    event = harness.run_until(lambda r: r["event"])
    assert event["state"] in ("CKPT_QUIESCE", "CKPT_STOP")
    assert event["cycle"] == record["cycle"] + 2
    harness.run_until(lambda r: r["state"] == "RUN")
    assert harness.model.ckpt_count == 0 and harness.model.rollback_count == 1


def test_events_write_meets_set():
    harness = pair(**SMALL)
    harness.settle()
    harness.command(lm.CMD_CKPT)
    harness.run_until(lambda r: r["state"] == "CKPT_SHIFT"
                      and harness.model.phase == harness.model.decide_cycle - 1)
    harness.apb = dict(psel=1, penable=0, pwrite=1, paddr=lm.REG_EVENTS, pwdata=lm.EV_ALL, pstrb=0xF)
    harness.tick()
    harness.apb["penable"] = 1
    record = harness.tick()
    harness.apb = dict(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0, pstrb=0)
    assert record["state"] == "CKPT_SHIFT" and harness.model.state == "RUN"
    assert harness.model.events & lm.EV_CKPT_DONE


def test_reset_in_mid_checkpoint_keeps_no_bank():
    harness = pair(**SMALL)
    harness.settle()
    harness.command(lm.CMD_CKPT)
    harness.run_until(lambda r: r["state"] == "CKPT_SHIFT")
    harness.run(20)
    harness.reset()
    assert harness.model.state == "RUN" and not harness.model.bank_valid
    assert harness.model.ckpt_count == 0
