Fault manager
=============

``sq_fault_mgr`` decides what the loops do and keeps the record of what went
wrong. It holds the re-lock sequencer (``sq_sequencer``), three lock
detectors (``sq_lock_detect``), the event log (``sq_event_log``) with the
table that turns every unit's event pulses into coded records, the
interrupt status and the block QL that the ports send in their ESMC PDUs. It
runs in ``clk_ref``.

Re-lock sequencer
-----------------

The sequencer owns the loop modes. Its stages are FREE_RUN, HELPER_ACQUIRE,
MAIN_ACQUIRE, TIME_ACQUIRE, LOCKED and HOLDOVER, with the codes of
``sq_defs.vh``. In normal operation it goes through them in order:

1. FREE_RUN (or HOLDOVER) waits for a usable reference: a recovery port
   whose link is up and whose DDMTD channel, like the ``clk_ref`` channel,
   is not lost. The port is latched as ``ref_port``.
2. HELPER_ACQUIRE moves the helper reference to ``clk_rx[ref_port]`` and
   waits for the helper lock detector.
3. MAIN_ACQUIRE raises ``align_req`` and waits for ``on_grid`` from the time
   of day, so that rate trim left over from holdover cannot leave the PPS
   off the 16 ns grid. It then pulses ``main_engage``, closes the main loop
   and waits for the main lock detector. ``align_req`` stays high in the
   cycle of the ``main_engage`` pulse and drops in the next one.
4. TIME_ACQUIRE pulses ``time_engage``, closes the time loop and waits for
   the time offset lock detector.
5. LOCKED holds all three loops closed and raises ``locked`` for port
   selection.

.. list-table::
   :header-rows: 1

   * - stage
     - ``helper_ref_rx``
     - ``main_run``
     - ``time_run``
     - ``holdover``
   * - FREE_RUN
     - 0
     - 0
     - 0
     - 0
   * - HELPER_ACQUIRE
     - 1
     - 0
     - 0
     - kept from before
   * - MAIN_ACQUIRE
     - 1
     - 1 after the engage
     - 0
     - kept until the engage
   * - TIME_ACQUIRE, LOCKED
     - 1
     - 1
     - 1
     - 0
   * - HOLDOVER
     - 0
     - 0
     - 0
     - 1

``helper_run`` is always high, because the helper tracks ``clk_ref`` when it
has no recovered clock. Each lock detector is restarted at the edge where
its stage begins (helper at the start of acquisition, main at
``main_engage``, time at ``time_engage``), so a lock from an earlier stage
never carries the next one.

The time of day takes ``main_engaged`` from the servo, whose register rises
one cycle after the ``main_engage`` pulse. Holding ``align_req`` through the
pulse covers that cycle. If it dropped with the pulse, the time of day would
add 16 ns plus the trim in that one cycle and the loop would engage one trim
step off the grid, where it stays while engaged (for example 2721/65536 ns
for a trim of 2721). Leaving the loop needs no such care, because the grid
only matters while the loop is engaged.

Loss and timeouts
-----------------

In any acquiring stage and in LOCKED the sequencer falls back when one of
the causes below appears. Phase jump and saturation count in LOCKED only,
because the loops are expected to saturate and swing while they acquire,
and the stage timeouts cover a loop that never settles.

.. list-table::
   :header-rows: 1

   * - bit
     - cause
   * - 0
     - link down on ``ref_port``
   * - 1
     - master loss on ``ref_port``, loss of ESMC eligibility of ``ref_port``,
       or no recovery port
   * - 2
     - master change on ``ref_port``, or a different recovery port
   * - 3
     - phase jump, ``|main_err|`` above ``cfg_phase_jump_thr``
   * - 4
     - helper or main servo saturation
   * - 5
     - DDMTD channel of ``ref_port`` lost
   * - 6
     - DDMTD ``clk_ref`` channel lost
   * - 7
     - stage timeout

