ESMC
====

Each port carries the Ethernet synchronization messaging channel of ITU-T
G.8264 (Distribution of timing information through packet networks, the
clause on the ESMC), with the quality levels (QL) of ITU-T G.781 option I. A
port sends the QL of the frequency that the block puts on its line and
receives the QL of the frequency that its link partner puts on it. The timing
path is the same as without ESMC, with one exception: a port whose received QL
is not acceptable never becomes the recovery port.

``sq_esmc`` sits in ``sq_ptp_port`` beside the frame engine, one per port, in
the ``clk_ref`` domain. It holds the PDU builder, the PDU parser, the received
QL state with its timeout and wait-to-restore timer, the information timer and
the rate limit. The fault manager computes the block QL and logs the ESMC
events, and port selection takes one eligibility bit per port. With every
ESMC enable at its reset value (off) the block behaves as it did before ESMC:
no PDU is sent, every slow-protocol frame goes to the host and every port is
eligible.

Quality levels
--------------

The SSM code is 4 bits wide (``SQ_QL_W``). The rank orders the codes, and a
lower rank is better.

.. list-table::
   :header-rows: 1

   * - QL (option I)
     - SSM code
     - rank
   * - QL-PRC
     - 0x2
     - 0
   * - QL-SSU-A
     - 0x4
     - 1
   * - QL-SSU-B
     - 0x8
     - 2
   * - QL-SEC (QL-EEC1)
     - 0xB
     - 3
   * - QL-DNU
     - 0xF
     - 4
   * - any other code
     - received as it is
     - 4

A received QL is acceptable when it is valid (not FAILED), its rank is below
4 and its rank is not above the rank of ``ESMC_QL.MIN_QL``. A minimum of
QL-DNU or of an unlisted code therefore accepts every listed code except
QL-DNU, and never accepts QL-DNU.

PDU format
----------

Every PDU is 60 bytes before the FCS, 30 words on the frame bus, all with
``keep`` 2'b11. Bytes are numbered from the first byte of the destination
address.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
     - value sent
   * - 0 to 5
     - destination
     - 01-80-C2-00-00-02 (slow protocols)
   * - 6 to 11
     - source
     - the port's MAC address (``MAC_HI``, ``MAC_LO``)
   * - 12, 13
     - Ethertype
     - 0x8809
   * - 14
     - slow protocol subtype
     - 0x0A
   * - 15 to 17
     - ITU-OUI
     - 00-19-A7
   * - 18, 19
     - ITU subtype
     - 0x0001
   * - 20
     - version and flags
     - version 1 in bits 7:4, event flag in bit 3, bits 2:0 zero
   * - 21 to 23
     - reserved
     - zero
   * - 24
     - QL TLV type
     - 0x01
   * - 25, 26
     - QL TLV length
     - 0x0004
   * - 27
     - SSM code
     - zero in bits 7:4, the transmit QL in bits 3:0
   * - 28
     - extended QL TLV type
     - 0x02, when ``ESMC_CTRL.EXT_TLV`` is set
   * - 29, 30
     - extended QL TLV length
     - 0x0014
   * - 31
     - enhanced SSM code
     - see extended QL TLV below
   * - 32 to 39
     - SyncE clock identity of the originator
     - see below
   * - 40
     - flags
     - bit 0 mixed EEC/eEEC, bit 1 partial chain, other bits zero
   * - 41
     - number of cascaded eEECs
     - see below
   * - 42
     - number of cascaded EECs
     - see below
   * - 43 to 47
     - reserved
     - zero
   * - 48 to 59
     - padding
     - zero (from byte 28 on when the extended TLV is off)

Multi-byte fields are sent most significant byte first. The builder takes a
snapshot of every field in the cycle it accepts a request (the transmit QL,
the event flag, the MAC address, the extended TLV enable and every field of
the extended TLV), so a PDU is never a mix of values from two cycles.

Transmit
--------

The transmit QL of a port is QL-DNU while the port is the recovery port
(``recovery_valid`` high and ``recovery_port`` equal to the port, which is the
case exactly while the port is UNCALIBRATED or SLAVE). Otherwise it is the
block QL from the fault manager:

.. list-table::
   :header-rows: 1

   * - sequencer stage
     - block QL
   * - LOCKED with the locked port (``ref_port``) eligible and its received
       QL valid
     - the received QL of the locked port
   * - LOCKED with the locked port eligible and its ``RX_ENABLE`` and
       ``QUALIFY`` clear
     - ``ESMC_QL.LOCKED_QL``
   * - LOCKED with the locked port eligible, its ``RX_ENABLE`` set and its
       QL FAILED, LOCKED with the locked port eligible, its ``RX_ENABLE``
       clear and ``QUALIFY`` set, LOCKED with the locked port not eligible
       (the sequencer is about to leave LOCKED), HOLDOVER, or an acquiring
       stage with the frequency memory valid
     - ``ESMC_QL.HOLDOVER_QL``
   * - FREE_RUN, or an acquiring stage without a valid frequency memory
     - ``ESMC_QL.FREE_RUN_QL``

The locked port is the port the sequencer locked on. A change of recovery
port takes the sequencer out of LOCKED first, so the block QL never carries
the received QL of a port that the loops do not follow.

The locked QL is meant for a locked port that receives no ESMC at all. A
locked port with ``RX_ENABLE`` set whose QL has failed (after a receive
timeout, or because its link or PCS sync has dropped) gives the holdover
QL, because we no longer know the quality of the frequency we follow. For
example, when the link of the locked port drops, ``sq_esmc`` fails the QL
one cycle later while the sequencer can stay LOCKED for a few more cycles
until it sees the link down. The block QL then goes from the received QL
straight to the holdover QL and never shows the locked QL in between, so
the other ports send no needless event PDU.

The eligibility of a port changes one cycle after the received QL it is
judged from, so the fault manager registers the received QL, its valid flag,
``RX_ENABLE`` and ``QUALIFY`` once before the table. In every cycle the
table then sees a received QL together with the eligibility judged from it.
The locked QL also needs ``QUALIFY`` clear, because ``RX_ENABLE`` reaches
the table one cycle ahead of the eligibility that follows from it (fault
manager description, Block QL). When the QL of a qualified locked port
falls (for example to QL-DNU), the block QL keeps the old QL for the cycle in which the new one
arrives and then takes the holdover QL while the sequencer leaves LOCKED.
The fallen QL never leaves the block, because a qualified clock downstream
would take even a transient QL-DNU as a fault and fail over. With
qualification off a port is always eligible and the block QL passes on any
valid QL the locked port receives, QL-DNU included.

The block QL is registered in the fault manager and the transmit QL in
``sq_esmc``, so a change reaches the transmit QL two cycles after the stage,
the frequency memory flag or the eligibility of the locked port changes,
and three cycles after its received QL or its ``RX_ENABLE`` changes.

A commit takes effect at a PPS tick. The MAC address, the clock identity and
``EXT_TLV`` are in force from the cycle after the tick, but a new value of
``ESMC_QL`` reaches the transmit QL only in the third cycle after it, through
those two registers. The builder therefore takes no request in the tick cycle
and the two cycles after it, and a request waiting then is taken in the third
cycle with every field of the new commit. For example, a commit that changes
``FREE_RUN_QL`` from QL-SEC to QL-PRC together with ``MAC_LO`` gives one PDU at
that tick, an event PDU with QL-PRC and the new address, even when host
frames hold it on the line for a few hundred cycles.

The ESMC timers (the information timer, the rate-limit period, the receive
timer and the wait-to-restore counter) count PPS periods, and a tick made by
a jump of the time of day is not one. A forward jump fires ``pps_tick`` at
once, as the PPS section of the time of day description says, and
``pps_out`` shows no new edge when the jump falls inside a pulse. A slave
makes such a jump with its coarse set, a few hundred cycles after it becomes
UNCALIBRATED. With the parameter ``PPS_PERIOD_NS`` set, ``sq_esmc`` counts a
tick only when at least half a period (``PPS_PERIOD_NS``/32 cycles) has
passed since the last tick it counted, and the first tick after reset always
counts. With ``PPS_PERIOD_NS`` at 0 it counts every tick. The builder holds
requests at every tick, counted or not, because commits land on all of them.
For example, with a 4,000-cycle period, a slave that sends its QL-DNU event
PDU 124 cycles after a tick and coarse-sets its time 247 cycles after it
sends no information PDU at the jump. Its next information PDU leaves at the
next tick, on the grid that the jump has moved.

A port with ``ESMC_CTRL.TX_ENABLE`` set sends:

* the first PDU as soon as the link is up (or ``TX_ENABLE`` becomes set while
  it is up), an information PDU,
