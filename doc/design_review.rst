Design review
=============

The DR rows are faults found in the draft design before any RTL was written,
each shown by a concrete case worked through it. The R2 rows come from a
second pass over the draft design with six more cases, and the F rows are
faults that tests, proofs and the gate-level checks found later in the
design. Each row gives the failing case, its severity, the fix, and the
tests that cover it. Unit tests are
named ``group::test`` (the group is the name given to ``dv/run_tests.py
-k``). Every test named here passed in its last run.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Locked OC, link drop and re-link with the bit-slide changed by 5. The
       main loop reloads its setpoint without a bump, but a positional time
       loop walks the setpoint back to its old value and the PPS ends 4 ns off
     - high
     - the time loop is incremental, its correction is added to a base
       latched at engagement, and the correction and accumulator clear at
       every engagement
     - ``servo_unit::relink_no_drag_back``. Top level:
       ``top_oc_slave::test_oc_relock_faults``, ``top_bc_service::test_bc_relink``
       (re-link with a changed bit-slide), ``top_bc_failover::test_bc_failover``
       (phase step at failover)
   * - DR-2
     - Valid time, holdover leaves the clock 20 ns ahead. Backward steps are
       forbidden and the slew range was under one cycle, so acquisition
       looped forever
     - high
     - the phase setpoint is unbounded and wraps through whole cycles, so any
       offset can be slewed. A backward offset above the step threshold is
       slewed and logged
     - ``servo_unit::backward_offset_slewed``. Top level:
       ``top_oc_slave::test_oc_relock_faults`` (holdover ends 20 ns ahead,
       time never decreases)
   * - DR-3
     - A reset of the rx domain alone clears the SFD toggle and number, the
       ref side counts a phantom toggle, and every later timestamp is bound to
       the wrong frame. The same happens for a ref reset alone
     - high
     - the toggle, both numberings and the pending timestamps are cleared by
       the CDC FIFO reset handshake, and the ref side ignores the toggle
       until it completes
     - ``common_wrappers::sync_pulse_resets``, ``::sync_handshake_resets``,
       ``::async_fifo_traffic_and_resets``, ``mac::rx_sfd_guard_after_flush``,
       ``mac::rx_reset_rx_domain``, ``mac::rx_reset_ref_domain``. Top level:
       ``top_oc_master::test_oc_domain_resets``,
       ``top_bc_service::test_bc_domain_resets``
   * - DR-4
     - After reset the time of day is 0 s and the master is at 1.8 x 10^9 s.
       The difference is outside the interval range, so no offset is formed
       and the block never locks without the host
     - high
     - while time is not valid an out-of-range difference sets the time of
       day from t1, the corrections and the delay, on the edge grid. While
       valid it is a fault
     - ``delay_oc::test_first_acquisition``. Top level:
       ``top_oc_slave::test_oc_slave_lock``
   * - DR-5
     - A step at first lock leaves the offset window full of pre-step
       samples, so the clean run logs outliers, and an exchange straddling the
       step has a round trip wrong by the step
     - medium
     - timestamps carry the step epoch, the offset window clears on every
       step, and an exchange whose t2 and t3 epochs differ is discarded and
       counted without an event
     - ``delay_oc::test_epoch_straddle``. Top level:
       ``top_oc_slave::test_oc_slave_lock`` (no fault event in the clean run)
   * - DR-6
     - MAC TX added the PCS and SerDes latency and the delay engine
       subtracted a TX delay that included it again, 48 ns off in a worked
       case
     - high
     - one reference plane at the SerDes parallel ports. The programmed
       delays cover only what lies beyond them
     - ``pcs_tx::tx_latency_exact`` (TX latency exactly 4),
       ``mac::rx_timestamp_phases``, ``mac::rx_timestamp_first_ns_of_second``,
       ``mac::tx_epoch_and_rollover``. Top level:
       ``top_oc_slave::test_oc_slave_lock`` with fixed delays and asymmetry
   * - DR-7
     - A step that is not a multiple of 16 ns leaves every edge off the grid
       and the PPS late by the remainder
     - high
     - steps and sets are whole cycles with a zero fraction, the remainder
       goes to the phase setpoint, and trim is refused while the main loop is
       engaged
     - ``tod_test_build::test_trim_and_engaged``,
       ``tod_test_build::test_grid_alignment``. Top level:
       ``top_oc_slave::test_oc_slave_lock``
   * - DR-8
     - The recovery port was the SLAVE port, but UNCALIBRATED becomes SLAVE
       only at LOCKED, so no offset ever reached the time loop
     - medium
     - the recovery port is the port in UNCALIBRATED or SLAVE, and the slave
       exchanges run in both
     - ``portsel_oc::cold_start``. Top level:
       ``top_oc_slave::test_oc_slave_lock``
   * - DR-9
     - A "t4 after t3" check compares master and slave time, so a slave ahead
       after holdover fails every exchange and never re-locks
     - high
     - order checks within one clock only: t4 after t1, t3 not before t2, and
       a round trip between zero and a limit
     - ``delay_oc::test_order_checks``. Top level:
       ``top_oc_slave::test_oc_relock_faults`` (re-lock with the slave ahead)
   * - DR-10
     - With a 1.5-interval sync receipt timeout, one Sync lost to a CRC error
       is master loss
     - high
     - the sync receipt timeout is 2.5 intervals, and master-loss latency is
       counted from the first missing Sync
     - ``portsel_oc::sync_receipt_timeout``. Top level:
       ``top_oc_slave::test_oc_relock_faults``
   * - DR-11
     - A 10 ms link_timer makes auto-negotiation alone 20 ms, ten times the
       test-build re-lock budget
     - high
     - link_timer is a parameter, 1,024 cycles in the test build
     - ``pcs_top::top_autoneg_with_partner``. Top level:
       ``top_oc_slave::test_oc_relock_faults`` (auto-negotiation enabled)
   * - DR-12
     - The beat period is N + 1 reference cycles, not N
     - low
     - the detector takes the beat period as N helper cycles, N + 1
       reference cycles (DDMTD phase detector, Latency and rates)
     - ``dmtd_unit::tag_period`` (tags every 256 to 258 cycles, 257 on
       average). No top-level test
   * - DR-13
     - The lock, re-lock, fault and failover runs total about four million
       cycles, which fits ten minutes only at several thousand cycles per
       second
     - medium (risk)
     - clock edges come from a Verilog harness and Python works per word and
       per frame
     - the cycles per second reported by ``top_oc_slave::test_oc_slave_lock``
       (``make test``)
   * - R2-1
     - Re-patched to a shorter fiber, the stored delay is kept. The first
       Sync before any new round trip gives a wrong offset, the empty window
       passes it, and time steps forward by the old delay minus the new one,
       which can then only be slewed
     - high
     - a port's delay and both windows are cleared when its link, its master
       or the recovery port changes, and no offset is produced until a new
       round trip completes on that port
     - ``delay_oc::test_stale_delay_after_link_change``. Top level:
       ``top_oc_relink::test_oc_relink_stale_delay``
   * - R2-2
     - A master stops sending Sync but keeps announcing. The sync receipt
       timeout declares master loss, but the comparison still prefers it, so
       the BC never moves to the usable second master
     - high
     - after a sync receipt timeout that master is left out of the comparison
       on that port until three consecutive Sync and Follow_Up pairs arrive
       from it
     - ``portsel_bc::failover_on_stopped_sync``. Top level:
       ``top_oc_masters::test_oc_excluded_master_readmitted`` and
       ``top_bc_masters::test_bc_excluded_master_readmitted``, with another
       master's Sync between the excluded master's Sync and Follow_Up
   * - R2-3
     - Failover to a master 100 ns ahead. The main loop engages without a
       bump, but the time loop then steps the time of day by 96 ns, far more
       than one detector LSB
     - high
     - after a change of recovery port with valid time the sequencer forbids
       steps until lock is regained, so offsets of both signs are slewed
     - ``fault_mgr_bc::recovery_port_change``, ``servo_unit::failover_no_step``.
       Top level: ``top_bc_failover::test_bc_failover`` checks every
       ``clk_ref`` and PPS edge and the time of day through the failover, and
       ``top_bc_failover::test_bc_failover_ahead`` fails over to a master 20 ns
       ahead
   * - R2-4
     - A master boots near 0 s, the slave locks, then the master jumps to
       1.8 x 10^9 s. The out-of-range difference with valid time sends the
       sequencer to holdover, and the next attempt does the same, forever
     - medium
     - three consecutive Syncs from the same master that agree on a forward
       out-of-range difference are logged and applied as a forward set. A
       backward one stays a fault
     - ``delay_oc::test_master_jump``. No top-level test
   * - R2-5
     - A rate trim in holdover leaves the edges at 16k + 5 ns. After re-lock
       the PPS is 5 ns late while the block reports lock
     - high
     - before the main loop engages the sequencer asks the time of day to walk
       forward to the next grid point, with the host trim locked out, and the
       grid is asserted while engaged. ``align_req`` stays high through the
       cycle of the ``main_engage`` pulse, because the servo's
       ``main_engaged`` rises one cycle after it
     - ``tod_test_build::test_grid_alignment``, ``fault_mgr_oc::acquire_stages``
       (the sequencer waits for the grid), the grid assertion in
       ``sq_tod_checker``, the ``align_req`` assertion in
       ``sq_sequencer_checker``. Top level:
       ``top_oc_recovery::test_oc_holdover_trim_engage_on_grid`` (holdover
       with trims of 100, 2721 and 4999, then re-lock on the grid)
   * - R2-6
     - Port 0 loses its link while the host keeps sending to both ports. If
       host frames wait for the link, the shared TX stream stalls and port 1
       starves
     - medium
     - host frames for a port whose link is down are accepted, discarded and
       counted by the MAC, including those already queued, and a full FIFO
       waits a bounded time
     - ``mac::tx_link_drop``, ``host_streams_bc::tx_stuck_port_does_not_block``.
       No top-level test
   * - F-1
     - Cold start with 8 ns of sub-cycle offset. Slewing it at the reset slew
       limit takes about 40 Sync intervals against a 16-interval time
       timeout, so acquisition needed 2 to 4 passes, and a holdover that
       ended 20 ns ahead went through repeated timeouts
     - medium
     - offsets beyond 9 ns are stepped by whole cycles in TIME_ACQUIRE where
       the direction is allowed, the time timeout restarts on every time
       update that makes progress at the slew limit, and its reset value
       covers a 9 ns slew
     - ``servo_unit::acquire_step_limit``, ``servo_unit::slew_progress_pulses``,
       ``servo_loop::cold_start_one_pass``, ``servo_loop::holdover_ahead_one_pass``,
       ``fault_mgr_bc::time_timeout_slew_progress``. Top level:
       ``top_oc_cold_start`` (seven offsets and word-divider phases, one pass)
   * - F-2
     - Every cold start and re-link logged a lock loss and restarted, because
       port selection reports the first parent of a new recovery port one
       cycle after the acquisition starts
     - low
     - the sequencer ignores a master change of the recovery port in the
       first cycle of an acquisition
     - ``fault_mgr_bc::first_parent_not_a_loss``,
       ``fault_mgr_oc::first_parent_not_a_loss``. Top level:
       ``top_oc_cold_start::test_oc_cold_start_one_pass`` fails on any lock-loss
       record
   * - F-3
     - The source of a held-word crossing is reset again while the
       destination is still in reset after power-up. A stale synchronized
       copy of the other side's reset let a toggle be cleared after the other
       side had left reset, so a word was delivered twice or lost. The pulse
       synchronizer gave a phantom pulse in the same case
     - high
     - no reset moves a toggle. The acknowledge only copies the synchronized
       request, waits in a destination reset alone, and discards the word
       only when the destination also sees the source in reset
     - formal ``sq_sync_handshake:overlap``, ``:powerup``, ``:stall``,
       ``sq_sync_pulse:overlap``; ``common_reset_orders`` (random resets in
       every order against a scoreboard). Only these overlap the resets of
       the two sides. ``common_wrappers::sync_handshake_resets`` and, at the
       top level, ``top_oc_master::test_oc_domain_resets`` and
       ``top_bc_service::test_bc_domain_resets`` reset one side at a time
   * - F-4
     - A write reset of the async FIFO while the read side is still finishing
       the previous flush. The write side took the old acknowledge for its
       new request, went active for a few cycles, wrote a word and left it
       unflushed, and the read side read it later
     - high
     - a flush request rises only once the previous acknowledge is low
       again, a hold level tells the other side of a reset at once, the
       acknowledge follows the request also in reset, and the handshake
       synchronizers are never reset
     - formal ``sq_async_fifo:strict``, ``:live``, ``:cover`` and
       ``common_reset_orders``, which reset the write side during a flush.
       ``common_wrappers::async_fifo_traffic_and_resets``,
       ``mac::rx_reset_rx_domain``, ``mac::rx_reset_ref_domain`` and, at the
       top level, ``top_oc_master::test_oc_domain_resets`` space their resets
       apart
   * - F-5
     - A frame reaches the RX timestamp lookup more than three SFD events
       late (a burst of runts or false carriers). Its capture has left the
       full queue, and the renumbering after the miss bound the next frame to
       a later SFD's capture with a valid timestamp
     - high
     - a miss on a number that the full queue pushed out keeps the queue and
       its numbering, and only other misses renumber
     - formal ``sq_mac_rx_ts:late``, ``:bmc``, ``:edges``; the checker's
       ``a_late_keeps_numbering``; ``mac::rx_mismatch_and_recovery`` for the
       renumbering path, ``mac::rx_runt_burst`` (no frame comes late at one
       SFD every two cycles, the densest rate MAC RX takes). No simulation
       test makes a frame late
   * - F-6
     - The synthesized OC top, started from X in Icarus and reset by the
       specified power-up sequence, never left X. 243 checks saw unknown
       control outputs, the SerDes TX words among them, because the crossing
       toggles had no reset value and the power-up alignment copied an
       unknown toggle without making it known
     - medium
     - a power-on reset ``rst_por``, synchronized into every domain, clears
       the request toggles, acknowledges, last-seen toggles and the async
       FIFO flush channels. Domain resets keep their rules
     - ``make gate-reset``, the only check that starts from X. The formal
       ``powerup`` tasks of ``sq_sync_handshake``, ``sq_sync_pulse`` and
       ``sq_async_fifo`` start from any 0/1 state, and ``top_power`` runs
       three power-ups from random contents in every release order. They
       show that the crossings recover from a random start, not from X
   * - F-7
     - A reset of the ref domain drove all-zero 20-bit words on
       ``serdes_tx_data[p]``. They are not valid code groups, so the link
       partner counted code errors (26 to 58 per reset in the power-up
       tests) and could lose synchronization, and a reset in the middle of a
       frame left invalid groups in place of the frame's end
     - medium
     - in reset the output register takes the idle that the running
       disparity needs, /I1/ for the first word after a positive disparity
       and /I2/ for every other word. The transmitter leaves reset with
       negative disparity, and a cut frame ends in idle and is dropped by the
       partner's CRC check
     - ``pcs_tx::tx_idle_in_reset``, ``pcs_tx::tx_reset_mid_frame``,
       ``pcs_top::top_ref_reset_idle`` and the bound assertion in
       ``sq_pcs_tx_checker``. Top level: ``top_power::test_por_while_locked``
       and ``top_power::test_por_release_orders`` record the far end's errors
       during ``rst_ref`` in their results (``link_errors_in_reset``) but do
       not fail on them
   * - F-8
     - A register commit at a PPS tick landed while a Sync was leaving. The
       builder read the MAC and IPv4 addresses live, so the frame carried the
       old destination words and half of the new source address, and its IPv4
       header checksum no longer matched. A failover that changed the UTC
       offset in the middle of an Announce mixed two datasets the same way
     - medium
     - the builder copies every message, configuration and dataset field into
       a snapshot in the cycle it accepts a request, and the word table and
       both checksums read only the snapshot, on every transport. Port
       selection drives ``ds_*`` from the configuration of the same cycle
       while our own dataset is in force, and loads a foreign dataset whole
       in the last cycle of a run, so the snapshot of an Announce never holds
       a dataset older or newer than its header
     - ``ptp_engine_snapshot::snapshot_l2``, ``::snapshot_ipv4``,
       ``::snapshot_ipv6``, ``portsel_dataset_bc::dataset_follows_commit``,
       ``portsel_dataset_oc::dataset_follows_commit``. Top level:
       ``top_ipv6_master::test_ipv6_address_commits``,
       ``top_ipv6_master::test_ipv6_transport_change``,
       ``top_ipv6_bc::test_ipv6_bc_failover`` (UTC offset change inside an
       Announce), ``top_snapshot::test_announce_commit_snapshot`` (Announce
       contents across commits)

