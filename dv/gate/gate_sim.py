#!/usr/bin/env python3
"""Top-level tests on the synthesized netlist of the OC test build."""

import json
import os
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top"))

import sim  # noqa: E402
from runner import ARGS, TB  # noqa: E402

DESIGN = "oc_test"
NETLIST = ROOT / "build" / f"syn_{DESIGN}" / "results" / "ihp-sg13g2" / DESIGN / "base" / "1_2_yosys.v"
LIBERTY = Path(os.environ["FLOW_HOME"]) / "platforms" / "ihp-sg13g2" / "lib" / "sg13g2_stdcell_typ_1p20V_25C.lib"
SRAM = Path(os.environ["PDK_ROOT"]) / "ihp-sg13g2" / "libs.ref" / "sg13g2_sram" / "verilog"
CELLS = sim.BUILD / "gate" / "sg13g2_cells.v"
PUBLIC = ROOT / "dv" / "gate" / "sq_gate_public.vlt"
BUILD_DIR = sim.BUILD / "gate_oc_test"
FIGURES = BUILD_DIR / "gate_figures.json"
CYCLE_NS = 16

# test and the name of the results file it writes
TESTS = [
    ("test_oc_master_l2", "oc_master_l2"),
    ("test_oc_slave_lock", "oc_slave_lock"),
]

# The machine is shared with layout runs, so synthesis and the C++ build get
# at most four cores.
JOBS = int(os.environ.get("SQ_GATE_JOBS", "4"))
TIME_LIMIT = int(os.environ.get("SQ_GATE_TIME_LIMIT", "3600"))

# cocotb builds with --public-flat-rw, which keeps every net of the netlist
# as a VPI variable, and that build had not finished after 40 minutes. It is
# switched off again here, and the .vlt file opens the testbench signals the
# tests use.
BUILD_ARGS = ARGS + [
    "+define+FUNCTIONAL",
    "-Wno-PINNOTFOUND",
    "-Wno-lint",
    "-Wno-style",
    "--no-public-flat-rw",
]


def synthesize():
    subprocess.run(["make", "-f", str(Path(os.environ["FLOW_HOME"]) / "Makefile"),
                    "DESIGN_CONFIG=syn/config.mk", f"DESIGN={DESIGN}", f"NUM_CORES={JOBS}", "synth"],
                   cwd=ROOT, check=True)
    if not NETLIST.is_file() or NETLIST.stat().st_size == 0:
        raise SystemExit(f"gate_sim.py: {NETLIST} missing")


def cell_models():
    # Verilator takes no UDPs, so the cells come from their Liberty functions.
    CELLS.parent.mkdir(parents=True, exist_ok=True)
    subprocess.run(["yosys", "-q", "-p",
                    f"read_liberty -ignore_miss_func {LIBERTY}; write_verilog -noattr {CELLS}"],
                   check=True)


def update_figures(**values):
    figures = json.loads(FIGURES.read_text()) if FIGURES.exists() else {}
    figures.update(values)
    FIGURES.write_text(json.dumps(figures, indent=2))


def build_and_test():
    """Child process: one Verilator build, then each test in its own simulator run."""
    import cocotb_tools.runner
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = JOBS

    runner = cocotb_tools.runner.get_runner("verilator")
    # The netlist has no parameters, so the testbench's overrides are dropped
    # with a warning. The netlist carries the same values.
    sources = [PUBLIC, CELLS, SRAM / "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v",
               SRAM / "RM_IHPSG13_2P_1024x32_c2_bm_bist.v",
               SRAM / "RM_IHPSG13_2P_1024x16_c2_bm_bist.v", NETLIST] + [ROOT / s for s in TB]
    start = time.time()
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel="sq_tb_top",
        includes=[str(ROOT / "rtl" / "common")],
        build_dir=str(BUILD_DIR),
        build_args=sim.VERILATOR_ARGS + BUILD_ARGS,
        timescale=("1ns", "1fs"),
    )
    built = time.time()

    # Verilator leaves its output alone when no input changed, so then there
    # is no Verilator time to give.
    verilated = (BUILD_DIR / "Vtop.mk").stat().st_mtime
    update_figures(verilate_s=round(verilated - start) if verilated >= start else None,
                   build_s=round(built - start),
                   cpp_files=len(list(BUILD_DIR.glob("Vtop*.cpp"))))

    failed = []
    for test, result_name in TESTS:
        (BUILD_DIR / f"results_{result_name}.json").unlink(missing_ok=True)
        started = time.time()
        results = runner.test(
            hdl_toplevel="sq_tb_top",
            test_module="test_top",
            build_dir=str(BUILD_DIR),
            test_dir=str(ROOT / "dv" / "tests" / "top"),
            seed=20261,
            testcase=[test],
            extra_env={"SQ_ROOT": str(ROOT), "SQ_BUILD_DIR": str(BUILD_DIR),
                       "SQ_BUILD_LIST": "rtl/sq_ptp_test.f"},
            results_xml=str(BUILD_DIR / f"results_{test}.xml"),
        )
        wall = time.time() - started
        try:
            sim.check_results(results)
        except RuntimeError as error:
            print(error)
            failed.append(test)
            continue
        properties = {p.get("name"): p.get("value") for p in ET.parse(results).iter("property")}
        cycles = float(properties["sim_time_duration"]) / CYCLE_NS
        measured = json.loads((BUILD_DIR / f"results_{result_name}.json").read_text())
        update_figures(**{test: dict(wall_s=round(wall), simulated_cycles=round(cycles),
                                     cycles_per_second=round(cycles / wall),
                                     test_cycles_per_second=round(measured["cycles_per_second"]))})
    if failed:
        raise SystemExit(f"gate_sim.py: failed on the netlist: {', '.join(failed)}")


def run_child():
    # Own process group, so a time-out takes the simulator down with it.
    child = subprocess.Popen([sys.executable, __file__, "--child"], start_new_session=True)
    try:
        code = child.wait(timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        os.killpg(child.pid, signal.SIGKILL)
        child.wait()
        raise SystemExit(f"gate_sim.py: build and tests not done after {TIME_LIMIT} s")
    if code:
        raise SystemExit(f"gate_sim.py: build or tests failed ({code})")


def main():
    if sys.argv[1:] == ["--child"]:
        build_and_test()
        return

    start = time.time()
    synthesize()
    synthesized = time.time()
    cell_models()

    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    FIGURES.unlink(missing_ok=True)
    update_figures(synth_s=round(synthesized - start))
    run_child()
    print(f"gate-sim passed: {FIGURES.read_text()}")


if __name__ == "__main__":
    main()
