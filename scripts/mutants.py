#!/usr/bin/env python3
# =============================================================================
# mutants.py : draws and runs the planted RTL faults
# =============================================================================

import argparse
import difflib
import os
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]

COPIED = ("rtl", "dv", "scripts", "sw")
TIMEOUT_SECONDS = 600
EQUIV_TIMEOUT_SECONDS = 1800

COLUMNS = ("id", "unit", "file", "line", "class", "operator", "old", "new", "runner", "build", "test", "state")
TABLE_NOTE = ("# Deliberate test bugs. Each row is planted only in a copy under {work}, "
              "never in the product RTL.")

sys.path.insert(0, str(ROOT / "scripts"))
import block  # noqa: E402
import jobs  # noqa: E402

# =============================================================================
# Block tables
# =============================================================================
# A logic line is control when it is a branch condition or a case selector,
# holds a ?: select, or assigns anything outside the data signals of its file
# (FSM state, counters, flags, enables, strobes, handshakes). It is data when
# it assigns one of the value-carrying signals listed in the block's data file.

def select_block(name):
    global TABLE, WORK, UNITS, DEFAULT_BENCH, DATA_SIGNALS
    data = block.get(block.load(name), "mutants")
    TABLE = ROOT / data["table"]
    WORK = ROOT / data["work"]
    UNITS = {unit: tuple(entry["files"]) for unit, entry in data["units"].items()}
    DEFAULT_BENCH = {unit: (entry["runner"], entry["config"]) for unit, entry in data["units"].items()}
    DATA_SIGNALS = {path: set(names) for path, names in data["data_signals"].items()}


SKIPPED_START = re.compile(
    r"^(module|endmodule|import|parameter|localparam|typedef|input|output|inout|logic|wire|reg|bit|int|"
    r"genvar|always_ff|always_comb|always_latch|begin|endcase|endgenerate|end\b(?!\s+else\s+if)|for\s*\(|"
    r"\$error|\.|\)|\}|`)")
DECLARATION = re.compile(r"^\w+\s+\w+\s*;$")
INSTANCE = re.compile(r"^mlb_\w+\s+(#\s*\(.*)?(u_\w+)?\s*\(?$|^mlb_\w+\s+u_\w+\s*\($")
CONDITION = re.compile(r"^((end\s+)?else\s+)?if\s*\(|^(unique\s+)?case\s*\(")
GENERATE = re.compile(r"begin\s*:\s*g_\w+\s*$")
LABEL = re.compile(r"^(\w+|default)\s*:\s+(?=\S)")
TARGET = re.compile(r"^(?:assign\s+)?([\w.]+)(?:\[[^\]]*\])*\s*(?:<=|\|=|\^=|&=|=)(?!=)")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def logic_lines(path):
    """Yields (line number, text, class) for every logic line of a file."""
    lines = (ROOT / path).read_text().splitlines()
    data = DATA_SIGNALS.get(path, set())
    in_comment = False
    skip_until = None
    statement = None
    depth = 0

    for number, raw in enumerate(lines, start=1):
        text = strip_comment(raw).strip()

        if in_comment:
            if "*/" in text:
                in_comment = False
            continue
        if text.startswith("/*"):
            in_comment = "*/" not in text
            continue
        if not text:
            continue

        # module header, instances, typedefs and multi-line declarations
        if skip_until is not None:
            if skip_until(text):
                skip_until = None
            continue
        if text.startswith("module"):
            skip_until = lambda t: t == ");"
            continue
        if INSTANCE.match(text):
            skip_until = lambda t: t == ");"
            continue
        if text.startswith("typedef"):
            if not (text.endswith(";") and text.count("{") == text.count("}")):
                skip_until = lambda t: t.startswith("}") and t.endswith(";")
            continue
        if text.startswith(("localparam", "parameter", "logic", "wire")) and not text.endswith(";"):
            skip_until = lambda t: t.endswith(";")
            continue

        # continuation of a condition or an assignment
        if statement is not None:
            kind, target = statement
            if kind == "condition":
                depth += text.count("(") - text.count(")")
                if depth <= 0:
                    statement = None
                yield number, raw, "control"
            else:
                if text.endswith(";"):
                    statement = None
                if "unused_" in target:
                    continue
                yield number, raw, classify(text, target, data)
            continue

        if GENERATE.search(text) or text.startswith(("end else begin", "default: begin")):
            continue
        if SKIPPED_START.match(text) or DECLARATION.match(text):
            continue

        body = LABEL.sub("", text, count=1) if not CONDITION.match(text) else text
        if body.endswith("begin") and LABEL.match(text) and not CONDITION.match(body):
            continue

        if CONDITION.match(body):
            depth = body.count("(") - body.count(")")
            if depth > 0:
                statement = ("condition", "")
            yield number, raw, "control"
            continue

        match = TARGET.match(body)
        if not match:
            continue
        target = match.group(1)
        if not body.endswith(";"):
            statement = ("assign", target)
        if "unused_" in target:
            continue
        yield number, raw, classify(body, target, data)


