Dickite-TLB results
===================

The headline figures of every target are in the README, and the test figures
are given with their tests in the verification plan.

Synthesis
---------

``make synth`` synthesizes dkt_top at full size, with ABC mapping each unit
submodule alone, and times the netlist at 2.6 ns and the slow corner before
placement. Only data pins are timed, because the reset still fans out
unbuffered. ``scripts/synth_report`` prints the figures from the flow's
reports. The last run, on commit 989a334, whose RTL is that of the README's
commit, took about 80 minutes on two CPUs beside layouts and testbench runs. Its memory was not measured. An earlier run of older RTL peaked at
3.4 GB, and 4.7 GB in its timing step.

Worst slack is given by the unit of the endpoint, among the 20,000 worst
endpoints of the block.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Worst setup slack
   * - dkt_l1
     - 681,401
     - 87,989.8
     - 0
     - +334.8 ps
   * - dkt_l2
     - 460,075
     - 73,801.7
     - 64
     - above +630.0 ps
   * - dkt_ctx
     - 239,342
     - 29,961.0
     - 0
     - above +630.0 ps
   * - dkt_walk
     - 139,761
     - 18,769.1
     - 0
     - above +630.0 ps
   * - dkt_vswc
     - 115,995
     - 13,613.1
     - 0
     - above +630.0 ps
   * - dkt_gtlb
     - 60,842
     - 10,213.4
     - 8
     - above +630.0 ps
   * - dkt_wsched
     - 47,249
     - 5,432.9
     - 0
     - above +630.0 ps
   * - dkt_sdn
     - 30,934
     - 4,223.0
     - 0
     - +614.4 ps
   * - dkt_sdn_relookup
     - 1,375
     - 184.6
     - 0
     - above +630.0 ps
   * - dkt_scrub
     - 315
     - 41.1
     - 0
     - above +630.0 ps

The block has 1,777,289 cells and 244,229.6 um2 with its 72 macros. The
worst endpoints are the response registers of the miss slots of a slice
(+334.8 ps), and then the ready outputs of the core request ports
(+371.7 ps). The port path runs from the tree
straps through the fence hold and grant of dkt_sdn and the request skid of a
slice, 618 ps between the 780 ps delays of the two ports. The straps are
static, so this path is timed only because the SDC gives every port the same
delay. The force_walk bit of the misses grew dkt_wsched from 47,023 to
47,249 cells and the L2 collector by one flop per miss slot.

The run on commit 3c15285 had 1,775,436 cells and 244,013.5 um2, with its
worst endpoint at +370.5 ps in the result write of the miss slots of a slice,
on a path from the result register of an L2 bank through the L2 response of
the slice. dkt_sdn_relookup shrank there from 2,030 to 1,382 cells, because
it no longer keeps a first-lookup and a forced-walk flag per slot.

The run on commit 9005e16 had 1,771,521 cells and 243,592.0 um2, with its
worst endpoint at +354.5 ps in the same miss slot registers and the port path
at +371.7 ps. dkt_wsched grew there from 29,505 to 47,838 cells, for the VS
permission classes that it forms for each walker from the slots that it
holds. It has 47,023 cells in the run on 3c15285 with the same RTL, and
dkt_gtlb 60,842 against 60,917, so a unit's count can move by up to 2% from
one run to the next without an RTL change.

The run on commit 341c991 had 1,754,326 cells and 241,719.4 um2, with the
same port path at +371.7 ps and its worst flop endpoint at +458.6 ps in the
same miss slot registers. A run on commit d83db02, whose scheduler gathered
the classes when a miss was accepted, had 1,768,602 cells and its worst flop
endpoint at +468.7 ps.

The run on commit 87d546f had 1,754,392 cells and the worst slacks of the run
on 341c991. The
run before it, on commit 081d8bd (kill copies of dkt_ctx, before the
release read), had 1,758,900 cells and +314.6 ps on the same port path, with
its worst flop endpoint at +520.5 ps in the same miss slot registers.

An earlier run, on the RTL before the kill copies, had +154.8 ps on a
path from the walk commit unit through the L2 fill accept and the fill note
into the floor check of dkt_ctx, whose kill valid was then one gate with 82
loads (202 ps), ending at the used bits of the L1 arrays.

