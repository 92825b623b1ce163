DDMTD phase detector
====================

``sq_dmtd`` measures where each recovered clock edge sits against the
``clk_ref`` edge, to 16 ns / N. It samples every clock with the helper clock
``clk_dmtd``, which runs at 62.5 MHz x N/(N+1). Each sampled clock then shows
a slow square wave, the beat note, whose period is exactly N helper cycles
(N + 1 reference cycles) while the helper sits at its nominal frequency. We
tag the rising edge of each beat note with a free-running helper counter
modulo N. Because all channels share the counter, the difference of two tags
is the delay between the two clocks in units of 16 ns / N. With N = 2^8 one
unit is 62.5 ps, and with N = 2^14 it is about 0.98 ps.

Channel 0 samples ``clk_ref`` and channel ``1 + p`` samples ``clk_rx[p]``.
The phase of port ``p`` is

``phase[p] = (tag[1 + p] - latest tag[0]) mod N``

which is the delay of the ``clk_rx[p]`` rising edge after the ``clk_ref``
rising edge. For example, a recovered clock 4 ns behind ``clk_ref`` in the
test build gives a phase of 64.

Operation
---------

Each channel passes through ``sq_clk_sampler`` (two flops on ``clk_dmtd``)
and its own deglitcher, ``sq_dmtd_deglitcher``. Near a beat edge the sampled
clock is close to the sampling edge, so jitter makes the samples toggle more
than once before they settle. We call this bounce. The deglitcher works with
``limit = max(cfg_deglitch_thr, 2)`` and follows the beat note as follows:

1. A level is accepted once ``limit`` samples in a row have shown it. After
   reset the deglitcher first waits for an accepted low level.
2. The first sample that differs from the accepted level starts a
   transition. The transition settles when the new level has held for
   ``limit`` samples, and falls back when the old level has held for
   ``limit`` samples. Either way the level that held is accepted.
3. At the first high sample of a rising transition it takes the counter
   value, and it adds one for every low sample among the first ``limit``
   samples of the transition. This is the tag.
4. When a rising transition settles, the tag is emitted together with the
   glitch flag described below.

The tag is the edge position of a clean step with the same number of high
samples in the first ``limit`` samples, so jitter that is symmetric about the
edge does not bias it. For a clean edge the tag is emitted ``limit - 1``
samples after the first high sample.

A tag and its glitch flag go to ``clk_ref`` through ``sq_sync_handshake``,
one word per channel per beat. On the ref side the tag is registered and
``tag_valid`` pulses. The port phase is computed one cycle later from that
tag and the ``clk_ref`` tag held at that moment, which may be one that
arrived in the same cycle. ``cfg_deglitch_thr`` is offered to the dmtd
domain through a second handshake continuously, so a change takes effect a
few cycles after it is written. A dmtd reset also reloads it without help,
and the deglitchers stay idle until the first value has arrived.

Latency and rates
-----------------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - beat period
     - N helper cycles, N + 1 reference cycles (257 in the test build)
   * - beat edge to ``tag_valid``
     - the settling of the rising transition (``limit`` helper cycles for a
       clean edge), plus about nine cycles of sampling, deglitcher and
       crossing
   * - glitch to ``evt_glitch``
     - with the next tag, at most one beat period after the sample that
       showed it, plus the settling of that tag and the crossing
   * - ``tag_valid`` of a port channel to ``phase_valid``
     - one ``clk_ref`` cycle
   * - no tag to ``lost``
     - 2(N + 1) ``clk_ref`` cycles after the last tag
   * - dmtd reset to ``lost``
     - at most four ``clk_ref`` cycles, five when the synchronizer misses
       the raw reset

Values of ``cfg_deglitch_thr`` below 2 act as 2. The section on glitch
flags below explains how to choose the threshold.

Sampler timing
--------------

Each sampler flop takes its clock as data. The path of that clock from its
port to the flop (its leg) and the ``clk_dmtd`` latency at the flop enter
the tag one for one, so a phase carries the difference of the port leg and
the ``clk_ref`` leg, less the ``clk_dmtd`` skew between the two flops. The
constraints bound every leg to 1.5 ns against the ``clk_dmtd`` latency at
its flop, and sign-off fails a layout in which, at either corner, a port
leg differs from the ``clk_ref`` leg by more than 0.4 ns or the ``clk_dmtd``
latency of the sampler flops spreads by more than 0.1 ns. The static error
of a phase is therefore at most 0.5 ns at each corner, and it can move by up
to 1 ns between the corners. Nothing calibrates it out. For example, in a
unit layout the ``clk_ref`` leg runs through two buffers of the clock tree
while the recovered clocks go straight to their flops, and the legs differ
by 0.206 ns at the slow corner, with 0.015 ns of ``clk_dmtd`` skew
(``syn/pnr.sh dmtd`` under ``make pnr``, on revision 0cd3369).

Loss and reset
--------------

