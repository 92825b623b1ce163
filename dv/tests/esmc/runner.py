"""ESMC unit tests."""

FILELISTS = ["rtl/common/files.f", "rtl/esmc/files.f", "rtl/esmc/sva.f"]

TESTS = [
    {
        "name": "esmc_rx",
        "toplevel": "sq_esmc",
        "sources": [],
        "filelists": FILELISTS,
        "test_module": "test_esmc_rx",
        "seed": 8264,
    },
    {
        "name": "esmc_state",
        "toplevel": "sq_esmc",
        "sources": [],
        "filelists": FILELISTS,
        "test_module": "test_esmc_state",
        "seed": 781,
    },
    {
        "name": "esmc_tx",
        "toplevel": "sq_esmc",
        "sources": [],
        "filelists": FILELISTS,
        "test_module": "test_esmc_tx",
        "seed": 8809,
    },
    {
        "name": "esmc_jump",
        "toplevel": "sq_esmc",
        "sources": [],
        "filelists": FILELISTS,
        "parameters": {"PPS_PERIOD_NS": 32000},
        "test_module": "test_esmc_jump",
        "seed": 1588,
    },
]
