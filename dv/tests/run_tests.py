#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the top-level cocotb tests
# =============================================================================

import os
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.append(str(ROOT / "scripts"))

import top_runner  # noqa: E402

BUILD = ROOT / "build" / "tests"
TOPLEVEL = "mlb_tb_top"
PREFIX = "MLB"
KNOWN_FAILURES = HERE / "known_failures.txt"
DESIGN_LIST = ROOT / "rtl" / "mlb.f"
CHECKER_LIST = ROOT / "rtl" / "mlb_sva.f"
TESTBENCH = [HERE.parent / "tb" / "mlb_tb_core.sv", HERE.parent / "tb" / "mlb_tb_top.sv"]
PYTHON_PATHS = [HERE]

# =============================================================================
# Configurations
# =============================================================================

CONFIGS = {
    "default": dict(NUM_CHAINS=32, MAX_CHAIN_LENGTH=1024, CHAIN_LENGTH=4, WIDTH=16, NUM_FUNC_IN=32,
                    NUM_FUNC_OUT=32, PAR_PORT_EN=1, WINDOW_SIG_EN=1, EDT_EN=1),
    "short":   dict(NUM_CHAINS=8, MAX_CHAIN_LENGTH=16, CHAIN_LENGTH=1, WIDTH=1, NUM_FUNC_IN=8,
                    NUM_FUNC_OUT=8, PAR_PORT_EN=0, WINDOW_SIG_EN=1, EDT_EN=1),
    "two":     dict(NUM_CHAINS=8, MAX_CHAIN_LENGTH=8, CHAIN_LENGTH=2, WIDTH=2, NUM_FUNC_IN=8,
                    NUM_FUNC_OUT=8, PAR_PORT_EN=1, WINDOW_SIG_EN=1, EDT_EN=0),
    "long":    dict(NUM_CHAINS=8, MAX_CHAIN_LENGTH=64, CHAIN_LENGTH=16, WIDTH=16, NUM_FUNC_IN=32,
                    NUM_FUNC_OUT=32, PAR_PORT_EN=1, WINDOW_SIG_EN=0, EDT_EN=1),
    "edt_nopar": dict(NUM_CHAINS=16, MAX_CHAIN_LENGTH=32, CHAIN_LENGTH=8, WIDTH=8, NUM_FUNC_IN=20,
                      NUM_FUNC_OUT=12, PAR_PORT_EN=0, WINDOW_SIG_EN=1, EDT_EN=1),
    "fourstate": dict(NUM_CHAINS=32, MAX_CHAIN_LENGTH=1024, CHAIN_LENGTH=4, WIDTH=16, NUM_FUNC_IN=32,
                      NUM_FUNC_OUT=32, PAR_PORT_EN=1, WINDOW_SIG_EN=1, EDT_EN=1),
}

# Icarus 13 reads neither interface ports nor unpacked array parameters, so the
# four-state configuration simulates the harness as elaborated by Yosys
# (read_slang, proc, flatten), without the bound checkers. Yosys turns if and
# case statements into multiplexers, so an unknown condition gives X where the
# RTL would take the else branch. Case equality (===) is kept as written.
SIMULATORS = {"fourstate": "icarus"}

TESTS = {
    "default": [
        "test_racc_run_good", "test_racc_run_fault", "test_patterns_128", "test_last_cell_fault",
        "test_ring_partial_rewrite", "test_reload_arm", "test_no_mask_x_known", "test_back_to_back",
        "test_run_after_abort", "test_abort_phases", "test_racc_poll_pending", "test_racc_during_reset",
        "test_racc_errors", "test_reset_mid_load", "test_reset_quiesce_wait", "test_reset_core_reset_wait",
        "test_reset_old_core_reset_ack", "test_reset_old_quiesce_ack", "test_power_up_core_reset_ack",
        "test_apb_first_cycle_after_reset", "test_abort_before_quiesce_ack", "test_start_after_done_slow_ack",
        "test_pattern_overhead", "test_capture_shape", "test_config_errors", "test_access_errors",
        "test_random_apb", "test_wrck_stop_run", "test_select_wir_drop", "test_reset_mid_capture",
        "test_racc_reset_sweep", "test_wrstn_first_access", "test_ring_push_collision",
    ],
    "short": ["test_last_cell_fault", "test_pattern_overhead", "test_capture_shape", "test_back_to_back",
              "test_config_errors"],
    "two": ["test_last_cell_fault", "test_capture_shape", "test_config_errors"],
    "long": ["test_last_cell_fault", "test_back_to_back", "test_config_errors", "test_access_errors",
             "test_random_apb"],
}

