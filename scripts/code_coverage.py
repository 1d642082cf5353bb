#!/usr/bin/env python3
# =============================================================================
# code_coverage.py : RTL line, branch and cover-point coverage
# =============================================================================

import argparse
import importlib.util
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]

# This file would shadow the coverage package that the simulator's Python may
# import, because the runner forwards sys.path as PYTHONPATH.
sys.path[:] = [entry for entry in sys.path if Path(entry or ".").resolve() != ROOT / "scripts"]

RTL = ROOT / "rtl"
BUILD = ROOT / "build" / "coverage"
DATA = BUILD / "data"
COVER_DIR = BUILD / "cover"
EXCLUSIONS = ROOT / "dv" / "code_coverage" / "exclusions.txt"
COVER_POINTS = ROOT / "dv" / "code_coverage" / "cover_points.txt"

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# =============================================================================
# Runs
# =============================================================================

# Unit benches, each with every build its runner defines
UNIT_RUNNERS = {
    "wsp": ROOT / "dv" / "unit" / "wsp" / "run_wsp.py",
    "seq": ROOT / "dv" / "unit" / "seq" / "run_seq.py",
    "regs": ROOT / "dv" / "unit" / "regs" / "run_regs.py",
}

# Top-level configurations, each with its whole test list. The fourstate
# configuration runs on Icarus and gives no coverage data.
TOP_CONFIGS = ["default", "two"]

TOP_RUNNER = ROOT / "dv" / "tests" / "run_tests.py"

# =============================================================================
# Scan network node
# =============================================================================

SN_BUILD = ROOT / "build" / "coverage_sn"
SN_EXCLUSIONS = ROOT / "dv" / "code_coverage" / "sn_exclusions.txt"
SN_COVER_POINTS = ROOT / "dv" / "code_coverage" / "sn_cover_points.txt"

SN_UNIT_RUNNERS = {
    "mbist": ROOT / "dv" / "sn" / "unit" / "mbist" / "run_mbist.py",
    "bira": ROOT / "dv" / "sn" / "unit" / "bira" / "run_bira.py",
    "bridge": ROOT / "dv" / "sn" / "unit" / "bridge" / "run_bridge.py",
}

SN_TOP_RUNNER = ROOT / "dv" / "sn" / "tests" / "run_sn_tests.py"

# Unit builds, network configurations and, where a configuration changes
# only the framing and the slices, test modules measured by default. The
# others add no line, branch or cover point to these, and --all runs them.
SN_UNIT_BUILDS = {"mbist": ("saturate",)}
SN_SKIPPED_CONFIGS = ("mem1k", "r0c0", "r0c1", "r0c2", "r1c0", "r1c1", "r2c0")
SN_CONFIG_MODULES = {
    "w8": ("test_sn_packets", "test_sn_scan"),
    "w32": ("test_sn_packets", "test_sn_scan"),
}

# The node's cover points count from this many edges of their clock on. The
# flops start from random values, and the synchronized resets reach them only
# after two edges, so a point could otherwise be hit by power-up state.
SN_ARM_EDGES = 6

# A simulation with coverage runs slower than the regression's.
SN_TIMEOUT_FACTOR = 2


def select_block(block):
    """Point the shared paths at the node's files."""
    global BUILD, DATA, COVER_DIR, EXCLUSIONS, COVER_POINTS
    if block == "sn":
        BUILD = SN_BUILD
        DATA = BUILD / "data"
        COVER_DIR = BUILD / "cover"
        EXCLUSIONS = SN_EXCLUSIONS
        COVER_POINTS = SN_COVER_POINTS


def load_module(path):
    spec = importlib.util.spec_from_file_location(f"coverage_{path.stem}", path)
    module = importlib.util.module_from_spec(spec)
    sys.path.insert(0, str(path.parent))
    spec.loader.exec_module(module)
    return module


def relocate(path):
    """Map a folder under build/ to the same folder under build/coverage/."""
    path = Path(path).resolve()
    build = ROOT / "build"
    if path.is_relative_to(BUILD) or not path.is_relative_to(build):
        return path
    return BUILD / path.relative_to(build)


