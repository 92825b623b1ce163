"""DDMTD detector tests at the test build size (N = 2^8) and the product size, two ports."""

TESTS = [
    dict(
        name="dmtd_unit",
        toplevel="sq_dmtd_tb",
        sources=["dv/tests/dmtd/sq_dmtd_tb.sv"],
        filelists=["rtl/common/files.f", "rtl/dmtd/files.f", "rtl/dmtd/sva.f"],
        test_module="test_dmtd",
        parameters={"DMTD_LOG2N": 8},
        seed=2101,
    ),
    dict(
        name="dmtd_product",
        toplevel="sq_dmtd_noise_tb",
        sources=["dv/tests/dmtd/sq_dmtd_tb.sv", "dv/tests/dmtd/sq_dmtd_noise_tb.sv"],
        filelists=["rtl/common/files.f", "rtl/dmtd/files.f", "rtl/dmtd/sva.f"],
        test_module="test_dmtd_product",
        parameters={"DMTD_LOG2N": 14},
        extra_args=["--timing"],
        seed=2102,
    ),
]
