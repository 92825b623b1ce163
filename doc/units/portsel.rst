Port and master selection
=========================

``sq_port_sel`` runs the IEEE 1588-2019 port state machine of every port,
keeps one foreign-master table per port, and picks the master we recover
time from with the dataset comparison and state decision of IEEE 1588-2019,
9.3. Its outputs tell the frame engines what each port is (``port_state``,
``parent_port_id``), tell the sequencer and the delay engine which port is
the recovery port, and give the datasets that our own Announce messages
carry. Everything runs in ``clk_ref``.

The unit is split in four files. ``sq_port_sel_table`` holds one port's
table, ``sq_port_sel_compare`` is the dataset comparator, ``sq_port_sel_run``
steps that one comparator through a comparison run, and ``sq_port_sel`` has
the state machines, the state decision and the datasets.

Foreign-master table
--------------------

Each port has four entries in flops. An entry holds the whole Announce
record (the ``SQ_ANN_W`` layout of ``sq_defs.vh``), a qualified flag, an
exclusion flag and an age counter in cycles and whole announce intervals.

An Announce goes to the entry with the same ``sourcePortIdentity`` or, when
there is none, to the first free entry. When all four are taken the Announce
is dropped, and a new master gets in once a stale entry ages out. Announces
are ignored when their sender's clockIdentity is ours, when stepsRemoved is
255 or more, and while the port is INITIALIZING, FAULTY, DISABLED or master
only.

An entry is qualified by its second Announce, provided that arrives less
than four announce intervals after the first (the foreign-master threshold
of two within a window of four intervals). It then stays qualified until it
ages out. An entry that hears no Announce for ``cfg_announce_timeout``
intervals of ``cfg_announce_interval`` cycles is removed. For the entry of
the port's parent this removal is the announce receipt timeout, so one
counter serves both rules.

Only entries that are valid, qualified and not excluded take part in the
comparison. The table is flushed while the port is INITIALIZING, FAULTY,
DISABLED or master only.

Comparison run
--------------

A run compares the tables and decides a state for every port. It starts
one cycle after anything it depends on changed (an entry, the default
dataset, the mode, a port state, a listening timeout, the eligibility of a
port) and once per announce interval.
A run is never started in the cycle a port changes state, because the table
flush that goes with the change lands one cycle later.

Every comparison of a run goes through one comparator, ``sq_port_sel_compare``.
It takes two cycles. The first registers the magnitude compares (the 48-bit
attribute group ``priority1`` to ``priority2``, the 64-bit grandmaster
identity, the stepsRemoved differences and the port identities), and the
second walks Figures 34 and 35. A new pair can go in every cycle, so we
interleave the two ports. A comparison that needs an earlier result goes in
the cycle after that result is taken, which leaves cycles 6, 9, 12 and 13
without a new comparison. The run takes 14 cycles in the BC and 11 in the OC, where the port 1 steps
are left out.

.. list-table::
   :header-rows: 1

   * - cycle
     - comparison
     - result taken in cycle
   * - 1
     - port 0, entry 0 against entry 1
     - 3
   * - 2
     - port 0, entry 2 against entry 3
     - 4
   * - 3
     - port 1, entry 0 against entry 1 (BC)
     - 5
   * - 4
     - port 1, entry 2 against entry 3 (BC)
     - 6
   * - 5
     - port 0, the two winners, giving Erbest of port 0
     - 7
   * - 7
     - port 1, the two winners, giving Erbest of port 1 (BC)
     - 9
   * - 8
     - D0 against Erbest of port 0
     - 10
   * - 10
     - Erbest of port 0 against Erbest of port 1, giving Ebest (BC)
     - 12
   * - 11
     - D0 against Erbest of port 1 (BC)
     - 13
   * - 14 (OC 11)
     - state decision applied, datasets updated
     -

D0 against Ebest is the D0 comparison of the Ebest port. The decision also
needs Ebest against the Erbest of the other port, which is the port
comparison read from the other side. The comparison is symmetric, so the
losing port is P2 exactly when the port comparison gave a topology result.

