Interface
=========

The top level is ``sq_ptp_top``. The ordinary clock (OC) and the boundary clock
(BC) are the same source with ``NUM_PORTS`` set to 1 or 2. The test build
changes parameters only.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - product (OC and BC)
     - test build
     - meaning
   * - ``NUM_PORTS``
     - 1 (OC), 2 (BC)
     - 1 or 2
     - number of 1000BASE-X ports
   * - ``DMTD_LOG2N``
     - 14
     - 8
     - log2 of the DDMTD divisor N. The helper clock runs at 62.5 MHz x N/(N+1)
   * - ``PPS_PERIOD_NS``
     - 1,000,000,000
     - 64,000
     - PPS period, must divide 10^9 and be a multiple of 16
   * - ``SYNC_INTERVAL_RESET``
     - 62,500,000
     - 4,096
     - reset value of the Sync interval register, in ``clk_ref`` cycles
   * - ``LOG_SYNC_INTERVAL_RESET``
     - 0
     - -14
     - reset value of the logMessageInterval sent in Sync and Follow_Up
   * - ``ANNOUNCE_INTERVAL_RESET``
     - 125,000,000
     - 16,384
     - reset value of the announce interval register, in cycles
   * - ``LOG_ANNOUNCE_INTERVAL_RESET``
     - 1
     - -12
     - reset value of the logMessageInterval sent in Announce
   * - ``ANNOUNCE_TIMEOUT_RESET``
     - 3
     - 3
     - announce receipt timeout, in announce intervals
   * - ``LINK_TIMER_CYCLES``
     - 625,000
     - 1,024
     - Clause 37 link_timer (10 ms in the product)
   * - ``HELPER_KP_RESET``, ``HELPER_KI_RESET``, ``MAIN_KP_RESET``,
       ``MAIN_KI_RESET``, ``TIME_KP_RESET``, ``TIME_KI_RESET``
     - product gain set
     - scaled gain set
     - reset values of the loop gain registers, signed Q8.24. The values of
       each build are in its file list
   * - ``SLEW_LIMIT_RESET``
     - 524,287
     - 13,107
     - reset value of ``SLEW_LIMIT``
   * - ``DEGLITCH_THR_RESET``
     - 512
     - 16
     - reset value of ``DEGLITCH_THR``
   * - ``FREQ_MEM_LOG2``
     - 12
     - 6
     - log2 of the number of main DAC codes averaged by the frequency memory

Three reset values of the register tables are not parameters. They are worked
out from the parameters above, with N the DDMTD divisor.

.. list-table::
   :header-rows: 1

   * - reset value
     - product
     - test build
     - rule
   * - ``HELPER_TIMEOUT_RESET``
     - 1,048,640
     - 16,448
     - 64 x (N + 1) cycles
   * - ``MAIN_TIMEOUT_RESET``
     - 2,097,280
     - 32,896
     - 128 x (N + 1) cycles
   * - ``TIME_TIMEOUT_RESET``
     - 1,125,000,000
     - 253,952
     - (16 + ceil(9 x 2^16 / ``SLEW_LIMIT_RESET``)) x
       ``SYNC_INTERVAL_RESET`` cycles, with ``SLEW_LIMIT_RESET`` taken as
       524,287 above that value and as 1 at 0

Ports
-----

