"""Transparent clock unit tests on sq_tc, both directions."""

TESTS = [
    dict(
        name="tc_unit",
        toplevel="sq_tc",
        sources=[],
        filelists=["rtl/common/files.f", "rtl/common/sva.f", "rtl/tc/files.f", "rtl/tc/sva.f"],
        test_module="test_tc",
        seed=1588,
    ),
]