# Test modules other than test_top, by test name
TEST_MODULES = {}

# Production-scan tests
EDT_TESTS = {
    "default": ["test_edt_sparse_cubes", "test_edt_fault_verdict", "test_edt_session_edges",
                "test_edt_abort_marker", "test_edt_abort_load", "test_edt_reload_mask", "test_edt_reset_load"],
    "short": ["test_edt_sparse_cubes"],
    "long": ["test_edt_dense_cubes"],
    "edt_nopar": ["test_edt_dense_cubes", "test_edt_fault_verdict", "test_edt_session_edges"],
}
TESTS.setdefault("edt_nopar", ["test_config_errors"])
for config, names in EDT_TESTS.items():
    TESTS[config].extend(names)
    TEST_MODULES.update(dict.fromkeys(names, "test_edt"))

# Window, wrapper and four-state tests
MODULE_TESTS = {
    "test_windows": {
        "default": ["test_reload_arm_timing", "test_arm_refusals", "test_window_partial_fault", "test_zero_seed",
                    "test_abort_launch_capture", "test_wrck_stop_racc", "test_done_irq_timing"],
    },
    "test_wrapper": {
        "default": ["test_wrapper_transparency", "test_wrapper_extest_inward", "test_wrapper_extest_inward_run",
                    "test_wrapper_extest_inward_reset", "test_wrapper_extest_outward",
                    "test_wrapper_parallel", "test_wrapper_isolate_bypass", "test_wrapper_run_isolation",
                    "test_wrstn_mid_run", "test_wrstn_mid_access", "test_wrstn_after_update",
                    "test_wrstn_after_update_slow_clk", "test_rst_n_apb_burst"],
    },
    "test_coverage_gaps": {
        "default": ["test_abort_in_check_cycle", "test_ring_pop_collision"],
    },
    "test_fourstate": {
        "default": ["test_x_masked_pass"],
        "fourstate": ["test_x_unmasked_fail", "test_x_masked_pass", "test_power_up_unknown"],
    },
}
for module, by_config in MODULE_TESTS.items():
    for config, names in by_config.items():
        TESTS.setdefault(config, []).extend(names)
        TEST_MODULES.update(dict.fromkeys(names, module))

# Every flop and latch starts from its own random value, as in the unit benches.
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]

# Warnings that stay non-fatal, each for a reason outside the design under test.
WAIVERS = {
    # Verilator renames a signal that matches a C++ name (abort); simulation is unaffected.
    "SYMRSVDWORD": "signal named like a C++ library function",
}

TEST_TIMEOUT_S = 600


# =============================================================================
# Hooks
# =============================================================================

def discover():
    """(module, test, configs) of the tests listed above, one configuration each."""
    return [(TEST_MODULES.get(test, "test_top"), test, [name]) for name in CONFIGS for test in TESTS.get(name, [])]


def elaborate(name):
    """Flat Verilog of the harness for Icarus, written by Yosys."""
    netlist = BUILD / name / f"{TOPLEVEL}_elab.v"
    files = [str(p) for p in top_runner.file_list(ROOT, DESIGN_LIST) + TESTBENCH]
    overrides = " ".join(f"-G {key}={value}" for key, value in CONFIGS[name].items())
    script = (f"read_slang {' '.join(files)} --top {TOPLEVEL} {overrides}; proc; flatten; opt_clean; "
              f"write_verilog -noattr {netlist}")
    environment = dict(os.environ, TMPDIR="/tmp")
    subprocess.run(["yosys", "-q", "-l", str(BUILD / name / "yosys.log"), "-p", script], check=True,
                   env=environment)
    return netlist


# =============================================================================
# Runner interface
# =============================================================================

get_runner, setup_environment, plan, simulator, build_config, worker, known_issue = top_runner.interface(globals())

if __name__ == "__main__":
    sys.exit(top_runner.main(globals(), "Run the top-level tests"))
