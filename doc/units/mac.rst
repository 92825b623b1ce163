MAC
===

Each port has one ``sq_mac``. It contains the transmit path ``sq_mac_tx`` on
``clk_ref``, the receive path ``sq_mac_rx`` on the port's ``clk_rx``, the RX CDC
FIFO (``sq_async_fifo``, 16 entries of 33 bits) between them, and the RX
timestamp binder ``sq_mac_rx_ts`` on ``clk_ref``. The datapath is 16 bits wide
on both sides, two GMII lanes per cycle towards the PCS, lane 0 (the low byte)
first on the wire. The MAC adds and removes preamble, SFD, padding and FCS,
and it timestamps every frame at its SFD on the reference plane of the SerDes
parallel ports.

Transmit
--------

MAC TX has four inputs: the PTP frame engine (``s_ptp_*``), the ESMC PDU
builder (``s_esmc_*``), the transparent clock unit (``s_fwd_*``, forwarded
frames) and the host TX FIFO (``s_host_*``). It chooses only between frames,
in that order, so PTP wins over ESMC, ESMC over forwarded frames and
forwarded frames over the host when more than one has a frame waiting. The
one-port build ties the forwarded input off. A frame is never interleaved with
another, and a PTP frame waits at most for the one frame already on the line
(up to the maximum frame length). A chosen frame goes out as four words of preamble (seven
0x55 octets and the SFD 0xD5, so the SFD sits in lane 1 and the PCS replaces
the first octet by /S/), then the data, zero padding up to 60 octets and the
FCS. Six idle cycles follow every frame, which is 12 idle octets, or 13 when
the frame ends on lane 0. A minimum frame therefore takes exactly 42 cycles
and back-to-back traffic runs at line rate.

The first data word is taken in the cycle after the SFD word is driven, and
from then on the source must offer one word every cycle until ``last``. Host
frames (store and forward), frame engine frames and PDUs meet this. The first
preamble word appears on ``txd`` in the cycle after the one in which MAC TX,
idle and past its gap, sees ``s_ptp_valid``, ``s_esmc_valid``,
``s_fwd_valid`` or ``s_host_valid``. The source
must hold its first word, as the frame bus requires, until it is taken.

Only the PTP input carries a tag. ESMC and host frames never get a
completion. For a frame whose first word carries ``s_ptp_tag_valid``, we sample ``tod`` and
``tod_epoch`` in the cycle in which the SFD word is on ``txd`` and add
``SQ_PCS_TX_LATENCY`` x 16 ns + 8 ns = 72 ns, with the carry into seconds. The
completion (``tx_cpl_valid`` with ``tx_cpl_tag``, ``tx_cpl_ts`` and
``tx_cpl_epoch``) is given in the cycle in which the last FCS word is on
``txd``, so a timestamp is only ever returned for a frame that went out whole.
For example, with ``tod`` = 5 s 999,999,950 ns in the SFD cycle the completion
carries 6 s 22 ns and the fraction of ``tod`` unchanged.

Forwarded frames
^^^^^^^^^^^^^^^^

The transparent clock unit must know a forwarded frame's egress time before
the frame's correctionField leaves, so for this input we give the time at
selection instead of in a completion. ``fwd_select`` is high in the cycle in
which MAC TX, idle, takes the forwarded input (``s_fwd_valid`` high,
``s_ptp_valid`` and ``s_esmc_valid`` low). The preamble words then follow on
``txd`` in the next three cycles and the SFD word in the fourth, so the SFD
word is always on ``txd`` exactly 4 cycles after the selection cycle while
the link stays up. ``fwd_egress_ts`` is therefore

``tod(selection) + 4 x 16 ns + SQ_PCS_TX_LATENCY x 16 ns + 8 ns = tod(selection) + 136 ns``

with the carry into seconds and the fraction unchanged. This is the TX
timestamp the frame would get as a tagged frame, as long as the time of day
advances by 16 ns a cycle. With ``tod`` = 5 s 999,999,900 ns at selection
``fwd_egress_ts`` is 6 s 36 ns.

