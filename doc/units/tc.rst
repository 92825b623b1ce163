Transparent clock
=================

In the two-port build the block can work as an end-to-end transparent clock
between its ports (IEEE 1588-2019, the clauses on transparent clocks and on
the end-to-end transparent clock). In transparent mode it forwards the PTP
messages that arrive on one port to the other and adds its residence time to
the correctionField of each forwarded Sync and Delay_Req as the frame leaves,
as a one-step transparent clock does. Slaves behind the block then see the
master as if the block were a piece of fiber of known delay. The block still
recovers time from the best master on either port and keeps its own time of
day and PPS, so it is a syntonized transparent clock with a local clock, and
its residence times are measured on that clock.

``TC_CTRL.MODE`` selects the mode. It is shadowed, resets to boundary, and
reads as boundary in the one-port build, where writes to it are ignored and
no forwarding exists.

Roles in transparent mode
-------------------------

Both ports take the state decision of a slave-only clock. The block's own
default dataset never wins the comparison, the port that hears the best
foreign master tracks it (UNCALIBRATED, then SLAVE), and the other port takes
PASSIVE when it hears a qualified master and LISTENING otherwise. So the block
never sends Sync, Follow_Up, Announce or Delay_Resp of its own, the slaves
behind it get the master's own messages, forwarded, and the block locks even
when its own dataset is better than the master's. The recovery port runs its
slave exchanges as before, its own Delay_Req included, so lock, re-lock,
failover and holdover work as in boundary mode. ESMC is per link and does not
change with the mode.

A commit from boundary to transparent mode makes a port in MASTER or
PRE_MASTER go to LISTENING at the next state decision, which the change of
mode starts at once. A commit back to boundary mode starts a state decision
too, and the ports then decide as a boundary clock.

Which frames are forwarded
--------------------------

A frame that arrives on port ``i`` is forwarded to port ``e = 1 - i`` when all
of the following hold:

* transparent mode is in force in the cycle of the frame's first word
* the frame ends with a clean status on the RX frame bus (no CRC, code, runt
  or too-long flag, the last judged against ``MAX_FRAME_LEN``)
* it is addressed to the primary PTP multicast group of its transport and
  holds at least the 34-byte PTP common header with versionPTP 2, as the
  table below gives. messageType and domainNumber can take any value
* the egress link of port ``e`` is up when the first word arrives and stays
  up until the frame is stored, and the buffer has room (see Buffer)

.. list-table::
   :header-rows: 1

   * - transport
     - matched fields (byte offsets from the destination address)
     - PTP header at byte
     - forwarded from
     - corrected from
   * - Layer 2
     - destination 01-1B-19-00-00-00 (0), Ethertype 0x88F7 (12)
     - 14
     - 48 bytes
     - 58 bytes
   * - UDP/IPv4
     - destination 01-00-5E-00-01-81, Ethertype 0x0800, version and IHL
       0x45 (14), a whole datagram with the more-fragments flag clear and
       fragment offset 0 (20), protocol 17 (23), destination 224.0.1.129
       (30), UDP destination port 319 or 320 (36)
     - 42
     - 76 bytes
     - 86 bytes
   * - UDP/IPv6
     - destination 33-33-00-00-01-81, Ethertype 0x86DD, version 6 (high
       nibble of byte 14), next header 17 (20), destination FF0X::181 for any
       X (38 to 53), UDP destination port 319 or 320 (56)
     - 62
     - 96 bytes
     - 106 bytes

Lengths count the frame from the destination address to the last byte before
the FCS. versionPTP is the low nibble of the PTP header's second byte and
messageType the low nibble of its first. The transport is that of the frame,
whatever ``PORT_CTRL.TRANSPORT`` of either port says. Unicast frames, the
peer-delay groups (01-80-C2-00-00-0E, 224.0.0.107, FF02::6B) and every other
frame are never forwarded. The IPv4 header checksum and the UDP lengths are not
checked, because the frame leaves with the same bytes.

Forwarding is an extra copy. The host decision of every frame (consumed by the
frame engine or the ESMC unit, or given to the host) does not change, so the
recovery port still consumes the master's messages that it also forwards.

Correction
----------

A forwarded frame with messageType 0 (Sync) or 1 (Delay_Req) that holds the
whole 44-byte message ("corrected from" in the table) is an event frame. The
egress adds to its correctionField