All per-port vectors pack port 0 in the low bits. ``[P]`` stands for
``[NUM_PORTS-1:0]``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - clock
     - description
   * - ``clk_ref``
     - in
     - 1
     -
     - 62.5 MHz reference clock from the main VCXO
   * - ``rst_ref``
     - in
     - 1
     - ``clk_ref``
     - synchronous reset of the ref domain, active high
   * - ``clk_rx``
     - in
     - [P]
     -
     - recovered clock of each port, running also while the link is down
   * - ``rst_rx``
     - in
     - [P]
     - ``clk_rx[p]``
     - synchronous reset of each rx domain
   * - ``clk_dmtd``
     - in
     - 1
     -
     - DDMTD helper clock, 62.5 MHz x N/(N+1)
   * - ``rst_dmtd``
     - in
     - 1
     - ``clk_dmtd``
     - synchronous reset of the dmtd domain
   * - ``rst_por``
     - in
     - 1
     -
     - power-on reset of the clock-domain crossings, active high,
       asynchronous to every clock
   * - ``serdes_tx_data``
     - out
     - 20 x P
     - ``clk_ref``
     - TX word, bit 0 first on the line, lane 0 in bits 9:0
   * - ``serdes_rx_data``
     - in
     - 20 x P
     - ``clk_rx[p]``
     - RX word, bit 0 the earliest received
   * - ``serdes_rx_bitslip``
     - out
     - [P]
     - ``clk_rx[p]``
     - one-cycle pulse, moves the RX word boundary by one bit
   * - ``main_dac_sclk``, ``main_dac_mosi``, ``main_dac_cs_n``
     - out
     - 1 each
     - ``clk_ref``
     - SPI to the main VCXO DAC
   * - ``helper_dac_sclk``, ``helper_dac_mosi``, ``helper_dac_cs_n``
     - out
     - 1 each
     - ``clk_ref``
     - SPI to the helper oscillator DAC
   * - ``pps_out``
     - out
     - 1
     - ``clk_ref``
     - pulse per second
   * - ``ext_event_in``
     - in
     - 1
     - async
     - external event, stamped on its rising edge. To be stamped once for
       certain it must stay high for more than one ``clk_ref`` cycle
       (16 ns) and then low for more than one cycle, each plus the setup
       and hold time of a flop. A shorter high pulse is either stamped once
       or not seen at all, and a shorter low gap can merge two pulses into
       one event
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - ``clk_ref``
     - APB3 control
   * - ``s_apb_paddr``
     - in
     - 12
     - ``clk_ref``
     - byte address, bits 1:0 ignored
   * - ``s_apb_pwdata``, ``s_apb_prdata``
     - in, out
     - 32
     - ``clk_ref``
     - APB write and read data
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1 each
     - ``clk_ref``
     - transfer done, error on an unmapped address
   * - ``irq``
     - out
     - 1
     - ``clk_ref``
     - interrupt, active high level
   * - ``s_axis_tdata``, ``s_axis_tkeep``, ``s_axis_tlast``, ``s_axis_tdest``
     - in
     - 32, 4, 1, 1
     - ``clk_ref``
     - host TX frames
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1 each
     - ``clk_ref``
     - host TX handshake
   * - ``m_axis_tdata``, ``m_axis_tkeep``, ``m_axis_tlast``, ``m_axis_tdest``
     - out
     - 32, 4, 1, 1
     - ``clk_ref``
     - host RX frames
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1 each
     - ``clk_ref``
     - host RX handshake

SerDes
------

The SerDes sits outside the block and runs at 1.25 GBd. Its TX side samples
``serdes_tx_data[p]`` on every rising edge of ``clk_ref`` and sends bit 0
first. Each lane is one 10-bit code group ``abcdeifghj`` with ``a`` in the low
bit. Its RX side drives ``serdes_rx_data[p]`` after each rising edge of
``clk_rx[p]``, and the block samples it on the next rising edge.

While ``rst_ref`` is high, every port sends idle, so the link partner keeps
code-group synchronization and counts no errors. Each word is ``/I2/``
(K28.5 in lane 0, D16.2 in lane 1) sent from negative running disparity,
which it leaves negative (IEEE 802.3, Clause 36, idle ordered sets). The only
exception is the first word of a reset that follows a word ending with
positive running disparity, which is ``/I1/`` (K28.5, D5.6) instead. After
the reset the transmitter carries on from negative running disparity. A
reset in the middle of a frame cuts it with no end delimiter, so the partner
sees idle where the frame would go on and its CRC check drops the frame.

