#!/usr/bin/env python3
# =============================================================================
# synth_report.py : area and timing tables from the flow reports
# =============================================================================
import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
NICKNAME = "mlb"

UNITS = {
    "u_wsp": "mlb_wsp",
    "u_prpg": "mlb_prpg",
    "u_cmp": "mlb_cmp",
    "u_occ": "mlb_occ",
    "u_seq": "mlb_seq",
    "u_regs": "mlb_regs",
    "g_edt": "mlb_edt",
    "u_wbr": "mlb_wbr",
}
TOP_ROW = "top level"
UNIT_ORDER = list(UNITS.values())[:-1] + [TOP_ROW]

MODULE_HEADER = re.compile(r"^=== (.+) ===$")
CELL_TOTAL = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$")
CELL_TYPE = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\w+_ASAP7_75t_\w+)$")


# =============================================================================
# Area
# =============================================================================
def read_stat(path):
    """Local cell count, area and cell types of every module."""
    text = path.read_text()
    modules = {}
    current = None
    for line in text.splitlines():
        header = MODULE_HEADER.match(line)
        if header:
            name = header.group(1)
            if name == "design hierarchy":
                break
            current = {"cells": 0, "area": 0.0, "types": {}}
            modules[name] = current
            continue
        if current is None:
            continue
        total = CELL_TOTAL.match(line)
        if total:
            current["cells"] = int(total.group(1))
            current["area"] = float(total.group(2))
            continue
        kind = CELL_TYPE.match(line)
        if kind:
            current["types"][kind.group(3)] = int(kind.group(1))
    if not modules:
        sys.exit(f"no module statistics in {path}")

    # every module must be counted exactly once against the design total
    hierarchy = re.search(r"=== design hierarchy ===.*?^\s+(\d+)\s+[\d.]+ mlb_top$",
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
    return UNITS.get(parts[1], TOP_ROW if parts[1] == "u_reset_sync" else parts[1])


def sequential(types):
    flops = sum(n for t, n in types.items() if t.startswith("DFF"))
    latches = sum(n for t, n in types.items() if t.startswith(("DHL", "DLL")))
    gates = sum(n for t, n in types.items() if t.startswith("ICG"))
    buffers = sum(n for t, n in types.items() if t.startswith("BUF"))
    return flops, latches, gates, buffers


def unit_totals(modules):
    totals = {}
    for name, stat in modules.items():
        row = totals.setdefault(
            unit_of(name),
            {"cells": 0, "area": 0.0, "flops": 0, "latches": 0, "icg": 0, "buffers": 0},
        )
        flops, latches, gates, buffers = sequential(stat["types"])
        row["cells"] += stat["cells"]
        row["area"] += stat["area"]
        row["flops"] += flops
        row["latches"] += latches
        row["icg"] += gates
        row["buffers"] += buffers
    return totals


def controller(totals, key="cells"):
    return sum(r[key] for u, r in totals.items() if u != "mlb_wbr")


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
        group = re.search(r"Path Group: (\S+)", block).group(1)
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
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path, default=Path("build/synth"))
    parser.add_argument("--limit", type=int, default=5000)
    args = parser.parse_args()
    work = args.work.resolve()

    hier = {v: unit_totals(read_stat(stat_path(work, f"hier_{v}")))
            for v in ("noedt32", "noedt64", "default")}
    flat = {v: unit_totals(read_stat(stat_path(work, f"flat_{v}")))
            for v in ("noedt32", "noedt64", "default")}

    # per unit
    rows = []
    others = set().union(*hier.values()) - set(UNIT_ORDER) - {"mlb_wbr"}
    for unit in UNIT_ORDER + sorted(others):
        row = [unit]
        for variant in ("noedt32", "noedt64", "default"):
            stat = hier[variant].get(unit)
            row += [stat["cells"], area(stat["area"])] if stat else ["-", "-"]
        stat = hier["noedt32"].get(unit)
        row += [stat["flops"], stat["latches"], stat["icg"]] if stat else ["-", "-", "-"]
        rows.append(row)
    sums = ["controller"]
    for variant in ("noedt32", "noedt64", "default"):
        sums += [controller(hier[variant]), area(controller(hier[variant], "area"))]
    rows.append(sums + ["", "", ""])
    wbr = ["mlb_wbr"]
    for variant in ("noedt32", "noedt64", "default"):
        wbr += [hier[variant]["mlb_wbr"]["cells"], area(hier[variant]["mlb_wbr"]["area"])]
    stat = hier["noedt32"]["mlb_wbr"]
    rows.append(wbr + [stat["flops"], stat["latches"], stat["icg"]])
    print("Cells per unit, hierarchical synthesis (hier_*)")
    print(table(["Unit", "32 ch", "um2", "64 ch", "um2", "32 ch EDT", "um2",
                 "Flops", "Latches", "ICG"], rows))
    print()

    # totals
    rows = []
    failed = False
    for variant, label in (("noedt32", "EDT_EN=0, 32 chains"),
                           ("noedt64", "EDT_EN=0, 64 chains"),
                           ("default", "defaults, 32 chains")):
        flat_cells = controller(flat[variant])
        flat_area = controller(flat[variant], "area")
        flat_buffers = controller(flat[variant], "buffers")
        hier_cells = controller(hier[variant])
        verdict = "pass" if flat_cells < args.limit and hier_cells < args.limit else "FAIL"
        if variant != "default" and verdict == "FAIL":
            failed = True
        rows.append([label, flat_cells, flat_buffers, area(flat_area), hier_cells,
                     verdict if variant != "default" else "-"])
    print(f"Controller without mlb_wbr, flat (flat_*) and hierarchical (hier_*), limit {args.limit}")
    print(table(["Build", "Flat cells", "Buffers", "Flat um2", "Hier cells", "Target"], rows))
    print()

    # boundary cell
    modules = read_stat(stat_path(work, "hier_noedt32"))
    wbr_cells = {}
    for name, stat in modules.items():
        index = re.search(r"g_cell\[(\d+)\]", name)
        if name.startswith("mlb_wbr_cell$") and index:
            wbr_cells[int(index.group(1))] = stat
    count = len(wbr_cells)
    kinds = {}
    for index, stat in sorted(wbr_cells.items()):
        kinds.setdefault((stat["cells"], area(stat["area"])), []).append(index)
    rows = [[f"mlb_wbr_cell, g_cell[{index_ranges(indices)}]", cells, um2]
            for (cells, um2), indices in kinds.items()]
    shared = [s for n, s in modules.items()
              if unit_of(n) == "mlb_wbr" and not n.startswith("mlb_wbr_cell$")]
    rows.append([f"shared controls, once per {count} cells",
                 sum(s["cells"] for s in shared), area(sum(s["area"] for s in shared))])
    wbr_flat = flat["noedt32"]["mlb_wbr"]
    rows.append([f"flat mlb_wbr divided by {count}", round(wbr_flat["cells"] / count, 2),
                 area(wbr_flat["area"] / count)])
    print("Boundary cell (hier_noedt32, flat_noedt32)")
    print(table(["Item", "Cells", "um2"], rows))
    print()

    # timing
    rows = []
    paths = []
    for variant in ("noedt32", "noedt64", "default"):
        sta = read_sta(work / f"flat_{variant}.sta.log")
        worst = {p["group"]: p for p in sta["groups"]}
        reg = {p["group"]: p for p in sta["reg2reg"]}

        def slack(group, source):
            return source[group]["slack"] if group in source else "-"

        rows.append([f"flat_{variant}", slack("clk", worst), slack("clk", reg),
                     slack("WRCK", worst), slack("WRCK", reg),
                     slack("asynchronous", worst), sta["tns"], sta["hold"]])
        for group in ("clk", "WRCK"):
            for kind, source in (("worst", worst), ("reg to reg", reg)):
                if group in source:
                    p = source[group]
                    paths.append([f"flat_{variant}", group, kind, p["start"], p["end"],
                                  p["levels"], p["arrival"], p["slack"]])
        if sta["setup"] < 0:
            failed = True
        extra = sorted({u for u in sta["unconstrained"] if u != "core_clk"})
        if extra:
            print(f"flat_{variant}: unconstrained {' '.join(extra)}")
            failed = True
    print("Worst slack after synthesis, ps (setup at WC, hold at BC with ideal clocks)")
    print(table(["Build", "clk", "clk reg", "WRCK", "WRCK reg", "WRSTN recovery",
                 "TNS", "Hold"], rows))
    print()
    print("Worst setup paths at WC, ps")
    print(table(["Build", "Clock", "Kind", "Startpoint", "Endpoint", "Cells", "Arrival",
                 "Slack"], paths))

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