Since that run, the floor check of dkt_ctx reads the used bits as registered,
so no fill note reaches the kill. A fill accepted in the cycle of a kill that
names its context is dropped at the L2 fill register or the G-TLB port, and
the note still sets the used bit for the next fence. A split note of the same
cycle joins the kill after the reduction through a mux on its index. dkt_ctx
drives the kill and the VA probe as five copies, one for each four slices and
one each for dkt_l2, dkt_walk and the walk caches, each in a kept module
(``dkt_ctx_kill``). A unit run of dkt_l1_slice puts two leaf loads of the kill
valid on each slice, so a slice copy drives about eight.

Unit runs of the reworked units use the same flow, SDC and timing script
with ``DKT_UNIT`` naming the unit. Every port of a unit run carries the port
delays of ``syn/constraint.sdc`` (see Layout).

.. list-table::
   :header-rows: 1

   * - Unit run
     - Cells
     - Worst setup slack
     - Worst path
   * - dkt_l2_front
     - 35,276
     - +544.1 ps
     - ``req_i`` through the epoch read to ``lookup_o``
   * - dkt_l2_bank
     - 57,395
     - +633.9 ps
     - ``ring_i`` through the bank arbitration to ``lookup_grant_o``
   * - dkt_vswc
     - 115,924
     - +513.1 ps
     - ``req_i`` through the compare to the response register
   * - dkt_gtlb
     - 60,534
     - +416.0 ps
     - ``req_i`` to ``scrub_ready_o``
   * - dkt_ctx
     - 240,062
     - +412.6 ps
     - ``read_ctx_idx_i`` through the key read to ``read_key_o``

.. list-table::
   :header-rows: 1

   * - Path in a unit run
     - Before
     - After
   * - dkt_vswc, ``kill_i.valid`` to the response register
     - 894 ps
     - 148 ps
   * - dkt_vswc, ``va_probe_i.valid`` to the response register
     - 1,042 ps
     - 331 ps
   * - dkt_gtlb, ``kill_i.valid`` to the response register
     - 858 ps
     - 375 ps
   * - dkt_gtlb, ``gpa_probe_i.valid`` to the response register
     - 894 ps
     - 346 ps
   * - dkt_ctx, ``l2_fill_note_i`` to the kill valid
     - 1,654 ps (+116.4 ps)
     - no such path
   * - dkt_ctx, worst input to ``kill_o``
     - 1,654 ps
     - 1,232 ps from ``split_i`` (+538.2 ps)

Reduced sizes
-------------

The define ``DKT_SMALL`` selects reduced sizes in ``rtl/dkt_pkg.sv`` for
layout and gate-level simulation on one machine. Every unit is present at
these sizes, and every replicated unit has at least two copies. Timing of the
full-size block comes from ``make synth``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Reduced
   * - ``NUM_CORES`` (L1 slices)
     - 8
     - 4
   * - ``L1_ENTRIES``
     - 64
     - 4
   * - ``L1_SLOTS`` (miss slots per slice)
     - 8
     - 2
   * - ``MISS_LANES``
     - 4
     - 2
   * - ``NUM_WALKERS``
     - 16
     - 2
   * - ``PENDING_DEPTH``
     - 16
     - 4
   * - ``L2_WAYS``
     - 8
     - 4
   * - ``L2_HUGE_ENTRIES``
     - 32
     - 4
   * - ``VSWC_ENTRIES``
     - 64
     - 4
   * - ``GWC_ENTRIES``
     - 32
     - 4
   * - ``VMID_ENTRIES``
     - 64
     - 16
   * - ``CTX_ENTRIES``
     - 128
     - 32

The four L2 banks keep their 128 sets, because the bank and set functions of
``dkt_l2_pkg`` are written for them, and the G-TLB keeps 128 sets of four
ways. The L2 needs at least four ways for its tree PLRU, and
``dkt_l2_collect`` needs at least two cores on each miss lane, so four cores
and two lanes are the fewest that keep two lanes. The context table must hold
more entries than there are pinning references (22 at these sizes). With 4
VMID and 8 context entries, six ``dv/tb`` tests (``reset``, ``random``,
``fence_random``, ``corners``, ``bank_storm`` and ``reset_walks``) stopped
with no request taken or answered for 20,000 cycles. At the reduced sizes the
RAM macros are 32 ``fakeram7_128x64`` in the L2 banks and 8 in the G-TLB.

Gate-level check
----------------