The phase-jump check compares the main loop error with ``cfg_phase_jump_thr``
and fires when ``|main_err|`` is strictly above it. The main error is a DDMTD
phase wrapped to signed 20 bits, so it lies between -8 ns and just under
+8 ns and its magnitude never exceeds 2^19 (0x80000). A threshold of 0x80000
or more therefore switches the check off, and the main loop then pulls in
any jump without logging it. The reset value is 0x40000 (4 ns), 16 times
the main lock threshold and far above the error of a locked loop.

Because the detector sees the phase modulo 16 ns, a jump ``J`` shows up as
``J`` wrapped into -8 ns to +8 ns. At the reset threshold, jumps whose
wrapped value lies more than 4 ns from zero are caught. Jumps that are
within 4 ns of a whole number of cycles are not: a jump of 16 ns is not
seen at all, and jumps of 3 ns, 12 ns or 19 ns look like small errors of
3 ns, -4 ns and 3 ns that the main loop pulls in. For example, a link path
that grows by 10 ns gives -6 ns and leaves LOCKED at once with cause bit 3.

A port that becomes a recovery port also reports a master change for its
new parent, one cycle later than ``recovery_valid`` rises. That is the first
cycle of the acquisition it starts, so a master change on ``ref_port`` in
the cycle after the start of an acquisition belongs to that start and is
not a loss. Without this rule every cold start and every re-link would log
a lock loss (0x79 with cause bit 2) from HELPER_ACQUIRE and begin again.

A loss of eligibility (``evt_esmc_ineligible``) of the recovery port is
taken in the cycle of its pulse, like a master loss. Port selection needs up
to a comparison run to move off that port, and meanwhile it still reports it
as the recovery port. The sequencer therefore keeps the port unusable from
the pulse until ``recovery_valid`` drops or ``recovery_port`` changes, so it
does not start a new acquisition on it. Once port selection has moved on,
acquisition starts on the new recovery port as after any other loss (a
failover), or waits in HOLDOVER or FREE_RUN when there is none.

Each acquiring stage has its own timeout register (``cfg_helper_timeout``,
``cfg_main_timeout``, ``cfg_time_timeout``, in cycles). A stage that is not
finished after its timeout falls back. The fall-back stage is HOLDOVER when
``freq_mem_valid`` is high and FREE_RUN otherwise, and acquisition starts
again in the next cycle if the reference is still usable.

In TIME_ACQUIRE the count also restarts at every ``slew_progress`` pulse of
the servo, so the stage does not time out while the time loop is slewing at
its limit and the offset keeps shrinking. A slew takes as long as the offset
needs, about ``|offset| / slew_limit`` Sync intervals, and a cold start or a
holdover that ends ahead of the master locks in one pass. A slew that stalls
stops the pulses, and the stage times out ``cfg_time_timeout`` cycles after
the last one. Pulses in other stages are ignored.

Every stage that does not time out ends in one cycle. From the start of an
acquisition, LOCKED, HOLDOVER or FREE_RUN is therefore reached within the sum
of the three timeouts plus three cycles, plus the TIME_ACQUIRE cycles up to
its last ``slew_progress`` pulse. The servo gives at most ``1 + 2 O / S``
pulses for an offset of magnitude ``O`` at the first clamped update and a
slew limit ``S``, and each comes within ``cfg_time_timeout`` of the one
before, so the whole bound is

``cfg_helper_timeout + cfg_main_timeout + (2 + 2 O / S) cfg_time_timeout + 3``

cycles. This worst case assumes that the pulses are as far apart as the
timeout allows. In a normal slew they come once per Sync interval, and the
time stage lasts about ``O / S`` Sync intervals plus the few it takes to
lock. ``sq_sequencer_checker`` asserts both forms: the whole bound with the
credited slewing cycles, and that TIME_ACQUIRE never lasts longer than
``cfg_time_timeout`` past its entry or its last pulse.

The reset value of ``cfg_time_timeout`` is chosen so that a cold start does
not need the credit. It covers a slew of 9 ns, the largest a cold start
leaves after its steps, and 16 Sync intervals to lock (interface
specification, Parameters). With the reset values a cold start therefore
reaches LOCKED within the sum of the three timeouts. The credit
matters for longer slews, such as a holdover that ends ahead of the master
or a slew limit set below its reset value. A holdover that ends 20 ns ahead
slews for about 100 Sync intervals in the test build and locks in one pass
(Verification, Results), where the bound above allows 202 time timeouts.