class CoverageRunner:
    """Verilator runner that builds with coverage and keeps each run's data."""

    def __init__(self, label, cover_files, data_name=None):
        from cocotb_tools.runner import get_runner

        self.runner = get_runner("verilator")
        self.label = label
        self.cover_files = cover_files
        self.data_name = data_name
        self.runs = 0

    def build(self, **kwargs):
        build_dir = relocate(kwargs["build_dir"])
        build_dir.mkdir(parents=True, exist_ok=True)
        sources = [Path(source) for source in kwargs["sources"]]
        modules = {source.stem for source in sources}
        extra = [path for module, path in self.cover_files.items() if module in modules]
        kwargs["sources"] = sources + extra
        kwargs["build_args"] = list(kwargs.get("build_args", [])) + COVERAGE_ARGS
        kwargs["build_dir"] = build_dir
        kwargs["always"] = True
        kwargs["log_file"] = build_dir / "build.log"
        return self.runner.build(**kwargs)

    def test(self, **kwargs):
        build_dir = relocate(kwargs["build_dir"])
        test_dir = kwargs.get("test_dir")
        test_dir = relocate(test_dir) if test_dir else build_dir
        if not test_dir.is_relative_to(BUILD):
            test_dir = build_dir
        kwargs["build_dir"] = build_dir
        kwargs["test_dir"] = test_dir
        if kwargs.get("results_xml"):
            kwargs["results_xml"] = str(relocate(kwargs["results_xml"]))
        name = self.data_name or kwargs.get("testcase") or f"run{self.runs}"
        if isinstance(name, (list, tuple)):
            name = "_".join(name)
        self.runs += 1
        data_file = DATA / f"{self.label}__{name}.dat"
        if data_file.exists():
            data_file.unlink()
        kwargs["plusargs"] = list(kwargs.get("plusargs", [])) + [f"+verilator+coverage+file+{data_file}"]
        kwargs.setdefault("log_file", test_dir / "sim.log")
        result = self.runner.test(**kwargs)
        if not data_file.is_file():
            raise RuntimeError(f"{self.label}/{name}: simulation wrote no coverage data")
        return result


def run_units(cover_files, failures):
    for unit, path in UNIT_RUNNERS.items():
        module = load_module(path)
        builds = getattr(module, "BUILDS", None) or getattr(module, "CONFIGS")
        for name in builds:
            label = f"unit_{unit}_{name}"
            module.get_runner = lambda simulator, label=label: CoverageRunner(label, cover_files)
            started = time.monotonic()
            try:
                if unit == "wsp":
                    tests, failed = module.run(name)
                else:
                    tests, failed = module.run(name, builds[name])
            except Exception as error:
                failures.append(f"{label}: {first_line(error)}")
                print(f"ERROR {label}: {first_line(error)}", flush=True)
                continue
            verdict = "PASS" if failed == 0 and tests > 0 else "FAIL"
            if verdict != "PASS":
                failures.append(f"{label}: {failed} of {tests} tests failed")
            print(f"{verdict:5} {label} ({tests} tests, {time.monotonic() - started:.0f} s)", flush=True)


def run_top(configs, selected, cover_files, jobs, failures):
    module = load_module(TOP_RUNNER)
    module.BUILD = BUILD / "top"
    os.environ["PYTHONPATH"] = os.pathsep.join([str(TOP_RUNNER.parent), os.environ.get("PYTHONPATH", "")])
    for name in configs:
        if module.SIMULATORS.get(name, "verilator") != "verilator":
            failures.append(f"top_{name}: not a Verilator configuration")
            continue
        tests = list(module.TESTS[name])
        if selected:
            tests = [test for test in tests if test in selected]
        started = time.monotonic()
        (module.BUILD / name).mkdir(parents=True, exist_ok=True)
        try:
            module.build(CoverageRunner(f"top_{name}", cover_files), name)
        except Exception as error:
            failures.append(f"top_{name}: build failed: {first_line(error)}")
            print(f"ERROR top_{name}: build failed", flush=True)
            continue
        print(f"built top_{name} in {time.monotonic() - started:.0f} s", flush=True)

        def one(test, name=name):
            runner = CoverageRunner(f"top_{name}", cover_files)
            return test, module.run_test(runner, name, test)

        with ThreadPoolExecutor(max_workers=jobs) as pool:
            for test, (verdict, elapsed, message) in pool.map(one, tests):
                print(f"{verdict:5} top_{name} {test} ({elapsed:.1f} s)", flush=True)
                if verdict != "PASS":
                    failures.append(f"top_{name}/{test}: {verdict} {first_line(message)}")
                elif not (DATA / f"top_{name}__{test}.dat").is_file():
                    failures.append(f"top_{name}/{test}: no coverage data")


