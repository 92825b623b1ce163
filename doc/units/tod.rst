Time of day
===========

``sq_tod`` keeps the time of day as 48-bit seconds, 30-bit nanoseconds and a
16-bit fraction of a nanosecond, and ``tod`` is the time of the ``clk_ref``
edge that starts the current cycle. Every cycle adds 16 ns plus the rate trim.
Steps and sets are prepared by ``sq_tod_jump`` and land in one cycle, while
the counter keeps running, so the time never stalls or repeats a value. The
unit also drives the PPS and timestamps the external event input. Everything
runs on ``clk_ref``.

Counting
--------

We hold the nanoseconds and the fraction together as one 46-bit value in
2^-16 ns, so one second is 10^9 x 2^16. In every cycle the next value is
formed three times side by side, with zero, one and two seconds taken off, and
the first one that is not negative is kept. The seconds get the matching
carry. Each of these paths is a single multi-operand add, which keeps the
counter at one adder delay. The third path is only ever taken in the cycle a
jump lands.

The increment of a cycle, in 2^-16 ns, is chosen as follows.

.. list-table::
   :header-rows: 1

   * - condition
     - increment
   * - ``main_engaged`` high
     - exactly 2^20 (16 ns). The trim is ignored
   * - ``align_req`` high, time off the grid
     - 2^20 plus the distance to the next multiple of 16 ns, at most 4,096
       (1/16 ns) per cycle
   * - ``align_req`` high, time on the grid
     - 2^20
   * - otherwise
     - 2^20 plus ``cfg_trim``, saturated to the range -2^19 to 2^19 - 1

The saturation keeps every increment between 8 ns and 24 ns, so time always
moves forward, even with an absurd trim. The alignment adds a small positive
trim until ``tod[19:0]`` is zero, which takes at most 256 cycles, and never
moves time backwards. ``on_grid`` is high whenever ``tod[19:0]`` is zero.
Once the time is on the grid and the main loop is engaged, it stays there,
because the increment is exactly 16 ns and every step and set is a whole
number of 16 ns with a zero fraction.

Steps and sets
--------------

Four requesters share one jump sequencer. In a cycle with several requests
the order is host set, host step, coarse set, servo step. The winner is taken
and every other request of that cycle is dropped (coarse set and servo step,
``servo_step_dropped``)
or refused (host, ``host_refused``). While ``sts_busy`` is high every new
request is dropped or refused the same way. ``host_refused`` sets
IRQ_STATUS.TIME_REFUSED in the fault manager. The coarse set comes from the
delay engine, and the two servo pulses also cover it.

.. list-table::
   :header-rows: 1

   * - request
     - accepted when
     - new time appears
   * - step (``*_step_ns``, signed ns)
     - forward, or backward while ``time_valid`` is low
     - 33 + R cycles after the request cycle
   * - set (``*_set_sec``, ``*_set_ns``)
     - ``ns`` below 10^9, and not earlier than the current time while
       ``time_valid`` is high
     - 3 + R cycles after the request cycle

R is the number of PPS reduction cycles, 14 for the 64,000 ns test-build
period and 0 for 1 s. The low four bits of a step and of the set
nanoseconds are ignored, so every jump is a whole number of cycles.

A step is split into seconds and nanoseconds by a restoring division of the
step in 16 ns units by 62,500,000, two quotient bits per cycle for 30
cycles. A negative step becomes minus the quotient minus one second plus
10^9 minus the remainder, so the nanosecond part always lies in [0, 1 s).
For example, a step of -2,300,000,016 ns becomes -3 s plus 699,999,984 ns.

A set is taken as "this is the time of the cycle after the request". One
cycle after the request we subtract the running time of that cycle from the
requested value and carry the difference as a step from then on. When it
lands, the time is exactly what it would have been had the set taken effect
in the cycle after the request and run normally since. A set whose
difference is negative while time is valid is refused, with the pulse two
cycles after the request. A refused step pulses one cycle after the request.

A jump lands in the cycle before its new time appears (2 + R cycles after a
set request, 32 + R after a step). It is applied at the edge that ends that
cycle, which also advances ``tod_epoch`` by one and, for a set, raises
``time_valid``. ``sts_busy`` is still high in the landing cycle, so a host
request there is refused and one in the next cycle is accepted.
``host_invalidate`` clears ``time_valid`` from the next cycle on. In the
landing cycle of a set it wins, so the set never raises ``time_valid``. One
cycle later it lets ``time_valid`` read 1 for exactly one cycle.

PPS
---

A second register keeps the time modulo the PPS period. It advances with the
same increment, and each jump carries its nanosecond part reduced modulo the
period, which ``sq_tod_jump`` computes by restoring reduction (one cycle per
bit, R cycles) before the jump lands.

``pps_tick`` is high in every cycle whose time has passed a multiple of
``PPS_PERIOD_NS`` since the previous cycle, that is when the interval
(previous time, current time] holds a multiple. In normal running this is the
first cycle at or after each multiple. A forward jump of a period or more
always fires it. A backward jump fires it only in the rare case that the
jump is shorter than the increment of its cycle and the net movement still
crosses a boundary.

A jump that lands in the cycle before or after a regular tick therefore
gives ticks in two consecutive cycles. For example, a host step of +64 us
in the test build whose new time first shows in the cycle after a tick
fires again in that cycle. Two ticks in a row happen only next to a
landing jump, and never three. The users of ``pps_tick`` all take the pair:
a commit pending at the first tick is copied there and one written in that
cycle is copied at the second, ``sq_esmc`` counts at most one of them, and
the PPS pulse restarts its count at the second.

