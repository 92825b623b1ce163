Servo
=====

``sq_servo`` closes three loops on ``clk_ref`` and drives the two oscillator
DACs over SPI.

.. list-table::
   :header-rows: 1

   * - loop
     - input
     - output
     - rate
   * - helper
     - tag of the helper reference channel against its setpoint
     - helper DAC code
     - every beat
   * - main
     - phase of the recovery port against base + ramped correction
     - main DAC code
     - every beat
   * - time
     - PTP offset of the recovery port
     - change of the correction, or a time-of-day step
     - every accepted offset (once per Sync)

All three use one PI engine, ``sq_servo_pi``, one update at a time. An update
takes 21 cycles and the loops together need at most three per beat, so the
engine is idle most of the time. Requests wait in one pending slot per loop,
served main first, then helper, then time. A loop whose previous update is
still pending or in the engine skips its next input, which cannot happen at
the beat rate.

Units and arithmetic
--------------------

Errors are in 2^-16 ns, so one 16 ns cycle is 2^20. A DDMTD tag or phase of
``L = DMTD_LOG2N`` bits is shifted left by ``20 - L`` into these units, and
the errors of the helper and main loops wrap to signed 20 bits. Gains are
signed Q8.24 (``0x01000000`` is 1.0). The DAC loops count their output in
codes and the time loop in 2^-16 ns.

For an error ``e``, gains ``kp`` and ``ki``, and integrator ``acc`` of the
loop, one update does the following:

1. ``P = trunc(e * kp / 2^s)`` and ``I = trunc(e * ki / 2^s)``, rounded
   toward zero and saturated to +/-(2^31 - 1). ``s`` is 8 for the DAC loops
   (16 fraction bits remain) and 24 for the time loop.
2. ``acc' = sat32(acc + I)``.
3. ``out' = floor((P + acc') / 2^f) + offset`` with ``f`` = 16 and
   ``offset`` = 32768 for the DAC loops, and ``f`` = 0 and ``offset`` = 0
   for the time loop.
4. When ``out'`` is above the high limit and ``I > 0``, or below the low limit
   and ``I < 0``, the integrator keeps ``acc`` (conditional integration).
   Otherwise it takes ``acc'``.
5. The output is recomputed with the chosen integrator and clamped to the
   limits, the low limit winning if the limits cross. The clamped flag is
   set when the clamp acted.

The limits are ``cfg_helper_dac_min/max`` and ``cfg_main_dac_min/max`` for
the DAC loops, and +/-``cfg_slew_limit`` for the time loop. The products come
from four 16 x 16 partial products on magnitudes, one per cycle, with the
sign applied afterwards. The integrators are 32-bit saturating registers.
The helper and main integrators are cleared only by reset. The time
integrator is cleared at each engagement and at each step.

Saturation
----------

The clamp and the conditional integration act on every update, but a DAC
loop that clamps for a few beats is not yet a fault. During acquisition and
on noise peaks a loop can clamp briefly while its reference is perfectly
good, and the sequencer would take that for a lost reference. We therefore
count the clamped updates of each DAC loop in a row. An unclamped update sets
the count back to zero, and the loop is saturated once the count reaches
``SAT_COUNT`` (16 by default, about one test-build Sync interval of beats).

``helper_sat`` and ``main_sat`` are high while their loop is saturated and
drop with its first unclamped update. ``evt_saturation`` pulses once when a
loop becomes saturated, with data bit 0 for the helper and bit 1 for the main
loop, and does not pulse again until the loop has had an unclamped update
and a new full run. The level and the event change in the cycle the update's
code is registered for the SPI master. The two loops are counted apart, so
helper updates never break a run of the main loop or the other way round.

For example, with the default of 16, fifteen clamped main updates followed by
one good update raise nothing. Sixteen in a row raise ``main_sat`` and one
event, and a seventeenth keeps the level without a second event.

A loop that stops updating keeps its count and its level. Holdover entry
clears the main count together with ``main_sat``, and a main update dropped
because its loop disengaged during the ramp is not counted. A ``SAT_COUNT``
below 1 acts as 1, so every clamped update then raises the level.

Sign convention
---------------

A higher code raises the oscillator frequency. A helper running fast makes
its reference tag grow, so the helper loop uses ``setpoint - tag`` as its
error and reports ``helper_err = tag - setpoint``. A fast ``clk_ref`` makes
the phase grow, so the main loop uses ``setpoint - phase`` and reports
``main_err = phase - setpoint``. A positive PTP offset (slave ahead) is
removed by lowering the setpoint, which delays the ``clk_ref`` edges, so
the time loop subtracts its output from the correction.