``make gate`` checks the netlist of the reduced sizes, which it synthesizes
with ``syn/config.mk``. The combinational cells are simulated with the ASAP7
TT models of the PDK and the RAM macros with ``syn/fakeram_models.sv``. The
flops are simulated with the PDK's models in Icarus and with models of the
block's own in Verilator. The smoke of ``dv/tb`` runs on the RTL and on the
netlist at the reduced sizes, and the reset check runs on the netlist in
Icarus.

Flop models
~~~~~~~~~~~

Verilator 5.052 turns the sequential UDP tables of the PDK's flop models into
blocking assignments, so a flop can take the value that its driving flop takes
on the same edge. In Verilator, a chain of three DFFHQx4 instantiated from its
last stage to its first moves a new input two stages on one edge with the
PDK's model, and one stage with the model below. On an earlier netlist built
with the PDK's flops, the first PTE read of the second smoke request went out
one cycle late to a wrong address, while Icarus on the same netlist and the
RTL both issue it in cycle 27. The Verilator build of the netlist therefore
takes its flops from ``dv/gate/seq_cells.sv``, which models the nine flops of
the PDK's SEQ file (the rising and falling edge flops with Q or QN outputs,
and DFFASRHQNx1) as ``always_ff`` blocks with nonblocking updates, under the
names and ports of the cells. Latches, clock gates and scan flops have no
model.

DFFASRHQNx1 has active-low RESETN and SETN, and SETN wins while both are low.
Releasing SETN while RESETN is still low resets the PDK cell, which a flop
with asynchronous events on the falls of RESETN and SETN would miss, so the
model takes its reset event from the rise of ``SETN & ~RESETN``. After a
release the cell holds its value until the next clock edge.

At each run, ``make gate`` lists the cells of the netlist whose PDK model
holds a sequential UDP, prints each with its instance count, and fails before
the netlist build if one of them has no model in ``dv/gate/seq_cells.sv``.

Flop comparison
~~~~~~~~~~~~~~~

Before the smoke, ``dv/gate/tb_gate_cells.sv`` runs every model of
``dv/gate/seq_cells.sv`` beside the PDK's model of the same cell in Icarus,
the PDK's copy renamed, on the same clock and random data. A cell passes
after 100,000 cycles with both outputs known, and fails on the first
comparison where the outputs differ or where they are still unknown after 100
cycles. On DFFASRHQNx1 the bench also asserts and releases RESETN and SETN at
random, each low for about a fifth of the time, so that set over reset, a
release while the other input is held and a clock edge during either are all
reached.

The models have no delays, and an input that changes in the same time step as
a clock edge is a race that either model may resolve either way. The bench
therefore changes an input only 1, 2 or 3 ps before or after a clock edge or
in the middle of a phase, and never two inputs in one time step. The outputs
are compared before every change and every edge. Icarus 13 is needed, because
Icarus 12 leaves the outputs of the PDK's flop models unknown, and the bench
then fails every cell.

A DFFASRHQNx1 model with asynchronous events on the falls of RESETN and SETN
failed in cycle 5, when SETN was released with RESETN low, and a model with
reset over set failed in cycle 3. Neither is the model in the repository.

Reset check
~~~~~~~~~~~

The reset check starts the Icarus simulation with every flop, RAM word, the
reset and the data inputs unknown, holds reset for 8 cycles and then checks
every valid, ready and credit output in each of the next 64 cycles. The op
field of each core request is driven, because ``core_req_ready_o`` selects on
it between the grant of the fence unit and the skid register. It runs on the
PDK's flop models.

A run with the op left unknown as well failed on ``core_req_ready_o`` alone,
which shows that the check sees an unknown output. That run was made at the
earlier reduced sizes with 4 VMID and 8 context entries.

Results
~~~~~~~