``fwd_egress_ts`` is computed from ``tod`` of the selection cycle and
registered there, so it is valid from the cycle after ``fwd_select`` and
holds until the next selection. ``fwd_select`` itself depends on ``s_fwd_valid`` of the same cycle. It is also raised when
the link is down and the frame is taken only to be discarded, which cannot
happen with the transparent clock unit because it holds ``s_fwd_valid`` low
while the link of that port is down. The forwarded input has no tag and no
completion, and a forwarded frame lost to the link does not count in
``cnt_tx_host_drop_link``.

Unlike the other inputs, the forwarded input may lower ``s_fwd_valid`` or
change its first word before the frame is selected, because the transparent
clock unit drops a frame that ages out while it waits. MAC TX only looks at
the input when it is idle, so nothing is taken from a withdrawn frame. Once
the first word has been taken the input must offer a word in every cycle
until ``last``, as the others do.

Link loss and underrun
^^^^^^^^^^^^^^^^^^^^^^

While ``link_up`` is low, a frame chosen at a frame boundary is accepted word
by word and dropped, one frame at a time with the usual six-cycle gap, so
no input ever blocks. The choice between the inputs follows the same order. When the link drops inside a frame (preamble,
data, padding or FCS), the frame is cut. We drive one word with ``tx_en`` and
``tx_er`` high on both lanes, which the PCS sends as /V/, then end the frame
and drain the rest of it from the source. The same cut is made when a source
leaves a gap inside a frame. In all of these cases a tagged frame gets
``tx_cpl_abort`` high (with a zero timestamp), and a host frame lost because
of the link counts in ``cnt_tx_host_drop_link``. A PDU lost in the same way
is not counted there, and neither is an underrun.

Every tag gets exactly one completion, and completions come in the order the
frames were accepted. A reset of the ref domain clears MAC TX with its
pending tag without a completion. The frame engine shares that reset and
forgets its outstanding tags at the same time, so nothing is left waiting.

Receive
-------

MAC RX looks at both lanes in order. An octet with ``rx_dv`` after an idle
lane must be 0x55 to open a preamble, and the first octet in the preamble
that is not 0x55 must be the SFD, otherwise the frame is ignored until
``rx_dv`` falls. The SFD may sit in either lane and the preamble may be as
short as one octet. With the SFD in lane 0 the data starts in lane 1 and we
realign it by one octet.

In the edge that registers the PCS word holding the SFD, MAC RX flips
``sfd_toggle`` and advances its 3-bit SFD event number. That edge is
``SQ_RX_SFD_LATENCY`` = 4 edges after the one at which the SerDes word holding
the SFD was sampled. The frame carries the number from before the advance, so
the first frame after a reset handshake is number 0.

The octets after the SFD are packed into words, and two words are held back,
so that when ``rx_dv`` falls we know which octets were FCS and can mark the
last data word with ``last`` and its status. The CRC runs over every octet
after the SFD and is good when the register ends at the residue 0xDEBB20E3.
Status bit 1 (code error) is set when any lane of the frame, from its first
preamble octet to its end, had ``rx_er``, or when ``rx_sync`` was low. A frame
with nothing but FCS after its SFD (0 to 4 octets) is written as a single
word with one octet (its first octet, or zero), so that its SFD event still
has a frame and the ref side counts it as a runt.

Each FIFO entry is 33 bits:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 32
     - ``first``
     - first word of the frame
   * - 31
     - ``last``
     - last word, status valid
   * - 30:27
     - ``status``
     - bit 0 CRC error, bit 1 code error, bits 3:2 zero (runt and long are
       found on the ref side)
   * - 26:25
     - ``keep``
     - ``2'b11``, or ``2'b01`` on a last word with one octet
   * - 24:9
     - ``data``
     - earlier octet in 8:0 of the field
   * - 8:6
     - ``sfd_num``
     - SFD event number, valid with ``first``
   * - 5
     - ``sfd_lane``
     - SFD was in lane 1
   * - 4:0
     - ``slide``
     - ``rx_bitslide`` in the SFD cycle

