Formal proofs
=============

The FIFOs, the clock crossings and the event log are proven with SymbiYosys
at small sizes. Simulation rarely hits the cases that break these blocks
(a word lost or sent twice, a stale word after a flush, an event that
vanishes when the log is full), so we let the solver search for them. Each
proof has a wrapper ``dv/formal/<module>_props.sv`` that instantiates the
module with free inputs, keeps a small reference model of what must come
out, and states the properties as immediate assertions of one expression.
``dv/formal/run_formal.sh`` runs every task and fails if any task fails,
stays undecided or times out.

Method
------

Data integrity is checked with one tracked word. The solver picks one
accepted word, and the wrapper records its data and its position (the number
of words accepted before it that are still inside). Every read moves the
position down by one, and the read at position zero must return the tracked
data. Because the solver can pick any word with any data, this covers loss,
duplication, reordering and corruption. For example, if a FIFO delivered
word 3 twice, tracking word 4 would show word 3's data at position zero. The
async FIFO also marks its tracked word with data bit 0, so a tracked word
that is read after a flush is caught as well.

The two-clock proofs run with ``multiclock on``. The wrapper
``dv/formal/sq_formal_domains.v`` models the clocks and resets of both
domains.

* Both clocks are free and have no ratio, and every solver step moves at
  least one of them. A depth of 50 steps is therefore at least 25 clock
  edges.
* Each reset is a register of its own domain. It lasts at least 4 edges of
  both clocks, and it can start only after the other reset has been low for
  3 edges of both clocks, so after start-up the two resets never overlap.
* Every flop starts at zero and both resets start asserted. Only the
  ``powerup`` task of the handshake starts from random flop contents.

The synchronizers are modelled as plain flops, so metastability is outside
these proofs. The wrapper reads its own free-running domain module with
``read_verilog -formal`` because it uses ``$global_clock``, and every other
file with ``read_slang``.

Results
-------

Every result below was measured on the RTL of this tree with
``dv/formal/run_formal.sh``, except ``powerup``, which was run alone with
``sby -f sq_sync_handshake.sby powerup`` in ``dv/formal``. Depths are solver steps. The cover tasks reach each listed
case within the depth shown, which shows that the assumptions do not rule
out the interesting traces.

.. list-table::
   :header-rows: 1

   * - module, size
     - task
     - properties
     - engine
     - depth
     - result
   * - ``sq_sync_fifo``, ``ADDR_W`` 2, ``WIDTH`` 4
     - ``prove``
     - no overflow, no underflow, ``level`` equals the stored count,
       ``wr_ready`` low exactly when full, tracked word read once in order
       with its data, head valid within one cycle of a stored word, head held
       while stalled, no handshake in reset
     - abc pdr
     - unbounded
     - pass
   * - ``sq_sync_handshake``, ``WIDTH`` 1
     - ``run``
     - no resets after start-up: every taken word delivered exactly once, in
       order, with its data, at most two in flight, ``dst_valid`` within 3
       destination edges
     - abc pdr
     - unbounded
     - pass
   * - ``sq_sync_handshake``
     - ``resets``
     - as ``run``, with resets of either side alone, apart by the gap above
     - abc pdr
     - unbounded
     - pass
   * - ``sq_sync_handshake``
     - ``overlap``
     - as ``resets``, but a reset can also start while the other side is
       still in its start-up reset
     - smtbmc yices
     - 40
     - fail (finding 1)
   * - ``sq_sync_handshake``
     - ``powerup``
     - as ``run``, starting from random flop contents with both resets held
       together for 7 edges of each clock and the clocks within 2:1
     - abc pdr
     - unbounded
     - pass (about 14 minutes, run by hand)
   * - ``sq_sync_pulse``
     - ``run``
     - no resets after start-up: every source pulse delivered exactly once,
       within 3 destination edges, no phantom pulse
     - abc pdr
     - unbounded
     - pass
   * - ``sq_sync_pulse``
     - ``resets``
     - as ``run``, with resets of either side alone. A pulse in flight when
       the destination reset starts may be lost, no pulse is sent during it
     - abc pdr
     - unbounded
     - pass
   * - ``sq_async_fifo``, ``ADDR_W`` 2, ``WIDTH`` 2
     - ``resets``
     - while both sides are active, no overflow, no underflow, tracked word
       read once in order with its data. After a reset of either side, a side
       becomes active again only after the other side has been inactive, and
       no word written before the flush is read after it. ``wr_ready`` and
       ``rd_valid`` only while active. Both sides active within 15 rounds
       (stretches in which both clocks have risen) after the resets end
     - smtbmc yices
     - 50
     - pass
   * - ``sq_async_fifo``
     - ``strict``
     - as ``resets``, and a side never becomes active while the other side
       is in reset, and goes inactive within 6 of its own edges of the other
       side's reset
     - smtbmc yices
     - 50
     - fail (finding 2)
   * - ``sq_event_log``, ``NUM_SRC`` 3
     - ``bmc``
     - every raised event is coalesced, still pending, written or dropped,
       exactly one of them (checked by count every cycle). Never written and
       dropped together, a drop counted and ``sts_overflow`` set, drops only
       when full, a push with a pop when full is kept and the level stays
       32, level follows push and pop, every pending source granted within
       ``NUM_SRC`` cycles
     - smtbmc yices
     - 48
     - pass

