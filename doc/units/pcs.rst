1000BASE-X PCS
==============

The PCS turns the two GMII lanes of the MAC into 8b/10b code groups for the
SerDes and back, following IEEE 802.3 Clauses 36 and 37. Every 62.5 MHz cycle
carries two code groups in a 20-bit word. Lane 0 (bits 9:0) is the earlier
group and bit 0 of a lane is bit ``a`` of ``abcdeifghj``. The transmit path and
auto-negotiation run on ``clk_ref``, the receive path on the recovered clock
``clk_rx``, and ``sq_pcs`` joins them.

.. list-table::
   :header-rows: 1

   * - module
     - clock
     - job
   * - ``sq_pcs_tx``
     - ``clk_ref``
     - transmit ordered sets and encoding, fixed latency
   * - ``sq_pcs_rx``
     - ``clk_rx``
     - comma alignment by bit-slip, decoding, synchronization, receive state machine
   * - ``sq_pcs_rx_fsm``
     - none
     - one step of the receive state machine, used twice per word
   * - ``sq_pcs_enc``, ``sq_pcs_dec``
     - none
     - 8b/10b tables for one code group
   * - ``sq_pcs_an``
     - ``clk_ref``
     - Clause 37 arbitration, base page only
   * - ``sq_pcs``
     - both
     - the above, the crossings, status, counters and events

Transmit
--------

``sq_pcs_tx`` has three register stages. The first registers ``tx_en``,
``tx_er``, ``txd`` and ``xmit``. The second runs the Clause 36 transmit state
machine over lane 0 and then lane 1 and picks a code group for each. The third
encodes both groups, carrying the running disparity from lane 0 into lane 1,
into ``serdes_tx_data``. An octet that MAC TX drives in cycle ``c`` is
therefore sampled by the SerDes at the edge that starts cycle
``c + SQ_PCS_TX_LATENCY`` (4).

Ordered sets of two or four groups (``/I/`` and ``/C/``) always start in
lane 0, which makes every word boundary an ordered-set boundary in data mode.
The idle is chosen in the third stage from the disparity in force, ``/I1/``
when it is positive and ``/I2/`` otherwise, so every idle leaves the
disparity negative.

In reset the third stage makes the same choice from the disparity in force,
so the first word of a reset can be ``/I1/`` and every later one is ``/I2/``.
Stage 2 resets to ``/I2/`` and stage 1 to CONFIGURATION, so the first words
after a reset are ``/I2/`` and then ``/C/``.

A frame must start in lane 0. Its first octet (a preamble octet) is replaced by
``/S/``, and the following octets go out as data groups, or ``/V/`` where
``tx_er`` is set. The end is ``/T/ /R/``, with one more ``/R/`` when the
first ``/R/`` falls in lane 0, so idle resumes in lane 0. With ``tx_er`` high
after the frame (carrier extension, ``txd`` = 0x0F) we send ``/R/`` for each
octet, or ``/V/`` when ``txd`` is something else, and then the same
``/R/`` ending. Some examples, one word per column:

.. list-table::
   :header-rows: 1

   * - case
     - word n
     - word n+1
     - word n+2
   * - last octet in lane 0
     - D, ``/T/``
     - ``/R/``, ``/R/``
     - ``/K28.5/``, D
   * - last octet in lane 1
     - D, D
     - ``/T/``, ``/R/``
     - ``/K28.5/``, D
   * - ``tx_en`` rises in lane 1
     - ``/V/``, ``/V/``
     - D, D
     - ...

A frame with ``tx_en`` and ``tx_er`` both set on its first octet is sent as
``/S/ /V/``. A frame that starts in lane 1 is not allowed by the MAC. We send
``/V/ /V/`` in its place so the partner sees a false carrier rather than a
frame.

