"""Transparent clock unit tests on sq_tc, both directions."""

FILELISTS = ["rtl/common/files.f", "rtl/common/sva.f", "rtl/tc/files.f", "rtl/tc/sva.f"]

# The seconds corner waits close to one second of cycles in the simulator, so
# it runs as an entry of its own beside the quick cases.
QUICK = ["forwarding_both_directions", "burst_behind_host_frame", "age_limit",
         "timestamps_and_steps", "flushes", "buffer_limits", "mirrored_directions",
         "reset_clears", "shortest_rx_gap", "held_event_frames_back_to_back",
         "ipv4_fragments_keep_host_decision"]


def entry(name, testcase, **more):
    return dict(name=name, toplevel="sq_tc", sources=[], filelists=FILELISTS,
                test_module="test_tc", testcase=testcase, seed=1588, **more)


TESTS = [
    entry("tc_unit", QUICK),
    entry("tc_seconds", ["seconds_corner"], run_secs=480),
]