* an information PDU when ``ESMC_TIMERS.INTERVAL`` PPS ticks have passed since
  the last PDU was accepted (an interval of 0 is taken as 1),
* an event PDU (event flag set) as soon as the transmit QL differs from the
  QL of the last PDU accepted, which also restarts the information timer.

Nothing is sent while the link is down, and a request waiting when the link
drops is cancelled. A PDU is counted and the rate limit charged when the MAC
accepts its first word. No port sends more than 10 PDUs between two PPS
ticks, and the count of a period is kept across a link drop. The first nine may carry anything, and the tenth only an event PDU
whose transmit QL is QL-DNU, so a port that becomes the recovery port always
announces QL-DNU at once. A request that the limit holds back waits for the
next PPS tick and then leaves with the transmit QL current at that moment, so
the last PDU always carries the current QL.

MAC TX takes the PDUs on a third frame-bus input, ``s_esmc_*``, without a tag,
and chooses at frame boundaries only: PTP first, then ESMC, then the host. A
PTP event frame waits at most for one frame already on the line, as before,
and keeps its SFD timestamp. A PDU whose first word MAC TX has taken is
counted even when the link falls before it leaves whole and MAC TX discards
or cuts it, and ``CNT_TX_DROP_LINK`` never counts a PDU, because it counts
host frames only.

Extended QL TLV
---------------

When ``EXT_TLV`` is set every PDU of the port carries the extended QL TLV.
The block forwards the TLV of the locked port, counting itself as one more
eEEC, while the block QL is the locked port's received QL and that port's
last accepted PDU carried a valid extended TLV. Otherwise it originates its
own TLV.

.. list-table::
   :header-rows: 1

   * - field
     - forwarded
     - originated
   * - enhanced SSM code
     - as received
     - 0x22 (QL-eEEC) when the transmit QL is QL-SEC (0xB), otherwise 0xFF
   * - clock identity
     - as received
     - ``CLOCK_ID_HI``, ``CLOCK_ID_LO``
   * - flags
     - as received
     - 0
   * - cascaded eEECs
     - received count plus 1, held at 255
     - 1
   * - cascaded EECs
     - as received
     - 0

A port that sends QL-DNU always sends the originated TLV, with enhanced
code 0xFF.

The fault manager marks the cycles in which the block QL is the locked
port's received QL with ``block_from_rx``, a register beside ``block_ql``.
``sq_ptp_top`` takes ``sts_rx_ext_valid`` and the TLV fields of every port
through one register, which meets the eligibility as the received QL does
in the fault manager, selects the locked port and registers the result
again, as the fault manager does for ``block_ql``. ``fwd_valid`` is
``block_from_rx`` with the registered ``sts_rx_ext_valid``. The TLV and the
QL of one PDU therefore reach ``sq_esmc`` in the same cycle, from the same
port. Inside ``sq_esmc`` the forwarded TLV passes one more register, beside
the transmit QL register, so the builder's snapshot pairs the transmit QL and
the TLV of the same cycle. When the locked port's QL falls or fails, forwarding stops in the
cycle in which the block QL leaves the received QL, so the TLV of a port
never travels beside the holdover QL.

Receive
-------

The parser watches the port's RX frame bus beside the PTP parser. With
``ESMC_CTRL.RX_ENABLE`` clear it does nothing, and every slow-protocol frame
goes to the host as before. With it set, a frame is an accepted PDU when all
of these hold:

* the MAC status is clean,
* the destination is 01-80-C2-00-00-02,
* the Ethertype is 0x8809 and the subtype 0x0A,
* the OUI is 00-19-A7 and the ITU subtype 0x0001,
* the version (byte 20, bits 7:4) is 1,
* bytes 24 to 26 are a QL TLV of type 0x01 and length 4, and the frame holds
  byte 27.

Byte 27 bits 3:0 are the received QL. When bytes 28 to 30 are type 0x02 and
length 20 and the frame holds byte 47, the extended TLV is read. A TLV of any
other type or length after the QL TLV is ignored and the PDU is still
accepted, without an extended TLV. The event flag and the reserved bits are
not checked.

A frame whose bytes 12 to 14 are 0x88, 0x09, 0x0A but which is not an accepted
PDU is a format error. It goes to the host and is counted in
``CNT_ESMC_FORMAT_ERR``. This includes a bad CRC and a runt that still hold
byte 14. Frames of other slow protocols go to the host and are not counted.