Helper loop
-----------

The helper reference is ``clk_rx[ref_port]`` (channel ``1 + ref_port``) when
``helper_ref_rx`` is high and ``holdover`` is low, and ``clk_ref`` (channel 0)
otherwise. Every tag of that channel is an update while ``helper_run`` is
high. After reset, when the reference channel changes and when
``helper_run`` rises, the next tag becomes the setpoint, so that update has
zero error and the helper DAC does not jump.

Main loop and engagement
------------------------

The main loop runs on ``phase[ref_port]`` while ``main_engaged`` is high.
``main_engaged`` is set by ``main_engage`` while ``main_run`` is high and
``holdover`` is low, and cleared when either condition goes away. The
setpoint is ``base`` plus the ramped correction described below, modulo one
cycle. ``main_engage`` and
``time_engage`` both do the following:

* clear the correction, the setpoint ramp and the time integrator
* mark the base for loading, so the next phase update loads the base with
  the measured phase, and that update has an error of exactly zero
* leave the helper and main integrators alone, so the code continues from
  ``32768 + acc / 2^16``.

Between the engagement and the base load the time loop takes no offsets.
Because the correction starts from zero at every engagement, the time loop
never pulls the phase back to where it was before a re-link or a failover.
``sts_setpoint`` shows ``base + correction`` as a 32-bit value, where the
correction is the time loop's own value and not the ramped one, so it
reads the point the setpoint is heading for.

Setpoint ramp
-------------

The time loop updates the correction once per Sync interval, while the main
loop runs once per beat, about 16 times as often in the test build. A
correction that went straight into the setpoint would appear as a phase
error step on the next beat and kick the main loop's proportional term. With
the test-build gains a step of 0.3 ns (4.8 detector LSB) would move the main
DAC by about 12,000 codes at once. We therefore feed the setpoint from an
applied copy of the correction (``sq_servo_ramp``) that moves a little on
every main update.

The ramp counts the main updates since the last time-loop output or
engagement, saturating at 65,535. When a new output lands in the
correction, that count becomes the number of beats left,
and each main update first moves the applied correction by
``trunc((correction - applied) / beats_left)`` and counts ``beats_left``
down. When one beat or none is left, the whole remainder is applied, so the
ramp always ends exactly on the correction. An output that arrives while a
ramp is still running simply restarts it with what is left plus the new
change. For example, an output of -19,661 (0.3 ns) after 16 beats gives
steps of -1,228 or -1,229 on 16 beats. Two outputs with no beat between
them land at once on the next beat, and an engagement clears the applied
correction together with the correction.

The division is a restoring divider of the 32-bit pending magnitude by the
16-bit beat count, one bit per cycle, so a main update spends 34 cycles in
the ramp before its error is formed. An update whose loop disengages
during those cycles is dropped. Only the low 20 bits of the applied
correction reach the setpoint, which still wraps modulo one cycle.

Time loop
---------

An offset is taken when ``off_valid`` is high, ``off_port`` equals
``ref_port``, ``off_epoch`` equals ``tod_epoch``, ``off_outlier`` is low,
``time_run`` and ``main_engaged`` are high, ``holdover`` is low and the base
is loaded. The offset is then handled in one of two ways.

A step is sent when ``k = round(offset / 16 ns)`` is not zero,
``step_allow`` is high, the offset is negative (slave behind) or
``time_valid`` is low, and ``|offset|`` is above the step limit. The step
limit is ``cfg_step_threshold`` ns, and while ``stage`` is TIME_ACQUIRE it is
the lower of that and 9 ns. The servo then sends ``servo_step_ns = -16 k`` and
clears the time integrator. The remainder of at most half a cycle is not put
on the setpoint. It shows up in the next offsets and is slewed by the PI path
like any small offset, because half a cycle in one Sync interval would need
far more frequency than the main DAC range holds. The loop takes no offset
until ``tod_epoch`` changes or ``servo_step_refused`` or ``servo_step_dropped``
pulses. For example, an offset of -1,000.3 ns gives a forward step of
1,008 ns, and the following offsets start near +7.7 ns.