def run_sn_units(cover_files, every, failures):
    for unit, path in SN_UNIT_RUNNERS.items():
        module = load_module(path)
        for name, build in module.BUILDS.items():
            if not every and name not in SN_UNIT_BUILDS.get(unit, ()):
                continue
            label = f"unit_{unit}_{name}"
            # one simulation per build, named by the build
            module.get_runner = lambda simulator, label=label: CoverageRunner(label, cover_files, "all")
            started = time.monotonic()
            try:
                tests, failed = module.run(name, *build)
            except Exception as error:
                failures.append(f"{label}: {first_line(error)}")
                print(f"ERROR {label}: {first_line(error)}", flush=True)
                continue
            verdict = "PASS" if failed == 0 and tests > 0 else "FAIL"
            if verdict != "PASS":
                failures.append(f"{label}: {failed} of {tests} tests failed")
            print(f"{verdict:5} {label} ({tests} tests, {time.monotonic() - started:.0f} s)", flush=True)


def load_sn_runner():
    module = load_module(SN_TOP_RUNNER)
    module.BUILD = BUILD / "top"
    return module


def sn_configs(every):
    """The network runner's configurations, with those of the test modules."""
    module = load_sn_runner()
    module.discover()
    return [name for name in module.CONFIGS if every or name not in SN_SKIPPED_CONFIGS]


def sn_worker(name, test_module, test):
    """Runs one network test with coverage, in a process of its own."""
    module = load_sn_runner()
    module.discover()
    module.get_runner = lambda: CoverageRunner(f"top_{name}", {})
    module.worker(name, test_module, test)


def run_sn_test(module, name, test_module, test):
    """One network test in a worker process; returns verdict, time and message."""
    test_dir = module.BUILD / name / test
    results = test_dir / "results.xml"
    started = time.monotonic()
    command = [sys.executable, str(Path(__file__).resolve()), "sn", "--sn-worker", name, test_module, test]
    process = subprocess.Popen(command, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True,
                               start_new_session=True)
    timeout = module.TEST_TIMEOUT_S * SN_TIMEOUT_FACTOR
    try:
        _, stderr = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "ERROR", time.monotonic() - started, f"timed out after {timeout} s"
    elapsed = time.monotonic() - started
    if not results.exists():
        tail = (stderr or "").strip().splitlines()[-1:] or ["no results file"]
        return "ERROR", elapsed, f"no results: {tail[0]}"
    verdict, message = "ERROR", "test not found in results"
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        if case.get("name", "").endswith(test):
            problem = case.find("failure")
            if problem is None:
                problem = case.find("error")
            if problem is None:
                verdict, message = "PASS", ""
            else:
                verdict, message = "FAIL", (problem.get("message") or problem.text or "").strip()
    if verdict == "PASS" and process.returncode != 0:
        verdict, message = "ERROR", first_line(stderr) or f"worker exit code {process.returncode}"
    return verdict, elapsed, message


