# =============================================================================
# test_core_check.py : builds and runs the core check per simulator
# =============================================================================

import json
import os
import shutil
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent.parent
BUILD = REPO / "build" / "model" / "core_check"
SOURCE = REPO / "dv" / "tb" / "mlb_tb_core.sv"

BUILDS = {
    "default": dict(NUM_CHAINS=8, CHAIN_LENGTH=16, WIDTH=16, NUM_FUNC_IN=32, NUM_FUNC_OUT=32),
    "odd":     dict(NUM_CHAINS=24, CHAIN_LENGTH=5, WIDTH=8, NUM_FUNC_IN=12, NUM_FUNC_OUT=20),
    "wide":    dict(NUM_CHAINS=16, CHAIN_LENGTH=9, WIDTH=12, NUM_FUNC_IN=40, NUM_FUNC_OUT=40),
}

SIMULATORS = ["icarus"]
if shutil.which("verilator"):
    SIMULATORS.append("verilator")


@pytest.mark.parametrize("simulator", SIMULATORS)
@pytest.mark.parametrize("build", sorted(BUILDS))
def test_core_check(simulator, build):
    params = BUILDS[build]
    build_dir = BUILD / f"{simulator}_{build}"
    runner = get_runner(simulator)
    build_args = ["-Wno-fatal"] if simulator == "verilator" else []
    runner.build(
        sources=[SOURCE],
        hdl_toplevel="mlb_tb_core",
        parameters=params,
        build_args=build_args,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="core_check",
        hdl_toplevel="mlb_tb_core",
        build_dir=build_dir,
        test_dir=HERE,
        results_xml=str(build_dir / "results.xml"),
        extra_env={
            "CORE_PARAMS": json.dumps(params),
            "CORE_FOUR_STATE": "1" if simulator == "icarus" else "0",
            "CORE_SEED": os.environ.get("CORE_SEED", "1"),
        },
    )
    assert get_results(results) == (1, 0)