While ``xmit`` is CONFIGURATION the words alternate between
``/K28.5/ /D21.5/``, the configuration word, ``/K28.5/ /D2.2/`` and the word
again. The word is taken from ``tx_config_reg`` at the start of each ordered
set, so its two halves always match. A change of ``xmit`` takes effect at the
next ordered-set boundary. A switch to CONFIGURATION cuts a frame short, and a
switch from IDLE to DATA waits for a word with ``tx_en`` and ``tx_er`` low, so
a frame already under way is not sent.

Receive
-------

``serdes_rx_data`` is sampled by the input register. Three more register
stages follow:

1. Both lanes are decoded and the last two words are searched for a comma.
2. The running disparity is applied to both lanes, which gives the code and
   disparity errors, and the synchronization state machine takes two steps.
3. The receive state machine takes two steps and drives ``rx_dv``, ``rx_er``
   and ``rxd``.

Decoded octets appear on these registered outputs ``SQ_PCS_RX_LATENCY`` (3)
edges after the input register samples the word. The latency does not depend
on the bit-slide, because the alignment is done in the SerDes. ``rx_sync`` is
registered with the GMII outputs.

The decoder takes the octet from the 6b and 4b sub-blocks and re-encodes it in
both running disparities. A group is valid in a column exactly when the
re-encoded group equals the received one. A group that is valid only in the
other column is a disparity error, and a group valid in neither is a code
error. The running disparity after each group follows the sub-block rules of
Clause 36, valid or not, so the receiver stays in step with the transmitter
after an error.

Comma alignment
~~~~~~~~~~~~~~~

While the synchronization state machine is in LOSS_OF_SYNC, we look for the
seven-bit comma (``0011111`` or ``1100000``) at each of the 20 bit positions
of the previous word, spilling into the current one. A comma at position
``p`` needs ``(20 - p) mod 20`` bit-slip pulses to reach bit 0 of lane 0,
because each pulse moves every bit one position later. We pulse
``serdes_rx_bitslip`` once the comma has been seen at the same non-zero
position six times in a row (words without a comma do not count), then wait
32 cycles before looking again. The SerDes may deliver wrong words for 16
cycles after a pulse, so those are never counted. Pulses are therefore at
least 38 cycles apart. Six sightings are needed, not fewer, because a dead link
delivers random words, and in those four sightings in a row turn up about once
in 30,000 cycles. A full alignment from the worst phase takes 19 slips, about
700 cycles with idles and somewhat more with ``/C/`` ordered sets, whose comma
comes every other word.

The bit-slide (``rx_bitslide``, ``sts_bitslide``) counts the pulses issued
since the last receive reset, modulo 20. The SerDes keeps its own count
across a loss of signal and a re-link and restarts it only with the receive
reset, so the two always agree: after a re-link with a new word phase, after
a loss of sync on a live link, and after a reset of the receive domain alone.

Synchronization and receive state machines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Lane 0 is always the even position. The synchronization state machine is that
of Clause 36, with ``cgbad`` being an invalid group (either error) or a comma
in lane 1. Three comma and data pairs acquire sync. In sync, each bad group
takes it one level down and four good groups in a row bring it one level up,
so four bad groups with fewer than four good ones between them lose sync.

The receive state machine follows Clause 36 as well. Its end-of-packet checks
(``/T/R/K28.5/``, ``/T/R/R/``, ``/R/R/R/``, ``/R/R/S/``, the early ends) look
at the two groups after the current one, which for lane 1 are both lanes of the
next word. Stage 3 reads them from the stage 1 register, where the running
disparity is not yet known, so the look-ahead matches groups by identity only.
``/T/`` followed by two ``/R/`` gives one octet of carrier extension on
GMII (``rx_er`` with 0x0F), as the standard has it. ``/S/`` is delivered as
0x55 with ``rx_dv``. A frame with an error group shows ``rx_er`` with
``rx_dv`` on that octet, and a false carrier shows ``rx_er`` with 0x0E.

The receive side also counts, in received ordered sets, what auto-negotiation
needs: the last configuration word, three matching words in a row ignoring the
acknowledge bit (ability match), three identical words with the acknowledge
bit (acknowledge match), three ``/I/`` in a row (idle match) and any
RUDI(INVALID).