The README figures come from one whole run of ``make gate`` on commit
989a334, whose RTL is that of the README's commit, with ``JOBS=3`` on a
machine of eight CPUs shared with a CI run and testbench sweeps, at a load
average of about 11. It took about 70 minutes, of which the netlist smoke
build took 1,437 s and the reset check 95 s. The netlist has 320,477 cells
(54,081.0 um2, 40 macros) and instantiates two sequential cells, DFFHQx4
(24,592) and DFFASRHQNx1 (11,961), and both have a model of the block's
own. The smoke on the netlist gives the figures of the
RTL (12 responses, 1,001 cycles, 98 memory reads). It runs without the checks
that need signals inside the block, and prints that the fence admission and
restart hold checks are off (``doc/verification.rst``). The time and the
largest process of each step, as ``scripts/gate`` printed them in the run on
commit 34bf650 (319,475 cells, 22 minutes with ``JOBS=2`` at a load average
of about 5), are listed below. Earlier runs passed on commit 5b2f1ee with 320,164 cells, on commit
341c991 with 318,998 cells, on commit
0b5f885 with 317,798 cells, on commit 30c80b3, whose RTL is that of 0b5f885,
and on commit 7900680 with 318,868 cells.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Largest process
   * - Comparison of the 9 flop models with the PDK's (Icarus)
     - 128 s
     - 0.01 GB
   * - ``dv/tb`` build at the reduced sizes on the RTL
     - 183 s
     - 0.32 GB
   * - Smoke on the RTL
     - 0 s
     - 0.02 GB
   * - Synthesis of the reduced sizes
     - 397 s
     - 1.06 GB
   * - ``dv/tb`` build on the netlist, 18 blocks
     - 532 s
     - 1.00 GB
   * - Smoke on the netlist
     - 2 s
     - 0.04 GB
   * - Reset check (Icarus build and run)
     - 59 s
     - 3.50 GB

The routed netlist of a unit has not been simulated, and whether it could be
was not tried.

Layout
------

The shootdown tree, the walk pipeline, the L2 banks and the G-TLB do not
shrink with the reduced sizes, so the reduced block still synthesizes to about
317,000 cells, well past the 40,000 or so that route on one machine of 24 GB.
``make pnr`` therefore lays the reduced design out unit by unit, and takes
dkt_l1 and dkt_l2 by their submodules. The units, in the order of the queue,
are ``dkt_ctx``, ``dkt_walk``, ``dkt_sdn``, ``dkt_gtlb``, ``dkt_l1_slice``,
``dkt_l2_bank``, ``dkt_l2_collect``, ``dkt_l2_huge``, ``dkt_l2_front``,
``dkt_vswc``, ``dkt_l2_probe``, ``dkt_wsched``, ``dkt_scrub`` and
``dkt_sdn_relookup``. Three of them are laid out at once by default
(``PNR_STREAMS``). dkt_ctx is the largest, at about 49,000 cells with its 32
context entries, and starts first, so that the smaller units share the other
streams while it runs. The 2,034 cells of dkt_l2 outside its
submodules are timed only by ``make synth``, and dkt_l1 and dkt_top hold no
cells of their own.

Every unit is laid out from ``syn/config.mk`` (``DKT_UNIT`` names the module)
and ``syn/constraint.sdc``, which gives every input and output port a maximum
delay of 780 ps and a minimum delay of 130 ps against the 2.6 ns clock, with
50 ps of uncertainty. A register path to or from a port thus has 1,770 ps
inside the unit, and a path through a unit from port to port has 990 ps.
These delays assume that the other side of each port takes at most 780 ps, so
a path between two units is covered only where that holds.

A unit passes when every net is routed, the detailed router leaves no DRC
violation, and the worst setup and hold slack are not negative at the slow
(WC) and the fast (BC) corner, on parasitics extracted from the routed
layout. ``scripts/pnr_report`` prints these figures for one unit and fails on
a missing report or an unparsed line, and ``make pnr`` adds the wall time of
each unit and of the whole run.

Unit runs
~~~~~~~~~

The README lists the last run of each unit and the commit it ran on. The
force_walk bit of the misses changed the netlists of dkt_wsched and
dkt_l2_collect. dkt_l2_collect was laid out again on commit f56fcd2 (8,233 s,
one core), beside dkt_l1_slice on the same commit (8,305 s, one core, whose
RTL gained only an assertion and which gave the figures of its run on
3c15285) and dkt_wsched (3,086 s, one core), and beside a full-size
synthesis and testbench runs. The merge rule of dkt_wsched then changed once
more, and it was laid out again on commit 989a334 (1,622 s, two cores). All
passed with the 10 ps margin of ``syn/config.mk``.

The three units whose RTL changed with the relookup bit of the L2 request,
dkt_l1_slice, dkt_l2_front and dkt_sdn_relookup, were laid out again on
commit 3c15285, two at a time with two cores each (2,452 s, 1,215 s and
177 s), beside a full-size synthesis and testbench runs. dkt_l2_front does
not read the new bit, but its request port is wider by it. All three passed
with the margins of ``syn/config.mk`` (10 ps, 10 ps and 2 ps).