``residence = (t_egress + TX_DELAY_LOCAL[e]) - (t_ingress - RX_DELAY_LOCAL[i])``

in 2^-16 ns. ``t_ingress`` is the frame's RX timestamp from the binder.
``t_egress`` is the time of the frame's SFD at port ``e``'s SerDes port, which
MAC TX gives when it selects the frame (see Egress). Both are times of the
local time of day. The delays are the 32-bit unsigned registers of the two
ports, which cover what lies beyond the SerDes ports. The time difference
borrows across 10^9 ns, and its seconds part is 0, 1 or 2 (see Frame
header).

correctionField (frame bytes 8 to 15 of the PTP header, most significant byte
first) is a signed 64-bit value. The sum is taken in signed arithmetic and
saturates at 0x7FFF_FFFF_FFFF_FFFF, and a negative incoming value is added to
like any other. A correctionField that already holds 0x7FFF_FFFF_FFFF_FFFF
stays so.

For UDP/IPv4 and UDP/IPv6 the UDP checksum (frame bytes 40 and 41, or 60 and
61) is updated incrementally from the old and new correctionField words as
RFC 1624 (Computation of the Internet Checksum via Incremental Update) gives,
``HC' = ~(~HC + ~m + m')`` in ones' complement over the four 16-bit words. An
incoming checksum of 0x0000 stays 0x0000, and a nonzero checksum whose update
comes out 0x0000 leaves as 0xFFFF. Every other byte of the frame leaves as it
arrived, and MAC TX appends a new FCS. Frames that are not event frames leave
byte for byte unchanged.

An event frame cannot be corrected, and is dropped and counted in
``CNT_TC_DROP_TS``, when its RX timestamp is invalid or when the time of day
was stepped or set between the capture of its RX timestamp and the cycle MAC
TX selects it. A step is seen as a change of the step epoch. From the frame's
first word on, every step marks every event frame then in the unit, so no
epoch comparison can wrap unseen. A step that lands between the capture and
the first word (the frame is then still in MAC RX and the RX crossing, at most
a few tens of cycles) is found by comparing the epoch of the RX timestamp with
the epoch in force at the first word. Two steps are always further apart than
that, so this one comparison cannot wrap either. A step after the selection
cycle changes nothing in the frame, because both times were taken before it.

Every forwarded frame, event frame or not, that has waited longer than the
maximum residence is dropped and counted in ``CNT_TC_DROP_AGE``. The wait is
counted in ``clk_ref`` cycles from the cycle of its first word on the RX frame
bus, and a frame is too old in a cycle when 16 ns times that count exceeds
``TC_MAX_RESIDENCE.NS`` (reset 1,000,000, values above 999,999,999 act as
999,999,999). The check is made in every cycle in which the frame is the next
to leave, from the cycle after the reader has read its header (see Writer and
reader) up to and including the selection cycle, and a frame that fails it
is dropped at once, without waiting for the egress port. Behind a frame
being sent the header reads can wait for free cycles of the read port, so a
flush in those cycles counts a frame that is already too old as a flush
drop.

Buffer
------

Each direction stores frames in a 2 KB buffer, a 1024 x 16 two-port RAM
(``sq_ram_2p``, an SG13G2 macro in the layout). A stored frame takes two
header words followed by its frame words, one buffer word per frame-bus
word, and frames lie back to back. A frame is written as it arrives, from the
first free word after the frames already stored, and is committed after its
last word only when it is forwarded by the rules above. Otherwise the write
position goes back to where the frame started, so frames that are not
forwarded take no room. A frame that reaches a full buffer, or that ends
while 32 frames are held, is dropped whole and counted in
``CNT_TC_DROP_SPACE``. Nothing is ever forwarded in part.

The buffer holds the burst that the budget asks for. While a maximum-length
host frame occupies the egress port (1,542 bytes on the wire with preamble
and gap, 771 cycles) up to 19 minimum frames (84 bytes on the wire, 60
bytes without FCS) arrive, 608 buffer words with their headers, and all of
them are held and then forwarded in order. The egress drains the buffer only when its own PTP, ESMC and the
arrivals leave it time, so a sustained line-rate PTP stream on top of the
egress port's own traffic fills the buffer, drops forwarded frames (counted)
and holds host frames back.

Egress
------