The receiver identity of an entry is our clockIdentity with the portNumber
of its port (port ``p`` is portNumber ``p + 1``). D0 uses portNumber 0 as
both sender and receiver and stepsRemoved 0. An invalid side always loses,
and an error result of Figure 35 (equal identities) keeps side A.

Frozen tables
~~~~~~~~~~~~~

A run sees the tables as they were when it started. Both tables hold still
from the first cycle of the run to the last, and the default dataset, the
mode and the eligibility bits are copied into the run when it starts. Announces, Sync reports and pair reports
that arrive during a run wait in one-deep buffers and are applied in the
cycle after it. Such a change then starts another run, and so does a new
default dataset, so a run that missed a change is always followed by one
that sees it.

A held Announce waits at most 15 cycles, so Announces on one port must be
at least 16 cycles apart. Frames are much further apart than that, since an
Announce frame with its preamble and gap takes 51 cycles at 1 Gb/s. The
decision of a run is applied in one cycle, its last.

State decision
--------------

The decision follows 9.3.3. With ``clockClass`` 1 to 127 a port is M1 when
D0 is better than or better by topology than its Erbest and P1 otherwise.
Otherwise it is M2 when D0 beats Ebest, S1 when Ebest came in on this port,
P2 when Ebest is better by topology than this port's Erbest, and M3 in every
other case. A master-only port always decides master.

The decision moves the port as follows.

.. list-table::
   :header-rows: 1

   * - decision
     - new state
   * - S1
     - UNCALIBRATED with Ebest as parent, unless the port already tracks
       that parent in UNCALIBRATED or SLAVE
   * - P1, P2
     - PASSIVE
   * - M1, M2, M3 on a slave-only port
     - LISTENING
   * - M1, M2, M3
     - PRE_MASTER, from LISTENING only after the listening timeout. MASTER
       and PRE_MASTER stay where they are

PRE_MASTER lasts one announce interval for M1 and M2 and ``stepsRemoved + 1``
intervals for M3, where stepsRemoved is the clock's own (the parent's plus
one). It then becomes MASTER. LISTENING waits ``cfg_announce_timeout``
intervals before it accepts a master decision, so a port coming up on a live
link first hears the Announces already on the wire.

Between runs the following happen, in this priority:

1. A disabled port goes to DISABLED and a port with its link down to FAULTY.
2. DISABLED and FAULTY pass through INITIALIZING (one cycle) to LISTENING
   once the port is enabled with its link up.
3. A port in UNCALIBRATED or SLAVE whose parent entry aged out, or whose
   sync receipt timer expired, loses its master and goes to LISTENING.
4. A port in UNCALIBRATED or SLAVE that is not eligible, or was not at any
   time since the run that made it track, goes to PASSIVE.
5. UNCALIBRATED becomes SLAVE when ``locked`` is high, and SLAVE falls back
   to UNCALIBRATED when it drops.
6. PRE_MASTER becomes MASTER when its qualification time is over.

A port that is disabled or without link in the last cycle of a run, or at
any cycle of it, takes no decision and offers no Ebest to that run. The
run keeps a flag per port, set from ``link_up`` and ``cfg_port_enable`` when
it starts and cleared by any cycle in which either is low. The port keeps
its state and goes to DISABLED or FAULTY in the next cycle by rule 1. A port
in UNCALIBRATED or SLAVE that is disabled or without link at the end of a
run therefore reports master loss (cause 4 or 3) and never passes through
PASSIVE, even when it has lost its eligibility during the run. For example,
a SLAVE port whose link drops at cycle 1 of a BC run, with no master on the
other port, is still SLAVE in the cycle after the decision and FAULTY from
the one after that.

