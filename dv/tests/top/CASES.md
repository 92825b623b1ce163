# Top-level failure cases

Each case found by a top-level test is listed here with its stimulus, the
result expected from the specification and the model, and what the RTL did.
A case stays open until the test that found it passes. Runs are made with
`python3 dv/run_tests.py -k top_oc` and `-k top_bc`. The diagnostic switch
`SQ_TOP_AN_OFF=1` turns auto-negotiation off on both ends, and a case says
when it was used. CI runs without it.

## Open

None. Every top-level test passes with the reset configuration.

## Closed

| case | what it was | closed by | test that passes now |
| --- | --- | --- | --- |
| TOP-1 | auto-negotiation restarted in IDLE_DETECT and the link never came up | the model's link partner cut a `/C/` ordered set in half when it went to idles. It now finishes the set (IEEE 802.3, Figure 36-5), and the RTL was right | `test_oc_master_l2`, `test_oc_master_udp`, `test_oc_host_streams`, `test_oc_domain_resets`, `test_oc_slave_lock` with auto-negotiation on |
| TOP-2 | a `TOD_NS` read latched the time of the setup cycle, not the access cycle | the interface specification now names the setup cycle. The tests require it exactly, with no residual at the next PPS edge and every snapshot of a master run on the anchored count | `test_oc_master_l2`, `test_oc_master_udp` (residual 0 ns) |
| TOP-3 | a cold start never left TIME_ACQUIRE, because the 545.7 ns left by the coarse set was below the old `STEP_THRESHOLD` (1,024 ns) and slewed too slowly | `STEP_THRESHOLD` resets to 64 ns, so the offset is stepped out | `test_oc_slave_lock` (LOCKED 86,483 cycles after reset) |
| TOP-4 | LOCKED was lost every few Sync intervals through servo saturation (0x60) and lock loss (0x79) | new loop gains and slew limit of the test build | `test_oc_slave_lock` (LOCKED at 64 of 64 polls, no fault event), `test_oc_relock_faults` (clean run without events) |
| TOP-5 | `BITSLIDE` read (9 + 16) mod 20 = 5 after a re-link that needed 16 slips from no slip | the SerDes now keeps its slip count across a loss of signal and a link-up, so after the re-link the block needs only 7 more pulses and 16 is the right count. The model was changed to that rule and the RTL was right | `test_oc_relock_faults` (`BITSLIDE` 16, PPS mean -2.0 ps after the re-link) |
| TOP-6 | an rx-domain reset restarted the block's count while the SerDes kept 17 slips, so every later t4 was 13.6 ns late | the SerDes now restarts its count and returns to no slip while `rst_rx` is high, so the block aligns again from zero. The model was changed and the RTL was right | `test_oc_domain_resets` (`BITSLIDE` 17 before and after, t4 within 1 ns) |
| TOP-7 | in the BC build both DAC codes ran to a rail and the sequencer alternated HELPER_ACQUIRE and MAIN_ACQUIRE for the whole run | a testbench fault: `Env.connect()` read `rx_locked` back to set a port's bit, and a cocotb write is only seen after the next write phase, so connecting port 1 right after port 0 left port 0's recovered clock free-running 50 ppm fast, beyond the DAC range. The lock mask is now kept in Python. The test's second master also lost to the block's own dataset on priority1 (IEEE 1588-2019, 9.3.4) and now differs from the first on priority2. The RTL was right | `test_bc_failover` (LOCKED on port 0 208,527 cycles after link-up, port 1 MASTER, failover step -6.7 ps) |
| TOP-8 | a refused host set or step (backward while valid, set and step in one `TOD_CMD` write, a request while another is in flight) left `IRQ_STATUS.TIME_REFUSED` clear and `irq` low | the fault manager now takes `host_refused` of the time of day into IRQ_STATUS bit 6 | `test_oc_time_refused` (all 8 refusals set the bit, 4 accepted requests leave it clear) |
| TOP-9 | a cold start with 3.5 to 7.1 ns of sub-cycle offset at TIME_ACQUIRE timed out there (0x78), because 0.2 ns per Sync interval could not slew it within the 16-interval `TIME_TIMEOUT` | a 9 ns step limit in TIME_ACQUIRE, a time timeout restarted by the servo's slew progress, and a `TIME_TIMEOUT` reset of 62 intervals | `test_oc_cold_start_*` (7 of 7 in one pass, LOCKED 30,399 to 144,534 cycles after acquisition began) |
| TOP-10 | every acquisition logged 0x79 (lost from HELPER_ACQUIRE, cause master change) for the master change that made the port a recovery port, and started again | the sequencer ignores a master change on `ref_port` in the cycle after an acquisition starts | `test_oc_cold_start_one_pass`, `test_oc_relink_stale_delay` (no 0x79 after the re-link) |
| TOP-11 | the model's receiver of the block's TX flagged an invalid code group at the first word after a link-up whenever the block's running disparity was positive, so `test_oc_master_negative_correction` failed when run after other tests | the receiver starts a link without a running disparity and takes it from the first code group that is valid for one disparity only, as a Clause 36 receiver does. The RTL was right | `test_oc_master_negative_correction` |