def classify(text, target, data):
    if "?" in text:
        return "control"
    return "data" if target in data else "control"


# =============================================================================
# Operators
# =============================================================================
# Each operator returns every one-line rewrite it can make of the code part
# of a line. The order of this list is fixed.

def swap_token(pattern, replacement):
    def apply(code):
        return [code[:m.start()] + replacement(m.group(0)) + code[m.end():] for m in re.finditer(pattern, code)]
    return apply


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return []
    start = match.end() - 1
    level = 0
    for index in range(start, len(code)):
        level += {"(": 1, ")": -1}.get(code[index], 0)
        if level == 0:
            return [code[:start + 1] + "!(" + code[start + 1:index] + ")" + code[index:]]
    return []


def drop_negation(code):
    return [code[:m.start()] + code[m.start() + 1:] for m in re.finditer(r"(?<![!=<>])[!~](?=[\w(])", code)]


def drop_term(code):
    """Removes the right operand of a binary AND or OR when it is a plain term."""
    term = r"[!~]?[\w.']+(?:\[[^\]]*\])*"
    results = []
    for m in re.finditer(r"\s(\|\||&&|\||&)\s(" + term + r")(?=\s*(?:[);?]|&&|\|\||[|&]|$))", code):
        results.append(code[:m.start()] + code[m.end():])
    return results


def swap_arms(code):
    arm = r"[\w.']+(?:\[[^\]]*\])*"
    results = []
    # an arm followed by an argument list or an index is not swapped alone
    for m in re.finditer(r"\?\s*(" + arm + r")\s*:\s*(" + arm + r")(?![\w.'\[])(?!\s*\()", code):
        first, second = m.group(1), m.group(2)
        results.append(code[:m.start()] + f"? {second} : {first}" + code[m.end():])
    return results


OPERATORS = (
    ("invert_condition", invert_condition),
    ("drop_negation", drop_negation),
    ("and_or_logical", swap_token(r"&&|\|\|", lambda t: "||" if t == "&&" else "&&")),
    ("and_or_bitwise", swap_token(r"(?<=\s)[&|](?=\s)", lambda t: "|" if t == "&" else "&")),
    ("eq_ne", swap_token(r"==|!=", lambda t: "!=" if t == "==" else "==")),
    ("lt_le", swap_token(r"(?<=\s)(>=|>|<)(?=\s)", lambda t: {">=": ">", ">": ">=", "<": "<="}[t])),
    ("const_bit", swap_token(r"1'b[01]", lambda t: "1'b1" if t == "1'b0" else "1'b0")),
    ("const_fill", swap_token(r"(?<![\w'])'[01](?![\w])", lambda t: "'1" if t == "'0" else "'0")),
    ("xor_to_or", swap_token(r"(?<=\s)\^(?=\s)", lambda t: "|")),
    ("off_by_one", swap_token(r"[+-] 1'b1", lambda t: t[0] + " 2'd2")),
    ("drop_term", drop_term),
    ("swap_arms", swap_arms),
)


def mutations(raw):
    """Maps operator name to the rewritten lines it can make of one line."""
    indent = raw[:len(raw) - len(raw.lstrip())]
    code = raw.strip()
    comment = ""
    if "//" in code:
        code, comment = code.split("//", 1)
        code = code.rstrip()
        comment = "  //" + comment
    # the leading space lets a continuation line's first operator match
    code = " " + code
    found = {}
    for name, operator in OPERATORS:
        rewrites = [r.strip() for r in operator(code) if r != code]
        if rewrites:
            found[name] = [indent + r + comment for r in rewrites]
    return found


# =============================================================================
# Table
# =============================================================================

