Registers
=========

``sq_regs`` is the APB slave of the block. It holds the configuration in
double-buffered slots, passes commands to the units as one-cycle pulses and
reads back every status, counter and event register of the interface tables.
Every access completes without wait states. Everything runs on ``clk_ref``.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``sq_regs``
     - APB phases, the registers that act at once (``CTRL`` commands,
       ``IRQ_MASK``, the time-of-day set and step values, ``AN_CMD``) and the
       fields of the active configuration
   * - ``sq_regs_decode``
     - address decode into a shadowed slot, a port and offset, or a port
       counter
   * - ``sq_regs_file``
     - shadow and active copy of every slot, the commit request and copy
   * - ``sq_regs_read``
     - read data of every register, the TOD snapshot, and the registered
       ``s_apb_prdata`` and ``s_apb_pslverr``

The slots, addresses and command bits are listed once in
``rtl/regs/sq_regs_map.vh``, which is why ``rtl/regs/files.f`` puts
``rtl/regs`` on the include path.

Shadowed configuration
----------------------

Each shadowed register is a 32-bit slot. The 41 global slots come first,
then 16 slots per port, so the two-port build has 73. The bits outside the
fields of the register tables are cut off at the outputs of both copies, so
they read as zero and synthesis keeps flops only for the field bits. A write
lands in the shadow copy, and a read of the register returns the shadow
copy.

``TC_CTRL.MODE`` has a field only in the two-port build. In the one-port
build its slot has no writable bit, so it reads 0, ``cfg_tc_transparent``
stays 0 and a write completes without an error and changes nothing.
``TC_MAX_RESIDENCE.NS`` keeps all 30 bits as written, and only
``cfg_tc_max_residence`` is clamped, to 999,999,999 (0x3B9A_C9FF). For
example, 0x3FFF_FFFF reads back as 0x3FFF_FFFF and acts as 999,999,999.

Writing ``CTRL.COMMIT`` sets the pending flag, which reads as
``STATUS.COMMIT_PENDING``. At the next ``pps_tick`` every active bit takes
its shadow bit in one cycle, the flag clears and ``cfg_commit`` pulses in the
following cycle. A shadow write in the cycle of the copy is not copied, it
lands after the copy and waits for the next commit. A commit request in the
cycle of a tick sets the flag at the same edge at which the tick acts on the
old flag, which gives the outcomes listed in the interface specification
under Registers.

Access timing
-------------

We decode the address in the setup phase (``s_apb_psel`` high,
``s_apb_penable`` low) and register the read data and the error flag, so both
are valid throughout the access phase. ``s_apb_pready`` is high from the first
cycle after reset. A write acts at the end of its access phase. A shadow write
lands there, and a command pulse is registered from the setup phase, so the
units see it in the access phase and act at the same edge.

Because the pulse comes from the setup phase and the write from the access
phase, a transfer that meets reset could do half of its work. We therefore
keep one flag, set by a setup phase outside reset, and an access phase
without it (its setup fell in reset, or reset came in between) answers with
``s_apb_pslverr``, writes nothing and reads zero. The command outputs are
gated with the reset, so a pulse registered before reset rose never
reaches a unit.
``irq_w1c_strobe`` and ``irq_w1c_value`` go to the fault manager in the access
phase as well, because IRQ_STATUS lives there.

Reading ``TOD_NS`` returns the nanoseconds of the setup cycle and latches the
seconds, epoch and fraction of that cycle for ``TOD_SEC_LO``, ``TOD_SEC_HI``
and ``TOD_FRAC``.

An address that is not in the tables, or a port block beyond ``NUM_PORTS``,
answers with ``s_apb_pslverr`` in the access phase and reads zero. A write to
such an address does nothing.

The transparent clock counters and residence words (0x320 to 0x35C) are read
straight from ``tc_counters`` and ``tc_residence``, eight words per
direction, the six counters and then the residence, low word first. The
counters live in the transparent clock unit, which also clears them on
``cnt_clear``. In the one-port build the words read 0 whatever the inputs
carry, and they never raise ``s_apb_pslverr``.

The setup cycle holds the whole read: the decode, a 73-to-1 slot multiplexer,
a 60-to-1 counter multiplexer and a 16-to-1 transparent clock multiplexer in
the two-port build, and the final select. Synthesized alone with
``syn/synth.sh regs``, the path from ``s_apb_paddr`` to the read data
register had 6.5 ns of setup slack at the slow corner, after the 4.8 ns input
delay of the constraints. That figure was measured before the transparent
clock registers were added and has not been taken again.

Ports
-----