The lower limit during time acquisition keeps the slew of a cold start below
about half a cycle. The coarse set rounds the time of day down to the edge
grid, so we start up to one cycle behind the master. At 12 ns behind we step
forward by 16 ns and slew 4 ns back, where the step threshold alone would
have us slew all 12 ns. The limit is 1 ns above half a cycle, so that noise
on an offset near half a cycle cannot step one way and then the other while
time is not valid. In LOCKED only ``cfg_step_threshold`` applies, and small
offsets are always slewed.

Every other offset goes through the PI engine, and its output, clamped to
+/-``cfg_slew_limit``, is subtracted from the correction and ramped into the
setpoint as described above. With ``step_allow`` low (after a change of
recovery port while time is valid) this applies to offsets of every size and
sign. A positive offset above ``cfg_step_threshold`` while ``time_valid`` is
high is slewed in the same way and pulses ``evt_backward_slew`` once, at the
first offset of such a run. The correction is a 32-bit register that wraps,
and only its low 20 bits reach the main loop, so the setpoint can be slewed
through any number of cycles. ``clk_ref`` then slips whole cycles against
the recovered clock while the time of day keeps counting every edge, and
time never runs backwards.

``cfg_slew_limit`` is cut to 2^19 - 1 (just under half a cycle) inside the
servo, because the main loop sees its error modulo one cycle. The limit is
also a frequency. Slewing at the limit needs ``slew_limit / sync_interval``
of extra VCXO frequency, and that must fit in the DAC range next to the
VCXO's own offset and the code noise. The reset value of the test build,
13,107 (0.2 ns per 65.5 us), needs 3.05 ppm.

Slew progress
-------------

A slew at the limit can take far longer than the time acquisition timeout.
The reset value of that timeout covers the 9 ns a cold start can leave, but
at 0.2 ns per Sync interval a holdover that ends 20 ns ahead needs 100
intervals, and a slew limit below its reset value stretches every slew. The
time loop therefore reports each update that shows the slew is working, and
the sequencer restarts its TIME_ACQUIRE timeout on it (see the fault
manager).

The loop keeps a mark, the offset magnitude of the last reported update,
saturated to 32 bits. The mark is set to 2^32 - 1 at every engagement and is
not touched by steps. A PI update pulses ``slew_progress`` and moves the mark
to its own magnitude when its output was clamped at the slew limit and its
magnitude is more than half the slew limit below the mark. The first clamped
update after an engagement therefore always pulses, and after it every pulse
lowers the mark by more than half the limit. An offset of magnitude ``O`` at
the first clamped update gives at most ``1 + 2 O / slew_limit`` pulses,
which is what bounds the time acquisition. While the slew runs normally the
offset shrinks by the full limit each interval, so a pulse comes about once
per Sync interval. For example, a remainder of 6.0 ns in the test build
pulses at about 6.0, 5.8, 5.6 ns and so on, and the last pulse comes near
0.67 ns, below which the proportional term no longer reaches the limit.

Unclamped updates never pulse. A loop that is clamped but whose offset does
not shrink, because the main loop cannot follow or the reference moves,
stops pulsing, and the sequencer times out as before.

Frequency memory and holdover
-----------------------------

While ``stage`` is LOCKED, every code of a main loop update also updates the frequency
memory, a 16.16 running average ``fm += (code - fm) / 2^FREQ_MEM_LOG2``
(arithmetic shift). Its first sample loads it directly. ``freq_mem_valid``
rises after 2^FREQ_MEM_LOG2 samples and stays high until reset.
``sts_freq_mem`` is the average rounded to a code.

When ``holdover`` rises with a valid memory, the main DAC is sent the memory
code (clamped to its range) and the main clamp count and ``main_sat`` are
cleared. In holdover the main
loop and the time loop take no input and the helper moves to ``clk_ref``,
with a setpoint reload. On exit the sequencer engages again, and the main
loop starts from its kept integrator.

SPI DACs
--------

The codes are kept in ``sq_servo_codes``, which also counts the saturation
runs, holds the frequency memory (``sq_servo_freq_mem``) and has one
``sq_spi_dac`` for each DAC. A new code is sent after every
update of its loop, after reset (``32768`` clamped to the DAC range) and at
holdover entry. A code that arrives during a frame is sent right after it,
the latest one winning.