Frames are written only while the FIFO's ``wr_active`` is high. While it is
low the toggle and the number are held at zero and every frame is dropped,
and a frame in progress when it falls is dropped from there on. After
``wr_active`` rises we ignore SFDs for another 8 cycles. After a ref reset
the FIFO raises ``wr_active`` about two cycles before ``rd_active``, and the
guard keeps the toggle from flipping before the ref side listens. After its
own reset MAC RX also waits for ``rx_dv`` to fall before it looks for a
preamble, so the tail of a frame is never taken for a new one.

The ref side reads the FIFO in every cycle and never stalls, so the FIFO
cannot fill at line rate even with ``clk_rx`` a few hundred ppm fast.
``fifo_wr_ready`` is therefore not used. The bound checker asserts that no
word is ever offered while it is low.

RX timestamps
-------------

The ref side samples ``sfd_toggle`` on both edges of ``clk_ref`` through
``sq_dual_edge_sampler``. Both samples of rising edge m appear in the cycle
that starts at edge m + 3. With the DDMTD phase ``phi`` of the port (the delay
of the ``clk_rx`` edge after the ``clk_ref`` edge, in 16 ns / 2^DMTD_LOG2N),
we use the falling samples when the two top bits of ``phi`` are equal, which
is when the recovered edge lies within 4 ns of a rising edge, and the rising
samples otherwise. If the chosen sample first shows the new toggle value in
cycle c, the recovered edge at which the toggle flipped follows a known
rising edge by ``phi``:

.. list-table::
   :header-rows: 1

   * - samples used
     - phase
     - rising edge the recovered edge follows
   * - rising
     - 4 to 12 ns
     - c - 4
   * - falling
     - 12 to 16 ns
     - c - 4
   * - falling
     - 0 to 4 ns
     - c - 3

We keep the last four values of ``tod`` and ``tod_epoch`` and store the one of
that edge, with ``phi``, in a four-entry queue. The phase in use is reloaded
from ``dmtd_phase`` only in cycles where the rising and falling samples agree,
so the choice of samples can never switch in the middle of one toggle change.
Captures are taken only while the FIFO's ``rd_active`` is high, and the queue
and its numbering are cleared while it is low. Queue entries are numbered
from 0 in capture order, like the SFD events on the rx side.

Frame words leave the FIFO through two delay stages. When a first word leaves
them, its ``sfd_num`` selects the queue entry of the same number. Older entries
are dropped with it. The timestamp is then

``ts = tod(edge) + phi x 2^(20 - DMTD_LOG2N) - SQ_RX_SFD_LATENCY x 16 ns + 8 ns
(lane 1) - slide_delay[slide]``

in 2^-16 ns, with the borrow or carry across a second. ``slide_delay[k]`` is a
constant table of round(k x 0.8 ns x 2^16) for k = 0 to 19 (for example 52,429
for k = 1 and 996,147 for k = 19). The result is the time of the ``clk_rx`` edge
that sampled the SFD word at the SerDes port, plus the lane offset, minus the
bit-slide delay. Its error is less than one DDMTD step plus the static error
of the DDMTD phase (up to 0.5 ns, see Sampler timing in the DDMTD description)
while the two clocks run at the same frequency, because the phase is the
difference of two tags that are each quantized to a helper cycle. With a
frequency offset, each of the four recovered cycles taken as 16 ns adds the
per-cycle drift, and so does each cycle of age of the phase in use.
``m_rx_ts_epoch`` is the epoch of the same ``tod`` value.