Because the lost port is left out of Ebest, the other port can take over in
the same run. When it decides S1 there, the lost port cannot wait for rule 1,
since two ports would track for a cycle. It goes to FAULTY (or DISABLED) in
the last cycle of the run instead, with its master loss. For example, with
port 0 SLAVE on master A and port 1 hearing a worse master B, a link drop on
port 0 at cycle 6 of a run gives FAULTY on port 0 and UNCALIBRATED on B on
port 1 together, in the cycle after the run, 9 cycles after the drop.
Without the flag the run would still pick A, and port 1 would follow one run
later. A link that drops and returns inside one run counts as dropped, so
such a flap can move the recovery port to the other port and back.

After a change of parent, UNCALIBRATED waits for ``locked`` to be seen low
once before it moves to SLAVE. The sequencer drops ``locked`` on every master
change, so a lock on the previous master never counts for the new one.

The recovery port is the port in UNCALIBRATED or SLAVE. Only one port can be
there, because S1 goes to the port of Ebest only.

Eligibility
-----------

``eligible`` carries one bit per port from the port's ESMC unit. A port is
eligible unless ESMC qualification is on and its received QL is not
acceptable, so with qualification off everywhere the unit behaves as it did
without the input. The rules are in the ESMC description, and this section
gives how the unit applies them.

Ebest is taken over the Erbest of the eligible ports only, among those that
kept their link through the run. Each port decides
on the best of the eligible ports and itself. An eligible port therefore
decides as in 9.3.3 with the masters of the ineligible ports left out. An
ineligible port decides as if it were eligible, and where that gives S1 it
takes PASSIVE. For example, in a BC whose port 0 hears master A and port 1 a
worse master B, with port 0 ineligible, port 1 decides S1 on B and port 0
decides S1 on A, which it turns into PASSIVE. Port 0 then neither recovers
from A nor sends Announce and Sync towards it. Without the second rule it
would decide M3 and become MASTER against its own master. The datasets come
from Ebest of the eligible ports when one of them decided S1.

The run takes the eligibility bits when it starts and decides on them, and
the decision is applied in the last cycle only to a port that is still
eligible then. Every change of a bit starts a new run, so a change is acted
on within two run lengths and a few cycles (36 cycles in the BC), not at the
next announce interval. A port that loses its eligibility while it is the recovery port
goes to PASSIVE in the next cycle outside a run (rule 4 above), and the run
started by the change moves the recovery port to the best eligible port or
leaves none. The loss is not a master loss, and ``evt_master_loss`` stays
quiet. The fault manager logs it and takes it as a loss of reference from
the ESMC unit's own event.

Transparent mode
----------------

``cfg_transparent`` is the active ``TC_CTRL.MODE``. In transparent mode
every port decides as a port of a slave-only clock, and our default dataset
never wins, so the block follows the best master on the wire whatever its
own dataset. The run copies the mode when it starts, like the default
dataset, and a change of the mode starts a run at once.

In the D0 comparisons of a transparent run D0 enters as an empty dataset. It
loses to every Erbest and wins only where a port hears no master, and the
rule for ``clockClass`` 1 to 127 does not apply. Ebest and the eligibility
rules stay as in boundary mode, and each port decides as follows.

.. list-table::
   :header-rows: 1

   * - case
     - decision
     - new state
   * - the best of the eligible ports and this port is its own Erbest, and
       the port is eligible
     - S1
     - UNCALIBRATED with Ebest as parent, unless it already tracks it
   * - otherwise, the port hears a qualified master
     - P
     - PASSIVE
   * - the port hears no master
     - L
     - LISTENING

No port goes to PRE_MASTER in transparent mode. A port in MASTER or
PRE_MASTER goes to LISTENING at the first run of the mode, and while
``cfg_transparent`` is high PRE_MASTER does not become MASTER, so none
passes through MASTER in the cycles before that run. A master-only port
keeps its table flushed and so listens. The datasets come from Ebest when
there is one.

