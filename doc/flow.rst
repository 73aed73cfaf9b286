Build and test flow
===================

The make targets call the short scripts in ``scripts/``, which call the
standard tools. Every output goes below ``BUILD_DIR``. ``make help`` lists the
targets and their options.

Test builds
-----------

``make test`` starts the longest builds first (``dv/tree``, ``dv/unit/walk``,
``dv/tb``) and runs the tests of each directory as soon as its own build is
done. Verilator runs, C++ compile jobs and test runs all take their slots from
one GNU make jobserver of ``JOBS`` tokens, so a long build uses the jobs that
the others leave free. A ``BUILT`` line gives the wall time of each build and
the time spent in Verilator and in make. The models are compiled at ``-O1``,
which took 73% of the compile time of ``-Os`` on the ctx unit testbench and
simulated as fast, while ``-O0`` simulated five times slower.

The four instances of the tree testbench share one model of ``dkt_top``. It
is verilated once from ``dv/tree/block.f`` with ``--lib-create`` and compiled
into a library, while the testbench is verilated with the generated wrapper in
place of the RTL. A flat build of the tree would hold a copy of the whole
design for each instance. A monitor bound into a unit of ``dkt_top`` in the
tree is listed in ``dv/tree/block.f``. The block is built without the
testbench and without ``--timing``, so such a monitor has no delays and
reaches the testbench only through DPI-C. ``dv/tb`` holds one instance and is
built flat, so its monitors call the testbench classes directly.

Known issues
------------

The test runner reads ``dv/known_issues.txt``. A listed test still runs in
every ``make test``, and its run counts as known only when every error line it
prints matches the listed pattern, so any other mismatch, hang or assertion
still fails.

Coverage and mutants
--------------------

Every model that ``make test`` builds counts line, branch and cover-property
coverage of ``rtl/`` (the testbench carries no counters), and each run writes
its data file beside its log. ``make coverage`` builds in the same folders,
which costs nothing when make test has built the same sources, takes the data
of every selected run that the last make test passed on that model, and runs
only the others.

``make mutants`` takes the unmutated result of a test from the last make test
when that run covered every seed of the test and came after the last change
to a source. It starts every row at once on one jobserver of ``JOBS`` tokens,
the ``dv/tb`` rows first, and compiles the mutated copies at ``-O0`` without
coverage, because a mutant run is short and its build is not. Each run of a
mutated copy gets three times the limit of a test, since an ``-O0`` model
simulates about five times slower. A row whose test column names an eqy
script (M16) runs that proof instead. M04 and M23 run on
``dv/unit/ctx evict_pinned``, which kills both in a fraction of the time of
resolve_evict. The rows in dkt_l1 and the L2 probe unit run on ``dv/tb``,
because no unit testbench holds those units.

CI
--

``bash .ci/run`` installs what is missing from apt and runs the checks that CI
runs (lint, elab, test, coverage, formal, mutants). Lint, elab and formal are
short and run beside make test. Coverage and mutants both take what make test
leaves behind, so they follow it, and coverage runs beside mutants.
