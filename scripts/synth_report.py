#!/usr/bin/env python3
# =============================================================================
# synth_report.py : area and timing tables from the flow reports
# =============================================================================
import argparse
import fnmatch
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import block  # noqa: E402

PLATFORM = "asap7"
TOP_ROW = "top level"

# Set from the block's [synth.report] table: the top module, the nickname of
# the flow's folders, the unit of each instance under the top and the macro
# cells that no count includes.
TOP = NICKNAME = None
UNITS = {}
LEFT_OUT = set()

MODULE_HEADER = re.compile(r"^=== (.+) ===$")
NUMBER = r"[\d.]+(?:E[+-]?\d+)?"
CELL_TOTAL = re.compile(rf"^\s+(\d+)\s+({NUMBER}) cells$")
CELL_TYPE = re.compile(rf"^\s+(\d+)\s+({NUMBER})\s+(\w+_ASAP7_75t_\w+)$")
OTHER_TYPE = re.compile(rf"^\s+(\d+)\s+({NUMBER})\s+(\S+)$")


# =============================================================================
# Area
# =============================================================================
def read_stat(path, top=None):
    """Local cell count, area and cell types of every module."""
    text = path.read_text()
    modules = {}
    current = None
    totals = {}
    type_areas = {}
    for line in text.splitlines():
        header = MODULE_HEADER.match(line)
        if header:
            name = header.group(1)
            if name == "design hierarchy":
                break
            current = {"cells": 0, "area": 0.0, "types": {}, "left_out": {}}
            modules[name] = current
            type_areas[name] = 0.0
            continue
        if current is None:
            continue
        total = CELL_TOTAL.match(line)
        if total:
            current["cells"] = int(total.group(1))
            current["area"] = float(total.group(2))
            totals[name] = total.group(2)
            continue
        kind = CELL_TYPE.match(line)
        if kind:
            current["types"][kind.group(3)] = int(kind.group(1))
            type_areas[name] += float(kind.group(2))
            continue
        kind = OTHER_TYPE.match(line)
        if kind and kind.group(3) in LEFT_OUT:
            current["left_out"][kind.group(3)] = (int(kind.group(1)), float(kind.group(2)))
            type_areas[name] += float(kind.group(2))
    if not modules:
        sys.exit(f"no module statistics in {path}")

    # Yosys prints an area of 1,000 um2 or more with three digits only
    for name, stat in modules.items():
        if stat["types"] and name not in totals:
            sys.exit(f"module {name} in {path} has cells but no total")
        if "E" in totals.get(name, ""):
            stat["area"] = type_areas[name]

    # every module must be counted exactly once against the design total
    hierarchy = re.search(rf"=== design hierarchy ===.*?^\s+(\d+)\s+{NUMBER} {top or TOP}$",
                          text, re.S | re.M)
    if hierarchy and int(hierarchy.group(1)) != sum(m["cells"] for m in modules.values()):
        sys.exit(f"module counts in {path} do not add up to the design total")
    return modules


def instance_path(module):
    return module.split("$", 1)[1] if "$" in module else module


def unit_of(module):
    parts = instance_path(module).split(".")
    if len(parts) < 2:
        return TOP_ROW
    return UNITS.get(parts[1], parts[1])


def sequential(types):
    flops = sum(n for t, n in types.items() if t.startswith("DFF"))
    latches = sum(n for t, n in types.items() if t.startswith(("DHL", "DLL")))
    gates = sum(n for t, n in types.items() if t.startswith("ICG"))
    buffers = sum(n for t, n in types.items() if t.startswith("BUF"))
    return flops, latches, gates, buffers


def unit_totals(modules, unit=unit_of):
    totals = {}
    for name, stat in modules.items():
        row = totals.setdefault(
            unit(name),
            {"cells": 0, "area": 0.0, "flops": 0, "latches": 0, "icg": 0, "buffers": 0,
             "left_out": {}},
        )
        flops, latches, gates, buffers = sequential(stat["types"])
        row["cells"] += stat["cells"] - sum(n for n, _ in stat["left_out"].values())
        row["area"] += stat["area"] - sum(a for _, a in stat["left_out"].values())
        for kind, (number, um2) in stat["left_out"].items():
            cells, areas = row["left_out"].get(kind, (0, 0.0))
            row["left_out"][kind] = (cells + number, areas + um2)
        row["flops"] += flops
        row["latches"] += latches
        row["icg"] += gates
        row["buffers"] += buffers
    return totals


