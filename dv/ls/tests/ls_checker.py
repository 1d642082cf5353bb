# =============================================================================
# ls_checker.py : cycle checker of the lockstep subsystem against its model
# =============================================================================

import inspect
import logging
import re
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from ls_model import INPUT_PORTS, OUTPUT_PORTS, LsModel  # noqa: E402

__all__ = ["LsChecker", "parameter_value"]

# model keys of the two gated clocks and the ports whose edges are counted
CLOCK_PORTS = {"main_clock_enable": "main_clk", "checker_clock_enable": "checker_clk"}
MODEL_ARGUMENTS = tuple(inspect.signature(LsModel.__init__).parameters)[1:]


def parameter_value(value):
    """Integer of a parameter given as an int or a SystemVerilog literal."""
    if isinstance(value, int):
        return value
    text = str(value).strip().replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([hHdDbBoO])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(1).lower()]
        return int(match.group(2), base)
    return int(text, 0)


class LsChecker:

    KEPT_ERRORS = 20

    def __init__(self, top, params, log=None):
        self.top = top
        self.dut = top.u_dut
        self.log = log or logging.getLogger("ls_checker")
        arguments = {}
        for key, value in params.items():
            name = key.lower()
            if name in MODEL_ARGUMENTS:
                arguments[name] = parameter_value(value)
        self.model = LsModel(**arguments)

        self.errors = []
        self.error_count = 0
        self.cycle = 0
        self.compared = 0
        self._tasks = []
        self._edges = {port: 0 for port in CLOCK_PORTS.values()}
        self._enables = None
        self._inputs = {name: getattr(self.dut, name) for name in INPUT_PORTS}
        self._outputs = {name: getattr(self.dut, name) for name in OUTPUT_PORTS if name not in CLOCK_PORTS}
        self._clocks = {port: getattr(self.dut, port) for port in CLOCK_PORTS.values()}

    # -------------------------------------------------------------------------
    # Control
    # -------------------------------------------------------------------------
    def start(self):
        if self._tasks:
            return
        self._enables = None
        for port in self._clocks:
            self._edges[port] = 0
            self._tasks.append(cocotb.start_soon(self._count_edges(port)))
        self._tasks.append(cocotb.start_soon(self._run()))

    def stop(self):
        for task in self._tasks:
            task.cancel()
        self._tasks = []

    def report(self):
        lines = [f"{self.error_count} checker errors in {self.cycle} cycles"]
        lines.extend(self.errors)
        return "\n".join(lines)

    def assert_clean(self):
        assert self.error_count == 0, self.report()

    # -------------------------------------------------------------------------
    # Per-cycle work
    # -------------------------------------------------------------------------
    async def _count_edges(self, port):
        handle = self._clocks[port]
        while True:
            await RisingEdge(handle)
            self._edges[port] += 1

    def _error(self, port, expected, seen, cycle=None):
        self.error_count += 1
        if len(self.errors) < self.KEPT_ERRORS:
            text = f"cycle {self.cycle if cycle is None else cycle}: {port} expected {expected:#x} seen {seen}"
            self.errors.append(text)
            self.log.error("ls_checker %s", text)

    @staticmethod
    def _read(handle):
        try:
            return int(handle.value)
        except ValueError:
            return None

    async def _run(self):
        clock = self.dut.clk
        while True:
            # Inputs may be driven at either clk edge, so sample once the falling edge has settled.
            await FallingEdge(clock)
            await ReadOnly()

            # gated clock edges that ended the previous cycle
            if self._enables is not None:
                for key, port in CLOCK_PORTS.items():
                    expected = self._enables[key]
                    seen = self._edges[port]
                    if expected is None:
                        continue
                    self.compared += 1
                    if seen != expected:
                        self._error(port, expected, f"{seen} edges", self.cycle - 1)
            for port in self._edges:
                self._edges[port] = 0

            ins = {}
            for name, handle in self._inputs.items():
                value = self._read(handle)
                ins[name] = 0 if value is None else value
            expected = self.model.outputs(ins)

            for name, handle in self._outputs.items():
                want = expected[name]
                if want is None:
                    continue
                seen = self._read(handle)
                self.compared += 1
                if seen != want:
                    self._error(name, want, "unresolved" if seen is None else f"{seen:#x}")
            self._enables = {key: expected[key] for key in CLOCK_PORTS}

            self.model.step(ins)
            self.cycle += 1