UDP/IPv6
--------

The draft design for PTP over UDP/IPv6 was reviewed in the same way,
against normal operation, limits, mode changes and budgets, before its RTL
was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - V6-1
     - A Follow_Up with messageLength 44 arrives with a UDP and payload length
       of 42 and a checksum that is correct over those 42 bytes. The payload
       covers the UDP length and the checksum passes, so
       preciseOriginTimestamp would be read from bytes outside the checked
       datagram and a wrong t1 would complete an exchange
     - high
     - a frame is accepted only when 8 + messageLength <= UDP length <=
       payload length <= the bytes after the IPv6 header and messageLength is
       at least the fixed length of its type. Any other frame goes to the host
       and is counted in ``CNT_RX_IP6_ERR``
     - ``ptp_rx_ipv6::parser_rules`` (UDP length below 8 + messageLength,
       payload length below the UDP length, frame shorter than the payload,
       short messageLength), ``ptp_engine_ipv6::receive_rules``,
       ``ptp_engine_ipv6::error_counter``
   * - V6-2
     - Consecutive two-step Syncs differ only in sequenceId, so once in 65,535
       Syncs the ones' complement sum is 0xFFFF and the checksum computes to
       0x0000, which an IPv6 receiver must reject. The peer would log a
       sequence gap
     - medium
     - a computed zero is sent as 0xFFFF, in the RTL and in the model
     - ``ptp_engine_ipv6::sync_with_zero_checksum``. Top level:
       ``top_ipv6_master::test_ipv6_master`` (a source address chosen so that
       the third Sync computes to zero, decoded by tshark and accepted by the
       model slave)
   * - V6-3
     - The checksum is frame word 30. An accumulator at one word a cycle needs
       53 cycles for an Announce and 44 for a Sync, so the builder would pause
       between words or hold word 0 for 10 to 23 cycles, and a pause inside a
       frame underruns MAC TX
     - medium
     - a pipelined adder tree over the snapshot registers the checksum six
       cycles after acceptance. No pause between the first and last word, and
       one idle cycle between back-to-back frames as on the other transports
     - ``sq_ptp_tx_checker`` (``a_no_gap_in_frame``),
       ``ptp_engine_ipv6::back_to_back_spacing``. Top level:
       ``top_ipv6_master::test_ipv6_master`` (Sync and Announce due in the
       same cycle)
   * - V6-4
     - A register commit at a PPS tick lands while a Sync leaves, and words 11
       to 18 carry half the old and half the new source address while the
       checksum covers the old one. A failover that changes the UTC offset
       does the same to an Announce
     - medium
     - the snapshot of F-8, for every transport
     - as F-8
   * - V6-5
     - The draft design cited the wrong annex of IEEE 1588-2019 for UDP/IPv6
     - low
     - the annex on transport of PTP over UDP over IPv6 is cited by its title
     - none needed

