#!/usr/bin/env python3
# =============================================================================
# top_runner.py : shared part of the top-level test runners
# =============================================================================

import argparse
import ast
import json
import os
import sys
import zlib
from functools import partial
from pathlib import Path

import jobs


class Block:
    """The globals of a block's runner, read and written in place.

    The runner defines HERE, ROOT, BUILD, TOPLEVEL, PREFIX, KNOWN_FAILURES,
    DESIGN_LIST, CHECKER_LIST, TESTBENCH, PYTHON_PATHS, CONFIGS, BUILD_ARGS,
    WAIVERS and TEST_TIMEOUT_S. PREFIX names the environment variables
    (<PREFIX>_CONFIG, <PREFIX>_PARAMS, <PREFIX>_BUILD_DIR) and the tables of
    the test modules (<PREFIX>_CONFIGS, <PREFIX>_CONFIG_PARAMS). A runner can
    add BASE, OPT_FAST and SIMULATORS, and the hooks discover(),
    elaborate(config), add_options(parser) and apply_options(args).

    The coverage script replaces BUILD and get_runner in the runner module,
    so every name is looked up at the time of use.
    """

    def __init__(self, names):
        self.__dict__ = names


def interface(names):
    """get_runner, setup_environment, plan, simulator, build_config, worker and
    known_issue of a runner, the last six bound to its globals."""
    block = Block(names)
    bound = (setup_environment, plan, simulator, build_config, worker, known_issue)
    return (get_runner,) + tuple(partial(function, block) for function in bound)


# =============================================================================
# Sources
# =============================================================================

def file_list(root, path):
    lines = (line.split("//", 1)[0].strip() for line in Path(path).read_text().splitlines())
    return [root / line for line in lines if line]


def sources(block):
    design = file_list(block.ROOT, block.DESIGN_LIST)
    checkers = file_list(block.ROOT, block.CHECKER_LIST)
    missing = [str(p.relative_to(block.ROOT)) for p in design + checkers + block.TESTBENCH if not p.exists()]
    if missing:
        raise FileNotFoundError(f"missing sources: {', '.join(missing)}")
    return design + checkers + block.TESTBENCH


# =============================================================================
# Test discovery
# =============================================================================

def is_cocotb_test(decorator):
    target = decorator.func if isinstance(decorator, ast.Call) else decorator
    return isinstance(target, ast.Attribute) and target.attr == "test" and getattr(target.value, "id", "") == "cocotb"


def discover(block):
    """(module, test, configs) for every cocotb test of every module."""
    if hasattr(block, "discover"):
        return block.discover()
    found = []
    for path in sorted(block.HERE.glob(f"test_{block.PREFIX.lower()}_*.py")):
        tree = ast.parse(path.read_text(), filename=str(path))
        configs = {}
        for node in tree.body:
            if not isinstance(node, ast.Assign):
                continue
            names = [getattr(t, "id", "") for t in node.targets]
            if f"{block.PREFIX}_CONFIGS" in names:
                configs = ast.literal_eval(node.value)
            if f"{block.PREFIX}_CONFIG_PARAMS" in names:
                for name, params in ast.literal_eval(node.value).items():
                    block.CONFIGS.setdefault(name, dict(block.BASE, **params))
        for node in tree.body:
            if isinstance(node, ast.AsyncFunctionDef) and any(is_cocotb_test(d) for d in node.decorator_list):
                names = configs.get(node.name, configs.get("*", ["default"]))
                found.append((path.stem, node.name, list(names)))
    return found


def plan(block, configs=None, tests=None, modules=None):
    """(module, test) entries of each configuration; a configuration no module names runs nothing."""
    found = {}
    for module, test, names in discover(block):
        if tests and test not in tests:
            continue
        if modules and module not in modules:
            continue
        for name in names:
            if not configs or name in configs:
                found.setdefault(name, []).append((module, test))
    return found


def load_known(block):
    """{(config, test): reason}; a config of * stands for every configuration."""
    known = {}
    if not block.KNOWN_FAILURES.exists():
        return known
    for line in block.KNOWN_FAILURES.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        key, _, reason = line.partition(" ")
        config, _, test = key.partition("/")
        known[(config, test)] = reason.strip()
    return known


def known_reason(known, config, test):
    return known.get((config, test), known.get(("*", test)))


def known_issue(block, config, test):
    return known_reason(load_known(block), config, test)


# =============================================================================
# Build and run
# =============================================================================

def get_runner(simulator="verilator"):
    from cocotb_tools.runner import get_runner as cocotb_runner
    return cocotb_runner(simulator)


def setup_environment(block):
    sys.path.insert(0, str(block.HERE))
    paths = [str(path) for path in block.PYTHON_PATHS]
    os.environ["PYTHONPATH"] = os.pathsep.join(paths + [os.environ.get("PYTHONPATH", "")])
    os.environ["PATH"] = os.pathsep.join([str(Path(sys.executable).parent), os.environ.get("PATH", "")])
    os.environ.setdefault("TMPDIR", "/tmp")


def simulator(block, name):
    return getattr(block, "SIMULATORS", {}).get(name, "verilator")


