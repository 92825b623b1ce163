#!/usr/bin/env python3
"""OC master L2 top-level test on the synthesized netlist of the OC test build."""

import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top"))

import cocotb_tools.runner  # noqa: E402
import sim  # noqa: E402
from runner import ARGS, TB  # noqa: E402

# The netlist build is large, so it gets two compile jobs to leave the
# machine's cores to the layout runs.
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

DESIGN = "oc_test"
NETLIST = ROOT / "build" / f"syn_{DESIGN}" / "results" / "ihp-sg13g2" / DESIGN / "base" / "1_2_yosys.v"
LIBERTY = Path(os.environ["FLOW_HOME"]) / "platforms" / "ihp-sg13g2" / "lib" / "sg13g2_stdcell_typ_1p20V_25C.lib"
SRAM = Path(os.environ["PDK_ROOT"]) / "ihp-sg13g2" / "libs.ref" / "sg13g2_sram" / "verilog"
CELLS = sim.BUILD / "gate" / "sg13g2_cells.v"
NAME = "gate_oc_master_l2"


def main():
    # netlist of the test build, made by the flow if it is out of date
    subprocess.run(["make", "-f", str(Path(os.environ["FLOW_HOME"]) / "Makefile"),
                    "DESIGN_CONFIG=syn/config.mk", f"DESIGN={DESIGN}", "synth"],
                   cwd=ROOT, check=True)
    if not NETLIST.is_file():
        raise SystemExit(f"gate_sim.py: {NETLIST} missing")

    # Verilator takes no UDPs, so the cells come from their Liberty functions.
    CELLS.parent.mkdir(parents=True, exist_ok=True)
    subprocess.run(["yosys", "-q", "-p",
                    f"read_liberty -ignore_miss_func {LIBERTY}; write_verilog -noattr {CELLS}"],
                   check=True)

    # The netlist has no parameters, so the overrides of the testbench are
    # dropped with a warning. The netlist carries the same values.
    build_list = "rtl/sq_ptp_test.f"
    sim.run(
        name=NAME,
        toplevel="sq_tb_top",
        sources=[str(CELLS), str(SRAM / "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v"),
                 str(SRAM / "RM_IHPSG13_2P_1024x32_c2_bm_bist.v"), str(NETLIST)] + TB,
        test_module="test_top",
        test_dir=str(ROOT / "dv" / "tests" / "top"),
        extra_args=ARGS + ["+define+FUNCTIONAL", "-Wno-PINNOTFOUND", "-Wno-lint", "-Wno-style"],
        testcase=["test_oc_master_l2"],
        seed=20261,
        extra_env={"SQ_BUILD_DIR": str(sim.BUILD / NAME), "SQ_BUILD_LIST": build_list},
    )
    print(f"{NAME}: passed")


if __name__ == "__main__":
    main()