Auto-negotiation
----------------

``sq_pcs_an`` is the Clause 37 arbitration state machine for the base page:
AN_ENABLE, AN_RESTART, ABILITY_DETECT, ACKNOWLEDGE_DETECT,
COMPLETE_ACKNOWLEDGE, IDLE_DETECT, LINK_OK and AN_DISABLE_LINK_OK. The
link timer is the parameter ``LINK_TIMER_CYCLES`` (625,000 in the product, 1,024
in the test build). We advertise ``cfg_an_ability`` with bit 15 (next page)
and bit 14 (acknowledge) cleared, and the state machine sets bit 14 itself.

Negotiation restarts (AN_ENABLE) on a ``cfg_an_restart`` pulse, on a change of
``cfg_an_enable``, on loss of sync and, while ``cfg_an_enable`` is high, on
RUDI(INVALID). It also restarts when the partner sends a zero word (its own
restart), and from LINK_OK when the partner's ``/C/`` words match again. With
``cfg_an_enable`` low the state machine sits in AN_DISABLE_LINK_OK and
``xmit`` is DATA whenever sync is acquired. The partner's page, acknowledge bit included, is kept in
``sts_an_partner`` from COMPLETE_ACKNOWLEDGE on and cleared at each restart.
When its remote fault bits (13:12) are not zero, ``evt_remote_fault`` pulses
with the page in ``evt_remote_fault_data[15:0]``.

A successful negotiation takes about three link timers after sync, which is a
little over 3,100 cycles in the test build.

RUDI(INVALID) comes from the receive state machine only while our own
``xmit`` is CONFIGURATION (a group that sends it to RX_INVALID) or not DATA
(loss of sync), as Clause 36 has it (IEEE 802.3, Figures 36-7a and 36-7b).
A damaged or cut ``/C/`` from the partner therefore restarts negotiation up to
the end of COMPLETE_ACKNOWLEDGE and is ignored once we send idles. A cut set
looks like ``/K28.5/D21.5/`` followed by ``/K28.5/D16.2/``, where the second
``/K28.5/`` should have been a data group. A partner that follows the Clause 36
transmit ordered-set state diagram always finishes a ``/C/`` before it acts on a
change of ``xmit``, so only a broken partner or a bit error does this.

With ``cfg_an_enable`` low we ignore RUDI(INVALID) altogether. While sync is
lost our ``xmit`` is not DATA, so the receive side flags RUDI(INVALID) in
its summary word, and that word can reach ``clk_ref`` a few cycles after sync
is back and the state machine has entered AN_DISABLE_LINK_OK. Taken as a
restart, it would drop the link for one cycle just after the link-up.

Note that the state machine sees the receive side late. A received word takes
about 10 to 15 ``clk_ref`` cycles through the pipeline and the summary
handshake, and ``xmit`` takes 2 to 3 ``clk_rx`` cycles the other way. A
RUDI(INVALID) from the last words of COMPLETE_ACKNOWLEDGE can therefore
restart negotiation shortly after IDLE_DETECT has been entered, and for a few
cycles after that entry a bad ``/C/`` still counts, because the receive side
has not yet seen ``xmit`` change.

Clock crossings
---------------

The receive side keeps a summary word (sync, bit-slide, configuration word,
the three matches, a sticky RUDI(INVALID) and three 8-bit saturating error
deltas) and offers it to ``sq_sync_handshake`` in every cycle. When a word is
taken, the deltas restart from that cycle's events, so no event is counted
twice or lost. On the reference side each delivered word updates the status
and adds its deltas to the 32-bit counters. A new word arrives every few
cycles, far below the link timer.

``xmit`` goes to the receive side through ``sq_sync_level`` as two bits
(CONFIGURATION, DATA). On the jump from DATA to CONFIGURATION both bits
change, and for one cycle the receive side may see IDLE or both bits set, which
it takes as CONFIGURATION. Neither harms the receive state machine.