``pps_out`` rises together with ``pps_tick`` and stays high for
``cfg_pps_width`` cycles (a width of zero gives no pulse). A tick during a
pulse restarts the count, so two ticks in a row give one pulse of
``cfg_pps_width`` + 1 cycles. ``cfg_pps_enable`` gates the output only, and
``pps_tick`` keeps running for the register commit. The enable and the width
are sampled at the edge that starts the ``pps_tick`` cycle and held for the
whole pulse, so a change acts from the next pulse (interface specification,
Timestamps and PPS).

External events
---------------

``ext_event_in`` goes through ``sq_sync_level``. A rising edge at the
synchronizer output is stamped with the time of the ``clk_ref`` edge that
first sampled the input high, which is the time of day two cycles before the
edge is seen. The stamps wait in a 4-entry ``sq_sync_fifo``. ``ext_pop``
removes the oldest one. An edge that finds the FIFO full is lost and sets
``ext_overflow``, which holds until ``ext_overflow_clear``. The FIFO judges
fullness before a pop. An edge in the cycle of ``ext_overflow_clear``, or of
``ext_pop`` on a full FIFO, resolves as the interface specification gives
under Registers.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``cfg_trim``
     - in
     - 32
     - rate trim, signed 2^-16 ns per cycle
   * - ``cfg_pps_enable``, ``cfg_pps_width``
     - in
     - 1, 32
     - PPS output gate and pulse width in cycles (register reset value
       ``PPS_PERIOD_NS``/32, half the period)
   * - ``main_engaged``, ``align_req``
     - in
     - 1 each
     - from the servo and the sequencer
   * - ``servo_step_valid``, ``servo_step_ns``
     - in
     - 1, 64
     - servo step
   * - ``coarse_set_valid``, ``coarse_set_sec``, ``coarse_set_ns``
     - in
     - 1, 48, 30
     - coarse set from the delay engine
   * - ``host_step_*``, ``host_set_*``, ``host_invalidate``
     - in
     - as above
     - register commands
   * - ``ext_event_in``
     - in
     - 1
     - asynchronous
   * - ``ext_pop``, ``ext_overflow_clear``
     - in
     - 1 each
     - pulses from the register block
   * - ``tod``, ``tod_epoch``, ``time_valid``
     - out
     - 94, 4, 1
     - time of the current cycle
   * - ``pps_tick``, ``pps_out``
     - out
     - 1 each
     - see PPS
   * - ``on_grid``, ``sts_busy``
     - out
     - 1 each
     - status
   * - ``servo_step_refused``, ``servo_step_dropped``, ``host_refused``
     - out
     - 1 each
     - pulses
   * - ``ext_valid``, ``ext_ts``, ``ext_overflow``
     - out
     - 1, 94, 1
     - oldest event stamp, sticky overflow

Reset
-----

``rst`` brings the time to zero, the epoch to zero, ``time_valid`` low, the
PPS counter and pulse to idle and the event FIFO to empty. A jump in
progress is abandoned. A request in the first cycle after reset is taken
normally.

Verification
------------

``dv/tests/tod`` runs the unit in the test build (64,000 ns) and with a 1 s
period against a cycle model that follows the rules above. The model works
on the true time in 2^-16 ns and finds PPS ticks by integer division, so it
shares nothing with the residue logic. Every output is compared in every
cycle. The bound checker asserts that the nanoseconds stay below 10^9, that
time never decreases while valid, that the grid holds while engaged, that the
epoch moves exactly when a jump lands, that ticks come in two consecutive
cycles only around a landing jump and never three in a row, and a bound on
``sts_busy``.
``tod_test_build`` runs every test below with the 64,000 ns period, and
``tod_product`` runs ``test_set_near_second``, ``test_steps_across_second``,
``test_random``, ``test_same_cycle_requests`` and ``test_host_refusals``
again with the 1 s period.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``test_steps_across_second``
     - forward and backward steps across a second, valid and not, refusals
   * - ``test_pps_edges``, ``test_set_near_second``
     - tick period and width, gating, sets landing just before a second
   * - ``test_pps_enable_whole_pulses``
     - the enable changed around ticks, in the tick cycle itself and in
       mid-pulse, and the width changed in mid-pulse, at a tick and one cycle
       before it. Every pulse is whole, from a tick and as wide as the width
       taken at that tick, none comes from a tick that saw the enable low,
       and the ticks are exactly one period apart
   * - ``test_jump_next_to_tick``
     - host and servo steps of one period that land one cycle after and one
       cycle before a tick. Each gives exactly two ticks in a row and one
       pulse of width + 1 cycles
   * - ``test_short_backward_step_pps``
     - a -16 ns step at +8 ns trim that still crosses a boundary
   * - ``test_trim_and_engaged``
     - trim ignored while engaged, saturation
   * - ``test_same_cycle_requests``
     - arbitration, drops and refusals while busy
   * - ``test_host_refusals``
     - the host refusals of the interface (backward while valid, set and
       step in one write, a request before the earlier one landed, one
       exactly when it lands) at their expected cycles
   * - ``test_grid_alignment``
     - alignment, then steps and sets while engaged
   * - ``test_ext_events``
     - stamps across a nanosecond rollover, four held, overflow
   * - ``test_random``
     - 120 random requests, trims and mode changes
   * - ``test_reset_midway``
     - reset during a step and an event, request in the first cycle after