A DAC takes whatever it has clocked in when ``cs_n`` rises, so we never cut a
frame on a domain reset. ``rst`` drops the waiting code and keeps a new frame
from starting, but a frame already under way runs on to ``cs_n`` rising at
cycle 98. The reset code goes out once ``rst`` has ended and the DAC is free.
For example, a reset two cycles long that comes after bit 3 leaves the frame
whole, and the centre code follows it, starting about 101 cycles after the
first frame began. Only ``por`` (the power-on reset, synchronized to
``clk_ref`` at the top level) returns the shifter to idle at once, with
``cs_n`` high and ``sclk`` low from the next cycle.

.. list-table::
   :header-rows: 1

   * - cycle after ``cs_n`` falls
     - event
   * - 0
     - ``cs_n`` low, ``sclk`` low, ``mosi`` low
   * - 4b + 2
     - ``mosi`` takes bit ``23 - b`` (b = 0 to 23), one cycle after the
       falling edge of ``sclk``
   * - 4b + 3
     - ``sclk`` rises and the DAC samples the bit
   * - 4b + 5
     - ``sclk`` falls
   * - 98
     - ``cs_n`` rises, the DAC takes the code
   * - 101
     - earliest ``cs_n`` fall of the next frame

A helper update reaches the DAC output 21 cycles in the PI engine, about
six cycles of hand-over and 98 cycles of frame after its tag. A main update
spends another 34 cycles in the ramp, about 160 cycles in all, which is
still well within one test-build beat of 257 cycles.

Loop gains
----------

We size the gains from the plant of the interface specification. One code
is 0.305 ppb, and over one test-build beat (257 cycles, 4.112 us) it moves the
``clk_ref`` phase by 1.25 fs, which is 0.082 units of 2^-16 ns. The helper
tag moves by the helper's fractional frequency times the beat period as
well, so the helper loop sees the same plant in the same units and takes the
main loop's gains. One detector LSB is 4,096 units in the test build, and 20
to 50 ps RMS of link noise makes the tags wander by 0.5 to 0.7 LSB RMS with
peaks of +/-2 LSB.

The proportional gain therefore sets the code noise. With ``KP`` = 0.625
one LSB is 2,560 codes (0.78 ppm), so the noise peaks stay near +/-5,000
codes, against the 18,000 codes left between the code of a VCXO 2 ppm off
and the edge of the range 0x2000 to 0xE000. The loop gain per beat is then
0.051, and ``KI`` = 1/128 gives a damping close to 1 and a natural frequency
of 0.025 per beat. A 2 ppm pull-in then stays below 3 LSB of phase error,
so the main lock detector (16 updates below 4 LSB in the reset
configuration) fires about 16 beats after engagement, well inside the
128-beat main timeout. For comparison, a ``KP`` of 4.0 gives 16,384 codes
(5 ppm) per LSB, so a single LSB of noise moves the DAC by a third of its
range.

The time loop works in incremental form, so its proportional term already
integrates the offset, and ``KP`` = 0.3 removes 30 % of the remaining offset
per Sync interval. We reset ``KI`` to zero. A nonzero ``KI`` adds a slow mode
near ``1 - KI / KP`` per interval, which in the simulation left an offset
tail that took tens of intervals to decay after acquisition. A higher ``KP``
gave a worse RMS error, because it rings against the lag of the ramp and the
main loop.

.. list-table::
   :header-rows: 1

   * - parameter
     - test build (N = 2^8)
     - product (N = 2^14)
   * - ``HELPER_KP_RESET``, ``MAIN_KP_RESET``
     - ``0x00A00000`` (0.625)
     - ``0x00100000`` (0.0625)
   * - ``HELPER_KI_RESET``, ``MAIN_KI_RESET``
     - ``0x00020000`` (1/128)
     - ``0x00010625`` (0.004)
   * - ``TIME_KP_RESET``
     - ``0x004CCCCD`` (0.3)
     - ``0x004CCCCD`` (0.3)
   * - ``TIME_KI_RESET``
     - 0
     - 0
   * - ``SLEW_LIMIT_RESET``
     - 13,107 (0.2 ns per update)
     - 524,287 (8 ns per update)
   * - ``FREQ_MEM_LOG2``
     - 6
     - 12
   * - ``DEGLITCH_THR_RESET`` (DDMTD)
     - 16
     - 512

