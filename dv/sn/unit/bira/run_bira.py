#!/usr/bin/env python3
# ============================================================================
# run_bira.py : build and run the redundancy analysis and repair unit tests
# ============================================================================

import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
BUILD = REPO / "build" / "sn_unit_bira"
sys.path.append(str(REPO / "scripts"))

import jobs  # noqa: E402

SOURCES = [
    "rtl/mlb_sn_pkg.sv",
    "rtl/mlb_mbist_ra_if.sv",
    "rtl/mlb_mbist_repair_if.sv",
    "rtl/mlb_clock_gate.sv",
    "rtl/mlb_mbist_bira.sv",
    "rtl/mlb_mbist_repair.sv",
    "rtl/sva/mlb_mbist_bira_chk.sv",
    "rtl/sva/mlb_mbist_repair_chk.sv",
    "dv/sn/unit/bira/mlb_mbist_bira_tb.sv",
]

TESTS = [
    "test_must_repair_word",
    "test_must_repair_column",
    "test_last_address_and_bit",
    "test_passes_repeat",
    "test_back_to_back_and_gaps",
    "test_list_limit",
    "test_restart_and_reset",
    "test_random_maps",
    "test_repair_registers",
    "test_repair_chain",
    "test_repair_stage_outcomes",
    "test_repair_meets",
    "test_column_index_width",
    "test_repair_random",
]

# The enumerated windows run at the small geometry only, where they reach
# every map near the limit of the spares.
ENUMERATED = ["test_enumerated_windows"]

# build name, geometry, number of random fault maps and tests
BUILDS = {
    "default": ({"ADDR_WIDTH": 10, "DATA_WIDTH": 32, "REPAIR_MEMS": 2}, 1000, TESTS),
    "small": ({"ADDR_WIDTH": 4, "DATA_WIDTH": 8, "REPAIR_MEMS": 1}, 500, TESTS + ENUMERATED),
    "wide": ({"ADDR_WIDTH": 14, "DATA_WIDTH": 64, "REPAIR_MEMS": 4}, 300, TESTS),
}

SEED = 20419


def build(runner, parameters, build_dir):
    # Nine instances with every signal public make large C++, and the run
    # time is spent in cocotb, so the model is compiled without optimization.
    # A variable given in MAKEFLAGS overrides the one in Verilator's makefile.
    saved = os.environ.get("MAKEFLAGS")
    os.environ["MAKEFLAGS"] = "OPT_FAST=-O0"
    try:
        runner.build(
            sources=[REPO / source for source in SOURCES],
            hdl_toplevel="mlb_mbist_bira_tb",
            parameters=parameters,
            build_args=[
                "--assert",
                "--x-initial",
                "unique",
                "-Wno-fatal",
                "-Wno-lint",
                "-Wno-style",
            ],
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
        )
    finally:
        if saved is None:
            del os.environ["MAKEFLAGS"]
        else:
            os.environ["MAKEFLAGS"] = saved


def run(name, parameters, random_maps, tests):
    build_dir = BUILD / name
    runner = get_runner("verilator")
    build(runner, parameters, build_dir)
    environment = {f"MLB_{key}": str(value) for key, value in parameters.items()}
    environment["MLB_RANDOM_MAPS"] = str(random_maps)
    results = runner.test(
        test_module="test_mlb_mbist_bira",
        hdl_toplevel="mlb_mbist_bira_tb",
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=os.environ.get("TESTCASE") or tests,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
        extra_env=environment,
    )
    return get_results(Path(results))


def run_config(name):
    return run(name, *BUILDS[name])


def main():
    sys.path.insert(0, str(HERE))
    return jobs.unit_main(__file__, BUILDS, run_config, BUILD)


if __name__ == "__main__":
    sys.exit(main())
