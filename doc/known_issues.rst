Known issues
============

This list holds every missed target, failing check and feature not yet
built, a line and a reason each. Tests listed in ``dv/known_failures.txt``
run in ``make test`` and are reported without failing it. That list is
empty.

Failing or incomplete checks
----------------------------

.. list-table::
   :header-rows: 1

   * - check
     - status and reason
   * - formal depth
     - the three MAC RX timestamp binding tasks are bounded (40 cycles, and
       64 half cycles for the task with both sampling edges), and they take
       MAC RX and the CDC FIFO as free inputs under the timing assumptions
       listed in the formal proofs (MAC timestamp paths, Limits). The four
       transparent-clock tasks are bounded too (writer 53 cycles, reader 20,
       checks 24, order 24), each checks one half of a direction with the
       other cut out and with short frames, and none checks the correction
       arithmetic, which the unit test checks bit for bit. At depth 20 the
       reader sees two whole frames of four words leave in a row, with a
       MAC TX model that may take the first word earlier than the real one.
       The writer sees a second forwardable frame decided but not pushed
       and never full slots, and its covers stop at the first frame, so a
       space drop for the header writes is asserted but not shown
       reachable.
       The other proof tasks are unbounded, and the rest are covers
       (``make formal``)
   * - power-up from random contents
     - proved for the handshake, the pulse crossing and the async FIFO (the
       three ``powerup`` tasks). The event log and the MAC proofs start from
       reset. A solver's random start is always 0 or 1, so the proofs cannot
       show that the toggles become known, and a two-state simulation cannot
       show a missing ``rst_por``. Only ``make gate-reset`` shows both. The
       handshake's power-up proof does assert that ``rst_por`` clears its
       toggles
   * - ``make synth``, ``make pnr``, ``make gate``
     - not part of the test command, because together they take several
       hours
   * - mutants
     - 46 of the 49 rows are killed by their tests. M11, M27 and M34
       survive and are proved equivalent with eqy
       (``dv/mutants/known_survivors.txt``).
       ``make mutants`` fails on any other row that is not killed or could
       not run

Targets not yet met or not yet measured
---------------------------------------

.. list-table::
   :header-rows: 1

   * - target
     - status
   * - hold after layout
     - the flow still does not repair hold after detailed routing. With the
       wire RC fitted to OpenRCX in ``syn/layer_rc.tcl``, every unit keeps
       at least 0.139 ns of hold at both corners in its layout (``host_rx``
       at the slow corner, ``syn/pnr.sh <unit>`` under ``make pnr``), but the
       fitted capacitance comes from ``dmtd``, and ``host_rx`` lost 50 ps of
       hold at its SRAM inputs between estimate and extraction (0.189 ns
       against 0.139 ns)
   * - layout run time
     - ``syn/pnr.sh <unit>`` under ``make pnr``, with ``NUM_CORES=2`` and up
       to four runs at once beside other work, takes 15 to 34 minutes for
       ``esmc``, ``dmtd``, ``pcs``, ``host_tx`` and ``host_rx`` (3,500 to
       8,600 cells), 35 to 96 minutes for ``tod``, ``mac``, ``servo``,
       ``tc`` and ``fault_mgr`` (9,900 to 27,800 cells) and 123 to 178
       minutes for ``regs``, ``ptp``, ``port_sel`` and ``delay`` (23,700 to
       38,800 cells), most of it in detailed routing (synthesis description,
       Results per unit)
   * - 62.5 MHz on the whole tops
     - both tops meet 16 ns on a pre-placement netlist estimate at the slow
       corner (worst setup slack 0.950 ns in both, ``make synth``
       on revision 47ba21d). The tops are laid out only unit by unit, so no
       figure includes the wires between units
   * - gate-level test
     - ``make gate-sim`` runs ``test_oc_slave_lock`` and ``test_oc_master_l2``
       on the netlist of the OC test build of revision 47ba21d, and both
       pass with the figures of the RTL run. The BC top, and with it the
       transparent clock, the other top-level tests and timing are not
       covered at gate level. Reset from X is ``make gate-reset``, which
       passes on the OC netlist of revision 47ba21d
   * - re-lock from a -2 ppm VCXO offset on the boundary clock
     - the lock accuracy and the re-lock are measured at both ends of the
       +/-2 ppm range on the ordinary clock (``top_oc_slave`` and
       ``top_oc_slave_negative``). The boundary clock re-link
       (``top_bc_service``, ``test_bc_relink``) runs with the VCXO at +2 ppm
       only
   * - sequenceId wrap of the block's own messages
     - the block's own Sync and Delay_Req sequenceId counters never wrap in a
       top-level run, because 65,536 Syncs take 268 million cycles. The wrap
       is tested at the top level on the master's and the peer's sequenceIds
       only

Limitations of the units
------------------------