``lost`` of a channel rises when no tag has arrived for two beat periods,
and at once while the dmtd domain is seen in reset. It falls only with the
next tag of that channel. It is also high from a ref reset until the first
tag, so no event is raised at start-up. ``evt_channel_lost`` pulses on each
rising edge of ``lost``.

A dmtd reset of one cycle is legal, and it is sampled by a single
``clk_ref`` edge. If that edge falls in the setup and hold window of the
first synchronizer flop, the flop can resolve to 0 and the raw reset is
never seen. The dmtd side therefore also drives a held copy of the reset,
which stays high for four helper cycles after the reset ends. Both bits
pass through one ``sq_sync_level`` and the ref side takes their OR. The raw
bit gives the short latency, and the held bit is sampled by at least four
``clk_ref`` edges, so at most its first and last sample can be lost. For
example, a one-cycle reset that the raw bit misses still marks every
channel lost five cycles after it, one cycle later than a clean sample.

A reset of the dmtd domain alone restarts the counter, so tags after it have
a different origin. All channels see the same new origin, so phases do not
change, but a tag that was already in the crossing could pair with a new
one. We therefore drop tags on the ref side while the dmtd reset is seen and
for eight cycles after it ends. A reset of the ref domain alone clears the
ref-side outputs, and the dmtd side keeps running. ``phase_valid`` only
fires while neither channel 0 nor the port channel is lost, and
``phase_ok`` is the level version of that, which drops with either channel
and comes back with the next port phase.

Glitch flags
------------

Bounce is normal. With white phase noise on ``clk_rx`` the bounce of an
edge spans a few times the RMS jitter, counted in units of 16 ns / N. In the
product that is many samples even for a clean link. A glitch must therefore
be something that bounce cannot produce. We use this rule:

  An old-level sample that appears ``limit`` or more samples after the start
  of a transition is a glitch.

In other words every transition, rising or falling, must be complete within
the ``limit`` samples that the tag already uses. A transition that falls back
always breaks the rule, because its old level holds for ``limit`` samples.
The glitch is held and reported with the next tag, and then cleared. The
flag of a tag therefore covers everything the beat note did since the
previous tag.

Some examples in the test build with ``cfg_deglitch_thr`` at 16:

* Bounce from five samples before a beat edge to three samples after it is
  not a glitch.
* A runt pulse sampled 20 samples before a rising edge starts a transition
  that falls back. It is flagged with the tag of that edge.
* A runt in the middle of the low half, or a dip in the middle of the high
  half, is flagged with the next tag.
* Jitter far beyond the threshold (1.5 ns RMS for 400 cycles) spreads the
  bounce over about 70 samples each side and is flagged.
* A phase step away from the edges only moves the next edge and is not a
  glitch. The measured phase follows the step, and the fault manager's phase
  jump check is the detector for it. A step that lands inside a transition
  makes it fall back or settle late and is flagged. A recovered clock that
  stops and restarts at another phase can be flagged for the same reason.

We chose this rule because it does not depend on the beat period. The
helper runs off frequency until its loop has locked, and the recovered
clock free-runs while the link is down, so a check of the beat period
against N would fire in normal operation. The rule depends only on how the
jitter compares with the threshold. A false glitch needs the two jitter
tails of one edge to reach ``limit`` samples apart. A Monte Carlo run of
the deglitcher model over 20,000 beats of Gaussian edge jitter gave no false
glitch with the threshold at eight times the RMS jitter in LSB, and one with
the threshold at six times. We therefore recommend at least eight times the
RMS jitter in LSB. That is 16 in the test build (up to about 125 ps RMS) and
512 in the product (``DEGLITCH_THR_RESET``, up to about 60 ps RMS). The threshold must also stay well below N/2,
because a transition needs ``limit`` samples of its new level within the
half period.

A glitch is reported with the next tag, so it reaches ``evt_glitch`` at most
one beat period after the sample that showed it, plus the settling of that
tag's own rising edge and the crossing. In the test build that is about
300 helper cycles, far inside two Sync intervals. Lowering the threshold
while a transition is open can flag that beat, because the transition may
already be older than the new limit.

Ports
-----

