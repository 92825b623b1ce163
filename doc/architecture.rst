Architecture
============

Shangqiu-PTP recovers time from a 1000BASE-X link master and steers the local
VCXO so that ``clk_ref``, the time of day and ``pps_out`` follow that master.
There is no processor in the timing loop. Frames are timestamped at the SFD,
the PTP frame engine pairs them into t1 to t4 exchanges, the delay engine turns
each exchange into a delay and an offset, and three PI loops act on the result.
The helper loop keeps the DDMTD helper oscillator at f x N/(N+1), the main loop
locks the phase of ``clk_ref`` to the recovered clock plus a setpoint, and the
time loop moves that setpoint until the PTP offset is zero. A fault manager
watches every unit, logs what goes wrong and walks the loops through a staged
re-lock after each loss. Each port also carries the Ethernet synchronization
messaging channel (ESMC), which tells the link partner the quality level of
the frequency on the line and keeps a port whose partner sends an unusable
one from becoming the recovery port.

The ordinary clock (one port) and the boundary clock (two ports) come from one
source through ``NUM_PORTS``. The test build changes parameters only (see the
interface specification, Parameters).

Units
-----

.. code-block:: text

   SerDes p ==> PCS RX ==> MAC RX ==[CDC FIFO]==> binder ==> frame engine p, host RX FIFO --> m_axis
                  |            |                    ^             |
           bit-slide, sync  SFD toggle --> dual-edge capture   t1..t4 records
                                                    ^ DDMTD phase   v
   SerDes p <== PCS TX <== MAC TX <== frame engine p         delay engine --> offset, delay
                             ^   \--> TX timestamp (tag)            v
                 host TX FIFO <== s_axis            servos: helper, main, time --> SPI DACs
   clk_ref, clk_rx[p] --> DDMTD (clk_dmtd) --> tags --------------------^
   port selection --> port states, recovery port     fault manager <-- events of every unit
   time of day <-- steps, sets, trim  --> PPS, timestamps, event capture     APB registers
   ESMC p <-- RX bus: received QL --> eligibility --> port selection, fault manager --> block QL
   ESMC p --> PDUs --> MAC TX (after the frame engine, before the host TX FIFO)
   RX bus p --> transparent clock (two ports) --> MAC TX 1-p (after ESMC, before the host TX FIFO)

.. list-table::
   :header-rows: 1

   * - unit
     - instances
     - job
   * - PCS
     - per port
     - 8b/10b, ordered sets, Clause 36 synchronization and receive, comma
       alignment by SerDes bit-slip with the bit-slide reported, Clause 37
       auto-negotiation, error counts
   * - MAC
     - per port
     - 16-bit TX and RX, preamble, SFD, padding, CRC-32, frame-level TX
       arbiter, RX checks and statistics, TX and RX timestamps
   * - PTP frame engine
     - per port
     - parse and build Sync, Follow_Up, Delay_Req, Delay_Resp and Announce
       over L2 and UDP/IPv4, two-step, sequence matching, host frame decision
   * - ESMC
     - per port
     - parse and build ESMC PDUs, received QL with its timeout and
       wait-to-restore, eligibility, information and event PDUs with the
       rate limit
   * - time of day
     - one
     - 48-bit seconds, 30-bit ns, 16-bit fraction, trim, steps, PPS, event
       capture
   * - DDMTD
     - one, 1 + ``NUM_PORTS`` channels
     - samplers, deglitchers, tags and the phase of each recovered clock
   * - delay engine
     - one, per-port state
     - round trip, one-way delay, offset, fixed delays, asymmetry, median
       outlier rejection
   * - servos
     - one
     - helper, main and time PI loops, frequency memory, two SPI DAC masters
   * - port selection
     - one
     - port state machines, foreign-master tables, dataset comparison,
       receipt timeouts, eligibility of each port
   * - fault manager
     - one
     - lock detectors, re-lock sequencer, block QL, event log and interrupt
   * - registers
     - one
     - APB slave, shadowed configuration committed at a PPS tick
   * - host streams
     - one
     - per-port store-and-forward FIFOs, AXI4-Stream ports
   * - transparent clock
     - one, two-port build only
     - forwarding of PTP frames between the ports with the residence time
       added to the correctionField of Sync and Delay_Req, counters