A pulse on ``serdes_rx_bitslip[p]`` moves the word boundary one bit later in
the received stream. The SerDes counts the pulses modulo 20 and keeps the
count across a loss of signal and a new link-up. It restarts the count, and
returns the boundary to no slip, only while ``rst_rx[p]`` is asserted, so the
system must reset the SerDes receiver with the port's rx domain. With ``k``
pulses counted, a bit that would sit at position ``j`` with no slip sits at
position ``j + k`` (wrapping into the next word). The words of the 16 cycles
that follow a pulse can be wrong, so the block leaves at least 32 cycles
between pulses. The SerDes keeps ``clk_rx[p]`` running while the link is
down, and the phase of its word divider is arbitrary after every link-up.

SPI DACs
--------

Each DAC takes a 24-bit frame, most significant bit first: eight zero bits,
then the 16-bit code. ``sclk`` idles low and runs at ``clk_ref`` / 4. ``mosi``
changes after the falling edge of ``sclk`` and the DAC samples it on the
rising edge. ``cs_n`` falls at least one ``clk_ref`` cycle before the first
rising edge of ``sclk`` and rises at least one cycle after the last falling
edge, and the DAC output takes the new code when ``cs_n`` rises. A frame
takes at most 104 ``clk_ref`` cycles from ``cs_n`` falling to ``cs_n`` rising.
A higher code gives a higher oscillator frequency.

A reset of the ``clk_ref`` domain never shortens a frame. A frame in progress
when ``rst_ref`` is asserted runs to its end with the timing above, and a code
waiting behind it is dropped. The reset code (32768 clamped to the DAC range)
then follows in a frame of its own. For example, a reset of two cycles after
three bits of a frame still lets all 24 bits out, with the code from before
the reset, and the reset code comes next. Only ``rst_por`` ends a frame at
once, as part of a new power-up.

Host streams
------------

Both streams are AXI4-Stream with 32-bit ``tdata``. A frame runs from the
destination address to the end of the payload, without preamble or FCS, with
the earliest byte in ``tdata[7:0]``. ``tkeep`` is all ones except on the last
beat, where it is a contiguous run from bit 0. ``tdest`` carries the port
number (always 0 in the OC). The block pads short TX frames and drops
TX frames for a missing port or longer than the maximum frame length. RX
frames reach the host only when their CRC is good and they fit in the
maximum frame length.

Host TX frames for a port whose link is down are accepted and discarded by
the MAC, including frames already queued, and counted in
``CNT_TX_DROP_LINK``, so the shared TX stream keeps moving. A beat that finds
its port's FIFO full waits at most 1,024 cycles. After that its frame is
dropped and counted in ``CNT_HOST_TX_DROP_FULL``, and further frames for that
port that meet a full FIFO are dropped at once until the port's MAC finishes
a frame.

While ``rst_ref`` is high, ``s_axis_tready``, ``m_axis_tvalid`` and
``s_apb_pready`` are low, and the SerDes ports send idle as described above.

PTP frames
----------

Each port speaks PTP over one transport, chosen by its ``PORT_CTRL.TRANSPORT``
field. The block is two-step and sends and handles Sync, Follow_Up,
Delay_Req, Delay_Resp and Announce. Every other frame that arrives goes to
the host RX stream.

.. list-table::
   :header-rows: 1

   * - ``TRANSPORT``
     - transport
     - destination of the frames sent
   * - 0
     - Layer 2 (IEEE 1588-2019, Annex E), Ethertype 0x88F7
     - MAC 01-1B-19-00-00-00
   * - 1
     - UDP over IPv4 (Annex C), UDP checksum 0
     - 224.0.1.129, MAC 01-00-5E-00-01-81
   * - 2
     - UDP over IPv6 (IEEE 1588-2019, the annex on transport of PTP over UDP
       over IPv6)
     - FF0X::181 with X from ``IP6_SCOPE``, MAC 33-33-00-00-01-81
   * - 3
     - reserved. The field reads back 3 and the port works as with 0
     -

The transport is shadowed like the rest of the port configuration and changes
at a commit. A frame whose build started before the commit still leaves whole
in the old transport, and a received frame is judged by the transport in force
at its first word.

