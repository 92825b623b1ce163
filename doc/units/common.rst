Common library
==============

Every clock crossing, RAM and FIFO in the block goes through one of the
wrappers in ``rtl/common``. Each has a bound checker in ``rtl/sva``. Resets
are synchronous and active high, one per clock domain, and a reset of one
domain alone is a normal event that every crossing handles without losing
or inventing a transfer. The crossings also take a synchronized copy of the
power-on reset on each side (``src_por`` and ``dst_por``, ``wr_por`` and
``rd_por``), which clears the state that no domain reset may move.

Synchronizers
-------------

``sq_sync_level`` is two flops per bit. It carries levels and Gray codes
only, so a multi-bit value must never change by more than one bit per
source cycle. After the rising edge ``k``, ``q`` holds ``d`` as sampled at
edge ``k - 1``.

``sq_sync_pulse`` turns each source pulse into a toggle, synchronizes the
toggle and turns every change back into a pulse. A pulse sent at source edge
``s`` shows as ``dst_pulse`` in the destination cycle that starts at the
third destination edge after ``s``. Source pulses must be at least three
destination cycles apart.

``sq_sync_handshake`` carries a held word. A word is taken when
``src_valid`` and ``src_ready`` are both high. The source holds it and flips
its request toggle, and the destination copies it to ``dst_data``, pulses
``dst_valid`` in the cycle that starts at the third destination edge after
the take (or the first edge after a destination reset), and answers by
copying the toggle into its acknowledge, which raises ``src_ready`` again two
to three source cycles later. At most one word is in flight.

Reset rule. A toggle is never moved by a domain reset: the source toggle
moves only for a pulse or a taken word, and the destination's copy only ever
takes the synchronized toggle, so every toggle change is seen exactly once
and no order or overlap of the two resets can deliver a pulse or word twice
or invent one. The pulse destination keeps following the toggle in its own
reset without pulsing, so a pulse whose change reaches it at one of the three
destination edges of its flight while the destination reset is high is
discarded. The handshake destination holds its acknowledge in its own reset,
so a word waits and is delivered at the first destination edge after the
reset. Only when the destination is in reset and also sees the source in
reset, through a two-flop synchronizer, does it take the request without
delivering, which discards the word. A source reset only holds ``src_ready``
low (and drops a pulse sent in it), so a reset of either side alone never
loses a word that was taken.

Power-on reset. Each side's copy of ``rst_por`` clears the toggles of its
own side to 0: the source toggle, and the pulse's last-seen copy or the
handshake's acknowledge. The synchronizer flops are not reset. They take
the cleared toggles within two edges, so the copies of both sides must be
high together for at least three rounds (stretches in which both clocks have
risen), and both must be low before either domain reset is released. The
power-up rule in Interface, Resets gives this with margin. The held word is
not reset, because it is only read after a take has loaded it. The copy of
the request in a reset of both sides stays. It is no longer what lines up
the toggles at power-up, but it decides that a word in flight is discarded
when both domains are reset later, and removing it would change that.

Earlier versions cleared both toggles while both sides were in reset, seen
through a synchronized copy of the other side's reset. When the resets
overlapped after power-up, the stale copy let a side clear its toggle after
the other had left reset, which delivered a word or pulse twice or lost it
(Formal proofs, findings 1 and 3).

Dual-clock FIFO
---------------

``sq_async_fifo`` stores ``2**ADDR_W`` words of ``WIDTH`` bits in the RAM
wrapper (flops at the default size of 16 entries). The pointers cross as
Gray codes through ``sq_sync_level``. The read side fetches the head word
into the RAM output register as soon as the write pointer shows it, so the
first word falls through and a steady reader gets one word per cycle. The
write side sees the pop pointer, not the fetch pointer, so the capacity is
exactly ``2**ADDR_W`` words.

A reset of either side empties both. It starts a flush on one of two
four-phase channels, one for each side's reset. Both sides are the same
module, ``sq_async_fifo_flush``, placed once per side, which raises its own
side's request and acknowledges the other side's. The side that was reset
raises its request, the other side drops out, clears its pointers and
acknowledges, the requester clears its own pointers and lowers the request,
and the acknowledge follows it down. A side clears its pointers only while
the other side is inactive and not sampling them, so neither side ever
samples a pointer jump. ``wr_active`` and ``rd_active`` are low during the
flush, and ``wr_ready`` and ``rd_valid`` are low with them.

