#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the top-level cocotb tests
# =============================================================================

import argparse
import json
import os
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
import zlib
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
BUILD = ROOT / "build" / "tests"
sys.path.append(str(ROOT / "scripts"))

import jobs  # noqa: E402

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
                "test_edt_abort_marker", "test_edt_abort_load", "test_edt_reload_mask"],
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
        "default": ["test_wrapper_transparency", "test_wrapper_extest_inward", "test_wrapper_extest_outward",
                    "test_wrapper_parallel", "test_wrapper_isolate_bypass", "test_wrapper_run_isolation",
                    "test_wrstn_mid_run", "test_wrstn_mid_access", "test_rst_n_apb_burst"],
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

# Tests that fail for a listed reason. They run every time and are reported,
# but do not fail the run. Each one is also in the README known-issues list.
KNOWN_ISSUES = {}

# Warnings that stay non-fatal, each for a reason outside the design under test.
WAIVERS = {
    # Verilator renames a signal that matches a C++ name (abort); simulation is unaffected.
    "SYMRSVDWORD": "signal named like a C++ library function",
}

TEST_TIMEOUT_S = 600

HARNESS_PARAMETERS = ("NUM_CHAINS", "MAX_CHAIN_LENGTH", "CHAIN_LENGTH", "WIDTH", "NUM_FUNC_IN", "NUM_FUNC_OUT",
                      "PAR_PORT_EN", "WINDOW_SIG_EN", "EDT_EN")


# =============================================================================
# Sources
# =============================================================================

def file_list(path):
    lines = (line.split("//", 1)[0].strip() for line in path.read_text().splitlines())
    return [ROOT / line for line in lines if line]


def sources():
    rtl = ROOT / "rtl"
    design = file_list(rtl / "mlb.f")
    checkers = file_list(rtl / "mlb_sva.f")
    testbench = [ROOT / "dv" / "tb" / "mlb_tb_core.sv", ROOT / "dv" / "tb" / "mlb_tb_top.sv"]
    return design + checkers + testbench


def elaborate(name):
    """Flat Verilog of the harness for Icarus, written by Yosys."""
    params = CONFIGS[name]
    netlist = BUILD / name / "mlb_tb_top_elab.v"
    files = [str(p) for p in sources() if p.parent.name != "sva"]
    overrides = " ".join(f"-G {key}={params[key]}" for key in HARNESS_PARAMETERS)
    script = (f"read_slang {' '.join(files)} --top mlb_tb_top {overrides}; proc; flatten; opt_clean; "
              f"write_verilog -noattr {netlist}")
    environment = dict(os.environ, TMPDIR="/tmp")
    subprocess.run(["yosys", "-q", "-l", str(BUILD / name / "yosys.log"), "-p", script], check=True,
                   env=environment)
    return netlist


def build(runner, name):
    params = CONFIGS[name]
    if SIMULATORS.get(name) == "icarus":
        runner.build(
            sources=[elaborate(name)],
            hdl_toplevel="mlb_tb_top",
            build_dir=BUILD / name,
            timescale=("1ns", "1ps"),
            always=True,
            log_file=BUILD / name / "build.log",
        )
        return
    # Every flop and latch starts from its own random value, as in the unit benches
    build_args = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]
    for warning in WAIVERS:
        build_args.append(f"-Wno-{warning}")
    runner.build(
        sources=sources(),
        hdl_toplevel="mlb_tb_top",
        parameters={key: params[key] for key in HARNESS_PARAMETERS},
        build_args=build_args,
        build_dir=BUILD / name,
        timescale=("1ns", "1ps"),
        always=True,
        log_file=BUILD / name / "build.log",
    )


