#!/usr/bin/env python3
# =============================================================================
# run_ls_tests.py : build and run the lockstep subsystem's top tests
# =============================================================================
"""Every dv/ls/tests/test_ls_*.py module is picked up. A module names the
configurations of its tests in a literal LS_CONFIGS dictionary, by test name,
with the key "*" for its other tests. A test that no entry names runs in the
default configuration only.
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
sys.path.insert(0, str(ROOT / "scripts"))
import jobs  # noqa: E402

BUILD = ROOT / "build" / "ls_tests"
TOPLEVEL = "mlb_ls_tb_top"
KNOWN_FAILURES = HERE / "known_failures.txt"
DESIGN_LIST = ROOT / "rtl" / "mlb_ls.f"
CHECKER_LIST = ROOT / "rtl" / "mlb_ls_sva.f"
TESTBENCH = [HERE.parent / "tb" / "mlb_ls_tb.vlt", HERE.parent / "tb" / "mlb_ls_tb_core.sv",
             HERE.parent / "tb" / "mlb_ls_tb_top.sv"]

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


# =============================================================================
# Sources
# =============================================================================

def file_list(path):
    lines = (line.split("//", 1)[0].strip() for line in Path(path).read_text().splitlines())
    return [ROOT / line for line in lines if line]


def sources(design_list=None, checker_list=None):
    design = file_list(design_list or DESIGN_LIST)
    checkers = file_list(checker_list or CHECKER_LIST)
    missing = [str(p.relative_to(ROOT)) for p in design + checkers + TESTBENCH if not p.exists()]
    if missing:
        raise FileNotFoundError(f"missing sources: {', '.join(missing)}")
    return design + checkers + TESTBENCH


# =============================================================================
# Test discovery
# =============================================================================

def is_cocotb_test(decorator):
    target = decorator.func if isinstance(decorator, ast.Call) else decorator
    return isinstance(target, ast.Attribute) and target.attr == "test" and getattr(target.value, "id", "") == "cocotb"


def discover():
    """(module, test, configs) for every cocotb test of every module."""
    found = []
    for path in sorted(HERE.glob("test_ls_*.py")):
        tree = ast.parse(path.read_text(), filename=str(path))
        configs = {}
        for node in tree.body:
            if isinstance(node, ast.Assign) and "LS_CONFIGS" in [getattr(t, "id", "") for t in node.targets]:
                configs = ast.literal_eval(node.value)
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


def build(name, design_list=None, checker_list=None):
    runner = get_runner(simulator(name))
    # Compile time dominates these tests, so the model code is built unoptimized.
    if "OPT_FAST" not in os.environ.get("MAKEFLAGS", ""):
        os.environ["MAKEFLAGS"] = " ".join(filter(None, [os.environ.get("MAKEFLAGS", ""), "OPT_FAST=-O0"]))
    runner.build(
        sources=sources(design_list, checker_list),
        hdl_toplevel=TOPLEVEL,
        parameters=CONFIGS[name],
        build_args=BUILD_ARGS + [f"-Wno-{warning}" for warning in WAIVERS],
        build_dir=BUILD / name,
        timescale=("1ns", "1ps"),
        always=True,
        log_file=BUILD / name / "build.log",
    )


def test_seed(name, test):
    return zlib.crc32(f"{name}:{test}".encode()) & 0x7FFFFFFF


def worker(name, module, test):
    """Runs one test in this process; the parent enforces the time limit."""
    seed = test_seed(name, test)
    test_dir = BUILD / name / test
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    if results.exists():
        results.unlink()
    get_runner(simulator(name)).test(
        test_module=module,
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=test,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        build_dir=BUILD / name,
        test_dir=test_dir,
        results_xml=str(results),
        extra_env={"LS_CONFIG": name, "LS_PARAMS": json.dumps(CONFIGS[name])},
        log_file=test_dir / "sim.log",
    )


def run_test(name, module, test):
    command = [sys.executable, str(Path(__file__).resolve()), "--worker", name, module, test]
    return jobs.run_worker(command, BUILD / name / test / "results.xml", test, TEST_TIMEOUT_S)


def figures(name, test):
    """FIGURE lines printed by one test, as (name, value, bound)."""
    log = BUILD / name / test / "sim.log"
    found = []
    if log.exists():
        for line in log.read_text(errors="replace").splitlines():
            words = line.split()
            if len(words) == 4 and words[0] == "FIGURE":
                found.append(tuple(words[1:]))
    return found


# =============================================================================
# Interface shared with the other top-level runners
# =============================================================================

def setup_environment():
    sys.path.insert(0, str(HERE))
    paths = [HERE, HERE.parent / "model"]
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
    build(name)


def known_issue(name, test):
    return known_reason(load_known(), name, test)


# =============================================================================
# Main
# =============================================================================

def main():
    global BUILD, DESIGN_LIST, CHECKER_LIST
    parser = argparse.ArgumentParser(description="Run the lockstep subsystem's top-level tests")
    parser.add_argument("--config", action="append", help="configuration to run")
    parser.add_argument("--test", action="append", help="test name to run")
    parser.add_argument("--module", action="append", help="test module to run")
    parser.add_argument("--no-build", action="store_true", help="reuse the existing builds")
    parser.add_argument("--jobs", type=int, help="builds and tests run at once (default: the job slots)")
    parser.add_argument("--build-dir", type=Path, help="build folder instead of build/ls_tests")
    parser.add_argument("--design-list", type=Path, default=DESIGN_LIST, help="design file list")
    parser.add_argument("--checker-list", type=Path, default=CHECKER_LIST, help="checker file list")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--worker", nargs=3, metavar=("CONFIG", "MODULE", "TEST"), help=argparse.SUPPRESS)
    args = parser.parse_args()

    setup_environment()
    DESIGN_LIST, CHECKER_LIST = args.design_list.resolve(), args.checker_list.resolve()
    if args.build_dir:
        BUILD = args.build_dir.resolve()
        os.environ["LS_BUILD_DIR"] = str(BUILD)
    elif os.environ.get("LS_BUILD_DIR"):
        BUILD = Path(os.environ["LS_BUILD_DIR"])
    if args.jobs:
        os.environ["JOBS"] = str(args.jobs)

    if args.worker:
        worker(*args.worker)
        return 0

    known = load_known()
    unknown = [name for name in args.config or [] if name not in CONFIGS]
    if unknown:
        parser.error(f"unknown configuration {', '.join(unknown)}")
    selected = plan(args.config, args.test, args.module)
    if args.list:
        for name, entries in selected.items():
            for module, test in entries:
                print(f"{name:8} {module:20} {test}")
        return 0

    rows = jobs.run_plan(selected, build_config, run_test, args.no_build)

    print()
    print(f"{'Config':8}  {'Test':40}  {'Result':6}  {'Time':>7}")
    print(f"{'-' * 8}  {'-' * 40}  {'-' * 6}  {'-' * 7}")
    for name, test, verdict, elapsed, _ in rows:
        listed = known_reason(known, name, test) is not None
        shown = "KNOWN" if verdict == "FAIL" and listed else verdict
        print(f"{name:8}  {test:40}  {shown:6}  {elapsed:6.1f}s")

    measured = [(name, *figure) for name, test, *_ in rows for figure in figures(name, test)]
    if measured:
        print()
        print(f"{'Config':8}  {'Figure':32}  {'Value':>6}  {'Bound':>6}")
        print(f"{'-' * 8}  {'-' * 32}  {'-' * 6}  {'-' * 6}")
        for name, figure, value, bound in measured:
            print(f"{name:8}  {figure:32}  {value:>6}  {bound:>6}")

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
