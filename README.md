# Shangqiu-PTP

Shangqiu-PTP is a time-transfer and servo subsystem for one or two 1000BASE-X
ports, written in Verilog-2005. It runs the IEEE 1588-2019 protocol in
hardware, measures the phase of the recovered clock with a dual-mixer time
difference (DDMTD) detector, and steers a VCXO through SPI DACs so that the
reference clock, the time of day and the PPS output follow the link master.
The ordinary clock (one port) and the boundary clock (two ports) are built
from one source. The `ID` register reads 0x53510100, which is block
identifier 0x5351 and release 1.0. Since that release the frame engine has
gained PTP over UDP/IPv6, every port carries the Ethernet
synchronization messaging channel (ESMC) of ITU-T G.8264 with the quality
levels of ITU-T G.781 option I, and the boundary clock can work as an
end-to-end transparent clock between its two ports.

The hierarchy, with the instance name, the module and the top-level ports
of each unit:

```
sq_ptp_top
 +-- g_port[p].u_port   sq_ptp_port      one per port
 |    +-- u_pcs         sq_pcs           <=> serdes_tx_data, serdes_rx_data, serdes_rx_bitslip
 |    +-- u_mac         sq_mac
 |    +-- u_engine      sq_ptp_engine
 |    +-- u_esmc        sq_esmc
 +-- u_host_tx          sq_host_tx       <== s_axis_*
 +-- u_host_rx          sq_host_rx       ==> m_axis_*
 +-- u_tod              sq_tod           ==> pps_out, <== ext_event_in
 +-- u_xr_arbiter       sq_xr_arbiter
 +-- u_delay            sq_delay_engine
 +-- u_dmtd             sq_dmtd          <== clk_ref, clk_rx, clk_dmtd
 +-- u_servo            sq_servo         ==> main_dac_*, helper_dac_*
 +-- u_port_sel         sq_port_sel
 +-- u_fault            sq_fault_mgr     ==> irq
 +-- u_regs             sq_regs          <=> s_apb_*
 +-- g_tc.u_tc          sq_tc            two-port build only
```

The path that recovers time, for the recovery port p:

```
 serdes_rx_data[p] --> u_pcs --GMII RX, bit-slide--> u_mac --RX frames, timestamps--> u_engine
                                                       ^                                |
                                                       | DDMTD phase                    | exchange records
                                                       |                                v
 clk_ref, clk_rx[p], clk_dmtd ----------------------> u_dmtd                      u_xr_arbiter
                                                       |                                |
                                                       | tags, phase                    v
                                                       v              offset
           main_dac_*, helper_dac_* <------------- u_servo <-------------------------- u_delay
                                                    |    ^                              |
                                               step |    | stage, loop modes            | coarse set
                                                    |    |                              v
                                                    +----|------------------------> u_tod --> pps_out
                                                         |
                        u_port_sel --recovery port--> u_fault
```

The other connections between the units:

| from | to | what |
| --- | --- | --- |
| `u_engine` of each port | `u_mac` of the port | PTP frames with their TX tags |
| `u_mac` of each port | `u_engine` of the port | TX completions (timestamp or abort) |
| `u_mac` of each port | `u_pcs` of the port | GMII TX lanes, sent on `serdes_tx_data[p]` |
| `u_host_tx` | `u_mac` of each port | host TX frames |
| `u_mac` of each port | `u_host_rx` | RX frames with their status |
| `u_engine` of each port | `u_host_rx` | the decision to keep or drop each RX frame, low for a PDU that `u_esmc` accepts |
| `u_esmc` of each port | `u_mac` of the port | ESMC PDUs, after PTP frames and before host frames |
| `u_mac` of each port | `u_tc` | RX frames with their status and RX timestamp |
| `u_tc` | `u_mac` of the other port | forwarded PTP frames, after ESMC and before host frames, with their correctionField updated |
| `u_mac` of each port | `u_tc` | the selection of a forwarded frame and the time of its SFD |
| `u_tc` | `u_regs`, `u_fault` | forwarding counters and last residence, drop interrupt |
| `u_esmc` of each port | `u_port_sel`, `u_fault` | eligibility, received QL, ESMC fault events |
| `u_fault` | `u_esmc` of each port | block QL, and when to forward the locked port's extended QL TLV |
| `u_engine` of each port | `u_port_sel` | Announce records, Sync seen and Sync pairs by source |
| `u_port_sel` | `u_engine` of each port | port state, parent port identity, the dataset to announce |
| `u_port_sel` | `u_delay` | clear of a port's stored delay and windows |
| `u_port_sel` | `u_fault` | recovery port and master loss, master and UTC offset changes |
| `u_fault` | `u_port_sel` | locked |
| `u_fault` | `u_servo` | stage, loop modes, engage pulses, holdover, step permission |
| `u_fault` | `u_tod` | walk to the edge grid |
| `u_servo` | `u_fault` | loop errors, saturation, frequency memory valid, slew progress |
| `u_dmtd` | `u_fault` | channel lost, glitch |
| `u_delay` | `u_servo`, `u_fault` | offset, outlier flag, delay events |
| `u_tod` | `u_mac`, `u_delay`, `u_fault`, `u_regs` | time of day and step epoch |
| `u_regs` | every unit | active configuration |
| `u_regs` | `u_tod` | host set and step |
| `u_regs` | `u_fault` | event log pop, W1C of the interrupt status |
| every unit | `u_fault` | its events |
| every unit | `u_regs` | status and counters |

Every unit runs on `clk_ref` except the receive side of each PCS and MAC
(`clk_rx[p]`) and the DDMTD samplers (`clk_dmtd`). The receive crossing, with
its CDC FIFO and the binder that pairs each frame with its RX timestamp, is
inside `u_mac`.

## Features

Each item is done by the RTL and checked by a test of `make test`.

- 1000BASE-X PCS with 8b/10b, comma alignment by SerDes bit-slip with the
  bit-slide reported, Clause 36 synchronization and receive state machines,
  Clause 37 auto-negotiation and error counters. The transmitter sends
  idle while its domain is in reset.
- MAC with a 16-bit datapath, CRC-32, padding, a frame-level TX arbiter, RX
  statistics, and TX and RX timestamps at the SFD. RX timestamps use the
  DDMTD phase and the bit-slide for sub-cycle precision and are bound to
  their frames by an SFD event number.
- PTP frame engine per port: Sync, Follow_Up, Delay_Req, Delay_Resp and
  Announce over Ethernet, UDP/IPv4 and UDP/IPv6, two-step, master and slave
  sides. Over IPv6 every frame carries a UDP checksum, received frames are
  checked against the checksum and the length rules of the interface
  specification, and failures are counted. Every frame is built from the
  values of one cycle. The builder takes a snapshot of its message,
  configuration and dataset fields, and while the block's own dataset is in
  force, port selection drives that dataset from the configuration of the
  same cycle. A register commit or a failover in the middle of a frame
  therefore never mixes old and new values.
- ESMC on every port: information PDUs once per interval and event PDUs on
  each change of the transmit QL (QL-DNU while the port is the recovery
  port, the block QL of the sequencer stage otherwise), at most 10 PDUs per
  PPS period with the tenth kept for QL-DNU, the extended QL TLV forwarded
  or originated, PDU parsing at line rate with format errors counted, the
  received QL with its timeout, and, with qualification on, eligibility with
  a minimum QL and a wait-to-restore time. An ineligible port never becomes
  the recovery port, and the loss of eligibility of the recovery port fails
  over or goes to holdover like a master loss. Every enable resets to off.
