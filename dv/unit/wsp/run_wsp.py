#!/usr/bin/env python3
# ============================================================================
# run_wsp.py : build and run the mlb_wsp and mlb_wbr unit tests
# ============================================================================

import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = ROOT / "rtl"
sys.path.append(str(ROOT / "scripts"))

import jobs  # noqa: E402

SOURCES = [
    RTL / "mlb_pkg.sv",
    RTL / "mlb_wrap_if.sv",
    RTL / "mlb_racc_if.sv",
    RTL / "mlb_sync.sv",
    RTL / "mlb_clock_gate.sv",
    RTL / "mlb_wbr_cell.sv",
    RTL / "mlb_wbr.sv",
    RTL / "mlb_wsp.sv",
    RTL / "sva" / "mlb_wsp_chk.sv",
    RTL / "sva" / "mlb_wbr_chk.sv",
    HERE / "mlb_wsp_tb.sv",
]

# name: (NUM_FUNC_IN, NUM_FUNC_OUT, SAFE_IN, SAFE_OUT, PAR_PORT_EN, seed)
CONFIGS = {
    "par": (12, 12, 0xA5C, 0x3C9, 1, 1500),
    "serial": (5, 3, 0x15, 0x6, 0, 1501),
}


def run(name):
    num_in, num_out, safe_in, safe_out, par, seed = CONFIGS[name]
    build_dir = ROOT / "build" / "unit_wsp" / name
    parameters = {
        "NUM_FUNC_IN": num_in,
        "NUM_FUNC_OUT": num_out,
        "SAFE_IN": f"{num_in}'h{safe_in:x}",
        "SAFE_OUT": f"{num_out}'h{safe_out:x}",
        "PAR_PORT_EN": par,
    }
    env = {
        "MLB_NUM_FUNC_IN": str(num_in),
        "MLB_NUM_FUNC_OUT": str(num_out),
        "MLB_SAFE_IN": hex(safe_in),
        "MLB_SAFE_OUT": hex(safe_out),
        "MLB_PAR_PORT_EN": str(par),
    }
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES,
        hdl_toplevel="mlb_wsp_tb",
        build_dir=build_dir,
        parameters=parameters,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        hdl_toplevel="mlb_wsp_tb",
        test_module="test_mlb_wsp",
        test_dir=HERE,
        build_dir=build_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=env,
        results_xml=str(build_dir / "results.xml"),
    )
    return get_results(Path(results))


def run_config(name):
    return run(name)


def main():
    os.environ["PATH"] = f"{Path(sys.executable).parent}:{os.environ['PATH']}"
    return jobs.unit_main(__file__, CONFIGS, run_config, ROOT / "build" / "unit_wsp")


if __name__ == "__main__":
    sys.exit(main())