Frames of one direction leave in arrival order. MAC TX of port ``e`` takes one
frame at a time in the order: the port's own PTP, ESMC, forwarded, host. The
unit offers the oldest stored frame when its checks pass in that cycle, and
MAC TX selects it at a frame boundary. In the selection cycle MAC TX reads the
time of day and adds the fixed distance to the frame's SFD word, the PCS
latency and the 8 ns lane offset, which gives ``t_egress`` exactly as a TX
timestamp would be taken. The unit makes its step and age checks in that same
cycle, so ingress and egress times always come from one timescale. A frame
that has been selected always leaves whole. The new correctionField and
checksum are ready before MAC TX pulls those words (frame word 11 for Layer
2, 20 and 25 for UDP/IPv4, 30 and 35 for UDP/IPv6), because MAC TX cannot
take a pause inside a frame.

Link down, mode change and resets
---------------------------------

While the egress link of a direction is down no frame is stored for it, and
at link down the frames of that direction that have not been selected,
together with the frame being written, are dropped. A commit of boundary
mode does the same for both directions: from the commit cycle nothing is
selected, and every frame stored or being written is dropped, so no forwarded
Sync follows the block's own first Sync. Each such frame that would have been
forwarded is counted in ``CNT_TC_DROP_FLUSH``. A frame already selected by
MAC TX completes (if the link drops under it, MAC TX discards the rest of it
as it does for every source).

``rst_ref`` clears the unit, its buffers and its counters. A reset of the
rx domain of port ``i`` cuts the frame in flight on that port's RX frame bus,
which MAC RX closes with the code error flag, so the frame is not forwarded.
The other direction carries on.

Registers and interrupt
-----------------------

``TC_CTRL.MODE`` and ``TC_MAX_RESIDENCE`` are shadowed global registers. Each
direction, named by its ingress port ``d``, has six counters and the last
residence time (64 bits, in 2^-16 ns, 0 until the first correction, and the
residence itself also when the sum saturated) at
``0x320 + 0x20 * d``, with ``_d`` at the end of each register name
(``CNT_TC_FWD_0``, ``TC_RESIDENCE_HI_1``). In the one-port build these read 0. Because the
residence is read in two halves, software that needs both reads ``HI``, ``LO``
and ``HI`` again. Every drop sets ``IRQ_STATUS.TC_DROP``. Forwarding drops are
not faults of the local time and never enter the event log.

.. list-table::
   :header-rows: 1

   * - counter
     - counts
   * - ``CNT_TC_FWD``
     - frames selected by the egress MAC TX, event frames included
   * - ``CNT_TC_CORRECTED``
     - event frames selected, with their correctionField updated
   * - ``CNT_TC_DROP_SPACE``
     - frames dropped because the buffer or the 32 frame slots were full,
       or because the frame started fewer than three cycles after a
       committed one
   * - ``CNT_TC_DROP_TS``
     - event frames dropped for an invalid RX timestamp or a step
   * - ``CNT_TC_DROP_AGE``
     - frames dropped after the maximum residence
   * - ``CNT_TC_DROP_FLUSH``
     - frames not stored or dropped because the egress link was down or
       boundary mode was committed

Every frame that passes the forwarding rules of the first list, apart from
the egress link and the room in the buffer, ends in exactly one of these
counters: forwarded (``CNT_TC_FWD``) or dropped for one reason. When two
reasons meet, the first that applies in the order flush, space, timestamp,
age is counted.

Accuracy
--------

The residence time is measured with the local time of day, so its error is
the RX timestamp error plus the local rate error times the residence. While
LOCKED the local clock follows the master's rate except for the time loop's
slewing, which moves the phase setpoint by at most ``SLEW_LIMIT`` per Sync
interval. The rate error is therefore at most ``SLEW_LIMIT`` divided by the
Sync interval: 13,107 x 2^-16 ns in 4,096 cycles, or 3.05 ppm, at the reset
values of the test build, which adds up to 3.05 ps per microsecond of
residence. A Sync that waits behind a maximum-length host frame (12.3 us)
can so be off by 38 ps in the worst case. In free run or holdover the rate
error is the VCXO's, up to about 2 ppm, or 2 ns over a 1 ms residence. A
message of another domain is timed with a clock syntonized to this domain's
master, so its residence also carries the rate difference between the two
masters times the residence.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``sq_tc``
     - the unit: two paths (port 0 to 1, port 1 to 0), the cycle counter,
       the step and mode-change detection, the counters
   * - ``sq_tc_path``
     - one direction: writer, buffer, frame count with the step marks,
       reader
   * - ``sq_tc_ingress``
     - classifier and writer on the ingress RX frame bus
   * - ``sq_tc_egress``
     - reader: header and correction word fetch, checks, stream to MAC TX
   * - ``sq_tc_correct``
     - residence, correctionField and checksum pipeline, one 64-bit add per
       stage