- Transparent clock in the two-port build (`TC_CTRL.MODE`, reset boundary):
  PTP frames to the primary group of each transport, of any domain, are
  stored and forwarded from each port to the other, and each Sync and
  Delay_Req leaves with the residence time added to its correctionField
  (saturating) and its UDP checksum updated incrementally. Both ports then
  decide as ports of a slave-only clock, so the block sends no Sync,
  Follow_Up, Announce or Delay_Resp of its own and still locks to the best
  master on either port. Frames stepped over, with an invalid timestamp,
  older than the maximum residence, or caught by an egress link loss or a
  commit of boundary mode are dropped whole and counted, never sent with a
  wrong correction. Each direction holds up to 32 frames in 2 KB, a 1024 x 16
  SRAM macro, with each frame's metadata stored beside it in the buffer.
- Time of day with 48-bit seconds, 30-bit nanoseconds and a 16-bit fraction,
  rate trim, whole-cycle steps and sets, PPS output and external event
  capture.
- DDMTD phase detector with per-channel deglitchers, delay engine with fixed
  delays, fiber asymmetry and median outlier rejection, and three PI loops
  (helper, main and time) with anti-windup, DAC clamps and a frequency
  memory.
- IEEE 1588-2019 port state machines with foreign-master tables and the
  dataset comparison on one time-shared comparator, a staged re-lock
  sequencer that locks from a cold start in one pass, lock detectors and an
  event log with interrupts.
- APB registers with double-buffered configuration and a sticky status bit
  for a refused host time set or step, and AXI4-Stream host streams with
  store-and-forward FIFOs.
- Clock-domain crossings behind common wrappers (level synchronizer, pulse,
  held-word handshake, Gray-coded async FIFO with a reset handshake). A
  power-on reset (`rst_por`) clears them at power-up, and after that, for
  every order and overlap of the domain resets, none of them delivers a
  word, pulse or FIFO entry twice or one that was not sent.

## Using it

| build | file list | parameters |
| --- | --- | --- |
| ordinary clock | `rtl/sq_ptp_oc.f` | product |
| boundary clock | `rtl/sq_ptp_bc.f` | product |
| test builds | `rtl/sq_ptp_test.f`, with `NUM_PORTS` 1 or 2 from the test runner | DDMTD divisor 2^8, Sync interval 4,096 cycles, PPS period 64,000 ns |

Every clock domain has its own synchronous reset (`rst_ref`, `rst_rx[p]`,
`rst_dmtd`), and `rst_por` is the power-on reset. At power-up `rst_por` is
asserted together with the domain resets and released before them, as the
interface specification describes under Resets. The ports, registers,
resets and timing are given in the interface specification and the design
in the architecture, both in `doc/`.

The C header `sw/sq_ptp_regs.h` is generated from the register tables by
`sw/gen_regs.py`.

## Checks

The test command is:

```
make lint test coverage elab formal mutants
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both shipped builds, and the register header against the register tables |
| `make test` | every cocotb unit and top-level test on Verilator, with the bound assertions of every unit on, collecting line, branch and covergroup coverage |
| `make coverage` | merges the coverage of the last `make test` and fails below 90 % of the RTL's lines or branches, or on a cover point that is not hit and not listed in `dv/coverage_known_misses.txt` |
| `make elab` | reads both builds with Yosys and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make formal` | runs every SymbiYosys task in `dv/formal` and fails on a failed, undecided or timed-out one |
| `make mutants` | runs the 49 rows of `dv/mutants/mutants.csv`, each a one-line fault in a copy of the tree run against its unit test, and fails on a row that survives unless it is proved equivalent (`dv/mutants/known_survivors.txt`) |

`.ci/run` installs what these need (tshark, ccache, cocotb) and runs the same
targets. On four cores or more `make formal` runs beside the others, because
most of its proof tasks use one core each, and on fewer cores it runs after
them.
`make synth` synthesizes and times both tops, `make pnr` lays the block out
unit by unit (it is past 40,000 cells, so no whole-top layout is made) and
checks each routed unit at the slow and fast corners, and
`make gate` runs the gate-level checks (`make gate-sim` and
`make gate-reset`). These three are not part of the test command.

## Results

The top-level figures are measured in the test build (DDMTD divisor 2^8, so
one detector LSB is 62.5 ps, and a Sync interval of 4,096 cycles) by the
top-level tests of `make test`, from one run of each test on fixed seeds.

