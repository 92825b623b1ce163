Verification
============

The block is verified at the top level against a transaction-level model written
from the specification, without reference to the RTL. The model plays the far
end of every link (a PTP master or a PTP slave peer), the fiber, the SerDes and
the oscillators. Unit tests of the individual blocks are described with each
unit and are not repeated here.

Reference model
---------------

The reference model is the Python package ``dv/model/sqmodel``. Each function
of the block is modelled there once, and the unit tests of the PCS, MAC, frame
engine, delay engine, time of day, DDMTD detector, servos, port selection and
fault manager take their expected values from the same code as the top-level
tests.

.. list-table::
   :header-rows: 1

   * - module
     - content
   * - ``code8b10b``
     - Clause 36 code groups, running disparity, code and disparity errors
   * - ``pcs``
     - Clause 36 transmit, synchronization and receive state machines, the
       link partner's transmitter, receiver and Clause 37 negotiation, and the
       SerDes receiver with bit-slip
   * - ``eth``, ``mac``
     - framing, FCS and padding, the MAC's frame images, status and timestamps
   * - ``timefmt``
     - split-second timestamps and 64-bit intervals
   * - ``delay``
     - the delay engine, per port and with its events and counters
   * - ``tod``, ``dmtd``, ``servo``
     - time-of-day counter, DDMTD deglitcher and tags, and the servo loops
   * - ``bmca``
     - the IEEE 1588 dataset comparison and state decision
   * - ``fault``
     - the event log of the fault manager
   * - ``ptp``, ``tshark``, ``link``
     - PTP messages, their decoding by tshark, and the far ends of the links
   * - ``esmc``
     - ESMC PDUs, the QL rules, the block QL, one port's ESMC unit and the
       ESMC side of a far end
   * - ``loop``
     - closed-loop simulation of the servos on the oscillators
   * - ``tc``
     - the forwarding rules of the transparent clock, the residence, the
       correctionField and UDP checksum update, the egress frame and the
       drop counter of each frame

Testbench
---------

The testbench is split between a small Verilog harness and a Python model.

The harness (``dv/tb/sq_tb_top.sv``) instantiates ``sq_ptp_top`` on the plant
and SerDes models of ``sq_tb_loop.sv`` (``sq_tb_plant.sv``,
``sq_tb_serdes.sv`` and ``sq_tb_spi_dac.sv``), which make every clock edge.
It runs at a 1 fs precision so that sub-picosecond phases survive. We keep the
edges in Verilog because a Python callback per edge would be far too slow for
the run lengths we need. The model self-tests run ``sq_tb_loop`` on its own.

.. list-table::
   :header-rows: 1

   * - clock
     - source
   * - ``clk_ref``
     - main VCXO at 62.5 MHz plus a programmed offset (+2 ppm in the lock tests, -2 ppm in ``test_oc_slave_lock_negative``), moved by 20 ppm / 65,536 per DAC code away from 32,768
   * - ``clk_dmtd``
     - helper oscillator at 62.5 MHz x 256/257 plus its own offset (-1.5 ppm, or +1.5 ppm with the VCXO at -2 ppm), with the same DAC slope
   * - ``clk_rx[p]``
     - the far end's ideal 16 ns grid, shifted by the master-to-slave delay and the word-divider phase, plus white Gaussian phase noise from a seeded generator. While the link is down it free-runs 50 ppm fast

Each half period of the VCXO is accumulated in real femtoseconds and only the
wait is rounded, because rounding every half period to 1 fs would bias the
frequency by about 60 ppb. The SPI receivers decode the DAC frames in the
harness and count every framing or timing violation against the rules of the
interface specification.

The Python model works per word and per frame. For each port it computes the
word on ``serdes_rx_data`` for every ``clk_rx`` cycle and decodes the word the
SerDes sampled at every ``clk_ref`` edge. Its parts are listed below.

.. list-table::
   :header-rows: 1

   * - part
     - content
   * - 8B/10B
     - code tables of IEEE 802.3 Clause 36, running disparity, code and disparity error detection
   * - PCS
     - transmit of idles, ``/S/``, preamble, SFD, ``/T/R/`` and ``/C/`` ordered sets, a lane-aligned receiver for the block's TX, the link partner's Clause 37 auto-negotiation
   * - SerDes
     - word framing of the far end's bit stream with a random word-divider phase at each link-up, bit-slip that moves a bit from position j to j + k, up to 16 wrong words after each pulse, and a violation record when pulses are closer than 32 cycles. The count k is kept across a loss of signal and a link-up and returns to 0 only while ``rst_rx`` is high
   * - master
     - two-step master on the PTP timescale (1.8 x 10^9 s), Sync, Follow_Up, Announce and Delay_Resp over L2 or UDP/IPv4
   * - slave peer
     - sends a Delay_Req after each Follow_Up and checks everything the block sends as master
   * - delay engine
     - bit-exact reference of the delay and offset arithmetic, the order and range checks, the median windows and the coarse set
   * - pcap
     - every frame the block sends, decoded by tshark as an independent check of its format

The model exchanges words with the harness eight at a time per port
(``sq_tb_serdes.sv``), because a Python callback per edge costs more than the
word model itself. An RX word is computed one batch ahead, so a bit-slip pulse
takes effect up to 16 cycles after it. That stays inside the 16 cycles in
which the SerDes may deliver wrong words, and the model shortens its own run
of wrong words by the same amount. The harness passes ``rst_rx`` to the model
in the same batches, so the boundary returns to no slip up to 16 cycles after
``rst_rx`` rises. The tests hold ``rst_rx`` for at least 16 cycles, so the
block never leaves reset on the old boundary.

Note what the slip rule means for the expected ``BITSLIDE``. The SerDes and
the block both count pulses since the last receiver reset, so after any
number of re-links the block has aligned exactly when its count equals the
divider phase of the current link. For example, a link locked at 9 slips that
comes back with the divider 16 bits late needs 7 more pulses, and
``BITSLIDE`` must read 16.

The far end's clock is ideal, so its time of day is a fixed epoch plus
simulation time. Its t1 and t4 are exact at its own SerDes port. The sub-ns
part of t1 goes into the Follow_Up correctionField and the sub-ns part of t4 is
subtracted from the Delay_Resp correctionField, so the block sees both signs.

Expected values
---------------

A TX timestamp of the block is exactly the block's time of day at the
``clk_ref`` edge at which the SerDes sampled the SFD word, plus 8 ns for
lane 1. We learn that time of day by counting ``clk_ref`` edges from a read of
``TOD_NS``, whose snapshot is the time of day of the setup cycle of the read
(``s_apb_psel`` high, ``s_apb_penable`` low). The next PPS edge must then fall
exactly on a multiple of ``PPS_PERIOD_NS``, with no residual, and while
nothing steps the time (the master tests) every later snapshot and PPS edge
must match the same count. The t1 in each Follow_Up must then match to the
last bit, and a t1 bound to the wrong Sync would be off by a whole Sync
interval.

An RX timestamp of the block depends on its DDMTD phase (62.5 ps steps in the
test build) and on the link noise, so the t4 that the block returns as master
is compared with the interpolated time of day at the Delay_Req's arrival
within 1 ns. That still catches every wrong binding, which moves t4 by at
least one frame time.

The delay engine reference is checked bit-exactly in the model self-tests. At
the top level the block's t2 and t3 are not visible, so ``DELAY`` is compared
with the true master-to-slave delay of the modelled link, within 200 ps.

The PPS time error is the master's time at each ``pps_out`` edge, taken modulo
``PPS_PERIOD_NS`` and wrapped to the nearest multiple. A positive error means
the block's PPS is late.

Event log records are checked by code (fault manager, Event codes). A clean
run must log no code below 0x80, and each injected fault must log its own
code: 0x10 for a corrupt CRC, 0x20 for a lost Follow_Up, 0x21 for a sequence
gap, 0x30 to 0x33 for a timestamp outlier, 0x50 for a DDMTD glitch and 0x70
for master loss. A corrupt Sync must not log 0x70, and a master switch must
log the UTC offset change (0xB1). The log holds 32 records, so a test pops at
most 32 when it drains the log and fails if the log is still not empty.

The master's epoch is chosen so that its seconds roll over during the run
(4 ms in for the lock test, 20 ms in for the re-lock test, 3 ms in for the
re-link test), which puts the nanosecond rollover into the captured
timestamps. In the lock test the rollover falls inside the accuracy run,
which lasts from about 1.4 ms to 5.6 ms, and the test fails unless the t1 of
the master's Syncs in that run span two seconds. The slave peer sends its
Delay_Req with a correctionField of -3,000 (2^-16 ns), so the block must carry
a negative correction into its Delay_Resp.

The master checks allow a port 77,824 cycles from link-up before it serves.
That is eight link timers for the link to come up, the announce receipt
timeout in LISTENING (three announce intervals), one announce interval in
PRE_MASTER and one Sync interval of margin. Every Sync interval after that
must bring a Follow_Up and, but for the last, a Delay_Resp, and every
announce interval an Announce, the first on entry to MASTER. A master check
fails when the messages of its window fall short of these counts, and it
always needs at least four Follow_Ups.

Top-level tests
---------------

Every top-level test uses the test build (``DMTD_LOG2N`` 8, Sync interval
4,096 cycles, PPS period 64,000 ns) from register reset values, except for
the link delays, the asymmetry coefficient, the transport and the DAC ranges
that a test programs. The testbench takes every parameter, the gain, slew,
deglitch and frequency memory values included, from the test build's file
list (``rtl/sq_ptp_test.f``), and the tests read the reset values they depend
on from the same list. The list leaves out ``NUM_PORTS``, which the runner
sets to 1 for the OC builds and 2 for the boundary clock builds
(``top_bc_*``, ``top_esmc_bc_*``, ``top_ipv6_bc*`` and ``top_tc_*``).

The lock link has these delays (beyond the SerDes ports): own TX 20.5 ns, own
RX 31.25 ns, master TX 12.75 ns, master RX 17 ns, fiber 487.3 ns slave to
master, asymmetry coefficient 0.004 (``ASYMMETRY`` = 4,294,967) and 20 ps RMS
of white phase noise.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - review findings
   * - ``test_oc_slave_lock`` (build ``top_oc_slave``)
     - cold start against a master near 1.8 x 10^9 s. The port must pass through UNCALIBRATED to SLAVE and the sequencer reach LOCKED with time valid within 400,000 cycles and within the sum of the stage timeouts from the start of acquisition. The first valid time must be on the 16 ns grid and within 2 us of the master. Then over 64 Sync intervals the PPS error must be within +/-150 ps mean and 100 ps RMS, the PPS period constant to 10^-4, ``DELAY`` within 200 ps of the modelled master-to-slave delay, and no fault event logged while locked, LOCKED at each of 64 polls, and no sequence gap counted. The master's Syncs 65535 and 0 must both leave inside the accuracy run, and so must Syncs on both sides of a second of the master. Mean, RMS, lock time, the time of the wrap and of the rollover, and cycles per second go to ``build/top_oc_slave/results.json``
     - DR-4, DR-5, DR-6, DR-7, DR-8, DR-13
   * - ``test_oc_slave_lock_negative`` (build ``top_oc_slave_negative``)
     - the other end of the VCXO offset range, with the VCXO at -2 ppm and the helper at +1.5 ppm and everything else as in ``test_oc_slave_lock``. The cold lock and the 64 Sync intervals after it must meet the same checks. Then the master stops for six intervals, the link drops for 2,000 cycles and comes back with the word divider moved by 7 bits, and the block must be LOCKED and SLAVE again within 32 Sync intervals with ``BITSLIDE`` at the new divider phase, time never decreasing and the PPS mean error over the next 16 intervals within +/-150 ps
     - none
   * - ``test_oc_master_l2``, ``test_oc_master_udp``, ``test_oc_master_l2_an_off`` (build ``top_oc_master``)
     - the block becomes MASTER with no announcing master (the last one with auto-negotiation off on both ends). Every t1 equals the SFD edge time exactly, Syncs are exactly 4,096 cycles apart with consecutive sequenceIds, every t4 is within 1 ns of its Delay_Req's arrival and names the requesting port, Announce carries the default dataset. Follow_Up, Delay_Resp and Announce must reach the counts of the run length above. Every frame goes to a pcap file. A frame sent as PTP (EtherType 0x88F7, or UDP port 319 or 320) must be decoded by tshark as PTP with the same message type, sequenceId, domain, version and correctionField as the model, on the right Ethertype or UDP port, the number decoded must equal the number sent, and any other frame fails. Every ``TOD_NS`` snapshot equals the time of day of its setup cycle, and every PPS edge sits on a multiple of the period
     - none
   * - ``test_oc_host_streams`` (build ``top_oc_master``)
     - non-PTP frames in both directions with random ``tvalid`` gaps and ``tready`` backpressure, short frames padded to 60 bytes, a corrupt FCS and a 1,600-byte frame dropped before the host, ``tkeep`` contiguous and ``tdest`` the port
     - none
   * - ``test_oc_host_time_refused`` (build ``top_oc_master``)
     - with ``IRQ_MASK`` holding only TIME_REFUSED, a host set while time is not valid is accepted and makes time valid. A backward set and a backward step while time is valid are each refused, set IRQ_STATUS.TIME_REFUSED and raise ``irq``, and a W1C clears both. A forward step, and a backward step after ``CTRL.TIME_INVALIDATE``, leave the bit clear
     - none
   * - ``test_oc_relock_faults`` (build ``top_oc_slave``)
     - after a cold lock, eight clean Sync intervals with no fault event. Then one fault at a time, four Sync intervals apart (six before the master-loss check): a Sync with a corrupt FCS (``CNT_RX_CRC_ERR`` counts and no master loss is logged), a missing Follow_Up (``CNT_FOLLOWUP_LOST``), a skipped sequenceId (``CNT_SEQ_GAP``), a t1 1 us late (``CNT_OUTLIER``), a burst of 1.5 ns RMS jitter on ``clk_rx`` for 400 cycles (a DDMTD glitch) and a master that stops (HOLDOVER). Each fault must put a record in the event log whose time is within two Sync intervals of the fault, counted for master loss from the first Sync that did not come. Finally the link drops and comes back with the word divider moved by 7 bits. The block must be LOCKED and SLAVE again within 32 Sync intervals, ``BITSLIDE`` must equal the new divider phase, time must not decrease, and the PPS mean error over the next 16 intervals must stay within +/-150 ps. Then the master stops again and comes back with its time 20 ns behind, so the block leaves holdover 20 ns ahead. That offset is below ``STEP_THRESHOLD`` and is never stepped back, so it is slewed at ``SLEW_LIMIT`` per Sync interval. Time must still never decrease, and the block must be LOCKED again within the slew time down to ``TIME_LOCK_THR`` plus ``TIME_LOCK_COUNT`` plus 32 intervals (132 intervals with 13,107 per update) with the PPS mean error within +/-150 ps. Last, another master with a UTC offset of 36 takes over the link. The block must follow it (``PARENT_ID``) and be LOCKED within 48 Sync intervals, log 0xB1, and its time of day must stay within 1 us of the master, so the UTC offset never steps it
     - DR-1, DR-2, DR-9, DR-10, DR-11
   * - ``test_oc_domain_resets`` (build ``top_oc_master``)
     - as master with the word divider 17 bits late and exchanges running, a reset of the rx domain alone for 16 cycles while a Delay_Req is on the line, then of the dmtd domain alone, then of the ref domain alone with a host frame in flight. After each one the exchanges must resume with exact t1 and bound t4, and the message counts must reach those of the window since the restart. The SerDes model must have seen the rx reset, and ``BITSLIDE`` must read 17 before it and again after the block has aligned from no slip. During ``rst_ref`` the signals ``s_axis_tready``, ``m_axis_tvalid`` and ``s_apb_pready`` must stay low, and a read of ``ID`` in the first cycle after it must return the reset value
     - DR-3
   * - ``test_oc_phase_jump_reset_threshold`` (build ``top_oc_recovery``)
     - after a cold lock with ``PHASE_JUMP_THR`` at its reset value, the fiber is lengthened half a Sync interval after a Sync so that the master-to-slave path grows by exactly 10 ns. Then ``clk_rx`` moves 10 ns later and the main loop sees -6 ns. The stage must leave LOCKED within 8 beats, and the first lock-lost record (0x79) after the jump must carry cause bit 3, name LOCKED as the stage left and be stamped within 8 beats of the jump. The block must then be LOCKED and SLAVE again within 48 Sync intervals
     - none
   * - ``test_oc_holdover_trim_engage_on_grid`` (build ``top_oc_recovery``)
     - three holdovers from LOCKED after one cold lock. Each time the link drops, ``TRIM`` is committed in HOLDOVER (100, 2,721 and 4,999) and the link returns with the trim still set. The trim leaves the block microseconds ahead, which could only be slewed out, so the master's time is moved forward by 1 us plus the trim times 80,000 cycles and the block re-acquires with a forward step. At every poll with ``MAIN_ENGAGED`` set (every 256 cycles up to the engagement, then every 1,024) ``STATUS.ON_GRID`` must read 1 and a ``TOD_NS`` snapshot must be a multiple of 16 ns with a zero fraction. The block must be LOCKED again within the slew of 9 ns at ``SLEW_LIMIT`` plus ``TIME_LOCK_COUNT`` plus 32 Sync intervals, and over the next 8 intervals every PPS edge must be within ``TIME_LOCK_THR`` of a multiple of the PPS period of the master's time
     - none
   * - ``test_oc_two_masters_one_port`` (build ``top_oc_recovery``)
     - two model masters on one time scale behind a switch on the port, A with priority1 64 and B with priority1 128. Each sends its Follow_Up 60 words after its own Sync, B's Sync is queued 20 words after A's and its Announce half an announce interval after A's, and both answer every Delay_Req, A first. Every Sync interval therefore carries A.Sync, B.Sync, A.Follow_Up and B.Follow_Up, each frame whole, which the model checks. A's first Announce reaches the port before it listens, so B is qualified first and the block moves to A once A is qualified. The block must lock on A (``PARENT_ID``) under the checks of the cold lock in ``test_oc_slave_lock``, and over the next 16 Sync intervals stay LOCKED with the PPS error within +/-150 ps mean and 100 ps RMS, ``DELAY`` within 200 ps of the link, ``CNT_FOLLOWUP_LOST`` and ``CNT_SEQ_GAP`` at 0 and no fault record
     - none
   * - ``test_oc_excluded_master_readmitted`` (build ``top_oc_masters``)
     - three model masters on one time scale behind a switch on the port, A with priority1 64, B with 100 and C with 128, each sending its Follow_Up 60 cycles after its own Sync. A is the parent. It then stops its Syncs and keeps announcing, so it must be excluded by the sync receipt timeout (0x70, cause 2) and B must become the parent. A then sends Syncs again with C's Sync 20 cycles after A's, so every Sync interval carries A.Sync, C.Sync, A.Follow_Up and C.Follow_Up, with B's Sync and Follow_Up later in the interval. A must be readmitted after three of its pairs and be the parent again (``PARENT_ID``)
     - R2-2
   * - ``test_oc_parent_change_no_gap`` (build ``top_oc_masters``)
     - A with priority1 64 is the parent of a port in UNCALIBRATED. A master B with priority1 32 starts announcing and sends no Sync, and once its Announces qualify it must become the parent (0xB0 and 0x79 with cause bit 2) with the port still UNCALIBRATED. One of A's Syncs arrives while B is the parent. B's next Announce carries priority1 200, so A must be the parent again, and A's next Sync follows in sequence. That Sync is the first after a change of parent, so no sequence gap record (0x21) may be logged and ``CNT_SEQ_GAP`` must read 0
     - none
   * - ``test_oc_parent_change_delay_resp_wait`` (build ``top_oc_masters``)
     - A with priority1 64 is the parent and holds back its Delay_Resp to the block's Delay_Req k. A master B with priority1 32 starts announcing, and once it is the parent (0xB0 and 0x79 with cause bit 2) A's answer to k is sent, so it arrives from a master that is no longer the parent. B then sends Syncs and answers every Delay_Req. Delay_Reqs k + 1 and k + 2 must follow B's first two pairs, and no Delay_Resp lost record (0x23) may be logged, because the wait for k ended with the change of parent. As a control B leaves k + 3 unanswered, and k + 4 must log exactly one 0x23 on port 0
     - none
   * - ``test_announce_commit_snapshot`` (build ``top_snapshot``)
     - port 0 becomes MASTER over UDP/IPv4 with an announce interval of 55 to 75 cycles, so that an Announce is being built most of the time. Then 40 commits follow, each once the one before has landed and each with a new clock identity, MAC and IP address, domain, Announce log interval, ``DS_PRIORITY``, ``DS_VARIANCE``, ``TIME_PROPS`` and announce interval. Every Announce is decoded by tshark, and its source MAC and IP address, domain, sourcePortIdentity, logMessageInterval and whole body must equal one committed value set, never one older than that of the Announce before it. Every value set must be sent at least once, and the port must stay MASTER
     - none