For example, take the reset default dataset (priority1 128, clockClass 248)
and a master on port 0 with the same values and a higher clockIdentity. In
boundary mode our dataset wins (M2), and both ports are MASTER. About 15
cycles after a commit of transparent mode port 0 is UNCALIBRATED on that
master and port 1 LISTENING. After a commit back to boundary mode both go
to PRE_MASTER in the next run and to MASTER one announce interval later.

Master loss
-----------

Master loss of a port in UNCALIBRATED or SLAVE has four causes, given in
``evt_master_loss_data``.

.. list-table::
   :header-rows: 1

   * - cause
     - code
     - detected when
   * - announce receipt timeout
     - 1
     - the parent's entry ages out, ``cfg_announce_timeout`` intervals after
       its last Announce (49,152 cycles in the test build)
   * - sync receipt timeout
     - 2
     - no Sync from the parent for 2.5 x ``cfg_sync_interval`` cycles
   * - link down
     - 3
     - ``link_up`` of the port is low
   * - port disabled
     - 4
     - ``cfg_port_enable`` of the port is low

The sync receipt timer restarts on every ``sync_seen_valid`` from the parent
and on every change of parent. With 2.5 intervals one Sync lost to a CRC
error or a sequence gap is not master loss, and a master that stops is
declared lost 1.5 intervals after its first missing Sync was due.

A master lost to the sync timeout keeps its entry but is excluded from the
comparison. It is readmitted after three consecutive Sync and Follow_Up
pairs from it (``sync_pair_valid`` with its identity). A Sync that is seen
while the previous one still waits for its pair restarts that count. This
keeps a master that announces but no longer sends Sync from winning again at
the next run. In a BC the other port's master then wins and the recovery
port moves there and stays.

Readmission relies on the frame engine, which reports every Sync and every
matched pair on a port with its sender, whatever the port state. It keeps a
record of its own for the Sync of each of up to four masters besides the
parent, so a pair is reported whatever the other masters send between its
Sync and Follow_Up (PTP frame engine, Slave side). An excluded master on a
port that is now MASTER is readmitted in the same way.

Datasets and events
-------------------

The last cycle of every run sets which dataset the clock datasets
(``ds_*``) show. When some port decided S1, they are loaded from Ebest in
that cycle, with ``ds_steps_removed`` the parent's stepsRemoved plus one.
Otherwise our own dataset is in force, and until the next run says
otherwise the outputs are taken from the inputs of the same cycle: the
default dataset with ``cfg_clock_identity`` as grandmasterIdentity,
stepsRemoved 0, ``cfg_utc_offset``, ``cfg_time_source`` and the flags
parameter ``GM_FLAGS`` (ptpTimescale and currentUtcOffsetValid).

We do this because the frame engine snapshots its header fields and
``ds_*`` in one cycle, and every frame must be built from the values in
force in that cycle. Registered copies loaded at the end of a run would
reach the frame engine about 15 cycles after the commit that changed the
header, and from a run that was already in progress they would mix the
default dataset copied at its start with a newer UTC offset and time
source. The decision itself still waits for a run. For example, a commit
that makes our own dataset worse than a master on the wire changes the
next Announce at once, and the run started by the commit then moves the
port to UNCALIBRATED and loads the master's dataset.

A change of ``ds_utc_offset`` pulses ``evt_utc_offset_change`` one cycle
later, with the old offset in bits 31:16 and the new one in bits 15:0. The
first value after reset is not reported. The time of day is never stepped
for it.

.. list-table::
   :header-rows: 1

   * - output
     - pulses when
     - data
   * - ``clear_port[p]``
     - the port's link changes, its parent changes, or it enters or leaves
       UNCALIBRATED and SLAVE
     -
   * - ``evt_master_loss[p]``
     - the port loses its master as above
     - cause code
   * - ``evt_master_change[p]``
     - the port tracks a new parent
     - bits 31:0 of the parent's clockIdentity
   * - ``evt_utc_offset_change``
     - ``ds_utc_offset`` changes
     - old and new offset

Ports
-----