Frames sent over UDP/IPv6
~~~~~~~~~~~~~~~~~~~~~~~~~

The table lists the frame in 16-bit words in network byte order. Word n holds
frame bytes 2n and 2n+1, and byte 0 is the first byte of the destination MAC
address. The UDP header follows the IPv6 header directly, without extension
headers, and the PTP message starts at byte 62 (word 31). The MAC appends the
FCS.

.. list-table::
   :header-rows: 1

   * - word
     - field
     - value
   * - 0 to 2
     - destination MAC
     - 33-33-00-00-01-81
   * - 3 to 5
     - source MAC
     - ``MAC_HI``, ``MAC_LO``
   * - 6
     - Ethertype
     - 0x86DD
   * - 7, 8
     - version, traffic class, flow label
     - 0x6000, 0x0000 (version 6, the rest 0)
   * - 9
     - payload length
     - the UDP length
   * - 10
     - next header, hop limit
     - 0x1101 (UDP, hop limit 1)
   * - 11 to 18
     - source address
     - ``IP6_ADDR_0`` to ``IP6_ADDR_3``, bits 31:16 of ``IP6_ADDR_0`` in word 11
   * - 19 to 26
     - destination address
     - 0xFF0X with X = ``IP6_SCOPE``, six words 0x0000, then 0x0181
   * - 27, 28
     - UDP source and destination port
     - 319 for Sync and Delay_Req, 320 for Follow_Up, Delay_Resp and Announce
   * - 29
     - UDP length
     - 8 + messageLength, plus 2 for Sync and Delay_Req
   * - 30
     - UDP checksum
     - see below
   * - 31 on
     - PTP message
     - the same message as over the other transports
   * - after the message
     - trailer of Sync and Delay_Req
     - 0x0000

The two trailer octets of Sync and Delay_Req lie inside the UDP length and
outside messageLength, so that a transparent clock can correct the checksum
after it changes correctionField. With the FCS, Sync and Delay_Req frames are
112 bytes long, Follow_Up 110, Delay_Resp 120 and Announce 130. The MAC never
pads them.

The UDP checksum is the ones' complement of the ones' complement sum of the
16-bit words of the pseudo-header (source address, destination address, the
UDP length as a 32-bit number and the next header 17 as a 32-bit number), of
the UDP header with a checksum of 0, and of the UDP payload including the
trailer. A computed checksum of 0x0000 is sent as 0xFFFF. Every frame has an
even length and no pad byte enters the sum.

For example, port 0 after reset sends from FE80::1 to FF0E::181, and its Sync
frames have a payload length and a UDP length of 54.

Frames received over UDP/IPv6
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On a port with transport 2, the block handles a frame when all of the
following hold:

* the frame arrived without a CRC or code error and is at least 64 and at
  most ``MAX_FRAME_LEN`` bytes long with the FCS.
* the Ethertype is 0x86DD, the IPv6 version is 6 and the next header is 17 (a
  frame with an extension header fails here).
* the UDP destination port is 319 for an event message (messageType below 8)
  and 320 for a general message.
* the lengths nest as 8 + messageLength <= UDP length <= payload length <= the
  number of bytes that the frame holds after the 40-byte IPv6 header, FCS not
  counted. A frame that ends before messageLength fails the first comparison,
  because no messageLength can be read from the checked datagram.
* messageLength is at least the length of the message type, which is 44 for
  Sync, Delay_Req and Follow_Up, 54 for Delay_Resp and 64 for Announce.
* the UDP checksum field is not zero, and the checksum over the pseudo-header
  and exactly UDP-length bytes from the start of the UDP header is correct. An
  odd UDP length is padded with one zero byte, and bytes past the UDP length
  are ignored.
* versionPTP is 2, domainNumber equals ``DS_VARIANCE.DOMAIN`` and the message
  type is one of the five above.

The addresses, the hop limit, the traffic class, the flow label and the UDP
source port are not checked, and a message is handled with or without the
two-octet trailer. A frame that fails any rule goes to the host.