The values were checked with ``dv/model/sqmodel/loop.py``, a closed-loop
simulation of the three loops with the bit-exact model. Both oscillators are
modelled with their own offsets (VCXO +/-2 ppm, helper -/+1.5 ppm) and move
with every DAC code after the SPI latency. In the test build every helper
sample near a beat edge is drawn with its own white phase noise on the
recovered clock edge and passed through the deglitcher's tag rule. The
product tags are the edge position plus Gaussian noise, because the
512-sample window is too slow to sample in Python. The DAC range is 0x2000
to 0xE000. The sequencer is modelled with its reset thresholds and
timeouts, so the helper, main and time loops engage in its order, and it
falls back on the saturation levels in LOCKED. The results below count
every clamped update, saturated or not. The
offsets carry the noise of two detector measurements. A run starts from a
time error of -545.7 ns (stepped), +6.3 ns or -7.1 ns (slewed), measures 64
Sync intervals after LOCKED, drops the link into holdover for 8 intervals
and re-links with the recovered clock moved by 4 ns (five bit times).

.. list-table::
   :header-rows: 1

   * - result
     - test build, 20 to 50 ps, 18 runs
     - product, 20 ps, 4 runs
   * - first LOCKED, Sync intervals from link-up
     - 11 to 44, each in one pass
     - 10 to 17, each in one pass
   * - stage timeouts
     - none
     - none
   * - PPS error mean over 64 intervals
     - -32 to +15 ps
     - -13 to +15 ps
   * - PPS error RMS over 64 intervals
     - 27 to 58 ps
     - 35 to 48 ps
   * - main codes after LOCKED
     - 18,136 to 48,846
     - within +/-450 of the VCXO's own code
   * - helper codes after LOCKED
     - 22,560 to 42,944
     - within +/-440 of the helper's own code
   * - clamped updates and lock losses while LOCKED
     - none
     - none
   * - LOCKED again after the re-link
     - 5 intervals
     - 5 to 6 intervals
   * - inside +/-150 ps for 8 intervals after the re-link
     - 1 to 7 intervals
     - 7 to 8 intervals

In the test build every code after LOCKED stayed at least 8,498 codes
(2.6 ppm) from either clamp. The slew limit is set by acquisition, where the
main DAC carries the VCXO offset, the slew frequency and the noise at once.
In eight runs with 20 and 50 ps the main code stayed between 10,275 and
57,162 while slewing at 0.2 ns per interval, so no clamp was reached, but
with 50 ps of noise it came within 200 codes of 0xE000. At 0.3 ns per
interval both clamps were reached.

Every run of the test build locked in its first pass. The runs that start
6.3 ns ahead or 7.1 ns behind slew for about 30 Sync intervals at 0.2 ns per
interval, inside the reset time timeout of 62 intervals. The same runs with
the time timeout at 16 intervals also locked in one pass, carried by the
slew progress pulses. With a 16-interval timeout and no progress rule they
needed up to two retries of the whole acquisition.

In the product the main loop engages while the VCXO is still 2 ppm off, and
the phase it gathers while it pulls in (about 42 ns over the first Sync
interval of 1 s) stays in the offset, because the engagement is bumpless.
With the VCXO 2 ppm fast, the run that starts 6.3 ns ahead therefore sees
its first offsets near 48 ns ahead, which is below the step threshold and
may not be stepped back. They are slewed at 8 ns per update for three
updates and then decay by 30 % per update, and LOCKED comes 17 intervals
after link-up. Without the progress rule that run times out once and locks
in its second pass, 20 intervals after link-up. With the VCXO 2 ppm slow the
same pull-in leaves us behind, the offset is stepped, and the run locks
after 10 intervals.

These are simulation results of the loops alone and not a measurement of the
block. The block's own lock and re-lock figures with these gains come from
the top-level tests and are given in the verification (Results). Run
``python3 dv/model/sqmodel/loop.py`` for the test build (about
30 s) and ``python3 dv/model/sqmodel/loop.py --product --sigma 20
--seeds 2`` for the product (several minutes). The script exits with an
error when a run misses the accuracy, range or re-lock targets.

Ports
-----