Re-engagement is bumpless. The servo loads the main loop's setpoint base
from the measured phase on ``main_engage`` and clears the time loop's
correction on ``time_engage``, so a failover or a re-lock after a phase jump
moves ``clk_ref`` by no more than the phase error of that moment.

``step_allow`` drops when an acquisition starts on a port other than the one
we last locked on while ``time_valid`` is high, and rises again at LOCKED.
This keeps the time loop from stepping time to the new master before the
new reference has been checked.

Lock detectors
--------------

A detector counts consecutive updates with ``|err| < cfg_*_lock_thr`` and
reports lock once the count reaches ``cfg_*_lock_count``. One update at or
above the threshold clears the count and the lock. The compare takes one
cycle and the count another. The helper detector watches ``helper_err``,
the main detector ``main_err`` and the time detector ``off_value`` of the
recovery port, skipping offsets marked as outliers. A count of 0 or 1 locks
on the first good update. The compare is a single 32-bit compare of the
magnitude, with ``~err`` standing for ``|err| - 1`` below zero, so a 64-bit
error costs no more than a 32-bit one.

Event log
---------

Every source has a sticky pending flag with its data word. A pulse sets the
flag and latches the data. A round-robin arbiter, starting after the source
granted last, writes one pending source a cycle into a 32-entry FIFO of
128-bit records (``sq_ram_2p``, 4,096 bits of flops). The record is
``{code, port, 4'b0, sec, ns, 2'b0, data}`` with the time of day of the
write cycle, which is at most ``NUM_SRC`` cycles after the event.

A source that fires again while its flag is set is counted in
``cnt_evt_coalesced`` and its first data word is kept. A pulse in the very
cycle its pending event is written starts a new pending event with the new
data. When the FIFO is full the granted record is dropped, its flag is
cleared, ``cnt_evt_drop`` counts it and ``sts_evt_overflow`` is set until
the next ``cnt_clear``. A drop in the cycle of a ``cnt_clear``, and a pop
and a push in the same cycle on a full FIFO, resolve as the interface
specification gives under Registers.

``evt_head`` is the oldest record and is valid while ``evt_empty`` is low.
``evt_pop`` removes it, and the next record appears in the following cycle.
A pop on an empty log is ignored. Both counters saturate, and a
``cnt_clear`` in the cycle of an increment leaves the count of that cycle.

Event codes
-----------

Codes below 8'h80 are faults and must not appear in a clean run. Codes
from 8'h80 up are informational. The port field holds the port number, or
the channel number for DDMTD events, and 0 for block-wide events.