.. list-table::
   :header-rows: 1

   * - unit
     - limitation
   * - PCS
     - next pages, half duplex and the Clause 36 signal_detect input are not
       supported. Six comma sightings at one position are needed before each
       slip, so a full alignment from the worst phase takes about 700 cycles
   * - PCS
     - the interface specification does not say whether a /C/ sequence starts
       again at /C1/ when configuration is entered again. The model's link
       partner starts again, as Clause 36 does, and the model of the block's
       own transmitter continues the alternation
   * - PCS
     - the transmit mode reaches the receive side 2 to 3 ``clk_rx`` cycles
       late, so a broken /C/ in the first cycles of IDLE_DETECT restarts
       auto-negotiation
   * - MAC
     - a gap of the source inside a PTP frame shows only as an abort and no
       counter records it
   * - MAC
     - SFD event numbers are 3 bits wide, so a frame that reached the RX
       timestamp lookup eight or more SFD events late would alias. A 16-word
       CDC FIFO and a preamble of several words keep the lag well below that,
       by argument only. The ``late`` proof covers a lag of up to six events.
       A burst of empty frames at one SFD every two cycles, the densest rate
       MAC RX takes, makes no frame late (``mac::rx_runt_burst``), so no
       simulation makes a frame late and the case rests on the proof
   * - crossings
     - the source-reset synchronizer inside ``sq_sync_handshake`` can miss a
       source reset of one cycle. This matters only while the destination
       is in reset too, and a missed reset then delivers the waiting word,
       which the interface specification allows (Resets)
   * - crossings
     - the toggles of ``sq_sync_handshake`` and ``sq_sync_pulse`` and the
       flush channels of ``sq_async_fifo`` are cleared only by the power-on
       reset ``rst_por``, because a domain reset that moved them would make a
       phantom transfer. A block whose ``rst_por`` is not applied by the
       power-up rule of the interface specification has undefined crossings
   * - PTP frame engine
     - one-step masters are not supported (their Sync reports a lost
       Follow_Up), 802.1Q tags and IPv4 options send the frame to the host,
       and a Delay_Req without a bound RX timestamp is not answered
   * - PTP frame engine
     - the slave side keeps Sync records for four sources besides the
       parent, as many as a foreign-master table holds. When more sources
       interleave their Syncs and Follow_Ups on one port, a Sync that finds
       every record open replaces the one whose window ends first, and that
       pair is not reported to port selection
   * - PTP frame engine and delay engine
     - a Sync pair record of the old parent whose Follow_Up arrives in one
       of the last two cycles before a change of parent reaches the delay
       engine one or two cycles after the ``clear_port`` pulse of that
       change, because the record arbiter adds three cycles, so the delay
       engine keeps it as the port's Sync pair. The new parent's first Sync
       pair record replaces it, and no offset is computed from it because the
       clear also dropped the port's delay. Only a delay record of the new
       parent that comes before the new parent's first Sync pair record would
       be combined with it, and no test makes that case
   * - PTP frame engine
     - over UDP/IPv6 the parser checks the UDP checksum and the length rules
       but not the destination address, as over UDP/IPv4, and an IPv6 frame
       with any extension header goes to the host. Neighbour discovery and
       multicast listener reports are left to the host
   * - time of day
     - rate trim saturates at 2^19 units (8 ns) per cycle in either direction
   * - delay engine
     - the asymmetry factor is 0 for a coefficient at or below -1
   * - DDMTD
     - the sampler legs are bounded, not calibrated. Sign-off allows up to
       0.4 ns between a port leg and the ``clk_ref`` leg and 0.1 ns of
       ``clk_dmtd`` skew at the sampler flops, so a measured phase can carry
       a static error of up to 0.5 ns at each corner (DDMTD description,
       Sampler timing). The ``dmtd`` layout has 0.206 ns and 0.099 ns of leg
       difference at the slow and fast corners (``syn/pnr.sh dmtd`` under
       ``make pnr``, revision 0cd3369). The whole tops are not laid
       out, and their larger ``clk_ref`` tree may not meet the 0.4 ns limit
   * - DDMTD
     - the deglitch threshold must be at least 8 times the RMS jitter in
       detector LSBs, or clean beats can be flagged. Lowering the threshold
       while a transition is open can flag that one beat
   * - servo
     - while time is valid, a holdover that ends more than the step
       threshold ahead can only be slewed, at the slew limit (0.2 ns per Sync
       interval in the test build). Re-lock then takes about the offset
       divided by the slew limit, 104.3 Sync intervals for 20 ns
       (``make test``, ``top_oc_slave``, ``test_oc_relock_faults``). The sequencer does not
       time out while the slew progresses, so the bound on reaching lock or
       holdover grows with the offset (fault manager description, Loss and
       timeouts)
   * - servo
     - a change of recovery port before the first lock, to a master behind
       the time already set from the first master, is slewed in the same way,
       because steps are forbidden after a change of recovery port while time
       is valid. With the time set 24 ns ahead of the new master the block
       was LOCKED after 488,497 cycles (119.3 Sync intervals), within the
       sequencer bound for that slew (``make test``, ``top_bc_behind``)
   * - port selection
     - a full foreign-master table drops a new master's Announce until an
       entry ages out. The flags sent as grandmaster come from the
       ``GM_FLAGS`` parameter, there is no register for them
   * - port selection
     - the per-port ``PORT_CTRL.SLAVE_ONLY`` bit keeps the released
       behaviour, in which a slave-only port whose master's dataset is worse
       than the block's own takes LISTENING (the port selection description,
       decisions M1 to M3). A slave-only clock of IEEE 1588 tracks such a
       master. Transparent mode does not use the bit and decides as a
       slave-only clock (``portsel_transparent_bc``). The bit was left as it
       is because changing it changes the released behaviour
   * - fault manager
     - phase jump and servo saturation count as loss of reference only in
       LOCKED. During acquisition the stage timeouts cover them
   * - fault manager
     - the phase-jump check sees a jump modulo 16 ns, so a jump within
       ``PHASE_JUMP_THR`` (4 ns at reset) of a whole number of cycles is not
       detected, and a jump of exactly 16 ns is invisible to it (fault
       manager description, Loss and timeouts)
   * - ESMC
     - when the recovery port's link drops, ESMC_INELIGIBLE is logged only
       if the port is still the recovery port in the cycle after the drop,
       in which its received QL fails (ESMC description, Events and
       interrupt). Port selection drops a port whose link falls between runs
       in the next cycle and keeps it until the end of a run in progress
       (``portsel_run_bc::recovery_link_drop``), so the record depends on
       whether a comparison run is in progress. The top-level tests accept
       the ESMC record either way, because they cannot see the comparison
       runs and their model port takes no cycle times, so it always expects
       the record. The unit test ``esmc_state::recovery_judged_before_the_fall``
       checks the rule cycle by cycle. The PCS link-down record is always
       written. The master-loss record (cause 3) is written inside a run as
       well as between runs
   * - ESMC
     - the top-level tests cannot see the block's own periodic state
       decision, so they place the QL-DNU PDUs at their distances from the
       decision that the master's Announce starts (43 to 15,992 cycles).
       The distances from the periodic decision itself (1, 4,000, 8,000 and
       16,000 cycles) are run in the port selection unit tests. The BC test
       reads the block state every 256 cycles, so its PDU check accepts the
       QL of either neighbouring read or of a PDU that the port received
       between them
   * - ESMC
     - the extended QL TLV of a forwarded chain keeps the received cascaded
       EEC count and flags, and an originated TLV has flags 0. The mixed and
       partial-chain flags are not set when the block is locked to a port
       that receives no extended TLV
   * - transparent clock
     - the reader makes the age check of a frame only once it has read the
       frame's header words, which behind a frame being sent wait for free
       cycles of the read port. A flush in those cycles counts a frame that
       is already too old as a flush drop instead of an age drop. No frame
       leaves with a wrong correction, and the count is specified so
   * - transparent clock
     - a frame that starts fewer than three cycles after the last word of a
       committed frame is refused and counted as a space drop, because the
       writer writes the two header words in those cycles. MAC RX delivers
       at least four idle cycles between frames (``tc_unit``,
       ``shortest_rx_gap``, and ``top_tc_x_frames`` at the shortest spacing
       the PCS accepts), so this is never reached from the ports
   * - cover point ``cg_tc_path.drop_queue_full``
     - not hit, and unreachable at the block's sizes: a forwarded frame takes
       at least 32 buffer words (30 frame words and 2 header words), so 32
       frames held fill the 1,024-word buffer, and a frame that finds the 32
       slots full always finds the buffer full and is counted as a
       buffer-full drop. The slot limit stays as a guard of the 32 step
       marks, and the point is listed in ``dv/coverage_known_misses.txt``
   * - ``top_tc_f_faults``
     - each counter window starts and ends at a quiet point after which no
       frame reached the block, and assumes that every frame that arrived
       before it has been selected 200 cycles later. That holds while the
       scenario's own traffic is over and the egress is idle, and it is not
       checked. A frame behind a maximum-length host frame would take about
       760 cycles
   * - transparent clock
     - ``fwd_egress_ts`` is the time of day of the selection cycle plus four
       cycles of 16 ns, so with a rate trim of t per cycle it differs from
       the TX timestamp that MAC TX would take by 4t. Trim is only accepted
       while the main loop is not engaged, and a trim of 2 ppm (32 fs per
       cycle) gives 0.13 ps
   * - transparent clock
     - 802.1Q-tagged PTP frames are not forwarded, because the forwarding
       table takes the Ethertype at byte 12. Frames of another domain are
       timed with a clock syntonized to this domain's master (transparent
       clock description, Accuracy)
   * - counters
     - the shared counter wrapper is tested to saturation at 2^WIDTH - 1
       (``counter_32`` with its state preloaded, ``counter_8`` counted
       through), and the PCS receive deltas at 255 (``pcs_top``). The PCS and
       event-log 32-bit counters, which do not use the wrapper, are not
       driven to 2^32 - 1