Parameters are ``NUM_PORTS`` (1 or 2), ``DMTD_LOG2N``, ``FREQ_MEM_LOG2``
(default 6) and ``SAT_COUNT`` (default 16). Everything runs on ``clk``
(``clk_ref``) with the synchronous reset ``rst``, and ``por``, the power-on
reset synchronized to ``clk``, goes to the SPI masters alone. ``ref_port`` and
``off_port`` are one bit and are ignored when ``NUM_PORTS`` is 1.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``tag_valid``, ``tag``
     - in
     - NUM_PORTS + 1, (NUM_PORTS + 1) x L
     - DDMTD tags
   * - ``phase_valid``, ``phase``
     - in
     - NUM_PORTS, NUM_PORTS x L
     - DDMTD port phases
   * - ``stage``
     - in
     - 3
     - sequencer stage, the frequency memory runs in LOCKED and the lower
       step limit applies in TIME_ACQUIRE
   * - ``helper_ref_rx``, ``ref_port``
     - in
     - 1, 1
     - helper reference and recovery port
   * - ``helper_run``, ``main_run``, ``time_run``
     - in
     - 1 each
     - loops closed
   * - ``main_engage``, ``time_engage``
     - in
     - 1 each
     - pulses, engagement as described above
   * - ``holdover``, ``step_allow``
     - in
     - 1 each
     - holdover mode, steps permitted
   * - ``off_valid``, ``off_port``, ``off_value``, ``off_outlier``, ``off_epoch``
     - in
     - 1, 1, 64, 1, 4
     - offsets from the delay engine
   * - ``tod_epoch``, ``time_valid``
     - in
     - 4, 1
     - from the time of day
   * - ``servo_step_valid``, ``servo_step_ns``
     - out
     - 1, 64
     - step request, signed multiple of 16 ns
   * - ``servo_step_refused``, ``servo_step_dropped``
     - in
     - 1 each
     - pulses from the time of day, end the wait for a step
   * - ``helper_err_valid``, ``helper_err``
     - out
     - 1, 32
     - pulse and signed error per helper update, 2^-16 ns
   * - ``main_err_valid``, ``main_err``
     - out
     - 1, 32
     - pulse and signed error per main update, 2^-16 ns
   * - ``helper_sat``, ``main_sat``
     - out
     - 1 each
     - the loop's last ``SAT_COUNT`` updates were all clamped
   * - ``freq_mem_valid``, ``main_engaged``
     - out
     - 1 each
     - levels as described above
   * - ``evt_saturation``, ``evt_saturation_data``
     - out
     - 1, 32
     - pulse when a DAC loop becomes saturated, data bit 0 helper, bit 1 main
   * - ``evt_backward_slew``
     - out
     - 1
     - pulse, a backward offset above the threshold is being slewed
   * - ``slew_progress``
     - out
     - 1
     - pulse, a time update clamped at the slew limit lowered the mark by
       more than half the limit
   * - ``main_dac_sclk``, ``main_dac_mosi``, ``main_dac_cs_n``
     - out
     - 1 each
     - SPI to the main VCXO DAC
   * - ``helper_dac_sclk``, ``helper_dac_mosi``, ``helper_dac_cs_n``
     - out
     - 1 each
     - SPI to the helper DAC

.. list-table::
   :header-rows: 1

   * - register port
     - width
     - reset value
     - meaning
   * - ``cfg_helper_kp``, ``cfg_helper_ki``
     - 32
     - see gains
     - helper gains, Q8.24 codes per 2^-16 ns
   * - ``cfg_main_kp``, ``cfg_main_ki``
     - 32
     - see gains
     - main gains, Q8.24 codes per 2^-16 ns
   * - ``cfg_time_kp``, ``cfg_time_ki``
     - 32
     - see gains
     - time gains, Q8.24
   * - ``cfg_helper_dac_min``, ``cfg_helper_dac_max``
     - 16 each
     - 0, 65535
     - helper code range
   * - ``cfg_main_dac_min``, ``cfg_main_dac_max``
     - 16 each
     - 0, 65535
     - main code range
   * - ``cfg_slew_limit``
     - 32
     - see gains
     - largest correction change per time update, 2^-16 ns
   * - ``cfg_step_threshold``
     - 32
     - 64
     - offsets above this many ns are stepped where allowed
   * - ``sts_helper_dac``, ``sts_main_dac``
     - 16 each
     - 32768
     - last code sent
   * - ``sts_freq_mem``
     - 16
     - 0
     - frequency memory rounded to a code
   * - ``sts_setpoint``
     - 32
     - 0
     - base + correction, 2^-16 ns

After reset the integrators, the clamp counts, the correction and the
frequency memory are zero, no loop is engaged, the helper reloads its setpoint on its first tag,
and both DACs are sent the centre code clamped to their ranges, each after
the frame it may still be sending.

Verification
------------