``CNT_RX_IP6_ERR`` counts exactly the frames on a port with transport 2 that
pass the first rule, have Ethertype 0x86DD, version 6, next header 17,
destination port 319 or 320 and the whole UDP header (at least 62 bytes before
the FCS), and then fail a length rule or the checksum. The length failures are
a UDP length below 8 + messageLength or no messageLength in the frame, a
payload length below the UDP length, fewer bytes after the IPv6 header than the
payload length, and a messageLength below the length of its message type when
that is one of the five above. The checksum fails when the field is zero or the
sum is wrong. A frame counts once, whatever the number of rules it breaks. A
frame that fails only on the IPv6 version, the next header, the destination
port, versionPTP, the domain or the message type goes to the host without being
counted.

Transparent clock
-----------------

In the two-port build, ``TC_CTRL.MODE`` set to 1 makes the block an
end-to-end transparent clock between its ports. Both ports then decide as
ports of a slave-only clock, so the block sends no Sync, Follow_Up, Announce
or Delay_Resp of its own and still locks to the best master on either port.
PTP frames to the primary multicast group of any of the three transports,
of any domain, are forwarded from each port to the other, and each forwarded
Sync and Delay_Req leaves with the block's residence time added to its
correctionField and its UDP checksum updated. Unicast, peer-delay and
non-PTP frames are never forwarded, and every frame keeps its host decision.
The rules, the drops and their counters are in the transparent clock
description, which is part of this specification.

A forwarded frame counts in ``CNT_TC_FWD`` in the cycle in which MAC TX selects
it, before its preamble is on the line. If the egress link drops while the
frame is on the line, MAC TX cuts it and it stays counted in ``CNT_TC_FWD``,
although it never arrives whole. A frame that passes the forwarding rules
counts in ``CNT_TC_DROP_FLUSH`` instead when it is stored and not yet
selected at the drop, when it is being written at the drop, or when its first
word arrives while the link is down. A frame whose first word arrives after
link-up is stored and forwarded as usual. Note that a counter read while a
frame is on the line already includes that frame.

Resets
------

Every domain reset is synchronous to its own clock and active high.
``rst_por`` is the power-on reset. It is asynchronous, and the block
synchronizes it into every domain, where it clears the toggles and flush
channels of the crossings. A domain reset never moves them, because a moved
toggle would look like a transfer.

At power-up ``rst_por`` and every domain reset must be asserted together,
with every clock running, for at least 8 cycles of the slowest clock.
``rst_por`` is released first. The domain resets are released at least 4
cycles of the slowest clock after it, and then in any order. The pointers of
the CDC FIFOs are cleared by the flush that the domain resets start. An
assertion of ``rst_por`` after that is a new power-up and must follow the
same sequence.

After power-up each domain can be reset at any time, for one cycle of its
clock or more, alone or overlapping the reset of any other domain in any
order, also in the middle of a FIFO flush. No crossing then delivers a word,
pulse or FIFO entry twice or one that was not sent:

* a word crossing delivers every word exactly once. A reset of its
  destination domain alone holds a word until it ends, and a reset of its
  source domain discards nothing already taken. A word is discarded only
  when it reaches its destination while both domains are in reset
* a pulse crossing delivers every pulse exactly once, except one that
  reaches its destination while the destination domain is in reset
* a reset of either side of a CDC FIFO empties it. An entry written before
  the reset, or before the writing side can know of a reset of the reading
  side, is never read once the reading side knows of the reset. Both sides
  report inactive until both are out of reset and the flush is done, and
  every other entry is read exactly once, in order

What a reset of each domain alone does to the functions of the block is
described in the architecture.

Timestamps and PPS
------------------

