"""Top-level tests of the ordinary and boundary clock test builds."""

from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
TB = ["dv/tb/sq_tb_spi_dac.sv", "dv/tb/sq_tb_plant.sv", "dv/tb/sq_tb_serdes.sv",
      "dv/tb/sq_tb_loop.sv", "dv/tb/sq_tb_top.sv"]
ARGS = ["--timing", "-Wno-ZERODLY", "-Wno-BLKSEQ"]


def checker_lists(build_list):
    """sva.f of every unit whose files.f the build list pulls in, at any depth."""
    path = ROOT / build_list
    if not path.exists():
        return []
    lists = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line.startswith("-f "):
            continue
        nested = line[3:].strip()
        if nested.endswith("files.f"):
            sva = Path(nested).parent / "sva.f"
            if (ROOT / sva).exists():
                lists.append(str(sva))
        else:
            lists += checker_lists(nested)
    return lists


def entry(name, testcase, num_ports=1, module="test_top"):
    build_list = "rtl/sq_ptp_test.f"
    return dict(name=name, toplevel="sq_tb_top", sources=TB, test_module=module,
                filelists=[build_list] + checker_lists(build_list), extra_args=ARGS,
                parameters={"NUM_PORTS": num_ports}, testcase=testcase, seed=20261,
                extra_env={"SQ_BUILD_DIR": str(ROOT / "build" / name),
                           "SQ_BUILD_LIST": build_list})


TESTS = [
    entry("top_oc_slave", ["test_oc_slave_lock", "test_oc_relock_faults"]),
    entry("top_oc_slave_negative", ["test_oc_slave_lock_negative"]),
    entry("top_oc_master", ["test_oc_master_l2", "test_oc_master_udp", "test_oc_master_l2_an_off",
                            "test_oc_host_streams", "test_oc_domain_resets",
                            "test_oc_host_time_refused"]),
]
