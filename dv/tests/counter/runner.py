"""Saturating counter wrapper at the block's width and at a width a test can count through."""

FILELISTS = ["rtl/common/files.f", "rtl/common/sva.f"]

TESTS = [
    dict(
        name="counter_32",
        toplevel="sq_counter",
        sources=[],
        filelists=FILELISTS,
        parameters={"WIDTH": 32},
        test_module="test_counter",
        seed=1588,
    ),
    dict(
        name="counter_8",
        toplevel="sq_counter",
        sources=[],
        filelists=FILELISTS,
        parameters={"WIDTH": 8},
        test_module="test_counter",
        seed=1588,
    ),
]