The rule above holds only if the toggle reaches both sampler flops within 4 ns
of the recovered edge, as seen by the ``clk_ref`` tree at the samplers. A
toggle that arrives later is first caught one edge late, and every RX
timestamp at that port phase is then 16 ns late. The constraints bound the
path from the toggle flop to the sampler flops to 2.5 ns with both clock
latencies counted, and sign-off checks the same figure on the routed design
(0.294 ns at the slow corner in the unit layout, ``syn/pnr.sh mac`` under
``make pnr`` on revision d9b839a). That leaves 1.5 ns for the setup time, the DDMTD phase error of up to 0.5 ns
and clock jitter. The word-divider phase changes at every link-up, so a
violation would come and go with re-links rather than show as a fixed offset.

The capture is in the queue no later than five cycles after the toggle flips,
while even an empty frame's word reaches the lookup at least three cycles
after that, so a frame never looks for its entry too early. ``m_rx_ts_valid``
is low when:

* no entry has the frame's number, which counts in ``cnt_ts_mismatch`` and
  pulses ``evt_ts_mismatch``. What happens to the queue then depends on why
  the entry is missing, as described below.
* ``dmtd_phase_valid`` was low when the phase in use was loaded. This is not
  a mismatch and is not counted.
* the bit-slide is above 19.

A full queue makes room for a new capture by dropping its oldest entry. We
remember the numbers dropped this way that no frame has passed yet, up to the
four numbers just behind the head. A frame that misses falls in one of two
cases:

* its number is one of those remembered numbers. The frame came more than
  three SFD events late and its entry was pushed out. The queue keeps its
  entries and its numbering, because the captures after the frame's are still
  numbered right, and only the remembered numbers up to the frame's own are
  forgotten. For example, with entries 4 to 7 in the queue after 2 and 3 were
  pushed out, frame 2 misses and frame 3 misses, and frame 4 then binds to
  entry 4.
* any other number, ahead of the queue or behind it. The captures and the
  frames no longer agree, for example after a toggle change was lost. The
  queue is emptied and the frame's number is taken as the last event seen,
  so the next capture is numbered as the next frame and binding resumes
  instead of staying off by one.

A capture is therefore bound only to the frame that carries its own SFD
number, unless the numbering has been lost. Because the numbers have three
bits, this holds for frames up to seven events behind the newest SFD. A frame
eight or more events late would alias with a current number.

Frame checks and output
-----------------------

On the way to the lookup we count the octets of each frame. A frame under 64
octets with FCS sets status bit 2 (runt), and one over ``cfg_max_frame_len``
octets with FCS sets bit 3 (too long). Both are judged with the value of
``cfg_max_frame_len`` when the last word passes. The output is the RX frame
bus of the internal interfaces (``m_rx_*``, no ready), five ``clk_ref`` cycles
after the FIFO's head word. ``m_rx_ts``, ``m_rx_ts_epoch`` and
``m_rx_ts_valid`` are valid with ``m_rx_first``, ``m_rx_status`` with
``m_rx_last``.

When the reset handshake empties the FIFO in the middle of a frame that has
already started on the bus, we close that frame with one extra word that has
``last``, ``keep`` = ``2'b01``, a zero octet and the code error bit. Every
``first`` on the bus is followed by its ``last``.

Resets
------

.. list-table::
   :header-rows: 1

   * - reset
     - effect
   * - ``rst_ref``
     - MAC TX, the binder, the queue and every counter are cleared. Pending
       tags get no completion. ``s_ptp_ready``, ``s_esmc_ready``,
       ``s_fwd_ready``, ``s_host_ready``, ``fwd_select``, ``m_rx_valid`` and
       the FIFO's ``rd_ready`` are low while it is high.
       The FIFO handshake then drops rx traffic until both sides are active
   * - ``rst_rx``
     - MAC RX is cleared and the FIFO handshake empties both sides, which
       clears the queue and both numberings. A frame cut in the middle is
       closed with a code error on the bus. Ref-side counters keep their
       values
   * - handshake done
     - both numberings start at 0. SFDs are taken 8 ``clk_rx`` cycles after
       ``wr_active`` rises

Ports
-----