Each unit has a description of its own, listed at the end of this page. The
four per-port units of one port are wired together in ``sq_ptp_port``, and
``sq_ptp_top`` places one per port and connects them to the shared units. In
the two-port build ``sq_ptp_top`` also places ``sq_tc``, which reads the RX
frame bus and RX timestamp of each port and feeds the fourth input of the
other port's MAC TX. The one-port build ties those inputs off and reads 0
for the transparent clock counters. The
frame engine decides for each received frame whether the host RX FIFO keeps
it, and the port overrides that decision for a PDU that its ESMC unit
accepts.

Clock domains
-------------

.. list-table::
   :header-rows: 1

   * - domain
     - clock
     - rate
     - contents
   * - ref
     - ``clk_ref`` (main VCXO)
     - 62.5 MHz
     - PCS TX, MAC TX, RX timestamp capture and binding, frame engines, ESMC
       units, time of day, delay engine, servos and SPI, port selection,
       fault manager, registers, host streams
   * - rx p
     - ``clk_rx[p]`` (recovered)
     - 62.5 MHz
     - PCS RX, MAC RX, write side of the RX CDC FIFO, rx-side error deltas
   * - dmtd
     - ``clk_dmtd`` (helper oscillator)
     - 62.5 MHz x N/(N+1)
     - DDMTD samplers, deglitchers and tag counter

The SerDes transmits on ``clk_ref``, so the TX path is synchronous and its
latency is fixed. The recovered clock keeps running while the link is down,
so the synchronous resets of the rx domains always take effect.

Every crossing is made by a wrapper in ``rtl/common``:

.. list-table::
   :header-rows: 1

   * - from
     - to
     - what
     - wrapper
   * - rx p
     - ref
     - frame words with flags, SFD event number, lane and bit-slide
     - ``sq_async_fifo`` (Gray pointers, 16 entries, reset handshake)
   * - rx p
     - ref
     - SFD toggle
     - ``sq_dual_edge_sampler``
   * - rx p
     - ref
     - sync status, bit-slide, auto-negotiation word and RUDI
     - ``sq_sync_handshake``
   * - rx p
     - ref
     - error deltas
     - ``sq_sync_handshake`` into ref-side counters
   * - ref
     - rx p
     - enables
     - ``sq_sync_level``
   * - dmtd
     - ref
     - one tag and glitch flag per channel per beat
     - ``sq_sync_handshake``
   * - dmtd
     - ref
     - ``rst_dmtd``, raw and as a copy held for four ``clk_dmtd`` cycles
     - ``sq_sync_level``, one bit each
   * - ref
     - dmtd
     - deglitch threshold
     - ``sq_sync_handshake``
   * - clock as data
     - dmtd
     - ``clk_ref`` and every ``clk_rx[p]``
     - ``sq_clk_sampler``

Time formats
------------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - time of day, timestamps
     - 48-bit seconds, 30-bit nanoseconds (always below 10^9) and a 16-bit
       fraction of a nanosecond
   * - time interval (correctionField, delay, offset)
     - signed 64-bit in 2^-16 ns
   * - DDMTD phase
     - ``DMTD_LOG2N`` bits, one LSB is 16 ns / N (62.5 ps in the test build,
       0.98 ps in the product). A shift left by 20 - ``DMTD_LOG2N`` gives
       2^-16 ns
   * - phase setpoint and loop errors
     - 2^-16 ns, one cycle is 2^20

