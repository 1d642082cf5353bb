#!/usr/bin/env python3
# =============================================================================
# run_sn_tests.py : build and run the scan network node's network tests
# =============================================================================
"""Every dv/sn/tests/test_sn_*.py module is picked up. A module names the
configurations of its tests in a literal SN_CONFIGS dictionary, by test name,
with the key "*" for its other tests. A test that no entry names runs in the
default configuration only. A module can add configurations of its own in a
literal SN_CONFIG_PARAMS dictionary, each a set of harness parameters over
the base set.
"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "sn_top"
TOPLEVEL = "mlb_sn_tb_top"
PREFIX = "SN"
KNOWN_FAILURES = HERE / "known_failures.txt"
MEM_MODEL = HERE.parent / "tb" / "mlb_sn_tb_mem.sv"
DESIGN_LIST = ROOT / "rtl" / "mlb_sn.f"
CHECKER_LIST = ROOT / "rtl" / "mlb_sn_sva.f"
TESTBENCH = [ROOT / "dv" / "tb" / "mlb_tb_core.sv", MEM_MODEL, HERE.parent / "tb" / "mlb_sn_tb_chain.sv",
             HERE.parent / "tb" / "mlb_sn_tb_top.sv"]
PYTHON_PATHS = [HERE, HERE.parent / "model", ROOT / "dv" / "model"]
sys.path.append(str(ROOT / "scripts"))

import top_runner  # noqa: E402

# =============================================================================
# Configurations
# =============================================================================

BASE = dict(BUS_WIDTH=16, NUM_CHANNELS=8, NUM_MEMS=2, MEM_ADDR_WIDTH=5, MEM_DATA_WIDTH=32, MEM_READ_LATENCY=1,
            SPARE_ROWS=2, SPARE_COLS=2, ASYNC_NODE=0, CHAIN_LENGTH=4, CORE_WIDTH=4)

CONFIGS = {
    "default": dict(BASE, NUM_CHANNELS=32, CHAIN_LENGTH=2),
    "w8":      dict(BASE, BUS_WIDTH=8, NUM_CHANNELS=6, CHAIN_LENGTH=5, NUM_MEMS=1, MEM_ADDR_WIDTH=4,
                    MEM_DATA_WIDTH=8, MEM_READ_LATENCY=2, SPARE_ROWS=1, SPARE_COLS=2),
    "w32":     dict(BASE, BUS_WIDTH=32, NUM_CHANNELS=12, CHAIN_LENGTH=3, MEM_ADDR_WIDTH=6,
                    MEM_DATA_WIDTH=64, SPARE_ROWS=2, SPARE_COLS=1),
    "mem1k":   dict(BASE, NUM_MEMS=1, MEM_ADDR_WIDTH=10),
}

# The spare counts that default (r2c2), w8 (r1c2) and w32 (r2c1) leave out,
# on short memories for the repair map tests. Three are memory nodes without
# a scan host, which also build faster.
SPARE_BASE = dict(BASE, MEM_ADDR_WIDTH=4, MEM_DATA_WIDTH=8)
CONFIGS.update({
    "r0c0": dict(SPARE_BASE, SPARE_ROWS=0, SPARE_COLS=0, MEM_READ_LATENCY=1, NUM_CHANNELS=0, NUM_MEMS=1),
    "r0c1": dict(SPARE_BASE, SPARE_ROWS=0, SPARE_COLS=1, MEM_READ_LATENCY=2),
    "r0c2": dict(SPARE_BASE, SPARE_ROWS=0, SPARE_COLS=2, MEM_READ_LATENCY=1),
    "r1c0": dict(SPARE_BASE, SPARE_ROWS=1, SPARE_COLS=0, MEM_READ_LATENCY=2, NUM_CHANNELS=0),
    "r1c1": dict(SPARE_BASE, SPARE_ROWS=1, SPARE_COLS=1, MEM_READ_LATENCY=1),
    "r2c0": dict(SPARE_BASE, SPARE_ROWS=2, SPARE_COLS=0, MEM_READ_LATENCY=2, NUM_CHANNELS=0),
})

# The asynchronous node needs the input bridge.
if (ROOT / "rtl" / "mlb_sn_bridge.sv").exists():
    CONFIGS["async"] = dict(BASE, ASYNC_NODE=1)

# Every flop starts from its own random value.
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]

# Warnings that stay non-fatal, each for a reason outside the design's behaviour.
WAIVERS = {
    # Verilator renames a signal that matches a C++ name (abort); simulation is unaffected.
    "SYMRSVDWORD": "signal named like a C++ library function",
}

TEST_TIMEOUT_S = 600

# The tests are short, so compile time dominates. Unoptimized model code
# builds about a quarter faster and runs the suite as fast.
OPT_FAST = "-O0"


# =============================================================================
# Memory model option
# =============================================================================

def add_options(parser):
    parser.add_argument("--mem-model", type=Path, default=MEM_MODEL, help="behavioural memory model source")


def apply_options(args):
    TESTBENCH[TESTBENCH.index(MEM_MODEL)] = args.mem_model.resolve()


# =============================================================================
# Runner interface
# =============================================================================

get_runner, setup_environment, plan, simulator, build_config, worker, known_issue = top_runner.interface(globals())

if __name__ == "__main__":
    sys.exit(top_runner.main(globals(), "Run the scan network node's network tests"))