``top_oc_masters`` runs the tests of ``dv/tests/top_recovery/test_masters.py``
in one simulation.

Boundary clock tests
--------------------

The boundary clock tests are in ``dv/tests/top_bc`` and use the BC test build
(``rtl/sq_ptp_test.f`` with ``NUM_PORTS`` 2). A cold lock takes about 188,000
cycles, so the scenarios that start from a locked block share one lock and run
one after the other in one simulation. ``top_bc_failover`` locks on master A
and runs ``test_bc_failover``, ``test_bc_failover_window`` and
``test_bc_failover_ahead``. ``top_bc_service`` locks with a pure slave on port 1
and runs ``test_bc_utc_switch``, ``test_bc_relink`` and
``test_bc_domain_resets``. Before each scenario but the first, the block must
be LOCKED on port 0 with port 1 MASTER within 16 Sync intervals. Every failure
is reported with the name of its scenario, and a scenario that stops on an
exception or finds the block in another state fails the ones after it unrun.
``test_bc_failover_behind_before_lock`` (``top_bc_behind``) needs the block
before its first lock and has a simulation of its own, and so has
``test_bc_excluded_master_readmitted`` (``top_bc_masters``), which needs no
lock at all. The four entries share one build and run in parallel (``python3 dv/run_tests.py -k top_bc``). Port 0 has the lock link and
port 1 a second link with own TX 18.25 ns, own RX 29.5 ns, far TX 14.5 ns, far
RX 15.75 ns, fiber 301.9 ns slave to master, asymmetry coefficient -0.003 and
20 ps RMS of noise.

The far end of each link is a model neighbour. It can be a master, as in the
OC slave tests, and at the same time it takes the block's service as a slave.
It keeps every message the block sends it as master, answers each Follow_Up
with a Delay_Req and keeps the request for the Delay_Resp check. Both masters
run on the same timescale, so a change of master should never move the time.

The service of a port is checked message by message with the rules of the OC
master tests: t1 exact against the counted time of day, t4 within 1 ns of the
Delay_Req's arrival, consecutive sequenceIds, Syncs exactly 4,096 cycles apart
while the port stays MASTER, and every Sync followed by its Follow_Up. A port
that leaves MASTER cancels a pending Follow_Up (see the frame engine
description), so where a port leaves MASTER the run is checked in windows split
at that point. The last Sync before the split must then have its Follow_Up on
the line before the port left, or none at all, and it may go without one only
if the port may have left before the Follow_Up was due. We take the Follow_Up
as due ten cycles after the last FCS word of its Sync (the six idle cycles, the
cycle in which MAC TX sees the frame and three for the request and the
builder). The point of leaving comes from the master change record (0xB0),
which is written at most 52 cycles after the change, or from ``PORT_STATUS``
polls three cycles apart. On top
of that the sourcePortIdentity must be the block's clockIdentity with
portNumber p + 1, originTimestamp must be zero in Sync and Announce, and the
Announce body must be the parent's dataset with stepsRemoved one higher, with
the flags ptpTimescale and currentUtcOffsetValid. Frames go to a pcap file per
port that tshark must decode.

We call the time error of a ``clk_ref`` edge the master's time at that edge,
taken from the harness, minus the block's time of day at the edge, counted at
16 ns per edge from a ``TOD_NS`` read. The count holds only while the time of
day is never stepped, so every later ``TOD_NS`` snapshot must match it and
every PPS edge must fall on a multiple of the period by it. A snapshot off the
count is a step. Through a failover the change of time error from one edge to
the next, at every ``clk_ref`` edge and at every PPS edge, must stay within one
DDMTD LSB plus the modelled link noise. Two edges carry independent noise, so
the allowance is three standard deviations of a difference of two 20 ps
samples, and the bound is 62.5 + 84.9 = 147.4 ps. A step of the time of day,
also one slewed back afterwards, or a phase step during the transition fails
this check, which a comparison of mean phase before and after cannot promise.
The model self-tests (``test_bc_checkers.py``) show that the monitor and the
service checks catch each of these faults.