def run_sn_top(configs, selected, cover_files, jobs, every, failures):
    module = load_sn_runner()
    tests = module.discover()
    known = module.load_known()
    paths = [SN_TOP_RUNNER.parent, SN_TOP_RUNNER.parents[1] / "model", ROOT / "dv" / "model"]
    os.environ["PYTHONPATH"] = os.pathsep.join([str(path) for path in paths] + [os.environ.get("PYTHONPATH", "")])
    os.environ.setdefault("TMPDIR", "/tmp")
    memory_model = SN_TOP_RUNNER.parents[1] / "tb" / "mlb_sn_tb_mem.sv"
    for name in configs:
        if name not in module.CONFIGS:
            failures.append(f"top_{name}: no such network configuration")
            continue
        modules = None if every else SN_CONFIG_MODULES.get(name)
        entries = [(test_module, test) for test_module, test, names in tests
                   if name in names and (not selected or test in selected)
                   and (modules is None or test_module in modules)]
        if not entries:
            continue
        started = time.monotonic()
        (module.BUILD / name).mkdir(parents=True, exist_ok=True)
        module.get_runner = lambda name=name: CoverageRunner(f"top_{name}", cover_files)
        try:
            module.build(name, memory_model, RTL / "mlb_sn.f", RTL / "mlb_sn_sva.f")
        except Exception as error:
            failures.append(f"top_{name}: build failed: {first_line(error)}")
            print(f"ERROR top_{name}: build failed", flush=True)
            continue
        print(f"built top_{name} in {time.monotonic() - started:.0f} s", flush=True)

        def one(entry, name=name):
            return entry[1], run_sn_test(module, name, *entry)

        with ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
            for test, (verdict, elapsed, message) in pool.map(one, entries):
                reason = module.known_reason(known, name, test)
                shown = "KNOWN" if verdict == "FAIL" and reason is not None else verdict
                print(f"{shown:5} top_{name} {test} ({elapsed:.1f} s)", flush=True)
                if shown == "KNOWN":
                    print(f"      known failure: {reason}", flush=True)
                elif verdict != "PASS":
                    failures.append(f"top_{name}/{test}: {verdict} {first_line(message)}")
                elif reason is not None:
                    failures.append(f"top_{name}/{test}: listed as a known failure but passes")
                if verdict in ("PASS", "FAIL") and not (DATA / f"top_{name}__{test}.dat").is_file():
                    failures.append(f"top_{name}/{test}: no coverage data")


def first_line(text):
    lines = str(text).strip().splitlines()
    return lines[0][:200] if lines else ""


# =============================================================================
# Cover points
# =============================================================================

def read_cover_points():
    """Rows of name, module, clock, expression."""
    points = []
    for number, line in enumerate(COVER_POINTS.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 3)
        if len(fields) != 4 or not re.fullmatch(r"[a-z][a-z0-9_]*", fields[0]):
            raise SystemExit(f"{COVER_POINTS.name}:{number}: cannot parse '{line.strip()}'")
        points.append(tuple(fields))
    names = [point[0] for point in points]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        raise SystemExit(f"{COVER_POINTS.name}: duplicate names {', '.join(duplicates)}")
    if not points:
        raise SystemExit(f"{COVER_POINTS.name}: no cover points")
    return points


def write_cover_modules(points, arm_edges=0):
    """One bound module per target, holding a labelled cover property per point."""
    COVER_DIR.mkdir(parents=True, exist_ok=True)
    by_module = defaultdict(list)
    for name, module, clock, expression in points:
        by_module[module].append((name, clock, expression))
    files = {}
    for module, rows in by_module.items():
        if not (RTL / f"{module}.sv").is_file():
            raise SystemExit(f"{COVER_POINTS.name}: no RTL module {module}")
        clocks = sorted({clock for _, clock, _ in rows})
        checker = f"{module}_cover"
        lines = [f"module {checker} ("]
        lines += [f"    input logic {clock}," for clock in clocks]
        lines += [f"    input logic [{len(rows) - 1}:0] hit", ");"]
        guards = {clock: "" for clock in clocks}
        for clock in clocks if arm_edges else []:
            lines += [f"  logic [3:0] edges_{clock} = 4'd0;",
                      f"  always @(posedge {clock}) if (edges_{clock} != 4'd{arm_edges}) "
                      f"edges_{clock} <= edges_{clock} + 4'd1;"]
            guards[clock] = f"edges_{clock} == 4'd{arm_edges} && "
        for index, (name, clock, _) in enumerate(rows):
            lines.append(f"  {name}: cover property (@(posedge {clock}) {guards[clock]}hit[{index}]);")
        lines += ["endmodule", "", f"bind {module} {checker} u_{checker} ("]
        lines += [f"    .{clock}({clock})," for clock in clocks]
        terms = ",\n      ".join(f"({expression})" for _, _, expression in reversed(rows))
        lines += [f"    .hit({{\n      {terms}\n    }})", ");", ""]
        path = COVER_DIR / f"{checker}.sv"
        path.write_text("\n".join(lines))
        files[module] = path
    return files


# =============================================================================
# Coverage data
# =============================================================================

KEY_PATTERN = re.compile(r"\x01([^\x02]+)\x02([^\x01]*)")