``P`` is ``NUM_PORTS``. The configuration outputs carry the names of the
register fields (``cfg_<field>``) and the status inputs the names of the
units that drive them (``sts_*``, ``cnt_*``, ``evt_*``, ``tod``), so only the
control ports are listed. The exceptions are ``cfg_ip6_addr``, 128 bits per
port with ``IP6_ADDR_0`` in bits 127:96, ``cfg_ip6_scope`` (``IP6_SCOPE``,
4 bits per port) and ``cfg_transport`` (2 bits per port, passed as written,
the reserved 3 included). The ESMC fields carry an ``esmc`` prefix where the
field name alone would be ambiguous: ``cfg_esmc_interval``,
``cfg_esmc_timeout`` and ``cfg_esmc_wait_to_restore`` from ``ESMC_TIMERS``,
and ``cfg_esmc_tx_enable``, ``cfg_esmc_rx_enable``, ``cfg_esmc_qualify`` and
``cfg_esmc_ext_tlv`` (1 bit per port) from ``ESMC_CTRL``. The QL fields of
``ESMC_QL`` keep their names (``cfg_min_ql`` and so on). The ESMC status
inputs are ``sts_block_ql`` and, per port, ``sts_esmc_rx_ql``,
``sts_esmc_rx_valid``, ``sts_esmc_eligible``, ``sts_esmc_rx_ext_valid``,
``sts_esmc_tx_ql``, ``sts_esmc_rx_essm``, ``sts_esmc_rx_flags``,
``sts_esmc_rx_eeec``, ``sts_esmc_rx_eec`` and ``sts_esmc_rx_identity``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_apb_*``
     - in, out
     -
     - APB3 slave, as in the interface
   * - ``pps_tick``
     - in
     - 1
     - commit point
   * - ``cfg_commit``
     - out
     - 1
     - pulse after the active copy changed
   * - ``cnt_clear``, ``time_invalidate``, ``ext_pop``,
       ``ext_overflow_clear``, ``evt_pop``
     - out
     - 1 each
     - ``CTRL`` command pulses
   * - ``host_set_valid``, ``host_set_sec``, ``host_set_ns``,
       ``host_step_valid``, ``host_step_ns``
     - out
     - 1, 48, 30, 1, 64
     - time-of-day set and step, pulses from ``TOD_CMD``
   * - ``an_restart``
     - out
     - P
     - ``AN_CMD`` pulses
   * - ``sts_irq_status``
     - in
     - 9
     - IRQ_STATUS from the fault manager
   * - ``irq_w1c_value``, ``irq_w1c_strobe``
     - out
     - 9, 1
     - W1C write to IRQ_STATUS
   * - ``cfg_irq_mask``
     - out
     - 9
     - IRQ_MASK, not shadowed
   * - ``cnt_port``
     - in
     - P x 30 x 32
     - port counters in the order of the port register table
   * - ``cfg_tc_transparent``
     - out
     - 1
     - active ``TC_CTRL.MODE``, 0 in the one-port build
   * - ``cfg_tc_max_residence``
     - out
     - 30
     - active ``TC_MAX_RESIDENCE.NS``, clamped to 999,999,999
   * - ``tc_counters``
     - in
     - 2 x 6 x 32
     - counter ``k`` of direction ``d`` at index ``d * 6 + k``, with ``k``
       in the order ``FWD``, ``CORRECTED``, ``DROP_SPACE``, ``DROP_TS``,
       ``DROP_AGE``, ``DROP_FLUSH``. Unused in the one-port build
   * - ``tc_residence``
     - in
     - 2 x 64
     - last residence of each direction. Unused in the one-port build

Reset loads every shadow and active slot with the reset value of the tables
(the build parameters where the tables name one), clears the pending flag,
the mask, the set and step values and the snapshot.

Verification
------------

