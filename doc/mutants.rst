Mutants
=======

The rows of ``dv/mutants/mutants.csv`` are deliberate test bugs. Each is a
one-line fault in the RTL, applied only to a copy of the tree under
``build/mutants/``, never to the product, and run against the unit test that
must catch it. ``dv/mutants/draw.py`` drew the 30 lines once with ``shuf``
across the units' RTL, half from control lines (conditions and state updates)
and half from datapath lines, and took each fault from a fixed list of
operators. Constant loads, which are mostly reset values, and loop headers are
not drawn.

Where a file holds several identical copies of a row's line, the first one is
mutated. A row leaves the table only if its copy does not build or its line is
gone.
A later draw only adds rows, numbered after the highest row ever drawn. A
build error or a wall-clock time-out is never counted as a kill. The
testbench's own cycle watchdog is.

Row M14 (the preamble check of lane 1 in ``sq_mac_rx.v``) left the table when
the two per-lane frame steps of the MAC receiver became one function, because
its line was gone. Row M31 was drawn in its place with
``dv/mutants/draw.py --count 1 --control 1``, so the table again holds 30
rows, 15 of them in control logic.

``make mutants`` runs every row and is the CI target. A row fails the run
when it is not killed. That includes a row whose copy did not build and a
row with a test that could not run or ran out of time. The only exception is a row listed
in ``dv/mutants/known_survivors.txt`` that ran and survived. Those rows are
proved equivalent to the original with eqy (``dv/mutants/equivalence``), so
no test can kill them, and the run reports them as known survivors. The
``ci`` column marks the rows whose unit tests pass on the original RTL, and
``make mutants-ci`` (``run_mutants.py --ci``) runs only those. Every row is
marked at present.

The mutant builds turn coverage off (``SQ_COVERAGE=0``), because it only
slows them.
