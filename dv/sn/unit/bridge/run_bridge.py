#!/usr/bin/env python3
# ============================================================================
# run_bridge.py : build and run the input bridge unit tests
# ============================================================================

import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
BUILD = REPO / "build" / "sn_unit_bridge"
sys.path.append(str(REPO / "scripts"))

import jobs  # noqa: E402

SOURCES = [
    "rtl/mlb_sn_bus_if.sv",
    "rtl/mlb_sync.sv",
    "rtl/mlb_reset_sync.sv",
    "rtl/mlb_sn_bridge.sv",
    "rtl/sva/mlb_sn_bridge_chk.sv",
    "dv/sn/unit/bridge/mlb_sn_bridge_tb.sv",
]

# Tests that tell words apart by their data need 16 bits or more, the others
# run at every width.
EVERY_WIDTH = [
    "test_paced_slow_input",
    "test_paced_fast_input",
    "test_paced_faster_input",
    "test_latency",
    "test_overflow_every_position",
]

# build name, parameters, tests (None runs them all)
BUILDS = {
    "w16": ({"BUS_WIDTH": 16}, None),
    "w8": ({"BUS_WIDTH": 8}, EVERY_WIDTH),
    "w32": ({"BUS_WIDTH": 32}, EVERY_WIDTH),
}

SEED = 30517


def run(name, parameters, tests):
    build_dir = BUILD / name
    runner = get_runner("verilator")
    runner.build(
        sources=[REPO / source for source in SOURCES],
        hdl_toplevel="mlb_sn_bridge_tb",
        parameters=parameters,
        build_args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="test_mlb_sn_bridge",
        hdl_toplevel="mlb_sn_bridge_tb",
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=tests,
        seed=SEED,
        extra_env={f"MLB_{key}": str(value) for key, value in parameters.items()},
    )
    return get_results(Path(results))


def run_config(name):
    parameters, tests = BUILDS[name]
    testcase = os.environ.get("TESTCASE") or None
    return run(name, parameters, [testcase] if testcase else tests)


def main():
    sys.path.insert(0, str(HERE))
    return jobs.unit_main(__file__, BUILDS, run_config, BUILD)


if __name__ == "__main__":
    sys.exit(main())