The four units whose RTL changed with the VS permission classes and the global
bit of the VS walk cache were laid out again: dkt_walk and dkt_vswc on commit
d83db02, two at a time with three cores each (7,510 s and 2,339 s) beside a
full-size synthesis, make gate and testbench runs, dkt_wsched on commit
cf290b0 (979 s, two cores) and dkt_l1_slice on commit 0b1baca (2,761 s, three
cores). On commit d83db02 dkt_l1_slice missed hold at the fast corner by
0.8 ps on one endpoint with the 2 ps margin (4,852 s), and on commit 9005e16
dkt_wsched missed by 0.4 ps (1,175 s), so both now repair hold with 10 ps.

Later commits left the netlists of every unit as laid out. This was checked by
elaborating each unit at the reduced sizes with Yosys (``read_slang`` of the
sources of ``rtl/dkt_top.f`` with ``-DDKT_SMALL -DDKT_ASAP7_MACROS
-DSYNTHESIS``, then ``hierarchy``, ``proc``, ``flatten``, ``opt -full``,
``opt_clean -purge`` and ``rename -enumerate``) on the commit of its layout
and on commit 989a334, whose RTL is that of the README's commit, both
flattened and with the unit's submodules kept. The written RTLIL of the two
commits differs only in its source-line attributes. The check was run by
hand and is not a make target. Between commits 0b1baca or 341c991 and
3c15285 it finds dkt_l1_slice, dkt_l2_front and dkt_sdn_relookup changed,
each by its port width and dkt_l1_slice and dkt_sdn_relookup also by their
relookup logic. Between the earlier layout commits (3c15285, d83db02,
cf290b0 and 341c991) and commit f56fcd2 it finds only dkt_wsched and
dkt_l2_collect changed, by their miss ports and dkt_wsched also by its merge
rule.

The earlier runs of every unit were on commit 341c991. dkt_ctx ran alone with eight cores (4,929 s, 18.3 GB in
detailed routing) beside testbench sweeps, and then dkt_sdn, dkt_l2_huge,
dkt_l2_front, dkt_vswc, dkt_l2_probe, dkt_wsched, dkt_scrub and
dkt_sdn_relookup two at a time with three cores each (6,498 s for the run:
6,129 s, 1,582 s, 3,025 s, 711 s, 513 s, 667 s, 181 s and 173 s) beside a
full-size synthesis and a CI run, and then dkt_l2_collect and dkt_l1_slice
(1,521 s and 1,670 s, three cores each) beside testbench sweeps. dkt_l2_bank
and dkt_walk followed, two at a time with three cores each (3,672 s and
3,172 s) beside make gate, helper builds and sweeps. dkt_gtlb ran beside them
first and was stopped in detailed routing after 1,761 s by the kernel's
out-of-memory killer, when another process on the machine grew to 15 GB. Its
second run, alone in its stream with three cores, passed (3,089 s). Every
unit gave the figures of its run on older RTL. Before that, dkt_gtlb and
dkt_wsched ran on commit 326bbf7, after
the encoder of the walk scheduler merge and the alive flop of the G-TLB probe
queue changed (3,959 s and 1,241 s, two CPUs each, beside testbench runs).
dkt_walk, dkt_l2_collect, dkt_l1_slice and dkt_l2_bank ran on commit 87d546f
(3,011 s on three CPUs, 2,584 s on two, 1,291 s on three and 3,081 s on four,
at most two at once and beside a full-size synthesis or make gate), as did
an earlier run of dkt_gtlb (2,098 s on three CPUs). Four of them gave the same
figures as their runs on older RTL, and dkt_walk came out smaller (29,227
cells against 29,680). dkt_sdn_relookup, dkt_scrub, dkt_l2_probe
and dkt_vswc ran on commit c1134fc (578 s, 361 s, 734 s and 1,029 s, two CPUs
each beside the dkt_ctx run), dkt_ctx on commit a489b9a
(3,742 s on eight CPUs), dkt_l2_huge on commit 1e11668 (1,235 s on two
CPUs), dkt_l2_front (see below) and dkt_sdn on commit e5b8b8c. The dkt_sdn
run was held before global routing while dkt_ctx routed, its script stopped
then, and the flow was started again from the saved clock tree result. That
second part took 2,209 s on eight CPUs beside CI.