| requirement | target | measured | make target |
| --- | --- | --- | --- |
| lock accuracy, PPS time error against the model master | within +/-150 ps mean and 100 ps RMS over 64 Sync intervals after lock, from a +/-2 ppm initial VCXO offset | 12.2 ps mean and 31.3 ps RMS over 65 PPS edges with the VCXO at +2 ppm and the helper at -1.5 ppm, and 21.3 ps mean and 36.8 ps RMS over 65 edges with the VCXO at -2 ppm and the helper at +1.5 ppm. Each run holds a seconds rollover and a sequenceId wrap | `make test` (`top_oc_slave`, `test_oc_slave_lock`; `top_oc_slave_negative`, `test_oc_slave_lock_negative`) |
| lock accuracy over UDP/IPv6 | as above | 17.3 ps mean, 27.7 ps RMS over 65 PPS edges, with a seconds rollover and a sequenceId wrap inside the run | `make test` (`top_ipv6_slave`, `test_ipv6_slave_lock`) |
| re-lock after a link drop and re-link with a changed bit-slide | back inside the lock bound within 32 Sync intervals, time never backwards | with the VCXO at +2 ppm, OC 13.9 Sync intervals (bit-slide 9 to 16) with a PPS mean of -2.5 ps afterwards, and BC 10.1 intervals (bit-slide 12) with 4.7 ps. With the VCXO at -2 ppm, OC 10.1 intervals (bit-slide 2 to 9) with -4.4 ps. Time never decreased | `make test` (`top_oc_slave`, `test_oc_relock_faults`; `top_bc_service`, `test_bc_relink`; `top_oc_slave_negative`, `test_oc_slave_lock_negative`) |
| fault detection: corrupt CRC, lost Follow_Up, sequence gap, timestamp outlier, DDMTD glitch, master loss | each detected and logged within two Sync intervals (131 us), zero events in the clean run | 1.3 us, 66.9 us, 1.4 us, 2.8 us, 2.8 us and 99.7 us; no event in the clean run | `make test` (`top_oc_slave`, `test_oc_relock_faults`) |
| boundary-clock failover step | no time step larger than one detector LSB (62.5 ps) | mean `clk_ref` phase step -15.3 ps, PPS step -14.4 ps; largest change of time error 0.027 ps between two `clk_ref` edges and 27.8 ps between two PPS edges, against a bound of one LSB plus the link noise (147.4 ps); no step of the time of day | `make test` (`top_bc_failover`, `test_bc_failover`) |
| ESMC: holdover when the master's QL falls to QL-DNU or its PDUs stop (OC, qualification on) | within two Sync intervals, the receive timeout between 4 and 5 PPS periods | For QL-DNU PDUs 43, 3,992, 7,992 and 15,992 cycles after the decision that an Announce starts, both fault records came 0.005 and HOLDOVER 0.031 to 0.058 Sync intervals after the PDU. With the PDUs stopped, the timeout came 4.31 PPS periods after the last PDU and HOLDOVER 0.059 intervals later. Re-lock took 5.0 to 6.0 intervals after a usable QL returned | `make test` (`top_esmc_slave`, `test_esmc_oc_slave`) |
| ESMC: re-lock with ESMC and qualification on at the reset values of the timers | within 32 Sync intervals, as the re-lock target | 10.05 Sync intervals (bit-slide 16), PPS mean 16.4 ps afterwards; 13.92 intervals when the first PDU arrives 1,992 cycles after the first Announce | `make test` (`top_esmc_slave`, `test_esmc_oc_slave`) |
| ESMC: BC failover on a QL below the minimum, and return | no step larger than one detector LSB, return only after the wait-to-restore | `clk_ref` phase step -24.9 ps, PPS step -22.9 ps; eligible again 3 PPS ticks (2.874 periods) after the QL returned, with `WAIT_TO_RESTORE` 3 | `make test` (`top_esmc_bc_failover`, `test_esmc_bc_failover`) |
| ESMC: rate limit | at most 10 PDUs per PPS period, the tenth kept for QL-DNU | 9 PDUs per period under a QL that changes every 250 cycles, the final QL at the next tick; after a failover behind the ninth PDU, QL-DNU 49 cycles after the link drop as the tenth | `make test` (`top_esmc_bc_failover`, `test_esmc_bc_failover`) |
| change of recovery port before the first lock, to a master 24 ns behind the time already set | lock or holdover within the sequencer bound, time never backwards | LOCKED after 488,497 cycles (119.3 Sync intervals, slewing) against the bound of 798,915 for that slew, no backward step | `make test` (`top_bc_behind`, `test_bc_failover_behind_before_lock`) |
| transparent clock: residence added to each forwarded Sync and Delay_Req, in the master's time scale | while LOCKED, per ingress port and window, the error against the model's exact residence has a mean within +/-50 ps and an RMS of at most 60 ps, and no message is off by more than +/-250 ps | on revision 08bd204, mean, RMS and largest error per ingress port (port 0; port 1): Layer 2 6.5, 32.4, 89.0 ps; -2.1, 40.0, 68.8 ps. After the master moved to port 1 10.6, 36.9, 67.3 ps; -5.7, 36.8, 98.7 ps. UDP/IPv4 6.6, 37.4, 96.2 ps; 10.2, 39.5, 100.8 ps. UDP/IPv6 18.9, 38.5, 98.6 ps; 21.0, 37.2, 84.3 ps. The spread is the RX timestamp error of the test build (62.5 ps detector steps, 20 ps of link noise) | `make test` (`top_tc_l2`, `top_tc_udp`) |
| transparent clock: a model slave behind the block, from forwarded messages only | within +/-150 ps mean and 100 ps RMS over 64 Sync intervals | on revision 08bd204, Layer 2 -6.2 ps mean, 26.6 ps RMS; UDP/IPv4 2.2 and 22.2 ps; UDP/IPv6 -0.1 and 23.0 ps | `make test` (`top_tc_l2`, `top_tc_udp`) |
| transparent clock: the block's own lock, failover and fault targets in transparent mode | as in boundary mode | PPS 11.1 ps mean and 30.0 ps RMS over Layer 2, 9.2/35.8 ps over UDP/IPv4, -10.5/13.0 ps over UDP/IPv6, locked with the block's own dataset better than the master's; a master moved to the other port failed over with a -0.2 ps phase step and a -1.9 ps PPS step; steps, link losses, mode commits and resets of each domain in mid-frame dropped whole frames only, each counted | `make test` (`top_tc_l2`, `top_tc_udp`, `top_tc_f_faults`) |
| transparent clock: both directions at line rate | the 19-frame burst during a maximum-length host frame forwarded whole and in order | five of six bursts held all 19 frames at once, every frame forwarded whole and in order; under 24 Sync intervals of line-rate overload 14 of 2,181 frames toward port 0 were dropped whole and counted, none in part; a burst of 48 frames at the shortest spacing that the PCS accepts was forwarded whole and in order | `make test` (`top_tc_x_frames`) |
| re-lock sequencer bound | lock or holdover within a bound | cold start to LOCKED in one pass for seven offsets and word-divider phases, 30,399 to 144,534 cycles after HELPER_ACQUIRE, against the sum of the stage timeouts (303,296 cycles) | `make test` (`top_oc_cold_start`) |
| power-up and power-on reset | every control output known and every register at its reset value, no phantom frame, event or host transfer, then lock | three power-ups from random contents and six release orders pass, LOCKED 84,160 to 92,610 cycles after power-up and 60,908 after a `rst_por` of a locked slave | `make test` (`top_power`) |
| clock | 62.5 MHz at the stated clocks, every domain | both tops meet 16 ns on a pre-placement netlist estimate at the slow corner: OC 185,560 cells and BC 308,576 cells and 6 SRAM macros, worst setup slack 0.950 ns in both (the 1.5 ns bound of a DDMTD sampler leg), on revision 616a03e; the transparent clock unit alone 22,184 cells and 3,597 flops (80,062 cells and 10,300 flops with its first metadata in flops), 3.433 ns | `make synth`, `syn/synth.sh tc` |
| layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | met unit by unit: all 14 units pass every check of `syn/pnr.sh` at both corners, with worst setup slack 0.705 ns in `tc` and worst hold slack 0.139 ns in `host_rx`, both at the slow corner, the SFD toggle path at 0.294 ns in `mac` (bound 2.5 ns) and the DDMTD sampler legs 0.206 ns apart with 0.015 ns of `clk_dmtd` skew in `dmtd`. `ptp` was laid out on the RTL of revision 616a03e, and `servo`, `regs`, `port_sel`, `dmtd`, `mac`, `fault_mgr` and `pcs` on that of revision 47ba21d, which later commits leave unchanged in these units. `tc`, `host_tx` and `host_rx` keep passing layouts of the RTL of 47ba21d, and `delay`, `tod` and `esmc` passing layouts of revision bf6aad8, at which their own RTL is the same and only shared files differ (include files and the RAM wrapper, in parts these units do not use). The tops are past 40,000 cells and are laid out only unit by unit | `syn/pnr.sh <unit>` (`make pnr`) |
| gate-level reset from X | the netlist, started from X in Icarus, leaves reset with every control output known | passes on the OC netlist of revision 616a03e (synthesized by `make synth`): every control output known for 256 cycles after the power-up sequence, and the registers read back without PSLVERR | `make gate-reset` |
| gate-level test | the netlist passes one top-level test | passes on the OC test-build netlist of revision 616a03e: `test_oc_master_l2`, and `test_oc_slave_lock` LOCKED at cycle 86,483 with PPS 12.2 ps mean and 31.3 ps RMS over 65 edges, the figures of the RTL run. About 2,600 to 3,000 cycles/s on the netlist, 20 minutes for the whole target with two build jobs beside `make synth` and one layout run | `make gate-sim` |
| coverage | 90 % of lines and branches, and the test plan's cover points | 98.8 % of lines, 97.4 % of branches, 229 of 230 cover point bins; the one not hit (a slot-full drop of the transparent clock) cannot be reached at the block's sizes and is listed, from the `make test` and `make coverage` of the CI run on revision 50ee608 | `make coverage` |
| mutants | 30 mutants killed or proved equivalent, at most two waived | 49 rows (30 of the first draw, 4 of the UDP/IPv6 draw, 6 of the ESMC draw, 8 of the transparent clock draw of which 5 left with their lines, 6 of the draw over the transparent clock's metadata in the buffer): 46 killed, M11, M27 and M34 proved equivalent with eqy, none waived | `make mutants` |
| proofs | ordering, nothing lost or duplicated, progress, each bounded proof with its depth | 29 tasks pass: 11 unbounded proofs, 3 bounded checks of the MAC RX timestamp binding (40 cycles, 64 half cycles, and 40 cycles for a late frame), 4 bounded checks of one transparent-clock direction (writer 53 cycles, reader 20 with two whole frames leaving in a row, its checks 24 and their order 24) and 11 covers | `make formal` |
| CI run (`.ci/run` on a clean clone, empty HOME) | at most 90 minutes on two cores, under 150 CPU minutes | met on revision 50ee608: two cores (`taskset -c 0,1`) 48 min 20 s and 95.7 CPU minutes with the machine otherwise idle, every target passing. Earlier runs on a slower machine were over the budget (96 min 13 s and 191.3 CPU minutes on bd02d97) | `.ci/run`, timed with `/usr/bin/time -v` |
| simulation speed | several thousand cycles per second | 2,200 to 11,800 cycles/s with one port, 5,000 to 5,400 with two | `make test` (top-level tests) |

The clock row is a synthesis estimate with wire-load models and ideal clocks,
not a sign-off. Every open item, missed target and limitation is listed in
the known issues.