Frame header
~~~~~~~~~~~~

A frame stored from buffer address ``start`` takes the words ``start`` to
``start + 1 + ceil(length / 2)``. The next frame starts right after it, so no
start address is kept. The frame's metadata is stored with it: two header
words in front, and four frame words whose contents every forwarded frame
has in common. Words 0 to 2 (the destination address) and word 6 (the
Ethertype) of a forwarded frame are fixed by its transport, so the writer
stores the RX timestamp and the low half of the arrival cycle in their
place, and the reader sends the group address and Ethertype of the
transport there.

.. list-table::
   :header-rows: 1

   * - buffer word
     - bits
     - contents
   * - ``start``
     - 10:0, 12:11, 13, 14, 15
     - ``length``, ``transport``, ``correct``, ``ts_valid``, zero
   * - ``start + 1``
     - 9:0, 15:10
     - ``arrival[25:16]``, zero
   * - ``start + 2`` (frame word 0)
     - 15:0
     - ``ts_frac``
   * - ``start + 3`` (frame word 1)
     - 15:0
     - ``ts_ns[15:0]``
   * - ``start + 4`` (frame word 2)
     - 13:0, 15:14
     - ``ts_ns[29:16]``, ``ts_sec[1:0]``
   * - ``start + 8`` (frame word 6)
     - 15:0
     - ``arrival[15:0]``
   * - ``start + 2 + n``, other ``n``
     - 15:0
     - frame word ``n`` as received

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``length``
     - frame bytes without FCS (60 to 1,522)
   * - ``transport``
     - 0 Layer 2, 1 UDP/IPv4, 2 UDP/IPv6
   * - ``correct``
     - the frame is an event frame
   * - ``ts_valid``, ``ts_sec``, ``ts_ns``, ``ts_frac``
     - RX timestamp: its valid flag, bits 1:0 of its seconds, its
       nanoseconds and fraction
   * - ``arrival``
     - cycle counter in the cycle of the first word, modulo 2^26

Two bits of the seconds are needed. At the largest maximum residence
(999,999,999 ns, counted in cycles of 16 ns) and a positive rate trim, the
time of day can advance by more than one second while a frame waits, so the
seconds of ``t_egress`` and ``t_ingress`` can differ by 2. They never differ
by 3: a frame leaves within 62,500,000 cycles, and the time of day adds at
most 24 ns a cycle (the trim saturates at +8 ns), so at most 1.5 s pass. A
step or set marks every event frame, so for a corrected frame the difference
modulo 4 is the true one. The cycle counter wraps after 2^26 cycles (1.07 s), longer
than the largest maximum residence, and the age is taken modulo 2^26.

The frame words arrive one per cycle, so the write port is busy for the
whole frame, and the header words can only be written after it. The writer
decides on a frame in the cycle after its last word, and for a frame it
commits writes the header words to ``start`` and ``start + 1`` in the next
two cycles, then commits the frame at the end of the second. A frame whose
first word arrives in the decision cycle or in either of the two cycles after
it (fewer than three idle cycles after the last word of a committed frame)
is not stored, because its first words would meet the header writes on the
write port or its start is not yet known, and it is counted in
``CNT_TC_DROP_SPACE`` if it would have been forwarded. MAC RX never delivers
frames that close on the ref side, because its shortest gap between the last
word of one frame and the first word of the next is several cycles longer
(an FCS, an end of packet, an idle and an SFD lie between them).

Beside the buffer each of the 32 frame slots has a step mark, which the
writer's own mark sets at the commit and every step sets in every slot. The
reader takes the mark with the frame.

Writer and reader
~~~~~~~~~~~~~~~~~