An accepted PDU is consumed. ``sq_esmc`` raises ``rx_accept`` for one cycle
exactly two cycles after the frame's last word, in the cycle of the frame
engine's ``host_fwd_valid``, and the port drives ``host_fwd`` low for that
frame. Every frame still gets exactly one host decision.

Received QL state
-----------------

The received QL is FAILED after reset, while ``RX_ENABLE`` is clear, while the
link is down or the PCS is out of sync, and after a receive timeout. It
becomes valid with the code of the first accepted PDU and follows every
accepted PDU after that. The receive timer counts PPS ticks since the last
accepted PDU and restarts at each one. When it reaches ``ESMC_TIMERS.TIMEOUT``
(0 is taken as 1) the QL fails. With the reset value of 5 the QL fails
between 4 and 5 PPS periods after the last PDU. A failed QL keeps the code of
the last accepted PDU in ``sts_rx_ql`` (0 after reset), so the data word of an
event tells which code failed.

Eligibility
-----------

With ``ESMC_CTRL.QUALIFY`` clear a port is always eligible. With it set, the
port is eligible when its received QL is acceptable and has been acceptable
for ``ESMC_TIMERS.WAIT_TO_RESTORE`` PPS ticks. The wait-to-restore counter
counts PPS ticks while the QL is acceptable, whether or not qualification is
on, and restarts at 0 whenever it is not, so a wait of N ticks ends between
N - 1 and N PPS periods after the QL became acceptable. Eligibility falls in
the cycle after the received QL stops being acceptable.

Port selection leaves the foreign masters of an ineligible port out of Ebest.
Each port decides on the best of the eligible ports and itself, so an
ineligible port takes the decision it would take if it were eligible. Where
that gives it UNCALIBRATED or SLAVE, it takes PASSIVE, so it neither recovers
from that master nor sends it Sync and Announce. Every change of a port's
eligibility starts a new state decision at once. A recovery port that loses
eligibility goes to PASSIVE in the next cycle outside a comparison run, even
when it is eligible again by then, and the decision started by the change
places the recovery port. When the recovery port loses eligibility, the
fault manager treats it as a loss of reference in the same cycle and keeps
that port unusable until port selection has moved off it, and the block
fails over to the best eligible port or goes to holdover, as for a master
loss. A nonzero wait-to-restore adds its length to a re-lock.

Events and interrupt
--------------------

Three changes are faults in the event log, with the port in the record:

.. list-table::
   :header-rows: 1

   * - code
     - name
     - when
   * - 0x24
     - ESMC_TIMEOUT
     - the receive timer fails a valid QL
   * - 0x25
     - ESMC_QL_FALL
     - with ``QUALIFY`` set, an accepted PDU turns an acceptable QL into one
       that is not acceptable (QL-DNU or below the minimum)
   * - 0x26
     - ESMC_INELIGIBLE
     - the recovery port loses eligibility, for any reason

The data word of all three is the same: bits 3:0 the new received QL, bit 4
set when the new QL is valid, bits 11:8 the old received QL, bit 12 set when
the old QL was valid, bit 16 the new eligibility and bit 17 the old. The
faults that one change causes (a timeout of the recovery port's QL, for
example, which also costs its eligibility) are raised together with one data
word, which gives the QL and the eligibility before the change and after it.
Every other change of a port's received QL, of its validity or of its eligibility
sets ``IRQ_STATUS.QL_CHANGE``, and so do the three faults. The first PDU after
link up, a change between acceptable codes and any change on a port without
qualification other than a receive timeout therefore never write the log.

A port raises ESMC_INELIGIBLE only when it is the recovery port
(``is_recovery`` high) in the cycle before its eligibility falls. That is the
first cycle in which ``sts_rx_ql`` and ``sts_rx_valid`` show the received QL
that costs the eligibility, or the first cycle in which a new ``MIN_QL`` or
``QUALIFY`` is in force. The value of ``is_recovery`` in the other cycles does not count.
For example, when ``link_up`` of a qualified recovery port falls in cycle 0,
the received QL fails in cycle 1, and the eligibility, ``ql_change`` and the
event follow in cycle 2. The event is logged when ``is_recovery`` is still high
in cycle 1, so a port that stops being the recovery port in cycle 0 or 1 logs
nothing and one that stops in cycle 2 or later logs 0x26. A PDU with QL-DNU and
a receive timeout behave in the same way, with cycle 0 the cycle of
``rx_accept`` or of the PPS tick. At the block level the record of a link drop
therefore depends on whether port selection has already moved off the port.