A level from the receive side, low in its reset and for eight cycles after it,
reaches ``clk_ref`` through ``sq_sync_level``. While it is low the reference
side reports no sync and ignores the status in delivered words, but still adds
their error deltas. A summary taken before a receive reset may be delivered
during it, and the eight cycles make sure it lands while the level is low.

Resets
------

A reset of the receive domain alone drops ``sts_sync`` and the link within
six ``clk_ref`` cycles, counts one loss of sync if the link was in sync and
pulses ``evt_loss_of_sync``. The reference-side counters keep their values.
A frame being received is cut, because ``rx_dv`` falls in the reset.
After the reset the receiver aligns and synchronizes again, and the link
negotiates again because the partner saw our ``/C/``.

A reset of the reference domain alone clears the status, the counters and
negotiation. The receive side keeps running and stays in sync, the summary
handshake resumes, and the error deltas collected during the reset are counted
after it. While negotiation runs, ``xmit`` is not DATA and the receive side
delivers no frames, so nothing reaches MAC RX until the link is up again.

Ports
-----

``sq_pcs`` has the parameter ``LINK_TIMER_CYCLES``.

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
     - recovered clock and its synchronous reset
   * - ``por_ref``, ``por_rx``
     - in
     - 1
     - own domain
     - power-on reset of each domain, for the summary crossing
   * - ``tx_en``, ``tx_er``
     - in
     - 2
     - ``clk_ref``
     - GMII transmit, lane 0 in bit 0
   * - ``txd``
     - in
     - 16
     - ``clk_ref``
     - GMII transmit octets, lane 0 in bits 7:0
   * - ``serdes_tx_data``
     - out
     - 20
     - ``clk_ref``
     - registered TX word
   * - ``serdes_rx_data``
     - in
     - 20
     - ``clk_rx``
     - RX word
   * - ``serdes_rx_bitslip``
     - out
     - 1
     - ``clk_rx``
     - bit-slip pulse, registered
   * - ``rx_dv``, ``rx_er``
     - out
     - 2
     - ``clk_rx``
     - GMII receive, lane 0 in bit 0
   * - ``rxd``
     - out
     - 16
     - ``clk_rx``
     - GMII receive octets, lane 0 in bits 7:0
   * - ``rx_bitslide``
     - out
     - 5
     - ``clk_rx``
     - bit-slide for MAC RX
   * - ``rx_sync``
     - out
     - 1
     - ``clk_rx``
     - receive side in sync, aligned with the GMII outputs

Registers
---------

All of these are on ``clk_ref``.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - reset
     - meaning
   * - ``cfg_an_enable``
     - 1
     - 1 (recommended)
     - run auto-negotiation. A change restarts it
   * - ``cfg_an_restart``
     - 1
     - pulse
     - restart auto-negotiation
   * - ``cfg_an_ability``
     - 16
     - 0x0020 (recommended, full duplex, no pause)
     - advertised base page, bits 15 and 14 ignored
   * - ``cnt_clear``
     - 1
     - pulse
     - clear the three counters. An increment in the same cycle is kept
   * - ``sts_link_up``
     - 1
     - 0
     - in sync, and negotiation complete or disabled
   * - ``sts_sync``
     - 1
     - 0
     - receive side in sync, as last reported
   * - ``sts_bitslide``
     - 5
     - 0
     - bit-slide, 0 to 19, valid while ``sts_sync`` is high
   * - ``sts_an_complete``
     - 1
     - 0
     - negotiation in LINK_OK and in sync
   * - ``sts_an_partner``
     - 16
     - 0
     - partner's base page
   * - ``cnt_code_err``
     - 32
     - 0
     - code groups in neither column, counted while in sync
   * - ``cnt_disp_err``
     - 32
     - 0
     - code groups in the wrong column, counted while in sync
   * - ``cnt_loss_of_sync``
     - 32
     - 0
     - losses of sync, including a receive reset while in sync
   * - ``evt_link_up``, ``evt_link_down``
     - 1
     - 0
     - ``sts_link_up`` rose or fell
   * - ``evt_loss_of_sync``
     - 1
     - 0
     - a loss of sync reached the reference side
   * - ``evt_remote_fault``, ``evt_remote_fault_data``
     - 1, 32
     - 0
     - partner page with remote fault bits set, page in bits 15:0
   * - ``evt_slide_change``, ``evt_slide_change_data``
     - 1, 32
     - 0
     - sync came up with a bit-slide other than at the previous sync (0 after
       a reference reset), old value in bits 12:8 and new one in bits 4:0

