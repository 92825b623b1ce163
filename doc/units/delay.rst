Delay engine
============

``sq_delay_engine`` turns the exchange records of the frame engines into a
round trip, a master-to-slave delay and an offset for every port. Records
wait in a 4-entry queue and one sequencer works through them in order, with
one shared 66-bit adder, a sequential multiplier built from 16 x 8 partial
products and a restoring divider. A record takes about 25 to 70 cycles, which is
plenty for a few records per Sync interval. Each port keeps its last Sync
pair, its delay and two median windows of five samples, one for round trips
and one for offsets. Everything runs on ``clk_ref``.

Structure
---------

The engine is split along its stages. ``sq_delay_sequencer`` holds the state
and takes every decision, and each datapath module decodes that state to
update its own registers in the same cycle, so the modules still work as one
state machine. Per-port results are written through strobes from the
sequencer, and a ``clear_port`` pulse in the same cycle wins.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``sq_delay_engine``
     - the unit's ports, the fixed delays of the port in work and the event
       data words
   * - ``sq_delay_queue``
     - record queue, port generations, the record in work and
       ``cnt_queue_drop``
   * - ``sq_delay_port_state``
     - Sync pair, forward run, delay, round trip, offset and factor of every
       port, with the clears
   * - ``sq_delay_sequencer``
     - state machine, asymmetry factor loop, offset output, events and the
       other three counters
   * - ``sq_delay_arith``
     - timestamp differences, interval conversion, round trip and delay, the
       order and range checks, and the multiplier. Every add and subtract of
       a record goes through one adder, and every timestamp pair through one
       split subtractor
   * - ``sq_delay_outlier``
     - median windows, median finder and the outlier decision
   * - ``sq_delay_coarse_set``
     - coarse set value, and the divider that the factor loop shares
   * - ``sq_delay_mul``
     - signed 64 x unsigned 32 multiplier from 16 x 8 partial products, one a
       cycle, 18 cycles from start to done
   * - ``sq_delay_div``
     - restoring divider, one quotient bit a cycle
   * - ``sq_delay_window``
     - five-sample window of one port and kind
   * - ``sq_delay_median``
     - median of a window with one comparator, one pair of samples a cycle

The state codes live in ``sq_delay_states.vh``, which is why
``rtl/delay/files.f`` puts ``rtl/delay`` on the include path. A module lint on
its own needs ``-Irtl/delay`` as well as ``-Irtl/common``.

Arithmetic
----------

All intervals are signed 64-bit values in 2^-16 ns and wrap modulo 2^64.
The difference of two timestamps a - b is formed field by field (seconds,
nanoseconds, fraction). It is in range when the seconds difference, taken as
a signed 48-bit value, lies in [-140,000, 140,000], and only then it is
converted to ``(dsec * 10^9 + dns) * 2^16 + dfrac``.

For port ``p`` with t1 and t4 from the master, t2 and t3 our own stamps,
``c_sync`` the Sync plus Follow_Up correction and ``c_dresp`` the
Delay_Resp correction:

.. list-table::
   :header-rows: 1

   * - quantity
     - rule
   * - round trip
     - ``rt = (t2 - t1) + (t4 - t3) - c_sync - c_dresp``
   * - fiber
     - ``rt - (tx_local + rx_local + tx_peer + rx_peer)``
   * - asymmetry factor
     - ``q = floor((2^30 + a) * 2^32 / (2^31 + a))`` for the signed
       ``cfg_asymmetry`` a, and 0 for a at or below -2^30
   * - master-to-slave fiber
     - ``floor(fiber * q / 2^32)``, fiber signed
   * - delay
     - ``delay_ms = fiber_ms + tx_peer + rx_local``
   * - offset
     - ``(t2 - t1) - c_sync - delay_ms``, positive when we are ahead

The factor q is the fraction (1 + a) / (2 + a) of the fiber that lies in the
master-to-slave direction. With a = 0 it is 2^31, one half. It is computed
for every port after reset and after each ``cfg_commit`` (32 cycles a port),
and records wait in the queue meanwhile. A record already in work finishes
with the old factor.

Sync records
------------