The ``powerup`` task is left out of ``run_formal.sh`` because of its run
time. The unbounded proofs of the other two-clock tasks take 20 s to 100 s
here, and the two bounded tasks about 6 and 7 minutes. The whole script took
16 minutes on a shared machine. On the async FIFO and on the event log abc
pdr did not close within 15 minutes, and k-induction on the event log did
not close at depth 40, so both are bounded proofs. The 48 steps of the event
log include filling the log and a push with a pop when full (reached at step
36). The 50 steps of the async FIFO include a full FIFO, a reset with a
flush, and the tracked word written and read after it (all reached by step
39).

The event log proof reads two internal signals, the pending flags to count
the events that are still waiting and the grant to time each source. Its counters are compared by their low
four bits, which is enough because they move by at most ``NUM_SRC`` a cycle,
and the event balance is not checked once the coalesced counter has
saturated.

Each proof was checked once against a seeded fault in a copy of the RTL,
to show that it can fail.

.. list-table::
   :header-rows: 1

   * - module
     - fault
     - caught by
   * - ``sq_sync_fifo``
     - ``wr_ready`` also high when full and ``rd_ready`` is high
     - ``prove``, ``wr_ready`` against the stored count
   * - ``sq_sync_fifo``
     - head kept valid after the last word is popped
     - ``prove``, read with nothing stored
   * - ``sq_sync_handshake``
     - ``hold_reg`` loaded on every ``src_valid``
     - ``run``, tracked data
   * - ``sq_sync_pulse``
     - only rising toggles turned into pulses
     - ``run``, delivery bound
   * - ``sq_async_fifo``
     - ``rd_valid`` without ``rd_active``, head kept over a flush
     - ``resets``, ``rd_valid`` while inactive
   * - ``sq_async_fifo``
     - pop pointer not cleared by the flush
     - not caught by ``resets`` at depth 50, also with ``ADDR_W`` 1. abc pdr
       on ``ADDR_W`` 1 finds it as an overflow
   * - ``sq_event_log``
     - no push when full with a pop in the same cycle
     - ``bmc``, push kept on pop when full

The missed fault needs a pop, a flush and then a FIFO filled again, which
takes more steps than the bounded depth. This is the main limit of the async
FIFO proof.

Findings
--------

1. ``sq_sync_handshake`` can deliver a word twice when the two resets
   overlap briefly. In the trace both sides start in reset. The source leaves
   reset, takes a word in its first cycle and is reset again one cycle later,
   while the destination is still in reset. The destination then leaves
   reset. The source's synchronized copy of ``dst_rst`` is still high, so it
   clears ``request_reg`` after the destination has left reset. The
   destination sees the request rise, delivers the word and toggles
   ``acknowledge_reg``, then sees the request fall and delivers the same word
   again. The same clear can drop a word when the destination has not yet
   seen the request. Resets that never overlap pass (task ``resets``).
2. ``sq_async_fifo`` can raise ``rd_active`` while the write side is in
   reset, and the write side likewise. It happens when a reset starts while
   the other side is still finishing the previous flush handshake. That side
   then sees the old request low, becomes active for a few cycles and drops
   out again when the new request arrives. No word is exposed because the
   side in reset has written nothing since the last flush, but it breaks the
   rule that both sides stay inactive until both are out of reset.

Concurrent assertions
---------------------

Each property above should also run in simulation through the bound
checkers in ``rtl/sva``. The table lists what those checkers hold today.

