#!/usr/bin/env python3
# ============================================================================
# run_scan.py : build and run the scan unit and checkpoint store tests
# ============================================================================

import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
BUILD = REPO / "build" / "ls_unit_scan"
sys.path.append(str(REPO / "scripts"))

import jobs  # noqa: E402

SOURCES = [
    "rtl/mlb_ls_pkg.sv",
    "rtl/mlb_ls_shift_if.sv",
    "rtl/mlb_ls_store_if.sv",
    "rtl/mlb_clock_gate.sv",
    "rtl/mlb_ram_sp.sv",
    "rtl/mlb_ls_scan.sv",
    "rtl/mlb_ls_store.sv",
    "rtl/sva/mlb_ls_scan_chk.sv",
    "rtl/sva/mlb_ls_store_chk.sv",
    "dv/ls/unit/scan/mlb_ls_scan_tb.sv",
]

TESTS = [
    "test_checkpoint_packing",
    "test_restore_stream",
    "test_state_difference",
    "test_corrupted_bank",
    "test_cut_short",
]

# configuration: chains, chain length, settle cycles, random rounds
CONFIGS = {
    "default": (8, 512, 4, 3),
    "c8_l2": (8, 2, 4, 6),
    "c1_l50": (1, 50, 15, 6),
    "c64_l1024": (64, 1024, 1, 1),
    "c1_l2": (1, 2, 1, 6),
    "c32_l7": (32, 7, 2, 6),
    "c2_l23": (2, 23, 3, 6),
}

SEED = 31807


def run_config(name):
    chains, length, settle, rounds = CONFIGS[name]
    parameters = {"NUM_CHAINS": chains, "CHAIN_LENGTH": length}
    build_dir = BUILD / name
    runner = get_runner("verilator")
    runner.build(
        sources=[REPO / source for source in SOURCES],
        hdl_toplevel="mlb_ls_scan_tb",
        parameters=parameters,
        build_args=["--assert", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    environment = {
        "MLB_NUM_CHAINS": str(chains),
        "MLB_CHAIN_LENGTH": str(length),
        "MLB_SE_SETTLE": str(settle),
        "MLB_ROUNDS": str(rounds),
    }
    results = runner.test(
        test_module="test_mlb_ls_scan",
        hdl_toplevel="mlb_ls_scan_tb",
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=os.environ.get("TESTCASE") or TESTS,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
        extra_env=environment,
    )
    return get_results(Path(results))


def main():
    sys.path.insert(0, str(HERE))
    return jobs.unit_main(__file__, CONFIGS, run_config, BUILD)


if __name__ == "__main__":
    sys.exit(main())