The time of day counts 48-bit seconds, 30-bit nanoseconds and a 16-bit fraction
of a nanosecond. It advances by 16 ns on every ``clk_ref`` edge, plus the rate
trim while the main loop is not engaged. ``pps_out`` rises at the ``clk_ref``
edge that starts the first cycle whose time of day is at or after a multiple of
``PPS_PERIOD_NS``, and stays high for ``PPS_WIDTH`` cycles.
``PPS_CTRL.ENABLE`` and ``PPS_WIDTH`` are taken at the edge where a pulse
would rise, so a pulse is never started late or cut short by a change. A
commit lands just after the pulse of its own tick has started, so that pulse
keeps the old enable and width and the new values act from the pulse of the
following tick.

TX and RX timestamps are taken at the SerDes parallel ports, as if the 20 bits
of a word were sent one after another, bit 0 first, 800 ps apart. A TX
timestamp is the time of the ``clk_ref`` edge at which the SerDes samples the
word holding the first bit of the SFD, plus 8 ns when the SFD is in lane 1.
An RX timestamp is the time of the ``clk_rx`` edge at which the block samples
the word holding the SFD, plus 8 ns when the SFD is in lane 1, minus 800 ps for
each bit of slide. The programmed fixed delays cover everything beyond these
ports (serializer, deserializer, board and optics).

Oscillator plant
----------------

The loop gain reset values assume the following oscillators. The main VCXO
runs at 62.5 MHz plus its own offset and moves linearly by 20 ppm over the
whole DAC range (0.305 ppb per code), with code 32,768 at the centre. The
helper oscillator runs at 62.5 MHz x N/(N+1) plus its own offset and moves by
the same 20 ppm over its range. Both DACs hold code 32,768 from reset until
their first frame.

Registers
---------

The registers sit on APB in the ``clk_ref`` domain. Every access completes
with ``s_apb_pready`` high in its access phase, so there are no wait states.
While ``rst_ref`` is high ``s_apb_pready`` is low. A transfer whose setup cycle
falls in reset, or whose access phase meets it, is refused. It completes
with ``s_apb_pslverr`` high once ``rst_ref`` is low, writes nothing, starts no
command and reads zero.
An address that is not in the map, or a port register of a port the build
does not have, completes with ``s_apb_pslverr`` high, writes nothing and reads
zero. Bits 1:0 of the address are ignored and every access is 32 bits wide.
Every bit outside the fields of the tables reads 0, in read-only registers as
in the others.

A read returns the values of its setup cycle (``s_apb_psel`` high,
``s_apb_penable`` low), which are registered at the edge that ends it, and a
change in the access phase is not seen. For example, a read of ``EVT_DATA``
returns 0 when the log is empty in the setup cycle, even if a record arrives
before the access phase. A command acts at the edge that completes its
write, so a read that follows the write with no idle cycle already sees its
effect. Right after ``CTRL.EVT_POP``, for example, ``EVT_STATUS`` and
``EVT_DATA`` show the log without the popped record.

Access types:

.. list-table::
   :header-rows: 1

   * - access
     - meaning
   * - RW
     - read and write. A shadowed field is written into the shadow set and
       reads back the shadow value. The value in force is the active copy
   * - RO
     - read only, writes are ignored
   * - W1C
     - a sticky bit, cleared by writing 1
   * - WO
     - a command bit, which reads as 0. Writing 1 starts the command, and
       the unit sees it as a one-cycle pulse in the access phase of the
       write

Shadowed configuration is double-buffered. Writing ``CTRL.COMMIT`` sets
``STATUS.COMMIT_PENDING``. At the first internal PPS tick after that, the whole
shadow set is copied into the active set in one cycle and the pending bit
clears. The internal tick fires once per ``PPS_PERIOD_NS`` whether or not
``pps_out`` is enabled. The reset value of each shadow and active field is
the one given in the tables, and where that names a parameter the field
resets to the build's value, so the test build runs from reset.