def controller(totals, wrapper, key="cells"):
    return sum(r[key] for u, r in totals.items() if u != wrapper)


def stat_path(work, variant):
    path = work / "reports" / PLATFORM / NICKNAME / variant / "synth_stat.txt"
    if not path.exists():
        sys.exit(f"missing {path}, run scripts/synth.sh first")
    return path


# =============================================================================
# Timing
# =============================================================================
def read_paths(text):
    """Start, end, group and slack of every full path report."""
    paths = []
    for block in text.split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"Endpoint: (\S+)", block).group(1)
        group = re.search(r"Path Group: (.+)$", block, re.M).group(1).strip()
        slack = float(re.search(r"(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", block).group(1))
        arrival = float(re.search(r"(-?[\d.]+)\s+data arrival time", block).group(1))
        levels = len(re.findall(r"^\s+\d+\s+[-\d.]+\s+[-\d.]+ [v^] \S+/\S+ \(", block, re.M))
        paths.append(
            {"start": start, "end": end, "group": group, "slack": slack,
             "arrival": arrival, "levels": levels}
        )
    return paths


def read_sta(path):
    if not path.exists():
        sys.exit(f"missing {path}, run scripts/synth.sh first")
    sections = {}
    for chunk in path.read_text().split("### ")[1:]:
        title, _, body = chunk.partition("\n")
        sections[title.strip()] = body
    for needed in ("worst per group", "worst register to register", "summary"):
        if needed not in sections:
            sys.exit(f"{path} has no '{needed}' section, timing did not finish")
    summary = sections["summary"]
    return {
        "groups": read_paths(sections["worst per group"]),
        "reg2reg": read_paths(sections["worst register to register"]),
        "setup": float(re.search(r"worst slack max (-?[\d.]+)", summary).group(1)),
        "hold": float(re.search(r"worst slack min (-?[\d.]+)", summary).group(1)),
        "tns": float(re.search(r"tns max (-?[\d.]+)", summary).group(1)),
        "unconstrained": re.findall(r"^  (\S+)$", sections.get("setup check", ""), re.M),
        "clock sources": set(re.findall(r"^  (\S+)$", sections.get("clock sources", ""), re.M)),
        "periods": {name: float(period) for name, period
                    in re.findall(r"^  (\S+) ([\d.]+)$", sections.get("clock periods", ""), re.M)},
        "sections": sections,
    }


# =============================================================================
# Output
# =============================================================================
def table(headers, rows):
    widths = [max(len(str(x)) for x in column) for column in zip(headers, *rows)]
    rule = "  ".join("=" * w for w in widths)
    out = [rule, "  ".join(str(h).ljust(w) for h, w in zip(headers, widths)), rule]
    for row in rows:
        cells = []
        for value, width in zip(row, widths):
            text = str(value)
            cells.append(text.rjust(width) if isinstance(value, (int, float)) else text.ljust(width))
        out.append("  ".join(cells))
    out.append(rule)
    return "\n".join(out)


def index_ranges(indices):
    spans = []
    for index in indices:
        if spans and index == spans[-1][1] + 1:
            spans[-1][1] = index
        else:
            spans.append([index, index])
    return ",".join(f"{a}" if a == b else f"{a}:{b}" for a, b in spans)


def area(value):
    return float(f"{value:.2f}")


def main():
    global TOP, NICKNAME, UNITS, LEFT_OUT
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=block.names(), required=True)
    parser.add_argument("--work", type=Path, required=True)
    args = parser.parse_args()
    data = block.load(args.block)
    report = block.get(data, "synth.report")
    TOP, NICKNAME, UNITS = data["top"], report["nickname"], report["units"]
    LEFT_OUT = set(report.get("left_out", []))
    if report["style"] == "budget":
        return budget_report(args.work.resolve(), report)
    return controller_report(args.work.resolve(), report)


