#!/usr/bin/env python3
# =============================================================================
# run_ls_tests.py : build and run the lockstep subsystem's top tests
# =============================================================================
"""Every dv/ls/tests/test_ls_*.py module is picked up. A module names the
configurations of its tests in a literal LS_CONFIGS dictionary, by test name,
with the key "*" for its other tests. A test that no entry names runs in the
default configuration only.
"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "scripts"))
import top_runner  # noqa: E402

BUILD = ROOT / "build" / "ls_tests"
TOPLEVEL = "mlb_ls_tb_top"
PREFIX = "LS"
KNOWN_FAILURES = HERE / "known_failures.txt"
DESIGN_LIST = ROOT / "rtl" / "mlb_ls.f"
CHECKER_LIST = ROOT / "rtl" / "mlb_ls_sva.f"
TESTBENCH = [HERE.parent / "tb" / "mlb_ls_tb.vlt", HERE.parent / "tb" / "mlb_ls_tb_core.sv",
             HERE.parent / "tb" / "mlb_ls_tb_top.sv"]
PYTHON_PATHS = [HERE, HERE.parent / "model"]

# =============================================================================
# Configurations
# =============================================================================

BASE = dict(NUM_INPUTS=64, NUM_OUTPUTS=64, DELAY=2, COMPARE_GROUPS=8, NUM_CHAINS=8, CHAIN_LENGTH=512,
            SE_SETTLE=4)

# A few builds carry a SAFE_OUT that is not all zero, so that isolation is
# told apart from a core that happens to drive zeros.
CONFIGS = {
    "default":  dict(BASE),
    "delay1":   dict(BASE, DELAY=1, SAFE_OUT="64'h5A5A_0F0F_C3C3_9696"),
    "delay3":   dict(BASE, DELAY=3, SE_SETTLE=7),
    "no_scan":  dict(BASE, NUM_CHAINS=0, SAFE_OUT="64'hFFFF_0000_FFFF_0000"),
    "short":    dict(BASE, CHAIN_LENGTH=16, SAFE_OUT="64'h0123_4567_89AB_CDEF"),
    "chain2":   dict(BASE, CHAIN_LENGTH=2),
    "chain1":   dict(BASE, NUM_CHAINS=1, CHAIN_LENGTH=50, SE_SETTLE=1),
    "pad1":     dict(BASE, NUM_CHAINS=1, CHAIN_LENGTH=33),
    "pad2":     dict(BASE, NUM_CHAINS=2, CHAIN_LENGTH=23, DELAY=1, SE_SETTLE=1),
    "pad4":     dict(BASE, NUM_CHAINS=4, CHAIN_LENGTH=9),
    "wide":     dict(BASE, NUM_CHAINS=64, CHAIN_LENGTH=1024),
    "groups16": dict(BASE, COMPARE_GROUPS=16, CHAIN_LENGTH=16),
    "odd":      dict(BASE, NUM_INPUTS=7, NUM_OUTPUTS=13, COMPARE_GROUPS=5, CHAIN_LENGTH=16,
                     SAFE_OUT="13'h1B5A"),
}

# Every flop starts from its own random value, and the seed is fixed per test.
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "--public-flat-rw"]

# Warnings that stay non-fatal, each for a reason outside the design's behaviour.
WAIVERS = {
    # Verilator renames a signal that matches a C++ name (abort); simulation is unaffected.
    "SYMRSVDWORD": "signal named like a C++ library function",
}

TEST_TIMEOUT_S = 600

# Compile time dominates these tests, so the model code is built unoptimized.
OPT_FAST = "-O0"


# =============================================================================
# Runner interface
# =============================================================================

get_runner, setup_environment, plan, simulator, build_config, worker, known_issue = top_runner.interface(globals())

if __name__ == "__main__":
    sys.exit(top_runner.main(globals(), "Run the lockstep subsystem's top-level tests"))