``P`` is ``NUM_PORTS`` (1 or 2). Per-port vectors pack port 0 in the low
bits.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``cfg_port_enable``, ``cfg_slave_only``, ``cfg_master_only``
     - in
     - P each
     - PORT_CTRL fields of each port
   * - ``cfg_transparent``
     - in
     - 1
     - transparent mode (active ``TC_CTRL.MODE``), 0 in the one-port build
   * - ``cfg_clock_identity``
     - in
     - 64
     - our clockIdentity
   * - ``cfg_priority1``, ``cfg_priority2``, ``cfg_clock_class``,
       ``cfg_clock_accuracy``
     - in
     - 8 each
     - default dataset
   * - ``cfg_variance``
     - in
     - 16
     - offsetScaledLogVariance
   * - ``cfg_utc_offset``, ``cfg_time_source``
     - in
     - 16, 8
     - time properties sent while we are grandmaster
   * - ``cfg_announce_interval``, ``cfg_sync_interval``
     - in
     - 32 each
     - intervals in cycles
   * - ``cfg_announce_timeout``
     - in
     - 4
     - announce receipt timeout in intervals
   * - ``link_up``
     - in
     - P
     - PCS link status
   * - ``eligible``
     - in
     - P
     - ESMC eligibility of each port, all ones without qualification
   * - ``ann_valid``, ``ann_record``
     - in
     - P, P x 248
     - Announce records from the frame engines
   * - ``sync_seen_valid``, ``sync_seen_src``
     - in
     - P, P x 80
     - a Sync was received, with its sourcePortIdentity
   * - ``sync_pair_valid``, ``sync_pair_src``
     - in
     - P, P x 80
     - a Sync and its Follow_Up were matched
   * - ``locked``
     - in
     - 1
     - the sequencer is in LOCKED
   * - ``port_state``
     - out
     - P x 4
     - 1588 state codes of ``sq_defs.vh``
   * - ``parent_port_id``
     - out
     - P x 80
     - parent in UNCALIBRATED and SLAVE, zero otherwise
   * - ``recovery_valid``, ``recovery_port``
     - out
     - 1, 1
     - a port is in UNCALIBRATED or SLAVE, and which
   * - ``ds_priority1`` to ``ds_flags``
     - out
     -
     - clock datasets for our Announce messages, from the ``cfg_*`` inputs
       of the same cycle while our own dataset is in force
   * - ``clear_port``, ``evt_*``
     - out
     -
     - as in the table above

After reset every port is INITIALIZING for one cycle, all tables are empty,
and the datasets read zero until the first run ends, a few cycles later.

Synthesis
---------

In its two-port form the unit meets 16 ns at the slow corner with room to
spare. The worst path runs from ``cfg_announce_interval`` into the age counter
of a table entry. Sharing one comparator took the unit from 75,994 cells to
31,483. Both figures were measured with ``NUM_CORES=2 syn/synth.sh port_sel``.

.. list-table::
   :header-rows: 1

   * - comparison
     - cells
     - area, um2
     - slack, all, ns
     - slack, internal, ns
   * - tree of comparators
     - 75,994
     - 889,680
     - 5.55
     - 8.29
   * - one time-shared comparator
     - 31,483
     - 529,619
     - 5.04
     - 9.00

Verification
------------

The tests are in ``dv/tests/portsel`` and run with
``python3 dv/run_tests.py -k portsel_``. The model in ``sqmodel/bmca.py`` is
written from 9.3.3 and 9.3.4 of the standard. Intervals are shortened
(announce interval 256 cycles, Sync interval 128 cycles, timeout 3).