# =============================================================================
# Controller with a boundary register
# =============================================================================
# The wrapper's cells stay out of the limit, and one table breaks the
# wrapper down per boundary cell.

def controller_report(work, report):
    wrapper, builds, limit = report["wrapper"], report["builds"], report["limit"]
    names = [b["name"] for b in builds]
    hier = {v: unit_totals(read_stat(stat_path(work, f"hier_{v}"))) for v in names}
    flat = {v: unit_totals(read_stat(stat_path(work, f"flat_{v}"))) for v in names}
    order = [u for u in UNITS.values() if u not in (wrapper, TOP_ROW)] + [TOP_ROW]
    first = names[0]

    # per unit
    rows = []
    others = set().union(*hier.values()) - set(order) - {wrapper}
    for unit in order + sorted(others):
        row = [unit]
        for variant in names:
            stat = hier[variant].get(unit)
            row += [stat["cells"], area(stat["area"])] if stat else ["-", "-"]
        stat = hier[first].get(unit)
        row += [stat["flops"], stat["latches"], stat["icg"]] if stat else ["-", "-", "-"]
        rows.append(row)
    sums = ["controller"]
    for variant in names:
        sums += [controller(hier[variant], wrapper), area(controller(hier[variant], wrapper, "area"))]
    rows.append(sums + ["", "", ""])
    wbr = [wrapper]
    for variant in names:
        wbr += [hier[variant][wrapper]["cells"], area(hier[variant][wrapper]["area"])]
    stat = hier[first][wrapper]
    rows.append(wbr + [stat["flops"], stat["latches"], stat["icg"]])
    print("Cells per unit, hierarchical synthesis (hier_*)")
    columns = [heading for b in builds for heading in (b["column"], "um2")]
    print(table(["Unit"] + columns + ["Flops", "Latches", "ICG"], rows))
    print()

    # totals
    rows = []
    failed = False
    for build in builds:
        variant = build["name"]
        flat_cells = controller(flat[variant], wrapper)
        flat_area = controller(flat[variant], wrapper, "area")
        flat_buffers = controller(flat[variant], wrapper, "buffers")
        hier_cells = controller(hier[variant], wrapper)
        verdict = "pass" if flat_cells < limit and hier_cells < limit else "FAIL"
        if build["checked"] and verdict == "FAIL":
            failed = True
        rows.append([build["label"], flat_cells, flat_buffers, area(flat_area), hier_cells,
                     verdict if build["checked"] else "-"])
    print(f"Controller without {wrapper}, flat (flat_*) and hierarchical (hier_*), limit {limit}")
    print(table(["Build", "Flat cells", "Buffers", "Flat um2", "Hier cells", "Target"], rows))
    print()

    # boundary cell
    cell = report["cell"]
    modules = read_stat(stat_path(work, f"hier_{first}"))
    wbr_cells = {}
    for name, stat in modules.items():
        index = re.search(r"g_cell\[(\d+)\]", name)
        if name.startswith(f"{cell}$") and index:
            wbr_cells[int(index.group(1))] = stat
    count = len(wbr_cells)
    kinds = {}
    for index, stat in sorted(wbr_cells.items()):
        kinds.setdefault((stat["cells"], area(stat["area"])), []).append(index)
    rows = [[f"{cell}, g_cell[{index_ranges(indices)}]", cells, um2]
            for (cells, um2), indices in kinds.items()]
    shared = [s for n, s in modules.items() if unit_of(n) == wrapper and not n.startswith(f"{cell}$")]
    rows.append([f"shared controls, once per {count} cells",
                 sum(s["cells"] for s in shared), area(sum(s["area"] for s in shared))])
    wbr_flat = flat[first][wrapper]
    rows.append([f"flat {wrapper} divided by {count}", round(wbr_flat["cells"] / count, 2),
                 area(wbr_flat["area"] / count)])
    print(f"Boundary cell (hier_{first}, flat_{first})")
    print(table(["Item", "Cells", "um2"], rows))
    print()

    # timing
    clocks = report["clocks"]
    rows = []
    paths = []
    for variant in names:
        sta = read_sta(work / f"flat_{variant}.sta.log")
        worst = {p["group"]: p for p in sta["groups"]}
        reg = {p["group"]: p for p in sta["reg2reg"]}

        def slack(group, source):
            return source[group]["slack"] if group in source else "-"

        rows.append([f"flat_{variant}"] + [slack(group, source) for group in clocks for source in (worst, reg)]
                    + [slack("asynchronous", worst), sta["tns"], sta["hold"]])
        for group in clocks:
            for kind, source in (("worst", worst), ("reg to reg", reg)):
                if group in source:
                    p = source[group]
                    paths.append([f"flat_{variant}", group, kind, p["start"], p["end"],
                                  p["levels"], p["arrival"], p["slack"]])
        if sta["setup"] < 0:
            failed = True
        extra = sorted(set(sta["unconstrained"]) - sta["clock sources"])
        if extra:
            print(f"flat_{variant}: unconstrained {' '.join(extra)}")
            failed = True
    print("Worst slack after synthesis, ps (setup at WC, hold at BC with ideal clocks)")
    print(table(["Build"] + [f"{group}{kind}" for group in clocks for kind in ("", " reg")]
                + [report["reset"], "TNS", "Hold"], rows))
    print()
    print("Worst setup paths at WC, ps")
    print(table(["Build", "Clock", "Kind", "Startpoint", "Endpoint", "Cells", "Arrival",
                 "Slack"], paths))

    return 1 if failed else 0