Counters saturate at 0xFFFF_FFFF. The receive-side deltas saturate at 255
between two transfers, which only a long reference reset during a burst of
errors can reach.

Limitations
-----------

Next pages, half duplex and the Clause 36 signal_detect input are not
supported.

Verification
------------

The testbench is in ``dv/tests/pcs`` and takes its expected values from the
reference model in ``dv/model/sqmodel``. The 8b/10b table there
(``code8b10b.py``) is built from the sub-block tables of Clause 36 and checked
against full code groups typed from the standard's tables and against the
properties every 8b/10b code has. ``pcs.py`` holds the SerDes model with
bit-slip and its timing rules, and per-group models of the synchronization
and receive state machines. The
transmit test has its own per-group model of the transmit state machine, and
the wrapper test has two Clause 37 link partners. The first counts its link
timer in reference cycles and buffers a few words. The second counts it in
words, hears our words 8 to 15 words late and builds its own words 9 to 12
words ahead, which is the timing of the link model in the top-level tests.
It can also cut its last ``/C/`` short. Assertions in
``rtl/sva/sq_pcs_*_checker.sv`` run in every test. The results below are from
``python3 dv/run_tests.py -k pcs``.

.. list-table::
   :header-rows: 1

   * - build
     - tests
     - result
   * - ``pcs_code``
     - every table entry through the encoder, every 10-bit pattern through the
       decoder
     - pass
   * - ``pcs_tx``
     - 70 random frames word for word against the model, all 512 data groups
       seen, TX latency of exactly 4, ``/C/`` switching, errors and extension,
       a frame in the first cycle after reset
     - pass
   * - ``pcs_tx``
     - idle in reset checked against the model's encoder, from power-up and
       from eight resets that cut a frame (after both disparities), with a
       legal disparity across every reset and the next frame sent whole
     - pass
   * - ``pcs_rx``
     - alignment from all 20 phases with the bit-slide checked, re-link at new
       phases across random words, loss of sync and re-sync, framing against
       the model (errors, early end, false carrier, extension, bursts with
       ``/S/`` in lane 1), RX latency of exactly 3, negotiation matches, loss
       of sync while in RX_INVALID after a cut ``/C/`` in data mode against a
       Clause 36 synchronization model
     - pass
   * - ``pcs_top``
     - negotiation with a partner, restart and remote fault, negotiation off,
       exact error counts and clear, loopback, receive and reference resets
       alone in mid-traffic with a clear and a frame in the first cycle after,
       re-link with a slide change, and 300 code errors during a long
       reference reset, which must reach ``cnt_code_err`` as the saturated
       delta of 255 (``top_error_delta_saturates``)
     - pass
   * - ``pcs_top``
     - negotiation with the word-counting partner leaving COMPLETE_ACKNOWLEDGE
       before us (two divider phases, clock phases and partner latencies) and
       after us, each in one pass with no restart on either side
     - pass
   * - ``pcs_top``
     - partner cutting its last ``/C/`` while we still send ``/C/`` (we must
       restart within 60 cycles and count no error) and after we send idles
       (ignored, one clean pass)
     - pass
   * - ``pcs_top``
     - negotiation off, 24 link-ups at random word phases after a loss of
       signal, each giving exactly one link-up event and no link-down event
       beyond the real one (``top_an_disabled_relink``)
     - pass
   * - ``pcs_top``
     - reference reset while a frame goes to the partner: no code or
       disparity error at the partner, the cut frame dropped, negotiation and
       frames again
     - pass
   * - ``pcs_top_slide_reset``
     - bit-slide after a receive reset alone
     - pass