.. list-table::
   :header-rows: 1

   * - test
     - build
     - checks
   * - ``portsel_compare``
     - comparator
     - 4,000 random dataset pairs drawn from small pools so that ties and
       every topology branch occur, against the model. All six outcomes are
       reached
   * - ``state_decisions``
     - BC and OC
     - random foreign masters on both ports, 24 cases or more until M1, M2,
       M3, P1, P2 and S1 have all been seen (BC), against the model,
       including the parent, recovery port and datasets
   * - ``cold_start``
     - BC and OC
     - LISTENING to UNCALIBRATED to SLAVE on ``locked``, datasets, master
       change and UTC offset events
   * - ``qualification_and_aging``
     - BC and OC
     - one Announce does not qualify, two do, and the announce receipt
       timeout fires 768 to 800 cycles after the last Announce
   * - ``sync_receipt_timeout``
     - BC and OC
     - four single lost Syncs give no master loss, a stopped Sync gives it
       2 to 2.5 intervals after the last Sync, the master stays excluded
       through unpaired Syncs and a broken run of pairs, and the third
       consecutive pair readmits it
   * - ``link_down``
     - BC and OC
     - link down gives FAULTY and master loss with cause 3, and the master
       qualifies again after the link returns
   * - ``port_options``
     - BC and OC
     - disabled, slave-only and master-only ports
   * - ``failover_on_stopped_sync``
     - BC
     - the recovery port's master stops Sync but keeps announcing, the
       other port becomes the recovery port and stays there for 12 announce
       intervals
   * - ``pre_master_qualification``
     - BC and OC
     - PRE_MASTER after M3 lasts stepsRemoved + 1 announce intervals, after
       M1 and M2 one interval
   * - ``clear_port_pulses``
     - BC and OC
     - every ``clear_port`` pulse follows a link change, a parent change or a
       change of the recovery port within 4 cycles, and every such change
       gives one
   * - ``slave_to_passive``
     - BC and OC
     - a SLAVE port whose own clock changes to clockClass 6 with a worse
       priority1 than its master decides P1 (by the model) and goes straight
       to PASSIVE, leaving no recovery port. Back at clockClass 248 it returns
       to UNCALIBRATED on the same parent
   * - ``eligibility_decisions``
     - BC and OC
     - random foreign masters and eligibility bits, 24 cases or more until
       an ineligible port turned PASSIVE, S1 and M2 (and in the BC an S1
       beside an ineligible PASSIVE port, P2, M3 and no eligible port) have
       been seen, against the model, with parent, recovery port and
       datasets
   * - ``ineligible_never_master``
     - BC and OC
     - an ineligible port whose master beats us stays PASSIVE and never
       goes to UNCALIBRATED, SLAVE, PRE_MASTER or MASTER, from reset and
       across a re-link. Made eligible it tracks within 36 cycles, and it
       leaves UNCALIBRATED and SLAVE for PASSIVE within 16 cycles of losing
       eligibility, with no master loss
   * - ``failover_on_ineligible``
     - BC
     - the recovery port loses eligibility and the other port tracks its
       master within 36 cycles, then neither port is eligible and there is
       no recovery port, then each comes back, against the model
   * - ``decision_after_periodic_run``
     - BC and OC
     - announce interval 16,384 cycles. A loss and a return of eligibility
       1, 4,000, 8,000 and 16,000 cycles after a periodic run, with no run
       in between, reach the states of the model within 36 cycles
   * - ``changes_during_run``
     - BC and OC
     - 16 cases each. An updated dataset from a qualified master, the
       qualifying second Announce of a new master or a new default dataset
       lands at a random cycle inside a run, on one port or on both. The run
       in progress must decide on the old tables and the next run on the new
       ones, within 2 runs and 8 cycles of the landing, against the model.
       Where our own dataset is in force, the datasets after the run in
       progress must already be the new default dataset. At least a third of
       the cases must change the outcome
   * - ``recovery_link_drop``
     - BC and OC
     - the SLAVE port's link drops between runs, with its eligibility
       falling two cycles later, and it is FAULTY and no longer the recovery
       port from the next cycle. Dropped inside a run with its eligibility
       kept, it stays SLAVE until the run has been applied and then goes to
       FAULTY. Both give one master loss with cause 3
   * - ``link_drop_in_run_ineligible``
     - BC and OC
     - the SLAVE port's link drops early and late in a run and its
       eligibility falls two cycles later. It must stay the recovery port
       until the run has been applied, go to FAULTY without passing through
       PASSIVE and report one master loss with cause 3
   * - ``disable_in_run_ineligible``
     - BC and OC
     - as the row above with the SLAVE port disabled instead, between runs
       and early and late in a run. It must go to DISABLED without passing
       through PASSIVE and report one master loss with cause 4
   * - ``transparent_decisions``
     - BC
     - transparent mode, random foreign masters, own datasets (priority1 0,
       127 or 128) and eligibility, 24 cases or more until S1, PASSIVE,
       LISTENING, S1 on a master that our own dataset beats, an ineligible
       PASSIVE port and no eligible port have been seen, against the model,
       with parent, recovery port and datasets. No port passes through
       PRE_MASTER or MASTER
   * - ``master_with_higher_identity``
     - BC
     - a master equal to our default dataset but for a higher clockIdentity
       on port 0. Both ports MASTER in boundary mode, port 0 tracks it
       (UNCALIBRATED, then SLAVE) and port 1 listens within 36 cycles of a
       change to transparent mode and stays so for 8 intervals, and both are
       master again after the change back
   * - ``pre_master_to_listening``
     - BC
     - port 1 in PRE_MASTER after M3 goes to PASSIVE without passing through
       MASTER within 36 cycles of a change to transparent mode, while port 0
       keeps its master. Back in boundary mode port 1 is PRE_MASTER within
       36 cycles and MASTER after its qualification
   * - ``failover_on_link_drop_in_run``
     - BC
     - in both modes, port 0 SLAVE on A and port 1 hearing the worse B. The
       link of port 0 drops between runs and at cycles 1, 6, 13 and 14 of a
       run, and port 0 is disabled at cycle 6. Between runs port 0 is FAULTY
       in the next cycle and port 1 tracks B within 36 cycles. Inside a run
       both happen in the cycle after that run, against the model's decision
       without port 0. One master loss with cause 3 (4), never two ports
       tracking
   * - ``link_flap_in_run``
     - BC
     - the link of the SLAVE port 0 drops for 4 cycles inside a run. With B
       on port 1, port 1 tracks B and port 0 is FAULTY after that run with
       one master loss. With no master on port 1, port 0 stays SLAVE with no
       loss
   * - ``dataset_follows_commit``
     - BC and OC
     - in every cycle the datasets must be our own dataset built from the
       ``cfg_*`` inputs of that cycle or the whole dataset of one foreign
       master. New identity, priority2, clockAccuracy, variance, UTC offset
       and time source are committed in pairs a few cycles apart, so that one
       lands inside the run the other starts, as grandmaster, as a slave,
       around a failover to our own dataset and across a change to a worse
       master

``portsel_compare`` runs on its own. The rows from ``state_decisions`` to
``decision_after_periodic_run`` run as ``portsel_bc`` and ``portsel_oc``, the
next two as ``portsel_run_bc`` and ``portsel_run_oc``, the two after them as
``portsel_run_eligible_bc`` and ``portsel_run_eligible_oc``, the five after
them as ``portsel_transparent_bc``, and the last as ``portsel_dataset_bc`` and
``portsel_dataset_oc``, and all pass. The expected states of the
transparent rows come from ``transparent_state_decision`` of the model,
written from the rules of Transparent mode above.
Three bound checkers are compiled into every run. ``sq_port_sel_checker``
covers the single recovery port, the state codes, the Announce spacing, and
that a port starts to track only when it is eligible and stops within 15
cycles when it is not. ``sq_port_sel_run_checker`` covers the run length,
the frozen tables, and a run that starts after every change within the run
length plus 8 cycles. ``sq_port_sel_table_checker`` checks that a held
Announce is never overwritten.
Error results of Figure 35 are reached in the comparator test only, because
the table never holds two entries with the same sender. The frame engine and
the sequencer are replaced by the testbench, which sends Announces, Syncs
and pairs as records and drives ``locked`` itself.