# =============================================================================
# Area budget per unit
# =============================================================================
PATH_KINDS = (
    ("worst register to register", "reg to reg"),
    ("worst input to register", "in to reg"),
    ("worst register to output", "reg to out"),
    ("worst input to output", "in to out"),
)
PIN_LINE = re.compile(r"^\s+(?:\d+\s+)?-?[\d.]+\s+-?[\d.]+ [v^] (\S+) \((\S+)\)$", re.M)


def first_unit_of(instance):
    """Unit of a module or cell, from the first unit instance on its path."""
    for part in instance_path(instance).split("."):
        if part.startswith("u_"):
            return UNITS.get(part, TOP_ROW)
    return TOP_ROW


def budget_totals(work, variant):
    return unit_totals(read_stat(stat_path(work, variant)), first_unit_of)


def path_units(block):
    """Units in the order a hierarchical path passes them."""
    units = []
    for pin, kind in PIN_LINE.findall(block):
        if kind in ("in", "out"):
            continue
        unit = first_unit_of(pin.split("/", 1)[0])
        if not units or units[-1] != unit:
            units.append(unit)
    return units


def path_blocks(text):
    return ["Startpoint: " + block for block in text.split("Startpoint: ")[1:]]


def budget_sta(work, variant):
    path = work / f"{variant}.sta.log"
    sta = read_sta(path)
    sections = sta["sections"]
    for needed in [t for t, _ in PATH_KINDS] + ["failing endpoints", "failing paths"]:
        if needed not in sections:
            sys.exit(f"{path} has no '{needed}' section, timing did not finish")
    sta["kinds"] = {}
    for title, kind in PATH_KINDS:
        blocks = path_blocks(sections[title])
        sta["kinds"][kind] = [dict(p, units=path_units(b))
                              for p, b in zip(read_paths(sections[title]), blocks)]
    sta["failing"] = path_blocks(sections["failing paths"])
    sta["failing count"] = int(sections["failing endpoints"].split()[0])
    return sta


def crossing_paths(text):
    """Endpoint, slack and maximum-delay requirement of every crossing path."""
    paths = []
    for block in path_blocks(text):
        bound = re.search(r"^\s*(-?[\d.]+)\s+-?[\d.]+\s+max_delay$", block, re.M)
        paths.append({"end": re.search(r"Endpoint: (\S+)", block).group(1),
                      "slack": float(re.search(r"(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", block).group(1)),
                      "arrival": float(re.search(r"(-?[\d.]+)\s+data arrival time", block).group(1)),
                      "bound": float(bound.group(1)) if bound else None})
    return paths