def simulate(runner, name, test):
    params = CONFIGS[name]
    seed = zlib.crc32(f"{name}:{test}".encode()) & 0x7FFFFFFF
    test_dir = BUILD / name / test
    results = test_dir / "results.xml"
    if results.exists():
        results.unlink()
    plusargs = []
    if SIMULATORS.get(name, "verilator") == "verilator":
        plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    started = time.monotonic()
    try:
        runner.test(
            test_module=TEST_MODULES.get(test, "test_top"),
            hdl_toplevel="mlb_tb_top",
            hdl_toplevel_lang="verilog",
            testcase=test,
            seed=seed,
            plusargs=plusargs,
            build_dir=BUILD / name,
            test_dir=test_dir,
            results_xml=str(results),
            extra_env={"MLB_CONFIG": name, "MLB_PARAMS": json.dumps(params)},
            log_file=test_dir / "sim.log",
        )
    except Exception as error:  # the simulator itself failed
        return "ERROR", time.monotonic() - started, str(error)
    elapsed = time.monotonic() - started
    if not results.exists():
        return "ERROR", elapsed, "no results file"
    cases = ElementTree.parse(results).getroot().iter("testcase")
    verdict, message = "ERROR", "test not found in results"
    for case in cases:
        if case.get("name", "").endswith(test):
            failure = case.find("failure")
            error = case.find("error")
            if failure is None and error is None:
                verdict, message = "PASS", ""
            else:
                node = failure if failure is not None else error
                verdict, message = "FAIL", (node.get("message") or node.text or "").strip()
    return verdict, elapsed, message


# =============================================================================
# Parallel runs
# =============================================================================

def setup_environment():
    sys.path.insert(0, str(HERE))
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    os.environ["PATH"] = os.pathsep.join([str(Path(sys.executable).parent), os.environ.get("PATH", "")])


def plan(configs=None, tests=None, modules=None):
    """(module, test) entries of each configuration, in the order they are listed."""
    found = {}
    for name in configs or list(CONFIGS):
        entries = [(TEST_MODULES.get(test, "test_top"), test) for test in TESTS.get(name, [])
                   if (not tests or test in tests)]
        entries = [entry for entry in entries if not modules or entry[0] in modules]
        if entries:
            found[name] = entries
    return found


def simulator(name):
    return SIMULATORS.get(name, "verilator")


def build_config(name):
    (BUILD / name).mkdir(parents=True, exist_ok=True)
    build(get_runner(simulator(name)), name)


def worker(name, module, test):
    """Runs one test in this process; the parent enforces the time limit."""
    simulate(get_runner(simulator(name)), name, test)


def run_test(name, module, test):
    command = [sys.executable, str(Path(__file__).resolve()), "--build-dir", str(BUILD), "--worker", name, module,
               test]
    return jobs.run_worker(command, BUILD / name / test / "results.xml", test, TEST_TIMEOUT_S)


def known_issue(name, test):
    return KNOWN_ISSUES.get((name, test))


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Run the top-level tests")
    parser.add_argument("--config", action="append", choices=sorted(CONFIGS), help="configuration to run")
    parser.add_argument("--test", action="append", help="test name to run")
    parser.add_argument("--module", action="append", help="test module to run")
    parser.add_argument("--no-build", action="store_true", help="reuse the existing builds")
    parser.add_argument("--jobs", type=int, help="builds and tests run at once (default: the job slots)")
    parser.add_argument("--build-dir", type=Path, help="build folder instead of build/tests")
    parser.add_argument("--worker", nargs=3, metavar=("CONFIG", "MODULE", "TEST"), help=argparse.SUPPRESS)
    args = parser.parse_args()

    global BUILD
    if args.build_dir:
        BUILD = args.build_dir.resolve()
    if args.jobs:
        os.environ["JOBS"] = str(args.jobs)
    setup_environment()
    if args.worker:
        worker(*args.worker)
        return 0

    rows = jobs.run_plan(plan(args.config, args.test, args.module), build_config, run_test, args.no_build)

    print()
    print(f"{'Config':8}  {'Test':34}  {'Result':6}  {'Time':>7}")
    print(f"{'-' * 8}  {'-' * 34}  {'-' * 6}  {'-' * 7}")
    for name, test, verdict, elapsed, message in rows:
        print(f"{name:8}  {test:34}  {verdict:6}  {elapsed:6.1f}s")
    known = [row for row in rows if row[2] == "FAIL" and (row[0], row[1]) in KNOWN_ISSUES]
    failed = [row for row in rows if row[2] != "PASS" and row not in known]
    passed = len(rows) - len(failed) - len(known)
    print(f"\n{passed} passed, {len(failed)} failed, {len(known)} known issues")
    for name, test, verdict, _, message in failed:
        first_line = message.splitlines()[0] if message else ""
        print(f"  {name}/{test}: {first_line[:300]}")
    for name, test, _, _, _ in known:
        print(f"  known issue {name}/{test}: {KNOWN_ISSUES[(name, test)]}")
    for name, test, verdict, _, _ in rows:
        if verdict == "PASS" and (name, test) in KNOWN_ISSUES:
            print(f"  listed known issue now passes: {name}/{test}")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
