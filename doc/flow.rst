Build and test flow
===================

The make targets call the short scripts in ``scripts/``, which call the
standard tools. Every output goes below ``BUILD_DIR``. ``make help`` lists the
targets and their options.

Test builds
-----------

``make test`` starts the longest builds first (``dv/tree``, ``dv/tb``, then
the unit testbenches of the walker, the walk scheduler, the context tables,
the fence unit and the walk caches) and runs the tests of each directory as
soon as its own build is done. A free slot takes the next run of the directory
with the longest build, and every tests file lists its longest runs first, so
that no long run starts near the end. Verilator runs, C++ compile jobs and test runs all take their slots from
one GNU make jobserver of ``JOBS`` tokens, so a long build uses the jobs that
the others leave free. A ``BUILT`` line gives the wall time of each build and
the time spent in Verilator and in make. The models are compiled at ``-O1``,
which took 73% of the compile time of ``-Os`` on the ctx unit testbench and
simulated as fast, while ``-O0`` simulated five times slower. The Verilator
runtime library is compiled at ``-O2`` in place of its default ``-Os``,
because filling the coverage tables of the four ``dv/tree`` instances took a
third of a short tree run (tree_smoke took 11 s in place of 17 s).

Each run is stopped after ``TEST_TIMEOUT`` (1,200 s) of wall time, which only
guards against a simulator that stops advancing, because every testbench
ends a hang on its own cycle watchdog. The longest run, fence_random seed 3
with 100,000 requests (about 910,000 cycles), took 547 s on a lightly loaded
machine and reached the earlier limit of 600 s when the machine was shared.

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

The test runner reads ``dv/known_issues.txt``, where a line names a test, a
seed (or ``*`` for every seed), a regular expression and the reason. A listed
test still runs in every ``make test``. A failed run counts as known only when
it reaches its closing ``TEST FAILED`` line and every error line it printed
matches the expression, so any other mismatch, hang or assertion still fails.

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
the ``dv/tb`` rows first. A mutated copy is built with the options of make
test, so its generated C++ differs from that of make test only in the files
of the mutated module, and ccache supplies every other object file. The rows
of a unit whose baseline make mutants runs itself wait for that build. A
mutant run stops at its first error line, and the first failing seed of a
row stops its other seeds. Each run gets one and a half times the limit of a test,
so that a mutant that slows the design down ends on a bound of the
testbench. A row whose test column names an eqy
script (M16) runs that proof instead. The proof writes its result file beside
its eqy log in the build folder and reports whether it differs from the
committed ``dv/mutants/M16.result``, which only
``dv/mutants/prove_equivalent M16 --record`` rewrites. M04 and M23 run on
``dv/unit/ctx evict_pinned``, which kills both in a fraction of the time of
resolve_evict, and M27 runs on ``dv/tb meet_address_answer``, which fails
within its 2,640 cycles where fence_fill_wait needs seed 2 and 135,000
cycles. The rows in dkt_l1, the L2 probe unit and dkt_l2 itself run on
``dv/tb``, because no unit testbench holds those units.

CI
--

``bash .ci/run`` installs what is missing from apt and runs the checks of
every landing (lint, elab, test, formal, mutants, coverage). Lint, elab and
formal are short and run beside make test. Coverage and mutants both take what
make test leaves behind, so they follow it, and coverage runs beside mutants.
It stops with a failure before the first check when Verilator 5.052 or later,
slang, Yosys with read_slang, SymbiYosys, the Yices and ABC solvers or eqy is
not on PATH. These are not installed from apt, whose Verilator and Yosys are
older than the testbenches and the elab target need.

Release checks
--------------

``make synth``, ``make pnr`` and ``make gate`` run the OpenROAD flow of
``$FLOW_HOME`` with ``syn/config.mk`` as its design configuration, each in its
own folder below ``BUILD_DIR``, and fail at once when ``FLOW_HOME`` is unset.
``make synth`` synthesizes dkt_top at full size and times the netlist with
``syn/sta.tcl``, and ``scripts/synth_report`` prints the figures by unit.
``make pnr`` lays out the units that ``PNR_UNITS`` names, all of them by
default, at the reduced sizes (``DKT_UNIT`` names the module), times each
routed unit at both corners with ``syn/pnr_sta.tcl``, and runs
``scripts/pnr_report`` on it. ``make gate`` compares the flop models of
``dv/gate/seq_cells.sv`` with the PDK's in Icarus Verilog, synthesizes the
reduced sizes, checks that every flop of the netlist has a model, runs the
``dv/tb`` smoke on the RTL and on the netlist, which
``dv/gate/split_netlist`` cuts into blocks that Verilator builds as libraries,
and runs the reset check of ``dv/gate/tb_gate_reset.sv`` in Icarus Verilog.
``make model`` generates each model of ``dv/rumur`` with rumur, compiles it
with ``gcc -O2 -mcx16`` and runs it. None of the four is part of CI.

The detailed router of one unit keeps little more than one core busy, so
``make pnr`` runs ``PNR_STREAMS`` units at once (3 by default), each with
``NUM_CORES`` set to ``JOBS`` divided by the number of streams and at least 1.
The streams take units from one queue, largest first. dkt_ctx, which needs
about 15 GB, leads the queue, so that it never starts last and the smaller
units share the other streams while it runs. ``PNR_UNITS`` gives the queue in
its own order. Each unit keeps its own folder and ``flow.log``, and its report
is printed whole when the unit ends. A unit fails the run when its flow fails
or when its report fails or is missing. The summary gives one line for each
unit in the order of the queue, with the wall time of its flow and report, and
ends with the wall time of the run.
