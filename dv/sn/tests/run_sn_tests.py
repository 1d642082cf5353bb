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

import argparse
import ast
import json
import os
import sys
import zlib
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "sn_top"
TOPLEVEL = "mlb_sn_tb_top"
KNOWN_FAILURES = HERE / "known_failures.txt"
MEM_MODEL = HERE.parent / "tb" / "mlb_sn_tb_mem.sv"
DESIGN_LIST = ROOT / "rtl" / "mlb_sn.f"
CHECKER_LIST = ROOT / "rtl" / "mlb_sn_sva.f"
sys.path.append(str(ROOT / "scripts"))

import jobs  # noqa: E402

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


# =============================================================================
# Sources
# =============================================================================

def file_list(path):
    lines = (line.split("//", 1)[0].strip() for line in path.read_text().splitlines())
    return [ROOT / line for line in lines if line]


def sources(mem_model, design_list, checker_list):
    design = file_list(design_list)
    checkers = file_list(checker_list)
    testbench = [ROOT / "dv" / "tb" / "mlb_tb_core.sv", mem_model, HERE.parent / "tb" / "mlb_sn_tb_chain.sv",
                 HERE.parent / "tb" / "mlb_sn_tb_top.sv"]
    missing = [str(p.relative_to(ROOT)) for p in design + checkers + testbench if not p.exists()]
    if missing:
        raise FileNotFoundError(f"missing sources: {', '.join(missing)}")
    return design + checkers + testbench


# =============================================================================
# Test discovery
# =============================================================================

def is_cocotb_test(decorator):
    target = decorator.func if isinstance(decorator, ast.Call) else decorator
    return isinstance(target, ast.Attribute) and target.attr == "test" and getattr(target.value, "id", "") == "cocotb"


def discover():
    """(module, test, configs) for every cocotb test of every module."""
    found = []
    for path in sorted(HERE.glob("test_sn_*.py")):
        tree = ast.parse(path.read_text(), filename=str(path))
        configs = {}
        for node in tree.body:
            if not isinstance(node, ast.Assign):
                continue
            names = [getattr(t, "id", "") for t in node.targets]
            if "SN_CONFIGS" in names:
                configs = ast.literal_eval(node.value)
            if "SN_CONFIG_PARAMS" in names:
                for name, params in ast.literal_eval(node.value).items():
                    CONFIGS.setdefault(name, dict(BASE, **params))
        for node in tree.body:
            if isinstance(node, ast.AsyncFunctionDef) and any(is_cocotb_test(d) for d in node.decorator_list):
                names = configs.get(node.name, configs.get("*", ["default"]))
                found.append((path.stem, node.name, list(names)))
    return found


def load_known():
    """{(config, test): reason}; a config of * stands for every configuration."""
    known = {}
    if not KNOWN_FAILURES.exists():
        return known
    for line in KNOWN_FAILURES.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        key, _, reason = line.partition(" ")
        config, _, test = key.partition("/")
        known[(config, test)] = reason.strip()
    return known


def known_reason(known, config, test):
    return known.get((config, test), known.get(("*", test)))


# =============================================================================
# Build and run
# =============================================================================

def get_runner(simulator="verilator"):
    from cocotb_tools.runner import get_runner as cocotb_runner
    return cocotb_runner(simulator)


def build(name, mem_model, design_list, checker_list):
    runner = get_runner()
    # The tests are short, so compile time dominates. Unoptimized model code
    # builds about a quarter faster and runs the suite as fast.
    if "OPT_FAST" not in os.environ.get("MAKEFLAGS", ""):
        os.environ["MAKEFLAGS"] = " ".join(filter(None, [os.environ.get("MAKEFLAGS", ""), "OPT_FAST=-O0"]))
    runner.build(
        sources=sources(mem_model, design_list, checker_list),
        hdl_toplevel=TOPLEVEL,
        parameters=CONFIGS[name],
        build_args=BUILD_ARGS + [f"-Wno-{warning}" for warning in WAIVERS],
        build_dir=BUILD / name,
        timescale=("1ns", "1ps"),
        always=True,
        log_file=BUILD / name / "build.log",
    )


def worker(name, module, test):
    """Runs one test in this process; the parent enforces the time limit."""
    seed = zlib.crc32(f"{name}:{test}".encode()) & 0x7FFFFFFF
    test_dir = BUILD / name / test
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    if results.exists():
        results.unlink()
    get_runner().test(
        test_module=module,
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=test,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        build_dir=BUILD / name,
        test_dir=test_dir,
        results_xml=str(results),
        extra_env={"SN_CONFIG": name, "SN_PARAMS": json.dumps(CONFIGS[name])},
        log_file=test_dir / "sim.log",
    )


def run_test(name, module, test):
    command = [sys.executable, str(Path(__file__).resolve()), "--worker", name, module, test]
    return jobs.run_worker(command, BUILD / name / test / "results.xml", test, TEST_TIMEOUT_S)