.. list-table::
   :header-rows: 1

   * - code
     - source
     - event
     - data
   * - 8'h01
     - PCS
     - link down
     -
   * - 8'h02
     - PCS
     - loss of sync
     -
   * - 8'h03
     - PCS
     - remote fault
     - from the PCS
   * - 8'h10
     - MAC
     - CRC error
     -
   * - 8'h11
     - MAC
     - RX timestamp mismatch
     -
   * - 8'h20
     - frame engine
     - Follow_Up lost
     - from the frame engine
   * - 8'h21
     - frame engine
     - Sync sequence gap
     - from the frame engine
   * - 8'h22
     - frame engine
     - Delay_Resp queue full
     -
   * - 8'h23
     - frame engine
     - Delay_Resp lost
     -
   * - 8'h24
     - ESMC
     - receive timeout
     - QL change word
   * - 8'h25
     - ESMC
     - QL fall of a qualified port
     - QL change word
   * - 8'h26
     - ESMC
     - loss of eligibility of the recovery port
     - QL change word
   * - 8'h30
     - delay engine
     - order error
     - from the delay engine
   * - 8'h31
     - delay engine
     - round-trip outlier
     - from the delay engine
   * - 8'h32
     - delay engine
     - offset outlier
     - from the delay engine
   * - 8'h33
     - delay engine
     - range fault
     - from the delay engine
   * - 8'h40
     - time of day
     - servo step refused
     -
   * - 8'h41
     - time of day
     - servo step dropped
     -
   * - 8'h42
     - time of day
     - external event overflow
     -
   * - 8'h50
     - DDMTD
     - glitch
     -
   * - 8'h51
     - DDMTD
     - channel lost
     -
   * - 8'h60
     - servo
     - saturation
     - from the servo
   * - 8'h70
     - port selection
     - master loss
     - cause, 1 announce timeout, 2 sync timeout, 3 link down, 4 disabled
   * - 8'h78
     - sequencer
     - stage timeout
     - stage that timed out
   * - 8'h79
     - sequencer
     - lock lost, from LOCKED or an acquiring stage
     - ref_port in bit 16, stage left in bits 10:8, cause bits in 7:0
   * - 8'h80
     - PCS
     - link up
     -
   * - 8'h81
     - PCS
     - bit-slide change
     - from the PCS
   * - 8'h90
     - delay engine
     - forward set of the time of day
     - from the delay engine
   * - 8'hA0
     - servo
     - backward offset slewed
     -
   * - 8'hB0
     - port selection
     - master change
     - parent clockIdentity bits 31:0
   * - 8'hB1
     - port selection
     - UTC offset change
     - old offset in 31:16, new in 15:0
   * - 8'hC0
     - sequencer
     - holdover entry
     - as lock lost
   * - 8'hC1
     - sequencer
     - LOCKED reached
     - ref_port

The QL change word of the three ESMC events comes from ``sq_esmc`` of the
port and is the same for all three.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - new received QL
   * - 4
     - new QL valid
   * - 11:8
     - old received QL
   * - 12
     - old QL valid
   * - 16
     - new eligibility
   * - 17
     - old eligibility

For example, a qualified recovery port that received QL-PRC and now receives
QL-DNU logs 0x25 and 0x26 with the word 0x0002_121F.

The codes are defined in ``rtl/ctrl/sq_event_codes.vh``. Within a port the
sources are in code order, faults first. With two ports the log has 58
sources (21 per port, 2 per DDMTD channel and 10 block-wide), and with one
port 35.

Interrupts
----------

``sts_irq_status`` holds the nine sticky bits of IRQ_STATUS. A bit is set by
its condition and cleared by ``sts_w1c_strobe`` with a one in
``sts_w1c_value``. A condition in the same cycle as the clear leaves the bit
set. ``irq`` is the OR of the status bits enabled in ``cfg_irq_mask``.

.. list-table::
   :header-rows: 1

   * - bit
     - set when
   * - 0
     - a record is written to the log
   * - 1
     - a record with a fault code is written
   * - 2
     - a record is dropped on a full log
   * - 3
     - the sequencer changes stage
   * - 4
     - ``evt_ext_event`` (an external event was timestamped)
   * - 5
     - ``pps_tick``
   * - 6
     - ``evt_time_refused``, the time of day refused a host set or step
       (``host_refused`` of ``sq_tod``). It writes no log record
   * - 7
     - ``esmc_ql_change`` or one of the three ESMC events of any port, a
       change of a received QL, of its validity or of a port's eligibility.
       Only the three events write a record
   * - 8
     - ``evt_tc_drop``, the transparent clock dropped a frame that it would
       have forwarded. It writes no log record

Block QL
--------

``block_ql`` is the QL of the frequency that the block puts on its lines. A
port that is not the recovery port sends it in its ESMC PDUs.

.. list-table::
   :header-rows: 1

   * - stage
     - ``block_ql``
   * - LOCKED with ``ref_port`` eligible and its received QL valid
     - the received QL of ``ref_port``
   * - LOCKED with ``ref_port`` eligible and its ``RX_ENABLE`` and
       ``QUALIFY`` clear
     - ``cfg_locked_ql``
   * - LOCKED with ``ref_port`` eligible, its ``RX_ENABLE`` set and its QL
       FAILED, LOCKED with ``ref_port`` eligible, its ``RX_ENABLE`` clear
       and ``QUALIFY`` set, LOCKED with ``ref_port`` not eligible (the
       sequencer is about to leave LOCKED), HOLDOVER, or an acquiring stage
       with ``freq_mem_valid`` high
     - ``cfg_holdover_ql``
   * - FREE_RUN, or an acquiring stage with ``freq_mem_valid`` low
     - ``cfg_free_run_ql``

