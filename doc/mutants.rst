Mutants
=======

The rows of ``dv/mutants/mutants.csv`` are deliberate test bugs. Each is a
one-line fault in the RTL, applied only to a copy of the tree under
``build/mutants/``, never to the product, and run against the unit test that
must catch it. ``dv/mutants/draw.py`` drew the lines with ``shuf`` across the
units' RTL, half from control lines (conditions and state updates) and half
from datapath lines, and took each fault from a fixed list of operators.
Constant loads, which are mostly reset values, and loop headers are not
drawn.

The first draw gave 30 rows, 15 of them in control logic. A later feature
adds rows by a draw over the units it changed, so the UDP/IPv6 transport
added M32 to M35 (``draw.py --units ptp regs --count 4``), two of them in
control logic. The ESMC added M36 to M41 (``draw.py --units esmc mac ctrl regs
--count 6``), three of them in control logic, over the new unit and the units
it changed. The transparent clock added M42 to M49 (``draw.py --units tc mac
ctrl regs common --count 8 --changed-since 0bdb4db``), drawn only from the
lines that it added or changed, four of them in control logic. Moving the
transparent clock's frame metadata into the buffer added M50 to M55
(``draw.py --units tc mac --count 6 --changed-since 1d3c1df``), three of
them in control logic, all six on lines of the new writer, path and reader,
and each is killed by ``tc_unit``. The per-source Sync records of the frame
engine's slave side added M56 to M59 (``draw.py --units ptp --count 4
--changed-since c947187``), two of them in control logic. M58 and M59 change
the comparisons that find the record whose window ends first. They differ
from the original only when two windows end in the same cycle, which needs a
change of ``cfg_sync_interval`` while the records are open, so only
``ptp_slave_ties`` kills them. Where a file
holds several identical copies of a row's line, the first one is mutated.

A row leaves the table only if its copy does not build or its line is gone,
and a new draw only adds rows, numbered after the highest row ever drawn.
``dv/mutants/retired.txt`` lists the rows that left, with the reason, and
``draw.py`` numbers after them too.
M14 (the preamble check of lane 1 in ``sq_mac_rx.v``) is missing for that
reason, because the two per-lane frame steps of the MAC receiver are one
function today, and M31 (``draw.py --count 1 --control 1``) takes its place.
M44, M45, M46, M47 and M49 left the table when the transparent clock moved
the frame metadata into the buffer. Their lines in ``sq_tc_egress.v`` (the
descriptor count test, the fetch steps of the correction fields and the
preload address of the reader) no longer exist, because the reader now reads
the header and timestamps of each frame from the buffer instead of a
descriptor queue. M47 was a proved survivor, and its eqy configuration went
with it. With the rows drawn after that the table holds 53 rows.

``make mutants`` runs every row and is the CI target. A row fails the run
when it is not killed, which includes a row whose copy did not build and a
row whose test could not run or ran out of time. A build error or a
wall-clock time-out is never counted as a kill, while the testbench's own
cycle watchdog is. The only exception is a row listed in
``dv/mutants/known_survivors.txt`` that ran and survived. Those rows are
proved equivalent to the original with eqy (``dv/mutants/equivalence``), so
no test can kill them, and the run reports them as known survivors. The
``ci`` column marks the rows whose unit tests pass on the original RTL, and
``make mutants-ci`` (``run_mutants.py --ci``) runs only those. Every row is
marked.

The mutant builds turn coverage off (``SQ_COVERAGE=0``), because it only
slows them. The ``test`` column names the unit test that catches each row, so
a row builds one testbench and runs one test. An entry that is the exact name
of a test, as ``run_tests.py --list`` prints it, selects that test alone
(``run_tests.py --name``). Any
other entry selects every test whose name contains it, as the ``-k`` filter
of ``run_tests.py`` does. We need the exact match because ``mac`` would also
take ``mac_product`` and the RAM macro tests, and ``ptp_rx`` would take
``ptp_rx_ipv6``. A row with several tests runs them one after the other and
stops at the first one that fails, which kills the row. A row survives only
when every one of its tests ran and passed.

The runner prints the test that killed each row. It keeps the verdict,
killing test and CPU minutes of every row in ``build/mutants/results.json``
and the test log of a row in ``build/mutants/<row>/run_tests.log``. Each
killed row's test is the one that killed it in a run over the unit lists
that the rows named before (``pcs``, ``servo``, ``portsel fault_``,
``tc_unit tc_ingress`` and so on). The known survivors M11, M27 and M34 keep
their lists, because they must pass every test that could catch them. M11
names ``portsel fault_`` and not ``fault``, which would also take the
top-level ``top_tc_f_faults``. If a
row's test stops killing it, for example after a change to its RTL, the row
goes back to the list of its unit, and the test that kills it there becomes
its new test.

Narrowing the rows nearly halved the cost of the run. Both runs below were made
with ``make mutants JOBS=2`` over the 43 rows that the table then held, each starting from an empty
compiler cache, on a machine that other jobs kept loaded to about 12 on
eight cores.

.. list-table::
   :header-rows: 1

   * - ``test`` column
     - CPU time
     - wall time
   * - unit lists
     - 17.6 min
     - 9 min 34 s
   * - killing test
     - 9.7 min
     - 4 min 26 s

The survivors take 3.1 of the 9.7 minutes, most of it M11, which runs every
port selection and fault manager test.

Results
-------

.. list-table::
   :header-rows: 1

   * - rows
     - result
     - measured by
   * - 50
     - killed by their unit tests
     - ``make mutants``
   * - M11, M27, M34
     - survive, proved equivalent with eqy
     - ``dv/mutants/equivalence/run_eqy.sh M11``, ``run_eqy.sh M27``,
       ``run_eqy.sh M34``

M27 widens a sign replication that is then cut back to the same 32 bits.
M34 adds the port block offset where the original subtracts it, which gives
the same three-bit port index.
M11 is proved equivalent at ``NUM_PORTS`` 2, and at ``NUM_PORTS`` 1 with
out-of-range bits read as zero, as Verilator reads them. At ``NUM_PORTS`` 1
slang rejects the mutated file, so ``make lint`` would also catch it.

M36 survived its unit tests when it was drawn. It makes a slave-only port
that has passed its listening timeout start a comparison run in every cycle,
which changes no state, so only the number of runs shows it. The port
selection test ``portsel_run_bc::no_run_without_cause`` (and its OC twin)
now counts the runs of such a port over four announce intervals and kills
it.