``syn/config.mk`` aims hold repair 2 ps above zero, and 10 ps for dkt_walk,
dkt_l2_collect, dkt_ctx, dkt_sdn and dkt_l2_front, because routed wires at the fast corner
come out a few ps short of the estimate. dkt_l2_collect missed hold at the
fast corner by 0.2 ps on one endpoint with no margin, and dkt_ctx by 3.3 ps
on two endpoints with 2 ps (60,263 cells, setup +42.0 and +444.2 ps, 6,004 s).
Both pass with 10 ps. dkt_sdn misses hold at the fast corner by 1.4 ps on one
endpoint with 2 ps (commit 6606c0e, the same RTL, 34,376 cells). With 10 ps
and then 5 ps its clock tree synthesis stopped after 6,168 hold buffers at the
resizer's default limit of 20% of the instances, in 504 s each, so
``syn/cts_buffers.tcl`` raises that limit to 40% for dkt_sdn, which then
passes with 10 ps (7,750 hold buffers in clock tree synthesis). A margin of 20 ps stopped dkt_sdn_relookup, and 10 ps
stopped dkt_l2_probe, at the same limit. dkt_l2_front passed with no margin on
the RTL before the kill copies of dkt_ctx (+0.6 ps at the fast corner) and
misses on one endpoint on the README's RTL, by 1.5 ps with 2 ps (1,924 s on
two CPUs) and by 0.1 ps with 5 ps (7,843 cells, setup +235.6 and +592.6 ps,
hold +14.1 ps at the slow corner, 671 s on three CPUs, commit c1e05cf). With
10 ps and the hold-buffer share of dkt_sdn it passes (512 s on six CPUs).

Detailed routing is the step that needs the memory. dkt_ctx took 18.7 GB in
it on eight threads, dkt_sdn about 9 GB, and dkt_gtlb and dkt_l2_bank about
8.5 GB each, so the large units run one at a time. Earlier runs of dkt_sdn
and dkt_ctx were killed when the machine ran out of memory beside other
layouts and a synthesis.

CI times
--------

``bash .ci/run`` was timed on clean clones with an empty HOME. The eight-CPU
run had the machine to itself and ran on the commit that added the two-CPU
figures to the README. The two-CPU run (``taskset -c 0,1``, JOBS=2, those CPUs
to itself) ran on an earlier commit, before M16 moved to its eqy proof and
M19 was enabled on ``dv/unit/walk count``.

On eight CPUs the longest builds of make test were ``dv/tree`` (389 s, 115 s
of it in Verilator) and ``dv/tb`` (273 s, 117 s in Verilator), and the longest
run was fence_random seed 3 (324 s against its limit of 600 s). The mutant
runs are led by the nine rows on ``dv/tb``, each of which builds the whole
testbench at ``-O0``.

The run on commit de353ed, with ``JOBS=5``, shared its eight CPUs with a
layout (dkt_gtlb), helper builds and one sweep run, at a load average of about
9, and took 2,668 s: make test 1,778 s (265 passed, ten known), make mutants
890 s, make lint 215 s, make elab 90 s and make formal 59 s beside make test,
and make coverage 2 s. Its longest runs were bank_storm seed 2 (348 s) and
fence_random seed 3 (334 s), and its longest build ``dv/tree`` (493 s).

The run on commit a167a59 shared its eight CPUs with two layouts (dkt_sdn
and the small units), a full-size synthesis and two sweep runs, at a load
average of about 20, and took 2,619 s: make test 1,533 s (261 passed, six
known), make mutants 1,079 s, make lint 474 s, make elab 973 s and make
formal 93 s beside make test, and make coverage 4 s. Its longest runs were
bank_storm seed 2 (400 s) and fence_random seed 3 (398 s), against the limit
of 600 s, and its longest build ``dv/tree`` (507 s). The times of this run
say how CI behaves on a loaded machine, not on one to itself.

An earlier run, on commit 1e11668, shared its eight CPUs with the layouts of
dkt_sdn and dkt_l2_front and took 1,975 s: make test 1,036 s, make mutants
940 s with the six rows placed by hand, make lint 123 s, make elab 76 s and
make formal 103 s beside make test, and make coverage 2 s. fence_random seed 3
ran 388 s against its limit of 600 s.