``dv/tests/servo`` drives ``sq_servo`` (two ports, N = 2^8) directly and
checks every loop update against ``sqmodel/servo.py``, a bit-exact model of
the rules above. A DAC model decodes both SPI outputs every cycle and checks
the frame rules of the interface, and the codes against the range in force.
Every model-checked update also compares ``helper_sat``, ``main_sat`` and
the saturation events with the model. ``sq_servo_checker``,
``sq_servo_codes_checker``, ``sq_servo_pi_checker``,
``sq_servo_ramp_checker`` and ``sq_servo_spi_checker`` are bound in every
run. ``sq_servo_spi_checker`` is switched off only by ``por``, so its frame
rules (24 rising ``sclk`` edges, the setup and hold around ``cs_n``, at most
104 cycles) also hold through any ``rst``, and ``sq_servo_codes_checker``
keeps its own count of clamped responses
to check both levels and events.
Every model-checked offset also compares ``slew_progress``, and
``sq_servo_time_checker`` asserts that each pulse follows a clamped update
and lowers the mark by more than half the limit. ``servo_unit`` builds the
default ``SAT_COUNT`` of 16 and runs every test of the first table.
``servo_sat_single`` builds ``SAT_COUNT`` = 1 and runs
``saturation_sustained`` alone.

``servo_loop`` closes the loops. It builds ``sq_servo`` and ``sq_fault_mgr``
wired as in the top level (one port) and runs them on a plant in Python that
advances once per beat. The VCXO (+2 ppm) and the helper (-1.5 ppm) follow
the codes the servo sends, the tags and the phase come from the edge
positions with 35 ps RMS of noise on the recovered clock, and an offset with
the noise of two measurements arrives once per Sync interval of 16 beats.
A requested step lands on the time error and advances the epoch, and offsets
resume two intervals later. The registers hold the test-build reset values,
with ``cfg_step_threshold`` at 64 ns and the DAC range 0x2000 to 0xE000,
except that the time timeout is kept at 16 Sync intervals, so every slew
longer than that relies on the progress restart. ``python3 dv/run_tests.py -k
servo_`` runs the four servo entries, ``servo_unit``, ``servo_sat_single``,
``servo_loop`` and ``servo_loop_faults``.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - result
   * - ``reset_codes``
     - centre code, clamped to the range, sent right after reset
     - pass
   * - ``helper_clamps_and_windup``
     - a ramp that drives the helper into a narrow range, then noise
     - pass
   * - ``saturation_sustained``
     - runs of ``SAT_COUNT`` - 1 clamped updates broken by a good one raise
       nothing, a full run raises the level and one event per loop with the
       other loop's updates in between, the level drops at the first good
       update, and holdover entry clears the main count
     - pass in both builds
   * - ``pi_random``
     - random gains of both signs, ranges and errors, then saturating gains
     - pass
   * - ``bumpless_engage``
     - zero first error and kept integrator on re-engagement and failover
     - pass
   * - ``relink_no_drag_back``
     - review case DR-1, a 4 ns re-link keeps the setpoint on the new phase
     - pass
   * - ``backward_offset_slewed``
     - review case DR-2, 20 ns ahead slewed through more than one cycle, no
       step, one event
     - pass
   * - ``steps_and_epochs``
     - whole-cycle steps both ways with the setpoint untouched, old epoch,
       other port, outlier, refusal, an offset above the threshold that
       rounds to no cycle and is slewed
     - pass
   * - ``failover_no_step``
     - ``step_allow`` low slews both signs, slew limit cut below half a cycle
     - pass
   * - ``holdover_entry_exit``
     - frequency memory, holdover code, helper on ``clk_ref``, frozen time
       loop, bumpless exit
     - pass
   * - ``spi_against_beat``
     - 20 beats of 257 cycles, one frame per DAC per beat with the model's
       code, each done before the next beat
     - pass
   * - ``reset_mid_traffic``
     - reset during updates and a tag in the first cycle after it
     - pass
   * - ``reset_mid_frame``
     - resets of one and two cycles at every cycle from one reset to past the
       end of the frame it starts, and a second reset while the first reset
       code waits. Every frame stays whole on both DACs, a frame already
       started keeps its code, a waiting code is dropped and the last reset
       code follows. A power-on reset ends the frame at once
     - pass
   * - ``setpoint_ramp``
     - a 0.3 ns output spread over 16 beats, an output in mid-ramp, two
       outputs with no beat between, engagement in mid-ramp
     - pass
   * - ``locked_on_plant``
     - the test-build reset gains of ``rtl/sq_ptp_test.f`` on a VCXO
       2 ppm off with 50 ps RMS noise and the range 0x2000 to 0xE000, no
       clamp and codes inside 0x3000 to 0xD000 over 16 locked intervals
     - pass
   * - ``acquire_step_limit``
     - in TIME_ACQUIRE 12 ns behind steps 16 ns, 9 ns is slewed and one unit
       more is stepped, ahead with time valid is slewed without an event,
       ahead with time not valid steps back, ``step_allow`` low slews 40 ns,
       and in LOCKED only the threshold counts
     - pass
   * - ``slew_progress_pulses``
     - the first clamped update pulses, the same offset and one exactly half
       the limit lower do not, one unit lower does, the other sign, an
       unclamped update and a step do not, and an engagement resets the mark
     - pass