Counters
--------

.. list-table::
   :header-rows: 1

   * - counter
     - counts
   * - ``CNT_ESMC_TX_INFO``
     - information PDUs accepted by the MAC
   * - ``CNT_ESMC_TX_EVENT``
     - event PDUs accepted by the MAC
   * - ``CNT_ESMC_RX``
     - accepted PDUs
   * - ``CNT_ESMC_FORMAT_ERR``
     - format errors
   * - ``CNT_ESMC_TIMEOUT``
     - receive timeouts

Pipeline and corner cases
-------------------------

``sq_esmc`` is made of four modules, each in the ``clk_ref`` domain.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``sq_esmc_rx``
     - parser. It compares each header word with its fixed value as it passes
       and keeps only the QL and the extended TLV fields, so the verdict of a
       frame is a few registered flags
   * - ``sq_esmc_state``
     - received QL, receive timer, wait-to-restore, eligibility, events
   * - ``sq_esmc_tx``
     - transmit QL, information timer, rate limit, requests to the builder
   * - ``sq_esmc_build``
     - snapshot and the 30-word table of the PDU

Every decision rests on registers, so each effect shows a fixed number of
cycles after its cause. The table counts from the cycle in which the cause is
on the unit's inputs, with the TX bus idle and ``m_tx_ready`` high where a
PDU is concerned.

.. list-table::
   :header-rows: 1

   * - cause
     - effect
     - cycles later
   * - last word of a frame
     - ``rx_accept``
     - 2
   * - ``rx_accept``
     - ``sts_rx_ql``, ``sts_rx_valid`` and the extended TLV status show the PDU
     - 1
   * - ``link_up`` or ``rx_sync`` low, ``RX_ENABLE`` clear
     - ``sts_rx_valid`` low
     - 1
   * - PPS tick that ends the receive timeout
     - ``sts_rx_valid`` low
     - 1
   * - any change of ``sts_rx_ql`` or ``sts_rx_valid``, of the minimum QL or
       of ``QUALIFY``
     - ``sts_eligible``, and ``ql_change`` and the events of that change
     - 1
   * - PPS tick that ends the wait-to-restore
     - ``sts_eligible`` high
     - 1
   * - ``link_up`` high with ``TX_ENABLE`` set, or ``TX_ENABLE`` set with the
       link up
     - first word of the first PDU
     - 2
   * - ``sts_rx_ql``, ``sts_rx_valid`` or the extended TLV status of the
       locked port, or its ``RX_ENABLE``
     - ``block_ql``, ``block_from_rx``, ``fwd_valid`` and ``fwd_*`` at the
       inputs of every port
     - 2
   * - stage or ``freq_mem_valid`` of the sequencer, or ``sts_eligible`` of
       the locked port
     - ``block_ql``, ``block_from_rx`` and ``fwd_valid``
     - 1
   * - ``block_ql`` or ``is_recovery``
     - ``sts_tx_ql``
     - 1
   * - ``fwd_valid`` or ``fwd_*``
     - the forwarded TLV that the builder takes, beside ``sts_tx_ql``
     - 1
   * - ``block_ql`` or ``is_recovery`` that changes the transmit QL
     - first word of the event PDU
     - 3
   * - PPS tick that makes an information PDU due, or frees a held request
     - first word of that PDU
     - 5

A request that falls in a PPS tick cycle or in one of the two cycles after it
is taken in the third cycle after the tick, and its first word is on the bus
in the fifth.

The parser takes ``RX_ENABLE`` as it is in the cycle after the last word,
and it counts format errors only while ``RX_ENABLE`` is set. A PDU accepted
while the link is down or the PCS is out of sync is consumed and counted in
``CNT_ESMC_RX``, but it leaves the received QL FAILED. The fields of
``ESMC_RX_EXT`` and ``ESMC_RX_ID_*`` are those of the last extended TLV
accepted, and ``sts_rx_ext_valid`` tells whether they came with the last PDU.

A PPS tick in the cycle of ``rx_accept`` is not counted by the receive timer,
which the PDU restarts. The wait-to-restore counter does not count a tick at
which the QL stops being acceptable, so a wait never ends in the cycle in
which the QL fails. The faults of one change are raised together with
``ql_change``, in the cycle in which ``sts_eligible`` takes its new value.

