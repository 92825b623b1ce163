PTP frame engine
================

Each port has its own frame engine, ``sq_ptp_engine``, in the ``clk_ref``
domain. It parses every frame that MAC RX delivers, builds the PTP frames that
the port sends, and turns the timestamps of both into the half-exchange records
that the delay engine consumes. The engine is two-step only and speaks one
transport per port, Layer 2 (IEEE 1588-2019, Annex E, Ethertype 0x88F7),
UDP over IPv4 (Annex C, ports 319 and 320) or UDP over IPv6 (the annex
"Transport of PTP over User Datagram Protocol over Internet Protocol
Version 6", the same ports). Everything else on the link goes to the host.

The engine is made of five modules.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``sq_ptp_rx``
     - parser, host decision, message record
   * - ``sq_ptp_slave``
     - Sync records, Sync and Follow_Up pairing, Delay_Req timing, Delay_Resp
       matching, exchange records, lost Follow_Up and sequence gap events
   * - ``sq_ptp_master``
     - Sync and Announce timers, Follow_Up after the Sync completion,
       Delay_Resp queue
   * - ``sq_ptp_tx``
     - frame builder

Parser
------

The parser follows the RX frame bus word by word. It never stalls and needs no
idle cycle between frames, so back-to-back minimum-size frames are handled at
line rate. The L2 header is 14 bytes, the Ethernet, IPv4 and UDP headers are
42 bytes, and the Ethernet, IPv6 and UDP headers are 62 bytes, so the PTP
message always starts on a word boundary (frame word 7, 21 or 31), and every
field is taken from a fixed word position. ``cfg_transport`` is sampled with
the first word of each frame: 0 is Layer 2, 1 is UDP/IPv4, 2 is UDP/IPv6, and
3 is taken as Layer 2.

A frame is handled when all of the following hold:

* for L2, the Ethertype is 0x88F7. An 802.1Q tag is not recognised, so a tagged
  frame goes to the host.
* for UDP/IPv4, the Ethertype is 0x0800, the first IPv4 byte is 0x45, the
  protocol is 17, the MF flag and the fragment offset are zero, the header
  checksum sums to 0xFFFF, and the destination port is 319 for an event message
  (messageType below 8) or 320 for a general one.
* for UDP/IPv6, every rule of the table below holds.
* the transport is the one set in ``cfg_transport``.
* versionPTP is 2 and domainNumber equals ``cfg_domain``. minorVersionPTP and
  majorSdoId are not checked.
* messageType is Sync, Delay_Req, Follow_Up, Delay_Resp or Announce.
* the frame holds the whole message of that type (44, 44, 44, 54 or 64 bytes),
  and messageLength is at least that length. A last word with one valid byte
  does not count as received. Padding and trailing bytes are ignored.

A handled frame is consumed (``host_fwd`` low). Every other frame, including
Pdelay, Signaling and Management messages, goes to the host (``host_fwd``
high). The decision pulse ``host_fwd_valid`` comes exactly two cycles after the
frame's last word, for every frame that had a first and a last word, whatever
its status. The host RX FIFO drops frames with a bad status on its own.

The message record is released as ``msg_valid`` in the same cycle as the
decision, and only when the frame is handled and its status is clean. The
field registers hold their value for at least six more cycles, because the next
frame reaches its PTP words no earlier than that. The RX timestamp is the
exception, since it is captured with the next frame's first word, so it is
copied into a hold register at the end of each frame.

UDP over IPv6
~~~~~~~~~~~~~

Over IPv6 we accept only a UDP datagram that directly follows the 40-byte IPv6
header, and we read no PTP field from outside that datagram. The lengths must
nest as 8 + messageLength <= UDP length <= payload length <= the bytes that the
frame holds after the IPv6 header. A message with the two-octet trailer of the
event messages is accepted, and so is one without it or with any other UDP
length that passes these rules. Bytes past the UDP length are ignored, whether
they are inside the payload length or past it.

.. list-table::
   :header-rows: 1

   * - rule
     - frame words
     - counted
   * - Ethertype 0x86DD
     - 6
     - no
   * - version 6
     - 7
     - no
   * - next header 17, so no extension header
     - 10
     - no
   * - destination port 319 for messageType below 8, 320 otherwise
     - 28
     - no
   * - UDP length at least 8 + messageLength
     - 29, 32
     - yes
   * - payload length at least the UDP length
     - 9, 29
     - yes
   * - bytes after the IPv6 header at least the payload length
     - 9 to last
     - yes
   * - messageLength at least the fixed length of a known type
     - 31, 32
     - yes
   * - UDP checksum sums to 0xFFFF
     - 11 to last
     - yes
   * - UDP checksum field nonzero
     - 30
     - yes

The checksum covers the pseudo-header (source and destination address from
words 11 to 26, the UDP length and next header 17) and exactly UDP-length bytes
from word 27 on. An odd UDP length is padded with one zero byte. A frame whose
checksum field is 0x0000 is not handled even when its sum is right, because
IPv6 makes the checksum mandatory. A sender that computes 0x0000 sends 0xFFFF,
which we accept.

``ip6_error`` is a one-cycle pulse in the cycle of ``host_fwd_valid``, and the
engine counts it in ``CNT_RX_IP6_ERR``. It is asserted for a frame with clean
MAC status on a port set to UDP/IPv6 that has Ethertype 0x86DD, version 6,
next header 17, destination port 319 or 320 and a complete UDP header (at
least 62 bytes), and that fails a rule marked counted. A frame that ends before
messageLength fails the first length rule. Frames that fail only on version,
next header, the port of the message class, domain, versionPTP or type go to
the host without a count. For example, a Sync with a wrong checksum to port 320
is counted, while a correct Sync to port 320 is not. Every counted frame goes
to the host.

The decision keeps the two-cycle latency of the other transports because
every rule is reduced to a registered flag while the words pass. The checksum
is summed one word per cycle in a 17-bit accumulator whose top bit holds the
end-around carry, which is added with the next word, so each cycle has a
single 16-bit adder. The sum is right when the accumulator reads 0x0FFFF or
0x1FFFE. The UDP length is added twice in one word, rotated left by one bit.
Down-counters follow the payload and UDP bytes, so the checksum stops at the
UDP length and the frame-length rule is a zero test of the payload counter.
The other length rules are compared in the cycle that their second operand
passes. The word counter saturates at 63, which is enough because no field
lies past word 62, so frames of any length are parsed.

Builder
-------

The builder takes one request at a time. In the cycle it accepts a request
(``req_valid`` and ``req_ready`` high) it copies the request and every
configuration and dataset input the frame carries into a snapshot, and it then
reads the frame out one word per cycle from a word table over that snapshot.
The output word sits in a register that advances whenever ``m_tx_ready`` is
high. The first word appears two cycles after the request is accepted, and
``m_tx_valid`` then stays high until the last word has been taken, because
MAC TX cannot take an underrun. The builder is free again in the cycle its
last word is offered, and a waiting request is accepted then, so with
``m_tx_ready`` high back-to-back frames leave with exactly one idle cycle
between them on every transport. ``m_tx_keep`` is always ``2'b11``
because every frame the engine builds has an even length. The MAC pads L2
frames of 58 bytes to the Ethernet minimum.

Snapshot
~~~~~~~~

The snapshot holds the request fields, ``cfg_transport``, ``cfg_domain``,
``cfg_mac_addr``, ``cfg_ip_addr``, ``cfg_ip6_addr``, ``cfg_ip6_scope``,
``cfg_clock_identity``, the log interval of the message type and every
``ds_*`` input. The word table and both checksums read only the snapshot, so a
register commit or a dataset change that lands while a frame leaves reaches
the next frame and never part of this one. For example, a commit of a new
IPv6 source address in the cycle after a Sync is accepted leaves the whole
Sync, its address words and its UDP checksum, on the old address.

The snapshot alone cannot keep the header and the Announce body together,
because the two come from different units. Port selection therefore drives
``ds_*`` from the active configuration in the same cycle while our own
dataset is in force (see the port selection description, Datasets and
events). An Announce is then built wholly from the configuration before a
commit or wholly from the one after it, and after a commit of a new
clockIdentity it carries that identity in both sourcePortIdentity and
grandmasterIdentity.

Fields that a message type does not carry are cleared in the snapshot
(originTimestamp of Sync, Delay_Req and Announce, requestingPortIdentity of
every type but Delay_Resp), so the message table is zero past messageLength.
The two-octet trailer of the IPv6 event messages is read from that zero tail.

Frame layout
~~~~~~~~~~~~

The PTP message starts at frame word 7 over L2, 21 over UDP/IPv4 and 31 over
UDP/IPv6. Over UDP/IPv6, Sync and Delay_Req carry two zero octets after the
message, inside the UDP length and outside messageLength, as the IPv6 annex
of IEEE 1588-2019 asks, so that a transparent clock can correct the UDP
checksum after changing correctionField.

.. list-table:: Frame length in 16-bit words, without FCS
   :header-rows: 1

   * - message
     - messageLength
     - L2
     - UDP/IPv4
     - UDP/IPv6
     - IPv6 UDP length
   * - Sync, Delay_Req
     - 44
     - 29
     - 43
     - 54
     - 54
   * - Follow_Up
     - 44
     - 29
     - 43
     - 53
     - 52
   * - Delay_Resp
     - 54
     - 34
     - 48
     - 58
     - 62
   * - Announce
     - 64
     - 39
     - 53
     - 63
     - 72

.. list-table:: Header and message fields
   :header-rows: 1

   * - field
     - value
   * - destination MAC
     - 01-1B-19-00-00-00 (L2), 01-00-5E-00-01-81 (UDP/IPv4),
       33-33-00-00-01-81 (UDP/IPv6)
   * - source MAC, source IPv4 address, source IPv6 address
     - ``cfg_mac_addr``, ``cfg_ip_addr``, ``cfg_ip6_addr``
   * - IPv4 header
     - version 4, IHL 5, TOS 0, identification 0, DF set, TTL 1, protocol 17,
       destination 224.0.1.129, header checksum computed
   * - IPv6 header
     - version 6, traffic class 0, flow label 0, next header 17, hop limit 1,
       destination FF0X::181 with X = ``cfg_ip6_scope``
   * - UDP header
     - source and destination port 319 (Sync, Delay_Req) or 320, checksum 0
       over IPv4 and computed over IPv6
   * - majorSdoId, minorVersionPTP, versionPTP
     - 0, 1, 2
   * - domainNumber
     - ``cfg_domain``
   * - sourcePortIdentity
     - ``{cfg_clock_identity, PORT + 1}``
   * - flagField
     - 0x0200 (twoStepFlag) in Sync, ``ds_flags`` in Announce, 0 otherwise
   * - controlField
     - 0 Sync, 1 Delay_Req, 2 Follow_Up, 3 Delay_Resp, 5 Announce
   * - logMessageInterval
     - ``cfg_log_sync_interval`` in Sync, Follow_Up and Delay_Resp,
       ``cfg_log_announce_interval`` in Announce, 0x7F in Delay_Req
   * - originTimestamp
     - zero in Sync, Delay_Req and Announce
   * - Announce body
     - ``ds_*`` from the snapshot

.. list-table:: UDP/IPv6 header words
   :header-rows: 1

   * - frame word
     - content
   * - 0 to 2
     - 0x3333, 0x0000, 0x0181
   * - 3 to 5
     - ``cfg_mac_addr``
   * - 6
     - 0x86DD
   * - 7, 8
     - 0x6000, 0x0000
   * - 9
     - payload length, equal to the UDP length
   * - 10
     - 0x1101 (next header 17, hop limit 1)
   * - 11 to 18
     - ``cfg_ip6_addr``, bits 127:112 first
   * - 19
     - 0xFF0X, X = ``cfg_ip6_scope``
   * - 20 to 25
     - 0x0000
   * - 26
     - 0x0181
   * - 27, 28
     - UDP source and destination port
   * - 29
     - UDP length, 8 + messageLength, plus 2 for Sync and Delay_Req
   * - 30
     - UDP checksum

Checksums
~~~~~~~~~

The IPv4 header checksum is summed from the snapshot in one cycle, folded and
complemented in the next, and is ready long before word 12.

The UDP checksum over IPv6 must be in its register before word 30 is read,
which is at the earliest 30 cycles after acceptance, and a one-word-per-cycle
accumulator would need up to 53 cycles for an Announce. We therefore sum the
whole datagram at once in an adder tree over the snapshot. The tree has 48
terms of 16 bits: the 32 message words, the eight source address words, the
group word 0xFF0X, the constant 0x0192 (0x0181 of the group plus next header
17), the UDP length twice (pseudo-header and UDP header), both ports and two
zero terms. The trailer and the checksum field are zero and add nothing.
Carries are kept in the growing width of each stage and folded back only at
the end, which gives the same ones' complement sum.

.. list-table:: UDP checksum pipeline (cycle A accepts the request)
   :header-rows: 1

   * - register
     - content
     - width
     - valid from cycle
   * - snapshot
     - request, configuration and dataset fields
     -
     - A + 1
   * - stage 1
     - 12 sums of four terms
     - 18
     - A + 2
   * - stage 2
     - 3 sums of four stage-1 sums
     - 20
     - A + 3
   * - stage 3
     - sum of the three stage-2 sums
     - 22
     - A + 4
   * - fold
     - low 16 bits plus the top 6 bits
     - 17
     - A + 5
   * - checksum
     - second fold, complemented, 0x0000 sent as 0xFFFF
     - 16
     - A + 6

Word 30 is read from the table in cycle A + 31 at the earliest, so the
checksum has 25 cycles to spare and the frame never waits for it. Each stage
is at most three adds of 22 bits or less. The tree runs freely on the
snapshot, which only changes at an acceptance, and the next acceptance comes
after the last word of the frame.

Timestamps and correctionField
------------------------------

A timestamp from the MAC has a 16-bit fraction of a nanosecond, which a PTP
timestamp cannot carry. We send the seconds and nanoseconds truncated and put
the fraction into correctionField, in 2^-16 ns, with the sign that 1588 gives
each message.

* Follow_Up: preciseOriginTimestamp is ``{sec, ns}`` of t1, and correctionField
  is the fraction of t1, from 0 to 65535.
* Delay_Resp: receiveTimestamp is ``{sec, ns}`` of t4, and correctionField is
  the Delay_Req's correctionField minus the fraction of t4. The result can be
  negative.

For example, a Delay_Req with correctionField 0 received at
1,800,000,000 s + 5 ns + 0x4000 (a quarter of a nanosecond) is answered with
receiveTimestamp 1,800,000,000 s + 5 ns and correctionField -16,384, which the
receiver reads as t4 = receiveTimestamp - correctionField. On the slave side the
record to the delay engine carries the sum of the Sync and Follow_Up
correctionFields for a Sync pair, and the Delay_Resp correctionField as
received for a delay pair.

Master side
-----------

While ``port_state`` is MASTER, two down-counters raise a Sync every
``cfg_sync_interval`` cycles and an Announce every ``cfg_announce_interval``
cycles. Both counters restart when the port enters MASTER, so the first Sync
and Announce leave at once. Each message type has its own sequenceId counter,
which starts at 0 after reset and wraps at 65535.

A Sync is sent with a tag (0 to 3) and only one Sync is in flight at a time.
When its completion returns with a timestamp, the Follow_Up is sent with the
same sequenceId. When the completion is an abort, no Follow_Up is sent and
``cnt_tx_abort`` counts it. A Sync that falls due while the previous one is
still in flight waits, and a second due Sync in that time is merged with it.

A Delay_Req received in MASTER with a bound RX timestamp is answered. Its
sourcePortIdentity, sequenceId, t4 and corrected correctionField are written
into a four-entry queue (``sq_sync_fifo``), and the Delay_Resp is built from
the head entry. The head entry leaves the queue when the builder takes it,
so up to five Delay_Reqs can wait for an answer, four in the queue and one
being built. A Delay_Req that finds the queue full is dropped, counted in
``cnt_dresp_drop`` and pulses ``evt_dresp_queue_full``. A Delay_Req without a
bound timestamp is consumed without an answer, so the slave sees it as lost.

The builder serves the master side first, in the order Follow_Up, Delay_Resp,
Sync, Announce, and the slave side's Delay_Req when the master side has nothing
to send. When the port leaves MASTER, the timers stop, a pending Follow_Up is
cancelled and the queue is drained without sending.

Slave side
----------

The slave side keeps a parent record and four records for other sources. A
Sync from ``parent_port_id`` that arrives while the port is UNCALIBRATED or
SLAVE goes to the parent record, which holds its source, sequenceId, t2 with
its step epoch and ``ts_valid``, and its correctionField. Every other Sync
goes to one of the other records, which hold only a source and a sequenceId.
Such a Sync takes the open record of its own source if there is one, else a
free record, else the record whose window ends first. While
``cfg_sync_interval`` stays the same, that is the record with the oldest
Sync. A Follow_Up with the source
and sequenceId of an open record and a nanoseconds field below 10^9 completes
the pair if it arrives within ``cfg_sync_interval`` + 1 cycles of its Sync,
with the interval of the Sync's cycle. After that the record is closed,
whichever record it is, and only the parent record reports the loss
(Events). The other records are numbered 0 to 3. A Sync without a record of
its own takes the lowest-numbered free one. When the windows of several open
records end in the same cycle, which can only happen after
``cfg_sync_interval`` changed while they were open, the lowest-numbered of
them is replaced. Every good Sync pulses ``sync_seen_valid``
and every pair pulses ``sync_pair_valid``, each with its source, in any port
state, for port selection. Every good Announce pulses ``ann_valid`` with its
record.

There are four other records because a foreign-master table of port selection
holds four masters per port. Every pair of every master is therefore reported
whatever the other masters send in between, for up to four sources besides the
parent. While the port is neither UNCALIBRATED nor SLAVE (in MASTER or
PASSIVE, for example), no master is the parent and all of them use the four
other records. With a fifth source besides the parent, a Sync can find every
record open and replace the oldest one, whose pair is then not reported.

For example, take the parent A and two other masters B and C behind a switch
on one port, with every Sync interval carrying A.Sync, B.Sync, C.Sync,
A.Follow_Up, B.Follow_Up and C.Follow_Up. A's Sync waits in the parent
record, and B's and C's Syncs take a free record each. Every Follow_Up finds
its own Sync, so all three pairs complete and are reported. The same holds
when B is the parent and A and C interleave as A.Sync, C.Sync, A.Follow_Up and
C.Follow_Up, which is the case where port selection must see A's pairs to
readmit it after a sync receipt timeout.

While ``port_state`` is UNCALIBRATED or SLAVE and the Sync came from
``parent_port_id``, the pair also does the following:

* it sends the Sync pair record (``xr_kind`` 0) when the Sync's RX timestamp
  was bound.
* it starts the Delay_Req timer. The Delay_Req is offered to the builder
  ``cfg_delay_req_delay`` + 1 cycles after the Follow_Up's record, with its own
  sequenceId counter and a tag from 4 to 7.
* when the Delay_Req's completion returns a timestamp (t3), a Delay_Resp from
  the parent whose requestingPortIdentity is ``{cfg_clock_identity, PORT + 1}``
  and whose sequenceId matches the Delay_Req completes the delay pair record
  (``xr_kind`` 1).

A new Delay_Req replaces the one before it. When the earlier one was still
waiting for its Delay_Resp, ``evt_delay_resp_lost`` pulses. A change of parent
ends the wait, in any cycle in which ``parent_port_id`` differs from the
parent record's source, as it ends the gap check (Events). The old parent's
answer can no longer match, so the new parent's first Delay_Req reports no
loss for it.

The records are the ones described in Internal interfaces, section "Frame
engine to delay engine". ``xr_valid`` comes one cycle after the message's
``msg_valid``, three cycles after the last word of the Follow_Up or Delay_Resp.

Events
------

A Sync in the parent record is watched for its Follow_Up.
``evt_followup_lost`` pulses, with the lost Sync's sequenceId in
``evt_followup_lost_data[15:0]``, when the parent's next Sync arrives first
or when ``cfg_sync_interval`` + 1 cycles pass without the Follow_Up. Syncs
and Follow_Ups of other masters never make a lost Follow_Up.

``evt_seq_gap`` pulses when a Sync from the parent does not carry the previous
parent Sync's sequenceId plus one modulo 2^16, whatever other masters sent
in between. Its data is
``{expected[15:0], received[15:0]}``. A wrap from 65535 to 0 is not a gap. The
first Sync after the port enters UNCALIBRATED or SLAVE, and the first Sync
after the parent changes, are never judged.

For the gap check, the parent record's Sync is dropped in any cycle in which
``parent_port_id`` differs from the record's source, also when the new parent
sends no Sync. For example, when the parent changes from A to B and back to A
before B has sent a Sync, A's first Sync after its return is not judged. A's
Syncs that arrive while B is the parent go to the other records and are not
judged either. The first Sync after the return is stored, and A's next Sync
is judged against it.

Ports
-----

Parameter ``PORT`` (default 0) is the port index. It gives the portNumber
``PORT + 1`` and ``xr_port``. Every port is in the ``clk_ref`` domain.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``, ``rst``
     - in
     - 1
     - ``clk_ref`` and its synchronous reset
   * - ``s_rx_valid``, ``s_rx_first``, ``s_rx_last``, ``s_rx_data``,
       ``s_rx_keep``, ``s_rx_status``, ``s_rx_ts``, ``s_rx_ts_epoch``,
       ``s_rx_ts_valid``
     - in
     - 1, 1, 1, 16, 2, 4, 94, 4, 1
     - RX frame bus from the MAC, no ready
   * - ``host_fwd_valid``, ``host_fwd``
     - out
     - 1, 1
     - host decision, one per frame, two cycles after last
   * - ``m_tx_valid``, ``m_tx_ready``, ``m_tx_data``, ``m_tx_first``,
       ``m_tx_last``, ``m_tx_keep``, ``m_tx_tag_valid``, ``m_tx_tag``
     - out (ready in)
     - 1, 1, 16, 1, 1, 2, 1, 3
     - TX frame bus to MAC TX
   * - ``tx_cpl_valid``, ``tx_cpl_tag``, ``tx_cpl_abort``, ``tx_cpl_ts``,
       ``tx_cpl_epoch``
     - in
     - 1, 3, 1, 94, 4
     - TX completions, one per tag
   * - ``port_state``, ``parent_port_id``
     - in
     - 4, 80
     - 1588 port state and selected master of this port
   * - ``ds_priority1``, ``ds_clock_class``, ``ds_clock_accuracy``,
       ``ds_variance``, ``ds_priority2``, ``ds_gm_identity``,
       ``ds_steps_removed``, ``ds_utc_offset``, ``ds_time_source``,
       ``ds_flags``
     - in
     - 8, 8, 8, 16, 8, 64, 16, 16, 8, 16
     - dataset sent in Announce
   * - ``ann_valid``, ``ann_record``
     - out
     - 1, 248
     - good Announce, record layout ``SQ_ANN_W``
   * - ``sync_seen_valid``, ``sync_seen_src``
     - out
     - 1, 80
     - good Sync from any source
   * - ``sync_pair_valid``, ``sync_pair_src``
     - out
     - 1, 80
     - matched Sync and Follow_Up from any source
   * - ``xr_valid``, ``xr_port``, ``xr_kind``, ``xr_master_ts``,
       ``xr_slave_ts``, ``xr_slave_epoch``, ``xr_correction``
     - out
     - 1, 1, 1, 78, 94, 4, 64
     - exchange records to the delay engine

Configuration, status, events and counters
------------------------------------------

The configuration inputs are read while the engine runs. The builder takes
them into its snapshot with each request, so a change reaches the next frame
built and never part of a frame on the line. The parser samples
``cfg_transport`` with the first word of each frame.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
     - suggested reset value
   * - ``cfg_transport``
     - 2
     - 0 for L2, 1 for UDP/IPv4, 2 for UDP/IPv6, 3 taken as L2
     - 0
   * - ``cfg_domain``
     - 8
     - domainNumber sent and accepted
     - 0
   * - ``cfg_mac_addr``
     - 48
     - source MAC, first byte on the wire in bits 47:40
     - board specific
   * - ``cfg_ip_addr``
     - 32
     - source IPv4 address, first byte in bits 31:24
     - board specific
   * - ``cfg_ip6_addr``
     - 128
     - source IPv6 address, first byte in bits 127:120
     - FE80::1 plus the port number
   * - ``cfg_ip6_scope``
     - 4
     - scope nibble X of the destination group FF0X::181
     - 0xE
   * - ``cfg_clock_identity``
     - 64
     - clockIdentity of this clock
     - board specific
   * - ``cfg_sync_interval``
     - 32
     - Sync period and Follow_Up timeout, in cycles, nonzero
     - ``SYNC_INTERVAL_RESET``
   * - ``cfg_announce_interval``
     - 32
     - Announce period in cycles, nonzero
     - ``ANNOUNCE_INTERVAL_RESET``
   * - ``cfg_log_sync_interval``
     - 8
     - logMessageInterval of Sync, Follow_Up and Delay_Resp
     - ``LOG_SYNC_INTERVAL_RESET``
   * - ``cfg_log_announce_interval``
     - 8
     - logMessageInterval of Announce
     - ``LOG_ANNOUNCE_INTERVAL_RESET``
   * - ``cfg_delay_req_delay``
     - 32
     - cycles from a matched Sync to its Delay_Req
     - 256
   * - ``sts_dresp_level``
     - 3
     - entries in the Delay_Resp queue, 0 to 4
     - 0 after reset
   * - ``evt_followup_lost``, ``evt_followup_lost_data``
     - 1, 32
     - lost Follow_Up, sequenceId of the Sync
     -
   * - ``evt_seq_gap``, ``evt_seq_gap_data``
     - 1, 32
     - Sync sequence gap, ``{expected, received}``
     -
   * - ``evt_dresp_queue_full``
     - 1
     - a Delay_Req was dropped
     -
   * - ``evt_delay_resp_lost``
     - 1
     - a Delay_Req was replaced before its Delay_Resp came
     -
   * - ``cnt_clear``
     - 1
     - clears every counter. An increment in the same cycle leaves 1
     -
   * - ``cnt_rx_ptp``
     - 32
     - handled messages with clean status
     - 0
   * - ``cnt_tx_ptp``
     - 32
     - frames handed to MAC TX, counted at their last word
     - 0
   * - ``cnt_followup_lost``, ``cnt_seq_gap``, ``cnt_dresp_drop``
     - 32
     - the events above
     - 0
   * - ``cnt_tx_abort``
     - 32
     - completions with ``tx_cpl_abort``, any tag
     - 0
   * - ``cnt_rx_ip6_err``
     - 32
     - ``ip6_error`` pulses of the parser, UDP/IPv6 length and checksum failures
     - 0

Reset
-----

``rst`` clears every control register: the parser's position, the Sync
records, the Delay_Req state, both timers, all sequenceId counters, the
Delay_Resp queue and the counters. A frame on the RX bus during reset is
dropped without a decision, which is harmless because MAC RX and the host RX
FIFO are reset in the same domain. A frame starting in the first cycle after
reset is parsed normally. The TX bus is idle in the cycle after any reset
cycle, and a port in MASTER sends its first Sync and Announce right after
reset. MAC TX is reset together with the engine, so no completion is awaited
across a reset.

Known limitations
-----------------

* One-step masters are not supported. A Sync without its Follow_Up is
  reported as a lost Follow_Up.
* 802.1Q tagged frames and IPv4 headers with options go to the host.

Verification
------------

The tests live in the ``ptp`` group and run with
``python3 dv/run_tests.py -k ptp_``. Expected values come from the block's
reference model (``dv/model/sqmodel``, modules ``ptp``, ``eth`` and
``tshark``), which builds, parses and classifies frames of all three
transports independently of the RTL, from its model of the slave side's Sync
records (module ``ptp_records``), and from tshark, which decodes every frame
the engine builds from a pcap file with IP and UDP checksum validation on. A
frame that tshark flags fails the test, and a missing tshark fails it too. The
bound checkers for the parser, the builder, the engine and the slave side's
Sync records run in every test.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``ptp_rx::random_frames``
     - 320 random frames over both transports: all handled types with random
       fields and negative correctionFields, other transport, wrong domain and
       version, unhandled types, non-PTP frames, VLAN tags, bad IPv4 checksum,
       port, fragment, protocol and IHL, short frames and messageLength, bad
       status, odd lengths and gaps inside frames. Every decision, its timing
       and every record field is compared with the model
   * - ``ptp_rx::line_rate``
     - 120 back-to-back 60-byte frames without idle cycles
   * - ``ptp_rx::reset_mid_frame``
     - reset in three places of a frame, then a frame in the first cycle after
       reset
   * - ``ptp_engine::master_frames``
     - master over both transports: Sync, Follow_Up, Announce and Delay_Resp
       checked against the completions and Delay_Reqs, then decoded by tshark
       (IPv4 checksum, ports, TTL, every PTP field)
   * - ``ptp_engine::slave_side``
     - slave over both transports: sequence 65533 to 1 across the wrap without
       events, a gap (``{2, 3}``), a lost Follow_Up by the next Sync and by
       timeout, Sync without bound timestamp, a Delay_Resp for another port,
       exact records and counters, Delay_Req decoded by tshark
   * - ``ptp_engine_masters::interleaved_masters``
     - SLAVE with a second master on the port, its Sync or its whole pair
       between the parent's Sync and Follow_Up in three orders over 12
       rounds. Every parent pair gives its exact record and a Delay_Req, and
       both masters' Syncs and pairs are reported. A parent Sync without a
       Follow_Up is lost at the parent's next Sync and at the timeout, never
       at the other master's Sync, and a gap in the parent's sequence is
       found across the other master's Syncs
   * - ``ptp_engine::delay_resp_wait_parent_change``
     - a Delay_Req to parent A waits for its answer when B becomes the
       parent. A's answer after the change is ignored, and B's first
       Delay_Req reports no loss. With B as parent throughout, its unanswered
       Delay_Req is reported at the next one, and a flip of the parent to A
       and back for 6 cycles ends the wait again
   * - ``ptp_engine_records::four_masters_interleaved``
     - four masters other than the parent send every Sync before any
       Follow_Up, on a port in MASTER, PASSIVE and SLAVE, and every pair is
       reported with its source
   * - ``ptp_engine_records::parent_change_gap``
     - the parent changes from A to B and back to A while B sends no Sync.
       A's first Sync after the return gives no gap, and a real gap after it
       is found. The same holds for a flip of the parent to C for 6 cycles
       in SLAVE
   * - ``ptp_engine_records::oldest_record_replaced``
     - with five and six sources besides the parent, a Sync that finds every
       record open replaces the one whose window ends first, whose pair is
       then not reported
   * - ``ptp_slave_ties``
     - the slave side alone on a port in MASTER. Four sources take records 0
       to 3 with windows that end together in records 0 and 1, 2 and 3, or 1
       and 3, and a fifth source's Sync must replace the lowest-numbered of
       the two. Without a tie it replaces the record whose window ends first
   * - ``ptp_engine_records::random_sources_l2``, ``random_sources_udp``
     - 2,000 (Layer 2) and 1,500 (UDP/IPv4) random Syncs and Follow_Ups of
       up to six masters, with lost Follow_Ups, gaps, nanoseconds out of
       range and changes of port state and parent. Every report is compared
       in cycle and value with the model of the Sync records
       (``dv/model/sqmodel/ptp_records.py``)
   * - ``ptp_engine::foreign_sync_and_states``
     - Sync from the parent in LISTENING, from another master in SLAVE, from
       the parent in UNCALIBRATED, and an Announce record
   * - ``ptp_engine::built_frames_parse_back``
     - frames built as master are fed back to the engine as slave, and its
       Delay_Req back to the engine as master, over both transports
   * - ``ptp_engine::delay_resp_queue_full``
     - six Delay_Req while MAC TX stalls: four answered in order, two dropped,
       counted and reported
   * - ``ptp_engine::sync_abort``
     - an aborted Sync has no Follow_Up and is counted
   * - ``ptp_engine::counter_clear``
     - clear together with an increment
   * - ``ptp_engine::reset_in_traffic``
     - reset in the middle of a TX frame and with a Sync pending, then a full
       exchange right after reset

   * - ``ptp_rx_ipv6::parser_rules``
     - every UDP/IPv6 acceptance rule against the model's verdict, with clean
       and bad MAC status: bad and zero checksum, an extension header, IP
       version, wrong port for the class, odd UDP length, bytes past the UDP
       length, with and without the trailer, UDP length below
       8 + messageLength, payload length below the UDP length, a frame
       shorter than the payload length, messageLength below the fixed length,
       and frames of 62 to 65 bytes that end before messageLength. The host
       decision, the record and ``ip6_error`` are compared
   * - ``ptp_rx_ipv6::other_transports_never_count``
     - the same frames on Layer 2, UDP/IPv4 and transport 3 ports never
       pulse ``ip6_error``
   * - ``ptp_rx_ipv6::random_line_rate``
     - 400 random frames, mostly back-to-back, against the model
   * - ``ptp_engine_ipv6::master_and_slave_frames``
     - every message the engine sends over UDP/IPv6, byte for byte against the
       model frame and clean in tshark
   * - ``ptp_engine_ipv6::sync_with_zero_checksum``
     - a Sync whose checksum computes to zero leaves with 0xFFFF
   * - ``ptp_engine_ipv6::back_to_back_spacing``
     - back-to-back requests leave with one idle cycle on every transport
   * - ``ptp_engine_ipv6::error_counter``
     - ``cnt_rx_ip6_err`` counts the counted frames and clears
   * - ``ptp_engine_ipv6::receive_rules``
     - an IPv6 slave exchange with an accepted Delay_Resp and Announces (odd
       UDP length, bytes past the UDP length and past the payload), and
       rejected frames (IP version 4, short messageLength), each decision and
       the counter against the model
   * - ``ptp_engine_snapshot::snapshot_l2``, ``snapshot_ipv4``,
       ``snapshot_ipv6``
     - 120 configuration and dataset changes one cycle before, at and one
       cycle after request acceptance and in the middle of the address words.
       Every frame equals the model frame built wholly from the old or wholly
       from the new values

All of these pass. The engine also runs in every top-level test, where the master and slave sides are
checked against the model master and peer and every frame is decoded by tshark
(Verification, Top-level tests). Its synthesis, alone and in both tops, is
given in Synthesis and timing.