In LOCKED the received QL is taken from ``ref_port``, the port we are locked
on. A new recovery port first takes the sequencer out of LOCKED, so the
block QL never carries the QL of a port that the loops do not follow.

``cfg_locked_ql`` is meant for a locked port that does not receive ESMC at
all. When ``RX_ENABLE`` is set and the QL has failed, we no longer know the
quality of what we follow, so the holdover QL is sent. This matters when
the link of the locked port drops with qualification off: ``sq_esmc``
fails the QL one cycle after the link, while the sequencer sees the link
down a few cycles later and is still LOCKED. The block QL goes from the
received QL to the holdover QL, and the locked QL never shows.

``esmc_eligible`` is the eligibility that ``sq_esmc`` judges from its
received QL, and it changes one cycle after that QL. We register
``esmc_rx_ql``, ``esmc_rx_valid``, ``cfg_esmc_rx_enable`` and
``cfg_esmc_qualify`` once before the table, so the received QL used in a
cycle is the one the eligibility of that cycle was judged from.

When the QL of a qualified locked port falls to QL-DNU or below the minimum,
or fails, the old QL is still used in the cycle the new one arrives, and in
the next cycle the eligibility is low and the holdover QL is used. The
ineligible pulse of that cycle takes the sequencer out of LOCKED at the
following edge. The fallen QL therefore never reaches ``block_ql``, which
matters because a qualified clock downstream would take even one PDU of
QL-DNU as a fault and fail over. Without qualification the port stays
eligible and the block QL passes on any valid QL the locked port receives.

``RX_ENABLE`` runs one cycle ahead of the received QL and its eligibility.
``sq_esmc`` fails the QL one cycle after a clear and drops the eligibility
of a qualified port one cycle after that, so for one cycle the table sees
the clear beside an eligibility that is still high. With ``QUALIFY`` set
such a port cannot stay eligible, so it gets the holdover QL in that cycle,
not the locked QL. For example, with ``QUALIFY`` set, clearing ``RX_ENABLE``
of the locked port in cycle 0 gives the received QL on ``block_ql`` in
cycles 0 and 1, the holdover QL in cycles 2 and 3 and the QL of the fallback
stage from cycle 4, and the locked QL appears in no cycle. With ``QUALIFY``
clear the port stays eligible and LOCKED, and ``block_ql`` is the locked QL
from cycle 2.

``block_from_rx`` is registered beside ``block_ql`` and is high exactly when
``block_ql`` is the received QL of ``ref_port`` (the first row of the
table). ``sq_ptp_top`` forwards the extended QL TLV of ``ref_port`` only
while it is high, with the TLV delayed by the same two registers.

``block_ql`` and ``block_from_rx`` are registered, so they follow the stage,
``freq_mem_valid`` and the eligibility one cycle later and the received QL,
``cfg_esmc_rx_enable`` and ``cfg_esmc_qualify`` two cycles later. Reset
gives QL-SEC and ``block_from_rx`` low until the first cycle after it.

Ports
-----