def check_crossings(variant, sta, crossings):
    """Rows of the crossing table and the reasons the check fails."""
    periods = sta["periods"]
    bound = min(periods[clock] for clock in crossings["clocks"])
    found = crossing_paths(sta["sections"].get("clock crossings", ""))
    rows, errors = [], []
    for path in crossings["paths"]:
        mine = [p for p in found if fnmatch.fnmatchcase(p["end"], path["endpoint"])]
        if not mine:
            errors.append(f"{variant}: no bounded path to {path['label']}")
            rows.append([variant, path["label"], 0, bound, "-", "-", "-"])
            continue
        unbounded = [p["end"] for p in mine if p["bound"] != bound]
        errors += [f"{variant}: {end} is not bounded by {bound:g} ps" for end in unbounded]
        worst = min(mine, key=lambda p: p["slack"])
        if worst["slack"] < 0:
            errors.append(f"{variant}: {path['label']} misses its bound by {-worst['slack']} ps")
        rows.append([variant, path["label"], len(mine), bound,
                     "-" if worst["bound"] is None else worst["bound"], worst["arrival"], worst["slack"]])
    named = [p for p in found if any(fnmatch.fnmatchcase(p["end"], path["endpoint"])
                                    for path in crossings["paths"])]
    errors += [f"{variant}: crossing into {p['end']} is timed but not bounded"
               for p in found if p not in named]
    return rows, errors


