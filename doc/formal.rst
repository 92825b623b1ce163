Formal proofs
=============

The FIFOs, the clock crossings, the event log and the MAC timestamp paths
are checked formally with SymbiYosys at small sizes. Simulation rarely hits the cases
that break these blocks (a word lost or sent twice, a stale word after a
flush, an event that vanishes when the log is full, two resets that overlap
by one cycle), so we let the solver search for them. Each proof has a wrapper
``dv/formal/<module>_props.sv`` that instantiates the module with free
inputs, keeps a small reference model of what must come out, and states the
properties as immediate assertions of one expression. Of the 29 tasks, 11
are unbounded proofs (``mode prove``), 3 are bounded checks of the MAC RX
binding (MAC timestamp paths, below), 4 are bounded checks of the
transparent clock path (below) and 11 are covers.

Running them
------------

``make formal`` runs ``dv/formal/run_formal.sh``. The script finds every
``*.sby`` file in ``dv/formal`` and every task in its ``[tasks]`` section (a
file without one is a single task), so a new proof needs no change to the
script. It runs the tasks ``FORMAL_JOBS`` at a time (default: the number of
cores), longest first by the seconds of the last run in
``build/formal/durations.txt`` and, for a task that has not run there yet,
by the timeout of its file. It prints one line per
task as it ends (file, task, result, SymbiYosys status, wall and CPU
seconds, mode and engine) and a closing summary line with the total CPU
time, and exits non-zero unless every task
passed: a failed, undecided (``UNKNOWN``), errored or timed-out task fails
the run. Each task keeps its timeout from its ``.sby`` file (600 s to
2,700 s), and ``FORMAL_TIMEOUT`` (default 3,000 s) stops a task that overruns
it anyway.
Logs and work directories go to ``build/formal``.

With two jobs (``FORMAL_JOBS=2``) on the shared 8-core machine at a load of
about 17, all 23 tasks passed in 713 s wall clock and 875 s of CPU time. The
five MAC RX tasks took 562 s of it and the two MAC TX tasks 110 s. The 16
tasks of the common library and the event log took 203 s together, most of
it the async FIFO's ``refill`` cover (99 s). CPU time grows with the load
of the machine: ``bmc`` took 96 s run alone at a load of about 10 and 113 s
in this run. The run was made before MAC TX gained its ESMC input, so the
two MAC TX tasks ran on the earlier MAC TX with PTP and host sources only.
All 23 tasks pass on the RTL of this tree, in the last ``.ci/run``. The six
transparent clock tasks came later and were run on their own (Transparent
clock path, below).

Method
------

Data integrity is checked with one tracked word. The solver picks one
accepted word, and the wrapper records its data and its position (the number
of words accepted before it that are still inside). Every read moves the
position down by one, and the read at position zero must return the tracked
data. Because the solver can pick any word with any data, this covers loss,
duplication, reordering and corruption. The async FIFO marks its tracked word
with data bit 0, so a tracked word that is read after a flush is caught as
well.

The two-clock proofs run with ``multiclock on``. The wrapper
``dv/formal/sq_formal_domains.v`` models the clocks and resets of both
domains.

* Both clocks are free and have no ratio, and every solver step moves at
  least one of them. A clock that is high in the first step is not counted
  as rising there.
* Each reset is a register of its own domain, as a reset synchronizer gives
  it, and so is each side's copy of the power-on reset. All four start
  asserted. The power-on copies stay high for ``POR_ROUNDS`` rounds (3) and
  ``STARTUP_EDGES`` edges of each clock (1), then each falls at an edge of
  its own clock that the solver chooses, in either order. The domain resets
  stay high until both copies are low. After that each reset rises and falls
  freely at edges of its own clock, for one edge or more: either side alone,
  both overlapping in either order, both at once, one nested in the other,
  and a reset in any phase of a flush. An earlier version of this model let a
  reset start only when the other had been low for three edges of both
  clocks, so resets never overlapped after start-up.
* Every flop starts at zero, except in the ``powerup`` tasks, which start
  the design from random flop contents (RAM included) and prove the same
  properties after the power-on reset.
* Progress is bounded in rounds, stretches in which both clocks have risen,
  so the bounds do not depend on the clock ratio.

The synchronizers are modelled as ideal flops, so metastability is outside
these proofs. The wrapper reads its own free-running domain module with
``read_verilog -formal`` because it uses ``$global_clock``, and every other
file with ``read_slang``.