ESMC
----

The draft design for the ESMC was reviewed in the same way before its RTL
was written. The ES rows are its findings. The F rows after them are faults
that the top-level ESMC tests found in the first RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - ES-1
     - The state decision runs on a table or dataset change and once per
       announce interval (16,384 cycles in the test build). A QL-DNU PDU
       accepted 100 cycles after a periodic decision leaves the port SLAVE
       and LOCKED for 16,284 cycles, past the fault bound of two Sync
       intervals. After a re-link, an Announce that arrives before the first
       PDU decides with the port ineligible, and nothing decides again for up
       to four Sync intervals
     - high
     - every change of eligibility starts a state decision at once, and the
       loss of eligibility of the recovery port is a loss of reference for
       the sequencer in the same cycle
     - ``portsel_oc::decision_after_periodic_run``,
       ``portsel_bc::decision_after_periodic_run``,
       ``fault_mgr_bc::ineligible_is_loss``. Top level:
       ``top_esmc_slave::test_esmc_oc_slave`` (QL-DNU 43, 3,992, 7,992 and
       15,992 cycles after the decision that an Announce starts, and a
       re-link with the first PDU after the first Announce),
       ``top_esmc_bc_failover`` (the same distances with failover)
   * - ES-2
     - A BC port has used its 10 PDUs of a PPS period forwarding a flapping
       QL. The recovery port's link drops and this port becomes the recovery
       port, but its QL-DNU waits for the next period while the partner
       still holds a usable QL from it, which is the timing loop that QL-DNU
       exists to prevent
     - medium
     - the tenth PDU of a period is kept for an event PDU with QL-DNU, and
       other PDUs are limited to nine
     - ``sq_esmc_checker`` (at most 10 PDUs a period, the tenth only QL-DNU),
       ``esmc_tx``. Top level: ``top_esmc_bc_failover`` (flapping QL, link
       drop after the ninth PDU, QL-DNU as the tenth)
   * - ES-3
     - Every change of the received QL was an event, so the first PDU after
       reset or link up logs an event in the clean run, and a partner sending
       10 PDUs a period can fill the event log so that a real fault is lost
     - medium
     - only a receive timeout, a fall of a qualified port to QL-DNU or below
       the minimum, and the loss of eligibility of the recovery port are
       fault events. Other changes set ``IRQ_STATUS.QL_CHANGE`` and show in
       status and counters
     - ``esmc_state``, ``fault_mgr_oc::esmc_events``. Top level:
       ``top_esmc_slave::test_esmc_oc_slave`` (clean lock with ESMC on, no
       event), ``top_esmc_bc_failover`` (flapping QL with a CRC fault, only
       the CRC record)
   * - ES-4
     - A port in LISTENING after link up is not yet the recovery port and
       sends the block QL, so a test expecting QL-DNU from an OC slave
       throughout fails after every reset and re-link
     - low
     - QL-DNU is sent from the cycle the port becomes the recovery port
       (UNCALIBRATED or SLAVE), and the block QL before that
     - ``top_esmc_slave::test_esmc_oc_slave`` (the model checks the QL of
       every PDU against the port state when it left, from reset and across
       two re-links)
   * - ES-5
     - A minimum QL of QL-DNU or of an unlisted code makes "at or above the
       minimum" accept a port that receives QL-DNU
     - low
     - eligibility also needs a rank strictly above QL-DNU, whatever the
       register holds
     - ``esmc_state``. Top level: ``top_esmc_master::test_esmc_oc_master``
       (``MIN_QL`` 0xF and 0x0, a QL-DNU port never eligible)
   * - ES-6
     - The draft design counted this clock in both cascade counts of the
       extended QL TLV and gave an originating clock zero counts, which is not what
       G.8264 defines (an eEEC increments only the cascaded eEEC count)
     - low
     - this block is one eEEC: a forwarded TLV gets the eEEC count plus one,
       an originated TLV has counts 1 and 0
     - ``model_plant`` (the model's TLV bytes decoded by tshark), ``esmc_tx``.
       Top level: ``top_esmc_bc_holdover`` (forwarded while locked,
       originated in free run and holdover, every PDU decoded by tshark)
   * - ES-7
     - With masterOnly semantics an ineligible port whose master is better
       than this clock would go to MASTER and send Sync and Announce to its
       own master, and an OC would do so after every link up until its first
       PDU arrived
     - medium
     - an ineligible port takes PASSIVE where the decision would give it
       UNCALIBRATED or SLAVE
     - ``portsel_oc::ineligible_never_master``,
       ``portsel_bc::eligibility_decisions``. Top level:
       ``top_esmc_slave::test_esmc_oc_slave`` (no Sync or Announce toward the
       master while ineligible, from reset and across a re-link),
       ``top_esmc_bc_holdover`` (a better master that sends QL-DNU is never
       served)
   * - F-9
     - One commit changes the free-run QL, the MAC address and the extended
       TLV enable, and host frames hold the line at the tick. The tick's
       information PDU carries the new address and TLV with the old QL,
       because the QL reaches the transmit QL two cycles after the commit
     - medium
     - the builder takes no request in the PPS tick cycle or the two cycles
       after it, so every PDU is built from one consistent set
     - ``esmc_tx``. Top level: ``top_esmc_master::test_esmc_oc_master``
       (commits behind host frames, every PDU wholly old or wholly new)
   * - F-10
     - A qualified locked port receives QL-DNU. Its eligibility falls a
       cycle after its received QL and the sequencer leaves LOCKED a cycle
       after that, so the block QL carries QL-DNU for two cycles and a PDU
       can send it downstream, where a qualified clock would fail over
     - medium
     - the fault manager aligns the received QL with the eligibility and
       gives the holdover QL while LOCKED on an ineligible port. The
       forwarded extended TLV follows the same rule and latency
     - ``fault_mgr_bc::qualified_fall_never_dnu``,
       ``fault_mgr_bc::block_ql_table``. Top level:
       ``top_esmc_bc_failover`` (QL fall on the locked port)
   * - F-11
     - An OC slave's coarse set of the time of day lands 230 cycles after a
       PPS edge. The forward jump fires the internal PPS tick again, the
       information timer counts it, and a second information PDU leaves in
       the same period, which also opens a new period of the rate limit
     - low
     - with ``PPS_PERIOD_NS`` passed down, the ESMC timers count only a tick
       at least half a period after the last counted one. The builder still
       holds at every tick, because commits land on all of them
     - ``esmc_jump``. Top level: ``top_esmc_slave::test_esmc_oc_slave``
       (every tick checked from reset across the first lock)

Transparent clock
-----------------

The draft design of the transparent-clock forwarding was reviewed in the same
way before its RTL was written. The TC rows are its findings. The F rows after
them are faults that the top-level tests found in the first RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TC-1
     - Transparent mode with the master on port 0 and the block's default
       dataset equal to the master's but with a lower clockIdentity. The
       block's dataset wins, no port tracks, the sequencer stays in
       FREE_RUN and residence is measured on an unsyntonized clock
     - high
     - in transparent mode both ports take the state decision of a
       slave-only clock, so the block's own dataset never wins
     - ``portsel_transparent_bc`` (the equal-dataset case against the
       model). Top level: ``top_tc_x_frames`` (equal datasets, the block
       locks and forwards)
   * - TC-2
     - A forwarded Sync is selected by MAC TX at cycle G, the servo steps the
       time of day at G+2, and the SFD time sampled at G+3 is after the step.
       The frame is on the wire and leaves with a residence wrong by the step
     - high
     - MAC TX reads the time of day at selection and adds the fixed distance
       to the SFD and the PCS latency, and the reader makes its step and age
       checks in that cycle
     - ``tc_unit::timestamps_and_steps`` (step in the selection cycle and
       just after it), ``mac::tx_four_sources_priority`` and
       ``mac::tx_forwarded_whole`` (egress time against the SFD word). Top level:
       ``top_tc_f_faults`` (host step swept cycle by cycle across a Sync's
       departure)
   * - TC-3
     - The egress link is down for 1 s. A Delay_Req waits and leaves at link
       return with a residence measured on the holdover clock, the epoch can
       wrap meanwhile, and stale Announce and Sync burst downstream
     - high
     - nothing is stored while the egress link is down, waiting frames are
       flushed at link down, a step marks every waiting event frame, and a
       maximum-residence register drops older frames
     - ``tc_unit::flushes``, ``tc_unit::age_limit``,
       ``tc_ingress_1024``. Top level: ``top_tc_f_faults`` (three link
       losses, maximum residence before and after its commit, steps while
       frames wait)
   * - TC-4
     - During one maximum-length host frame up to 19 minimum frames arrive,
       which an 8-entry descriptor queue cannot hold
     - high
     - 32 frame slots and a 2 KB buffer in a 1024 x 16 macro, the frame
       metadata stored with each frame in the buffer, the budget stated as
       a burst absorbed
     - ``tc_unit::burst_behind_host_frame``. Top level:
       ``top_tc_x_frames`` (19-frame bursts behind 1,518-byte host frames in
       both directions, and an overload that drops whole frames, counted)
   * - TC-5
     - A commit to boundary mode lands while a frame is being written. The
       frame escapes the flush and can leave after the block's own first
       Sync
     - low
     - after a commit to boundary mode nothing is selected, and frames
       waiting or being written are flushed and counted
     - ``tc_unit::flushes``. Top level: ``top_tc_f_faults`` (mode commit
       with a long frame being written at the commit tick, and back)
   * - TC-6
     - The incremental update can turn a nonzero UDP checksum into 0x0000,
       which a receiver reads as no checksum
     - low
     - a nonzero checksum that comes out zero leaves as 0xFFFF, an incoming
       zero stays zero
     - ``model_tc``, ``tc_unit::forwarding_both_directions``. Top level:
       ``top_tc_x_frames`` (IPv4 and IPv6 Syncs whose update gives 0x0000,
       decoded by tshark with checksum validation)
   * - TC-7
     - While LOCKED the time loop slews, so the local rate error times the
       residence could break the 100 ps check
     - low
     - the transparent clock description bounds the rate error by the slew
       limit and gives the bound per microsecond of residence
     - ``top_tc_l2``, ``top_tc_udp`` (every corrected Sync and Delay_Req
       checked against the model's residence while LOCKED: mean within
       +/-50 ps and RMS at most 60 ps per ingress port and window, no
       message off by more than 250 ps)
   * - TC-8
     - A Sync of another domain is timed with a clock syntonized to this
       domain's master
     - low
     - the transparent clock description states the bound
     - none needed (document only)
   * - TC-9
     - A short IPv6 frame with messageType 0 passes the classifier but its
       correctionField lies past the frame end
     - low
     - a frame is forwarded only if it holds the 34-byte common header and
       corrected only if it holds the whole 44-byte message
     - ``tc_ingress_1024`` (lengths at each boundary). Top level:
       ``top_tc_x_frames`` (IPv6 Syncs of 64, 77 and 99 bytes not
       forwarded, 96 and 105 bytes forwarded unchanged)
   * - F-12
     - A host step lands 4 to 17 cycles after a Sync's SFD, after its RX
       timestamp was taken but before its first word reaches the unit. No
       mark sees it, and the Sync leaves with a residence off by the step
     - high
     - the unit compares the epoch of the RX timestamp with the epoch in
       force at the first word and treats a mismatch as an invalid
       timestamp, so the frame is dropped and counted
     - ``tc_unit::timestamps_and_steps``. Top level: ``top_tc_f_faults``
       (step sweep)
   * - F-13
     - ``TC_MAX_RESIDENCE`` at its largest value (999,999,999 ns) and the
       largest positive rate trim: a Sync that leaves just inside the limit
       has waited 1.5 s of time of day, the seconds of ingress and egress
       differ by 2, bit 0 of the seconds reads the difference as 0, and the
       frame leaves with a residence 2 s short
     - high
     - the stored RX timestamp carries two bits of the seconds and the
       correction takes their difference modulo 4, which is 0, 1 or 2 for
       every frame that can leave
     - ``tc_seconds`` (a Sync selected 62,499,999 cycles after arrival at
       the largest trim, corrected exactly, and one a cycle later dropped
       for age)