A Sync pair is stored for its port (t1, t2, the epoch of t2, ``c_sync`` and
the interval t2 - t1 when in range). When t2 - t1 is in range and the port's
delay is valid, the offset is computed and passes the offset window. Every
offset leaves on ``off_valid`` with ``off_outlier`` set when it failed the
window, and a consumer must ignore flagged offsets. ``off_epoch`` is the
epoch of t2. The last offset that passed is kept in ``sts_offset``.

When t2 - t1 is out of range:

* While ``time_valid`` is low we request a coarse set (below).
* While time is valid and the master is behind us (t2 - t1 positive) we
  raise ``evt_range_fault`` with code 1.
* While time is valid and the master is ahead, we compare the jump with the
  one of the previous Sync, ``(t1 - t2) - (t1' - t2')``. Agreement means this
  difference is within 1 ms. A Sync that does not agree with its
  predecessor starts a new run of one. The first and second Syncs of a run
  raise ``evt_range_fault`` with code 2, and the third raises
  ``evt_forward_set`` and requests the set. A backward or in-range Sync
  ends the run.

Coarse set
----------

The set value is t1 + (``c_sync`` + ``delay_ms``) + (T - t2), with
``delay_ms`` taken as 0 while the port has no delay, rounded down to a
multiple of 16 ns with a zero fraction. T is the time of day in the cycle
before ``set_valid`` plus 32 ns, which is the time the counter holds in the
cycle after ``set_valid`` when it runs at the nominal rate. ``set_sec`` and
``set_ns`` hold after the pulse. We form t1 - t2 + ``c_sync`` +
``delay_ms`` in split seconds first, using a 20-cycle division by one second
for the interval part, and add T in the last cycle, so no conversion ever
sees the full seconds difference. For example, with the master at
1,800,000,123.456789012 s, our clock at 12,345 ns, a 5,000 ns delay and no
correction, the set lands the counter at about 1,800,000,123.456784 s plus
the time since t2, rounded down to 16 ns.

Delay records
-------------

A delay pair is checked against the stored Sync pair of its port in this
order, and the first failure ends the record:

.. list-table::
   :header-rows: 1

   * - check
     - on failure
   * - a Sync pair is stored
     - dropped silently
   * - t3 carries the epoch of t2
     - dropped, ``cnt_epoch_discard`` counts, no event
   * - t4 after t1 (master clock)
     - ``evt_order_error`` code 1, ``cnt_order_error`` counts
   * - t3 not before t2 (our clock)
     - ``evt_order_error`` code 2, ``cnt_order_error`` counts
   * - the stored t2 - t1 is in range
     - dropped silently (the Sync already reported it)
   * - t4 - t3 in range
     - ``evt_range_fault`` code 3 while time is valid, else silent
   * - rt above zero
     - ``evt_order_error`` code 3, ``cnt_order_error`` counts
   * - rt below ``cfg_rt_limit`` ns
     - ``evt_range_fault`` code 4

The checks compare times of one clock only, so a slave that is far ahead of
its master after holdover still passes them. A round trip that passes goes
through the round-trip window. When it is used it becomes ``round_trip`` and
the new ``delay_ms``, and ``delay_valid`` is set.

Median windows
--------------

While a window holds fewer than three samples every sample is used. With
three or more, the median of the held samples (the lower one of the middle
two for four) is compared with the new sample, and the sample is an outlier
when it differs by more than the threshold (``cfg_rt_outlier_thr`` or
``cfg_off_outlier_thr``). An outlier is not used, raises
``evt_rt_outlier`` or ``evt_off_outlier`` and counts in ``cnt_outlier``.
Every sample, outlier or not, then replaces the oldest in the window, so a
real change of delay or offset is followed after three samples.

The median is found with one comparator. The held samples are compared
pairwise, one of the ten pairs a cycle, and each comparison gives a rank
point to the larger sample, or to the later one of two equal samples. A scan
over the five positions then picks the sample whose rank is (count - 1) / 2,
rounded down. A window check therefore takes 16 cycles, and the longest
record (a delay pair that goes through its window and yields a new delay)
about 70.

Every change of ``tod_epoch`` clears the offset windows of all ports. A
``clear_port`` pulse clears both windows of that port, its Sync pair, its
delay and its run of forward Syncs, so no offset appears until a new round
trip has completed. Records of that port that are still queued, or in work,
are dropped, because each record carries a 4-bit generation of its port that
the clear advances. Sixteen clears while one record waits would alias, which
the queue depth rules out in practice.

Ports
-----

