#!/usr/bin/env python3
# ============================================================================
# run_mbist.py : build and run the March engine and collar unit tests
# ============================================================================

import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
BUILD = REPO / "build" / "sn_unit_mbist"
sys.path.append(str(REPO / "scripts"))

import jobs  # noqa: E402

SOURCES = [
    "rtl/mlb_sn_pkg.sv",
    "rtl/mlb_sn_cfg_if.sv",
    "rtl/mlb_mbist_if.sv",
    "rtl/mlb_mbist_mem_if.sv",
    "rtl/mlb_mbist_ra_if.sv",
    "rtl/mlb_clock_gate.sv",
    "rtl/mlb_mbist_seq.sv",
    "rtl/mlb_mbist_collar.sv",
    "rtl/sva/mlb_mbist_seq_chk.sv",
    "rtl/sva/mlb_mbist_collar_chk.sv",
    "dv/sn/unit/mbist/mlb_mbist_tb_mem.sv",
    "dv/sn/unit/mbist/mlb_mbist_tb.sv",
]

# build name, parameters and the tests it runs (None for all)
BUILDS = {
    "lat1": ({"NUM_MEMS": 3, "ADDR_WIDTH": 6, "DATA_WIDTH": 32, "READ_LATENCY": 1}, None),
    "lat2": ({"NUM_MEMS": 4, "ADDR_WIDTH": 5, "DATA_WIDTH": 64, "READ_LATENCY": 2}, None),
    "small": ({"NUM_MEMS": 1, "ADDR_WIDTH": 4, "DATA_WIDTH": 8, "READ_LATENCY": 1}, None),
    "words1k": (
        {"NUM_MEMS": 2, "ADDR_WIDTH": 10, "DATA_WIDTH": 32, "READ_LATENCY": 1},
        ["test_march_c_minus_cycles", "test_stuck_at", "test_repair_outcomes",
         "test_repair_stages_memories"],
    ),
    "saturate": (
        {"NUM_MEMS": 1, "ADDR_WIDTH": 11, "DATA_WIDTH": 8, "READ_LATENCY": 2},
        ["test_fail_count_saturates"],
    ),
}

SEED = 20413


def run(name, parameters, tests):
    build_dir = BUILD / name
    runner = get_runner("verilator")
    runner.build(
        sources=[REPO / source for source in SOURCES],
        hdl_toplevel="mlb_mbist_tb",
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
    testcase = os.environ.get("TESTCASE") or tests
    results = runner.test(
        test_module="test_mlb_mbist",
        hdl_toplevel="mlb_mbist_tb",
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=testcase,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
        extra_env={f"MLB_{key}": str(value) for key, value in parameters.items()},
    )
    return get_results(Path(results))


def run_config(name):
    return run(name, *BUILDS[name])


def main():
    sys.path.insert(0, str(HERE))
    return jobs.unit_main(__file__, BUILDS, run_config, BUILD)


if __name__ == "__main__":
    sys.exit(main())