.. list-table::
   :header-rows: 1

   * - property
     - checker
   * - sync FIFO order, data, level, overflow, underflow, stall hold
     - present in ``sq_sync_fifo_checker``
   * - sync FIFO head valid within one cycle
     - missing
   * - handshake no phantom, data, one in flight, ``src_ready`` in reset
     - present in ``sq_sync_handshake_checker``
   * - handshake delivery within 3 destination edges
     - missing
   * - pulse no phantom, source spacing
     - present in ``sq_sync_pulse_checker``
   * - pulse no loss, delivery within 3 destination edges
     - missing
   * - async FIFO occupancy, Gray steps, ``wr_ready``/``rd_valid`` only while
       active, stall hold
     - present in ``sq_async_fifo_checker``
   * - async FIFO order and data, no stale word after a flush, activation
       only after the other side was inactive
     - missing
   * - event log level, no push into full without pop, push or drop while
       pending, no pop when empty
     - present in ``sq_event_log_checker``
   * - event log balance of raised, coalesced, written and dropped events,
       drop counted with ``sts_overflow``, push kept on pop when full,
       round-robin bound
     - missing

Not proven
----------

* The product sizes (16-entry async FIFO, the full set of event sources).
  The logic does not change with size, but the proofs do not show it.
* Overlapping resets of the two sides of a crossing (the handshake fails
  them, finding 1), and a power-up from random flop contents for every module
  but the handshake.
* Metastability. A synchronizer is two ideal flops here.
* Unbounded proofs of the async FIFO and the event log, and the contents of
  the event log records (code, port, time, data).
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

``dv/formal/sq_mac_tx_props.sv`` drives MAC TX with free PTP and host
sources, a free ``link_up`` and a free ``tod``. The sources keep the frame
bus rules. A word that is not taken is held with its data and tag, ``first``
is set exactly on the word after a ``last``, and only a last word may carry
one octet. Gaps inside a frame are allowed, so underruns are part of the
search. Both sources share the reset of MAC TX and forget their frame with
it, as the frame engine does.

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
* an abort carries a zero timestamp and a zero epoch.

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
* every frame is found in the queue, unless the read side turns inactive
  before its lookup (``must_bind`` in the wrapper).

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
     - time
   * - ``sq_mac_tx``
     - ``prove``
     - abc pdr
     - unbounded
     - pass
     - 50 to 100 s
   * - ``sq_mac_tx``
     - ``cover``
     - smtbmc yices
     - 60
     - every cover reached
     - 70 s
   * - ``sq_mac_rx_ts``, ``DMTD_LOG2N`` 4
     - ``bmc``
     - abc bmc3
     - 40
     - pass
     - 3 to 7 min
   * - ``sq_mac_rx_ts``
     - ``late``
     - abc bmc3
     - 40
     - fail (finding 3)
     - 20 s
   * - ``sq_mac_rx_ts``
     - ``cover``
     - smtbmc yices
     - 40
     - every cover reached
     - 35 s
   * - ``sq_mac_rx_ts``
     - ``edges``
     - abc bmc3
     - 64 half cycles
     - pass
     - 6.5 min
   * - ``sq_mac_rx_ts``
     - ``edges_cover``
     - smtbmc yices
     - 48 half cycles
     - every cover reached
     - 65 s

The ``sq_mac_tx`` cover task reaches a whole completion at step 38, an abort
after a link drop in each of the preamble (step 5), data, padding and FCS
(step 37), a completion 32 cycles after the last word (step 38), a second
tagged frame without a reset in between (step 46), and a completion after a
reset.

abc pdr did not close the RX proof within 15 minutes, so the RX tasks are
bounded. The 40 cycles of the ``bmc`` task include a reset, a flush of 5 cycles and the activation, the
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

3. ``sq_mac_rx_ts`` can bind a frame to the capture of a later SFD event
   when a frame reaches its lookup more than three events late (task
   ``late``). In the trace the queue is full and the oldest capture, that of
   frame 0, has been pushed out. Frame 0 then misses, which is right, and the
   mismatch empties the queue and takes 0 as the last event seen, as the
   RX timestamps section of the MAC document says. The captures of the frames
   after it are dropped with it, and the next capture, which belongs to a later SFD, is
   numbered 1. Frame 1 finds it and leaves with a valid timestamp taken at
   another frame's SFD. Four more SFDs must be captured before a frame's first
   word reaches the lookup, so only a burst of runts or false carriers far
   shorter than a minimum frame can cause it. With at most two events of lag
   (task ``bmc``) every frame is bound to its own capture.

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
slips the numbering on purpose. All of them hold in both MAC test builds and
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
       present captures are found, queue count
     - ``a_bind_own_number``, ``a_bind_present``, ``a_queue_count`` in
       ``sq_mac_rx_ts_checker``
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