``P`` is ``NUM_PORTS``. Per-port event inputs are ``evt_<name>[P]`` with
``evt_<name>_data[P x 32]`` where the table above lists data, block-wide
ones are single pulses, and DDMTD events are ``evt_dmtd_glitch`` and
``evt_dmtd_lost`` with ``P + 1`` bits, channel 0 being ``clk_ref``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``cfg_helper_timeout``, ``cfg_main_timeout``, ``cfg_time_timeout``
     - in
     - 32 each
     - stage timeouts in cycles
   * - ``cfg_phase_jump_thr``
     - in
     - 32
     - phase jump threshold in 2^-16 ns
   * - ``cfg_*_lock_thr``, ``cfg_*_lock_count``
     - in
     - 32, 16
     - lock detector thresholds and counts (helper, main, time)
   * - ``cfg_irq_mask``
     - in
     - 9
     - IRQ_MASK
   * - ``cfg_locked_ql``, ``cfg_holdover_ql``, ``cfg_free_run_ql``
     - in
     - 4 each
     - ``ESMC_QL`` fields for the block QL
   * - ``recovery_valid``, ``recovery_port``, ``link_up``
     - in
     - 1, 1, P
     - from port selection and the PCS
   * - ``dmtd_lost``
     - in
     - P + 1
     - DDMTD ``lost`` levels
   * - ``helper_err_valid``, ``helper_err``, ``main_err_valid``,
       ``main_err``, ``helper_sat``, ``main_sat``, ``freq_mem_valid``,
       ``slew_progress``
     - in
     -
     - from the servo
   * - ``off_valid``, ``off_port``, ``off_value``, ``off_outlier``
     - in
     -
     - from the delay engine
   * - ``tod``, ``time_valid``, ``on_grid``, ``pps_tick``
     - in
     -
     - from the time of day
   * - ``esmc_rx_ql``, ``esmc_rx_valid``
     - in
     - P x 4, P
     - received QL of every port, valid only with ``RX_ENABLE`` set
   * - ``cfg_esmc_rx_enable``
     - in
     - P
     - ``ESMC_CTRL.RX_ENABLE`` of every port, as in force
   * - ``cfg_esmc_qualify``
     - in
     - P
     - ``ESMC_CTRL.QUALIFY`` of every port, as in force
   * - ``esmc_eligible``
     - in
     - P
     - eligibility of every port, the bits port selection takes
   * - ``esmc_ql_change``
     - in
     - P
     - a port's received QL, its validity or its eligibility changed
   * - ``evt_esmc_timeout``, ``evt_esmc_ql_fall``, ``evt_esmc_ineligible``,
       ``evt_esmc_data``
     - in
     - P each, P x 32
     - ESMC events with their common QL change word
   * - ``evt_tc_drop``
     - in
     - 1
     - pulse from the transparent clock for every drop
   * - ``evt_pop``, ``cnt_clear``, ``sts_w1c_value``, ``sts_w1c_strobe``
     - in
     - 1, 1, 9, 1
     - from the registers
   * - ``stage``, ``helper_ref_rx``, ``ref_port``, ``helper_run``,
       ``main_run``, ``time_run``, ``main_engage``, ``time_engage``,
       ``holdover``, ``step_allow``
     - out
     -
     - servo controls
   * - ``align_req``
     - out
     - 1
     - to the time of day
   * - ``locked``
     - out
     - 1
     - to port selection
   * - ``block_ql``
     - out
     - 4
     - QL sent by the ports that do not recover
   * - ``block_from_rx``
     - out
     - 1
     - ``block_ql`` is the received QL of ``ref_port``
   * - ``evt_head``, ``evt_level``, ``evt_empty``, ``sts_evt_overflow``
     - out
     - 128, 6, 1, 1
     - EVT_* registers
   * - ``cnt_evt_coalesced``, ``cnt_evt_drop``
     - out
     - 32 each
     - counters
   * - ``sts_irq_status``, ``irq``
     - out
     - 9, 1
     - IRQ_STATUS and the interrupt line
   * - ``sts_helper_lock``, ``sts_main_lock``, ``sts_time_lock``
     - out
     - 1 each
     - STATUS lock bits

Reset puts the sequencer in FREE_RUN with ``step_allow`` high, clears the
lock detectors, the pending flags, the log, the counters and the interrupt
status.

Verification
------------