Arithmetic on times keeps seconds and nanoseconds apart, borrows and carries
across 10^9 explicitly, and converts a difference to the interval format only
after the seconds difference has been range-checked. Nothing divides by a
signal. One bit time (800 ps) is not a whole number of 2^-16 ns, so bit-slide
corrections come from a 20-entry constant table.

Reference plane and the edge grid
---------------------------------

Timestamps are taken at the SerDes parallel ports, as if the 20 bits of a
word were sent one after another, bit 0 first. The programmed fixed delays
cover only what lies beyond the ports, so no latency is counted twice. The
exact definition is in the interface specification (Timestamps and PPS).

``pps_out`` can only change on a ``clk_ref`` edge, so time below one cycle is
carried by the phase of ``clk_ref`` and never by the fraction of the time of
day. While the main loop is engaged every ``clk_ref`` edge reads a whole
multiple of 16 ns with a zero fraction. We call this the edge grid. Every step
and set from the servo or the host is a whole number of cycles with a zero
fraction, and the remainder below one cycle is left to the time loop, which
slews it out through the phase setpoint. Rate trim is accepted
only while the main loop is not engaged. Before the main loop engages, the
sequencer asks the time of day to walk forward to the next grid point at a
fixed rate, so a trim applied in holdover can never leave the PPS off the grid.

Timestamps and binding
----------------------

On TX, an event frame from a frame engine carries a 3-bit tag. MAC TX reads
the time of day in the cycle it hands the SFD word to the PCS and adds the PCS
latency and the lane offset. It returns exactly one completion per tag, either
the timestamp or an abort.

On RX, MAC RX flips a toggle and advances a 3-bit event number in the cycle
it registers the SFD word. The ref side samples the toggle on both edges of
``clk_ref`` and uses the DDMTD phase of the port to choose the sample whose
edge is furthest from the recovered edge. The chosen sample's cycle, the fixed
sampler latency and the phase give the time of the recovered edge. The lane
offset and the bit-slide delay are then applied. The event number also
travels through the CDC FIFO with the frame's first word, and the binder pairs
timestamp and frame by that number. A mismatch marks the frame's timestamp
invalid, counts it and logs an event. It never guesses. The toggle, both
numberings and the queued timestamps are cleared by the CDC FIFO's reset
handshake, and the ref side ignores the toggle until the handshake completes,
so a reset of either domain alone cannot leave the two numberings apart.

Every timestamp carries the step epoch of the time of day, a 4-bit counter
that advances on every step or set. Because every RX timestamp is corrected
with the bit-slide in force for its own frame, a stored delay does not go
stale when the bit-slide changes after a re-link.

Delay and offset
----------------

For each port the delay engine keeps the last (t1, t2) pair. When a (t3, t4)
pair arrives it forms the round trip, removes the four fixed delays, splits
the fiber part with the asymmetry factor and adds back the master-to-slave
fixed delays. Each later (t1, t2) pair then gives an offset. The exact
arithmetic, rounding included, is given in the delay engine description, and
the reference model follows it bit for bit.

Round-trip and offset samples each pass a median window of five. A sample far
from the median is an outlier. It is not used and is logged, but it still
enters the window, so a real change is accepted after three samples. A port's
stored delay and both windows are cleared when its link, its master or the
recovery port changes, and no offset is produced on that port until a new
round trip has completed. The offset window also clears on every step of the
time of day, and an exchange whose t2 and t3 carry different step epochs is
discarded and counted without an event.

While time is not valid, an offset whose seconds difference is out of the
interval range (the first Sync from a master at 1.8 x 10^9 s after reset)
sets the time of day directly, on the edge grid. While time is valid such a
difference is a fault, except that three consecutive Syncs from the same
master that agree on a forward jump are applied as a forward set and logged.

Servos and sequencing
---------------------

.. list-table::
   :header-rows: 1

   * - loop
     - input
     - output
     - rate
   * - helper
     - tag of the helper reference channel against its setpoint
     - helper DAC
     - each beat
   * - main
     - phase of the recovery port's clock minus the phase setpoint
     - main DAC
     - each beat
   * - time
     - PTP offset of the recovery port
     - change of the phase setpoint, slew-limited
     - each Sync