``sq_mac`` has one parameter, ``DMTD_LOG2N`` (14 in the product, 8 in the test
build).

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - clock
     - description
   * - ``clk_ref``, ``rst_ref``
     - in
     - 1
     -
     - reference clock and its synchronous reset
   * - ``clk_rx``, ``rst_rx``
     - in
     - 1
     -
     - recovered clock of the port and its synchronous reset
   * - ``por_ref``, ``por_rx``
     - in
     - 1
     - own domain
     - power-on reset of each domain, for the CDC FIFO's flush channel
   * - ``s_ptp_valid``, ``s_ptp_ready``, ``s_ptp_data``, ``s_ptp_first``,
       ``s_ptp_last``, ``s_ptp_keep``
     - in (ready out)
     - 1, 1, 16, 1, 1, 2
     - ``clk_ref``
     - frames from the frame engine
   * - ``s_ptp_tag_valid``, ``s_ptp_tag``
     - in
     - 1, 3
     - ``clk_ref``
     - timestamp wanted for this frame, and its tag, valid with
       ``s_ptp_first``
   * - ``s_esmc_valid``, ``s_esmc_ready``, ``s_esmc_data``, ``s_esmc_first``,
       ``s_esmc_last``, ``s_esmc_keep``
     - in (ready out)
     - 1, 1, 16, 1, 1, 2
     - ``clk_ref``
     - PDUs from the port's ESMC unit
   * - ``s_fwd_valid``, ``s_fwd_ready``, ``s_fwd_data``, ``s_fwd_first``,
       ``s_fwd_last``, ``s_fwd_keep``
     - in (ready out)
     - 1, 1, 16, 1, 1, 2
     - ``clk_ref``
     - frames forwarded by the transparent clock unit
   * - ``s_host_valid``, ``s_host_ready``, ``s_host_data``, ``s_host_first``,
       ``s_host_last``, ``s_host_keep``
     - in (ready out)
     - 1, 1, 16, 1, 1, 2
     - ``clk_ref``
     - frames from the host TX FIFO
   * - ``link_up``
     - in
     - 1
     - ``clk_ref``
     - link state from the PCS
   * - ``tod``, ``tod_epoch``
     - in
     - 94, 4
     - ``clk_ref``
     - time of day of the current cycle and its step epoch
   * - ``tx_en``, ``tx_er``, ``txd``
     - out
     - 2, 2, 16
     - ``clk_ref``
     - GMII lanes to the PCS, registered
   * - ``tx_cpl_valid``, ``tx_cpl_tag``, ``tx_cpl_abort``, ``tx_cpl_ts``,
       ``tx_cpl_epoch``
     - out
     - 1, 3, 1, 94, 4
     - ``clk_ref``
     - one completion per tag
   * - ``fwd_select``, ``fwd_egress_ts``
     - out
     - 1, 94
     - ``clk_ref``
     - the forwarded input is selected in this cycle, and the TX timestamp
       its SFD will have, not registered
   * - ``rx_dv``, ``rx_er``, ``rxd``
     - in
     - 2, 2, 16
     - ``clk_rx``
     - GMII lanes from the PCS
   * - ``rx_bitslide``, ``rx_sync``
     - in
     - 5, 1
     - ``clk_rx``
     - bit-slide count and sync status from the PCS
   * - ``dmtd_phase``, ``dmtd_phase_valid``
     - in
     - ``DMTD_LOG2N``, 1
     - ``clk_ref``
     - phase of ``clk_rx`` against ``clk_ref`` from the DDMTD
   * - ``cfg_max_frame_len``
     - in
     - 16
     - ``clk_ref``
     - maximum frame length in octets with FCS
   * - ``m_rx_valid``, ``m_rx_first``, ``m_rx_last``, ``m_rx_data``,
       ``m_rx_keep``, ``m_rx_status``
     - out
     - 1, 1, 1, 16, 2, 4
     - ``clk_ref``
     - RX frame bus, never stalls
   * - ``m_rx_ts``, ``m_rx_ts_epoch``, ``m_rx_ts_valid``
     - out
     - 94, 4, 1
     - ``clk_ref``
     - bound RX timestamp, valid with ``m_rx_first``
   * - ``cnt_clear``
     - in
     - 1
     - ``clk_ref``
     - clears every counter. An increment in the same cycle leaves 1
   * - ``cnt_*``
     - out
     - 32 each
     - ``clk_ref``
     - counters below
   * - ``evt_crc_error``, ``evt_ts_mismatch``
     - out
     - 1 each
     - ``clk_ref``
     - event pulses

