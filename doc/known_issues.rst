Known issues
============

This list holds every missed target, failing check and feature not yet
built, a line and a reason each. Tests listed in ``dv/known_failures.txt``
run in ``make test`` and are reported without failing it. It is empty at
present, because every test passes.

Failing or incomplete checks
----------------------------

.. list-table::
   :header-rows: 1

   * - check
     - status and reason
   * - formal depth
     - the MAC RX timestamp binding proof is bounded (40 cycles, 64 half
       cycles for the task with both sampling edges), and it takes MAC RX and
       the CDC FIFO as free inputs under the timing assumptions listed in
       ``doc/formal.rst``. Every other task is a full proof
   * - power-up from random contents
     - proved for the handshake only. The async FIFO, the event log and the
       MAC proofs start from reset
   * - ``make synth``, ``make pnr``, ``make gate``
     - not part of the test command, because a layout takes over an hour
   * - mutants
     - 28 of the 30 rows are killed by their tests. M11 and M27 survive and
       are proved equivalent with eqy (``dv/mutants/known_survivors.txt``).
       ``make mutants`` fails on any other row that is not killed or could
       not run
   * - cover points
     - ``make coverage`` gives 98.1 % of the RTL's lines and 96.4 % of its
       branches over ``make test`` with no exclusion, and 114 of the 121
       cover point bins are hit. The seven not hit, each with its reason in
       ``dv/coverage_known_misses.txt``, are a W1C clear of IRQ_STATUS.EVENT,
       FAULT, LOG_OVERFLOW or STAGE_CHANGE in the cycle its condition sets
       it, an RX timestamp in the first 16 ns of a second, a SLAVE port going
       straight to PASSIVE, and ``CTRL.COMMIT`` written in the cycle of a PPS
       tick
   * - CI time
     - ``.ci/run`` (``make lint test coverage elab formal mutants``) took
       2,058 s (34 min) on a clean clone of an 8-core machine with an empty
       HOME, while a synthesis ran on the same machine. That is over the
       half-hour aim. The boundary clock tests (10 to 11 minutes each), the
       RX binding proof ``late`` (651 s) and the mutant rows set most of it

Targets not yet met or not yet measured
---------------------------------------

.. list-table::
   :header-rows: 1

   * - target
     - status
   * - 62.5 MHz at the SG13G2 slow corner
     - both tops meet 16 ns on a netlist estimate (worst slack 1.45 ns in
       both, ``make synth``). Only the DDMTD and host TX units are laid
       out (``syn/pnr.sh``), with no router violation and positive setup and
       hold at both corners. The other ten units and the tops were not laid
       out, so ``make pnr`` has not run over its whole list
   * - hold margin of the host TX layout
     - 0.03 ns at the fast corner, from a drop counter to its output port,
       short of the 0.2 ns repair target
   * - layout run time
     - a unit of 5,000 to 10,000 cells took about 85 minutes on the shared
       machine, about 20 minutes of it per routing step in pin access
   * - gate-level reset from X
     - ``make gate-reset`` fails on the current RTL: 243 checks see unknown
       control outputs after reset, the SerDes TX words among them. The
       request and acknowledge toggles of the crossings have no reset value
       (see crossings below), so Icarus carries X through them for ever,
       although hardware lines them up in the power-up reset. The same check
       passed on the netlist of the RTL before the crossing fix. A reset of the
       toggles that is safe against every order of the two resets is not
       designed yet
   * - gate-level test
     - the top-level test on a netlist (``make gate-sim``) did not finish its
       Verilator build (1,181 C++ files, stopped after 40 minutes), so no
       top-level test has run on a netlist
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
     - the transmit mode reaches the receive side 2 to 3 ``clk_rx`` cycles
       late, so a broken /C/ in the first cycles of IDLE_DETECT restarts
       auto-negotiation
   * - MAC
     - a gap of the source inside a PTP frame shows only as an abort and no
       counter records it. The 8-cycle SFD guard after the FIFO becomes
       active is not exercised by any test
   * - MAC
     - SFD event numbers are 3 bits wide, so a frame that reached the RX
       timestamp lookup eight or more SFD events late would alias. A 16-word CDC FIFO and a
       preamble of several words should keep the lag well below that, but
       this is an argument, and no proof covers a lag beyond six events, and no simulation
       test makes a frame late at all (the case rests on the ``late`` proof)
   * - crossings
     - the request and acknowledge toggles of ``sq_sync_handshake`` and the
       toggle of ``sq_sync_pulse`` have no reset value, because no reset may
       move them. A power-up with all resets asserted together lines them up
       (proved from random contents by ``sq_sync_handshake:powerup``)
   * - PTP frame engine
     - one-step masters are not supported (their Sync reports a lost
       Follow_Up), 802.1Q tags and IPv4 options send the frame to the host,
       only the last Sync of the parent is kept, and a Delay_Req without a
       bound RX timestamp is not answered
   * - PTP frame engine
     - the MAC address, IP address and clock identity are read live, so they
       must only change through a register commit
   * - time of day
     - rate trim saturates at 2^19 units (8 ns) per cycle in either direction
   * - delay engine
     - the asymmetry factor is 0 for a coefficient at or below -1
   * - DDMTD
     - the deglitch threshold must be at least 8 times the RMS jitter in
       detector LSBs, or clean beats can be flagged. Lowering the threshold
       while a transition is open can flag that one beat
   * - servo
     - while time is valid, a holdover that ends more than the step
       threshold ahead can only be slewed, at the slew limit (0.2 ns per Sync
       interval in the test build). Re-lock then takes about the offset
       divided by the slew limit, 104.3 Sync intervals for 20 ns
       (``top_oc_slave``, ``test_oc_relock_faults``). The sequencer does not
       time out while the slew progresses, so the bound on reaching lock or
       holdover grows with the offset (fault manager description, Loss and
       timeouts)
   * - servo
     - a change of recovery port before the first lock, to a master behind
       the time already set from the first master, is slewed in the same way,
       because steps are forbidden after a change of recovery port while time
       is valid. A 20 ns case did not lock within 400,000 cycles before the
       time timeout learned to restart on slew progress, and it has not been
       run at the top level since
   * - port selection
     - a full foreign-master table drops a new master's Announce until an
       entry ages out. The flags sent as grandmaster come from the
       ``GM_FLAGS`` parameter, there is no register for them
   * - fault manager
     - phase jump and servo saturation count as loss of reference only in
       LOCKED. During acquisition the stage timeouts cover them
   * - RAM wrapper
     - the mapping onto SG13G2 macros (define ``SQ_SRAM_MACROS``) has been
       through place and route in the host TX unit only
   * - counters
     - saturation at 2^32 - 1 is not tested
