# Top-level failure cases

Each case found by a top-level test is listed here with its stimulus, the
result expected from the specification and the model, and what the RTL did.
A case stays open until the test that found it passes. Runs are made with
`python3 dv/run_tests.py -k top_oc` and `-k top_bc`. The diagnostic switch
`SQ_TOP_AN_OFF=1` turns auto-negotiation off on both ends, and a case says
when it was used. CI runs without it.

## Open

| case | stimulus | expected | observed | test |
| --- | --- | --- | --- | --- |
| TOP-8 | host set 1 s back and step of -1 ms while time is valid, set and step in one `TOD_CMD` write, a second request while the first is in flight, with `IRQ_MASK` = 0x40 | each refusal sets `IRQ_STATUS.TIME_REFUSED` and raises `irq` (interface specification, requests that meet) | the time of day is right in every case, the bit is never set and `irq` stays low | `test_oc_time_refused` |
| TOP-9 | cold start with the master's grid 3.5 to 7.1 ns from the block's `clk_ref` edges when TIME_ACQUIRE begins | LOCKED in one pass, no stage timeout (fault manager, Re-lock sequencer) | TIME_ACQUIRE times out (0x78, data 3) in 5 of 7 cold starts, because 0.2 ns per Sync interval cannot slew that much within `TIME_TIMEOUT` | `test_oc_cold_start_d9_p5300`, `_d13_p8000`, `_d17_p10700`, `_d2_p13300`, `_d11_p6100_long_fiber` |
| TOP-10 | any cold start, or a re-link from HOLDOVER | the master change that makes the port a recovery port is not a loss of the reference, and a clean run logs no code below 0x80 (fault manager, Event codes) | every acquisition logs 0xB0 and then 0x79 with data 0x104 (lost from HELPER_ACQUIRE, cause master change) and starts again | `test_oc_cold_start_one_pass` |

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
| TOP-11 | the model's receiver of the block's TX flagged an invalid code group at the first word after a link-up whenever the block's running disparity was positive, so `test_oc_master_negative_correction` failed when run after other tests | the receiver starts a link without a running disparity and takes it from the first code group that is valid for one disparity only, as a Clause 36 receiver does. The RTL was right | `test_oc_master_negative_correction` |