.. list-table::
   :header-rows: 1

   * - ``servo_loop`` test
     - what it checks
     - result
   * - ``cold_start_one_pass``
     - cold starts 0, 4, 8, 12 and 15 ns behind with time valid (as the
       coarse set leaves them), 545.7 ns behind, and 9.5 and 300.2 ns ahead
       with time not valid, each from reset with its own recovered clock
       phase. Each must pass HELPER_ACQUIRE, MAIN_ACQUIRE and TIME_ACQUIRE
       once, log no stage timeout or lock loss, reach LOCKED within the
       acquisition bound with the slewing cycles credited, step only whole
       cycles forward while time is valid and leave at most 9.5 ns, and
       stay LOCKED with a mean error below 150 ps for 8 intervals
     - pass, LOCKED 5.8 to 39.8 Sync intervals after link-up (8 ns behind
       is the slowest, 37.8 intervals in TIME_ACQUIRE)
   * - ``holdover_ahead_one_pass``
     - after a first lock and 4 intervals of holdover the time error is
       moved 20 ns ahead and the link returns. The offset must be slewed
       with no step, and LOCKED reached in one pass with no stage timeout
       and within the credited bound
     - pass, LOCKED 101.9 Sync intervals after the re-link with 94 progress
       pulses

.. list-table::
   :header-rows: 1

   * - ``servo_loop_faults`` test
     - what it checks
     - result
   * - ``holdover_trim_engages_on_grid``
     - after a first lock, three holdovers with a rate trim of 100, 2,721
       and 5,000 per cycle set while the link is down. A model of the time
       of day's fraction, driven by ``align_req`` and ``main_engaged``, must
       be on the 16 ns grid in every cycle in which the main loop is engaged,
       up to 8 Sync intervals into LOCKED
     - pass
   * - ``phase_jump_leaves_locked``
     - at the reset ``PHASE_JUMP_THR``, a 10 ns growth of the link path
       (-6 ns at the main loop) leaves LOCKED within 8 beats, and the first
       lock-lost record after it carries cause bit 3
     - pass
   * - ``reset_in_dac_frame``
     - one-cycle resets swept over 160 cycles of main DAC traffic, at least
       one of them with ``sclk`` high inside a frame, and the bound checkers
       silent
     - pass

``servo_loop_faults`` runs on the ``servo_loop`` build with its own seed.
``holdover_trim_engages_on_grid`` fails when ``align_req`` drops in the cycle
of the ``main_engage`` pulse, ``phase_jump_leaves_locked`` fails at a reset
threshold of 0x80000, and ``reset_in_dac_frame`` fails when a reset ends a
frame early.

Both ``servo_loop`` tests fail when the sequencer ignores
``slew_progress``. The cold start 4 ns behind then times out once in
TIME_ACQUIRE and locks in its second pass, and the holdover 20 ns ahead
times out again and again.

``reset_mid_frame`` fails when ``rst`` also resets the shifter, because the
first frame it meets is cut after 0 bits.

``setpoint_ramp`` fails on the servo without the ramp (the first main error
after the output is the whole 19,661 units), and ``locked_on_plant`` fails
with DAC loop gains of ``KP`` 4.0 and ``KI`` 0.25 (both clamps reached, 49
clamped updates).
``saturation_sustained`` fails against the single-update rule (an event after
the first clamped helper update) and against each of these one-line faults,
with and without the checkers bound: a count that is not cleared by a good
update, a main event on every clamped update while saturated, and a main
count kept across holdover entry.