Pointers into the buffer have 11 bits, the buffer address and a wrap bit.
The writer owns ``commit_ptr``, the word after the last committed frame, and
writes the frame in progress from there, the two header words first left
free. The reader owns ``release_ptr``, the first word still in use: the
start of the frame being read, or else of the oldest frame held, or
``commit_ptr`` when none is held. The buffer is full for the writer when
``write_ptr - release_ptr`` reaches 1024. ``frame_count`` counts the frames
committed and not yet taken by the reader. The frame held by the reader
counts among the 32 that can wait, so the writer finds no free slot when
``frame_count`` is 31 and the reader holds one.

The reader follows the frames with its own pointer to the start of the next
one, which moves by the frame's two header words and its length. It reads
the buffer through a registered port (one cycle of latency) and has two
stages. The head stage takes the oldest frame with its step mark, reads its
header words and the low arrival word, and from then on makes the checks of
every cycle and drops the frame at once when one fails. For an event frame
it also reads the timestamp words, the checksum word (UDP only) and the four
correctionField words, because the checksum precedes the correctionField in
the UDP transports. It offers the frame while no selected frame is being
sent. At selection the frame moves to the send stage, which gives words 0 to
2 and 6 from the transport and reads the others into a short queue a few
words ahead of MAC TX, a read per word pulled, so that ``valid`` never falls
inside a selected frame. The head stage fetches the next frame in the cycles
the send stage leaves free on the read port, so minimum frames held in the
buffer leave back to back, one every 42 cycles.

``sq_tc_correct`` starts in the cycle after selection and has the new
correctionField five cycles later and the checksum nine cycles later, that
is 6 and 10 cycles after selection, before MAC TX pulls frame word 11 at
selection + 15 at the earliest. A sum below
-2^63, which needs a negative residence, saturates at
0x8000_0000_0000_0000.

Ports of sq_tc
~~~~~~~~~~~~~~

Direction ``d`` runs from ingress port ``d`` to egress port ``1 - d``.
Per-direction and per-port vectors pack index 0 in the low bits.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst``
     - in
     - 1
     - ``clk_ref`` and ``rst_ref``
   * - ``cfg_transparent``
     - in
     - 1
     - transparent mode in force (active ``TC_CTRL.MODE``)
   * - ``cfg_max_residence``
     - in
     - 30
     - active ``TC_MAX_RESIDENCE.NS``
   * - ``cfg_tx_delay``, ``cfg_rx_delay``
     - in
     - 2 x 32
     - active ``TX_DELAY_LOCAL`` and ``RX_DELAY_LOCAL`` of each port
   * - ``tod_epoch``
     - in
     - 4
     - step epoch of the time of day. A change is a step
   * - ``s_rx_valid``, ``s_rx_first``, ``s_rx_last``, ``s_rx_data``,
       ``s_rx_keep``, ``s_rx_status``, ``s_rx_ts``, ``s_rx_ts_epoch``,
       ``s_rx_ts_valid``
     - in
     - 2 x (1, 1, 1, 16, 2, 4, 94, 4, 1)
     - RX frame bus of each port
   * - ``link_up``
     - in
     - 2
     - link of each port, the signal its MAC TX uses
   * - ``m_fwd_valid``, ``m_fwd_ready``, ``m_fwd_data``, ``m_fwd_first``,
       ``m_fwd_last``, ``m_fwd_keep``
     - out (``ready`` in)
     - 2 x (1, 1, 16, 1, 1, 2)
     - forwarded frames to the MAC TX of each port. ``valid`` is low while
       that port's link is down, apart from the rest of a frame already
       selected
   * - ``fwd_select``
     - in
     - 2
     - pulse from MAC TX of each port in the cycle it selects the forwarded
       source
   * - ``fwd_egress_ts``
     - in
     - 2 x 94
     - ``t_egress`` of the frame selected, valid in the cycle after
       ``fwd_select``
   * - ``cnt_clear``
     - in
     - 1
     - clears every counter. An increment in the same cycle is kept, and a
       flush can count several frames in one cycle
   * - ``cnt_fwd``, ``cnt_corrected``, ``cnt_drop_space``, ``cnt_drop_ts``,
       ``cnt_drop_age``, ``cnt_drop_flush``
     - out
     - 2 x 32 each
     - counters of each direction, saturating
   * - ``sts_residence``
     - out
     - 2 x 64
     - last residence time measured in each direction
   * - ``evt_drop``
     - out
     - 1
     - pulse in the cycle after either direction counts a drop, when its
       counter shows it

