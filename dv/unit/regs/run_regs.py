#!/usr/bin/env python3
# ============================================================================
# run_regs.py : build and run the register-file unit tests
# ============================================================================

import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = REPO / "build" / "unit_regs"
sys.path.append(str(REPO / "scripts"))

import jobs  # noqa: E402

SOURCES = [
    "rtl/mlb_pkg.sv",
    "rtl/mlb_taps_pkg.sv",
    "rtl/mlb_reg_if.sv",
    "rtl/mlb_dp_if.sv",
    "rtl/mlb_racc_if.sv",
    "rtl/mlb_wrap_if.sv",
    "rtl/mlb_sync.sv",
    "rtl/mlb_regs_racc.sv",
    "rtl/mlb_regs.sv",
    "rtl/sva/mlb_regs_chk.sv",
    "dv/unit/regs/tb_mlb_regs.sv",
]

# build name and parameters
BUILDS = {
    "default": {
        "NUM_CHAINS": 32,
        "MAX_CHAIN_LENGTH": 1024,
        "PAR_PORT_EN": 1,
        "WINDOW_SIG_EN": 1,
        "EDT_EN": 1,
    },
    "chains64_nosig": {
        "NUM_CHAINS": 64,
        "MAX_CHAIN_LENGTH": 300,
        "PAR_PORT_EN": 0,
        "WINDOW_SIG_EN": 0,
        "EDT_EN": 0,
    },
    "chains8": {
        "NUM_CHAINS": 8,
        "MAX_CHAIN_LENGTH": 2,
        "PAR_PORT_EN": 1,
        "WINDOW_SIG_EN": 1,
        "EDT_EN": 0,
    },
}


SEED = 20312


def run(name, parameters, testcase=None):
    build_dir = BUILD / name
    runner = get_runner("verilator")
    runner.build(
        sources=[REPO / source for source in SOURCES],
        hdl_toplevel="tb_mlb_regs",
        parameters=parameters,
        build_args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                    "--x-initial", "unique"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="test_mlb_regs",
        hdl_toplevel="tb_mlb_regs",
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=testcase,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
        extra_env={f"MLB_{key}": str(value) for key, value in parameters.items()},
    )
    return get_results(Path(results))


def run_config(name):
    return run(name, BUILDS[name], os.environ.get("TESTCASE") or None)


def main():
    sys.path.insert(0, str(HERE))
    return jobs.unit_main(__file__, BUILDS, run_config, BUILD)


if __name__ == "__main__":
    sys.exit(main())