One PI module serves the three loops. Its accumulators are 32-bit and
saturating, it stops integrating while the output clamps, and it clamps the
output to the DAC range registers. Updates are rare (one per beat of N + 1
reference cycles, one per Sync for the time loop), so the multiplies take
several cycles.

Every transition is bumpless. When the main loop engages on a reference
(first lock, re-lock after holdover, failover, after a phase jump), the base
of its phase setpoint is loaded with the measured phase and its integrator
keeps its value. The time loop works in incremental form. Its output is a
correction added to that base, and the correction and the time loop's own
accumulator are cleared at every engagement, so the time loop never drags the
phase back to where it was before the event.

The phase setpoint is unbounded and wraps modulo one cycle into the main loop,
so slewing it through a whole cycle makes ``clk_ref`` slip one cycle against
the recovered clock while the time of day still advances on every edge. The
time loop can therefore remove an offset of any size and sign by slewing.
Each output of the time loop is spread over the beats of the next Sync
interval, so the main loop never sees a setpoint jump. Larger offsets are
removed faster by whole-cycle steps of the time of day,
forward at any time and backward only while time is not valid. While time is
valid it never decreases, and a backward offset above the step threshold is
slewed out and logged. During time acquisition every offset beyond 9 ns is
stepped where its direction allows, whatever the step threshold, so a cold
start has at most about half a cycle left to slew. After a change of
recovery port with valid time the sequencer forbids steps until lock is
regained, so a failover moves the time of day by slewing only.

The frequency memory is a running average of the main DAC code while locked.
In holdover the main DAC holds it, the helper follows ``clk_ref`` and the time
loop is frozen.

The re-lock sequencer in the fault manager owns the loop modes. Its stages
are FREE_RUN, HELPER_ACQUIRE, MAIN_ACQUIRE, TIME_ACQUIRE, LOCKED and HOLDOVER.
Each acquiring stage has a timeout register. A timeout or a loss of reference
(link down, master loss, phase jump, servo saturation, a DDMTD channel lost)
goes to HOLDOVER when the frequency memory is valid and to FREE_RUN otherwise,
logs the cause and restarts acquisition when the reference returns. A slew
at the slew limit can outlast the time acquisition timeout, so the time loop
reports every update that shrinks the offset at the limit and the sequencer
restarts that timeout on it. The time to LOCKED, HOLDOVER or FREE_RUN is
then bounded by the sum of the stage timeouts plus the slewing time, which
is about the offset divided by the slew limit, in Sync intervals. The reset
value of the time timeout already covers the slew of a cold start.

Port selection and failover
---------------------------

Each port runs the IEEE 1588-2019 port state machine. Announce messages fill
a four-entry foreign-master table per port, qualified by the foreign-master
threshold and aged by the announce interval. The dataset comparison and state
decision run whenever a table, the default dataset or a port state changes
and once per announce interval. One comparator is shared by all comparisons
of a run, so a run takes several cycles (port and master selection,
Comparison run). The tables hold
still during a run, and a change that arrives meanwhile waits and starts the
next run. The decision is applied in the last cycle. The recovery port is
the port in UNCALIBRATED or SLAVE, and the slave exchanges run in both
states. UNCALIBRATED becomes SLAVE when the sequencer reports LOCKED.

Master loss is the announce receipt timeout, the sync receipt timeout or link
down, whichever comes first. The sync receipt timeout is long enough that
one Sync lost to a CRC error is not master loss (port and master selection,
Master loss). A master that timed out on
Sync is kept out of the comparison on that port until it has delivered three
consecutive Sync and Follow_Up pairs again, so a master that still announces
but no longer sends Sync cannot hold the selection.