Ports of sq_tc_path
~~~~~~~~~~~~~~~~~~~

``sq_tc_path`` is one direction, with parameters ``ADDR_W`` (buffer address
bits, 10) and ``SLOTS_LOG2`` (frame slots, 5). ``sq_tc``
derives ``step``, ``cycle`` and ``flush`` once and gives them to both paths.
The counters live in ``sq_tc``, and the path gives their increments. The
last five outputs are for the checkers and do not leave the unit.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst``
     - in
     - 1
     - ``clk_ref`` and ``rst_ref``
   * - ``cfg_transparent``, ``cfg_max_residence``
     - in
     - 1, 30
     - as at ``sq_tc``
   * - ``cfg_tx_delay``, ``cfg_rx_delay``
     - in
     - 32 each
     - ``TX_DELAY_LOCAL`` of the egress port, ``RX_DELAY_LOCAL`` of the
       ingress port
   * - ``egress_link_up``
     - in
     - 1
     - link of the egress port
   * - ``step``
     - in
     - 1
     - pulse, the step epoch changed in this cycle
   * - ``cycle``
     - in
     - 26
     - free-running cycle counter
   * - ``flush``
     - in
     - 1
     - pulse, the egress link fell or boundary mode was committed
   * - ``s_rx_*``
     - in
     - as at ``sq_tc``
     - RX frame bus of the ingress port
   * - ``m_fwd_*``, ``fwd_select``, ``fwd_egress_ts``
     - as at ``sq_tc``
     - as at ``sq_tc``
     - stream to the egress MAC TX
   * - ``inc_fwd``, ``inc_corrected``, ``inc_drop_space``, ``inc_drop_ts``,
       ``inc_drop_age``
     - out
     - 1 each
     - counter increments of this cycle
   * - ``inc_drop_flush``
     - out
     - ``SLOTS_LOG2`` + 2
     - frames dropped by a flush in this cycle. A flush drops every queued
       frame at once
   * - ``residence_valid``, ``residence``
     - out
     - 1, 64
     - pulse with the residence time just added to a correctionField
   * - ``frame_count``
     - out
     - ``SLOTS_LOG2`` + 1
     - frames committed and not yet taken by the reader
   * - ``commit_ptr``, ``release_ptr``
     - out
     - ``ADDR_W`` + 1 each
     - the writer's and the reader's buffer pointers
   * - ``reader_held``
     - out
     - 1
     - the reader holds a frame that has not been selected
   * - ``reader_sending``
     - out
     - 1
     - a selected frame is being read out to MAC TX

MAC TX forwarded source
~~~~~~~~~~~~~~~~~~~~~~~

``sq_mac_tx`` has a fourth frame-bus input, ``s_fwd_*``, taken after ESMC and
before the host. In the cycle in which it selects that input it raises
``fwd_select`` and drives ``fwd_egress_ts``, the time of day of that cycle
plus the cycles from selection to the SFD word, plus ``SQ_PCS_TX_LATENCY``
cycles and 8 ns, with the nanoseconds carried into the seconds. With the link
up the SFD word always follows the selection by the same number of cycles,
so ``fwd_egress_ts`` equals the TX timestamp that MAC TX would take for the
frame.

The SFD word is on MAC TX's ``txd`` exactly 4 cycles after the selection
cycle (three preamble words come first), so

``fwd_egress_ts = tod + (4 + SQ_PCS_TX_LATENCY) x 16 ns + 8 ns = tod + 136 ns``

with ``tod`` of the selection cycle. For example, a frame selected at
``tod`` = 5 s 999,999,900 ns gets ``fwd_egress_ts`` = 6 s 36 ns, with the
fraction of ``tod``. MAC TX registers ``fwd_egress_ts`` in the selection
cycle, and ``sq_tc`` reads it in the cycle after. The step and age checks
stay in the selection cycle, so a step in the cycle after selection no
longer matters to the frame. ``fwd_select`` depends on ``s_fwd_valid``
in the same cycle, and ``s_fwd_valid`` must not depend on ``fwd_select``.
Before selection the unit may lower ``valid`` or offer another frame, and
MAC TX takes nothing from it. After selection ``valid`` must stay high up to
``last``.
