#!/usr/bin/env bash
# =============================================================================
# netlist_sim.sh : gate-level top-level tests under Icarus
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

root=$(pwd)
flow_home=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow directory}
venv=${VENV:-$root/build/venv}
block=${1:?usage: netlist_sim.sh BLOCK}
models=$flow_home/platforms/asap7/verilog/stdcell
export TMPDIR=/tmp
export PATH=$venv/bin:$PATH
value() { python3 scripts/block.py "$block" "$@"; }

# netlist, simulation top and tests of the block
pnr_work=$(value pnr.work)
nickname=$(value pnr.nickname)
dut=$(value top)
top=$(value netlist.top)
test_dir=$(value netlist.dir)
module=$(value netlist.module)
mapfile -t tests < <(value netlist.tests)
harness_top=$(value netlist.harness 2>/dev/null || true)
mapfile -t harness_sources < <(value netlist.harness_sources 2>/dev/null || true)
mapfile -t macro_models < <(value netlist.macro_models 2>/dev/null || true)
if [[ ${#tests[@]} -eq 0 ]]; then
  echo "no netlist tests for $block" >&2
  exit 1
fi

results=${PNR_RESULTS:-$root/$pnr_work/results/asap7/$nickname/default}
netlist=$(realpath -m "${NETLIST:-$results/1_2_yosys.v}")
work=$(realpath -m "${NETLIST_WORK:-$root/$pnr_work/netlist_sim}")

if [[ ! -f $netlist ]]; then
  echo "missing $netlist, run scripts/pnr.sh $block first" >&2
  exit 1
fi
mkdir -p "$work"

# =============================================================================
# Harness around the netlist
# =============================================================================
# A netlist that is not the simulation top itself has no parameters, so the
# overrides on the harness's instance of it are removed and the harness keeps
# the default build. Icarus takes no unpacked array parameters from the
# packages, so Yosys elaborates the harness with the netlist as a black box.
harness=
if [[ -n $harness_top ]]; then
  harness_src=$work/$(basename "$harness_top" .sv)_netlist.sv
  python3 - "$root/$harness_top" "$harness_src" "$dut" <<'EOF'
import re
import sys
text = open(sys.argv[1]).read()
text, count = re.subn(rf"{sys.argv[3]}\s*#\(.*?\)\s*u_dut", f"{sys.argv[3]} u_dut", text, flags=re.S)
if count != 1:
    sys.exit(f"{sys.argv[3]} instance u_dut not found in the harness")
open(sys.argv[2], "w").write(text)
EOF

  harness=$work/$(basename "$harness_top" .sv)_netlist.v
  yosys -q -l "$work/harness.log" -p "
    read_verilog -lib $netlist
    read_slang ${harness_sources[*]/#/$root/} $harness_src --top $top
    proc
    opt_clean
    write_verilog -noattr $harness"
fi

# =============================================================================
# Build and run, one simulation per test
# =============================================================================
# The simulation models of the block's macros come first in the list of
# extra sources, separated from the tests by "--".
python3 - "$root" "$work" "$netlist" "$models" "$top" "$test_dir" "$module" "$harness" \
  "${macro_models[@]/#/$root/}" -- "${tests[@]}" <<'EOF'
import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

root, work, netlist, models = (Path(p) for p in sys.argv[1:5])
top, test_dir, module, harness = sys.argv[5:9]
split = sys.argv.index("--", 9)
macro_models = [Path(p) for p in sys.argv[9:split]]
tests = sys.argv[split + 1:]
here = root / test_dir
sys.path.insert(0, str(here))
os.environ["PYTHONPATH"] = os.pathsep.join([str(here), os.environ.get("PYTHONPATH", "")])

runner = get_runner("icarus")
runner.build(
    sources=[*([Path(harness)] if harness else []), netlist, *macro_models, *sorted(models.glob("*RVT*.v")),
             models / "empty.v"],
    hdl_toplevel=top,
    build_dir=work,
    timescale=("1ns", "1ps"),
    always=True,
    log_file=work / "build.log",
)

rows = []
for test in tests:
    test_dir = work / test
    xml = test_dir / "results.xml"
    if xml.exists():
        xml.unlink()
    try:
        runner.test(
            test_module=module,
            hdl_toplevel=top,
            hdl_toplevel_lang="verilog",
            testcase=test,
            seed=1,
            build_dir=work,
            test_dir=test_dir,
            results_xml=str(xml),
            log_file=test_dir / "sim.log",
        )
    except Exception as error:
        rows.append((test, "ERROR", str(error).splitlines()[0]))
        continue
    verdict, message = "ERROR", "no result"
    if xml.exists():
        for case in ElementTree.parse(xml).getroot().iter("testcase"):
            if case.get("name", "").endswith(test):
                problem = case.find("failure")
                if problem is None:
                    problem = case.find("error")
                verdict = "PASS" if problem is None else "FAIL"
                message = "" if problem is None else (problem.get("message") or "").splitlines()[0]
    rows.append((test, verdict, message))

print()
print(f"Netlist  {netlist}")
print(f"{'Test':24}  Result")
print(f"{'-' * 24}  ------")
for test, verdict, message in rows:
    print(f"{test:24}  {verdict}  {message[:200]}")
sys.exit(0 if all(v == "PASS" for _, v, _ in rows) else 1)
EOF