The BC recovers time on its SLAVE port and serves the other port as MASTER.
When the slave port loses its master and the other port holds a qualified
master that wins, that port becomes the recovery port. The DDMTD measures
every channel all the time, so the main loop re-engages on the new recovered
clock without a phase bump. A new master's currentUtcOffset updates the time
properties and is logged. It never steps the time of day, which runs on the
PTP timescale.

Frequency status messaging
--------------------------

The ESMC unit of each port watches the port's RX bus beside the frame
engine. It takes the quality level (QL) from every ESMC PDU it accepts, fails
it on a timeout or a link loss, and judges whether the port is eligible as
the recovery port. Port selection never gives an ineligible port UNCALIBRATED
or SLAVE, and the fault manager handles the loss of eligibility of the
recovery port like a master loss. On the TX side the unit builds information
PDUs at a fixed interval and an event PDU on every change of the QL it sends.
That QL is QL-DNU on the recovery port and the block QL on every other port,
which the fault manager derives from the sequencer stage. MAC TX takes the
PDUs on a third input, after the frame engine and before the host, so a PTP
event frame still waits for at most one frame. Every ESMC enable is off at
reset, and the block then works exactly as without ESMC. The rules are in the
ESMC description.

Fault manager and event log
---------------------------

Each detector raises a sticky pending flag. A round-robin arbiter writes one
record a cycle into the event log (code, port, time of day and a data word).
A source that fires again while pending is counted as coalesced, and a full
log counts the drop and sets an overflow flag, so no event is lost without a
trace. The interrupt is the OR of masked sticky status bits.

Registers and host streams
--------------------------

Configuration registers are double-buffered and committed at a PPS tick, so
a change of several registers takes effect at once. Status, counters,
commands and the event log act immediately. The host streams are 32-bit
AXI4-Stream. Host TX frames wait in a per-port store-and-forward FIFO, so MAC
TX never underruns, and host frames for a port whose link is down are accepted
and discarded, so one dead port cannot block the shared stream. RX frames are
stored whole and dropped on a CRC error, an overflow or excess length.

Storage
-------

.. list-table::
   :header-rows: 1

   * - store
     - size
     - implementation
   * - host TX and RX FIFOs
     - 4 KB each, per port
     - SG13G2 two-port SRAM macro (1024 x 32) behind ``sq_ram_2p``
   * - RX CDC FIFO
     - 16 entries, per port
     - flops behind ``sq_ram_2p``
   * - transparent clock buffers
     - 2 KB each, per direction, two-port build
     - SG13G2 two-port SRAM macro (1024 x 16) behind ``sq_ram_2p``
   * - transparent clock frame metadata
     - two header words and four frame words per stored frame
     - in the transparent clock buffers
   * - event log
     - 32 x 128 bits
     - flops
   * - foreign-master tables, median windows
     - small
     - flops

Resets
------

Each domain has its own synchronous reset. The power-on reset ``rst_por``
is synchronized into every domain and only clears the toggles and flush
channels of the crossings, which no domain reset may move. The power-up
sequence of both is given in Interface, Resets.

.. list-table::
   :header-rows: 1

   * - reset alone
     - effect
   * - ``rst_rx[p]``
     - the port's link goes down (the ref side sees loss of sync), both sides
       of its CDC FIFO and the SFD numbering are flushed by the reset
       handshake, the frame in flight is dropped with its timestamp, and the
       ref-side statistics are kept
   * - ``rst_dmtd``
     - the tags stop, every channel reads as lost and the sequencer treats
       it as a lost reference
   * - ``rst_ref``
     - everything on ``clk_ref`` resets except a DAC frame in progress,
       which runs to its end and is followed by the reset code. Only
       ``rst_por`` stops a frame at once. The rx sides drop frames until the
       handshake completes

No port accepts a transfer while the logic behind it is in reset:
``s_axis_tready`` and ``s_apb_pready`` stay low and the rx side drops frames.

.. toctree::
   :maxdepth: 1
   :glob:

   units/*