The tests are in ``dv/tests/regs`` and run on both port counts with
``python3 dv/run_tests.py -k regs``. The expected values are read from the
register tables of the interface specification (Global registers, Port
registers), the csv files that also generate the C header. Both builds,
``regs_oc`` and ``regs_bc``, pass every test below.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``reset_values_and_access``
     - every field against its table reset (``ID`` reads block 0x5351,
       release 1.0), RW readback, RO ignores writes. ``TC_CTRL.MODE`` counts
       as a read-only 0 in the one-port build
   * - ``unmapped_addresses``
     - error and zero data outside the map and beyond the last port
   * - ``shadow_commit_at_pps``
     - shadow writes take effect together at the tick after the commit
   * - ``shadow_write_in_commit_cycle``
     - the copy takes the value from before a write in its cycle
   * - ``commit_in_tick_cycle``
     - a commit written with the tick one cycle before or in its access
       phase waits for the next tick, and one with the tick in the cycle
       after copies at that tick
   * - ``commit_in_tick_cycle_with_pending``
     - a commit written one cycle before, in and one cycle after the access
       phase of a tick, with and without a commit pending. The pending one
       copies at that tick, a commit from the tick cycle on stays pending and
       copies at the next tick with the shadow writes made in between, and
       ``cfg_commit`` pulses once per copy
   * - ``irq_status_and_mask``
     - IRQ_STATUS read, the W1C strobe and value, IRQ_MASK
   * - ``irq_time_refused_bit``
     - TIME_REFUSED at bit 6 with W1C access, the mask as wide as the table
       gives it
   * - ``irq_ql_change_bit``
     - QL_CHANGE at bit 7 with W1C access and its own mask bit
   * - ``irq_tc_drop_bit``
     - TC_DROP at bit 8 with W1C access, IRQ_MASK 9 bits wide
   * - ``tc_mode_and_max_residence``
     - ``TC_CTRL`` and ``TC_MAX_RESIDENCE`` at their table resets, shadowed,
       and the mode committed in both directions. In the one-port build
       ``MODE`` reads 0 and a write to it changes nothing and raises no error
   * - ``tc_max_residence_clamp``
     - ``TC_MAX_RESIDENCE`` reads back every value written, within its 30
       bits, and ``cfg_tc_max_residence`` is that value up to 999,999,999
       and 999,999,999 above it
   * - ``tc_counters_and_residence``
     - every counter and residence word of both directions reads its part of
       ``tc_counters`` and ``tc_residence`` (0 in the one-port build),
       ignores writes and raises no error, the words around the block are
       unmapped, and ``CTRL.CNT_CLEAR`` gives one ``cnt_clear`` pulse
   * - ``empty_log_and_stamp_read_zero``
     - the ``EVT_*`` and ``EXT_TS_*`` registers read 0 while the log is empty
       or no stamp is valid, with all ones and random records and stamps on
       the inputs, and each field reads its part once they are held
   * - ``command_acts_with_write``
     - ``evt_pop`` pulses in the access phase of the ``CTRL.EVT_POP`` write,
       and reads of ``EVT_STATUS`` and ``EVT_DATA`` right behind it show the
       log after the pop
   * - ``every_command_in_access_phase``
     - every write-only bit of both register tables and the ``IRQ_STATUS``
       clear strobe pulse exactly in the access phase of a write that sets
       them, written singly, all at once, back to back and as zeros, and
       ``AN_CMD`` of port 1 does nothing in the one-port build
   * - ``commands_and_snapshot``
     - command pulses once, step value, TOD snapshot
   * - ``port_counters_and_status``
     - every counter of the table and the status read from the right port,
       the word after the last counter unmapped
   * - ``port_ip6_configuration``
     - every transport code, the IPv6 address word order and the scope reach
       ``cfg_transport``, ``cfg_ip6_addr`` and ``cfg_ip6_scope`` of each port
       at the tick after a commit and not before
   * - ``unused_bits_read_zero``
     - bits outside the fields of every RW register read 0 after writing
       ones, ``PORT_CTRL`` bit 1 among them
   * - ``access_right_after_reset``
     - an access in the first cycle after reset
   * - ``transfer_meeting_reset_refused``
     - a ``CTRL`` write with ``COMMIT`` and ``EVT_POP`` set up in the last
       reset cycle, and another whose access phase sees reset rise, both end
       with ``s_apb_pslverr`` once reset is low and neither commits nor pops
   * - ``esmc_shadow_commit``
     - every ESMC configuration output at its table reset, then random
       values in ``ESMC_TIMERS``, ``ESMC_QL`` and each port's ``ESMC_CTRL``
       (``MIN_QL`` 0xF and 0x0 among them) reach the outputs together at the
       tick after a commit and not before
   * - ``esmc_status_read_only``
     - random values on every ESMC status input read back at the field
       positions of the tables, global and per port, and writes do not
       change them
   * - ``esmc_counters_and_clear``
     - the five ESMC counters right after ``CNT_RX_IP6_ERR`` and last in the
       port block, each reading its own input, and one ``cnt_clear`` pulse
       for ``CTRL.CNT_CLEAR``
   * - ``phase_jump_thr_reset_detects``
     - ``PHASE_JUMP_THR`` reads the same reset value as ``cfg_phase_jump_thr``,
       below 2^19 (the largest magnitude of the main loop error) and above
       ``MAIN_LOCK_THR``, so the phase-jump check is on at reset

``sq_regs_checker`` and ``sq_regs_file_checker`` are bound in every run. They
assert that an access phase never waits and is the only phase that can raise
``s_apb_pslverr``, that an access phase in the first cycle after reset is
refused, and that the active configuration changes only with a
commit, which lands on a PPS tick.