def parse_data(path):
    """Yield the key fields and count of every point in a coverage.dat file."""
    with open(path, encoding="utf-8", errors="surrogateescape") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#"):
                continue
            body, _, count = line.rstrip("\n").rpartition("' ")
            if not body.startswith("C '") or not count.isdigit():
                raise SystemExit(f"{path}:{number}: cannot parse coverage record")
            fields = dict(KEY_PATTERN.findall(body[3:]))
            yield fields, int(count)


def expand_lines(text, first):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


def collect(files):
    """Merge every run: points keyed by file, line, column and kind, over all instances."""
    points = {}
    user = defaultdict(int)
    for path in files:
        seen = 0
        for fields, count in parse_data(path):
            seen += 1
            page = fields.get("page", "")
            if page.startswith("v_user/"):
                user[fields.get("o", "")] += count
                continue
            kind = page.split("/", 1)[0]
            if kind not in ("v_line", "v_branch"):
                continue
            source = Path(fields["f"]).resolve()
            if source.parent != RTL:
                continue
            line = int(fields["l"])
            key = (source.name, line, int(fields.get("n", 0)), kind, fields.get("o", ""))
            entry = points.setdefault(key, [0, expand_lines(fields.get("S", ""), line)])
            entry[0] += count
        if seen == 0:
            raise SystemExit(f"{path}: no coverage points")
    return points, user


def read_exclusions():
    exclusions = {}
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(rtl/[\w.]+\.sv):(\d+)\s+(\S.*)", text)
        if not match:
            raise SystemExit(f"{EXCLUSIONS.name}:{number}: expected 'rtl/file.sv:line  reason'")
        exclusions[(Path(match[1]).name, int(match[2]))] = match[3]
    return exclusions


# =============================================================================
# Report
# =============================================================================

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(points, exclusions):
    """Print figures per file and the misses; return the total line and branch figures."""
    problems = []
    excluded_hit = []
    matched = set()
    line_hits = defaultdict(lambda: defaultdict(int))
    branch = defaultdict(lambda: [0, 0])
    missed_branches = defaultdict(list)

    for (name, line, column, kind, comment), (count, lines) in sorted(points.items()):
        if (name, line) in exclusions:
            matched.add((name, line))
            if count:
                excluded_hit.append(f"{name}:{line} {comment}")
            continue
        for number in lines:
            if (name, number) not in exclusions:
                line_hits[name][number] += count
        if kind == "v_branch" or comment == "case":
            branch[name][1] += 1
            if count:
                branch[name][0] += 1
            else:
                missed_branches[name].append(f"{line}:{comment}")

    for key in sorted(set(exclusions) - matched):
        problems.append(f"exclusion rtl/{key[0]}:{key[1]} matches no coverage point")

    print()
    print(f"{'File':22}  {'Lines':>11}  {'Line %':>7}  {'Branches':>11}  {'Branch %':>8}")
    print(f"{'-' * 22}  {'-' * 11}  {'-' * 7}  {'-' * 11}  {'-' * 8}")
    totals = [0, 0, 0, 0]
    for name in sorted(set(line_hits) | set(branch)):
        lines = line_hits[name]
        line_hit = sum(1 for count in lines.values() if count)
        branch_hit, branch_total = branch[name]
        totals = [totals[0] + line_hit, totals[1] + len(lines), totals[2] + branch_hit, totals[3] + branch_total]
        print(f"{name:22}  {line_hit:5}/{len(lines):<5}  {percent(line_hit, len(lines)):6.1f}%  "
              f"{branch_hit:5}/{branch_total:<5}  {percent(branch_hit, branch_total):7.1f}%")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'Total':22}  {totals[0]:5}/{totals[1]:<5}  {line_total:6.1f}%  "
          f"{totals[2]:5}/{totals[3]:<5}  {branch_total:7.1f}%")
    if totals[1] == 0 or totals[3] == 0:
        problems.append("no RTL line or branch points were measured")

    print("\nUncovered lines")
    for name in sorted(line_hits):
        missed = sorted(number for number, count in line_hits[name].items() if not count)
        if missed:
            print(f"  rtl/{name}: {compress(missed)}")
    print("\nUncovered branches (line:kind)")
    for name in sorted(missed_branches):
        print(f"  rtl/{name}: {' '.join(missed_branches[name])}")

    print(f"\nExclusions: {len(exclusions)}")
    for (name, line), reason in sorted(exclusions.items()):
        text = (RTL / name).read_text().splitlines()[line - 1].strip() if (RTL / name).is_file() else "?"
        print(f"  rtl/{name}:{line}  {text}")
    for point in excluded_hit:
        problems.append(f"excluded point was hit, rtl/{point}")
    return line_total, branch_total, problems