Counters and events
-------------------

All counters are 32 bits, saturate, reset to zero with ``rst_ref`` and are
not touched by ``rst_rx``.

.. list-table::
   :header-rows: 1

   * - name
     - counts
   * - ``cnt_tx_frames``
     - frames sent whole
   * - ``cnt_tx_host_drop_link``
     - host frames discarded or cut because the link was down
   * - ``cnt_rx_frames``
     - frames on the RX bus, whatever their status
   * - ``cnt_rx_crc_err``
     - frames with status bit 0, one ``evt_crc_error`` pulse each
   * - ``cnt_rx_code_err``
     - frames with status bit 1
   * - ``cnt_rx_runt``
     - frames under 64 octets with FCS
   * - ``cnt_rx_long``
     - frames over ``cfg_max_frame_len``
   * - ``cnt_ts_mismatch``
     - first words without a queue entry, one ``evt_ts_mismatch`` pulse each

Verification
------------

The testbench in ``dv/tests/mac`` drives the whole port from Python, with a
model written from the specification (``zlib.crc32`` for the FCS). Expected
timestamps are computed from the true edge times of the simulated clocks and
the ``tod`` values the testbench drove, and are checked bit for bit and
against the true SFD time. Bound checkers in ``rtl/sva`` run in every test.
``python3 dv/run_tests.py -k mac`` runs both builds. ``mac`` runs every
test below at ``DMTD_LOG2N`` = 8, and ``mac_product`` runs
``rx_timestamp_phases``, ``rx_phase_dither`` and ``rx_timestamp_drift`` again
at the product's ``DMTD_LOG2N`` = 14.

