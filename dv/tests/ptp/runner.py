"""Frame engine tests."""

FILELISTS = ["rtl/common/files.f", "rtl/ptp/files.f", "rtl/ptp/sva.f"]

TESTS = [
    {
        "name": "ptp_rx",
        "toplevel": "sq_ptp_rx",
        "sources": [],
        "filelists": FILELISTS,
        "test_module": "test_ptp_rx",
    },
    {
        "name": "ptp_rx_ipv6",
        "toplevel": "sq_ptp_rx",
        "sources": [],
        "filelists": FILELISTS,
        "test_module": "test_ptp_rx_ipv6",
    },
    {
        "name": "ptp_engine",
        "toplevel": "sq_ptp_engine",
        "sources": [],
        "filelists": FILELISTS,
        "test_module": "test_ptp_engine",
    },
    {
        "name": "ptp_engine_ipv6",
        "toplevel": "sq_ptp_engine",
        "sources": [],
        "filelists": FILELISTS,
        "test_module": "test_ptp_ipv6",
    },
    {
        "name": "ptp_engine_snapshot",
        "toplevel": "sq_ptp_engine",
        "sources": [],
        "filelists": FILELISTS,
        "test_module": "test_ptp_snapshot",
    },
    {
        "name": "ptp_engine_masters",
        "toplevel": "sq_ptp_engine",
        "sources": [],
        "filelists": FILELISTS,
        "test_module": "test_ptp_masters",
    },
    {
        "name": "ptp_engine_records",
        "toplevel": "sq_ptp_engine",
        "sources": [],
        "filelists": FILELISTS,
        "test_module": "test_ptp_records",
    },
    {
        "name": "ptp_slave_ties",
        "toplevel": "sq_ptp_slave",
        "sources": [],
        "filelists": FILELISTS,
        "test_module": "test_ptp_slave_ties",
    },
]