def read_table():
    rows = []
    if not TABLE.exists():
        return rows
    for text in TABLE.read_text().splitlines():
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{TABLE}: row has {len(fields)} fields, expected {len(COLUMNS)}: {text}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def append_rows(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    if not TABLE.exists():
        note = TABLE_NOTE.format(work=WORK.relative_to(ROOT))
        TABLE.write_text(note + "\n" + "\t".join(COLUMNS) + "\n")
    with TABLE.open("a") as handle:
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


# =============================================================================
# Draw
# =============================================================================

def shuf(items, count):
    """Picks count items with the shuf command."""
    if count <= 0 or not items:
        return []
    listing = "".join(f"{index}\n" for index in range(len(items)))
    picked = subprocess.run(["shuf", "-n", str(count)], input=listing, capture_output=True, text=True,
                            check=True).stdout.split()
    return [items[int(index)] for index in picked]


def largest_remainder(total, weights, low, high):
    """Splits total in proportion to weights within per-key bounds."""
    weight_sum = sum(weights.values()) or 1
    ideal = {key: total * weight / weight_sum for key, weight in weights.items()}
    share = {key: min(max(int(ideal[key]), low[key]), high[key]) for key in weights}
    while sum(share.values()) < total:
        open_keys = [key for key in share if share[key] < high[key]]
        if not open_keys:
            raise SystemExit("not enough candidate lines for the requested count")
        key = max(open_keys, key=lambda k: ideal[k] - share[k])
        share[key] += 1
    while sum(share.values()) > total:
        key = min((k for k in share if share[k] > low[k]), key=lambda k: ideal[k] - share[k])
        share[key] -= 1
    return share


def draw(args):
    rows = read_table()
    drawn_units = {row["unit"] for row in rows}
    if rows and not args.add:
        raise SystemExit("the table already has rows: use --add with units that have none")
    again = sorted(set(args.units) & drawn_units)
    if again:
        raise SystemExit(f"already drawn, refusing to draw again: {', '.join(again)}")
    unknown = sorted(set(args.units) - set(UNITS))
    if unknown:
        raise SystemExit(f"unknown units: {', '.join(unknown)}")

    # candidate pools
    pools = {}
    logic_count = {}
    for unit in args.units:
        pools[unit] = {"control": [], "data": []}
        logic_count[unit] = 0
        for path in UNITS[unit]:
            for number, raw, line_class in logic_lines(path):
                logic_count[unit] += 1
                if mutations(raw):
                    pools[unit][line_class].append((path, number, raw))

    # shares per unit, then control lines per unit
    candidates = {u: len(pools[u]["control"]) + len(pools[u]["data"]) for u in args.units}
    share = largest_remainder(args.count, logic_count, {u: min(1, candidates[u]) for u in args.units},
                              candidates)
    control_total = (args.count + 1) // 2
    low = {u: max(0, share[u] - len(pools[u]["data"])) for u in args.units}
    high = {u: min(share[u], len(pools[u]["control"])) for u in args.units}
    weights = {u: share[u] * len(pools[u]["control"]) / max(1, candidates[u]) for u in args.units}
    # a unit with too few lines of one class moves the split off half
    control_total = min(max(control_total, sum(low.values())), sum(high.values()))
    control = largest_remainder(control_total, weights, low, high)

    # lines, then one operator and one site per line
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    new_rows = []
    for unit in args.units:
        runner, build = DEFAULT_BENCH[unit]
        for line_class, count in (("control", control[unit]), ("data", share[unit] - control[unit])):
            for path, number, raw in shuf(pools[unit][line_class], count):
                found = mutations(raw)
                operator = shuf([name for name, _ in OPERATORS if name in found], 1)[0]
                new_text = shuf(found[operator], 1)[0]
                new_rows.append({
                    "id": next_id, "unit": unit, "file": path, "line": number, "class": line_class,
                    "operator": operator, "old": raw.strip(), "new": new_text.strip(),
                    "runner": runner, "build": build, "test": "-", "state": "active",
                })
                next_id += 1

    append_rows(new_rows)
    width = max([10] + [len(unit) for unit in args.units])
    print(f"{'unit':{width}} {'logic':>5} {'rows':>4} {'control':>7}")
    for unit in args.units:
        print(f"{unit:{width}} {logic_count[unit]:5} {share[unit]:4} {control[unit]:7}")
    print(f"appended {len(new_rows)} rows to {TABLE}")


# =============================================================================
# Run
# =============================================================================

def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "sim_build", "*.pyc", "results.xml")
    for name in COPIED:
        if (ROOT / name).exists():
            shutil.copytree(ROOT / name, destination / name, ignore=ignore)