def compress(numbers):
    ranges = []
    for number in numbers:
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ", ".join(f"{low}" if low == high else f"{low}-{high}" for low, high in ranges)


def report_cover_points(points, user):
    name_width = max([34] + [len(point[0]) for point in points])
    module_width = max([14] + [len(point[1]) for point in points])
    print(f"\n{'Cover point':{name_width}}  {'Module':{module_width}}  {'Hits':>8}")
    print(f"{'-' * name_width}  {'-' * module_width}  {'-' * 8}")
    missed = []
    for name, module, _, _ in points:
        if name not in user:
            missed.append(f"cover point {name} was not built into any run")
            print(f"{name:{name_width}}  {module:{module_width}}  {'absent':>8}")
            continue
        print(f"{name:{name_width}}  {module:{module_width}}  {user[name]:8}")
        if user[name] == 0:
            missed.append(f"cover point {name} was not hit")
    return missed


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Measure RTL coverage over the unit and top-level tests")
    parser.add_argument("block", nargs="?", choices=("lbist", "sn"), default="lbist",
                        help="lbist (default) or sn, the scan network node")
    parser.add_argument("--config", action="append", help="top-level configuration (default: the coverage set)")
    parser.add_argument("--test", action="append", help="top-level test to run (default: all)")
    parser.add_argument("--no-units", action="store_true", help="skip the unit benches")
    parser.add_argument("--report-only", action="store_true", help="reuse the data of the last run")
    parser.add_argument("--jobs", type=int, default=2, help="top-level tests run at once")
    parser.add_argument("--all", action="store_true", help="sn: every unit build, network configuration and test")
    parser.add_argument("--sn-worker", nargs=3, metavar=("CONFIG", "MODULE", "TEST"), help=argparse.SUPPRESS)
    args = parser.parse_args()

    select_block(args.block)
    if args.sn_worker:
        sn_worker(*args.sn_worker)
        return 0

    started = time.monotonic()
    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            print(f"FAIL: {tool} not found on PATH")
            return 1
    os.environ["PATH"] = os.pathsep.join([str(Path(sys.executable).parent), os.environ["PATH"]])

    points_list = read_cover_points()
    exclusions = read_exclusions()
    failures = []

    if not args.report_only:
        if DATA.exists():
            shutil.rmtree(DATA)
        DATA.mkdir(parents=True)
        if args.block == "sn":
            cover_files = write_cover_modules(points_list, SN_ARM_EDGES)
            if not args.no_units:
                run_sn_units(cover_files, args.all, failures)
            configs = args.config or sn_configs(args.all)
            run_sn_top(configs, args.test, cover_files, args.jobs, args.all, failures)
        else:
            cover_files = write_cover_modules(points_list)
            if not args.no_units:
                run_units(cover_files, failures)
            run_top(args.config or TOP_CONFIGS, args.test, cover_files, args.jobs, failures)

    files = sorted(DATA.glob("*.dat")) if DATA.is_dir() else []
    if not files:
        print("FAIL: no coverage data")
        return 1

    merged = BUILD / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in files], check=True,
                   stdout=subprocess.DEVNULL)
    annotate = BUILD / "annotated"
    if annotate.exists():
        shutil.rmtree(annotate)
    subprocess.run(["verilator_coverage", "--annotate", str(annotate), "--annotate-min", "1", str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    points, user = collect([merged])
    line_total, branch_total, problems = report(points, exclusions)
    problems += report_cover_points(points_list, user)

    if line_total < LINE_TARGET:
        problems.append(f"line coverage {line_total:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_total < BRANCH_TARGET:
        problems.append(f"branch coverage {branch_total:.1f}% is below {BRANCH_TARGET:.0f}%")

    print(f"\n{len(files)} runs merged in {time.monotonic() - started:.0f} s, annotated sources in {annotate}")
    for problem in failures + problems:
        print(f"FAIL: {problem}")
    if failures or problems:
        return 1
    print(f"PASS: line {line_total:.1f}%, branch {branch_total:.1f}%, {len(points_list)} cover points hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