def budget_report(work, report):
    limit, clocks = report["limit"], report["clocks"]
    builds = {b["name"]: b["label"] for b in report["builds"]}
    print(f"{TOP}, measured by make synth")
    print()
    hier = {b: budget_totals(work, f"hier_{b}") for b in builds}
    flat = {b: budget_totals(work, f"flat_{b}") for b in builds}
    failed = False

    # per unit against the budget
    def cells(build, units):
        found = [hier[build][u]["cells"] for u in units if u in hier[build]]
        return sum(found) if found else "-"

    rows = []
    counted = set()
    for entry in report["budget"]:
        label, units, budget = entry["label"], entry["units"], entry["cells"]
        counted.update(units)
        default = cells("default", units)
        um2 = sum(hier["default"][u]["area"] for u in units if u in hier["default"])
        flops = sum(hier["default"][u]["flops"] for u in units if u in hier["default"])
        state = "over" if default == "-" or default > budget else "within"
        rows.append([label, budget, default, area(um2), flops, state]
                    + [cells(b, units) for b in list(builds)[1:]])
    others = sorted(set().union(*hier.values()) - counted - {TOP_ROW}) + [TOP_ROW]
    for unit in others:
        stat = hier["default"].get(unit)
        rows.append([unit, "-", stat["cells"] if stat else "-",
                     area(stat["area"]) if stat else "-", stat["flops"] if stat else "-", "-"]
                    + [cells(b, (unit,)) for b in list(builds)[1:]])
    total = sum(r["cells"] for r in hier["default"].values())
    rows.append(["total", report["total"], total,
                 area(sum(r["area"] for r in hier["default"].values())),
                 sum(r["flops"] for r in hier["default"].values()),
                 "over" if total > report["total"] else "within"]
                + [sum(r["cells"] for r in hier[b].values()) for b in list(builds)[1:]])
    print("Cells per unit against the area budget, hierarchical builds (hier_*)")
    print(table(["Unit", "Budget", "Default", "um2", "Flops", "Check"]
                + list(builds.values())[1:], rows))
    print()

    # totals
    rows = []
    for build, label in builds.items():
        flat_cells = sum(r["cells"] for r in flat[build].values())
        hier_cells = sum(r["cells"] for r in hier[build].values())
        verdict = "-"
        if build == "default":
            verdict = "pass" if flat_cells < limit and hier_cells < limit else "FAIL"
            failed |= verdict == "FAIL"
        rows.append([f"flat_{build}, {label}", flat_cells,
                     sum(r["buffers"] for r in flat[build].values()),
                     area(sum(r["area"] for r in flat[build].values())), hier_cells,
                     limit if build == "default" else "-", verdict])
    print(f"Total, flat (flat_*) and hierarchical (hier_*), limit {limit} for the default build")
    print(table(["Build", "Flat cells", "Buffers", "Flat um2", "Hier cells", "Limit", "Target"],
                rows))
    print()

    # macros outside the counts
    if LEFT_OUT:
        rows = []
        for build in builds:
            for unit, row in sorted(hier[build].items()):
                for kind, (number, um2) in sorted(row["left_out"].items()):
                    rows.append([f"hier_{build}", unit, kind, number, area(um2)])
        print("Macros left out of every count above, hierarchical builds")
        print(table(["Build", "Unit", "Macro", "Cells", "um2"], rows) if rows else "none")
        print()

    # timing
    slacks = []
    paths = []
    units = []
    failing = []
    unconstrained = []
    periods = report.get("periods", {})
    crossings = report.get("crossings")
    crossing_rows = []
    errors = []
    for build in builds:
        for kind in ("flat", "hier"):
            variant = f"{kind}_{build}"
            sta = budget_sta(work, variant)
            errors += [f"{variant}: {clock} has a period of {sta['periods'].get(clock, 'none')}, not {period} ps"
                       for clock, period in periods.items() if sta["periods"].get(clock) != period]
            if crossings and build in crossings["builds"]:
                rows, found = check_crossings(variant, sta, crossings)
                crossing_rows += rows
                errors += found
            worst = {p["group"]: p["slack"] for p in sta["groups"]}
            reg = {p["group"]: p["slack"] for p in sta["reg2reg"]}
            slacks.append([variant] + [source.get(clock, "-") for clock in clocks for source in (worst, reg)]
                          + [sta["setup"], sta["tns"], sta["failing count"], sta["hold"]])
            for label, found in sta["kinds"].items():
                for p in found:
                    row = [variant, p["group"], label, p["start"], p["end"]]
                    if kind == "flat":
                        paths.append(row + [p["levels"], p["arrival"], p["slack"]])
                    else:
                        units.append(row + [", ".join(p["units"]), p["slack"]])
            if kind == "flat" and sta["setup"] < 0:
                failed = True
            failing += [(variant, block) for block in sta["failing"]]
            extra = sorted(set(sta["unconstrained"]) - sta["clock sources"])
            unconstrained.append([variant, " ".join(extra) or "none"])
            failed |= bool(extra)
    print("Worst slack after synthesis, ps (setup at WC, hold at BC with ideal clocks)")
    print(table(["Build"] + [f"{clock}{kind}" for clock in clocks for kind in ("", " reg")]
                + ["Setup", "TNS", "Failing", "Hold"], slacks))
    print()
    print("Worst setup paths at WC per kind, flat builds, ps")
    print(table(["Build", "Clock", "Kind", "Startpoint", "Endpoint", "Cells", "Arrival", "Slack"],
                paths))
    print()
    print("Units on the worst setup paths, hierarchical builds, ps")
    print(table(["Build", "Clock", "Kind", "Startpoint", "Endpoint", "Units", "Slack"], units))
    print()
    print("Unconstrained endpoints and ports from check_setup, clock outputs excepted")
    print(table(["Build", "Unconstrained"], unconstrained))
    print()
    if crossings:
        print("Bounded clock crossings at WC, worst endpoint of each, ps")
        print(table(["Build", "Crossing", "Endpoints", "Bound", "Max delay", "Arrival", "Slack"],
                    crossing_rows))
        print()
    for error in errors:
        print(f"FAIL {error}")
    if errors:
        print()
        failed = True
    if failing:
        print("Failing setup paths at WC, the worst 20 endpoints per clock of each build")
        for variant, block in failing:
            print()
            print(f"{variant}:")
            print(block.rstrip())
    else:
        print("No setup path fails at WC in any build.")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
