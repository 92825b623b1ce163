# Shangqiu-PTP

Shangqiu-PTP is a time-transfer and servo subsystem for one or two 1000BASE-X
ports, written in Verilog-2005. It runs the IEEE 1588-2019 protocol in
hardware, measures the phase of the recovered clock with a dual-mixer time
difference (DDMTD) detector, and steers a VCXO through SPI DACs so that the
reference clock, the time of day and the PPS output follow the link master.
The ordinary clock (one port) and the boundary clock (two ports) are built
from one source.

```
            +--------------------------- sq_ptp_top ----------------------------+
 SerDes p <=|=> PCS <=> MAC ==CDC==> binder ==> PTP frame engine p ==> host RX ==|==> m_axis
            |           ^  \___ TX timestamps      |  t1..t4                     |
            |   bit-slide, sync   RX timestamps <- DDMTD phase                   |
 s_axis  ==>|==> host TX FIFO ==> MAC TX          v                              |
            |                               delay engine --> offset, delay       |
 clk_ref,   |  DDMTD (clk_dmtd) --> tags --> servos: helper, main, time ---------|--> SPI DACs
 clk_rx[p]->|                                  ^                                 |
            |  port selection (BMCA) --> recovery port    fault manager, event log|--> irq
            |  time of day --> PPS, timestamps, event capture                    |--> pps_out
 APB      <=|=> registers (shadowed, committed at a PPS tick)                    |
            +--------------------------------------------------------------------+
```

## Features

- 1000BASE-X PCS with 8b/10b, comma alignment by SerDes bit-slip with the
  bit-slide reported, Clause 36 synchronization and receive state machines,
  Clause 37 auto-negotiation and error counters.
- MAC with a 16-bit datapath, CRC-32, padding, a frame-level TX arbiter, RX
  statistics, and TX and RX timestamps at the SFD. RX timestamps use the
  DDMTD phase and the bit-slide for sub-cycle precision and are bound to
  their frames by an SFD event number.
- PTP frame engine per port: Sync, Follow_Up, Delay_Req, Delay_Resp and
  Announce over Ethernet and UDP/IPv4, two-step, master and slave sides.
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
- APB registers with double-buffered configuration, a sticky status bit for
  a refused host time set or step, and a generated C header
  (`sw/sq_ptp_regs.h`), and AXI4-Stream host streams with store-and-forward
  FIFOs.
- Clock-domain crossings behind common wrappers (level synchronizer, pulse,
  held-word handshake, Gray-coded async FIFO with a reset handshake) that
  deliver every word exactly once for every order of the two resets.

## Using it

| build | file list | parameters |
| --- | --- | --- |
| ordinary clock | `rtl/sq_ptp_oc.f` | product |
| boundary clock | `rtl/sq_ptp_bc.f` | product |
| test builds | `rtl/sq_ptp_test.f`, with `NUM_PORTS` 1 or 2 from the test runner | DDMTD divisor 2^8, Sync interval 4,096 cycles, PPS period 64,000 ns |

The ports, registers and timing are specified in `doc/interface.rst` and the
design in `doc/architecture.rst`.

## Checks

The test command is:

```
make lint test coverage elab formal mutants
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both shipped builds |
| `make test` | every cocotb unit and top-level test on Verilator, with the bound assertions of every unit on, collecting line, branch and covergroup coverage |
| `make coverage` | merges the coverage of the last `make test` and fails below 90 % of the RTL's lines or branches, or on a cover point that is not hit and not listed in `dv/coverage_known_misses.txt` |
| `make elab` | reads both builds with Yosys and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make formal` | runs every SymbiYosys task in `dv/formal` and fails on a failed, undecided or timed-out one |
| `make mutants` | runs the 30 deliberate test bugs of `dv/mutants/mutants.csv`, each on a copy of the tree against its unit test, and fails on a row that survives unless it is proved equivalent (`dv/mutants/known_survivors.txt`) |

`.ci/run` installs what these need (tshark, cocotb) and runs the same command.
`make synth` synthesizes and times both tops, `make pnr` lays the block out
unit by unit (it is past 40,000 cells) and checks the routed result at the
slow and fast corners, and `make gate` runs the gate-level checks. These three
are not part of the test command.

## Results

Measured in the test build (DDMTD divisor 2^8, Sync interval 4,096 cycles) by
the top-level tests that `make test` runs, and by the other targets named.

| target | specification | measured | measured by |
| --- | --- | --- | --- |
| lock accuracy, PPS time error against the model master | within +/-150 ps mean and 100 ps RMS over 64 Sync intervals after lock | 12.9 ps mean, 38.6 ps RMS | `make test` (`top_oc_slave`, `test_oc_slave_lock`) |
| re-lock after a link drop and re-link with a changed bit-slide | back inside the lock bound within 32 Sync intervals, time never backwards | OC 13.9 Sync intervals, PPS mean -3.3 ps afterwards; BC 14.0 intervals, -1.0 ps | `make test` (`top_oc_slave`, `test_oc_relock_faults`; `top_bc_relink`) |
| fault detection (corrupt CRC, lost Follow_Up, sequence gap, timestamp outlier, DDMTD glitch, master loss) | each logged within two Sync intervals (131 us), no event in the clean run | 1.3 us, 66.9 us, 1.4 us, 2.8 us, 2.8 us, 99.7 us; no event in the clean run | `make test` (`top_oc_slave`, `test_oc_relock_faults`) |
| boundary clock failover | no time step larger than one detector LSB (62.5 ps) | mean clock phase step -6.7 ps, PPS -5.4 ps; largest change between two `clk_ref` edges 0.029 ps and between two PPS edges 57.3 ps (bound with the link noise 147.4 ps); time of day never decreases | `make test` (`top_bc_failover`) |
| cold start | lock or holdover within the sum of the stage timeouts (303,296 cycles) | one pass to LOCKED for seven offsets and word-divider phases, 30,399 to 144,534 cycles after acquisition starts | `make test` (`top_oc_cold_start`) |
| clock | 62.5 MHz at the SG13G2 slow corner, every domain | both tops meet 16 ns on a pre-placement netlist estimate: OC 161,252 cells, BC 231,952 cells, worst slack 1.45 ns in both | `make synth` |
| layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | DDMTD and host TX units pass (worst setup 1.30 ns and 1.22 ns, worst hold 0.14 ns and 0.03 ns); the other ten units and the tops were not laid out | `syn/pnr.sh dmtd`, `syn/pnr.sh host_tx` |
| reset from X | every control output known after the specified reset | fails: 243 unknown outputs, see the known issues | `make gate-reset` |
| coverage | 90 % of the RTL's lines and branches, the test plan's cover points | 98.1 % of lines, 96.4 % of branches, 114 of 121 cover point bins | `make coverage` |
| proofs | ordering, nothing lost or duplicated, progress | 20 tasks pass: 9 full proofs, 3 bounded tasks of the MAC RX binding (40 cycles, 64 half cycles) and 8 covers | `make formal` |
| mutants | 30 one-line faults caught or proved equivalent | 28 killed, M11 and M27 proved equivalent with eqy | `make mutants` |
| simulation speed | several thousand cycles per second | 2,700 to 8,100 cycles/s with one port, 3,600 to 3,800 with two | `make test` (top-level tests) |

The figures come from one run of each test on fixed seeds. Open items are
listed in `doc/known_issues.rst`.