Five of the proofs close by k-induction (``smtbmc yices``), the
handshake's ``overlap`` and ``powerup``, the async FIFO's ``strict`` and
``powerup`` and the event log's ``prove``. Their wrappers also state helper
invariants that tie the design's registers to the reference model: the toggle and handshake copies form a chain with at most one change
in it, each word or request has an age that matches the stage it has
reached, the pointers of both sides and their synchronized copies are in
order within one depth, a side that is inactive with pointers not yet
cleared is in a flush that will clear them, and the stored words hold the
tracked word where the model expects it. The helpers are proved with the
properties, so they add nothing the proof assumes. They only make the set
inductive. The few bounds that need it (the handshake's ``src_ready`` delay
and the async FIFO's activation delay, both counted in rounds) are proved by
``abc pdr`` in tasks of their own.

The power-up proof of the pulse runs on ``abc pdr`` without helpers. The
handshake and the async FIFO keep their k-induction helpers for the random
start and assert them once the power-on reset has done its work. For the
handshake that is the first clear of each toggle in the power-on reset,
followed by the cleared toggle passing both synchronizer flops on the other
side. The wrapper counts these edges against the rounds of the domain model
and asserts that three rounds give all of them before either power-on copy
falls, so a shorter power-on reset fails the proof. The async FIFO's helpers
need three changes for the random start. Each
side's pointers count only from their first clear in the power-on reset or
after it. Further helpers state that a side in the power-on reset keeps its
channel idle, that no side becomes active before it has finished its first
flush, and that this flush needs the other side's acknowledge, which clears
the other side. The power-on phase itself is followed edge by edge: its
copies may fall only once each side has had two edges in it and has seen
the other side's cleared channel through both synchronizer flops, which is
what three rounds give.

Results
-------

Every result below was measured with ``make formal`` in the run above. The
last column gives the CPU seconds of each task and, in parentheses, its wall
clock seconds. "Depth" of a
k-induction proof is its induction length in solver steps, and the proof
holds for every length of trace.

.. list-table::
   :header-rows: 1

   * - module, size
     - task
     - mode, engine
     - properties
     - result, CPU s (wall s)
   * - ``sq_sync_fifo``, ``ADDR_W`` 2 (depth 4), ``WIDTH`` 4
     - ``prove``
     - prove, abc pdr
     - no overflow, no underflow, ``level`` equals the stored count,
       ``wr_ready`` low exactly when full, tracked word read once in order
       with its data, head valid within one cycle of a stored word, head held
       while stalled, no handshake in reset
     - pass, 3 (5)
   * - ``sq_sync_fifo``
     - ``cover``
     - cover depth 16, smtbmc yices
     - full with the tracked word read, push and pop at depth minus one,
       tracked word read in the cycle of a push into an almost empty FIFO
     - pass, 1 (1)
   * - ``sq_sync_handshake``, ``WIDTH`` 1
     - ``overlap``
     - prove (k-induction, 6), smtbmc yices
     - resets in any order and overlap: a word shows with ``dst_valid`` with
       its data in the cycle that starts at its answering edge, the third
       destination edge after its take or the first one after a destination
       reset; it is discarded only when the destination is in reset at that
       edge and sees the source reset through two flops; nothing delivered
       twice or without a take; at most two words outstanding; ``src_ready``
       low in reset
     - pass, 1 (1)
   * - ``sq_sync_handshake``
     - ``powerup``
     - prove (k-induction, 4), smtbmc yices
     - as ``overlap``, starting from random flop contents, with the power-on
       reset of both sides and the domain resets released in either order
       (no later resets); the power-on reset clears both toggles and they
       pass both synchronizer flops before it ends
     - pass, 2 (2)
   * - ``sq_sync_handshake``
     - ``stall``
     - prove, abc pdr
     - as ``overlap``, and ``src_ready`` is low for at most 6 rounds while
       neither side is in reset
     - pass, 18 (36)
   * - ``sq_sync_handshake``
     - ``cover``
     - cover depth 40, smtbmc yices
     - third word delivered; delivery during a source reset after a
       destination reset; a word discarded during a source reset; a delivery
       showing as the resets of both sides overlap
     - pass, 4 (5)
   * - ``sq_sync_pulse``
     - ``overlap``
     - prove, abc pdr
     - resets in any order and overlap: each pulse shows exactly at the third
       destination edge or is discarded, only by a destination reset at one
       of those edges; no phantom or doubled pulse; at most two in flight
     - pass, 8 (14)
   * - ``sq_sync_pulse``
     - ``powerup``
     - prove, abc pdr
     - as ``overlap``, starting from random flop contents, with the power-on
       reset of both sides first
     - pass, 18 (36)
   * - ``sq_sync_pulse``
     - ``cover``
     - cover depth 40, smtbmc yices
     - third pulse delivered, delivery during a source reset, delivery after
       resets of both sides, a pulse discarded during a source reset
     - pass, 3 (4)
   * - ``sq_async_fifo``, ``ADDR_W`` 2 (depth 4), ``WIDTH`` 2
     - ``strict``
     - prove (k-induction, 4), smtbmc yices
     - resets in any order and overlap, also in a flush: no overflow, no
       underflow, tracked word read once in order with its data and never
       after the flush that a reset starts; ``wr_ready`` and ``rd_valid``
       only while active; a side is inactive from the third of its edges
       after the other side takes a reset and never becomes active while that
       reset lasts; after a reset a side becomes active again only once the
       other side has been inactive
     - pass, 4 (6)
   * - ``sq_async_fifo``
     - ``live``
     - prove, abc pdr
     - both sides active within 24 rounds of both resets ending
     - pass, 5 (10)
   * - ``sq_async_fifo``
     - ``powerup``
     - prove (k-induction, 8), smtbmc yices
     - as ``strict``, starting from random flop and RAM contents, with the
       power-on reset of both sides first
     - pass, 8 (12)
   * - ``sq_async_fifo``
     - ``cover``
     - cover depth 72, smtbmc yices
     - tracked word read from a full FIFO; read pointer wrapped (a fifth pop
       since the flush); tracked word read after a reset of either side in
       the middle of a flush; tracked word read after overlapping resets in
       both orders
     - pass, 24 (34)
   * - ``sq_async_fifo``
     - ``refill``
     - cover depth 72 from step 60, smtbmc yices
     - a pop, a flush and a refill to full, then the tracked word read
     - pass, 99 (157)
   * - ``sq_event_log``, ``NUM_SRC`` 3
     - ``prove``
     - prove (k-induction, 12), smtbmc yices
     - every raised event is coalesced, still pending, written or dropped,
       exactly one of them (checked by count every cycle). Never written and
       dropped together, a drop counted and ``sts_overflow`` set, drops only
       when full, a push with a pop when full is kept and the level stays
       32, level follows push and pop, every pending source granted within
       ``NUM_SRC`` cycles
     - pass, 2 (3)
   * - ``sq_event_log``
     - ``cover``
     - cover depth 40, smtbmc yices
     - a push with a pop when full, a drop in a cycle with a coalesced event,
       three events raised in one cycle and one written
     - pass, 3 (4)

The six short covers of the async FIFO are reached by step 51, and the
refill cover needs 65 steps. In one task the solver spent most of its time
showing that the refill cover could not yet be reached at each step from 52
to 64. The ``refill`` task therefore checks it only from step 60 (``skip``
in the ``.sby`` file), and ``cover`` keeps the other six. The handshake's
power-up proof closes at an induction depth of 2. The same proof on PDR
without the helpers took about 140 s of CPU time.

Earlier versions of the proofs had other tasks. The ``overlap`` tasks cover
the handshake's former ``run``, ``resets`` and ``overlap`` and the pulse's
former ``run`` and ``resets``, because their resets include all of those.
The async FIFO's former ``resets`` and ``strict`` are covered by ``strict``
and ``live``, and the event log's bounded ``bmc`` by ``prove``. The event
log keeps its depth of 32 (``ADDR_W`` is fixed in the RTL), which
k-induction does not need to reach.

The event log proof reads two internal signals, the pending flags to count
the events that are still waiting and the grant to time each source. Its
counters are compared by their low four bits, which is enough because they
move by at most ``NUM_SRC`` a cycle. The event balance is not checked while
the coalesced counter shows all ones, because the step that saturates it is
cut short (see finding 4).

Each proof was checked against seeded faults in a copy of the RTL, to show
that it can fail. A k-induction task reports such a fault as an undecided
induction (``UNKNOWN``, which fails ``make formal``). A bounded run of the
same wrapper without the helpers then gives the trace named below.

.. list-table::
   :header-rows: 1

   * - module
     - fault
     - caught by
   * - ``sq_sync_handshake``
     - ``hold_reg`` loaded on every ``src_valid``
     - ``overlap``, tracked data (trace of 12 steps)
   * - ``sq_sync_handshake``
     - acknowledge follows the request in every destination reset
     - ``overlap``, a word lost in a destination reset alone (14 steps)
   * - ``sq_sync_handshake``
     - toggles cleared while both resets are seen (the old RTL)
     - ``overlap``, a word lost when a destination reset starts two cycles
       after the source left reset (14 steps)
   * - ``sq_sync_pulse``
     - toggle cleared while both resets are seen (the old RTL)
     - ``overlap``, phantom pulse (14 steps)
   * - ``sq_sync_handshake``
     - power-on copies high together for two rounds instead of three
     - ``powerup``, a power-on copy falls before both cleared toggles have
       passed the synchronizer flops (step 6)
   * - ``sq_sync_handshake``
     - request toggle not cleared by the power-on reset
     - ``powerup``, request toggle still high after the source's first edge
       in the power-on reset (step 1). The properties alone do not catch
       it, because a destination in reset that sees the source in reset
       copies the request, and this aligns random toggles as well. The
       power-up helpers state the clear itself (finding 6)
   * - ``sq_async_fifo``
     - read side ignores the write side's hold
     - ``strict``, read side active three edges into a write reset (23
       steps)
   * - ``sq_async_fifo``
     - request raised without waiting for the acknowledge to return to zero
     - ``strict``, overflow: more words stored than the depth (36 steps)
   * - ``sq_async_fifo``
     - pop pointer not cleared by the flush
     - ``strict``, induction fails on the pointer helpers. This fault was
       missed by the earlier bounded proof at depth 50
   * - ``sq_async_fifo``
     - the old RTL (request raised at once in reset, handshake synchronizers
       reset by their own side)
     - ``strict``, the write side becomes active for a few cycles while the
       read side still acknowledges its old flush, writes a word, drops out
       without clearing it, and the read side reads that word after both
       sides were inactive (39 steps)
   * - ``sq_event_log``
     - no push when full with a pop in the same cycle
     - ``prove``, push kept on pop when full (36 steps)

Findings
--------

1. ``sq_sync_handshake`` delivered a word twice, or lost it, when the two
   resets overlapped after power-up. Both toggles were cleared while both
   sides were in reset, each side judging the other's reset through a
   synchronized copy. When the source was reset again while the destination
   was still in reset, the source's stale copy let it clear its request
   after the destination had left reset, and the destination saw the request
   move twice. The same stale copy on the destination side lost a word when
   a destination reset began just after a source reset ended. Fixed in the
   RTL: no reset moves a toggle. The request moves only on a take, and the
   acknowledge only ever takes the synchronized request. In a destination
   reset alone the acknowledge holds, so the word waits and is delivered
   after the reset, as before. Only a destination in reset that also sees
   the source in reset takes the request without delivering, which discards
   the word. Covered by ``overlap``, ``powerup`` and ``stall`` and by the
   random reset tests. The toggles are now cleared by the power-on reset
   only (see finding 6).
2. ``sq_async_fifo`` could report active while the other side was in reset
   (the old ``strict`` task). Two things were found under this heading.
   First, the property as written (a side never becomes active at an edge
   where the other side's reset has been high for one edge) cannot hold for
   any design with synchronizers: a side learns of the other's reset no
   sooner than two of its own edges after the other side takes it, and a
   reset taken one edge before an activation is always missed. The property
   is now stated from the edge where the other side takes its reset, with
   the synchronizer's latency: inactive from the third edge on, and never
   becoming active after it. Second, with overlapping resets the solver
   found a real fault: a reset of the write side during the return to zero
   of its previous flush raised the request at once while the read side's
   acknowledge was still high, and because each side's own reset also
   cleared its copies of the other side's handshake, the write side took
   the old acknowledge for the new request after its reset, became active
   for a few cycles while the read side still acknowledged, wrote a word,
   and dropped out again without clearing it. The read side then read that
   word after both sides had been inactive, so a user that flushes its own
   state when its side goes inactive (the MAC RX numbering) would see a
   word from before the flush. Fixed in the RTL: a request rises only once the acknowledge of
   the previous flush is low again, a hold level tells the other side of a
   reset at once while the request waits, the acknowledge follows the
   request also in reset, and the handshake synchronizers are never reset.
   Covered by ``strict`` and ``live`` and by the random reset tests.
3. ``sq_sync_pulse`` had the same fault as the handshake (finding 1): its
   toggle was cleared while both resets were seen, and an overlap after
   power-up gave a phantom pulse. It was hidden by the old domain model,
   which kept resets apart. Fixed the same way and covered by ``overlap``.
4. The event log proof, not the RTL: the balance property checked the
   coalesced counter's step while the counter had not been saturated one
   cycle earlier, but a step of two that reaches saturation is cut to one.
   A bounded proof never reaches 2^32 events, so it passed. The unbounded
   proof showed the step, which is why k-induction did not close with the
   old property. The property skips the check while the counter shows all
   ones.
5. The async FIFO's earlier bookkeeping treated "both sides inactive" as a
   flush. A read side finishing an older flush can become active one edge
   after a write reset it cannot know of yet and read a word written before
   that reset, which the design allows. The reference model now counts the
   flush at a read edge where both sides are inactive and two read edges
   have passed since the write side was last active.
6. The gate netlist of the top, started from X in Icarus, never left X
   (``make gate-reset``, 243 checks with unknown outputs). The toggles of
   the crossings had no reset value, and the power-up alignment, a
   destination in reset copying the request while it sees the source in
   reset, copies an unknown toggle without ever making it known. The
   ``powerup`` proofs could not see this, because a solver's random start
   value is always 0 or 1. Fixed in the RTL with the power-on reset
   ``rst_por``, whose copies clear the toggles and the FIFO flush channels.
   The copy of the request while both sides are in reset stays, because it
   is what discards a word in flight when both domains are reset after
   power-up. ``powerup`` now starts with the power-on reset, and a copy of
   the power-on reset that is too short fails it.

Concurrent assertions
---------------------

Each property above also runs in simulation, as a concurrent assertion in
the bound checker of its unit (``rtl/sva``, bound through the unit's
``sva.f``), under ``make test``. None uses ``or``, ``within`` or ``[->N]``,
which Verilator does not check. State that a sequence would hold is kept in
small registers of the checker instead. A failing assertion stops the
simulation with an error, which fails the test. The three crossing checkers
start once both sides have been through the power-on reset and then a
domain reset, as at power-up.

.. list-table::
   :header-rows: 1

   * - property
     - checker
   * - sync FIFO order, data, level, overflow, underflow, stall hold, head
       valid within one cycle
     - ``sq_sync_fifo_checker``
   * - handshake: delivery exactly at the answering edge with the taken
       data, loss only in a destination reset that sees the source reset, no
       phantom or doubled word, at most two outstanding, ``src_ready`` back
       within six rounds out of reset, ``src_ready`` low in reset
     - ``sq_sync_handshake_checker``
   * - pulse: delivery exactly at the third destination edge, loss only by a
       destination reset in the flight, no phantom or doubled pulse, source
       spacing
     - ``sq_sync_pulse_checker``
   * - async FIFO: order and data against a reference queue that the flush
       empties (no stale word after a flush), occupancy, Gray steps,
       ``wr_ready``/``rd_valid`` only while active, stall hold, inactive from
       the third edge of the other side's reset and never active again during
       it, active again only after the other side was inactive, both active
       within 24 rounds of the resets ending
     - ``sq_async_fifo_checker``
   * - event log: level, record balance (written = popped + held), event
       balance (raised = coalesced + written + dropped + still pending, one
       grant a cycle), coalesced counter, drops counted with
       ``sts_overflow``, push kept on pop when full, round-robin bound
     - ``sq_event_log_checker``

Not proven
----------

* The product sizes (16-entry async FIFO, the full set of event sources).
  The logic does not change with size, but the proofs do not show it. The
  async FIFO ``strict`` proof also passes at ``ADDR_W`` 1 and 3.
* A power-up from random flop contents for every module but the three
  crossings. ``make gate-reset`` checks the power-up of the whole block from
  unknown flop contents instead, in Icarus on the synthesized netlist.
* That the power-on reset makes the toggles known. A solver's random start
  value is always 0 or 1, and the handshake and pulse align random toggles
  even without it (see finding 6). Only the handshake's power-up helpers
  state that the power-on reset clears its toggles.
* Metastability. A synchronizer is two ideal flops here, so a value that
  changes in the sampling window is taken either before or after, never as
  a third value.
* The contents of the event log records (code, port, time, data).
* The MAC limits are listed at the end of its own section below.

MAC timestamp paths
-------------------

Two more proofs cover the MAC paths that carry timestamps: the completion of
every TX tag in ``sq_mac_tx`` and the binding of RX timestamps to frames in
``sq_mac_rx_ts``. Both run at the widths of the RTL, because ``sq_mac_tx``
has no size parameter and the binder has only ``DMTD_LOG2N``, which is 4
here. The wrappers follow the pattern above, with free inputs, a small
reference model and immediate assertions of one expression.

TX completions
^^^^^^^^^^^^^^

``dv/formal/sq_mac_tx_props.sv`` drives MAC TX with free PTP, ESMC,
forwarded and host sources, a free ``link_up`` and a free ``tod``. The sources keep the frame
bus rules. A word that is not taken is held with its data and tag, ``first``
is set exactly on the word after a ``last``, and only a last word may carry
one octet. Gaps inside a frame are allowed, so underruns are part of the
search. The forwarded source alone may withdraw or change its first word
before it is taken, as the transparent clock unit does with a frame that
ages out. All four sources share the reset of MAC TX and forget their frame
with it, as the frame engine does.

The wrapper keeps a queue of the tags whose first word was taken with
``s_ptp_tag_valid``, pops it on every ``tx_cpl_valid`` and empties it on a
reset. It asserts that:

* every completion finds the queue non-empty and carries the tag at its head,
  and no more than one tag is outstanding,
* a tagged frame is completed no later than 32 cycles after its last word is
  taken. The worst case is a one-octet frame, which is padded with 29 words
  and followed by two FCS words. There is no bound before the last word is
  taken, because the source may stall while a cut frame is drained,
* a completion without ``tx_cpl_abort`` comes with the last word of its frame
  on ``txd`` and ``tx_en`` low in the next cycle. Every word of that frame was
  driven with ``tx_er`` low and with ``link_up`` high in the cycle before, and
  the frame has at least 36 words,
* an abort carries a zero timestamp and a zero epoch,
* at most one source is ready, and none other than the forwarded one while
  a forwarded frame is taken in part,
* ``fwd_select`` is high exactly when MAC TX is idle with the forwarded
  source offering and neither PTP nor ESMC, and with the link up from
  then on the SFD word is on ``txd`` 4 cycles later.

Together these mean that each tag gets exactly one answer, in order, and that
a link drop in any cycle of a frame, from the cycle the frame is chosen to its
last FCS word, gives an abort.

RX binding
^^^^^^^^^^

``dv/formal/sq_mac_rx_ts_props.sv`` proves the binder alone. MAC RX and the
CDC FIFO are replaced by free inputs that keep the rules those blocks give
the binder:

* a free ``rx_active`` stands for the FIFO's ``wr_active``. The toggle is low
  while it is low, and the wrapper numbers the toggle flips from its rising
  edge, as MAC RX numbers its SFD events,
* ``rd_active`` rises only while ``rx_active`` is high and after it has been
  low for 5 cycles, ``rx_active`` rises only while ``rd_active`` is low, and
  the toggle does not flip before ``rd_active`` has risen (the SFD guard),
* ``rd_active`` is low during a reset, and ``fifo_rd_valid`` is high only
  while it is high,
* the toggle flips at most once in two cycles,
* first words come in order and are numbered from 0 in each activation,
  like the SFD events. Each leaves the FIFO at least 6 cycles after its own
  event and no more than two events behind the newest (six in the task
  ``late``). Its data field repeats its number and bit-slide, so that both
  can be read on ``m_rx_data``.

The time of day is held at zero and ``tod_epoch`` is free, so the epoch
stored with a capture works as its tracked data. The wrapper numbers the
captures of each activation from 0 and records their epochs, reading the
binder's ``capture`` and ``tod_base``. It asserts that:

* every flip of the toggle in an activation gives one capture within 6
  cycles, and there is no capture without a flip, so capture n belongs to
  SFD event n,
* a first word reaches the bus exactly 5 cycles after it leaves the FIFO,
* a bound timestamp carries the epoch of the capture with the frame's own
  number, and no capture is bound to two frames,
* a first word without a timestamp pulses ``evt_ts_mismatch``, unless
  ``dmtd_phase_valid`` has been low or the bit-slide is above 19, and a
  frame that pulses it has no timestamp,
* every frame no more than two events behind the newest is found in the
  queue, whatever happened to the frames before it, unless the read side
  turns inactive before its lookup (``must_bind`` in the wrapper).

Without ``multiclock`` the falling-edge flops of the sampler would stop the
flow, so the ``bmc``, ``late`` and ``cover`` tasks turn them into
rising-edge flops (``setparam``). Both samples then agree and the choice
between them is not exercised. The ``edges`` and ``edges_cover`` tasks keep
both edges. There ``clk`` toggles in every solver step, the ref-side inputs
change only with a rising edge and the toggle is free in every step, so a
flip can land between any two edges and the phase is unrelated to where it
lands.

Results
^^^^^^^

.. list-table::
   :header-rows: 1

   * - module
     - task
     - engine
     - depth
     - result
     - CPU s (wall s)
   * - ``sq_mac_tx``
     - ``prove``
     - abc pdr after scorr and dc2
     - unbounded
     - pass
     - 30 (29)
   * - ``sq_mac_tx``
     - ``cover``
     - smtbmc yices
     - 60, from step 36
     - every cover reached
     - 62 (61)
   * - ``sq_mac_rx_ts``, ``DMTD_LOG2N`` 4
     - ``bmc``
     - abc bmc3 after scorr and dc2
     - 40
     - pass
     - 113 (184)
   * - ``sq_mac_rx_ts``
     - ``late``
     - abc bmc3 with CaDiCaL after scorr and dc2
     - 40
     - pass (finding 7, fixed)
     - 209 (359)
   * - ``sq_mac_rx_ts``
     - ``cover``
     - smtbmc yices
     - 40
     - every cover reached
     - 43 (62)
   * - ``sq_mac_rx_ts``
     - ``edges``
     - abc bmc3 after scorr and dc2
     - 64 half cycles
     - pass
     - 101 (185)
   * - ``sq_mac_rx_ts``
     - ``edges_cover``
     - smtbmc yices
     - 48 half cycles
     - every cover reached
     - 96 (124)

The ``sq_mac_tx`` cover task reaches a whole completion at step 38, an abort
after a link drop in each of the preamble, data, padding and FCS (step 37),
a completion 32 cycles after the last word (step 38), a second tagged frame
without a reset in between (step 46), a completion after a reset, a
forwarded frame taken to its last word after its SFD, the forwarded source
chosen over a waiting host frame, and a PTP completion for a frame chosen
over a waiting forwarded one (step 38). It
checks its covers only from step 36 (``skip``), because a whole frame needs
37 steps and most of the time went to showing that the long covers could not
be reached at each step before. The aborts in the preamble, data and
padding and the completion after a reset, which need only 5 to 8 steps, are
then reached at step 36. This took 58 s of CPU time where checking every
step took 83 s, both run side by side at a load of about 20.

The TX proof runs PDR on the model after ``scorr`` and ``dc2`` (see below).
This took 36 s of CPU time where PDR on the full model took 59 s at the same
load.

abc pdr did not close the RX proof within 15 minutes, so the RX tasks are
bounded. The times are from the ``make formal`` run of the first table. The
RX tasks have a timeout of 2,400 s to leave room on a loaded machine.

The three bounded tasks simplify the model before the check. ABC's
``scorr`` merges registers and gates that are equal in every reachable state,
which it proves by induction from the initial state, and ``dc2`` rewrites
the logic that is left. The simplified model therefore fails at exactly the
steps where the full one fails, so each task shows what it showed before, to
the same depth and with the same properties and rules. For ``late`` it has
263 registers and about 1,400 gates where the full model has 551 and 13,000,
and bmc3 needs 622 variables per step instead of 5,718. Plain bmc3 on the
full model had used 647 s of CPU time and was still at depth 36 when we
stopped it after 27 minutes at a load of about 20.

Almost all of the time of ``late`` goes to its last five frames, and there
CaDiCaL (``bmc3 -c``) slows down less than the default solver of bmc3. Run
alone, ``late`` took 401 s of CPU time with the default solver on a lightly
loaded machine and 209 s with CaDiCaL at a load of about 17. Glucose and
Satoko were slower than the default. On ``bmc`` and ``edges`` CaDiCaL was
slower too, because their last frames are easy, so they keep the default
solver. The solver changes nothing but the time. A failing
run still ends with a trace of the full model, because the simplification
keeps the inputs. With the lookup fault of
the table below, the task fails at step 35 with the epoch assertion and its
trace. abc pdr on the simplified model proved five of the eight assertions
in 15 minutes and did not close the other three, so ``late`` stays bounded.
The 40 cycles of the ``bmc`` task include a reset, a flush of 5 cycles and the activation, the
first bound frame (reached at cycle 19), a frame whose queue is cleared before
its lookup (19), three entries in the queue (19), a third bound frame (23)
and the numbering passing 7 (23). With half cycles the first bound frame
takes 38 steps and the third 46.

Each proof was checked against seeded faults in a copy of the RTL.

.. list-table::
   :header-rows: 1

   * - module
     - fault
     - caught by
   * - ``sq_mac_tx``
     - link drop in the last FCS word ignored
     - ``prove``, whole frame sent with the link up
   * - ``sq_mac_tx``
     - completion for every frame, tagged or not
     - ``prove``, completion with an empty queue
   * - ``sq_mac_tx``
     - frame discarded with the link down at its start gives no completion
     - ``prove``, a second tag while one is outstanding
   * - ``sq_mac_tx``
     - forwarded source chosen ahead of ESMC
     - ``prove``, ``fwd_select`` with ESMC offering
   * - ``sq_mac_tx``
     - ``tag_pending_reg`` not cleared by a reset
     - not caught, and cannot be, because every chosen frame loads it
   * - ``sq_mac_rx_ts``
     - mismatch event dropped for some frames
     - ``bmc``, unbound first word without a mismatch, step 19
   * - ``sq_mac_rx_ts``
     - a toggle change not captured for some phases
     - ``bmc``, one capture for every flip, step 14
   * - ``sq_mac_rx_ts``
     - head number one short after a match at offset 1
     - ``bmc``, epoch of the frame's own capture, step 19
   * - ``sq_mac_rx_ts``
     - lookup always at the head entry
     - ``bmc``, epoch of the frame's own capture, step 35
   * - ``sq_mac_rx_ts``
     - head number kept over a deactivation
     - ``bmc``, frame not found in the next activation, step 32

The lookup fault needs 35 of the 40 cycles, because in-order traffic rarely
finds its entry behind the head. A fault that needs a longer trace would be
missed, which is the main limit of the RX proof.

The sim runs of the MAC tests were also repeated with seeded faults. A
nonzero timestamp on an abort stops ``tx_link_drop`` at ``a_abort_zero``, and
entries written one slot off stop the RX tests at ``a_bind_own_number``. A
link drop ignored in the padding or on the last data word is missed by the
checkers in simulation, because no test drops the link there in a tagged
frame (the tests catch it on host frames through their counters).

Finding
^^^^^^^

7. ``sq_mac_rx_ts`` could bind a frame to the capture of a later SFD event
   when a frame reached its lookup more than three events late (task
   ``late``). In the trace the queue was full and the oldest capture, that of
   frame 0, had been pushed out. Frame 0 then missed, which is right, but the
   mismatch emptied the queue and took 0 as the last event seen, as the MAC
   description (RX timestamps) then required. The captures of
   the frames after it were dropped with it, and the next capture, which
   belonged to a later SFD, was numbered 1. Frame 1 found it and left with a
   valid timestamp taken at another frame's SFD. Four more SFDs must be
   captured before a frame's first word reaches the lookup, so only a burst of
   runts or false carriers far shorter than a minimum frame could cause it.

   The fix is in the MAC description and the RTL. The binder remembers the
   numbers that the full queue pushed out and no frame has passed yet, up to
   the four just behind the head. A frame carrying one of them misses and
   leaves the queue and its numbering alone. Only a miss with any other
   number, which means captures and frames no longer agree, empties the queue
   and renumbers it from the frame's number. The wrapper's ``must_bind``
   requires every frame no more than two events behind to bind, whatever
   came before it, the frames after a miss included. ``late`` passes at depth 40, and
   so do ``bmc`` and ``edges`` with the stronger ``must_bind``. The bound
   checker follows the same rule (``a_queue_count``, and
   ``a_late_keeps_numbering`` for the numbering). The slipped numbering of
   the mismatch test still renumbers, because no entry was pushed out there.

Concurrent assertions
^^^^^^^^^^^^^^^^^^^^^

The same properties run in simulation in the bound checkers, in every MAC
test and in the top-level tests. There the checkers see the real traffic, so
they need no environment rules. ``sq_mac_tx_checker`` keeps a bit for every
outstanding tag and a count of the cycles since the last word of a tagged
frame, and follows the frame on the PCS side. ``sq_mac_rx_ts_checker``
keeps every capture under the number the queue gives it, with its time, and
drops it as the RX timestamps section of the MAC document drops queue
entries. The RX numbering itself (capture
n for SFD event n) is checked only by the proof, because the mismatch test
slips the numbering on purpose. No test delivers a frame late enough to
lose its entry, so ``a_late_keeps_numbering`` is never triggered in
simulation and the late case rests on the ``late`` proof. All of them hold in both MAC test builds and
in ``top_oc_master``.

.. list-table::
   :header-rows: 1

   * - property
     - checker
   * - one answer per tag, at most one outstanding, answer within 32 cycles
       of the last word
     - ``a_completion_owed``, ``a_one_outstanding``, ``a_completion_bound``,
       ``a_last_owed`` in ``sq_mac_tx_checker``
   * - timestamp only for a frame sent whole, with its last word, abort with
       zero timestamp
     - ``a_whole_frame``, ``a_whole_frame_end``, ``a_abort_zero``
   * - a frame takes the capture of its own number and drops the older ones,
       present captures are found, queue count, a late frame's miss keeps the
       numbering
     - ``a_bind_own_number``, ``a_bind_present``, ``a_queue_count``,
       ``a_late_keeps_numbering`` in ``sq_mac_rx_ts_checker``
   * - first word 5 cycles from FIFO to bus, an unbound first word is a
       counted mismatch or has a known excuse
     - ``a_first_latency``, ``a_mismatch_unbound``, ``a_unbound_counted``

Limits
^^^^^^

* The RX proof does not include MAC RX and the CDC FIFO. Their timing is
  assumed as listed above, in particular that a first word leaves the FIFO at
  least 6 cycles after its SFD event and that the write side stays inactive
  for 5 cycles in a flush.
* Neither proof checks the timestamp arithmetic (offsets, carries, lane and
  bit-slide corrections). Simulation checks it bit for bit.

Transparent clock path
----------------------

``dv/formal/sq_tc_path_props.sv`` checks one forwarding direction,
``sq_tc_path``, in two halves. A frame passes from the writer to the reader
only through the buffer, which holds its two header words, its timestamp and
arrival words and the rest of its words, and through the frame count with
its step marks. Each half is checked with the other one cut out
(``--blackboxed-module`` and ``cutpoint -blackbox``). Its outputs then become
free, and the wrapper gives them the rules that the cut half keeps, which the
other half's own task checks. A whole path with frames of the minimum
forwardable length (24 words) was too deep for the solvers: two such frames
need more than 50 cycles before the reader starts on the second one.

Both halves share these environment rules:

* ``flush`` is raised in every cycle in which the egress link or the mode
  falls, as ``sq_tc`` does, and freely at other times. ``step``, the link,
  the mode and every timestamp are free in every cycle.
* ``cycle`` starts from 0 after a reset and counts up, as in ``sq_tc``, so
  its wrap after 2^26 cycles is not reached. ``cfg_max_residence`` is a free
  value that never changes, so age drops happen from the first cycle on for
  small values and never for large ones.
* ``rst`` is free after the first cycle.

Writer
^^^^^^

The task ``writer`` drives the RX frame bus with frames of 1 to 32 words,
free data, free status on the last word, free keep on the last word, gaps
inside a frame and no gap needed between frames. The cut reader may take
frames at any time and holds a frame only after taking one. Its
``release_ptr`` only moves forward and never past the previous
``commit_ptr``. After a reset it may lag behind ``commit_ptr`` by up to the
whole buffer, as if older frames were still held, so the first frame can
already find the buffer full. The wrapper classifies every frame itself from
the table in the unit description. Frames of at most 32 words can only be
Layer 2 frames, because the UDP transports need 76 bytes for the common
header. It asserts that:

* a frame that passes the forwarding rules, apart from the link and the
  room, is counted as a flush or a space drop in the cycle after its last
  word, or is taken for commit then. It is counted as a flush when the link
  was down at its first word or a flush came from its first word to that
  cycle, otherwise as a space drop or taken. No other frame is taken or
  counted,
* a space drop comes only when one of the frame's words or header words
  would have landed on the first word in use, when the frame count and the
  reader's frame fill the slots, or when the frame's first word came in one
  of the two cycles after a decision to commit, and a frame is taken only
  when none of these holds. A frame whose first word comes in the decision
  cycle itself, or after a flush that ended the header writes, may be taken
  or dropped, because the unit description leaves these cases open (MAC RX
  never sends such a frame),
* a frame taken for commit is pushed within four cycles, or counted as a
  flush when a flush comes before or in the cycle of its push, never both,
  and no push comes in a flush cycle or with the slots full,
* before its push the frame's header words have been written to its start
  and the next word, and every write to them holds the frame's length in
  bytes, transport, event flag and timestamp valid flag, and the high ten
  bits of the cycle of its first word. The push carries the step mark of
  any step from the first word to the push,
* while a frame waits for its push nothing but its header is written, and a
  frame turned away for the header writes writes nothing,
* ``commit_ptr`` moves only past a pushed frame, by its two header words and
  its words,
* a word that the solver picks is written at the frame's start plus two plus
  its index in the cycle after it arrives, and a pushed frame has had it
  written. Frame words 0 to 2 hold the RX timestamp's fraction, low
  nanoseconds, and two bits of seconds with the high nanoseconds, word 6
  holds the low 16 bits of the arrival cycle, and every other word holds
  the received data,
* the committed words never outgrow the buffer, the frame count never
  exceeds the slots, and no word is written between ``release_ptr`` and
  ``commit_ptr``.

Reader
^^^^^^

In the tasks ``reader``, ``checks`` and ``order`` the writer is cut out. The
wrapper stores frames in its place, with their room checked at the start. It
writes the frame's header word, in ``checks`` and ``order`` also the second
header word and the arrival word, and the followed word, one write per cycle
in an order the solver picks, and pushes the frame at a cycle the solver
picks once they are written, unless a flush met it, the slots are full or
the solver drops it. Every other word keeps what the buffer holds there,
which is as good as free data because only the followed word is compared.
The header carries a free transport (Layer 2 for event frames), a free
``ts_valid``, the event flag and the length, and the arrival words carry the
start cycle. In ``reader`` the arrival words are not written, so the reader
reads whatever the buffer holds there and drops frames for their age at
random, and the frames are 4 or 5 words long, event frames included. The
reader sends words 0 to 2 and 6 from constants, so a frame of four words is
as good as a long one for the stream, and the shorter frames let two leave
in a row within the depth. In ``checks`` and ``order`` the frames are 7 or 8
words long, so that the arrival word is a word of the frame. The wrapper
models MAC TX: it selects the forwarded source at a frame boundary when
``valid`` is high and the solver chooses, takes the first word one to four
cycles later and then one word in every cycle, and drains the rest of the
frame after a link drop. The real MAC TX waits four cycles, and the shorter
waits only widen what is checked. The wrapper keeps a queue of the frames
committed and not yet selected or dropped. ``reader`` asserts that:

* the frames held equal the frame count plus the one in the reader, never
  more than the slots, and ``release_ptr`` never passes the first word still
  in use,
* a flush counts every frame held and the frame the writer loses in that
  cycle, and no frame is dropped by its checks in a flush cycle,
* nothing is offered in a flush or with the link down, an offer is a first
  word, the first word stays valid until it is taken, ``valid`` never falls
  once MAC TX takes words, and only word 0 carries ``first``,
* a frame that the solver picks leaves in its place: the frames ahead of it
  count down with every selection or drop, and it is selected when none is
  left, or dropped or flushed. It leaves whole, with ``last`` and ``keep``
  on its last word only, with words 0 to 2 and 6 as the group address and
  Ethertype of its transport, and with one word that the solver picks as it
  was stored.

``checks`` asserts that a frame is selected only when it passes its step and
age checks in that cycle, that a timestamp drop is an event frame with an
invalid timestamp or a step since its first word, that an age drop is a
frame older than the maximum residence and not a timestamp drop, that
``inc_fwd`` and ``inc_corrected`` follow the selection and that the
residence is reported six cycles later. ``order`` is the same with one
rule more: a step in the cycle of an age drop makes the frame a timestamp
drop, as the order of reasons in the unit description asks. The correction
pipeline is cut out of ``reader`` and ``reader_cover``, whose properties do
not use its values.

The two halves meet at the buffer and the frame count. What ``writer``
proves of the writer (each frame written at ``commit_ptr`` word by word
behind its two header words, never over a word in use, its header naming it,
the push only with a free slot and after the header) is what the reader
tasks assume of their model writer. Together they give that a committed
frame leaves whole and in its place or is counted as dropped, and that a
dropped frame never reaches MAC TX. The lengths enter the reader only
through its word counts, so the short frames stand for long ones.

Event frames of 4 to 8 words keep the reader proofs short. Their
correctionField words lie beyond their end, so the reader's correction
fetch reads other words, and no corrected word is sent. Neither half checks
the correction arithmetic or the placement of the corrected words, which
the unit test checks bit for bit.

Concurrent assertions
^^^^^^^^^^^^^^^^^^^^^

``sq_tc_checker`` is bound to ``sq_tc_path``, so it runs for both directions
in the unit test and in the two-port top-level tests. In simulation the
checker can keep whole frames, so it is stronger than the proofs in one
respect: it classifies every frame on the RX bus itself (all three
transports), keeps a copy of every buffer write, checks at each push that
the buffer holds the frame's two header words, its timestamp and arrival
words and every other word as received, keeps the words of every committed
frame in a reference queue and compares every word that leaves, the
correctionField and checksum words of event frames excepted. Words 0 to 2
and 6 of a forwarded frame were received as the group address and Ethertype,
so the same compare checks the reader's constants. ``sq_tc_ingress_checker``
is bound to the writer. No assertion of either checker fails in the unit test
``tc_unit``. With the low bit of the second header word inverted in the
writer, the unit test stopped at ``sq_tc: header word 1 holds 0001`` on the
first frame committed.

.. list-table::
   :header-rows: 1

   * - property
     - assertion in ``sq_tc_checker``
   * - a forwardable frame is taken for commit or counted once in the cycle
       after its last word, flush before space, space only with the buffer
       or the slots full or the write port taken by a header, nothing for
       other frames
     - immediate, in the reference model
   * - a frame taken for commit is pushed within four cycles or counted as a
       flush, never pushed after a flush, and ``commit_ptr`` moves past it
       by its header and words
     - immediate, in the reference model
   * - at the push the buffer holds the header words, the timestamp and
       arrival words and every other word as received
     - immediate, in the reference model
   * - a flush counts every frame held and the frame lost at the writer
     - immediate, in the reference model
   * - frames held equal the frame count plus the reader's, within the
       slots, and the pointers within the buffer
     - immediate, ``a_queue_bound``, ``a_pointers_in_range``
   * - selection only of a frame offered that passes its checks, timestamp
       drops of event frames with an invalid timestamp or a step, age drops
       of frames too old and not timestamp drops, one outcome per cycle,
       none in a flush
     - immediate, ``a_one_head_outcome``, ``a_no_head_drop_in_flush``
   * - counts follow the selection, residence six cycles later
     - ``a_fwd_count``, ``a_residence_after_select``, ``a_residence_owed``
   * - every word of a selected frame as received, ``first`` and ``last`` on
       its first and last word
     - immediate, in the reference model
   * - no push in a flush, nothing offered in a flush, with the link down
       or in boundary mode, an offer is a first word
     - ``a_no_commit_in_flush``, ``a_no_offer``, ``a_offer_first``,
       ``a_select_offered``
   * - the selected frame's word held until taken, valid in the cycle after
       the selection and with no gap once MAC TX takes words
     - ``a_word_held``, ``a_first_ready``, ``a_no_gap``, ``a_keep``,
       ``a_sending_after_select``
   * - one outcome per frame at the writer, a space drop after the last
       word, a push two cycles later with the second header write, a flush
       drop up to then, a push only with a free slot
     - ``a_one_outcome``, ``a_space_after_last``, ``a_push_after_header``,
       ``a_flush_drop_in_time``, ``a_push_not_full`` in
       ``sq_tc_ingress_checker``

Results
^^^^^^^

The tasks were run one or two at a time with ``run_formal.sh --task`` on the
shared machine at a load of about 10, on the RTL of this tree, and timed with
``/usr/bin/time``. CPU time varies with the load by up to a third (two runs
of ``writer`` at depth 55 took 492 s and 630 s). The bounded tasks simplify
the model with ``scorr`` and ``dc2`` before ``bmc3``, as the MAC RX tasks
do, and the covers run on Boolector, which was about twice as fast as Yices
on the reader covers.

.. list-table::
   :header-rows: 1

   * - task
     - size
     - mode, engine, depth
     - result
     - CPU s (wall s)
   * - ``writer``
     - ``ADDR_W`` 5 (32 words), ``SLOTS_LOG2`` 1, frames of 1 to 32 words
     - bmc, abc bmc3 after scorr and dc2, 53
     - pass
     - 426 (433)
   * - ``reader``
     - ``ADDR_W`` 4 (16 words), ``SLOTS_LOG2`` 1, frames of 4 or 5 words,
       no arrival words, correction cut out
     - bmc, abc bmc3 after scorr and dc2, 20
     - pass
     - 33 (33)
   * - ``checks``
     - ``ADDR_W`` 4, ``SLOTS_LOG2`` 1, frames of 7 or 8 words
     - bmc, abc bmc3 after scorr and dc2, 24
     - pass
     - 48 (50)
   * - ``order``
     - as ``checks``
     - bmc, abc bmc3 after scorr and dc2, 24
     - pass
     - 52 (54)
   * - ``writer_cover``
     - as ``writer``
     - cover, smtbmc boolector, 34
     - every cover reached
     - 86 (103)
   * - ``reader_cover``
     - as ``reader``
     - cover, smtbmc boolector, 20
     - every cover reached
     - 21 (21)

The six tasks took 667 s of CPU time together. They have a timeout of
2,700 s, because ``writer`` takes up to about 1,000 s of CPU time on a
loaded machine and, beside the tests of ``.ci/run`` on four cores, about
1,400 s of wall time. The timeout also makes these tasks the first that
``run_formal.sh`` starts on a clean tree. In ``writer_cover`` the
first frame finds the buffer full and is counted as a space drop, a flush
in the cycle after a last word counts that frame, both at step 26, a flush
in a header cycle counts the frame waiting for its push at step 27, a
frame is pushed in the cycle in which the next one starts and a followed
word past word 3 is pushed at step 28, and an event frame is pushed at step
33. In ``reader_cover`` a flush counts two frames at step 5, both slots are
held at step 6, a timestamp drop, an age drop and a selection while the next
frame is written come at step 8, a UDP/IPv6 frame leaves whole at step 12, a
followed word past word 3 at step 13, a followed frame that waited behind
another and a frame sent with ``release_ptr`` wrapped at step 17, and two
frames have left whole in a row at step 19. A depth of n checks steps 0 to
n - 1. In the trace the first frame is selected at step 7 and the second at
step 13, the cycle after the first one's last word, and the second one's
last word leaves at step 17, so ``reader`` at depth 20 sees two whole frames
of four words leave in a row. With the real MAC TX, which waits four cycles
after each selection, the second frame's last word would leave five steps
later, at step 22.

``writer`` at depth 53 follows a first forwardable frame to its push at
step 27 and a second one that starts after the header writes to its
decision at step 52, so it checks a frame turned away in the header cycles
and a full buffer. It reaches neither a second push nor full slots, which
need two frames pushed before a third one ends. The first frame always
starts at word 0, because ``commit_ptr`` resets to 0. The covers stop at one
forwardable frame, so a space drop for the header writes lies within the
depth of ``writer`` but is not shown by a cover. Each further step of
``writer`` near its depth took about a minute, and each step of the reader
tasks about doubled their time. The reader tasks reach their depth because
their frames are short and the model writer stores a frame in one or a few
cycles. With 7-word frames, the arrival words and a 32-word buffer,
``reader`` needed 69 s to reach depth 21, and each further step doubled
that.

Each task was checked against seeded faults in a copy of the RTL.

.. list-table::
   :header-rows: 1

   * - fault
     - caught by
   * - the reader inverts frame word 3 on its way to MAC TX
     - ``reader``, the followed word (step 12)
   * - the writer stores frame word 6 as received instead of the arrival
       cycle
     - ``writer``, the followed word (step 9)
   * - the reader's timestamp drop ignores the step mark of the slot
     - ``checks``, an age drop of a frame that had to be a timestamp drop
       (step 9)


Finding
^^^^^^^

8. ``sq_tc_egress`` counts an event frame as an age drop when a step comes
   in the same cycle in which the frame is too old (task ``order``). In the
   trace ``TC_MAX_RESIDENCE`` is 272 ns. An event frame with a valid RX
   timestamp arrives in cycle 1 and reaches the head stage in cycle 18. In
   cycle 19 it has waited 18 cycles (288 ns), and the time of day is stepped
   in that cycle. The unit description gives the order flush, space,
   timestamp, age, and the step marks the frame from that cycle, so
   ``CNT_TC_DROP_TS`` is expected. The reader counts ``CNT_TC_DROP_AGE``,
   because its timestamp drop takes the step mark one cycle later through
   ``head_mark_reg`` while the age check is combinational. The frame is
   dropped either way, and selection already takes the step of its own
   cycle into account. The ``reader`` and ``checks`` tasks accept either
   count in that cycle, and ``order`` keeps the strict rule. The reader now
   takes the step of the current cycle into its timestamp drop as well, and
   ``order`` passes.