def build_config(block, name):
    if name not in block.CONFIGS:
        raise RuntimeError(f"configuration {name} does not exist in this tree")
    build_dir = block.BUILD / name
    build_dir.mkdir(parents=True, exist_ok=True)
    if simulator(block, name) == "verilator":
        options = dict(sources=sources(block), parameters=block.CONFIGS[name],
                       build_args=block.BUILD_ARGS + [f"-Wno-{warning}" for warning in block.WAIVERS])
    else:
        options = dict(sources=[block.elaborate(name)])
    opt_fast = getattr(block, "OPT_FAST", None)
    if opt_fast and "OPT_FAST" not in os.environ.get("MAKEFLAGS", ""):
        os.environ["MAKEFLAGS"] = " ".join(filter(None, [os.environ.get("MAKEFLAGS", ""), f"OPT_FAST={opt_fast}"]))
    block.get_runner(simulator(block, name)).build(
        hdl_toplevel=block.TOPLEVEL,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
        log_file=build_dir / "build.log",
        **options,
    )


def test_seed(name, test):
    return zlib.crc32(f"{name}:{test}".encode()) & 0x7FFFFFFF


def worker(block, name, module, test):
    """Runs one test in this process; the parent enforces the time limit."""
    seed = test_seed(name, test)
    test_dir = block.BUILD / name / test
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    plusargs = []
    if simulator(block, name) == "verilator":
        plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    block.get_runner(simulator(block, name)).test(
        test_module=module,
        hdl_toplevel=block.TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=test,
        seed=seed,
        plusargs=plusargs,
        build_dir=block.BUILD / name,
        test_dir=test_dir,
        results_xml=str(results),
        extra_env={f"{block.PREFIX}_CONFIG": name, f"{block.PREFIX}_PARAMS": json.dumps(block.CONFIGS[name])},
        log_file=test_dir / "sim.log",
    )


def run_test(block, name, module, test):
    command = [sys.executable, str(Path(block.__file__).resolve()), "--worker", name, module, test]
    return jobs.run_worker(command, block.BUILD / name / test / "results.xml", test, block.TEST_TIMEOUT_S)


def figures(block, name, test):
    """FIGURE lines printed by one test, as (name, value, bound)."""
    log = block.BUILD / name / test / "sim.log"
    found = []
    if log.exists():
        for line in log.read_text(errors="replace").splitlines():
            words = line.split()
            if len(words) == 4 and words[0] == "FIGURE":
                found.append(tuple(words[1:]))
    return found


# =============================================================================
# Results
# =============================================================================

def report(block, rows):
    """Prints the result and figure tables and the counts; returns the exit code."""
    known = load_known(block)
    print()
    print(f"{'Config':8}  {'Test':40}  {'Result':6}  {'Time':>7}")
    print(f"{'-' * 8}  {'-' * 40}  {'-' * 6}  {'-' * 7}")
    for name, test, verdict, elapsed, _ in rows:
        listed = known_reason(known, name, test) is not None
        shown = "KNOWN" if verdict == "FAIL" and listed else verdict
        print(f"{name:8}  {test:40}  {shown:6}  {elapsed:6.1f}s")

    measured = [(name, *figure) for name, test, *_ in rows for figure in figures(block, name, test)]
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


# =============================================================================
# Command line
# =============================================================================

def main(names, description):
    block = Block(names)
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--config", action="append", help="configuration to run")
    parser.add_argument("--test", action="append", help="test name to run")
    parser.add_argument("--module", action="append", help="test module to run")
    parser.add_argument("--no-build", action="store_true", help="reuse the existing builds")
    parser.add_argument("--jobs", type=int, help="builds and tests run at once (default: the job slots)")
    if hasattr(block, "add_options"):
        block.add_options(parser)
    parser.add_argument("--design-list", type=Path, default=block.DESIGN_LIST, help="design file list")
    parser.add_argument("--checker-list", type=Path, default=block.CHECKER_LIST, help="checker file list")
    default_build = block.BUILD.relative_to(block.ROOT)
    parser.add_argument("--build-dir", type=Path, help=f"build folder instead of {default_build}")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--worker", nargs=3, metavar=("CONFIG", "MODULE", "TEST"), help=argparse.SUPPRESS)
    args = parser.parse_args()

    setup_environment(block)
    block.DESIGN_LIST, block.CHECKER_LIST = args.design_list.resolve(), args.checker_list.resolve()
    if hasattr(block, "apply_options"):
        block.apply_options(args)
    variable = f"{block.PREFIX}_BUILD_DIR"
    if args.build_dir:
        block.BUILD = args.build_dir.resolve()
        os.environ[variable] = str(block.BUILD)
    elif os.environ.get(variable):
        block.BUILD = Path(os.environ[variable])
    if args.jobs:
        os.environ["JOBS"] = str(args.jobs)

    # the test modules can add configurations
    discover(block)
    if args.worker:
        worker(block, *args.worker)
        return 0

    unknown = [name for name in args.config or [] if name not in block.CONFIGS]
    if unknown:
        parser.error(f"unknown configuration {', '.join(unknown)}")
    selected = plan(block, args.config, args.test, args.module)
    if args.list:
        for name, entries in selected.items():
            for module, test in entries:
                print(f"{name:8} {module:22} {test}")
        return 0

    rows = jobs.run_plan(selected, partial(build_config, block), partial(run_test, block), args.no_build)
    return report(block, rows)
