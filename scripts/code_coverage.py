#!/usr/bin/env python3
# =============================================================================
# code_coverage.py : RTL line, branch and cover-point coverage
# =============================================================================

import argparse
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]

# This file would shadow the coverage package that the simulator's Python may
# import, because the runner forwards sys.path as PYTHONPATH.
sys.path[:] = [entry for entry in sys.path if Path(entry or ".").resolve() != ROOT / "scripts"]

RTL = ROOT / "rtl"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


def script_module(name):
    spec = importlib.util.spec_from_file_location(name, ROOT / "scripts" / f"{name}.py")
    module = sys.modules[name] = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


block = script_module("block")
jobs = script_module("jobs")


def select_block(name):
    """Paths of the block's data file; returns its [coverage] table."""
    global BUILD, DATA, COVER_DIR, EXCLUSIONS, COVER_POINTS
    data = block.get(block.load(name), "coverage")
    BUILD = ROOT / data["work"]
    DATA = BUILD / "data"
    COVER_DIR = BUILD / "cover"
    EXCLUSIONS = ROOT / data["exclusions"]
    COVER_POINTS = ROOT / data["cover_points"]
    return data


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

    def __init__(self, label=None, data_name=None):
        from cocotb_tools.runner import get_runner

        self.runner = get_runner("verilator")
        self.label = label
        self.data_name = data_name
        self.runs = 0

    def build(self, **kwargs):
        build_dir = relocate(kwargs["build_dir"])
        build_dir.mkdir(parents=True, exist_ok=True)
        sources = [Path(source) for source in kwargs["sources"]]
        modules = {source.stem for source in sources}
        kwargs["sources"] = sources + [path for path in sorted(COVER_DIR.glob("*_cover.sv"))
                                       if path.stem.removesuffix("_cover") in modules]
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
        name = self.data_name or f"run{self.runs}"
        self.runs += 1
        data_file = DATA / f"{self.label}__{name}.dat"
        data_file.unlink(missing_ok=True)
        kwargs["plusargs"] = list(kwargs.get("plusargs", [])) + [f"+verilator+coverage+file+{data_file}"]
        kwargs.setdefault("log_file", test_dir / "sim.log")
        result = self.runner.test(**kwargs)
        if not data_file.is_file():
            raise RuntimeError(f"{self.label}/{name}: simulation wrote no coverage data")
        return result


# =============================================================================
# Unit benches
# =============================================================================
# Each measured configuration runs in a process of its own, which prints its
# counts as its last line.

def unit_runs(data, every):
    runs = []
    for entry in data.get("units", []):
        module = load_module(ROOT / entry["runner"])
        names = list(getattr(module, "BUILDS", None) or module.CONFIGS)
        chosen = names if every or "configs" not in entry else entry["configs"]
        unknown = sorted(set(chosen) - set(names))
        if unknown:
            raise SystemExit(f"{entry['runner']} has no configuration {', '.join(unknown)}")
        runs += [(entry["runner"], name) for name in chosen]
    return runs


def unit_worker(runner, name):
    module = load_module(ROOT / runner)
    label = f"unit_{Path(runner).parent.name}_{name}"
    module.get_runner = lambda simulator="verilator": CoverageRunner(label)
    tests, failed = module.run_config(name)
    print(f"{name}: {tests} tests, {failed} failed")


def run_unit(block_name, run, failures):
    runner, name = run
    label = f"unit_{Path(runner).parent.name}_{name}"
    log = BUILD / "logs" / f"{label}.log"
    started = time.monotonic()
    code = jobs.run_logged([sys.executable, str(Path(__file__).resolve()), block_name, "--unit-worker", runner,
                            name], log, 3600)
    found = re.findall(rf"^{re.escape(name)}: (\d+) tests, (\d+) failed$", log.read_text(errors="replace"), re.M)
    tests, failed = map(int, found[-1]) if found else (0, 0)
    if code != 0 or not tests or failed:
        state = "timed out" if code is None else f"exit code {code}, {failed} of {tests} tests failed"
        failures.append(f"{label}: {state}, see {log}")
    verdict = "PASS" if code == 0 and tests and not failed else "FAIL"
    print(f"{verdict:5} {label} ({tests} tests, {time.monotonic() - started:.0f} s)", flush=True)


