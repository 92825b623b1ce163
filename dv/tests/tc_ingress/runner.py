"""Transparent clock writer, at the block's buffer size and at a small one that wraps often."""

FILELISTS = ["rtl/common/files.f", "rtl/tc/files.f", "rtl/tc/sva.f"]

TESTS = [
    dict(name=f"tc_ingress_{words}", toplevel="sq_tc_ingress", sources=[], filelists=FILELISTS,
         parameters={"ADDR_W": addr_w}, test_module="test_tc_ingress", seed=1588)
    for words, addr_w in ((1024, 10), (64, 6))
]