The tests are in ``dv/tests/fault`` and run with
``python3 dv/run_tests.py -k fault_``.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - checks
   * - ``fault_event_log``
     - ``sq_event_log``, 12 sources
     - every cycle against a cycle model of the pending flags, arbiter and
       FIFO: head, level, empty, both counters and the overflow flag, under
       light and heavy random traffic with random pops and clears. The heavy
       run has about 900 pushes into a full log with a pop and 2,000 drops.
       A one-cycle reset 0 to 5 cycles after every source fired empties the
       log and its counters, with the bound checker silent, and the log then
       runs against a fresh model
   * - ``fault_lock_detect_32``, ``fault_lock_detect_64``
     - ``sq_lock_detect``, 32 and 64 bits
     - 2,400 updates against a model of ``|err| < thr`` and the count, with
       thresholds 0, 1, 2^31, 2^32 - 1 and random, and errors at the bounds,
       at the extremes and around 2^32
   * - ``acquire_stages``
     - ``sq_fault_mgr``, BC and OC
     - cold start through every stage with the controls of each, engage
       only after ``on_grid``, and no fault record
   * - ``stage_timeouts``
     - BC and OC
     - each stage times out after its register (plus at most two cycles)
       into FREE_RUN or HOLDOVER, with its events
   * - ``loss_causes``
     - BC and OC
     - all nine ways to lose the reference, with and without frequency
       memory, each logged with its cause bit and followed by a re-lock
   * - ``phase_jump_reset_threshold``
     - BC and OC
     - with ``cfg_phase_jump_thr`` at the reset value of the register table,
       16 jumps in LOCKED, seen modulo 16 ns as a signed 20-bit error (1 ns
       to 21 ns, -5 ns, -10 ns and -12 ns, and one unit either side of the
       4 ns and 12 ns bounds). Each leaves LOCKED with cause bit 3 exactly
       when the error seen is above the threshold, and at least one must
       be caught
   * - ``recovery_port_change``
     - BC
     - ``step_allow`` stays low from the port change to LOCKED
   * - ``time_timeout_slew_progress``
     - BC and OC
     - ``slew_progress`` pulses in HELPER_ACQUIRE and MAIN_ACQUIRE change
       nothing, six pulses just inside the time timeout keep TIME_ACQUIRE
       for more than five timeouts, the stage times out
       ``cfg_time_timeout`` (plus at most two) cycles after the last pulse
       and within the bound with the slewing cycles credited, and the next
       pass locks
   * - ``first_parent_not_a_loss``
     - BC and OC
     - a master change one cycle after the recovery port appears starts one
       acquisition with no lock loss or holdover entry, and one cycle later
       it is a loss with cause bit 2
   * - ``lock_detectors``
     - BC and OC
     - 300 random updates at and around the threshold against a counting
       model
   * - ``event_codes_and_irq``
     - BC and OC
     - every source once, checking code, port, data and time, then W1C
       against a record written just after it, and the mask
   * - ``irq_w1c_meets_condition``
     - BC and OC
     - for each of the six bits of the fault manager, the clear swept from
       before to after the cycle its condition sets the bit (a record
       written with an informational or a fault code, a record dropped on
       the full log, a change of stage, ``evt_ext_event``, ``pps_tick``).
       Every clear up to and including that cycle must leave the bit set,
       and every later one must clear it
   * - ``time_refused_irq``
     - BC and OC
     - a refusal sets bit 6 without a log record, its mask bit alone
       raises ``irq``, and a clear in the cycle of a new refusal keeps it
   * - ``block_ql_table``
     - BC and OC
     - every cycle, ``block_ql`` and ``block_from_rx`` against the block QL
       table, worked from the stage, frequency memory and eligibility of the
       cycle before and the received QL, ``RX_ENABLE`` and ``QUALIFY`` of
       the cycle before that, with random received QLs, ``RX_ENABLE``,
       ``QUALIFY``, eligibility and frequency memory, each held for one to
       four cycles, in every acquiring stage, LOCKED, HOLDOVER and
       FREE_RUN, on each recovery port. Every stage is seen with the
       frequency memory valid and not, and LOCKED with both eligibilities
       and each of ``RX_ENABLE`` clear, set with the QL failed and set with
       the QL valid, each with ``QUALIFY`` set and clear
   * - ``block_ql_follows_recovery_port``
     - BC and OC
     - in LOCKED the block QL follows the locked port's QL two cycles later
       with ``block_from_rx`` high, takes the holdover QL when the QL fails
       and the locked QL once ``RX_ENABLE`` is cleared (both with
       ``block_from_rx`` low), and ignores the other port
   * - ``qualified_fall_never_dnu``
     - BC and OC
     - the QL of a qualified locked port falls to QL-DNU, or fails, with the
       timing of ``sq_esmc`` (eligibility and the ineligible pulse one cycle
       after the QL). On every port, with and without frequency memory, the
       block QL is the old QL, then the holdover QL, then the QL of the
       fallback stage, and QL-DNU appears in no cycle. Without
       qualification the stage stays LOCKED, QL-DNU is passed on and a
       failed QL gives the holdover QL
   * - ``link_drop_never_locked_ql``
     - BC and OC
     - the locked port's QL fails with qualification off and ``link_up``
       falls zero to four cycles later. With ``RX_ENABLE`` set the block QL
       is the old QL, the holdover QL while the stage is still LOCKED, then
       the QL of the fallback stage, and the locked QL appears in no cycle,
       on every port, with and without frequency memory. With
       ``RX_ENABLE`` clear the locked QL holds until the stage falls back
   * - ``esmc_events``
     - BC and OC
     - codes 0x24 to 0x26 with port and QL change word, one at a time and
       all three on every port in one cycle
   * - ``tc_drop_irq``
     - BC and OC
     - a drop sets bit 8 and no other bit, without a log record, the eight
       lower mask bits leave ``irq`` low and bit 8 alone raises it, W1C
       clears it, and a clear swept across the cycle of a drop keeps the bit
       up to that cycle
   * - ``ql_change_irq``
     - BC and OC
     - bit 7 is set by a QL change and by each ESMC event on every port, a
       change writes no record, the mask and W1C work on bit 7 alone, and a
       clear swept across the cycle of a change keeps the bit up to that
       cycle
   * - ``ineligible_is_loss``
     - BC and OC
     - loss of eligibility of the recovery port (the pulse, with the
       port's eligibility low from then on) leaves LOCKED and
       MAIN_ACQUIRE at the next edge with cause bit 1, with and without
       frequency memory, the port is not acquired again while it stays the
       recovery port, a pulse of another port changes nothing, and a
       failover to the other port re-engages the main loop with time steps
       held until LOCKED
   * - ``rx_enable_clear_without_loss``
     - BC and OC
     - ``RX_ENABLE`` cleared beside a valid QL, every cycle against the
       model with the timing of ``sq_esmc``. Without qualification the
       locked port stays LOCKED and the block QL takes the locked QL in the
       cycle given under Block QL, and with qualification a clear on the port
       that is not the recovery port (BC) changes nothing. No record is
       written and QL_CHANGE is set
   * - ``qualified_rx_enable_clear``
     - BC and OC
     - ``RX_ENABLE`` of the qualified locked port cleared, every cycle
       against the model on every port, with and without frequency memory.
       The block QL must follow the sequence given under Block QL, with
       one ESMC_INELIGIBLE record, the lock-lost record with cause bit 1 and
       QL_CHANGE

The re-lock bound is checked by the testbench on every acquisition and by
the bound assertion. ``sq_lock_detect_checker`` is bound to every lock
detector and asserts that lock is gained only on an in-window sample and lost
only on an out-of-window sample, a restart or a reset.
``sq_sequencer_checker`` asserts that ``align_req`` is high in every
``main_engage`` cycle. The rows from ``acquire_stages`` to
``rx_enable_clear_without_loss`` run as ``fault_mgr_bc`` (two ports) and
``fault_mgr_oc`` (one port), and the last row as ``fault_mgr_rx_enable_bc``
and ``fault_mgr_rx_enable_oc``. All the tests pass. The servo, time of day,
port selection and DDMTD inputs are driven by the testbench, so these runs
say nothing about the loop dynamics. Re-lock time with the real loops is
measured by the top-level tests.

The closed-loop tests of the sequencer with the real servo run as
``servo_loop_faults`` and are described in the servo description,
Verification.