A PDU counts as sent when MAC TX takes its first word. In that cycle the
counter and the rate limit are charged, the information timer restarts, and
the QL of the last PDU becomes the QL this PDU carries, taken from the
builder's snapshot. A PPS tick opens the new period in its own cycle, so a
PDU whose first word is taken in the cycle of a tick counts in the new
period, and the information timer does not count a tick in the cycle in which
a PDU starts.

The first PDU after link up is an information PDU even when the transmit QL
changes before it leaves, because no event is due before the first PDU. A PDU
that the builder accepted before the link dropped leaves whole and is
counted, as MAC TX discards it, and it never stands for the first PDU of the
next link up. For example, a link that comes up in cycle 0 and drops in
cycle 1 still gets its PDU on the bus from cycle 2, and when it comes up
again in cycle 2 a second PDU follows the first. A PDU accepted before
``TX_ENABLE`` is cleared is treated in the same way. It leaves whole and is
counted, and when ``TX_ENABLE`` is set again the port still sends a first
PDU of its own.

The transmit QL register loads during reset as well. Its inputs come from
the fault manager and the port state, which are reset in the same domain, so
``TX_QL`` still reads QL-SEC after reset, and a PDU requested in the first
cycle after reset carries the block QL of that moment.

Unit ports
----------

``sq_esmc`` runs on ``clk_ref`` with ``rst_ref``. Its parameter
``PPS_PERIOD_NS`` is the PPS period of the block, the parameter of the same
name of ``sq_ptp_top``. It defaults to 0, which counts every PPS tick.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``cfg_tx_enable``, ``cfg_rx_enable``, ``cfg_qualify``,
       ``cfg_ext_enable``
     - in
     - 1 each
     - the port's ``ESMC_CTRL`` in force
   * - ``cfg_mac_addr``
     - in
     - 48
     - source address
   * - ``cfg_clock_identity``
     - in
     - 64
     - originator identity of the extended TLV
   * - ``cfg_interval``, ``cfg_timeout``
     - in
     - 8 each
     - ``ESMC_TIMERS`` in force
   * - ``cfg_wait_to_restore``
     - in
     - 16
     - ``ESMC_TIMERS.WAIT_TO_RESTORE`` in force
   * - ``cfg_min_ql``
     - in
     - 4
     - ``ESMC_QL.MIN_QL`` in force
   * - ``pps_tick``
     - in
     - 1
     - internal PPS tick
   * - ``link_up``, ``rx_sync``
     - in
     - 1 each
     - PCS status of the port
   * - ``is_recovery``
     - in
     - 1
     - the port is the recovery port
   * - ``block_ql``
     - in
     - 4
     - from the fault manager
   * - ``fwd_valid``, ``fwd_essm``, ``fwd_identity``, ``fwd_flags``,
       ``fwd_eeec``, ``fwd_eec``
     - in
     - 1, 8, 64, 8, 8, 8
     - extended TLV to forward, from the locked port and in step with
       ``block_ql``
   * - ``s_rx_*``
     - in
     - frame bus
     - the port's RX bus from the MAC (``valid``, ``first``, ``last``,
       ``data``, ``keep``, ``status``)
   * - ``rx_accept``
     - out
     - 1
     - the frame that ended two cycles ago is an accepted PDU
   * - ``m_tx_*``
     - out
     - frame bus
     - PDUs to MAC TX (``valid``, ``ready``, ``data``, ``first``, ``last``,
       ``keep``)
   * - ``sts_rx_ql``, ``sts_rx_valid``
     - out
     - 4, 1
     - received QL and its validity
   * - ``sts_eligible``
     - out
     - 1
     - eligibility
   * - ``sts_tx_ql``
     - out
     - 4
     - transmit QL
   * - ``sts_rx_ext_valid``, ``sts_rx_essm``, ``sts_rx_identity``,
       ``sts_rx_flags``, ``sts_rx_eeec``, ``sts_rx_eec``
     - out
     - 1, 8, 64, 8, 8, 8
     - extended TLV of the last accepted PDU. ``sts_rx_ext_valid`` is low
       when that PDU had none or the QL is not valid
   * - ``ql_change``
     - out
     - 1
     - pulse on every change of ``sts_rx_ql``, ``sts_rx_valid`` or
       ``sts_eligible``
   * - ``evt_timeout``, ``evt_ql_fall``, ``evt_ineligible``,
       ``evt_data``
     - out
     - 1, 1, 1, 32
     - fault pulses and their common data word
   * - ``cnt_clear``, ``cnt_tx_info``, ``cnt_tx_event``, ``cnt_rx``,
       ``cnt_format_err``, ``cnt_timeout``
     - in, out
     - 1, 32 each
     - counters, saturating