Requests that can meet on one register or resource resolve as follows. A
W1C clear, a shadow write and every command, ``CTRL.COMMIT`` among them,
count in the cycle of their access phase.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - shadow write in the cycle of the commit copy
     - the copy takes the old shadow value, the write lands in the shadow set
       after it and waits for the next commit
   * - ``CTRL.COMMIT`` written in the cycle of a PPS tick
     - the commit waits for the next tick. A commit already pending is
       copied at this tick, and ``STATUS.COMMIT_PENDING`` stays 1 for the
       new one
   * - W1C clear in the cycle a new event sets the same bit
     - the bit stays set
   * - counter clear in the cycle of an increment
     - the counter holds the increment of that cycle, which is 1 except for
       ``CNT_PCS_CODE_ERR``, ``CNT_PCS_DISP_ERR``, ``CNT_LOSS_OF_SYNC`` and
       ``CNT_EVT_COALESCED``, which can add several events in one cycle
   * - ``CTRL.EXT_OVF_CLEAR`` in the cycle an external event is lost
     - ``EXT_STATUS.OVERFLOW`` stays set
   * - ``CTRL.TIME_INVALIDATE`` in the cycle a set of the time of day lands
     - ``STATUS.TIME_VALID`` is cleared, the invalidate wins
   * - ``CTRL.EVT_POP`` in the cycle an event is written to a full log
     - the pop frees a slot and the new record is kept, nothing is dropped
   * - ``CTRL.EXT_POP`` in the cycle an external event is written to a
       full stamp FIFO
     - the pop removes the oldest stamp, but the event is lost and
       ``EXT_STATUS.OVERFLOW`` is set, because the FIFO is judged full
       before the pop. Unlike the event log, no slot is freed for it
   * - ``CTRL.CNT_CLEAR`` in the cycle a record is dropped from a full log
     - ``EVT_STATUS.OVERFLOW`` stays set and ``CNT_EVT_DROP`` reads 1
   * - host set or step in the cycle of a servo step or set
     - the host request is applied, the servo request is dropped and logged
   * - host set and host step written in the same ``TOD_CMD`` write
     - the set is applied and the step is refused
   * - host set that would move valid time backwards, or a backward host
       step while time is valid
     - refused, and ``IRQ_STATUS.TIME_REFUSED`` is set. Write
       ``CTRL.TIME_INVALIDATE`` first
   * - host set with ``TOD_SET_NS`` at 10^9 or above
     - refused, and ``IRQ_STATUS.TIME_REFUSED`` is set
   * - host set or step while an earlier set or step has not yet landed
       (at most 33 + R cycles, see the time of day description)
     - refused, and ``IRQ_STATUS.TIME_REFUSED`` is set
   * - commit, or a change of the datasets sent in Announce (for example a
       new master with another UTC offset), while a PTP frame is built
     - every frame is built wholly from the values in force in one cycle, the
       cycle in which its build starts, before its first byte leaves. This
       covers every field of every transport: transport, MAC and IP
       addresses, scope, domain, clock identity, log intervals and the
       Announce dataset, and the IPv4 header checksum and the UDP/IPv6
       checksum over them. A frame is never a mix of old and new values
   * - reading ``TOD_NS``
     - latches the time of day of the setup cycle of the read (the cycle
       with ``s_apb_psel`` high and ``s_apb_penable`` low) into the snapshot
       registers
       ``TOD_SEC_LO``, ``TOD_SEC_HI`` and ``TOD_FRAC``, which keep it until
       the next read of ``TOD_NS``

The set and step operands are taken in the cycle of the ``TOD_CMD`` pulse,
so they can be written again at once.

Every counter is 32 bits wide, resets to 0 and stops at 0xFFFF_FFFF.
``CTRL.CNT_CLEAR`` clears all of them, global and per port, together with
``EVT_STATUS.OVERFLOW``. The three PCS counters add their events a few cycles
after they are received, so events from just before a clear can be counted
after it.

The block holds up to four external event timestamps. An event is stamped
with the time of day of the first ``clk_ref`` edge that samples
``ext_event_in`` high. With that edge numbered 0, the event is written in the
cycle that edge 1 starts, and into an empty FIFO its stamp is shown from the
cycle that edge 3 starts. While ``EXT_STATUS.VALID`` is set, the ``EXT_TS_*``
registers show the oldest stamp, and ``CTRL.EXT_POP`` removes it. While it
is clear they read 0, and a pop is ignored. An event that finds four stamps
held is lost and sets ``EXT_STATUS.OVERFLOW``, which holds until
``CTRL.EXT_OVF_CLEAR``.