.. list-table::
   :header-rows: 1

   * - test
     - covers
     - result
   * - ``tx_crc_and_padding``
     - every size from 1 to 70 octets and a few long frames, FCS against
       zlib, padding, timestamps with a fraction and a second rollover
     - pass
   * - ``tx_line_rate``, ``tx_min_frames_line_rate``
     - back-to-back random sizes from both sources with the inputs held off,
       gap of 12 or 13 octets, 42 cycles per minimum frame, PTP first
     - pass
   * - ``tx_link_drop``
     - 40 link drops under traffic, every tag answered once, cut and discarded
       frames, ``cnt_tx_host_drop_link``
     - pass
   * - ``tx_link_drop_each_word``
     - link drop at every word of host and PTP frames, ``cnt_tx_host_drop_link``
       per frame, tags aborted
     - pass
   * - ``tx_three_sources_priority``
     - PTP, ESMC and host frames offered together with the inputs held off.
       Each frame on the wire comes from the first input in priority order
       that offered a word in the cycle before its preamble, no other frame
       starts between the offer of a PTP frame and its own start, line rate,
       exact timestamps
     - pass
   * - ``tx_three_sources_link_drop``
     - 50 link drops under traffic from all three inputs, every input
       loses frames and none blocks, every tag answered once, only host
       frames in ``cnt_tx_host_drop_link``
     - pass
   * - ``tx_link_drop_each_word_three_sources``
     - a PTP, an ESMC and a host frame offered in the same cycle, and the
       link down for 8 cycles from each word of the three in turn. The
       inputs are taken in priority order, the frame on the line is never
       sent whole, the ones before it always are, and the host counter
       follows the host frame alone
     - pass
   * - ``tx_four_sources_one_cycle``
     - each of the 15 sets of the four inputs offers a frame in the same
       cycle. The frames leave in priority order and ``fwd_select`` pulses
       once, in the cycle before the forwarded frame's first preamble word
     - pass
   * - ``tx_four_sources_priority``
     - PTP, ESMC, forwarded and host frames offered together with the inputs
       held off, across a second. Priority as above, line rate, and every
       ``fwd_egress_ts`` equal to the TX timestamp computed from the
       testbench's ``tod`` in the cycle the frame's SFD word is on ``txd``
     - pass
   * - ``tx_forwarded_whole``
     - forwarded frames of 1 to 70 octets and up to 1,522 octets leave whole,
       with ``tod`` at selection placed in 16 ns steps around the end of a
       second. ``fwd_egress_ts`` checked against the SFD cycle and against
       the selection cycle plus 136 ns
     - pass
   * - ``tx_four_sources_link_drop``
     - 50 link drops under traffic from all four inputs, one ``fwd_select``
       per forwarded frame taken, every tag answered once, only host frames
       in ``cnt_tx_host_drop_link``
     - pass
   * - ``tx_forwarded_withdrawn``
     - a forwarded frame offered while a host frame is on the line and
       withdrawn before MAC TX is free never leaves and gets no
       ``fwd_select``, and the next forwarded frame goes out
     - pass
   * - ``tx_underrun``, ``tx_reset``, ``tx_epoch_and_rollover``
     - cut on a source gap, reset inside a frame and a frame offered in the
       first cycle after it, epoch across a step
     - pass
   * - ``rx_frames_and_status``, ``rx_line_rate_and_max_length``
     - random sizes, runts, empty frames, long frames, bad CRC, code errors,
       SFD in either lane, short preambles, minimum gaps, counters and events
     - pass
   * - ``rx_timestamp_phases``
     - exact timestamps at 15 phases around 0, 4, 8 and 12 ns, both lanes,
       all 20 bit-slides, second rollover, epoch change, rate trim
     - pass (also at ``DMTD_LOG2N`` = 14)
   * - ``rx_timestamp_drift``
     - ``clk_rx`` 150 ppm slow, the phase drifting through a whole cycle,
       every frame bound and within the bound above
     - pass, worst 47 ps (17 ps at ``DMTD_LOG2N`` = 14)
   * - ``rx_phase_dither``
     - ``dmtd_phase`` flipping every cycle across the 4 ns, 12 ns and 0 ns
       boundaries
     - pass (also at ``DMTD_LOG2N`` = 14)
   * - ``rx_reset_rx_domain``, ``rx_reset_ref_domain``
     - each domain reset alone twice in mid-traffic, once inside a frame and
       once just before a frame starts, then exact binding again with no
       mismatch
     - pass
   * - ``rx_mismatch_and_recovery``
     - a numbering slip gives one unbound frame, one count and one event, and
       the next frames bind again, and a frame without a valid phase
     - pass
   * - ``rx_timestamp_first_ns_of_second``
     - six cases of phase, lane and slide, each swept in 16 ns steps across a
       second, so that one frame of each has its timestamp in the first 16 ns
       of the second and one just before it, all exact
     - pass
   * - ``rx_sfd_guard_after_flush``
     - 70 ref resets with MAC RX running, each followed by a frame one octet
       later than the one before, so the SFDs sweep the rise of the FIFO's
       ``wr_active``. An SFD registered up to 7 ``clk_rx`` edges after the
       rise must be dropped without a mismatch, and one from the 9th edge on
       must be bound exactly. The description leaves the 8th open
     - pass, dropped up to the 8th edge
   * - ``rx_runt_burst``
     - 24 empty frames with one-octet preambles, an SFD every two
       ``clk_rx`` cycles, between normal frames. Every frame must be bound
       exactly with no mismatch
     - pass. No frame came late at this, the densest SFD rate, so the late
       lookup of a pushed-out entry rests on the ``late`` proof