Reset rule. The acknowledge of each channel simply follows the synchronized
request, in reset or not, and the synchronizers of the handshake are never
reset, so each side always sees the other's true state. The power-on reset
clears each side's half of the channels (pending, request, hold, acknowledge
and active) and nothing else. The domain resets, still asserted after it at
power-up, then start the first flush, which clears the pointers as usual. A requester raises
its request only once it sees the acknowledge of its previous flush low
again, so a high acknowledge always answers the request in force, and it
lowers the request only out of reset. While the request waits for that
return to zero the reset is remembered as pending, and a hold level, high
from the edge that takes the reset until the flush is done, tells the other
side at once. A side is inactive from the third of its own edges after the
other side takes a reset until both sides are out of reset and both clears
are done, and both are active again within 24 rounds (stretches in which
both clocks have risen) of the last reset ending. This holds for every order
and overlap of the two resets and for a reset in the middle of a flush. A
word written before a reset, or while the writer cannot yet know of a read
reset, is never read once the reader knows of the reset. In the tests both
sides are active again 6 to 10 cycles after the reset ends.

Earlier versions raised the request at once in reset and reset the
synchronizers of the other side's handshake with their own reset. A second
reset of one side while the other was still finishing the previous flush
then let the side see a stale acknowledge or a stale low request and become
active for a few cycles, and with a short reset in the return to zero the
write side took the acknowledge of the old flush for its new request
(Formal proofs, finding 2).

For example, when ``rd_rst`` pulses while the writer is streaming, the
write side sees the hold two cycles later, drops ``wr_active``, clears its
pointers and acknowledges. Words written before that point are lost with
the flush. A writer that keeps ``wr_valid`` high, also in the first
cycle after reset, simply waits for ``wr_ready``.

Single-clock FIFO
-----------------

``sq_sync_fifo`` works like the read side above on one clock. ``level``
counts every stored word including the fetched head, and the capacity is
exactly ``2**ADDR_W``. A written word appears on ``rd_valid`` two cycles
later. ``wr_ready`` is high in the first cycle after reset.

RAM
---

``sq_ram_2p`` has one write port and one read port, each on its own clock.
Read data is registered one cycle after ``rd_en`` and holds until the next
read. A read and a write of the same address at the same edge return the
old word in simulation and are not allowed in designs, because the macros
do not define the result.

In simulation, and for arrays of 4,096 bits or less, the wrapper is a
behavioral array. With ``SQ_SRAM_MACROS`` defined for synthesis, a larger
array is built from SG13G2 two-port macros, port A writing and port B
reading. An array of at most 1,024 words of at most 16 bits takes one
``RM_IHPSG13_2P_1024x16_c2_bm_bist``, as the 1024 x 16 transparent clock
buffer does. Every other array is tiled from
``RM_IHPSG13_2P_1024x32_c2_bm_bist`` macros by 1,024 words in depth and 32
bits in width. A depth below 1,024 still takes a whole macro. The ``*_DLY`` inputs
are tied to 1, byte masks to all ones and the BIST inputs to 0.

Samplers
--------

``sq_dual_edge_sampler`` samples ``d`` at rising edge ``m`` and at the
falling edge half a cycle later. Each sample settles through two flops of
its own edge, then both are presented on ``q_rise`` and ``q_fall`` in the
cycle that starts at rising edge ``m + 3``. Note that ``rst`` reaches the
falling-edge flops as a half-cycle path.

``sq_clk_sampler`` samples a clock as data through two flops. After rising
edge ``k``, ``q`` is ``clk_in`` as sampled at edge ``k - 1``.

Counter
-------

``sq_counter`` counts the cycles with ``increment`` high and stops at
2^WIDTH - 1. ``clear`` sets it to 0, or to 1 when ``increment`` is high in
the same cycle, and ``rst`` sets it to 0. The count moves at the edge that
samples the inputs.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1

   * - module
     - parameters (default)
     - ports
   * - ``sq_sync_level``
     - ``WIDTH`` (1), ``RESET_VALUE`` (0)
     - ``clk``, ``rst``, ``d``, ``q``
   * - ``sq_sync_pulse``
     -
     - ``src_clk``, ``src_rst``, ``src_pulse``, ``dst_clk``, ``dst_rst``, ``dst_pulse``
   * - ``sq_sync_handshake``
     - ``WIDTH`` (1)
     - ``src_clk``, ``src_rst``, ``src_valid``, ``src_ready``, ``src_data``,
       ``dst_clk``, ``dst_rst``, ``dst_valid``, ``dst_data``
   * - ``sq_async_fifo``
     - ``WIDTH`` (8), ``ADDR_W`` (4)
     - ``wr_clk``, ``wr_rst``, ``wr_valid``, ``wr_ready``, ``wr_data``,
       ``wr_active``, ``rd_clk``, ``rd_rst``, ``rd_valid``, ``rd_ready``,
       ``rd_data``, ``rd_active``
   * - ``sq_sync_fifo``
     - ``WIDTH`` (8), ``ADDR_W`` (4)
     - ``clk``, ``rst``, ``wr_valid``, ``wr_ready``, ``wr_data``, ``rd_valid``,
       ``rd_ready``, ``rd_data``, ``level[ADDR_W:0]``
   * - ``sq_ram_2p``
     - ``WIDTH`` (32), ``ADDR_W`` (10)
     - ``wr_clk``, ``wr_en``, ``wr_addr``, ``wr_data``, ``rd_clk``, ``rd_en``,
       ``rd_addr``, ``rd_data``
   * - ``sq_dual_edge_sampler``
     -
     - ``clk``, ``rst``, ``d``, ``q_rise``, ``q_fall``
   * - ``sq_clk_sampler``
     -
     - ``clk``, ``rst``, ``clk_in``, ``q``
   * - ``sq_counter``
     - ``WIDTH`` (32)
     - ``clk``, ``rst``, ``clear``, ``increment``, ``count``