# =============================================================================
# Interface shared with the other top-level runner
# =============================================================================

def setup_environment():
    sys.path.insert(0, str(HERE))
    paths = [HERE, HERE.parent / "model", ROOT / "dv" / "model"]
    os.environ["PYTHONPATH"] = os.pathsep.join([str(p) for p in paths] + [os.environ.get("PYTHONPATH", "")])
    os.environ["PATH"] = os.pathsep.join([str(Path(sys.executable).parent), os.environ.get("PATH", "")])
    os.environ.setdefault("TMPDIR", "/tmp")


def plan(configs=None, tests=None, modules=None):
    """(module, test) entries of each configuration; a configuration no module names runs nothing."""
    found = {}
    for module, test, names in discover():
        if tests and test not in tests:
            continue
        if modules and module not in modules:
            continue
        for name in names:
            if not configs or name in configs:
                found.setdefault(name, []).append((module, test))
    return found


def simulator(name):
    return "verilator"


def build_config(name):
    if name not in CONFIGS:
        raise RuntimeError(f"configuration {name} does not exist in this tree")
    (BUILD / name).mkdir(parents=True, exist_ok=True)
    build(name, MEM_MODEL, DESIGN_LIST, CHECKER_LIST)


def known_issue(name, test):
    return known_reason(load_known(), name, test)


# =============================================================================
# Main
# =============================================================================

def main():
    global BUILD, MEM_MODEL, DESIGN_LIST, CHECKER_LIST
    parser = argparse.ArgumentParser(description="Run the scan network node's network tests")
    parser.add_argument("--config", action="append", help="configuration to run")
    parser.add_argument("--test", action="append", help="test name to run")
    parser.add_argument("--module", action="append", help="test module to run")
    parser.add_argument("--no-build", action="store_true", help="reuse the existing builds")
    parser.add_argument("--jobs", type=int, help="builds and tests run at once (default: the job slots)")
    parser.add_argument("--mem-model", type=Path, default=MEM_MODEL, help="behavioural memory model source")
    parser.add_argument("--design-list", type=Path, default=DESIGN_LIST, help="design file list")
    parser.add_argument("--checker-list", type=Path, default=CHECKER_LIST, help="checker file list")
    parser.add_argument("--build-dir", type=Path, help="build folder instead of build/sn_top")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--worker", nargs=3, metavar=("CONFIG", "MODULE", "TEST"), help=argparse.SUPPRESS)
    args = parser.parse_args()

    setup_environment()
    MEM_MODEL, DESIGN_LIST, CHECKER_LIST = (path.resolve() for path in
                                            (args.mem_model, args.design_list, args.checker_list))
    if args.build_dir:
        BUILD = args.build_dir.resolve()
        os.environ["SN_BUILD_DIR"] = str(BUILD)
    elif os.environ.get("SN_BUILD_DIR"):
        BUILD = Path(os.environ["SN_BUILD_DIR"])
    if args.jobs:
        os.environ["JOBS"] = str(args.jobs)

    if args.worker:
        discover()
        worker(*args.worker)
        return 0

    discover()
    known = load_known()
    configs = args.config or list(CONFIGS)
    unknown = [name for name in configs if name not in CONFIGS]
    if unknown:
        parser.error(f"unknown configuration {', '.join(unknown)}")
    selected = plan(args.config, args.test, args.module)
    if args.list:
        for name, entries in selected.items():
            for module, test in entries:
                print(f"{name:8} {module:22} {test}")
        return 0

    rows = jobs.run_plan(selected, build_config, run_test, args.no_build)

    print()
    print(f"{'Config':8}  {'Test':40}  {'Result':6}  {'Time':>7}")
    print(f"{'-' * 8}  {'-' * 40}  {'-' * 6}  {'-' * 7}")
    for name, test, verdict, elapsed, _ in rows:
        listed = known_reason(known, name, test) is not None
        shown = "KNOWN" if verdict == "FAIL" and listed else verdict
        print(f"{name:8}  {test:40}  {shown:6}  {elapsed:6.1f}s")

    # only a real failure counts as known; a crash or a time-out never does
    known_rows = [r for r in rows if r[2] == "FAIL" and known_reason(known, r[0], r[1]) is not None]
    failed = [r for r in rows if r[2] != "PASS" and r not in known_rows]
    fixed = [r for r in rows if r[2] == "PASS" and known_reason(known, r[0], r[1]) is not None]
    passed = len(rows) - len(failed) - len(known_rows)
    print(f"\n{passed} passed, {len(failed)} failed, {len(known_rows)} known failures")
    for name, test, verdict, _, message in failed:
        first_line = message.splitlines()[0] if message else ""
        print(f"  {verdict} {name}/{test}: {first_line[:300]}")
    for name, test, _, _, _ in known_rows:
        print(f"  known failure {name}/{test}: {known_reason(known, name, test)}")
    for name, test, _, _, _ in fixed:
        print(f"  listed as a known failure but passes: {name}/{test}")
    return 1 if failed or fixed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