# =============================================================================
# Top-level tests
# =============================================================================

def load_top(data):
    module = load_module(ROOT / data["top"])
    module.BUILD = BUILD / "top"
    module.setup_environment()
    return module


def top_plan(module, data, configs, tests, every, failures):
    """(module, test) entries of every measured configuration."""
    plan = module.plan(None, tests, None)
    chosen = configs or data.get("configs")
    if chosen:
        for name in chosen:
            if name not in plan:
                failures.append(f"top_{name}: no such configuration or no test in it")
            elif module.simulator(name) != "verilator":
                failures.append(f"top_{name}: not a Verilator configuration")
        plan = {name: plan[name] for name in chosen if name in plan and module.simulator(name) == "verilator"}
    else:
        skipped = [] if every else data.get("skip_configs", [])
        plan = {name: entries for name, entries in plan.items()
                if module.simulator(name) == "verilator" and name not in skipped}
    if not every:
        for name, modules in data.get("modules", {}).items():
            if name in plan:
                plan[name] = [entry for entry in plan[name] if entry[0] in modules]
    return {name: entries for name, entries in plan.items() if entries}


def top_worker(data, name, test_module, test):
    module = load_top(data)
    module.plan()
    module.get_runner = lambda simulator="verilator": CoverageRunner(f"top_{name}", test)
    module.worker(name, test_module, test)


def run_top(block_name, data, plan, failures):
    module = load_top(data)
    module.get_runner = lambda simulator="verilator": CoverageRunner()
    timeout = module.TEST_TIMEOUT_S * data.get("timeout_factor", 1)

    def run_test(name, test_module, test):
        command = [sys.executable, str(Path(__file__).resolve()), block_name, "--top-worker", name, test_module,
                   test]
        return jobs.run_worker(command, module.BUILD / name / test / "results.xml", test, timeout)

    for name, test, verdict, elapsed, message in jobs.run_plan(plan, module.build_config, run_test):
        reason = module.known_issue(name, test)
        if verdict == "FAIL" and reason is not None:
            print(f"      known issue top_{name}/{test}: {reason}", flush=True)
        elif verdict != "PASS":
            failures.append(f"top_{name}/{test}: {verdict} {first_line(message)}")
        elif reason is not None:
            failures.append(f"top_{name}/{test}: listed as a known issue but passes")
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
    shutil.rmtree(COVER_DIR, ignore_errors=True)
    COVER_DIR.mkdir(parents=True)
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
    parser.add_argument("block", choices=block.names(), help="block, named by its data file")
    parser.add_argument("--config", action="append", help="top-level configuration (default: the coverage set)")
    parser.add_argument("--test", action="append", help="top-level test to run (default: all)")
    parser.add_argument("--no-units", action="store_true", help="skip the unit benches")
    parser.add_argument("--report-only", action="store_true", help="reuse the data of the last run")
    parser.add_argument("--jobs", type=int, help="runs at once (default: the job slots)")
    parser.add_argument("--all", action="store_true", help="every unit configuration, top configuration and test")
    parser.add_argument("--unit-worker", nargs=2, metavar=("RUNNER", "CONFIG"), help=argparse.SUPPRESS)
    parser.add_argument("--top-worker", nargs=3, metavar=("CONFIG", "MODULE", "TEST"), help=argparse.SUPPRESS)
    args = parser.parse_args()

    data = select_block(args.block)
    if args.jobs:
        os.environ["JOBS"] = str(args.jobs)
    if args.unit_worker:
        unit_worker(*args.unit_worker)
        return 0
    if args.top_worker:
        top_worker(data, *args.top_worker)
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

    # unit and top-level runs share the job slots
    if not args.report_only:
        shutil.rmtree(DATA, ignore_errors=True)
        DATA.mkdir(parents=True)
        write_cover_modules(points_list, data.get("arm_edges", 0))
        units = [] if args.no_units else unit_runs(data, args.all)
        module = load_top(data)
        plan = top_plan(module, data, args.config, args.test, args.all, failures)
        with ThreadPoolExecutor(max_workers=2) as pool:
            unit_future = pool.submit(jobs.pool_map, lambda run: run_unit(args.block, run, failures), units)
            top_future = pool.submit(run_top, args.block, data, plan, failures)
            unit_future.result()
            top_future.result()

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