Changes to the other units
--------------------------

.. list-table::
   :header-rows: 1

   * - unit
     - change
   * - ``sq_mac``
     - third TX input ``s_esmc_*`` (``valid``, ``ready``, ``data``,
       ``first``, ``last``, ``keep``), chosen after ``s_ptp_*`` and before
       ``s_host_*``, accepted and discarded while the link is down like the
       others
   * - ``sq_ptp_port``
     - places ``sq_esmc`` with ``PPS_PERIOD_NS`` from ``sq_ptp_top``, drives
       ``host_fwd`` low when ``rx_accept`` is high,
       and passes the ESMC configuration, status, events and its five
       counters (after ``CNT_RX_IP6_ERR`` in the port register order)
   * - ``sq_port_sel``
     - input ``eligible[NUM_PORTS-1:0]``, used as described under
       eligibility
   * - ``sq_fault_mgr``
     - inputs ``cfg_locked_ql``, ``cfg_holdover_ql``, ``cfg_free_run_ql``,
       per port ``esmc_rx_ql``, ``esmc_rx_valid`` (valid and ``RX_ENABLE``
       set), ``cfg_esmc_rx_enable`` (``ESMC_CTRL.RX_ENABLE`` in force),
       ``cfg_esmc_qualify`` (``ESMC_CTRL.QUALIFY`` in force),
       ``esmc_ql_change``, ``evt_esmc_timeout``, ``evt_esmc_ql_fall``,
       ``evt_esmc_ineligible`` and ``evt_esmc_data``, and outputs
       ``block_ql`` and ``block_from_rx``. ``evt_esmc_ineligible`` of the recovery port also enters
       the sequencer as a master loss of that port, and each of the three
       events sets ``IRQ_STATUS.QL_CHANGE`` by itself
   * - ``sq_regs``
     - the ESMC registers of the register tables, and ``IRQ_STATUS.QL_CHANGE``
   * - ``sq_ptp_top``
     - ``is_recovery`` per port, and the forwarded extended TLV taken from the
       locked port's ``sts_rx_*`` through two registers while
       ``block_from_rx`` is high

Verification
------------

The tests in ``dv/tests/esmc`` run ``sq_esmc`` against the port model of
``sqmodel/esmc.py`` in lockstep, with ``sq_esmc_checker`` bound in every run.
Each entry has its own test module and seed.

.. list-table::
   :header-rows: 1

   * - entry
     - tests
     - checks
   * - ``esmc_rx``
     - ``parser_cases_each``, ``extended_tlv_fields``, ``random_line_rate``,
       ``reset_mid_pdu``
     - every acceptance rule alone, the extended TLV fields, 400 random
       frames at line rate, and a reset in the middle of a PDU
   * - ``esmc_state``
     - ``failed_at_reset_then_valid``, ``receive_timeout``,
       ``link_and_sync_fail_at_once``, ``eligibility_and_wait_to_restore``,
       ``fault_events``, ``counter_clear_with_accept``, ``random_lockstep``,
       ``rx_enable_clear_timing``, ``recovery_judged_before_the_fall``
     - the received QL with its timeout, link and ``RX_ENABLE`` failures,
       eligibility and the wait-to-restore time, the three fault events and
       the counters, cycle by cycle against the model
   * - ``esmc_tx``
     - ``pdu_bytes_against_model``, ``first_pdu_timers_and_events``,
       ``rate_limit``, ``link_drops``, ``link_drop_after_acceptance``,
       ``reset_mid_pdu``, ``snapshot_at_acceptance``, ``commit_at_tick``,
       ``random_lockstep``
     - every PDU byte, tshark's reading of the PDUs it knows, the
       information and event PDUs, the rate limit of ten PDUs per period
       with the tenth kept for QL-DNU, link drops and resets, and PDUs built
       wholly from the old or wholly from the new configuration
   * - ``esmc_jump``
     - ``early_tick_information_pdu``, ``early_tick_rate_limit``
     - with ``PPS_PERIOD_NS`` 32,000, a tick brought early by a jump of the
       time of day starts no second information PDU and no new period of
       the rate limit