Per-port vectors pack port 0 in the low bits.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``xr_*``
     - in
     - as in the internal interfaces
     - exchange record of the port given by ``xr_port``
   * - ``cfg_tx_delay_local``, ``cfg_rx_delay_local``, ``cfg_tx_delay_peer``,
       ``cfg_rx_delay_peer``
     - in
     - 32 x P
     - fixed delays, unsigned 2^-16 ns
   * - ``cfg_asymmetry``
     - in
     - 32 x P
     - a in 2^-30, signed
   * - ``cfg_rt_limit``
     - in
     - 32
     - largest round trip in ns (register reset 1,000,000)
   * - ``cfg_rt_outlier_thr``, ``cfg_off_outlier_thr``
     - in
     - 32 each
     - window thresholds in 2^-16 ns (register reset 0x640000, 100 ns)
   * - ``cfg_commit``, ``clear_port``, ``cnt_clear``
     - in
     - 1, P, 1
     - pulses
   * - ``tod``, ``tod_epoch``, ``time_valid``
     - in
     - 94, 4, 1
     - from ``sq_tod``
   * - ``off_valid``, ``off_port``, ``off_value``, ``off_outlier``,
       ``off_epoch``
     - out
     - 1, 1, 64, 1, 4
     - offset, pulse with data
   * - ``delay_valid``, ``delay_ms``, ``round_trip``
     - out
     - P, 64 x P, 64 x P
     - per port
   * - ``sts_offset``, ``sts_factor``
     - out
     - 64 x P, 32 x P
     - last used offset, asymmetry factor q
   * - ``sts_busy``
     - out
     - 1
     - a record or a factor is in work or queued
   * - ``set_valid``, ``set_sec``, ``set_ns``
     - out
     - 1, 48, 30
     - coarse set request to ``sq_tod``
   * - ``evt_order_error``, ``evt_rt_outlier``, ``evt_off_outlier``,
       ``evt_range_fault``, ``evt_forward_set``
     - out
     - 1 each
     - event pulses, each with ``evt_*_data[31:0]`` = port in bits 11:8,
       code in bits 7:0
   * - ``cnt_epoch_discard``, ``cnt_outlier``, ``cnt_order_error``,
       ``cnt_queue_drop``
     - out
     - 32 each
     - saturating counters. An increment in the ``cnt_clear`` cycle leaves 1

A record that finds the queue full is lost and counted in
``cnt_queue_drop``. Both kinds of record on both ports arriving back to back
fit.

Reset
-----

``rst`` empties the queue, clears every port (no Sync pair, no delay, empty
windows), zeroes the counters and starts the factor computation. A record
offered in the first cycle after reset is queued and processed once the
factors are ready.

Verification
------------

``dv/tests/delay`` runs one and two ports against ``sqmodel/delay.py``, which
applies the rules above with exact integer arithmetic. Offsets,
events and set requests are compared record by record, and the delay, round
trip, offset and counters of every port after each record. The bound checker
asserts that an offset only leaves with a valid delay, that a clear leaves no
delay, that set requests are on the grid, that q stays below 0.75, one fault
event per cycle, and a bound on the sequencer. A second checker on the
divider asserts that every division starts with the upper dividend below the
divisor and a bit count of 1 to 32.
Every test below runs as ``delay_oc`` (one port) and ``delay_bc`` (two
ports).

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``test_factor``
     - q after commits for edge values of a
   * - ``test_first_acquisition``
     - master near 1.8 x 10^9 s with time not valid, coarse set, straddling
       pair discarded, then offsets within 1 ns
   * - ``test_epoch_straddle``
     - step between t2 and t3, offset window cleared
   * - ``test_order_checks``
     - slave 90 s ahead passes, each order and range check fails once
   * - ``test_stale_delay_after_link_change``
     - no offset after a clear until a new round trip, queued record dropped
   * - ``test_master_jump``
     - forward jump of 1.8 x 10^9 s set after three Syncs, backward jump
       faults only, disagreeing Syncs restart the run
   * - ``test_queue_burst``
     - both kinds on both ports back to back
   * - ``test_lower_median_and_negative_fiber``
     - lower median of four, fixed delays larger than the round trip
   * - ``test_random``
     - 260 random records with outliers, steps and clears, then 40 records
       of arbitrary values
   * - ``test_reset_mid_record``
     - reset during a record, record in the first cycle after reset