The event log holds up to 32 records. ``EVT_DATA``, ``EVT_NS``,
``EVT_SEC_LO`` and ``EVT_CODE`` show the oldest record and ``CTRL.EVT_POP``
removes it. While the log is empty the four registers read 0, and a pop is
ignored. ``EVT_NS.NS`` holds the nanoseconds themselves (0 to 999,999,999),
not a quarter of them. Because the field starts at bit 2, the whole register
reads four times the nanoseconds, with bits 1:0 at 0. Codes below 0x80 are
faults, codes from 0x80 up are informational, and the code table with the
meaning of each data word is in the fault manager description (Event codes).
A source that fires again before its record is written is counted in
``CNT_EVT_COALESCED``, and a record that finds the log full is counted in
``CNT_EVT_DROP`` and sets ``EVT_STATUS.OVERFLOW``.

The ESMC registers follow the same rules. ``ESMC_CTRL``, ``ESMC_TIMERS`` and
``ESMC_QL`` are shadowed, so a new enable or QL takes effect at the PPS tick
after a commit, and their reset values leave ESMC off on every port. In a
port's ``ESMC_STATUS``, ``ELIGIBLE`` reads 1 whenever ``QUALIFY`` is clear,
and otherwise 1 only while the received QL is acceptable and has been so for
the wait-to-restore time (see the ESMC description, Eligibility). ``RX_QL``
holds the code of the last accepted PDU, also while ``RX_VALID`` reads 0 for
a failed QL, and reads 0 until the first PDU after reset. ``TX_QL`` is the QL
that the port sends, QL-DNU while it is the recovery port, and the global
``ESMC_STATUS.BLOCK_QL`` is the QL that every other port sends.
``ESMC_RX_EXT``, ``ESMC_RX_ID_LO`` and ``ESMC_RX_ID_HI`` show the extended QL
TLV of the last accepted PDU, and ``RX_EXT_VALID`` says whether that PDU
carried one and its QL is still valid. The five ``CNT_ESMC_*`` counters
follow ``CNT_RX_IP6_ERR`` and clear with ``CTRL.CNT_CLEAR`` like the others.

The transparent clock registers follow the same rules. ``TC_CTRL`` and
``TC_MAX_RESIDENCE`` are shadowed, so a change of mode or of the maximum
residence takes effect at the PPS tick after a commit. ``TC_MAX_RESIDENCE.NS``
reads back what was written, and a value above 999,999,999 acts as
999,999,999. In the one-port build ``TC_CTRL.MODE`` reads 0 and a write to it
is ignored without an error. The six counters and the last residence of each
direction sit at ``0x320 + 0x20 * d``, where ``d`` is the ingress port. They
read 0 in the one-port build and clear with ``CTRL.CNT_CLEAR`` like the
others. Every frame that the transparent clock drops sets
``IRQ_STATUS.TC_DROP`` (see the transparent clock description, Registers and
interrupt).

The C header ``sw/sq_ptp_regs.h`` is generated from the same two tables by
``sw/gen_regs.py``.

Global registers
~~~~~~~~~~~~~~~~

.. csv-table::
   :file: registers.csv
   :header-rows: 1

Port registers
~~~~~~~~~~~~~~

Port ``p`` has the registers below at ``0x400 + 0x100 * p`` plus the offset.
Where a reset value is marked plus port number, port ``p`` resets to it plus
``p``. Port 1 therefore resets to MAC address 02-00-00-00-00-02, IPv4 address
192.168.0.2 and IPv6 address FE80::2. ``IP6_ADDR_0`` holds the address bits
127:96, which are sent first. For example, 2001:DB8::5 is written as
0x20010DB8, 0, 0 and 5 into ``IP6_ADDR_0`` to ``IP6_ADDR_3``.

.. csv-table::
   :file: registers_port.csv
   :header-rows: 1