def git_lines(revision, path):
    result = subprocess.run(["git", "show", f"{revision}:{path}"], cwd=ROOT, capture_output=True, text=True)
    return result.stdout.split("\n") if result.returncode == 0 else None


def replace(args):
    """Draws one new row for every row marked gone, in its unit and class."""
    rows = read_table()
    gone = [row for row in rows if row["state"].startswith("gone") and "replaced by row" not in row["state"]]
    if not gone:
        raise SystemExit("no row is marked gone without a replacement")
    used = {(row["file"], normal(row["old"])) for row in rows}
    next_id = max(int(row["id"]) for row in rows) + 1
    new_rows = []
    for old in gone:
        def pool_of(units):
            return [(unit, path, number, raw) for unit in units for path in UNITS[unit]
                    for number, raw, line_class in logic_lines(path)
                    if line_class == old["class"] and mutations(raw) and (path, normal(raw)) not in used]

        # a unit with no line of the class left gives way to the block's other units
        pool = pool_of([old["unit"]]) or pool_of(sorted(UNITS))
        if not pool:
            raise SystemExit(f"no {old['class']} line left to replace row {old['id']}")
        unit, path, number, raw = shuf(pool, 1)[0]
        found = mutations(raw)
        operator = shuf([name for name, _ in OPERATORS if name in found], 1)[0]
        runner, build = DEFAULT_BENCH[unit]
        new_rows.append({
            "id": next_id, "unit": unit, "file": path, "line": number, "class": old["class"],
            "operator": operator, "old": raw.strip(), "new": shuf(found[operator], 1)[0].strip(),
            "runner": runner, "build": build, "test": "-", "state": "active",
        })
        old["state"] += f", replaced by row {next_id}"
        used.add((path, normal(raw)))
        next_id += 1

    # the gone rows keep their place and only gain the reference
    states = {row["id"]: row["state"] for row in gone}
    lines = []
    for text in TABLE.read_text().splitlines():
        fields = text.split("\t")
        if len(fields) == len(COLUMNS) and fields[0] in states:
            fields[-1] = states[fields[0]]
        lines.append("\t".join(fields))
    TABLE.write_text("\n".join(lines) + "\n")
    append_rows(new_rows)
    for row in new_rows:
        print(f"row {row['id']}: {row['unit']} {row['class']} {row['file']}:{row['line']}")