.. list-table::
   :header-rows: 1

   * - test (build)
     - what it checks
     - measured
   * - ``test_bc_failover`` (``top_bc_failover``)
     - the block recovers from master A on port 0 and port 1 must be MASTER, serving neighbour B, which also announces with priority2 129 (B loses to A and beats the block's own dataset). When A stops, port 1 must become the recovery port and the sequencer LOCKED on it within 36 Sync intervals (master loss and the re-lock budget). From 16 intervals before the loss to 16 intervals after the lock, every edge must meet the time error bound above, and the mean ``clk_ref`` phase and mean PPS error before and after must not differ by more than 62.5 ps. Port 0 must then serve A's link as MASTER with B's dataset and port 1 must send Delay_Req to B and no Sync. When A returns, port 0 must be LOCKED again within one announce interval plus 32 Sync intervals under the same time error bound, and port 1 must serve with A's dataset. Every message either port sent as master over the whole run, through both changes, must pass the service checks, split where each port left MASTER, and the Sync sequenceIds of each port must run on across the changes. Covers DR-1
     - mean phase step -15.3 ps (21.0 ps before, 5.6 ps after), PPS step -14.4 ps, largest change 0.027 ps between ``clk_ref`` edges (164,200 edges) and 27.8 ps between PPS edges, no snapshot off the count, return to port 0 in 10.0 intervals, in the CI run of revision b0a0b12
   * - ``test_bc_failover_window`` (``top_bc_failover``)
     - the failover of ``test_bc_failover``, made by a link drop of port 0 and timed so that port 1 leaves MASTER while one of its Syncs is on the line. The Syncs of a MASTER port are exactly one interval apart, so the target is the last Sync seen plus whole intervals, and the drop comes 46 cycles before the middle of the span from the first word of that Sync to the last cycle before its Follow_Up could start. The 46 cycles are the harness's word lead, the loss of sync, the crossing to ``clk_ref``, the move to FAULTY and a port selection run, as the unit descriptions give them. ``PORT_STATUS`` of port 1 is polled from the drop on, and the port must have left MASTER inside that span, or the case did not happen and the test fails. That Sync must never get a Follow_Up. Master loss by link down (0x70, cause 3) must be logged, and the master change record of port 1 must agree with the polls. The failover must meet the bounds of ``test_bc_failover``, and port 0 must be LOCKED on A again within one announce interval plus 34 Sync intervals of its link returning. Over the whole scenario every message is checked as above, no snapshot may leave the anchored count, the time error may change by at most 147.4 ps between two edges, and tshark must decode every frame of both ports
     - port 1 left MASTER 45 cycles after the drop, 17 to 19 cycles after Sync seq 85 began on the line and at least 23 cycles before its Follow_Up could have started. No Follow_Up for that Sync, and tshark flags that Sync alone for it. Mean phase step 10.3 ps (-8.6 ps before, 1.7 ps after), PPS step 9.6 ps, largest change 0.025 ps between ``clk_ref`` edges and 25.7 ps between PPS edges (159,088 edges), return to port 0 in 14.0 intervals, in the CI run of revision b0a0b12
   * - ``test_bc_failover_ahead`` (``top_bc_failover``)
     - B falls silent for five announce intervals, so that its entry ages out, and comes back on port 1 with its time 20 ns ahead of A. It must qualify while port 1 stays MASTER and the block stays LOCKED on A. ``STEP_THRESHOLD`` is set to 16 ns, so only the ban on steps after a change of recovery port keeps the 20 ns from being stepped. When A stops, the block must be LOCKED on port 1 within the slew time down to ``TIME_LOCK_THR`` plus ``TIME_LOCK_COUNT`` plus 35 intervals (135 intervals with 13,107 per update). Up to that lock no snapshot may leave the anchored count, and the time error may change between two PPS edges by at most ``SLEW_LIMIT`` plus one LSB and the noise allowance (347.3 ps). The PPS mean error against B over the next 8 intervals must be within +/-150 ps. Covers R2-3
     - LOCKED on port 1 after 104.3 intervals, no step over 427,208 edges, largest change 223.6 ps between PPS edges (106 edges), PPS mean 68.6 ps against B
   * - ``test_bc_utc_switch`` (``top_bc_service``)
     - port 1 serves a pure slave while port 0 recovers from A. A stops for four intervals and a master with another clockIdentity and currentUtcOffset 36 takes over the link. Port 0 must follow it and be LOCKED within 48 Sync intervals, the time of day must stay within 1 us of the master at every poll, and 0xB1 (data 37 to 36) and 0xB0 (the new identity) must be logged. Port 1 must then announce the new dataset with UTC offset 36, and every snapshot and PPS edge from the stop to the end must sit on the anchored count, so the time of day was never stepped
     - LOCKED on the new master after 10.0 intervals, 0xB1 with data 0x00250024, no step over 72,032 edges, 165 frames decoded
   * - ``test_bc_relink`` (``top_bc_service``)
     - the link of the recovery port drops for 2,000 cycles and returns with the word divider 7 bits later. The block must be LOCKED and SLAVE again within 32 Sync intervals, within the sequencer bound, with ``BITSLIDE`` on the new divider phase and time never decreasing, and the PPS mean error over the next 16 intervals must stay within +/-150 ps. Port 1 must still be MASTER and serve with exact t1
     - LOCKED after 10.1 intervals, ``BITSLIDE`` 5 then 12, PPS mean 4.7 ps (16 edges)
   * - ``test_bc_domain_resets`` (``top_bc_service``)
     - with port 0 locked and port 1 serving, each domain is reset alone in mid-traffic, followed by an APB access in the first ``clk_ref`` cycle after the reset. ``rst_rx[1]`` for 16 cycles cuts a Delay_Req from the peer: ``LINK_UP`` must read 0, ``CNT_LOSS_OF_SYNC`` must count, the ref-side statistics must be kept, the cut Delay_Req must not be answered, no timestamp may go unbound, the recovery on port 0 must stay LOCKED with the time of day on its count, and port 1 must serve again with ``BITSLIDE`` on the divider phase. ``rst_rx[0]`` cuts a Sync from A: master loss by link down (0x70, cause 3) must be logged and the block LOCKED again within 32 intervals with the same ``BITSLIDE``. ``rst_dmtd`` must log every DDMTD channel lost (0x51 for channels 0, 1 and 2) and a lost reference (cause bit 5 or 6), then lock again. ``rst_ref`` for 20 cycles with a host frame for port 1 in flight: ``s_axis_tready``, ``m_axis_tvalid`` and ``s_apb_pready`` must stay low, ``ID`` must read its reset value in the first cycle after, and time, stage, configuration, counters and port states must be back at reset. After programming, the block must lock again and port 1 serve cleanly. Covers DR-3
     - port 1 MASTER again 86,487 cycles after its reset, ``BITSLIDE`` 8 and 8. Re-lock after ``rst_rx[0]`` 13.2 intervals (``BITSLIDE`` 12 and 12), after ``rst_dmtd`` 5.7 intervals. No answer to the cut Delay_Req, no timestamp mismatch. Worst t4 73.2 ps
   * - ``test_bc_failover_behind_before_lock`` (``top_bc_behind``)
     - a change of recovery port before the first lock. The block acquires from A on port 0 while B, 20 ns behind A, qualifies on port 1. Port 0 is dropped in TIME_ACQUIRE once time is valid and the block is within 4 ns of A, so the time already set is ahead of B. The time of day must never decrease, and the block must reach LOCKED or HOLDOVER within the sequencer bound of the fault manager (stage timeouts, three cycles and the slewing time, counted here at one slew pulse per Sync interval from the loss)
     - 3.98 ns ahead of A at the drop (23.98 ns ahead of B), no backward step, LOCKED on port 1 after 488,497 cycles (119.3 intervals) against a bound of 798,915 cycles. The bound of the fault manager description at its widest pulse spacing, 61,251,779 cycles, is in the results file. PPS mean -83.7 ps against B after the lock
   * - ``test_bc_excluded_master_readmitted`` (``top_bc_masters``)
     - masters A (priority1 64) and C (priority1 128) behind a switch on port 0 and B (priority1 100) on port 1. Each announces once per Sync interval, and the block's announce interval is set to the same 4,096 cycles. C's Sync is queued 20 cycles after A's and each Follow_Up 60 cycles after its own Sync. Once port 0 tracks A, A holds its Syncs and goes on announcing. Master loss by the Sync receipt timeout (0x70, cause 2) must be logged for port 0 alone, and port 1 must track B. Port 0 then decides M3, because B beats C on priority1 and not by topology, so it must be MASTER within the listening timeout, two announce intervals of PRE_MASTER, two runs and one poll. A then resumes on its own grid, and every Sync interval must carry A.Sync, C.Sync, A.Follow_Up and C.Follow_Up in that order. Port 0 must still be MASTER at A's third Sync, and it must track A again (``PARENT_ID``), with 0xB0 logged and port 1 no longer tracking, within 64 cycles of the last octet of A's third Follow_Up reaching the port (the receive path, the pair report and two runs). The time of day must never fall behind the edge count between two reads, from reset to the end. Covers R2-2
     - port 0 MASTER 21,249 cycles after the failover was seen, UNCALIBRATED on A 35 cycles after the third Follow_Up arrived (bound 64), no backward step over 74 reads, 53,435 cycles simulated

A run writes the figures of each test to ``build/<build>/results.json``.

The tests in ``dv/tests/top_oc_extra`` use the same OC build, one simulation
per group. Where they need the block's own time, they take it from the
harness: the time of day of a cycle comes from a ``TOD_NS`` snapshot and the
count of ``clk_ref`` edges, and the time of an ``ext_event_in`` edge is the
simulation time at which the testbench drove it.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - review findings
   * - ``test_oc_ext_events`` (build ``top_oc_events``)
     - five single events placed from 1 ps to 15.999 ns after a ``clk_ref``
       edge, then four events every other cycle across a second (3 and 1
       cycles before, 1 and 3 after) and a fifth that must be lost, then
       three around the edge that reads the second itself, and last three
       with a rate trim of 4,660 (2^-16 ns per cycle), so that every edge
       carries a fraction. Every stamp
       (``EXT_TS_*``) must equal the time of day of the first edge that
       sampled the input high, fraction included, with the nanoseconds below
       10^9. ``EXT_STATUS.OVERFLOW`` must be set by the fifth event and log
       0x42, the four held stamps must be the first four, popping must not
       clear the flag, a later event must still be stamped, and
       ``CTRL.EXT_OVF_CLEAR`` must clear it. ``IRQ_STATUS.EXT_EVENT`` must be
       set by each event
     - none
   * - ``test_oc_irq_classes`` (build ``top_oc_events``)
     - ``IRQ_MASK`` resets to 0 with ``irq`` low. For PPS, EXT_EVENT,
       EVENT (link-up record 0x80), FAULT (0x42) and LOG_OVERFLOW (40 fault
       records into the 32-entry log), the bit must be set by its condition,
       ``irq`` must be high with only that bit in the mask and low with every
       other bit in the mask, and a W1C must clear the bit and the line. The
       full log must read ``LEVEL`` 32 with ``EVT_STATUS.OVERFLOW`` set and
       ``CNT_EVT_DROP`` counting, until ``CTRL.CNT_CLEAR``
     - none
   * - ``test_oc_irq_w1c_same_cycle`` (build ``top_oc_events``)
     - a W1C of ``IRQ_STATUS.PPS`` with its APB access phase swept from 10
       cycles before to 10 cycles after a PPS tick, and the same for
       ``EXT_EVENT`` around an ``ext_event_in`` edge. The delays from the
       write to the clear and from the event to the bit are not specified,
       so they are measured on ``irq`` in the trials far from the event. The
       trial whose clear falls in the event's own cycle, and every later
       event, must leave the bit set, and every earlier event must be
       cleared. Because the W1C strobe acts in the access phase, the PPS
       trial that meets the tick must be the one whose access phase is the
       tick's cycle
     - none
   * - ``test_oc_master_negative_correction`` (build ``top_oc_events``)
     - as master, with the slave peer's Delay_Req correctionField at
       -689,362 (about -10.52 ns) and its sequenceId starting at 65532, so it
       wraps to 0 after four requests. The master-side checks of
       ``test_oc_master_l2`` apply, so every t4 read back through the
       Delay_Resp correctionField must be within 1 ns of the arrival, and
       each Delay_Resp correctionField must be the request's minus a fraction
       from 0 to 65,535. The answered sequenceIds must include 65535 and 0
     - none
   * - ``test_oc_time_refused`` (build ``top_oc_events``)
     - host sets and steps with ``IRQ_MASK.TIME_REFUSED``: a set while time is
       not valid, a forward step and a forward set are accepted. A backward
       set and a backward step while valid, set and step in one ``TOD_CMD``
       write, a step or set while a step is in flight and a step while a set
       is in flight are refused and must set ``IRQ_STATUS.TIME_REFUSED`` with
       ``irq`` high until the W1C. After ``CTRL.TIME_INVALIDATE`` a backward
       step and a backward set are accepted. Masked out, a refusal sets the
       bit with ``irq`` low. After each request a snapshot must show the time
       exactly as the running count plus any accepted step, or the set value
       run on from the request in the cycle after the access, and the
       epoch must move once per accepted jump
     - none
   * - ``test_oc_cold_start_*`` (build ``top_oc_cold_start``)
     - seven cold starts from reset on the lock link, with the word divider at
       0, 5, 9, 13, 17, 2 and 11 and the master's grid 0 to 13.3 ns past the
       block's ``clk_ref`` edges at link-up, the last one with 10 us of fiber,
       whose coarse set must leave the first valid time more than 5 us behind
       the master for the servo to step out. The grid phase at the start of TIME_ACQUIRE is measured from the edge
       times. STATUS.STAGE, polled every 1,024 cycles, must only move forward
       from FREE_RUN to LOCKED, no stage timeout (0x78) may be logged, LOCKED
       and SLAVE must come within the sum of the stage timeouts from the start
       of acquisition, ``clk_ref`` must then sit within ``TIME_LOCK_THR`` of
       the master's grid and ``BITSLIDE`` must equal the divider.
       ``IRQ_STATUS.STAGE_CHANGE`` must raise ``irq`` at the first stage change
       and be set again after a W1C by the later ones.
       ``test_oc_cold_start_one_pass`` (build ``top_oc_cold_start``) repeats
       the first case and also fails on a lock-lost record (0x79), so the
       sequencer must go through the stages exactly once
     - F-1, F-2
   * - ``test_oc_relink_stale_delay`` (build ``top_oc_relink``)
     - a master whose Follow_Up timestamp is t1 rounded up by 7 ns, with a Sync
       correctionField of +2.5 ns and a negative Follow_Up correctionField
       (-9.18 ns) that brings the sum back to t1. After a cold lock the PPS
       mean error over 8 intervals must be within +/-150 ps and ``DELAY``
       within 200 ps. Then the link drops and comes back with the divider
       moved by 11 bits, and a second time moved by 6 more with 200 ns less
       fiber. In both, ``DELAY_VALID`` must be low while the link is down and
       stay low until a Delay_Req of the new link has reached the master,
       ``OFFSET`` must not take a new value before that, at least one Sync
       must reach the port in UNCALIBRATED or SLAVE first, the epoch must not
       move and no forward set (0x90) may be logged, time must never decrease,
       every PPS edge from the drop on and the ``clk_ref`` grid phase at every
       poll must stay within ``TIME_LOCK_THR`` of the master, and after the
       re-lock (within 48 intervals) ``BITSLIDE`` must equal the divider, the
       PPS mean error over 16 intervals must be within +/-150 ps and ``DELAY``
       within 200 ps of the new link
     - R2-1

UDP/IPv6 tests
--------------

The tests in ``dv/tests/top_ipv6`` run the OC and BC test builds with one or
both ports on UDP/IPv6. The model ends build and parse IPv6 frames with their
own source address and scope, every frame the block sends is compared byte
for byte with the model's frame for the configuration in force, and tshark
decodes it with IP and UDP checksum validation on. A frame that tshark flags
fails the test.

.. list-table::
   :header-rows: 1

   * - test (build)
     - what it checks
     - measured
   * - ``test_ipv6_slave_lock`` (``top_ipv6_slave``)
     - the checks of ``test_oc_slave_lock`` over UDP/IPv6, with the master's sequenceId wrap and a second rollover inside the 64-interval accuracy run. Every Delay_Req must equal the model frame and ``CNT_RX_IP6_ERR`` must stay 0
     - PPS mean 17.3 ps, RMS 27.7 ps over 65 edges, LOCKED at cycle 90,737, ``DELAY`` 533.238 ns against 533.249 ns, 77 Delay_Req frames exact
   * - ``test_ipv6_master`` (``top_ipv6_master``)
     - the block as master over UDP/IPv6. The source address and scope are chosen through the model so that the checksum of the third Sync computes to zero, and that Sync must leave with 0xFFFF and be paired with its Follow_Up by the model slave. Sync and Announce fall due in the same cycle, and the idle time between them on the line is measured
     - 23 frames exact and clean in tshark, the zero-checksum Sync sent as 0xFFFF, 6 cycles from /T/ to /S/ between the Sync and the Announce (the MAC's 12 idle octets, as on Layer 2). Worst t4 90 ps
   * - ``test_ipv6_transport_change`` (``top_ipv6_master``)
     - the transport is changed at commits in mid-traffic, from Layer 2 to UDP/IPv6, UDP/IPv4, the reserved code 3 (sent as Layer 2), UDP/IPv6 and Layer 2. Every frame must match one configuration wholly and never one older than the last it matched
     - 64 frames, all six configurations seen, four of five commits landed on a frame in flight (-7 to +32 cycles from its /S/)
   * - ``test_ipv6_address_commits`` (``top_ipv6_master``)
     - ten commits of the MAC, IPv4 and IPv6 source address and the scope, aimed at frames on the line, two on Layer 2, four on UDP/IPv4 and four on UDP/IPv6. No frame may mix old and new values
     - 114 frames, none mixed, nine commits landed on a frame in flight (-11 to +54 cycles from its /S/)
   * - ``test_ipv6_bc_failover`` (``top_ipv6_bc``)
     - port 0 on UDP/IPv6 and port 1 on Layer 2, with the checks of ``test_bc_failover``. Master B has currentUtcOffset 36, so the dataset of the serving port changes at each failover, and the change is aimed at an Announce on the line. Every Announce must carry one dataset wholly
     - phase step -32.7 ps, PPS step -32.0 ps, largest change 0.024 ps between ``clk_ref`` edges, no step, return in 10.0 intervals. The UTC offset change landed 26 cycles into an Announce of port 1 and 22 cycles into one of port 0, 4 and 16 Announces of the two datasets, 119 and 220 frames exact and clean in tshark
   * - ``test_ipv6_bc_failover_udp`` (``top_ipv6_bc_udp``)
     - the same with port 0 on UDP/IPv4 and port 1 on UDP/IPv6
     - phase step -38.7 ps, the dataset changes landed 26 and 22 cycles into an Announce, every frame whole

Transparent clock tests
-----------------------

The tests in ``dv/tests/top_tc`` run the BC test build in transparent mode
(``TC_CTRL.MODE`` 1, committed before the links come up). A model master sits
on one port and a model slave behind the block on the other (``tcenv.py``).
The master answers the Delay_Req of the block's recovery port and the
forwarded ones of the model slave, each by its sourcePortIdentity. It puts a
correctionField of 0, +2,500.26 ns or -1,200.07 ns into its Syncs in turn, as
an upstream transparent clock would, and sends UDP/IPv4 frames with a UDP
checksum for odd sequenceIds and with 0 for even ones. After every second
Follow_Up it also sends one of a Pdelay_Req to the peer-delay group, a
Signaling message to the block's own MAC address, a Management message and a
Sync of domain 5 to the primary group, and a non-PTP frame to the Layer 2
group. The slave sends a Delay_Req with correctionField -3,000 after each
forwarded Follow_Up and takes one offset sample from each Sync, Follow_Up and
Delay_Resp, with the asymmetry of the fixed delays outside the block known.

The bench keeps every frame each far end sends with its SFD time and every
frame the block sends. Each frame the block sends must be either its own
Delay_Req or the next forwardable frame that arrived on the other port (the
forwarding rules decide, from the model), and it must equal byte for byte the
frame the model builds from that ingress frame and the residence the block
added. The residence of each corrected frame is compared with the true one,
from the SFD times of the model plant at the two SerDes ports and the local
delays of the two ports, in the master's time. Over the corrected frames of
each ingress port that left while LOCKED in a window, the error must have a
mean within +/-50 ps and an RMS of at most 60 ps, and no single frame may be
off by more than 250 ps. A forwardable frame that has not left 100 us after it arrived
fails the test, and so does any Sync, Follow_Up, Announce or Delay_Resp of
the block's own from link-up on. Every window also checks the counter changes
against the frames matched in it (no drop allowed), ``TC_RESIDENCE`` against
the last corrected frames, the block's PPS error and ``DELAY``, and decodes
every forwarded frame with tshark with UDP checksum validation on. Every frame
a far end sends that the block does not handle by the parser rules must reach
the host RX stream and no handled one may, so forwarding leaves the host
decision alone.

The residence error is mostly the block's RX timestamp error, whose spread
comes from the 20 ps of link noise and the 62.5 ps steps of the DDMTD phase.
It measures 32 to 40 ps RMS per ingress port. A bound of 100 ps on each
message lay only about 2.7 times that RMS out, so a window of 135 corrected
frames can exceed it from the noise alone, as a Delay_Req 100.8 ps short
in ``test_tc_lock_udp4`` shows. We therefore bound the mean and RMS, which
measure the accuracy, and keep a per-message bound of 250 ps, about six times
the RMS, that only a wrong timestamp or a wrong correction exceeds.

The figures of the first four rows below come from ``make test`` on
revision 08bd204 (``top_tc_l2`` and ``top_tc_udp``).

.. list-table::
   :header-rows: 1

   * - test (build)
     - what it checks
     - measured
   * - ``test_tc_lock_l2`` (``top_tc_l2``)
     - cold lock over Layer 2 with the master on port 0 and port 1 LISTENING, then 64 Sync intervals LOCKED with the checks above. The model slave must meet +/-150 ps mean and 100 ps RMS, and the block's own PPS the same bounds
     - LOCKED 180,664 cycles after link-up. 350 frames forwarded (286 and 64), residences up to 1.16 us. Residence error of the 71 corrected frames from port 0 mean 6.5 ps, RMS 32.4 ps, largest 89.0 ps, and of the 64 from port 1 mean -2.1 ps, RMS 40.0 ps, largest 68.8 ps. Model slave over 64 exchanges mean -6.2 ps, RMS 26.6 ps, largest 61.9 ps. PPS mean 11.1 ps, RMS 30.0 ps
   * - ``test_tc_master_moved`` (``top_tc_l2``)
     - the master leaves port 0 for port 1 with its sequenceIds running on and the slave goes the other way. The block must fail over as in ``test_bc_failover``: LOCKED on port 1 within 32 intervals, and from 16 intervals before the move to 16 after the lock every edge within the time error bound and the mean phase and PPS error moved by at most 62.5 ps. Port 0 must then be LISTENING, frames must be forwarded in both directions during the failover, and 32 intervals must pass the checks above
     - HOLDOVER, TIME_ACQUIRE and LOCKED on port 1 within 10 intervals, phase step -0.2 ps, PPS step -1.9 ps, largest change 0.023 ps per edge and -43.8 ps per PPS edge (bound 147.4 ps). 144 frames forwarded during the failover (27 and 117). Over 32 intervals 174 frames forwarded. Residence error of the 32 corrected frames from port 0 mean 10.6 ps, RMS 36.9 ps, largest 67.3 ps, and of the 35 from port 1 mean -5.7 ps, RMS 36.8 ps, largest 98.7 ps. Model slave mean 10.5 ps, RMS 24.9 ps. PPS mean 3.8 ps, RMS 25.9 ps
   * - ``test_tc_lock_udp4`` (``top_tc_udp``)
     - as ``test_tc_lock_l2`` over UDP/IPv4, with the block's priority1 at 64, so that its own dataset is better than the master's
     - passes. Residence error of the 71 corrected frames from port 0 mean 6.6 ps, RMS 37.4 ps, largest 96.2 ps, and of the 64 from port 1 mean 10.2 ps, RMS 39.5 ps, largest 100.8 ps (a Delay_Req). Model slave mean 2.2 ps, RMS 22.2 ps, largest 61.0 ps. PPS mean 9.2 ps, RMS 35.8 ps. 168 forwarded frames with a UDP checksum validated by tshark and 183 with 0 kept
   * - ``test_tc_lock_udp6`` (``top_tc_udp``)
     - the master, the slave and both ports change to UDP/IPv6 at one commit. The block must be LOCKED again within 40 intervals and forward UDP/IPv6, and then 64 intervals must pass the checks above
     - residence error of the 71 corrected frames from port 0 mean 18.9 ps, RMS 38.5 ps, largest 98.6 ps, and of the 64 from port 1 mean 21.0 ps, RMS 37.2 ps, largest 84.3 ps. Model slave mean -0.1 ps, RMS 23.0 ps, largest 70.3 ps. PPS mean -10.5 ps, RMS 13.0 ps. 351 frames, every UDP checksum validated by tshark

   * - ``test_tc_faults_group`` (``top_tc_f_faults``)
     - eleven scenarios on one lock, with test frames of all three transports
       in a domain of their own so that the time transfer ignores them. A host
       step swept cycle by cycle across a Sync's departure (each Sync dropped
       and counted in ``CNT_TC_DROP_TS`` or forwarded with the residence of
       the block's own clock edges, within 250 ps), a step while frames wait
       behind a host frame, a servo step under a stream of Syncs,
       ``TC_MAX_RESIDENCE`` before and after its commit, three egress link
       losses (frames waiting, frames arriving while down, Syncs through the
       link's return), three more egress link losses while a long forwarded
       frame is on the line with two frames waiting behind it, each followed
       by the link's return under a stream of Layer 2 frames every 45 cycles
       and checked against the model's counters exactly
       (``test_tc_link_change``), a commit of boundary mode with a long frame
       being written at the commit tick and the commit back, ``rst_rx`` of
       the ingress and of the egress port and ``rst_ref`` in the middle of
       forwarded frames. Every scenario checks that each forwardable frame
       ends in exactly one counter, ``IRQ_STATUS.TC_DROP`` and ``irq``, and
       decodes both lines with tshark. A window reads the counters 200 cycles
       after its quiet end and matches the lines 800 cycles after the read,
       because a frame still on the line at the read is already counted
     - passes. A host step lands 47 cycles after its request. The SFD leaves
       8 cycles after the frame's selection on every transport. Steps that
       land between the SFD and the first word of a Sync drop the Sync as a
       timestamp drop (design review F-12). The largest
       residence error outside the steps was 115 ps, against the 250 ps of
       this test. In each link change the long frame was cut on the line and
       stayed counted in ``CNT_TC_FWD_0`` from its selection, the two frames
       behind it went to ``CNT_TC_DROP_FLUSH_0`` at the drop, and the first
       frame stored after link-up arrived between 10 cycles before and 23
       cycles after the poll that saw the link up and left with the latency
       of an idle egress (68 cycles from SFD to SFD). Counters per round
       ``CNT_TC_FWD_0`` 24, 24, 24 and ``CNT_TC_DROP_FLUSH_0`` 87, 100, 99, as
       the model gives. With the counters read at the quiet point itself, a
       Delay_Resp on the line at the read made ``test_tc_mode_to_transparent``
       count one frame more than had arrived whole, and the frame was whole
       at the far end 800 cycles later
   * - ``test_tc_frames_group`` (``top_tc_x_frames``)
     - equal datasets with the block's clockIdentity lower (locks, forwards,
       sends nothing of its own), frames that must not be forwarded from both
       ports (Pdelay_Req to the three peer-delay groups, unicast by MAC and by
       IP, a bad CRC, one byte over ``MAX_FRAME_LEN``, non-PTP, versionPTP 1
       and 3, IPv6 Syncs of 64, 77 and 99 bytes, an IPv4 Sync of 79 bytes)
       with their host decision unchanged, frames that hold the header but
       not the whole message forwarded unchanged, IPv4 and IPv6 checksums
       that come out 0x0000 after the update, negative and saturating
       correctionFields, bursts of 19 minimum frames behind 1,518-byte host
       frames in both directions, an overload of 24 Sync intervals at line
       rate, a seconds rollover inside a residence, and a burst of 48 frames
       of all three transports into port 0 at the shortest spacing its PCS
       and MAC RX take (end of packet, one idle ordered set, then ``/S/``
       followed at once by the SFD, 35 to 60 words from SFD to SFD). Every
       frame is compared byte for byte with the model, every counter
       exactly, and every frame decoded by tshark with IP and UDP checksum
       validation. The residence of each corrected frame must be within
       250 ps plus 3.05 ppm of the residence, and over the run the errors of
       each ingress port must meet the mean and RMS bounds above
     - passes. Five of the six bursts reached 19 frames held at once and all
       were forwarded in order with no drop. In the overload 14 of 2,181
       frames toward port 0 were dropped whole, and ``CNT_TC_DROP_SPACE_1``
       read 14. Syncs across the rollover left with residences of 10.3 and
       9.5 us, correct. The 48 frames at the shortest spacing were all
       forwarded whole and in order, up to 9 held at once, with no drop.
       Residence error over the run of the 1,205 corrected frames from port 0
       mean -9.6 ps, RMS 31.5 ps, largest 103.6 ps, and of the 815 from
       port 1 mean -6.8 ps, RMS 31.8 ps, largest 97.4 ps (CI run of revision 62d3b2a)
   * - ``test_tc_ip_fragment`` (``top_tc_fragment``)
     - transparent mode with both links up, no lock and the model master
       silent. The partner of each port sends UDP/IPv4 Syncs to 224.0.1.129
       with the more-fragments flag set, with fragment offset 5, with both,
       and with the don't-fragment flag and offset 0x1FFF, a Follow_Up with
       the more-fragments flag, and one whole Follow_Up. No fragment may
       leave the block, only ``CNT_TC_FWD`` of each direction may move and
       only by 1 for the whole Follow_Up, every fragment must reach the host
       RX stream with its port as ``tdest``, and no bound checker may stop
       the simulation
     - passes. Each direction forwarded the whole Follow_Up alone, with
       ``CNT_TC_FWD`` up by 1 and every other counter unchanged, and the five
       fragments of each port reached the host

The bench checks themselves run in ``model_tc`` against an ideal forwarder
built from the model, with no RTL. There they must be quiet on good
forwarding over each transport (residence error below 0.1 ps, slave offset
error below 1 ps) and must fail on a Sync residence 200 ps too long (which also
moves the slave by 100 ps), a slave bound exceeded, a dropped or changed
frame, a UDP checksum left stale and a Sync of the block's own.

The unit is also checked on its own. ``tc_ingress_1024`` and
``tc_ingress_64`` drive the writer at both buffer sizes with every row of the
forwarding table, the length limits, each status bit, full buffers and frame
slots, flushes and steps, against a Python reading of the rules. The bench
keeps its own copy of the buffer from the write port. At each commit it
compares the two header words, the timestamp and arrival words and every
other frame word with the frame, and it checks that the header words are
written in the two cycles after the decision, that ``commit_ptr`` moves at
the end of the second and that no held word is ever written. Frames 0 to 4
idle cycles behind a committed frame are refused for space below 3 and
stored from 3 on, and a frame behind one that was not committed is always
stored. ``tc_unit`` drives ``sq_tc`` with both directions, a stand-in for
MAC TX per port and an independent computation of the residence, the
saturating add and the UDP checksum (also recomputed from scratch over the
pseudo-header). It covers the burst behind a host frame, held minimum event
frames of each transport leaving with no cycle lost (one every 42 cycles for
Layer 2), frames in both directions at the shortest gap MAC RX delivers (4
idle cycles), the age limit at its edge, invalid and stale timestamps, steps
while waiting and in the selection cycle, flushes and the buffer and slot
limits. In ``ipv4_fragments_keep_host_decision`` UDP/IPv4 Syncs to the PTP
group that are fragments (more-fragments flag set or a nonzero offset) must
not be forwarded and must move no counter, and the whole datagrams
between them, with DF set and clear, must be forwarded and corrected. In
``seconds_corner`` the time of day runs at its largest trim
(24 ns a cycle) with ``TC_MAX_RESIDENCE`` above its clamp, so a Sync that
waits the longest allowed 62,499,999 cycles leaves 1.5 s after its RX
timestamp, with seconds 2 apart, and must carry the exact residence, while
a Sync in the other direction that would wait one cycle longer is dropped
for age. This test simulates a second of ``clk_ref`` and takes about five
minutes, so it runs as an entry of its own, ``tc_seconds``, and the mutant
rows of the unit use the quick ``tc_unit``.

ESMC tests
----------

The tests in ``dv/tests/top_esmc`` run the OC test build with ESMC on. The
far end of the link carries an ESMC partner, which sends an information PDU
every 4,000 words (one PPS period) and any PDU or broken frame a test asks
for, and keeps every slow-protocol frame of subtype 0x0A that the block sends.

Every PDU the block sends is checked against the model. A poller reads
``STATUS`` and ``PORT_STATUS`` every 256 cycles, and the QL that a PDU must
carry follows from the polls around it (from 200 cycles before its /S/ to the
first poll after it) through the block QL table and the transmit QL rule of
the ESMC description. The PDU must then equal, byte for byte, the model's PDU
for that QL and for a configuration that can be in force, as for the frames
of the UDP/IPv6 tests, and the configurations must never go back. The event
flag must be set exactly when the QL differs from the QL of the PDU before,
except on the first PDU after a link-up, a reset or a change of
``TX_ENABLE``. An event PDU must leave within 300 cycles of the first poll
that shows its QL, every PPS edge must be followed within 300 cycles by a
PDU, with at most one information PDU among them, and no period may hold more
than 10 PDUs. tshark must decode every PDU as ESMC, without a warning, and
read the same version, event flag, QL and extended TLV as the model. The
stream checks are shown to catch a wrong QL, a missing event flag, an event
that waits for the next tick, a missing tick, a flood and QL-DNU while
LISTENING in the model self-tests (``test_esmc_checkers.py``).

The ESMC records of the event log are compared with the events of the model's
port, code, port and data word, in order.

.. list-table::
   :header-rows: 1

   * - test (build)
     - what it checks
     - measured
   * - ``test_esmc_oc_slave`` (``top_esmc_slave``)
     - the OC slave on the lock link with ``TX_ENABLE``, ``RX_ENABLE`` and
       ``QUALIFY`` set from reset, the ESMC timers and the minimum at their
       reset values, and the free-run, holdover and locked QLs set to
       QL-SSU-B, QL-SSU-A and QL-PRC so that every source of the block QL can
       be told apart. The cold lock must log no ESMC record and set
       ``IRQ_STATUS.QL_CHANGE``, and the 8 Sync intervals after it must log
       no record at all (ES-3). The master's QL then falls to QL-DNU in a
       PDU sent right behind an Announce and 4,000, 8,000 and 16,000 words
       after one, since each Announce starts a state decision. Each time the
       block must log ESMC_QL_FALL and ESMC_INELIGIBLE and reach HOLDOVER
       within two Sync intervals of the PDU's arrival, with the port PASSIVE,
       and be LOCKED within 32 Sync intervals of the QL-PRC PDU that follows
       (ES-1). When the master's PDUs stop, ESMC_TIMEOUT must be logged
       between 4 and 5 PPS periods after the last one, with the model port
       given the PPS edges seen since then, HOLDOVER must follow
       within two Sync intervals and ``CNT_ESMC_TIMEOUT`` must count once.
       A cut fiber must fail the received QL no later than the first status
       read that shows the link or the PCS sync down. After a re-link with
       the word divider 7 bits later, the block must be LOCKED within 32
       Sync intervals with the PPS mean error over 16 intervals within
       +/-150 ps, the re-lock figure of ``test_oc_relock_faults`` with ESMC
       on. A second re-link delays the partner's first PDU by 2,000 words,
       so it arrives after the first Announce, and must also lock within 32
       Sync intervals (ES-1). Over the whole run the block must never send a
       Sync or an Announce toward its master (ES-7), and its PDUs must pass
       the stream checks from reset and across both re-links (ES-4)
     - LOCKED at cycle 184,849 with no ESMC record. The QL-DNU PDUs arrived
       43, 3,992, 7,992 and 15,992 cycles after the Announce, both records
       0.005 Sync intervals after each, HOLDOVER at the next poll (at most
       0.058 intervals) with the port PASSIVE, and LOCKED again 5.0 to 5.3
       intervals after QL-PRC. Timeout after 4.31 PPS periods, LOCKED 6.0
       intervals after the PDUs returned. ``RX_VALID`` read 0 three cycles
       before ``PORT_STATUS`` showed the cut. Re-link LOCKED after 41,182
       cycles (10.05 intervals), PPS mean 16.4 ps over 16 edges, and with
       the first PDU 1,992 cycles after the first Announce after 13.92
       intervals. No Sync or Announce toward the master, 177 PDUs exact and
       decoded, 149 ticks checked
   * - ``test_esmc_oc_master`` (``top_esmc_master``)
     - the OC as master to the model slave peer, with ``TX_ENABLE`` and
       ``RX_ENABLE`` set. Seventeen frames go to the parser one by one: good
       PDUs with and without the extended TLV, a wrong OUI, slow-protocol
       subtype, ITU subtype and version, no QL TLV, a QL TLV of length 3, an
       extended TLV of length 19, an unknown TLV after the QL TLV, a runt, a
       bad CRC, a wrong destination, an LACP frame and an unlisted SSM code.
       After each, ``CNT_ESMC_RX``, ``CNT_ESMC_FORMAT_ERR``, ``ESMC_STATUS``
       and the extended TLV registers must move as the model's port does,
       and the host RX stream must receive exactly the frames that the model
       sends to the host. A change between acceptable codes must set
       ``IRQ_STATUS.QL_CHANGE`` without a record. With ``QUALIFY`` set, a
       fall to QL-DNU must log ESMC_QL_FALL, and with ``MIN_QL`` committed
       as 0xF and then 0x0, the port must read ``ELIGIBLE`` 0 at each of
       three PPS periods (ES-5). Seven commits then change the free-run QL,
       the MAC address, the clock identity and the extended TLV enable in
       turn, each on a tick at which host frames hold the line, so that a
       PDU requested at the tick waits. Every PDU must match one
       configuration wholly, one event PDU must leave per change of the
       transmit QL, and the TX counters must equal the PDUs received. Last,
       ``rst_dmtd`` and then ``rst_ref`` are pulsed 12 cycles into a PDU on
       the line and ``rst_rx`` 30 cycles into a PDU arriving. The cut
       received PDU must not be counted and the QL must return, and after
       ``rst_ref`` every ESMC register must read its reset value and the cut
       PDU must be the only bad frame
     - every parser case counted and decided as the model says, eight
       frames to the host. ``ELIGIBLE`` 0 at all six reads, ESMC_QL_FALL
       with data 0x2141F. The PDU of every commit tick waited 163 to 215
       cycles behind the host frames and carried every field of its commit,
       one event PDU for each of the 6 changes of the transmit QL, and the
       TX counters equal the 32 information and 6 event PDUs received. The
       rx reset cut a PDU 30 cycles in, which was not counted, and the QL
       was valid again after 7,184 cycles. After ``rst_ref`` every ESMC
       register read its reset value and the cut PDU was the one bad frame.
       49 PDUs exact and decoded, 37 ticks checked

The boundary clock tests in ``dv/tests/top_esmc_bc`` check the PDUs of both
ports in the same way, with one addition. A port that forwards the QL of the
locked port can send a QL that no poll saw, because the partner of the locked
port may change it twice between two polls. The QL of every PDU that this
partner sent and the block accepted therefore also counts, when it may have
been the received QL at some cycle from 207 to 7 cycles before the /S/ of the
PDU. The 7 cycles run from the request to the first word (2), to the
preamble (1) and through the PCS (4), and the 200 before them allow for a
frame on the line. An accepted QL reaches the transmit QL 6 to 44 cycles
after the last bit of its PDU at the SerDes, which is the receive path to
``rx_accept`` (at most 40 cycles) and then the received, block and transmit
QL registers (4). With ``QUALIFY`` set such a QL must still be acceptable,
and otherwise it gives the holdover QL, as in the block QL table. A PDU with
a QL that the locked port neither received in that span nor showed in a poll
fails. In the failover run exactly one PDU needs this rule, a QL-SSU-A event
PDU of port 1 at cycle 724,720 while the QL of master A flaps every 250
words, and with that QL taken out of the accepted ones the same PDU fails.

.. list-table::
   :header-rows: 1

   * - test (build)
     - what it checks
     - measured
   * - ``test_esmc_bc_failover`` (``top_esmc_bc_failover``)
     - one cold lock on master A (port 0), with master B on port 1, then
       three scenarios in turn. QL fall: with ``QUALIFY`` set and
       ``MIN_QL`` QL-SSU-A, A's QL goes from QL-PRC to QL-SSU-B, and the
       block must log ESMC_QL_FALL and ESMC_INELIGIBLE with the model's data
       word, fail over to B with the step checks of ``test_bc_failover``
       (every ``clk_ref`` and PPS edge, time of day never decreasing), and
       with ``WAIT_TO_RESTORE`` 3 return to A only after three PPS ticks.
       Flapping QL: A's QL alternates between QL-SSU-A and QL-PRC every 250
       words, 48 times, with one PDU sent with a bad CRC. Port 1 must send at
       most 10 PDUs in every PPS period, the last one with the final QL, the
       log must hold only the CRC record, and after A's link drops right
       behind the ninth PDU of a period port 1 must send QL-DNU at once as
       the tenth (ES-2, ES-3). QL-DNU at distances: A sends QL-DNU 0, 4,000,
       8,000 and 16,000 words after an Announce, and each time the block
       must fail over to B within two Sync intervals (ES-1)
     - failover step -24.9 ps (``clk_ref`` phase) and -22.9 ps (PPS),
       largest change 0.024 ps per ``clk_ref`` edge. Eligible again 3 ticks
       (2.874 periods) after QL-PRC returned. 9 PDUs in each flapping
       period, the final QL 2,839 cycles after the last change, QL-DNU 49
       cycles after the link drop as the tenth PDU, one CRC record and no
       ESMC record. Failover 50 to 144 cycles after each QL-DNU PDU, both
       records 0.005 intervals after it. 196 PDUs of port 0 and 252 of
       port 1 decoded
   * - ``test_esmc_bc_holdover_ext`` (``top_esmc_bc_holdover``)
     - master B on port 1 is better than A but sends QL-DNU. Port 1 must
       stay PASSIVE and B must receive no Sync, Follow_Up or Announce while
       port 1 is ineligible (ES-7). When A's link drops the block must go to
       HOLDOVER, not to port 1, and stay there until B sends QL-PRC, then
       lock on B. Extended TLV: A sends a TLV with its own identity, counts
       and flags, and port 1 must forward it with the eEEC count plus one
       while locked on A, and send the originated TLV in free run and
       holdover (ES-6), every PDU decoded by tshark
     - port 1 PASSIVE in all 878 polls while ineligible, HOLDOVER 47 cycles
       after the link drop, LOCKED on B 10.8 Sync intervals after its
       QL-PRC. Forwarded TLV with the eEEC count 3 to 4 and every other
       field as received, originated TLV with code 0x22 in free run and 0xFF
       in holdover and on QL-DNU

Power-up tests
--------------

The tests in ``dv/tests/top_power`` apply the power-up rule of the interface
specification (Resets) themselves, in place of the bring-up of the
environment, and start the block from random contents. Verilator gives every
variable a random initial value from the seed of the run
(``+verilator+rand+reset+2`` with ``+verilator+seed``), so a flop that no
reset reaches keeps garbage, and a test fails at once if every sampled
output reads zero before the first edge. Random contents are fixed at time
zero, so the one build runs four simulations: a power-up on each of the seeds
301, 302 and 303, and one simulation with the two power-on reset tests on
seed 304 (``python3 dv/run_tests.py -k top_power``).

The tests measure the period of every clock just before each reset and take
the longest (the helper clock, about 16.06 ns). Every reset is asserted in
the same time step, held for 8 of those periods plus a random part of one,
and ``rst_por`` then leaves at an arbitrary point of a cycle. Each domain
reset leaves at a falling edge of its own clock, the first at least 4 periods
after ``rst_por`` and the others after it, in the order of the test. Where
the test says "at the minimum", the first domain leaves at the first falling
edge of its clock that is 4 periods after ``rst_por``.

What a reset must give is taken from the specification, never from a run.
The time of day restarts at zero in the last cycle of ``rst_ref`` and counts
16 ns per cycle, so the first PPS edge comes 4,000 cycles later and falls
2,000 cycles after that (``PPS_WIDTH``). Each DAC is sent code 32,768 before
any loop update. Every register reads its reset value from the register
tables, except the live fields and the record registers that hold nothing
while their valid bit is low. The sweep checks ``TIME_TIMEOUT`` and the sum
of the three stage timeouts against the reset values given in the interface
specification under Parameters. The log stays empty until link-up, and a cold
start may then log only link-up, the bit-slide change to the divider phase,
the master change, LOCKED reached and one DDMTD glitch from the recovered
clock jumping onto the line. While ``rst_ref`` is high the block's TX words
are not specified, so the far end's complaints about them are kept apart and
reported, not failed.

.. list-table::
   :header-rows: 1

   * - test (build ``top_power``)
     - what it checks
     - measured
   * - ``test_power_up_random`` (seeds 301, 302, 303)
     - the domain resets leave in a random order after the power-up rule.
       During ``rst_ref`` the signals ``s_axis_tready``, ``m_axis_tvalid``
       and ``s_apb_pready`` are low, and at the end of the hold both DAC
       links are idle (``cs_n`` high, ``sclk`` low) with ``pps_out`` and
       ``irq`` low. Every register reads its reset value, the time of day
       and the first PPS pulse are as above, both DACs get 32,768 first and
       no SPI violation follows. Until link-up every TX word from the fifth
       cycle after ``rst_ref`` decodes as an idle or a ``/C/`` with no
       frame and no code or disparity error, the log is empty, no host RX
       transfer appears and ``irq`` never rises. The block then locks as in
       ``test_oc_slave_lock``, within the sequencer bound and with
       ``BITSLIDE`` on the divider, logs only the cold start events, and
       stays LOCKED for 8 Sync intervals with every PPS edge within
       ``TIME_LOCK_THR`` of the master and no event
     - all three pass, with the release orders rx-dmtd-ref, dmtd-rx-ref and
       ref-dmtd-rx. No register off its reset value, 3,002 to 3,005 ``/C/``
       sets and nothing else on the TX port before link-up, LOCKED 84,162,
       92,610 and 84,160 cycles after the reset, worst PPS edge 234, 117 and
       181 ps from the master
   * - ``test_por_while_locked`` (seed 304)
     - a power-up and a cold lock, then ``rst_por`` with every domain reset
       by the rule, in a random order, between two Delay_Reqs of the block
       while the master keeps sending. The same reset checks as above
       follow, with the link live (the receiver may align and negotiate
       during the register sweep), then the block must lock again like a
       cold start and stay inside the lock threshold for 8 intervals. The
       block's frames must be Delay_Reqs only, consecutive before the reset
       and numbered again from 0 after it, and no host RX transfer or
       ``irq`` rise may appear
     - first lock 86,467 cycles after the power-up, again 60,908 cycles
       after ``rst_por`` (release order rx-dmtd-ref), no event but the cold
       start ones, worst PPS edge 68.8 ps. 15 Delay_Reqs before the reset and
       17 after it, from 0
   * - ``test_por_release_orders`` (seed 304)
     - the six orders of the ref, rx and dmtd resets, the first one out at
       the minimum, with the peer's link connected at the assertion and a
       new divider phase each time. A host frame is offered on ``s_axis``
       from the first cycle after ``rst_ref`` and must be taken in that
       cycle. Because the link is down then, it must be counted once in
       ``CNT_HOST_TX_FRAMES`` and ``CNT_TX_DROP_LINK`` and never reach the
       line. As soon as ``LINK_UP`` reads 1 the peer sends a Sync of domain
       1, which must reach ``m_axis`` exactly once, and a Delay_Req, which
       comes in LISTENING and must not be answered, and a second host frame
       goes in, which must reach the line exactly once. When the port is
       MASTER the checks of ``test_oc_master_l2`` apply from the first Sync,
       which must carry sequenceId 0, with t1 exact against a time of day
       counted from zero at the reset. On a quiet line ``CNT_RX_FRAMES``
       must equal the frames the peer sent, ``CNT_HOST_RX_FRAMES`` must be
       1 and ``CNT_TS_MISMATCH`` 0, and the log may hold only link-up, the
       bit-slide change and one DDMTD glitch
     - all six pass, the first domain out 4.04 to 4.79 periods after
       ``rst_por``, the first host beat taken in the first cycle, link-up
       3,433 to 3,873 cycles after the reset, worst t4 35.7 to 95.5 ps

Broken power-ups were run with the test file changed outside the suite, on
the same build and on a build without the bound checkers, to see what each
test shows by itself:

.. list-table::
   :header-rows: 1

   * - power-up
     - ``test_power_up_random`` (301 to 303)
     - ``test_por_release_orders`` (304)
     - ``test_por_release_orders`` without the checkers
   * - ``rst_por`` never asserted
     - pass
     - pass
     - pass
   * - ``rst_por`` released 6 periods after the last domain reset
     - pass
     - fails in the first power-up, MAC RX hands on a word with no valid
       octet (``sq_mac_rx_ts_checker``, ``a_keep_known``)
     - fails in all six orders, ``CNT_RX_FRAMES`` reads 26 or 8 where the
       peer sent 6 frames
   * - domain resets released together with ``rst_por``
     - fails on seed 303, the async FIFO's read side is active three edges
       into a write reset (``sq_async_fifo_checker``). Passes without the
       checkers
     - fails in the first power-up (``a_keep_known``)
     - fails in three orders, ``CNT_RX_FRAMES`` reads 26 or 7 where the peer
       sent 6 frames

A power-up without ``rst_por`` passes because the domain resets, held
together for 8 periods, let every crossing finish the transfer that its
random toggles announce, and the word is discarded in the reset. A two-state
simulation cannot show more than that. The missing power-on reset shows in
the gate-level reset check, which carries X through the toggles. The line is
dead during the power-ups of ``test_power_up_random``, so a FIFO that comes
out of a broken power-up in a bad state has nothing to deliver there, and
only the release-order test, with the peer on the line, sees the phantom
frames.

Reset, link-up and step corner tests
------------------------------------

The tests in ``dv/tests/top_corners`` put a domain reset, a link-up or a time
step on the cycles where the specification is easiest to miss. They run on the
OC and BC test builds as ``top_corners_oc`` and ``top_corners_bc``. The first
three tests also run with the product parameters as ``top_corners_product_oc`` and
``top_corners_product_bc``. The product file lists set only ``NUM_PORTS`` and
the testbench would hand the block its own defaults, so these entries give the
testbench the product column of the interface specification, with the gains
left at the testbench defaults, which none of these tests depends on. With a
PPS period of 1 s a commit would wait 62.5 million cycles, so there the
link-up test sets the time 16 us short of a period boundary before it waits.
Each test is a simulation of its own on the entry's build, so a bound checker
that stops one test leaves the others to run
(``python3 dv/run_tests.py -k top_corners``). The pins are sampled after every
``clk_ref`` edge, and every expected level comes from the interface
specification and the unit descriptions.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - measured
   * - ``test_dac_frames_across_ref_reset``
     - every ``rst_ref`` sends code 32,768 to both DACs, and the next reset,
       two cycles long, cuts into that frame. The reset starts 1 to 18, 30,
       50 and 95 to 99 cycles after ``cs_n`` fell, timed first on the helper
       DAC and then on the main DAC, which covers every phase of the first
       four bits and the end of the frame. For example, offset 13 is the
       edge at which ``sclk`` falls after three bits and 14 the edge after
       it. Both DACs are decoded from their pins. Every frame must have
       exactly 24 ``sclk`` cycles and carry 32,768 behind eight zero bits,
       ``sclk`` must be low on both sides of the ``cs_n`` rise, so that
       ``cs_n`` rises at least one cycle after the last falling edge, and
       ``cs_n`` must never stay low for more than 104 cycles. Both DACs must
       finish a whole frame after the last reset
     - in all four entries 51 or 52 frames on each DAC over the 50 resets,
       every one whole and carrying 32,768, and no ``cs_n`` rise within a
       cycle of a falling edge of ``sclk``
   * - ``test_link_up_an_off_relinks``
     - ``PORT_CTRL.AN_ENABLE`` is committed to 0 and the link partner runs
       without auto-negotiation. Twenty clean link-ups follow, each with the
       word divider 7 bits further on, so every phase is used once, and in the
       BC with port 1 9 bits away from port 0. From the connection to 1,000
       cycles after ``LINK_UP`` reads 1, each port must log exactly one
       link-up record (0x80) and no link-down record (0x01). The line then
       goes dead until ``LINK_UP`` reads 0, and the records of the drop are
       discarded
     - one 0x80 and no 0x01 in each of the 20 link-ups of each OC entry and
       the 40 port link-ups of each BC entry, with ``LINK_UP`` read 1 at most
       489 cycles after the connection
   * - ``test_event_log_ref_reset_pulse``
     - ``rst_dmtd`` for 16 cycles of its clock makes every DDMTD channel
       lost, which logs 0x51 for each channel a few cycles later. ``rst_ref``
       is raised for one cycle 2 to 8 ``clk_ref`` cycles after ``rst_dmtd``
       rose, while those records are written. No bound checker may fire, and
       three beat periods later the log must be empty, because the reset
       clears it and the lost level stays high from the reset until the next
       tag. A ``rst_dmtd`` alone before and after the trials must log 0x51
       for every channel, which shows that the channels were live
     - no checker fired and the log read ``LEVEL`` 0 after each of the seven
       resets in all four entries. In the product entries a beat period is
       16,385 cycles, so the test runs 492,000 cycles there
   * - ``test_step_lands_beside_pps_tick``
     - two host steps of +64,000 ns (one PPS period). The first lands, at
       the ``TOD_CMD`` access plus 47 cycles (33 + R with R = 14), in the
       cycle after a free-running tick, and the second in the cycle before
       one. By the PPS rule of the time-of-day description both give ticks
       in two cycles in a row. ``pps_out`` must be high from the first tick
       until ``PPS_WIDTH`` cycles after the second, because the second tick
       restarts the pulse, and the next pulse must rise one period after the
       free-running tick. A ``TOD_NS`` snapshot of the landing cycle in the
       first case, and of the cycle before the landing in the second, must
       show the step taken and not yet taken
     - ``pps_out`` high for 2,001 cycles from the first tick in both cases,
       snapshots of 128,016 ns at the first landing and 255,968 ns before the
       second, and the next pulse one period after the free-running tick

Monitors
--------

These run throughout every top-level test.

.. list-table::
   :header-rows: 1

   * - invariant
     - how it is checked
   * - nanoseconds below 10^9
     - every timestamp in every PTP message the block sends, and every ``TOD_NS`` read
   * - one timestamp per frame
     - t1 against the Sync's SFD edge (exact), t4 against the Delay_Req's arrival (1 ns), Delay_Resp sequenceId and requesting port
   * - DAC codes in range
     - both decoded DAC codes against the programmed ranges at every PPS edge, and no SPI framing or timing violation
   * - sequencer bound
     - every acquisition attempt (from entry to an acquiring stage, or a return to HELPER_ACQUIRE) ends in LOCKED, HOLDOVER or FREE_RUN within the sum of ``HELPER_TIMEOUT``, ``MAIN_TIMEOUT`` and ``TIME_TIMEOUT``, polled every 1,024 cycles
   * - time never decreases
     - successive ``TOD_NS`` snapshots while ``TIME_VALID``, PPS edges never closer than half a period
   * - SerDes use
     - bit-slip pulses at least 32 cycles apart, the SFD in lane 1, clean 8B/10B on the TX port

Requirements
------------

The corner cases and invariants below are required at the top level. Each
row names the test that covers it and the assertion that fails when it is
broken.

.. list-table::
   :header-rows: 1

   * - requirement
     - test (build)
     - assertion
   * - corner case: nanosecond rollover during a capture
     - ``test_oc_ext_events`` (``top_oc_events``), ``test_oc_relink_stale_delay``
       (``top_oc_relink``), ``test_oc_relock_faults`` and
       ``test_oc_slave_lock`` (``top_oc_slave``)
     - external event stamps taken 3 and 1 cycles before and after a second,
       and on the second, equal the time of day of their sampling edge with
       the seconds carried. The master's seconds roll over 3 ms into the
       re-link test, during the first re-link, 20 ms into the re-lock test
       and 4 ms into the lock test, inside its accuracy run, and the lock,
       PPS and ``DELAY`` checks hold across it. No
       top-level RX timestamp falls in the first 16 ns of a second. The MAC
       unit test ``rx_timestamp_first_ns_of_second`` (build ``mac``) puts RX
       timestamps there and just before the second at six phases, lanes and
       slides, all equal to the model bit for bit
   * - corner case: sequenceId wrap
     - ``test_oc_slave_lock`` (``top_oc_slave``),
       ``test_oc_master_negative_correction`` (``top_oc_events``)
     - the master's Syncs 65535 and 0 leave during the accuracy run,
       ``CNT_SEQ_GAP`` stays 0 and the block is LOCKED at all 64 polls.
       As master, the peer's Delay_Req sequenceId wraps and every Delay_Resp
       names its own request (65532 to 3). The block's own sequenceId
       counters do not wrap in any run (65,536 Syncs are 268 million cycles)
   * - corner case: a negative correctionField
     - ``test_oc_relink_stale_delay`` (``top_oc_relink``),
       ``test_oc_master_negative_correction`` (``top_oc_events``)
     - with a Follow_Up correctionField of -9.18 ns the PPS mean error stays
       within +/-150 ps and ``DELAY`` within 200 ps. As master, with a
       Delay_Req correctionField of -10.52 ns every t4 read back through the
       Delay_Resp is within 1 ns of the arrival, and the Delay_Resp
       correctionField is the request's minus the fraction of t4. Every
       Delay_Resp of the model master also carries a negative correctionField
   * - corner case: a master switch with a different UTC offset (OC)
     - ``test_oc_relock_faults`` (``top_oc_slave``)
     - the block follows the new master (``PARENT_ID``), is LOCKED within 48
       Sync intervals, logs 0xB1 and stays within 1 us of the master
   * - corner case: a master switch with a different UTC offset (BC)
     - ``test_bc_utc_switch`` (``top_bc_service``)
     - port 0 follows the new master and is LOCKED within 48 Sync intervals,
       0xB1 (37 to 36) and 0xB0 are logged, port 1 announces UTC offset 36
       with the new grandmaster, and every snapshot and PPS edge stays on the
       anchored count, so the time of day is never stepped
   * - boundary clock failover
     - ``test_bc_failover``, ``test_bc_failover_window`` and
       ``test_bc_failover_ahead`` (``top_bc_failover``)
     - the change of time error between consecutive ``clk_ref`` edges and
       between consecutive PPS edges stays within one detector LSB plus the
       modelled link noise, every ``TOD_NS`` snapshot lies on the anchored
       count, and the serving port's Sync, Follow_Up, Announce and
       Delay_Resp are checked by a model slave and decoded by tshark before,
       after the failover and after port 0 returns
   * - corner case: a bit-slide change that goes unnoticed until the next
       delay exchange
     - ``test_oc_relink_stale_delay`` (``top_oc_relink``)
     - ``DELAY_VALID`` low and ``OFFSET`` unchanged until a Delay_Req of the
       new link reaches the master, no step or set of the time of day, every
       PPS edge within ``TIME_LOCK_THR`` of the master, ``DELAY`` within 200 ps
       of the new link after the re-lock
   * - corner case: a phase jump of the recovery port at the reset
       configuration
     - ``test_oc_phase_jump_reset_threshold`` (``top_oc_recovery``)
     - a 10 ns jump, seen as -6 ns, takes the stage out of LOCKED within 8
       beats with a lock-lost record that carries cause bit 3
   * - corner case: a rate trim from holdover still set when the main loop
       engages
     - ``test_oc_holdover_trim_engage_on_grid`` (``top_oc_recovery``)
     - ``STATUS.ON_GRID`` reads 1 and every ``TOD_NS`` snapshot has a zero
       fraction while ``MAIN_ENGAGED`` is set, for trims of 100, 2,721 and
       4,999
   * - corner case: a second master whose Sync falls between the parent's
       Sync and Follow_Up
     - ``test_oc_two_masters_one_port`` (``top_oc_recovery``)
     - lock on the better master with the PPS mean error within +/-150 ps,
       ``CNT_FOLLOWUP_LOST`` at 0 and no fault record
   * - corner case: an excluded master whose Sync and Follow_Up enclose the
       Sync of another master that is not the parent
     - ``test_oc_excluded_master_readmitted`` (``top_oc_masters``),
       ``test_bc_excluded_master_readmitted`` (``top_bc_masters``)
     - the excluded master is readmitted after three of its pairs and is the
       parent again, on the OC while another master is the parent and on the
       BC on a port in MASTER or PASSIVE
   * - corner case: the parent changes and changes back while the interim
       parent sends no Sync
     - ``test_oc_parent_change_no_gap`` (``top_oc_masters``)
     - no sequence gap record (0x21) and ``CNT_SEQ_GAP`` at 0 after the first
       parent's next Sync
   * - corner case: the parent changes while its Delay_Resp is outstanding
     - ``test_oc_parent_change_delay_resp_wait`` (``top_oc_masters``)
     - no Delay_Resp lost record (0x23) from the new parent's first Delay_Req,
       while an unanswered Delay_Req of the new parent logs one
   * - invariant: the nanosecond field stays below 10^9
     - every top-level test
     - the monitor on every timestamp of every PTP message the block sends,
       every ``TOD_NS`` read, every event log record and every ``EXT_TS_NS``
       read
   * - invariant: each timestamp is bound to exactly one frame
     - ``test_oc_master_l2``, ``test_oc_master_udp``,
       ``test_oc_master_l2_an_off``, ``test_oc_domain_resets``
       (``top_oc_master``), ``test_oc_ext_events`` (``top_oc_events``)
     - t1 equal to its own Sync's SFD edge, t4 within 1 ns of its own
       Delay_Req's arrival with the matching sequenceId and requesting port.
       Each external event gives exactly one stamp, that of its own sampling
       edge, and the FIFO is empty after the last pop
   * - invariant: DAC codes stay within range
     - every top-level test
     - both decoded DAC codes within the programmed ranges at every PPS edge,
       and no SPI framing or timing violation
   * - the bound checkers of every unit
     - every top-level test
     - the top-level builds read the ``sva.f`` list of every unit that the
       build list pulls in, so every concurrent assertion of the units and
       the common wrappers runs in the top-level tests as well as in the unit
       tests
   * - invariant: the re-lock sequencer reaches lock or holdover within a
       bound
     - ``test_oc_slave_lock``, ``test_oc_relock_faults`` (``top_oc_slave``),
       ``test_oc_cold_start_*`` (``top_oc_cold_start``),
       ``test_oc_cold_start_one_pass`` (``top_oc_cold_start``)
     - every acquisition ends in LOCKED, HOLDOVER or FREE_RUN within the sum
       of the stage timeouts. A cold start must reach LOCKED in one pass,
       with no stage timeout and no lock-lost record
   * - power-up from random contents by the power-up rule
     - ``test_power_up_random`` (``top_power``, seeds 301 to 303)
     - every register at its reset value, the time of day from zero and the
       first PPS pulse one period after ``rst_ref``, code 32,768 as the
       first frame of each DAC, only idles and ``/C/`` on the TX port, an
       empty log, no host RX transfer and ``irq`` low until link-up, then
       LOCKED within the sequencer bound with only the cold start events
   * - power-on reset in operation
     - ``test_por_while_locked`` (``top_power``)
     - the same reset values as a power-up, the block's Delay_Req numbering
       again from 0 with no other frame, no host RX transfer, and LOCKED
       again within the sequencer bound with only the cold start events
   * - every release order of the domain resets after ``rst_por``, the
       first at the minimum gap
     - ``test_por_release_orders`` (``top_power``)
     - a host frame offered in the first cycle after ``rst_ref`` taken then
       and counted once, the first frames after link-up delivered exactly
       once to the host and to the line, ``CNT_RX_FRAMES`` equal to the
       frames sent, no timestamp mismatch, t1 exact and every t4 within 1 ns

Model self-tests
----------------

The model is checked on its own in ``dv/tests/model`` (entries
``model_plant`` and ``model_tc`` on the plant build), which runs in CI without
any RTL. The pure-Python checks also run under pytest.

.. list-table::
   :header-rows: 1

   * - check
     - content
   * - code tables
     - K28.5 and D0.0 bit patterns, every code group decodes back, only K28.1, K28.5 and K28.7 hold a comma, running disparity stays within +/-2 over 20,000 random octets
   * - PCS
     - 40 random frames through transmit and receive with the SFD in lane 1, and two Clause 37 partners reaching link OK after three to four link timers, also after a restart
   * - SerDes
     - comma alignment by bit-slip from six random divider phases and delays, then again after a re-link with another phase, and the RX timestamp rule (edge + 8 ns - 800 ps per slide) equals the true arrival of the Sync SFD exactly both times. The slip count survives a re-link (9 slips, then 7 more for a divider of 16) and a receiver reset returns it to no slip
   * - arithmetic
     - the 140,000 s range limit, carries and borrows across 10^9, the restoring divider for q against floating point, the delay and offset of 200 random exchanges with asymmetry against the link's true values, every order and range check with its event code, the median window and the run of forward Syncs
   * - frames
     - every message type through pack and parse, and tshark decoding the model's own frames over L2 and UDP/IPv4
   * - checkers
     - the master-side checks of the top-level tests pass on made-up good traffic and catch a t1 moved by one cycle, a t1 taken from the previous Sync and a t4 off by 1.2 ns
   * - word exchange
     - a word written at a batch strobe is driven after exactly the edge the model meant, a bit-slip pulse reaches the model with the number of the edge that sampled it, and ``rst_rx`` reaches it with every edge that sampled it high, a pulse in reset not counted
   * - ESMC
     - the QL ranks and the minimum, the PDU bytes written out from the PDU table, every parser rule and tshark decoding the model's PDUs. The block QL comes from the locked port, also in the cycles where the recovery port has already changed. It is the holdover QL while that port is not eligible or has ``RX_ENABLE`` set with its QL failed (before its first PDU, after a timeout, with its link down), and the locked QL only with ``RX_ENABLE`` and ``QUALIFY`` clear. The forwarded TLV is used only while the block QL is the locked port's received QL, so a port waiting to restore or fallen below the minimum gets the holdover QL with our own TLV, and each PDU's TLV goes out beside its own QL. The transmit QL and the forwarded TLV pass one register, so a request taken in the cycle of a block or recovery input carries the pair of the cycle before. A PDU carries the fields of the cycle the builder took its request, and its first word counts it, charges the rate limit and restarts the information timer. A PDU taken before a link drop or a ``TX_ENABLE`` clear is counted and the next link-up still sends its own first PDU. No request is taken in a PPS tick cycle or the two cycles after it, so a commit at a tick gives one PDU with every new field, and with the PPS period given a tick less than half a period after the last counted one (a jump of the time of day) counts for no timer, also in the model port that the top-level tests build with the test build's period. A PPS tick in the cycle of an accepted PDU does not time the QL out. ESMC_INELIGIBLE follows the recovery input of the cycle before the eligibility falls, one cycle after a link drop, a PDU or a timeout and in the cycle of a new minimum. The stream checks of the top-level tests are quiet on a model stream and loud on each fault
   * - transparent clock
     - (entry ``model_tc``) the residence of a hand-worked case and of random timestamps against the full time difference, the seconds taken from bit 0 only, the correctionField saturating and negative, the incremental UDP checksum against a full recomputation over the pseudo-header for 3,000 random UDP/IPv4 and UDP/IPv6 frames, an incoming 0 kept and an update that comes out 0 sent as 0xFFFF (frames built so that it does) for both, every matched field of the forwarding table changed alone, every scope of FF0X::181, the peer-delay groups and unicast, the lengths on both sides of each forwarding and correction limit, the drop order flush, space, timestamp, age with the age limit, and tshark decoding the model's egress frames with checksum validation
   * - plant
     - the VCXO and helper periods for three DAC codes to 2 fs over 4,000 cycles, refused SPI frames, the recovered clock on its grid, 20 ps of noise measured as 18 to 22 ps RMS, the free-running CDR and a relock without a runt pulse

Results
-------

These figures come from ``make test``, that is ``python3 dv/run_tests.py``
with the entries named in each row, one run of each test on its fixed seed.
The run-time rows at the end give the ``dv/run_tests.py`` command they were
timed with.
Every top-level and model test passed, and the list of top-level failure
cases has no open case. A run of a build writes its figures to ``build/<build>/results.json``.

.. list-table::
   :header-rows: 1

   * - measurement
     - target
     - result
     - test (build)
   * - PPS time error over 64 Sync intervals after lock, VCXO at +2 ppm
     - mean within +/-150 ps, RMS at most 100 ps
     - 12.2 ps mean, 31.3 ps RMS (65 edges), across a second of the master
     - ``test_oc_slave_lock`` (``top_oc_slave``)
   * - PPS time error over 64 Sync intervals after lock, VCXO at -2 ppm
     - mean within +/-150 ps, RMS at most 100 ps
     - 21.3 ps mean, 36.8 ps RMS (65 edges), across a second of the master
       and the master's sequenceId wrap, LOCKED at 64 of 64 polls with no
       fault event, ``DELAY`` 5 ps from the link, LOCKED 122,333 cycles
       after reset
     - ``test_oc_slave_lock_negative`` (``top_oc_slave_negative``)
   * - PPS time error over 64 Sync intervals after lock, over UDP/IPv6
     - mean within +/-150 ps, RMS at most 100 ps
     - 17.3 ps mean, 27.7 ps RMS (65 edges), with the master's sequenceId
       wrap and a second rollover inside the run
     - ``test_ipv6_slave_lock`` (``top_ipv6_slave``)
   * - Sync sequenceId wrap and seconds rollover of the master
     - both inside the accuracy run
     - rollover at 4.000 ms and Sync 0 at 4.316 ms, in a run from about
       1.4 ms to 5.581 ms
     - ``test_oc_slave_lock``
   * - LOCKED during the accuracy run, fault events
     - every poll, none
     - 64 of 64 polls, none
     - ``test_oc_slave_lock``
   * - ``DELAY`` against the modelled master-to-slave delay
     - within 200 ps
     - 533.236 ns against 533.249 ns (13 ps)
     - ``test_oc_slave_lock``
   * - cold start to LOCKED and SLAVE
     - sum of stage timeouts (303,296 cycles) from acquisition
     - 86,483 cycles from reset
     - ``test_oc_slave_lock``
   * - re-lock after a link drop, bit-slide 9 to 16
     - 32 Sync intervals, time never decreasing
     - 13.9 intervals, ``BITSLIDE`` 16, PPS mean -2.5 ps over the next 16 intervals
     - ``test_oc_relock_faults`` (``top_oc_slave``)
   * - re-lock after a link drop with the VCXO at -2 ppm, bit-slide 2 to 9
     - 32 Sync intervals, time never decreasing
     - 10.1 intervals, ``BITSLIDE`` 9, PPS mean -4.4 ps over the next 16 intervals
     - ``test_oc_slave_lock_negative`` (``top_oc_slave_negative``)
   * - re-lock after holdover that ended 20 ns ahead
     - slew time plus 36 intervals (132 intervals)
     - 104.3 intervals, PPS mean -65.2 ps over the next 8 intervals
     - ``test_oc_relock_faults``
   * - master switch with a UTC offset of 36
     - LOCKED within 48 intervals, 0xB1 logged, no step
     - 10.0 intervals, 0xB1 logged
     - ``test_oc_relock_faults``
   * - fault detection, from the fault to its record
     - two Sync intervals (131 us), no event in the clean run
     - corrupt CRC 1.3 us, lost Follow_Up 66.9 us, sequence gap 1.4 us, timestamp outlier 2.8 us, DDMTD glitch 2.8 us, master loss 99.7 us from the first missing Sync. No event in the clean run
     - ``test_oc_relock_faults``
   * - t1 of every Follow_Up, t4 of every Delay_Resp
     - t1 exact, t4 within 1 ns, message counts of the run length
     - t1 exact, worst t4 28.8 ps (L2), 64.7 ps (UDP), 44.9 ps (L2, auto-negotiation off), 20 frames each decoded by tshark, all of them PTP. 6 Follow_Up, 6 Delay_Resp and 2 Announce messages within 90,731 cycles of link-up (88,669 with auto-negotiation off), where at least 4, 2 (1) and 1 are required
     - ``test_oc_master_l2``, ``test_oc_master_udp``, ``test_oc_master_l2_an_off`` (``top_oc_master``)
   * - Announces across 40 commits of the clock identity, addresses,
       domain, log interval and datasets, at announce intervals of 55 to 75
       cycles
     - every Announce wholly from one committed value set
     - 2,326 Announces decoded by tshark, each from a single value set and
       never an older one than the Announce before it, every set sent
     - ``test_announce_commit_snapshot`` (``top_snapshot``)
   * - ``TOD_NS`` snapshot against the next PPS edge
     - no residual
     - 0 ns
     - ``test_oc_master_l2``, ``test_oc_master_udp``
   * - ``BITSLIDE`` around an rx-domain reset (divider 17)
     - 17 before and after
     - 17 and 17, t4 within 1 ns after each domain reset
     - ``test_oc_domain_resets`` (``top_oc_master``)
   * - boundary clock failover, ``clk_ref`` phase step and PPS step
     - at most one DDMTD LSB (62.5 ps)
     - -15.3 ps and -14.4 ps, port 1 MASTER before the failover
     - ``test_bc_failover`` (``top_bc_failover``)
   * - boundary clock failover, change of time error between two edges
     - one DDMTD LSB plus the modelled link noise (147.4 ps)
     - 0.027 ps between ``clk_ref`` edges, 27.8 ps between PPS edges, no step of the time of day
     - ``test_bc_failover`` (``top_bc_failover``)
   * - boundary clock failover to a master 20 ns ahead
     - slewed, never stepped, LOCKED within the slew time plus 39 intervals (135 intervals)
     - no step, LOCKED after 104.3 intervals, PPS mean 68.6 ps against the new master
     - ``test_bc_failover_ahead`` (``top_bc_failover``)
   * - boundary clock change of recovery port before the first lock, to a
       master 24 ns behind the time already set
     - time never decreasing, LOCKED or HOLDOVER within the sequencer bound
     - no backward step, LOCKED after 488,497 cycles (119.3 intervals)
       against 798,915
     - ``test_bc_failover_behind_before_lock`` (``top_bc_behind``)
   * - boundary clock failover with port 0 on UDP/IPv6, ``clk_ref`` phase
       step and PPS step
     - at most one DDMTD LSB (62.5 ps)
     - -32.7 ps and -32.0 ps
     - ``test_ipv6_bc_failover`` (``top_ipv6_bc``)
   * - boundary clock master switch with a UTC offset of 36
     - LOCKED within 48 intervals, 0xB1 logged, no step
     - 10.0 intervals, 0xB1 logged, no step
     - ``test_bc_utc_switch`` (``top_bc_service``)
   * - boundary clock re-link, bit-slide 5 to 12
     - 32 Sync intervals, time never decreasing
     - 10.1 intervals, ``BITSLIDE`` 12, PPS mean 4.7 ps over the next 16 intervals
     - ``test_bc_relink`` (``top_bc_service``)
   * - external event stamps against the sampling edge (15 events, one lost)
     - exact, nanoseconds below 10^9
     - all exact, from 1,700,000,123.999999952 s to 1,700,000,124.000000048 s
       across one second, 1,700,000,129.000000000 s on another, and the
       fraction with a trim
     - ``test_oc_ext_events`` (``top_oc_events``)
   * - W1C in the cycle a new event sets the bit
     - the bit stays set
     - set in the same-cycle trial for PPS (clear 1 cycle after the access,
       bit 1 cycle after the tick) and EXT_EVENT (bit 2 cycles after the
       sampling edge), 15 trials each
     - ``test_oc_irq_w1c_same_cycle`` (``top_oc_events``)
   * - ``IRQ_STATUS.TIME_REFUSED`` on a refused host set or step
     - set by each of 8 refusals, clear after 4 accepted requests
     - set by all 8 with ``irq`` high while enabled and low while masked,
       clear after all 4 accepted. The time of day is exact after all 12
       requests
     - ``test_oc_time_refused`` (``top_oc_events``)
   * - cold start over sub-cycle offsets
     - one pass to LOCKED within the sum of the stage timeouts (303,296
       cycles) from acquisition, no stage timeout
     - 7 of 7 in one pass with no 0x78 or 0x79. Grid phase at TIME_ACQUIRE
       -0.84, +1.89, +4.42, +6.62, -6.17, -4.10 and +4.71 ns (the last with
       10 us of fiber, first valid time 10,240 ns behind the master, the
       others 512 ns), LOCKED 30,399 to 144,534 cycles after acquisition
       began, 287 to 509 ps from the master's grid at LOCKED
     - ``test_oc_cold_start_*`` (``top_oc_cold_start``)
   * - re-link before the next delay exchange, bit-slide 8 to 19, then 19 to 5
       with 200 ns less fiber
     - no step, PPS within ``TIME_LOCK_THR`` (1 ns), LOCKED within 48
       intervals, ``DELAY`` within 200 ps, PPS mean within +/-150 ps
     - no step and ``DELAY_VALID`` low until the first new exchange, worst PPS
       edge 67.1 ps and 21.3 ps, LOCKED after 10.0 intervals both times,
       ``DELAY`` 22 ps and 44 ps from the link, PPS mean -3.3 ps and -11.1 ps
     - ``test_oc_relink_stale_delay`` (``top_oc_relink``)
   * - Delay_Req correctionField of -10.52 ns carried into the Delay_Resp
     - t4 within 1 ns, correctionField the request's minus the fraction of t4
     - worst t4 67.3 ps, 8 of 8 Delay_Resp correctionFields right, requests
       65532 to 3 answered
     - ``test_oc_master_negative_correction`` (``top_oc_events``)
   * - lock with a Follow_Up correctionField of -9.18 ns
     - PPS mean within +/-150 ps, ``DELAY`` within 200 ps
     - 55.0 ps over 8 intervals, ``DELAY`` 19 ps from the link
     - ``test_oc_relink_stale_delay`` (``top_oc_relink``)
   * - simulation speed
     - several thousand cycles per second
     - plant alone 36,600, one port 9,800, two ports 3,400 cycles per second
     - ``test_link_throughput`` (``model_plant``), ``test_oc_slave_lock``, ``test_bc_failover``
   * - wall-clock time of the OC top-level builds, build included
     - about 5 minutes together
     - ``top_oc_slave`` 348 s and ``top_oc_master`` 247 s, built from scratch side by side with a third build on the shared 8-core machine (load about 10), of which the simulations take 195 s and 101 s. A lone build takes about 100 s
     - ``python3 dv/run_tests.py -k top_o``
   * - wall-clock and CPU time of the boundary clock entries, build already made
     - less CPU time per scenario than with a cold lock in each
     - ``top_bc_failover`` 1,546 s and 743 s of CPU time, ``top_bc_service`` 943 s and 456 s, ``top_bc_behind`` 617 s and 299 s, 1,498 s of CPU time in all, two at a time on the shared 8-core machine at a load of 20 to 34. Run one scenario per simulation with a cold lock in each, at a load of about 20, the six scenarios other than ``test_bc_failover_window`` took 1,474 s of CPU time (``test_bc_failover`` 240 s, ``test_bc_utc_switch`` 156 s, ``test_bc_relink`` 160 s, ``test_bc_domain_resets`` 253 s, ``test_bc_failover_ahead`` 350 s, ``test_bc_failover_behind_before_lock`` 315 s). ``top_bc_failover`` runs the scenarios ``test_bc_failover``, ``test_bc_failover_window`` and ``test_bc_failover_ahead`` on one lock, and ``top_bc_service`` runs ``test_bc_utc_switch``, ``test_bc_relink`` and ``test_bc_domain_resets``. Sharing saves three locks of 188,000 cycles, and the new scenario and the silence before ``test_bc_failover_ahead`` add 365,000 cycles
     - ``python3 dv/run_tests.py -j 2 -k top_bc``
   * - simulated cycles and CPU time of ``top_oc_slave_negative``,
       ``top_snapshot`` and ``top_tc_fragment``, build already made
     - no build of their own
     - 517,948 cycles in 112.0 s, 169,909 cycles in 37.6 s and 10,017 cycles
       in 7.9 s. They run on the one-port and two-port builds of the other
       top-level entries
     - ``python3 dv/run_tests.py --name <entry>``
   * - wall-clock time of the ``dv/tests/top_oc_extra`` groups
     - under 6 minutes each
     - with their builds, two at a time at a load of about 33:
       ``top_oc_events`` 124 s, ``top_oc_cold_start`` 371 s (of which the
       seven cold starts, 874,000 cycles, take 103 s) and ``top_oc_relink``
       266 s (9,300 cycles per second). The refused-jump test (270 s) and the
       one-pass acquisition test (239 s), which run inside ``top_oc_events``
       and ``top_oc_cold_start``, were measured as builds of their own
     - ``python3 dv/run_tests.py -k top_oc_events`` and the others by name
   * - wall-clock and CPU time of ``top_oc_recovery``, build already made
     - under 6 minutes
     - on revision 914c86d, 150 s wall-clock and 149 s of CPU time for
       730,000 simulated cycles (phase jump 135,000, holdover trims 411,000,
       two masters 184,000, each with its own cold lock). The build took
       77 s and 184 s of CPU time
     - ``python3 dv/run_tests.py --name top_oc_recovery``
   * - simulated cycles and CPU time of the ``dv/tests/top_corners`` entries
     - a few CPU minutes each
     - simulations only, two at a time at a load of about 15:
       ``top_corners_oc`` 74,100 cycles and 21 s, ``top_corners_bc``
       76,600 cycles and 33 s, ``top_corners_product_oc`` 538,000 cycles and
       93 s and ``top_corners_product_bc`` 540,400 cycles and 170 s. The
       channel-lost test takes 492,000 of the product cycles. The two
       product builds took 210 s and 316 s of CPU time, and the test builds
       are shared with the other top-level entries
     - ``python3 dv/run_tests.py -j 2 -k top_corners``

Builds and run order
--------------------

``dv/run_tests.py`` builds each Verilator model once and runs every test that
needs it on that build. Two entries of the runners share a build when their
toplevel, sources, file lists, parameters, build arguments and time scale are
the same, so the 31 top-level entries need four builds (one port and
two ports, with the test parameters and with the product parameters) and
the 93 entries of the suite 45. A build goes to
``build/sim/<toplevel>_<hash>`` and is made, with its own ``build.log``,
before the first test that uses it starts. Each test keeps its results,
``coverage.dat``, ``results.json`` and ``run.log`` in ``build/<test>``, and
``build/<test>/build_dir.txt`` names the build it ran on, which
``make coverage`` reads for the list of built sources. A build that fails
fails every test on it.

The tests start longest first. ``build/durations.json`` keeps the seconds of
every build and test of the last run, and a build is ranked by its own time
plus that of its longest test. A build or test that has no record yet counts
300 s and 900 s at the top level and 60 s elsewhere, so on a clean clone the
two top-level builds start first. Every line of the run reports wall clock
and CPU seconds, and the closing line the CPU minutes of the whole run.

The top-level builds are compiled with Verilator ``-O3`` and their model code
at ``-O2`` (``OPT_FAST``) instead of Verilator's ``-Os``. ``dv/sim.py``
chooses this by the toplevel (``sq_tb_top``), so a new top-level runner needs
nothing for it. Verilator writes the combinational logic of the top as a few
functions of about 13,000 lines each, and GCC needs minutes for each of them
(338 s, 213 s and 102 s of the 889 s of C++ compile of the two-port build), so
the top-level builds split functions at 2,000 statements
(``--output-split-cfuncs 2000``). The compile then took 333 s, and the UTC
switch scenario run alone with a lock of its own (``test_bc_utc_switch``,
which ``top_bc_service`` runs) wrote the same ``coverage.dat``, byte for
byte, on both builds. The construction code keeps Verilator's unoptimized default, because
its symbol table for the cocotb access is a single file of about 2 MB. The
unit models compile at ``-O1``, which takes about 60 % of the ``-Os`` time
(10 s against 17 s for the PCS model) and runs as fast. ``-O0`` took 6 s but
doubled the run of ``pcs_top``. The X settings (``--x-assign unique`` and
``--x-initial unique``) are unchanged, because the power-up tests depend on
random start values. ``SQ_SIM_OPT=0`` turns the optimization off, for
comparison.

Every C++ compile goes through ccache, with its cache in ``build/ccache``.
Verilator's run-time library takes about 32 s of CPU time of a 41 s unit
build. It is compiled at ``-O2`` in every build, so one cached compile
serves all builds with the same defines. The
mutant rows share the main tree's cache (``SQ_CCACHE_DIR``), and their builds
pass the sources to Verilator relative to the build folder. A mutant copy then
writes the same C++ as every other copy for each build that does not contain
the mutated file, so that build compiles once for all rows. The coverage
builds keep absolute names, which ``make coverage`` reads from
``coverage.dat``. ``.ci/run`` installs ccache and fails without it, and
``dv/run_tests.py`` prints at its start whether a cache is in use
(``SQ_CCACHE=0`` turns it off).

The figures below are CPU time (user plus system), which depends much less
on the load than wall clock. They were measured on the shared 8-core machine
at a load of 17 to 30, with ``python3 dv/run_tests.py -j 1`` and coverage on,
as in CI. "Before" is the tree without shared builds, where every entry made
its own build. ``test_bc_utc_switch`` is the UTC switch scenario of
``top_bc_service``, run alone with a lock of its own.

.. list-table::
   :header-rows: 1

   * - run
     - CPU time
   * - ``test_bc_utc_switch`` with its own build, before
     - 816 s
   * - two-port build, Verilator defaults (``SQ_SIM_OPT=0``)
     - 597 s
   * - two-port build, optimized
     - 602 s
   * - ``test_bc_utc_switch`` on the build, Verilator defaults
     - 97 s
   * - ``test_bc_utc_switch`` on the build, optimized
     - 90 s
   * - the five boundary clock groups on one optimized build, build included
     - 1,364 s (runs of 90 s to 214 s)
   * - one-port build, optimized
     - 236 s
   * - mutant row M01 (``pcs``, five tests), before
     - 142 s
   * - mutant row M01, shared builds
     - 86 s
   * - mutant row M04 (``portsel`` and ``fault``, ten tests), before
     - 326 s
   * - mutant row M04, shared builds
     - 179 s

The optimized code runs ``test_bc_utc_switch`` about 8 % faster for the same
build time. The gain is small, although a profile of it puts 76 % of
its time in the Verilator model and 21 % in Python. A third of the model's
share goes to the input-combinational code, which Verilator evaluates again at
every time step because cocotb's ``--public-flat-rw`` lets VPI write every
signal. Sharing saves far more, because a two-port
build costs as much CPU time as three boundary clock runs. The run before
shared builds was made at the highest load of the series (about 30), which
costs CPU time too, so its 816 s are best compared with the 694 s of the same
settings on the shared build. The mutant rows share two of their ten builds
(M04) or one of five (M01), which does not explain all of their gain, so part
of it is the load, which differed between the runs.

The compiler cache and the C++ options above were measured the same way, at a
load of 10 to 30, with a cold cache at the start of each run:

.. list-table::
   :header-rows: 1

   * - run
     - before
     - after
   * - two-port build
     - 929 s
     - 350 s
   * - ``test_bc_utc_switch`` on that build
     - 152 s
     - 147 s
   * - first five unit builds (``common`` to ``delay_oc``)
     - 286 s
     - 123 s
   * - the 41 unit tests before the ESMC and their 34 builds
     - not measured
     - 1,020 s (builds 721 s, runs 299 s)
   * - mutant row M01 (``pcs``, four builds, five tests)
     - 201 s
     - 76 s
   * - mutant row M08 (``pcs``) after M01
     - not measured
     - 62 s
   * - all 34 mutant rows before the ESMC draw, two at a time
     - not measured
     - 1,723 s (31 killed, M11, M27 and M34 survive as known)

The first build of a run also compiles the run-time library for the cache,
which is why ``common_wrappers`` took 75 s. In M08, the build that lacks the
mutated decoder (``pcs_tx``) took 1.9 s, all of it Verilator and the link.

CI run time
~~~~~~~~~~~

``.ci/run`` must finish in 90 minutes on two cores and take less than 150
CPU minutes. It passed on clean clones with an empty HOME in the runs
below, timed with ``/usr/bin/time -v``. The run of 50ee608 met that budget
with 42 minutes to spare. The earlier runs, on a slower machine, did not.
The CPU figures of the tests, proofs and mutants are those that
``run_tests.py``, ``run_formal.sh`` and ``run_mutants.py`` print. On four
cores or more the proofs run beside the other targets and share the cores
with the tests, and on fewer cores they run after them.

.. list-table::
   :header-rows: 1

   * - cores, revision, load
     - wall time
     - user and system CPU, total
     - ``make test`` CPU
     - proof CPU
     - mutant CPU
   * - two (``taskset -c 0,1``), 50ee608, machine otherwise idle
     - 48 min 20 s
     - 5,485 s and 254 s, 95.7 min
     - 72.6 min
     - 793 s
     - 9.6 min
   * - two (``taskset -c 0,1``), bd02d97, machine otherwise idle
     - 96 min 13 s
     - 11,192 s and 287 s, 191.3 min
     - 133.9 min
     - 2,241 s
     - 19.4 min
   * - two (``taskset -c 0,1``), 2daf12b, beside the four-core run for its
       first 20 minutes
     - 94 min 6 s
     - 10,564 s and 243 s, 180.1 min
     - 129.0 min
     - 2,093 s
     - 15.7 min
   * - four (``taskset -c 2-5``), 5b21816, beside the two-core run
     - 54 min 58 s
     - 11,349 s and 296 s, 194.1 min
     - 138.3 min
     - 2,202 s
     - 18.5 min
   * - six (``taskset -c 2-7``), ffa00b0, beside the two-core run for its
       first 14 minutes
     - 39 min 9 s
     - 13,435 s and 354 s, 229.8 min
     - 164.7 min
     - 2,447 s
     - 23.8 min
   * - six (``taskset -c 2-7``), 81db76e, machine otherwise idle
     - 34 min 12 s
     - 11,775 s and 325 s, 201.7 min
     - 143.5 min
     - 2,489 s
     - 16.2 min

The same suite at revision 62d3b2a took 49 min 23 s and 94.5 CPU minutes
on two cores, 64.6 of them in ``make test``. Since then it has gained 12
entries and two top-level builds, about 25 CPU minutes, and the machine of
the runs above was slower. The proof ``writer`` took 1,021 s of CPU time
alone in the run of bd02d97 against 426 s in its own documented run
(formal description), and one fixed Python loop took between 5.3 s and
10.3 s on the same cores within a few minutes. The six-core run runs six
proofs beside six tests, and its CPU time grows with that sharing. The
two-core run of 2daf12b ran the proofs beside the tests, and there the proof
``writer`` took 2,154 s of wall time against its timeout of 2,700 s, which
is why the proofs now run last on small machines.

Coverage
--------

Every test of ``make test`` is built with Verilator line and covergroup
coverage (``--coverage-line --coverage-user``) and writes
``build/<test>/coverage.dat`` at the end of its run. ``make coverage`` then
merges these files with ``verilator_coverage`` and checks them against the
targets, so the suite runs only once:

::

   make test coverage

A line is a source line of a procedural block as ``verilator_coverage
--write-info`` counts it, and a branch is one arm of an ``if`` or a ``?:``
(Verilator's branch points, an ``if`` without ``else`` has two arms). Both
are summed over every instance and parameter set of the line and over every
test. Only the RTL under ``rtl/`` counts, not the bound checkers in
``rtl/sva`` or the testbench. The per-unit and per-file figures, the lines
and branches not hit and the exclusions are written to
``build/coverage/report.txt``, and sources annotated with their counts to
``build/coverage/annotated``.

``make coverage`` fails in each of these cases:

* a test has no ``coverage.dat``, or one older than the start of the last
  ``make test``, or the last run was not the whole suite (a ``-k`` run)
* line or branch coverage of the RTL is below 90 %
* an RTL file is built by no test
* an exclusion has no reason or matches nothing
* a covergroup of ``rtl/sva/cover.f`` has no data
* a cover point is not hit and not listed in ``dv/coverage_known_misses.txt``

A cover point that is not hit yet is listed in
``dv/coverage_known_misses.txt`` with its reason, as a failing test is in
``dv/known_failures.txt``, and in the known issues. The report still shows
it as not hit.

Exclusions go in ``dv/coverage_exclusions.txt``, a line range and a reason
each. The list is empty, because the figures are above the target without
any.

``SQ_COVERAGE=0`` builds the tests without coverage, which the mutant runs
do. ``make coverage`` then fails, because the data is missing.

Cover points
~~~~~~~~~~~~

The test plan's cover points are covergroups in bound files listed in
``rtl/sva/cover.f``, which ``dv/sim.py`` adds to every coverage build. A
file binds only to the modules it names, so a unit test picks up the cover
points of its own unit. Each file binds to the ports of a unit documented in
the unit descriptions. The fault manager's file also reads the ``written``
outputs of its event log and the eligibility and received QL state of the
locked port, the ESMC file reads internal registers of the received QL
state, the transmit scheduler and the PDU builder, and the frame engine's
slave-side file reads its Sync records and its Delay_Resp wait. Hits are summed over all
tests.

A covergroup that compares a register of its own cover module with the
unit's registers (the sequencer transitions, the IRQ and log collisions, the
ESMC receive state and the transmit source) is sampled from an always block
through ``sample()``, as the port state covergroup is. Clocked on the edge
instead, Verilator sampled it in one build after the cover module's
registers had moved but before the unit's had, and every sequencer
transition read as not hit in the fault manager unit tests.

.. list-table::
   :header-rows: 1

   * - cover point
     - bound to
     - bins
     - result
   * - PTP messages received, per transport
     - ``sq_ptp_engine`` RX stream
     - Sync, Delay_Req, Follow_Up, Delay_Resp and Announce with a good FCS, each over L2, UDP/IPv4 and UDP/IPv6
     - all 15 hit
   * - PTP messages sent, per transport
     - ``sq_ptp_engine`` TX stream
     - the same 15
     - all 15 hit
   * - negative correctionField
     - ``sq_ptp_engine`` RX and TX streams
     - a Delay_Req and a Delay_Resp received, a Delay_Resp sent
     - all 3 hit
   * - sequenceId wrap
     - ``sq_ptp_engine`` RX stream
     - a Sync with sequenceId 0 after one with 65535
     - hit
   * - UDP/IPv6 receive rules
     - ``sq_ptp_engine`` RX stream
     - a frame sent to the host by each of the nine rules (checksum, zero
       checksum, next header, version, UDP port, UDP length, payload length,
       frame length and messageLength), and accepted frames of odd length,
       with trailing bytes, with and without an Ethernet trailer, and of each
       of the five message types (18)
     - all 18 hit
   * - event log codes
     - ``sq_fault_mgr``, records written to its log
     - every code of the fault manager's table (33)
     - all 33 hit
   * - sequencer stages
     - ``sq_fault_mgr`` ``stage``
     - the six stages
     - all 6 hit
   * - sequencer transitions
     - ``sq_fault_mgr`` ``stage``
     - the four steps of an acquisition, HOLDOVER to HELPER_ACQUIRE, and each acquiring stage and LOCKED falling back to FREE_RUN and to HOLDOVER (13)
     - all 13 hit
   * - 1588 port states
     - ``sq_port_sel`` ``port_state``, every port
     - the nine states
     - all 9 hit
   * - 1588 port state transitions
     - ``sq_port_sel`` ``port_state``, every port
     - the 18 transitions of the state decision and of the events between runs
     - all 18 hit, slave_to_passive by ``portsel_oc`` and ``portsel_bc``
       (``slave_to_passive``)
   * - 1588 port state faults
     - ``sq_port_sel`` ``port_state``, every port
     - entry to FAULTY and to DISABLED from any state
     - both hit
   * - shadow write in the cycle of the commit copy
     - ``sq_regs``
     - one
     - hit
   * - ``CTRL.COMMIT`` at a PPS tick
     - ``sq_regs``
     - one
     - hit by ``regs_oc`` and ``regs_bc`` (``commit_in_tick_cycle``)
   * - W1C clear with a new event on the same bit
     - ``sq_fault_mgr``
     - each of the seven IRQ_STATUS bits of the fault manager
     - all 7 hit
   * - counter clear with an increment
     - ``sq_event_log``
     - one
     - hit
   * - ``CTRL.EVT_POP`` with a write to a full log
     - ``sq_event_log``
     - one
     - hit
   * - host request with a servo step or set
     - ``sq_tod``
     - one
     - hit
   * - host set and step in one write
     - ``sq_tod``
     - one
     - hit
   * - backward host set or step while time is valid
     - ``sq_tod``
     - set and step
     - both hit
   * - host request before the previous one landed
     - ``sq_tod``
     - one
     - hit
   * - ``TOD_NS`` read
     - ``sq_regs``
     - one
     - hit
   * - nanosecond rollover during a capture
     - ``sq_mac``
     - a TX and an RX timestamp in the first 16 ns of a second
     - both hit, rx_capture by ``mac``
       (``rx_timestamp_first_ns_of_second``)
   * - MAC TX arbitration
     - ``sq_mac``
     - a PTP frame chosen while an ESMC PDU waits, a PTP frame while a host
       frame waits, an ESMC PDU while a host frame waits, and an ESMC PDU
       discarded with the link down
     - all 4 hit
   * - block QL while LOCKED
     - ``sq_fault_mgr``
     - the locked port eligible and ineligible, for an eligible port the
       received QL, ``RX_ENABLE`` clear and the holdover QL for a failed QL,
       and an eligible port with ``RX_ENABLE`` clear and ``QUALIFY`` set or
       clear
     - all 7 hit
   * - master switch with a different UTC offset
     - ``sq_ptp_top``
     - a UTC offset change after a master change
     - hit
   * - bit-slide change unnoticed until the next delay exchange
     - ``sq_ptp_top``
     - a delay pair record on a port after its bit-slide changed, with no link drop between
     - hit
   * - ESMC parser verdicts
     - ``sq_esmc_rx``, with ``RX_ENABLE`` set
     - another slow protocol, bad MAC status, wrong destination, no SSM
       code, wrong OUI, ITU subtype or version, a bad QL TLV, a PDU without,
       with and with a wrongly sized extended TLV, a PDU with another TLV
       after the QL TLV, and a frame that is not a slow-protocol frame (13)
     - all 13 hit
   * - ESMC receive outcome
     - ``sq_esmc_rx``
     - an accepted PDU and a counted format error
     - both hit
   * - ESMC received QL
     - ``sq_esmc_state``
     - failed from reset, with the link down, out of sync and by timeout,
       valid, and the port eligible and ineligible (7)
     - all 7 hit
   * - ESMC QL change events
     - ``sq_esmc_state``
     - a QL change with each of the three fault events and with none
     - all 4 hit
   * - ESMC transmit
     - ``sq_esmc_tx``
     - a PDU taken as recovery port and with the block QL, information and
       event PDUs, and the tenth PDU of a period used for QL-DNU (5)
     - all 5 hit
   * - ESMC rate limit
     - ``sq_esmc_tx``
     - a PDU held back by the rate limit, and an event PDU held back
     - both hit
   * - ESMC extended QL TLV
     - ``sq_esmc_build``, with the TLV enabled
     - an originated and a forwarded TLV
     - both hit
   * - request held at a PPS tick
     - ``sq_esmc_build``
     - one
     - hit
   * - transparent clock drops, per direction
     - ``sq_tc``
     - a space, timestamp and age drop and a flush by link loss and by mode
       change, in each direction
     - all hit
   * - transparent clock path
     - ``sq_tc_path``
     - a correction over each transport, an incoming zero checksum kept and
       a computed zero sent as 0xFFFF, a saturated correctionField, a
       selection while a frame is written, a space drop on a full buffer and
       one on a full queue, 19 frames held
     - all hit
   * - Sync records of the slave side
     - ``sq_ptp_slave`` records and Delay_Resp wait
     - a pair completed while another record is open, all four other
       records open, a record replaced, the parent's Sync dropped at a change
       of parent, and a Delay_Resp wait ended by a change of parent (5)
     - all 5 hit

Results
~~~~~~~

The line and branch figures come from the ``make test`` and ``make coverage``
of the ``.ci/run`` on a clean clone of revision 50ee608, over all 93
tests of the suite on their 45 builds, every one of which passed. No line
or branch is excluded.

Coverage costs build time rather than simulation time. Built from scratch
side by side under the same load, ``top_oc_master`` took 286 s with coverage
against 249 s without, of which the compile was 207 s against 161 s and the
five simulations 73 s against 80 s. The simulation difference is within the
noise of the shared machine.

.. list-table::
   :header-rows: 1

   * - unit
     - lines hit
     - line coverage
     - branches hit
     - branch coverage
   * - ``rtl/common``
     - 158 of 158
     - 100.0 %
     - 56 of 56
     - 100.0 %
   * - ``rtl/ctrl``
     - 698 of 700
     - 99.7 %
     - 222 of 226
     - 98.2 %
   * - ``rtl/delay``
     - 644 of 648
     - 99.4 %
     - 142 of 144
     - 98.6 %
   * - ``rtl/dmtd``
     - 161 of 161
     - 100.0 %
     - 52 of 52
     - 100.0 %
   * - ``rtl/esmc``
     - 301 of 301
     - 100.0 %
     - 91 of 94
     - 96.8 %
   * - ``rtl/host``
     - 140 of 144
     - 97.2 %
     - 71 of 72
     - 98.6 %
   * - ``rtl/mac``
     - 616 of 632
     - 97.5 %
     - 179 of 188
     - 95.2 %
   * - ``rtl/pcs``
     - 701 of 720
     - 97.4 %
     - 188 of 196
     - 95.9 %
   * - ``rtl/ptp``
     - 580 of 580
     - 100.0 %
     - 226 of 226
     - 100.0 %
   * - ``rtl/regs``
     - 342 of 342
     - 100.0 %
     - 44 of 44
     - 100.0 %
   * - ``rtl/servo``
     - 538 of 550
     - 97.8 %
     - 171 of 186
     - 91.9 %
   * - ``rtl/tc``
     - 524 of 527
     - 99.4 %
     - 151 of 152
     - 99.3 %
   * - ``rtl/tod``
     - 156 of 162
     - 96.3 %
     - 92 of 94
     - 97.9 %
   * - ``rtl/top``
     - 37 of 37
     - 100.0 %
     - 8 of 8
     - 100.0 %
   * - **total**
     - 5,596 of 5,662
     - 98.8 %
     - 1,693 of 1,738
     - 97.4 %

229 of the 230 cover point bins are hit in that run. The one that is not,
``cg_tc_path.drop_queue_full``, cannot be reached at the block's sizes and
is listed in ``dv/coverage_known_misses.txt`` with the reason (known
issues).

Diagnostic switch
-----------------

``SQ_TOP_AN_OFF=1`` turns auto-negotiation off on both ends of every link, to
get past a link that does not come up and reach the checks behind it. CI does
not set it, and a result taken with it says so.

Design review rows without a top-level test
-------------------------------------------

These rows of the design review rest on the unit tests or proofs named
there: DR-12 (the beat period), R2-4 (a master that jumps far ahead while
time is valid), R2-6 (host frames for a port whose link is down), F-5 (a
frame that reaches the RX timestamp lookup late) and V6-1 (a UDP/IPv6 frame whose UDP length is shorter than
its message).
