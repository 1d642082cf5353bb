# =============================================================================
# core_check.py : testbench core against its cycle model
# =============================================================================

import json
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from cocotb.types import LogicArray

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from mlb_core_model import CoreConfig, CoreModel  # noqa: E402

PARAMS = json.loads(os.environ["CORE_PARAMS"])
FOUR_STATE = os.environ.get("CORE_FOUR_STATE", "0") == "1"
NUM_CHAINS = PARAMS["NUM_CHAINS"]
CHAIN_LENGTH = PARAMS["CHAIN_LENGTH"]
WIDTH = PARAMS["WIDTH"]
NUM_FUNC_IN = PARAMS["NUM_FUNC_IN"]
NUM_FUNC_OUT = PARAMS["NUM_FUNC_OUT"]


# =============================================================================
# Signal helpers
# =============================================================================

def to_pair(value):
    text = str(value)
    width = len(text)
    bits = 0
    known = 0
    for position, char in enumerate(text):
        index = width - 1 - position
        if char == "1":
            bits |= 1 << index
            known |= 1 << index
        elif char == "0":
            known |= 1 << index
    return bits, known


def from_pair(value, known, width):
    chars = []
    for index in reversed(range(width)):
        if (known >> index) & 1:
            chars.append("1" if (value >> index) & 1 else "0")
        else:
            chars.append("X")
    return LogicArray("".join(chars))


def core_config(fault=None, x_values=None):
    return CoreConfig(num_chains=NUM_CHAINS, chain_length=CHAIN_LENGTH, width=WIDTH,
                      num_func_in=NUM_FUNC_IN, num_func_out=NUM_FUNC_OUT,
                      fault=fault, x_values=x_values)


class Checker:
    def __init__(self, dut):
        self.dut = dut
        self.model = CoreModel(core_config())
        self.checks = 0

    def expect(self, name, actual, expected):
        assert actual == expected, (
            f"{name}: core {actual[0]:#x}/{actual[1]:#x}, model {expected[0]:#x}/{expected[1]:#x}")
        self.checks += 1

    async def reset(self):
        self.dut.rst.value = 1
        self.dut.scan_en.value = 0
        await FallingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self.model.reset()

    async def shift(self, word, known=None):
        row = (1 << NUM_CHAINS) - 1
        known = row if known is None else known
        self.expect("scan_out", to_pair(self.dut.scan_out.value), self.model.scan_out())
        self.dut.scan_en.value = 1
        if known == row:
            self.dut.scan_in.value = word
        else:
            self.dut.scan_in.value = from_pair(word, known, NUM_CHAINS)
        await FallingEdge(self.dut.clk)
        self.model.shift((word, known))

    async def capture(self, func_in):
        self.dut.scan_en.value = 0
        self.dut.func_in.value = func_in
        await FallingEdge(self.dut.clk)
        self.model.clock(func_in)
        self.expect("func_out", to_pair(self.dut.func_out.value), self.model.func_out())

    def set_core(self, fault, x_values):
        self.model.core = core_config(fault, x_values)
        if fault is None:
            self.dut.fault_enable.value = 0
        else:
            self.dut.fault_enable.value = 1
            self.dut.fault_chain.value = fault[0]
            self.dut.fault_cell.value = fault[1]
            self.dut.fault_value.value = fault[2]
        if x_values is None:
            self.dut.x_source.value = LogicArray("XX")
        else:
            self.dut.x_source.value = x_values[0] | (x_values[1] << 1)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def scan_capture_unload(dut):
    rng = random.Random(int(os.environ.get("CORE_SEED", "1")))
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.func_in.value = 0
    dut.scan_in.value = 0
    check = Checker(dut)
    check.set_core(None, (0, 0))
    await FallingEdge(dut.clk)
    await check.reset()

    # reset state unloads as zeros
    for _ in range(CHAIN_LENGTH):
        await check.shift(rng.getrandbits(NUM_CHAINS))

    row = (1 << NUM_CHAINS) - 1
    for trial in range(60):
        fault = None
        if rng.random() < 0.5:
            fault = (rng.randrange(NUM_CHAINS + 2), rng.randrange(CHAIN_LENGTH + 2), rng.getrandbits(1))
        if FOUR_STATE and rng.random() < 0.5:
            x_values = None
        else:
            x_values = (rng.getrandbits(1), rng.getrandbits(1))
        check.set_core(fault, x_values)

        # load, sometimes short and sometimes with unknown scan-in bits
        shifts = CHAIN_LENGTH if rng.random() < 0.8 else rng.randrange(CHAIN_LENGTH + 3)
        unknown_in = FOUR_STATE and rng.random() < 0.15
        for _ in range(shifts):
            known = row
            if unknown_in and rng.random() < 0.1:
                known &= ~(1 << rng.randrange(NUM_CHAINS))
            await check.shift(rng.getrandbits(NUM_CHAINS), known)

        # launch and capture, occasionally with different inputs or a reset
        func_in = rng.getrandbits(NUM_FUNC_IN)
        await check.capture(func_in)
        await check.capture(func_in if rng.random() < 0.7 else rng.getrandbits(NUM_FUNC_IN))
        if rng.random() < 0.05:
            await check.reset()

    # final unload
    for _ in range(CHAIN_LENGTH):
        await check.shift(rng.getrandbits(NUM_CHAINS))

    dut._log.info("%d comparisons", check.checks)
    assert check.checks > 60 * CHAIN_LENGTH