def drawn_revision(row):
    """First commit whose table holds the row, or None while it is uncommitted."""
    result = subprocess.run(["git", "log", "--reverse", "--format=%H", "--", str(TABLE.relative_to(ROOT))],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        return None
    for revision in result.stdout.split():
        table = git_lines(revision, str(TABLE.relative_to(ROOT))) or []
        if any(text.split("\t")[:1] == [row["id"]] for text in table):
            return revision
    return None


def normal(text):
    """Line text with runs of white space folded, so reformatting keeps rows."""
    return " ".join(text.split())


def current_line(row, lines):
    # The recorded number is valid in the commit that added the row. Later
    # edits move it, so the line is followed through the unchanged blocks of
    # a diff, and a line inside an edited block is gone.
    index = int(row["line"]) - 1
    revision = drawn_revision(row)
    drawn = git_lines(revision, row["file"]) if revision else None
    if drawn is None or index >= len(drawn) or normal(drawn[index]) != normal(row["old"]):
        return index
    matcher = difflib.SequenceMatcher(None, [normal(line) for line in drawn], [normal(line) for line in lines],
                                      autojunk=False)
    for matched in matcher.get_matching_blocks():
        if matched.a <= index < matched.a + matched.size:
            return matched.b + index - matched.a
    return None


def plant(row, destination):
    """Applies the row to the copy, or returns why it cannot."""
    path = destination / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().split("\n")
    index = current_line(row, lines)
    if index is None or index >= len(lines) or normal(lines[index]) != normal(row["old"]):
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


def test_command(runner, build, tests, tree):
    env = dict(os.environ)
    env["PATH"] = str(Path(sys.executable).parent) + os.pathsep + env.get("PATH", "")
    env["TMPDIR"] = "/tmp"
    command = [sys.executable, str(tree / runner), "--config", build]
    for test in tests:
        command += ["--test", test]
    return command, env


def test_verdict(tree, test):
    """Reads the result of one test from the result files in the copy."""
    verdict = None
    for results in (tree / "build").rglob("*.xml"):
        try:
            root = ElementTree.parse(results).getroot()
        except ElementTree.ParseError:
            continue
        for case in root.iter("testcase"):
            if case.get("name", "").split(".")[-1] != test:
                continue
            if case.find("skipped") is not None:
                verdict = verdict or "skipped"
            elif case.find("failure") is not None or case.find("error") is not None:
                verdict = "failed"
            else:
                verdict = verdict if verdict == "failed" else "passed"
    return verdict


def run_tests(runner, build, tests, tree):
    """Runs tests in a prepared copy and names the outcome of each.

    A baseline runs every catching test of its bench, so it is given the time
    of one mutant per test.
    """
    command, env = test_command(runner, build, tests, tree)
    log = tree / "run.log"
    started = time.monotonic()
    try:
        with log.open("w") as handle:
            subprocess.run(command, cwd=tree, env=env, stdout=handle, stderr=subprocess.STDOUT,
                           timeout=TIMEOUT_SECONDS * len(tests), start_new_session=True)
    except subprocess.TimeoutExpired:
        return {test: "timeout" for test in tests}, time.monotonic() - started
    elapsed = time.monotonic() - started
    verdicts = {}
    for test in tests:
        verdict = test_verdict(tree, test)
        if verdict is None:
            text = log.read_text(errors="replace")
            if "%Error" in text or "CalledProcessError" in text or "build failed" in text:
                verdict = "build error"
            else:
                verdict = "no result"
        verdicts[test] = verdict
    return verdicts, elapsed


def bench_key(row):
    return row["runner"], row["build"], row["test"]


def run_baseline(group):
    (runner, build), tests = group
    tree = WORK / "baseline" / re.sub(r"[^\w]+", "_", f"{runner}_{build}").strip("_")
    copy_tree(tree)
    verdicts, elapsed = run_tests(runner, build, tests, tree)
    return runner, build, verdicts, elapsed


def run_mutant(row):
    tree = WORK / row["id"]
    copy_tree(tree)
    problem = plant(row, tree)
    if problem:
        return row["id"], problem, 0.0
    verdicts, elapsed = run_tests(row["runner"], row["build"], [row["test"]], tree)
    verdict = verdicts[row["test"]]
    outcome = {"failed": "killed", "passed": "survived"}.get(verdict, verdict)
    return row["id"], outcome, elapsed


def run(args):
    rows = read_table()
    if args.unit:
        rows = [row for row in rows if row["unit"] == args.unit]
    if args.id is not None:
        rows = [row for row in rows if int(row["id"]) == args.id]
    if not rows:
        raise SystemExit("no rows selected")
    WORK.mkdir(parents=True, exist_ok=True)

    results = {}
    runnable = []
    for row in rows:
        if row["test"] in ("", "-"):
            results[row["id"]] = ("no test named", 0.0)
        elif not (ROOT / row["runner"]).exists():
            results[row["id"]] = ("not run: runner missing", 0.0)
        else:
            runnable.append(row)

    # every catching test must pass on the unchanged tree first
    if args.jobs:
        os.environ["JOBS"] = str(args.jobs)
    groups = {}
    for row in runnable:
        tests = groups.setdefault((row["runner"], row["build"]), [])
        if row["test"] not in tests:
            tests.append(row["test"])
    baseline = {}
    for runner, build, verdicts, elapsed in jobs.pool_map(run_baseline, groups.items()):
        for test, verdict in verdicts.items():
            baseline[runner, build, test] = verdict
            print(f"baseline {verdict:8} {runner} {build} {test}", flush=True)
        print(f"baseline {runner} {build} took {elapsed:.0f} s", flush=True)

    ready = []
    for row in runnable:
        if baseline[bench_key(row)] != "passed":
            results[row["id"]] = (f"not run: test {baseline[bench_key(row)]} on the unchanged tree", 0.0)
        else:
            ready.append(row)

    for identifier, outcome, elapsed in jobs.pool_map(run_mutant, ready):
        results[identifier] = (outcome, elapsed)
        print(f"mutant {identifier:>3} {outcome} ({elapsed:.0f} s)", flush=True)

    # summary
    summary = WORK / "results.tsv"
    print()
    width = max([9] + [len(row["unit"]) for row in rows])
    print(f"{'id':>3}  {'unit':{width}} {'class':7} {'operator':17} {'test':36} {'state':8} {'result'}")
    failing = []
    with summary.open("w") as handle:
        handle.write("id\tunit\tclass\toperator\ttest\tstate\tresult\n")
        for row in rows:
            outcome, _ = results[row["id"]]
            state = row["state"].split(":")[0]
            print(f"{row['id']:>3}  {row['unit']:{width}} {row['class']:7} {row['operator']:17} "
                  f"{row['test']:36} {state:8} {outcome}")
            handle.write("\t".join([row["id"], row["unit"], row["class"], row["operator"], row["test"],
                                    state, outcome]) + "\n")
            if row["state"] == "active" and outcome != "killed" and not outcome.startswith("not run: runner"):
                failing.append(row["id"])
    killed = sum(1 for outcome, _ in results.values() if outcome == "killed")
    print(f"\n{killed} killed of {len(rows)}")
    if failing:
        print(f"active mutants not killed: {', '.join(failing)}")
    return 1 if failing else 0


# =============================================================================
# Equivalence
# =============================================================================
# A survivor that no test can kill is compared with the product RTL by eqy,
# at the top level and parameters given, from the planted copy of the tree.
# eqy also compares every internal net of the same name, so the nets that
# the fault changes by design are left unmatched with --nomatch.

def file_list(tree, list_path):
    lines = (line.split("//", 1)[0].strip() for line in (tree / list_path).read_text().splitlines())
    return [str(tree / line) for line in lines if line]


def slang_script(tree, args):
    overrides = " ".join(f"-G {value}" for value in args.param)
    files = " ".join(file_list(tree, args.list))
    return f"read_slang --top {args.top} {overrides} {files}\nprep -flatten -top {args.top}\n"


def equiv(args):
    rows = [row for row in read_table() if int(row["id"]) == args.id]
    if not rows:
        raise SystemExit(f"no row {args.id}")
    tree = WORK / f"equiv_{args.id}"
    copy_tree(tree)
    problem = plant(rows[0], tree)
    if problem:
        raise SystemExit(f"row {args.id}: {problem}")

    config = tree / "mutant.eqy"
    unmatched = "".join(f"gold-nomatch {name}\ngate-nomatch {name}\n" for name in args.nomatch)
    config.write_text("[gold]\n" + slang_script(ROOT, args) + "\n[gate]\n" + slang_script(tree, args)
                      + "\n[match *]\n" + unmatched + "\n[strategy sat]\nuse sat\ndepth 10\n")
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        command = ["eqy", "-f", "-j", str(jobs.job_count()), "-d", str(tree / "eqy"), str(config)]
        result = subprocess.run(command, cwd=tree, env=env, capture_output=True, text=True,
                                timeout=EQUIV_TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        print(f"row {args.id}: eqy timed out")
        return 1
    (tree / "eqy.log").write_text(result.stdout + result.stderr)
    params = ", ".join(args.param) or "default parameters"
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        print(f"row {args.id}: equivalent at {args.top} with {params} (eqy)")
        return 0
    print(result.stdout[-3000:] + result.stderr[-2000:])
    print(f"row {args.id}: not proved equivalent at {args.top} with {params}")
    return 1


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Draw and run RTL mutants")
    parser.add_argument("--block", choices=block.names(), required=True, help="block whose table is used")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append newly drawn rows to the table")
    draw_parser.add_argument("--count", type=int, required=True, help="number of rows to draw")
    draw_parser.add_argument("--units", nargs="+", required=True, help="units to draw from")
    draw_parser.add_argument("--add", action="store_true", help="add rows for units not yet in the table")

    commands.add_parser("replace", help="draw one row for each row marked gone")

    run_parser = commands.add_parser("run", help="run every selected row against its test")
    run_parser.add_argument("--unit", help="only the rows of this unit")
    run_parser.add_argument("--id", type=int, help="only this row")
    run_parser.add_argument("--jobs", type=int, help="mutants run at once (default: the job slots)")

    equiv_parser = commands.add_parser("equiv", help="prove one row equivalent with eqy")
    equiv_parser.add_argument("--id", type=int, required=True, help="row to prove")
    equiv_parser.add_argument("--top", required=True, help="top module of the proof")
    equiv_parser.add_argument("--list", required=True, help="file list of the design, from the root")
    equiv_parser.add_argument("--param", action="append", default=[], help="parameter override, NAME=VALUE")
    equiv_parser.add_argument("--nomatch", action="append", default=[], help="internal net left unmatched")

    args = parser.parse_args()
    select_block(args.block)
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "replace":
        replace(args)
        return 0
    if args.command == "equiv":
        return equiv(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