Parameters are ``NUM_CH`` (``1 + NUM_PORTS``) and ``DMTD_LOG2N`` (14 in the
product, 8 in the test build). ``L`` below is ``DMTD_LOG2N``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - clock
     - description
   * - ``ref_clk``, ``ref_rst``
     - in
     - 1
     -
     - reference clock and its reset
   * - ``dmtd_clk``, ``dmtd_rst``
     - in
     - 1
     -
     - helper clock and its reset
   * - ``ref_por``, ``dmtd_por``
     - in
     - 1
     - own domain
     - power-on reset of each domain, for the threshold and tag crossings
   * - ``rx_clk``
     - in
     - NUM_CH - 1
     - sampled
     - recovered clocks, sampled as data
   * - ``cfg_deglitch_thr``
     - in
     - 16
     - ref
     - deglitcher threshold in helper cycles
   * - ``tag_valid``
     - out
     - NUM_CH
     - ref
     - one pulse per channel per beat
   * - ``tag``
     - out
     - NUM_CH x L
     - ref
     - latest tag of each channel
   * - ``glitch``
     - out
     - NUM_CH
     - ref
     - glitch flag of the latest tag, valid with ``tag_valid``
   * - ``lost``
     - out
     - NUM_CH
     - ref
     - level, no tag for two beat periods or dmtd domain in reset
   * - ``phase_valid``
     - out
     - NUM_CH - 1
     - ref
     - pulse, new phase of the port
   * - ``phase``
     - out
     - (NUM_CH - 1) x L
     - ref
     - delay of the ``clk_rx`` edge after the ``clk_ref`` edge, 16 ns / N
   * - ``phase_ok``
     - out
     - NUM_CH - 1
     - ref
     - level, the port phase is current
   * - ``evt_glitch``
     - out
     - NUM_CH
     - ref
     - pulse, a tag with its glitch flag set
   * - ``evt_channel_lost``
     - out
     - NUM_CH
     - ref
     - pulse, ``lost`` rose

Verification
------------

``dv/tests/dmtd`` has two builds. ``dmtd_unit`` is the test build size
(N = 2^8) and drives the clocks from cocotb with 1 fs precision (helper
period 16.0625 ns exactly). ``dmtd_product`` is the product size
(N = 2^14). Its testbench, ``sq_dmtd_noise_tb``, makes the clocks itself
because the product beat is 16,385 cycles long, and drives the detector
through ``sq_dmtd_tb`` like the unit build. The helper edges follow the
fractional period rounded down to even femtoseconds, and each recovered
clock edge carries white noise from an integer generator (an Irwin-Hall sum
of twelve uniforms) on odd femtoseconds. The test repeats the generator in
Python, so it knows every edge exactly, and it inserts runts by inverting a
recovered clock for 350 ps around a helper sample.

Both builds predict every tag and glitch flag from the edge times with
``sqmodel/dmtd.py``, which samples the clocks at each helper edge and applies
the rules above. The only constant taken from the design is the counter
origin, read from the first ``clk_ref`` tag of a check. Every tag of every
channel must then match, and no tag may be missing. Edges are kept off the
helper edges so that the simulator never has to order two events in the
same time step. ``sq_dmtd_checker`` and ``sq_dmtd_deglitcher_checker`` are
bound in every run. Run both with ``python3 dv/run_tests.py -k dmtd_``.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - result
   * - ``tag_period``
     - tags every 256 to 258 cycles, 257 on average, steady values, no glitch
     - pass
   * - ``phase_sweep``
     - 16 delays per port over the whole cycle, including 0, 20 ps, one LSB
       each side and 30 ps and 1 ps before the wrap, model exact and within
       one LSB of the true delay
     - pass
   * - ``jitter_deglitch``
     - 45 ps RMS edge jitter with a threshold of 24, model exact, no glitch,
       mean phase within one LSB
     - pass
   * - ``clean_jitter``
     - 100 ps and 130 ps RMS on the two ports with a threshold of 16, 58
       beats each, model exact, no glitch, mean phase within one LSB
     - pass
   * - ``glitch_flag``
     - on a 45 ps RMS clock, a runt five samples ahead of the edge is not
       flagged. A runt 20 samples ahead, a runt in the low half and a dip in
       the high half are each flagged once within one beat. A 400-cycle burst
       of 1.5 ns RMS is first flagged before it ends. No other tag is
       flagged
     - pass
   * - ``phase_step``
     - a 2 ns step in the high half is measured and not flagged, the same
       step just after a beat edge is flagged once
     - pass
   * - ``lost_channel``
     - a stopped clock is lost after 2(N + 1) cycles with one event, and
       recovers
     - pass
   * - ``dmtd_reset_alone``
     - every channel lost within five cycles, phases unchanged afterwards
     - pass
   * - ``dmtd_reset_one_cycle``
     - a dmtd reset of one helper cycle, with the testbench putting the
       first synchronizer flop back to 0 at the first ``clk_ref`` edge that
       samples each bit high. Every channel lost once within five cycles
       of the first ``clk_ref`` edge after the reset, phases unchanged afterwards, tags after it model exact
     - pass
   * - ``ref_reset_alone``
     - a new threshold written in the first cycle after the reset is used
       by the model-exact tags that follow
     - pass
   * - ``product_clean``
     - N = 2^14, 5 ps and 40 ps RMS on the two ports with a threshold of
       512, ten beats, model exact, no glitch, mean phase at the true delay
       within one LSB plus four standard errors
     - pass
   * - ``product_glitch``
     - N = 2^14, a runt 300 samples ahead of the edge is not flagged, runts
       700 samples ahead and in either half are each flagged within one beat
     - pass