Checkers
--------

The checkers assert the latencies of the synchronizers and samplers, pulse
spacing at the source, data stability while a FIFO head is stalled, FIFO
occupancy within capacity on the true pointers, Gray pointers moving one bit
at a time except for a clear while the other side is inactive, and read data
of the RAM against a shadow copy. They also hold every property of the
formal proofs as concurrent assertions: for the pulse
and the handshake, delivery exactly at the third destination edge with the
word's data, loss only by a destination reset in the flight, no phantom or
doubled delivery and ``src_ready`` back within six rounds; for the async
FIFO, order and data against a reference queue that a flush empties (so a
word from before a flush is caught), the active rule around resets of
either side and both sides active within 24 rounds of the resets ending;
for the sync FIFO, the head valid within one cycle of a stored word.

Verification
------------

``python3 dv/run_tests.py -k common_`` builds one harness with every
wrapper (``dv/tests/common``) and runs the tests below on Verilator with
the checkers, in two builds (``common_wrappers`` and
``common_reset_orders``). The two clocks run at 16 ns and 16.3 ns with edges that never
coincide. A second build (``common_ram_macros``) defines ``SQ_SRAM_MACROS``,
compiles the PDK's own models of the two-port macros, and checks a
one-macro RAM (1024 x 32) and a tiled one (2048 x 40) against a Python
dictionary, latency and hold included. A third build
(``common_ram_macros_1024x16``) runs the same test with a 1024 x 16
one-macro RAM and checks that it sits on a 16-bit macro.

A lost transfer fails rather than hangs. Each test of ``common_wrappers``
has a time limit of 200 us and each of ``common_reset_orders`` one of 1 ms,
several times their longest run (30 us and 133 us), and the loops that wait
for the traffic to end stop with a failure after a fixed number of cycles.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - result
   * - ``sync_level_latency``
     - latency and reset value
     - pass
   * - ``sync_pulse_resets``
     - every pulse delivered once, resets of each side alone, pulse in the
       first cycle after each reset
     - pass
   * - ``sync_handshake_resets``
     - every taken word delivered once, in order, with its data, at its third
       destination edge or at the first edge after the reset, across a reset
       of each side alone, nothing lost
     - pass
   * - ``async_fifo_traffic_and_resets``
     - order, capacity of 16, resets of each side alone in mid-traffic and
       with a full FIFO, first access after reset, handshake within 30 cycles
     - pass
   * - ``pulse_random_resets``, ``handshake_random_resets``
       (``common_reset_orders``)
     - seeds 101, 202 and 303, 30 reset scenarios each: each side alone, both
       overlapping in either order, both at once, one nested in the other,
       gaps from none to 300 cycles. A scoreboard checks every pulse or word
       against the reset rule at the exact edge: a pulse delivered once at its
       third destination edge, or discarded by a destination reset at one of
       those edges, and a word delivered once at its answering edge, or
       discarded there when the destination is in reset and sees the source
       in reset
     - pass
   * - ``async_fifo_random_resets`` (``common_reset_orders``)
     - the same scenarios plus a second reset of either side in the flush the
       first one started, with random traffic and stalls. The scoreboard
       checks order, at most once, no word from before a reset read after
       the reader knows of it, every other word read, both sides inactive
       in every reset and active again within 40 cycles
     - pass
   * - ``sync_fifo_model``
     - level, ``wr_ready`` and data against a queue model, reset in
       mid-traffic, write in the first cycle after reset
     - pass
   * - ``ram_across_clocks``
     - read data one cycle after ``rd_en`` across unrelated clocks
     - pass
   * - ``dual_edge_sampler_timing``
     - both samples presented from edge ``m + 3``
     - pass
   * - ``clk_sampler_follows_clock``
     - two-flop latency on a 16.3 ns clock
     - pass

The counter wrapper has its own builds (``python3 dv/run_tests.py -k
counter_``), ``counter_32`` at the block's width and ``counter_8``, which
counts to the top without help. At 32 bits the test writes the state
register to just below the top, because four billion increments would take
hours.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - result
   * - ``count_and_clear``
     - zero after reset, 2,000 cycles of random increments and clears (seed
       32) against a model after every edge, 1 after a clear with an
       increment
     - pass
   * - ``saturation``
     - the count stops at 2^WIDTH - 1 with the increment held high, a clear
       from the top gives 0, or 1 with an increment, and a reset from the top
       gives 0
     - pass
