Internal interfaces
===================

The units pass frames on one 16-bit frame bus, and timestamps, exchanges,
offsets, requests and events as the records and handshakes below. Widths,
codes and record layouts are shared through ``rtl/common/sq_defs.vh``, which
every unit includes inside its module body. The widths that port lists need
are also macros in ``rtl/common/sq_widths.vh``, which a file includes ahead of
its module header (``[`SQ_TS_W-1:0]``). The ports and registers that an
integrator sees are in the interface specification.

Conventions
-----------

Every clock domain has its own synchronous, active-high reset (``rst_ref``,
``rst_rx[p]``, ``rst_dmtd``). Inside a module the ports are called ``clk`` and
``rst`` when there is one domain, and ``<domain>_clk`` and ``<domain>_rst``
when there are several. A pulse is high for exactly one cycle of its domain.
All control state is reset. The toggles and flush channels of the crossings
are cleared only by the power-on reset, because a domain reset must never
move them. The top synchronizes ``rst_por`` into every domain with
``sq_sync_level``, and the copies reach the units as ``por_ref`` and
``por_rx`` (``ref_por`` and ``dmtd_por`` in the DDMTD, which names its ports
by domain, and ``src_por`` and ``dst_por``, or ``wr_por`` and ``rd_por``, at
the wrappers). Multi-bit fields are little-endian vectors and
per-port values are packed with port 0 in the low bits (for example
``phase[p*W +: W]``).

The following formats are used everywhere.

.. list-table::
   :header-rows: 1

   * - name
     - width
     - layout
   * - timestamp
     - 94
     - ``{sec[47:0], ns[29:0], frac[15:0]}``, ns always below 10^9, frac in 2^-16 ns
   * - time interval
     - 64, signed
     - 2^-16 ns, the 1588 TimeInterval scale (correctionField, delay, offset)
   * - step epoch
     - 4
     - advances by one, modulo 16, on every step or set of the time of day
   * - port identity
     - 80
     - ``{clockIdentity[63:0], portNumber[15:0]}``
   * - TX tag
     - 3
     - chosen by the frame engine, unique among its outstanding requests
   * - SFD event number
     - 3
     - counts SFDs modulo 8 on both sides of the RX crossing
   * - bit-slide
     - 5
     - 0 to 19, the number of bit-slip pulses since the last rx reset, modulo 20
   * - DDMTD phase
     - ``DMTD_LOG2N``
     - delay of a recovered clock edge after the ``clk_ref`` edge, in 16 ns / N

Frame bus
---------

Frames move between the MAC, the frame engines and the host FIFOs on a 16-bit
bus. A frame runs from the destination address to the end of the payload.
Preamble, SFD and FCS are added and removed by the MAC only.

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``valid``, ``ready``
     - a word moves when both are high. RX buses from the MAC have no
       ``ready`` and never stall
   * - ``data[15:0]``
     - two bytes, the earlier byte on the wire in ``[7:0]``
   * - ``first``, ``last``
     - first and last word of the frame
   * - ``keep[1:0]``
     - valid bytes of the word, ``2'b11`` except possibly on the last word
       (``2'b01``)
   * - ``status[3:0]``
     - RX only, valid with ``last``: CRC error, code error, runt (under 64
       bytes with FCS), too long (over the maximum length with FCS)
   * - ``tag_valid``, ``tag[2:0]``
     - TX PTP bus only, valid with ``first``: the frame is an event message
       whose SFD time is wanted
   * - ``ts[93:0]``, ``ts_epoch[3:0]``, ``ts_valid``
     - RX only, valid with ``first``: the bound RX timestamp. ``ts_valid`` is
       low when binding failed

Timestamp reference plane
-------------------------

Timestamps are taken at the SerDes parallel ports. We treat the 20-bit word as
if its bits were presented one after the other, bit 0 first, 800 ps apart.

A TX timestamp is the time of the ``clk_ref`` edge at which the SerDes samples
the word carrying the SFD on ``serdes_tx_data``, plus 8 ns when the SFD sits
in lane 1 (bits 19:10). MAC TX computes it as the time of day in the cycle
whose word on its PCS interface carries the SFD, plus ``SQ_PCS_TX_LATENCY``
cycles of 16 ns, plus the lane offset.

An RX timestamp is the time of the ``clk_rx[p]`` edge at which the block's input
register samples the word carrying the SFD on ``serdes_rx_data[p]``, plus 8 ns
for lane 1, minus the bit-slide times 800 ps. The last term is taken from a
20-entry table rounded to 2^-16 ns. MAC RX flips its SFD toggle
``SQ_RX_SFD_LATENCY`` ``clk_rx`` cycles after that sampling edge.

The ref side samples the toggle on both edges of ``clk_ref`` through the
dual-edge sampler. With DDMTD phase ``phi`` (units of 16 ns / N) the recovered
edge lies ``phi`` after a rising ``clk_ref`` edge. When that places it within
4 ns of a rising edge the falling-edge samples are used, otherwise the rising
ones. The first sampling edge after the toggle is then known exactly, and so is
the time of the recovered edge relative to the time of day.

RX path
-------

``sq_pcs`` hands MAC RX two GMII lanes per ``clk_rx`` cycle
(``rx_dv[1:0]``, ``rx_er[1:0]``, ``rxd[15:0]``, lane 0 in the low bits) and
the current bit-slide. ``/S/`` is delivered as a preamble byte (0x55).

MAC RX detects the SFD on either lane, strips preamble, SFD and FCS, checks
the CRC and the code errors, and writes the frame into the RX CDC FIFO
(``sq_async_fifo``, 16 entries). Its entry is

``{first, last, status[3:0], keep[1:0], data[15:0], sfd_num[2:0], sfd_lane, slide[4:0]}``

where ``sfd_num``, ``sfd_lane`` and ``slide`` are valid with ``first``. In the
cycle it registers the SFD word, MAC RX flips the SFD toggle and advances its
event number. The ref side captures one raw timestamp per toggle change into
a small queue, numbered by its own event counter. When a frame's first word
leaves the FIFO the binder pops queue entries older than the frame's number,
pairs the entry with the same number, and applies the lane and bit-slide
corrections. A missing or mismatched entry gives ``ts_valid = 0``, counts and
raises the ``ts_mismatch`` event. The toggle, both counters and the queue are
cleared by the FIFO's reset handshake, and the ref side ignores the toggle
until the handshake completes.

Runt and length checks are made on the ref side against the maximum frame
length in force. The RX bus from the MAC to the frame engine and to the host
RX FIFO is the frame bus above, without ``ready``.

TX path
-------

MAC TX has four frame-bus inputs, ``s_ptp_*`` from the frame engine,
``s_esmc_*`` from the port's ESMC unit, ``s_fwd_*`` from the transparent
clock unit and ``s_host_*`` from the host TX FIFO. It chooses at frame
boundaries only, PTP first, then ESMC, then forwarded frames, then the host.
In the cycle it takes a forwarded frame it raises ``fwd_select`` with the
frame's egress time ``fwd_egress_ts``. Only the PTP input has ``tag_valid`` and ``tag``. It adds preamble and SFD (SFD always on lane 1, because ``/S/``
starts on lane 0), pads to 60 bytes, appends the FCS and keeps 12 bytes of
inter-frame gap. A frame with ``tag_valid`` gets exactly one completion on

``tx_cpl_valid``, ``tx_cpl_tag[2:0]``, ``tx_cpl_abort``,
``tx_cpl_ts[93:0]``, ``tx_cpl_epoch[3:0]``

either with its timestamp or with ``tx_cpl_abort`` when the link is down or
the frame cannot be sent. While the link is down, frames on every input are
accepted and discarded (host frames are counted), so no input blocks.

Host frame decision
-------------------

The host RX FIFO writes every frame from the MAC RX bus and decides at its end.
The frame engine gives exactly one decision per frame on ``host_fwd_valid``
and ``host_fwd`` no later than 4 cycles after the frame's ``last``. A frame
is kept only when ``host_fwd`` is high, its status is clean and it fits.
The ESMC unit of the port raises ``rx_accept`` for an accepted PDU exactly two
cycles after its ``last``, which is the cycle of the frame engine's decision,
and the port then drives ``host_fwd`` low, so the PDU is consumed and the
frame still gets one decision.

Frame engine to delay engine
----------------------------

A slave port sends completed half-exchanges as one record:

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``xr_valid``
     - 1
     - pulse
   * - ``xr_port``
     - 1
     - port number
   * - ``xr_kind``
     - 1
     - 0 for a Sync pair (t1, t2), 1 for a delay pair (t3, t4)
   * - ``xr_master_ts``
     - 78
     - ``{sec, ns}`` of t1 (preciseOriginTimestamp) or t4 (receiveTimestamp)
   * - ``xr_slave_ts``
     - 94
     - t2 (Sync RX timestamp) or t3 (Delay_Req TX timestamp)
   * - ``xr_slave_epoch``
     - 4
     - step epoch of the slave timestamp
   * - ``xr_correction``
     - 64
     - Sync plus Follow_Up correctionField, or the Delay_Resp correctionField.
       A master puts the sub-nanosecond part of t1 into the Follow_Up
       correctionField and subtracts the sub-nanosecond part of t4 from the
       Delay_Resp correctionField, so the latter can be negative

A Sync pair is only sent when the Sync's RX timestamp was bound
(``ts_valid``). A delay pair is only sent when the Delay_Req's completion
was a timestamp.

The records of the ports reach the delay engine through ``sq_xr_arbiter``,
which gives each port a queue of two records and sends one record per cycle,
lowest port first, three cycles after its pulse at the earliest. A port makes
at most one record per received frame, and a frame without error takes at
least 30 cycles on the frame bus, so a queue never holds more than one
record. The top leaves the arbiter's ``overflow`` output open for that
reason, and ``sq_xr_arbiter_checker`` asserts that it stays low and that
every record leaves once, unchanged and in its port's order.

Delay engine outputs
--------------------

``off_valid`` (pulse), ``off_port``, ``off_value[63:0]`` (offset = slave minus
master, 2^-16 ns), ``off_outlier`` (the offset is an outlier and must not be
used), ``off_epoch``, and per port
``delay_valid``, ``delay_ms[63:0]`` (master-to-slave delay), ``round_trip[63:0]``.
An offset is produced only when the port's delay is valid. While time is not
valid and the seconds difference is out of the interval range, the engine
requests a set of the time of day on ``set_valid``, ``set_sec[47:0]``,
``set_ns[29:0]`` (a multiple of 16). The value is the time the time of day
must hold in the cycle after ``set_valid``, taking the time of that cycle as
the time of day of the cycle before ``set_valid`` plus 32 ns. The time of day
shows it a few cycles later, advanced by the cycles in between.

Time of day
-----------

``sq_tod`` outputs ``tod[93:0]`` (the time of the ``clk_ref`` edge that starts
the current cycle), ``tod_epoch[3:0]``, ``time_valid``, ``pps_tick`` and ``pps_out``.
``pps_tick`` is high in every cycle whose interval (previous time, current
time] holds a multiple of ``PPS_PERIOD_NS``. In normal running that is the
first cycle at or after each multiple, and next to a landing jump it can be
high in two cycles in a row.

Requests, all whole cycles with zero fraction:

.. list-table::
   :header-rows: 1

   * - request
     - signals
     - rule
   * - servo step
     - ``servo_step_valid``, ``servo_step_ns[63:0]`` signed multiple of 16
     - forward always, backward only while time is not valid (else refused
       and ``servo_step_refused`` pulses)
   * - coarse set (delay engine)
     - ``coarse_set_valid``, ``coarse_set_sec``, ``coarse_set_ns``
     - while time is not valid, or forward while it is valid. Sets
       ``time_valid``
   * - host step and set
     - ``host_step_*``, ``host_set_*``
     - same rules. A host set that would move time backwards while valid is
       refused
   * - same cycle
     -
     - a host request wins, and a servo step or coarse set in that cycle is dropped and
       ``servo_step_dropped`` pulses

Every applied step or set advances ``tod_epoch`` in the cycle the new time
appears. Rate trim (``trim[31:0]``, signed 2^-16 ns per cycle) is applied only
while ``main_engaged`` is low.

DDMTD
-----

``sq_dmtd`` has ``1 + NUM_PORTS`` channels, channel 0 for ``clk_ref`` and
channel ``1 + p`` for ``clk_rx[p]``. In the ref domain it gives, per channel,
``tag_valid`` (one pulse per beat), ``tag[DMTD_LOG2N-1:0]``, ``glitch`` (with
``tag_valid``) and ``lost`` (level, no tag for two beat periods or the dmtd
domain in reset), and per port ``phase_valid`` and ``phase``, the channel's
tag minus the latest ``clk_ref`` tag, modulo N.

Servo, sequencer and fault manager
----------------------------------

The sequencer (``sq_sequencer``) drives the loop modes. The servo block
(``sq_servo``) reports loop errors and saturation and accepts these controls:

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``stage[2:0]``
     - sequencer stage (codes in ``sq_defs.vh``)
   * - ``helper_ref_rx``, ``ref_port``
     - helper reference is ``clk_rx[ref_port]`` when high, ``clk_ref`` when low
   * - ``helper_run``, ``main_run``, ``time_run``
     - loops closed
   * - ``main_engage``, ``time_engage``
     - pulses: load the setpoint base from the measured phase, clear the time
       loop's correction and accumulator
   * - ``holdover``
     - main DAC holds the frequency memory

The servo reports ``helper_err_valid``/``helper_err``, ``main_err_valid``/
``main_err`` (signed, 2^-16 ns), ``helper_sat``, ``main_sat``,
``freq_mem_valid`` and ``main_engaged``. ``slew_progress`` pulses for each
time update that shrinks the offset at the slew limit, and restarts the
sequencer's TIME_ACQUIRE timeout.

Events
------

Every unit raises its events as pulses with a 32-bit data word where useful.
The fault manager keeps a sticky pending flag per source, writes one record a
cycle into the event log and coalesces repeats while pending. A log record is
128 bits: ``{code[7:0], port[3:0], reserved[3:0], sec[47:0], ns[29:0],
reserved[1:0], data[31:0]}``.

Common library
--------------

Every crossing, RAM and FIFO goes through a wrapper in ``rtl/common``. Each
has a bound checker in ``rtl/sva``.

.. list-table::
   :header-rows: 1

   * - module
     - parameters
     - ports
     - behaviour
   * - ``sq_sync_level``
     - ``WIDTH``, ``RESET_VALUE``
     - ``clk``, ``rst``, ``d``, ``q``
     - two flops per bit, for levels and Gray codes only
   * - ``sq_sync_pulse``
     -
     - ``src_clk``, ``src_rst``, ``src_por``, ``src_pulse``, ``dst_clk``,
       ``dst_rst``, ``dst_por``, ``dst_pulse``
     - toggle synchronizer. Source pulses must be at least three destination
       cycles apart. A pulse shows in the destination cycle that starts at the
       third destination edge after it. A pulse that reaches the destination
       in reset is discarded, no domain reset moves the toggle, and no pulse
       is delivered twice or invented. The power-on reset clears the toggle
   * - ``sq_sync_handshake``
     - ``WIDTH``
     - ``src_clk``, ``src_rst``, ``src_por``, ``src_valid``, ``src_ready``,
       ``src_data``, ``dst_clk``, ``dst_rst``, ``dst_por``, ``dst_valid``,
       ``dst_data``
     - held-word request and acknowledge. A word is taken when ``src_valid``
       and ``src_ready`` are high, ``dst_valid`` pulses once per word in the
       cycle that starts at the third destination edge after the take, and
       ``dst_data`` holds until the next. Reset rule: only the power-on reset
       clears the toggles, and no domain reset moves them.
       A destination reset alone holds a word until it ends, and a source
       reset discards nothing, so a reset of one side alone loses nothing.
       A word is discarded only when its request reaches a destination in
       reset that also sees the source in reset. Every other word is
       delivered exactly once, for every order and overlap of the resets
   * - ``sq_async_fifo``
     - ``WIDTH``, ``ADDR_W``
     - ``wr_clk``, ``wr_rst``, ``wr_por``, ``wr_valid``, ``wr_ready``,
       ``wr_data``, ``wr_active``, ``rd_clk``, ``rd_rst``, ``rd_por``,
       ``rd_valid``, ``rd_ready``, ``rd_data``, ``rd_active``
     - Gray pointers, first word falls through. The power-on reset clears the
       flush channels, and a domain reset of either side empties both. ``wr_active`` and ``rd_active`` stay low, with ``wr_ready`` and
       ``rd_valid``, until both sides are out of reset and the flush is done.
       Reset rule: a side is inactive from the third of its own edges after
       the other side takes a reset, never becomes active while that reset
       lasts, and both are active again within 24 rounds (stretches in which
       both clocks have risen) of the last reset ending, for every order and
       overlap of the resets and for a reset in the middle of a flush. A word
       written before a reset, or before the writer can know of a read reset,
       is never read once the reader knows of the reset; every other word is
       read once, in order. The write side may become active a few cycles
       before the read side or after it
   * - ``sq_sync_fifo``
     - ``WIDTH``, ``ADDR_W``
     - ``clk``, ``rst``, ``wr_valid``, ``wr_ready``, ``wr_data``, ``rd_valid``,
       ``rd_ready``, ``rd_data``, ``level``
     - first word falls through, ``level`` is ``ADDR_W + 1`` bits
   * - ``sq_ram_2p``
     - ``WIDTH``, ``ADDR_W``
     - ``wr_clk``, ``wr_en``, ``wr_addr``, ``wr_data``, ``rd_clk``, ``rd_en``,
       ``rd_addr``, ``rd_data``
     - one write and one read port, read data registered one cycle after
       ``rd_en``. Arrays over 4,096 bits map to SG13G2 two-port macros in
       synthesis
   * - ``sq_dual_edge_sampler``
     -
     - ``clk``, ``rst``, ``d``, ``q_rise``, ``q_fall``
     - ``d`` is sampled at rising edge m and at the falling edge half a cycle
       later. Both samples are presented in the cycle that starts at rising
       edge m + 3
   * - ``sq_clk_sampler``
     -
     - ``clk``, ``rst``, ``clk_in``, ``q``
     - samples a clock as data on ``clk`` through two flops

Counters, status and configuration
----------------------------------

Units take their configuration as ``cfg_*`` inputs from the active register
set and give ``sts_*`` status outputs. Counters live in the unit that
counts, and their width, saturation and clear are given in the interface
specification under Registers.
Events are ``evt_*`` pulses with an optional ``evt_*_data[31:0]``.
