# Dickite-TLB

Dickite-TLB is a nested-paging translation subsystem for a cluster of eight
RISC-V cores with the hypervisor extension. It translates guest-virtual
addresses to host-physical addresses under Sv39 and Sv48 over Sv39x4 and
Sv48x4 (and bare at either stage), with Svnapot and Svpbmt, and kills a whole
VM's or address space's translations with epoch-tagged lazy shootdown. One
instance serves one eight-core cluster, and the instances of a die are joined
by a shootdown tree. The ports, encodings and ordering rules are specified in
`doc/interface.rst`, and the design is described in `doc/architecture.rst`.

```
                         core 0 .. core 7
                              |    ^
                              v    |
  +-----------------------------------------+   resolve   +----------------------+
  | dkt_l1   8 slices, 64 entries each,     |<----------->| dkt_ctx              |
  |          8 miss slots each              |             | VMID table 64,       |
  +----+-----------^----------^---------^---+             | context table 128,   |
       | lookups   | hits     | walk    | fences,         | 8-bit epochs         |
       v           |          | results | drains          +---^-------------^----+
  +----------------+-------+  |         v                     | commands    | sweeps
  | dkt_l2   4 banks of    |  |    +----------------------+   |             |
  | 128 sets x 8 ways,     |  |    | dkt_sdn              +---+       +-----+-----+
  | 1G array of 32         |  |    | fence grant, tree    |           | dkt_scrub |
  +----+-------------------+  |    +---^--------------^---+           +-----------+
       | misses, 4 lanes      |        | restart hold | one up link,
       v                      |    +---+----------+   | two down links
  +------------------------+  |    | dkt_sdn_     |   v
  | dkt_wsched  merge,     +--+    | relookup     |  shootdown tree
  | oldest-first start     |       +--------------+
  +----+-----------^-------+
       | starts    | results
       v           |
  +----------------+-------+       +-------------------------+
  | dkt_walk  16 walkers,  |<----->| dkt_vswc  64 entries    |
  | step pipeline with     |       | dkt_gtlb  512 entries,  |
  | dkt_pte, fill commit   |       | 4-way, G walk cache 32  |
  +----+-------------------+       +-------------------------+
       | AXI4 read, 64-bit, 16 ids
       v
     memory
```

The drawing leaves out four groups of lines. dkt_ctx sends the kill and
the address probes of every fence to the slices, the L2, the walkers and the
walk caches. dkt_walk commits its fills to the L2 and the walk caches.
dkt_scrub offers the sets of the L2 banks and the G-TLB to their arbiters.
dkt_sdn_relookup is instantiated by dkt_top beside dkt_sdn and watches the
L2 requests of the slices and the walk results.

## Features

- One clock at 2.6 ns (about 385 MHz) at the ASAP7 slow corner, and one
  active-low asynchronous reset.
- Eight core ports with valid/ready request and response structs, one
  lookup per cycle each, a two-cycle L1 hit and eight lookups per cycle at
  L1 hit.
- Eight L1 slices of 64 entries, fully associative, with 4K, 64K (Svnapot),
  2M and 1G pages, two current contexts per slice selected by V, and eight
  miss slots per slice.
- A 4,096-entry L2 of combined guest-virtual to host-physical translations,
  in four banks of 1,024 entries (128 sets of 8 ways) on single-port SRAM
  macros, with a placement that puts the 4K, 64K and 2M probes of one
  lookup in three different banks, and a 32-entry 1G array. An L1 miss that
  hits in the L2 is answered within 8 cycles.
- 16 nested walkers sharing one step pipeline, under Sv39 and Sv48 over
  Sv39x4 and Sv48x4 and bare at either stage, selected at run time, with
  Svpbmt. A cold Sv48-over-Sv48x4 4K walk reads memory 24 times, and once
  with the walk caches warm.
- A 64-entry VS walk cache, a 512-entry 4-way G-stage TLB on SRAM macros and
  a 32-entry G walk cache.
- Page faults, guest-page faults with the GPA for htval, and access faults
  from AXI SLVERR and DECERR, reported in walk order. A walk that ends on
  a malformed PTE or an AXI error fills nothing, and so does a walk whose
  VS leaf fails the VS permission check of every request it serves, which
  ends at that leaf.
- A 64-entry VMID table and a 128-entry context table with 8-bit epochs.
  Every entry carries its context index and epoch, so a fence that advances
  an epoch kills its entries in every array at once. Used bits and floors
  keep an epoch from advancing onto a value that an array still holds, and
  a background scrubber with a bounded urgent mode moves the floors.
- sfence.vma, hfence.vvma and hfence.gvma in every operand form. A context
  fence takes effect for lookups handshaken two cycles after it, a walk whose
  epoch moved or that a fence poisoned fills nothing, and a fence is
  answered only once every response formed before it has been accepted.
- Broadcast fences over a shootdown tree of up to eight instances: one
  up-link and two down-links of 96-bit flits with two credit classes of
  four credits, root ordering and in-order acks. In a tree of four
  instances with every walker busy and no link delay, a broadcast fence is
  answered within 64 cycles. New fences are held while a walk has been
  restarted twice by fences, or a translation has been looked up again
  twice because fences made its result stale.
- Oldest-first walker allocation, free-entry allocation, duplicate-miss
  merge and shootdown-ack reduction built from the log-depth trees of
  `rtl/lib`.
- AXI4 64-bit read master with 16 IDs, one per walker.
- C header `include/dkt_regs.h` with the encodings seen at the ports.

What is not yet done or not yet measured is listed under known issues below.

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/dkt_top.f` is the whole block) |
| `dv/unit/` | unit testbenches (library, context tables, walk scheduler, walker, walk caches and L2 bank, 1G array at the reduced sizes, fence unit and tree links, register header) |
| `dv/tb/` | single-instance top-level testbench |
| `dv/tree/` | four-instance top-level testbench (a shootdown tree two hops deep) |
| `dv/gate/` | file list, flop models and the Icarus benches (flop comparison, reset check) for the netlist at the reduced sizes |
| `dv/formal/` | SymbiYosys proofs and their Verilator assertion runs |
| `dv/model/` | C reference model, reached over DPI |
| `dv/rumur/` | Murphi models of the fence protocol |
| `dv/mutants/` | mutant table and the eqy proofs of the equivalent rows |
| `dv/coverage/` | runs that `make coverage` counts, exclusions with their reasons, and the test plan's cover points |
| `doc/` | interface, architecture, design review, verification plan, fence models, results, build and test flow |
| `syn/` | flow configuration, SDC, timing script and RAM macro models for the ASAP7 flow |
| `include/` | C header with the port encodings |
| `scripts/` | the scripts behind the make targets |
| `.ci/run` | the CI entry point |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys
with Yices and ABC, eqy for the mutant rows proved equivalent, rumur for the models,
OpenROAD-flow-scripts for synthesis and layout, and Icarus Verilog 13 for
the flop comparison and the reset check of the netlist.

Every landing passes `bash .ci/run`, which runs `make lint`, `make elab`,
`make test`, `make formal`, `make mutants` and `make coverage` on a clean
clone. It installs make, g++, ccache, python3 and perl from apt where they
are missing. Verilator (5.052 or later), slang, Yosys with read_slang,
SymbiYosys with Yices and ABC, and eqy must be on PATH, and a missing one
stops the run before the first target with a line that names it.
`make model`, `make synth`, `make pnr`
and `make gate` run only for a release. `doc/flow.rst` describes how the
builds share their jobs and how coverage and mutants reuse the runs of make
test.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on every file list |
| `make elab` | Yosys elaboration of the whole block, no latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench and both top-level testbenches (`UNIT=dv/unit/<unit>`, `UNIT=dv/tb` or `UNIT=dv/tree` and `TEST=<name or glob>` to select) |
| `make formal` | SymbiYosys proofs of the common library, the walk scheduler, the walk request issue, the epoch registers, the shootdown link and the ack tracker, and the same properties as assertions in Verilator |
| `make mutants` | the enabled rows of the mutant table `dv/mutants/table.tsv` |
| `make coverage` | line, branch and cover-point coverage of `rtl/` on the runs listed in `dv/coverage/runs` (unit testbenches, every `dv/tree` run and a `dv/tb` subset), at least 90% of lines and branches |
| `make model` | the rumur models of the fence and tree protocols (outside CI) |
| `make synth` | ASAP7 synthesis of `dkt_top` and slow-corner timing of the netlist (outside CI) |
| `make pnr` | ASAP7 layout at the reduced sizes of the 14 units and submodules listed in `scripts/pnr`, `PNR_STREAMS` (3) at once, timed at both corners (outside CI, `PNR_UNITS` to select) |
| `make gate` | the flop models of `dv/gate` against the PDK's in Icarus, the `dv/tb` smoke at the reduced sizes on the RTL and on the synthesized netlist, and the reset check from X in Icarus (outside CI) |
| `make format`, `make format-check` | Verible formatting of every SystemVerilog file, in place or as a check (outside CI) |

Every target writes below `BUILD_DIR` (default `build`) and runs at most
`JOBS` jobs (default the number of CPUs). `TEST_TIMEOUT` (1,200 s) and
`BUILD_TIMEOUT` (3,600 s) bound each test run and each build, and
`make help` lists the targets and their variables.

`make gate` and `make pnr` run at the reduced sizes that the define
`DKT_SMALL` selects (four cores, two walkers and smaller arrays, listed in
`doc/results.rst`). The reduced block is still about 317,000 cells, so `make pnr`
lays it out unit by unit from one `syn/config.mk` and one
`syn/constraint.sdc`.

### Release checks

The four release checks need the tools below. Each fails on a missing tool,
report or report section.

| Check | What it needs |
|---|---|
| `make model` | rumur (installed from apt when the script runs as root) and gcc. Each model is stopped after five minutes, and every one finished within three (`doc/fence_models.rst`). |
| `make synth` | `FLOW_HOME` set to the flow directory of OpenROAD-flow-scripts. The last full-size run took 105 minutes on three CPUs of a loaded machine, and an earlier one peaked at 4.7 GB (`doc/results.rst`). |
| `make pnr` | `FLOW_HOME`. The block is laid out unit by unit, because about 40,000 cells is what routes on a machine of 24 GB, with `PNR_STREAMS` units (3 by default) at once. `scripts/pnr_report` prints each unit's figures and fails on a missing report or an unparsed line. Each unit's time and the run's are printed, and a whole run has not yet been made. |
| `make gate` | `FLOW_HOME` for the synthesis of the reduced sizes and the ASAP7 cell models, Icarus Verilog 13 for the flop comparison and the reset check from X, and `/usr/bin/time` (Debian package time). Each smoke run is stopped after an hour, and the time and memory of each step are given in `doc/results.rst`. |

### Times

Wall times of `bash .ci/run` on clean clones with an empty HOME. On commit
87ec70f, whose scripts, tests and CI entry are those of this README's commit,
`bash .ci/run` passed in 5,046 s with the default `JOBS` (8) on eight CPUs
that it shared with other builds and simulation runs (load average 11 to
18): make test 3,884 s with 324 passing runs and 6 known runs (floor_park and
floor_note_park), make mutants 1,164 s (37 killed, 1 proved, 2 waived), make
coverage 15 s, and make lint 197 s, make elab 178 s and make formal 136 s
beside make test. Its longest build was `dv/tree` (1,577 s) and its longest
run fence_random seed 3 (1,101 s of its 1,200 s limit; 547 s alone on a
lightly loaded machine). The table below comes from older commits with fewer
tests and the machine to itself, and the conditions of each run are given in
`doc/results.rst`. The two-CPU time was not measured again, and the
requirements' aim of about half an hour on eight CPUs is not met (see Known
issues).

| Target | Eight CPUs | Two CPUs |
|---|---|---|
| `make test` | 762 s | 2,259 s |
| `make lint`, `make elab`, `make formal` (beside make test) | 88 s, 82 s, 69 s | 113 s, 95 s, 230 s |
| `make mutants` | 776 s | 1,695 s |
| `make coverage` (beside make mutants) | 2 s | 5 s |
| `bash .ci/run` | 1,539 s (26 min) | 3,954 s (66 min) |

## Measured results

### Single instance

Measured by the single-instance top-level testbench, `make test UNIT=dv/tb`,
at zero contention unless the row says otherwise. Each test prints its
figures on `MEASURE` lines.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Lookups per cycle at L1 hit, eight cores | 8 | 8.00 | `l1_hit_rate` |
| Lookups per cycle at L1 hit, V alternating on every core | 8 | 8.00 | `l1_hit_rate` |
| L1 miss, L2 hit, request to response (4K, 64K, 2M, 1G) | at most 8 cycles | 7, 7, 7, 7 | `l2_hit_latency` |
| Reads of a cold Sv48-over-Sv48x4 4K walk | 24 | 24 | `walk_reads` |
| Reads of a walk with the VS walk cache and G-TLB warm | 1 | 1 | `walk_reads` |
| Reads of cold walks of eight other modes and leaf sizes | the model's count | equal in every case | `walk_reads` |
| Reads of cold walks that fault, at every entry and with two faults in one walk, VS permission faults included | the model's count | equal in every case | `walk_fault_reads`, `walk_fault_order` |
| Context fence take-effect, every form, from its handshake | at most 2 cycles | 2 | `fence_take_effect` |
| Eight cores fencing in one cycle, each from its own handshake | at most 2 cycles | 2 | `fence_all_cores` |
| Eight cores fencing in one cycle with x0 forms (hfence.gvma, hfence.vvma, sfence.vma with V set and clear, broadcast), each from its own handshake | at most 2 cycles | 2 | `fence_x0_all_cores` |
| 512 hfence.gvma gpa on one VMID with fills between, and another VMID's fences meanwhile | at most 2 cycles | 2 and 2 | `fence_burst` |
| Worst lookup latency under an address fence every cycle on the same banks | within the response bound (2,064,344 cycles at M = 88 before its growth for fences, and the test checks 9,472) | 274 (1.48 lookups per cycle) | `fence_stream` |
| Epoch wraps under lookup traffic on every core, with every response and fence in its bound | no hang | 4 VS wraps (and 1 G wrap on seed 2) in about 1,030 fences | `epoch_wrap` |
| Local fence, handshake to response valid, block idle (x0 forms, hfence.gvma with an address, VA forms, broadcast forms) | within the response bound | 7, 9, 10, 8 to 11 cycles | `fence_stall` |
| Fences answered while cores hold responses back, up to the response bound that the testbench checks in `fence_stall` and past it in `fence_stall_random`, every fence form | no answer while a covered response waits, no loss, no hang | none answered early. In `fence_stall` each was answered 4 cycles (5 for broadcast forms) after the last held response was accepted. `fence_stall_random` answered 812 and 824 fences on seeds 1 and 2, a fence waited for a covered held response 22 and 19 times, and a fence took up to 10,376 and 10,691 cycles from handshake to acceptance | `fence_stall` (seed 1), `fence_stall_random` (seeds 1, 2, 1100, 1104, 20038, 20081, 20109), figures on commit bdf2cc1 |
| Context switches of core 0 through 162 contexts over 72 VMIDs while cores 1 to 7 fence every cycle, response latency of core 0 | within the response bound (2,101,540 cycles at M = 90 before its growth for fences, and the test checks 9,664) | 301 to 305 (291 to 296 without fences), 0.99 fences per cycle | `context_evict_stream` (seeds 1 to 4) |
| Restart hold with one covering fence over a load whose forced walk for a G-stage fault runs, 60 cases a seed | never raised, other fences taken under the normal admission | never raised (all 60 cases reached that state), unrelated fences taken at once | `hold_one_fence` (seeds 1, 2) |
| Forced lookups of one translation without fences, while stores of its page from two other cores end their walks at the VS leaf and are sent again on their page faults, 256 loads a seed (128 after an L2 hit that needs a G-stage replay) | at most one | at most one (64 to 128 loads a seed made one) | `walk_again_repeat`, `walk_again_replay` (seeds 1, 2) |
| Forced lookups of one miss slot for a translation that no fence or reset met, in every `dv/tb` test | at most one | at most one in each of the 135 runs that print the count (2,023,244 translations checked, 2,022 with a forced lookup), the six known floor_park and floor_note_park runs stop on their known error before it | `make test UNIT=dv/tb` on commit 87ec70f |
| Restart hold under covering fences one after another on one outstanding miss | raised, and low again once the miss is answered | raised once in each of 6 cases, low 1 cycle after the answer | `hold_fences` (seeds 1, 2) |
| Random requests, 5% malformed PTEs, 1% AXI error responses | no mismatch, no hang | 200,000 requests, 73.7% translated, 1.05% of 83,930 read responses and 0.3% of PTE addresses with an error, no mismatch | `random` (seed 1) |
| Random requests, 5% malformed PTEs, 1% of PTE addresses answering with an AXI error | no mismatch, no hang | 200,000 requests, 73.5% translated, 1.2% of PTE addresses and 4.8% of 72,855 read responses with an error, no mismatch | `random` (seed 2) |

### Tree of four instances

Measured by the four-instance testbench, `make test UNIT=dv/tree`, on a tree
of four instances two hops deep (root, two children, one grandchild).

| Figure | Target | Measured | Test |
|---|---|---|---|
| Broadcast fence, origin handshake to its response, all 16 walkers of every instance busy, every form from every instance | at most 64 cycles | 18 to 25 | `bcast_walkers_busy` |
| Broadcast fence take-effect in its own instance, at a leaf, the middle node and the root | at most 2 cycles | 2, 2, 2 | `bcast_local_effect` |
| Context fence take-effect in the tree | at most 2 cycles | 2 | `bcast_local_effect` |
| Random translations on every instance with broadcast and local fences of every form from every instance, 12,000 requests and 240 fences on seeds 1 and 3, 6,000 and 120 on seed 2 | no mismatch, every request within the response bound | no mismatch, no request past the testbench's tighter bound of 4 x 24 x (M + 8) + 256 cycles before its growth for covering fences | `bcast_random` (seeds 1, 2, 3) |
| Cold miss under a covering fence every 30 cycles from another core (local and broadcast forms, and broadcast address fences from two instances), acceptance to response | within the response bound (2,733,872 cycles at M = 124 before its growth for fences, and the test checks 19,264 to 31,936 with its growth for covering fences) | 671 to 1,327 | `restart_limit` |
| Restart hold of a leaf with one covering fence over a load whose forced walk for a G-stage fault runs, 61 cases a seed, fences of another VM at the root meanwhile | never raised, root fences taken under the normal admission | never raised (34 and 30 cases reached that state), root fences taken at once | `hold_forced_walk` (seeds 1, 2) |
| Applies held by the root without their dones while broadcasts flood the tree and credits for flits up link 1 return after 64 cycles, and every fence answered afterwards | stops at 32, nothing lost, no hang | 32 for 292 and 433 cycles, every fence answered (1,970 to 2,342 cycles after the flood) | `bcast_apply_room` (seeds 1, 2) |
| Broadcast fences of every form while the cores of one instance, or the originating cores, hold their responses back for up to 11,240 cycles, latest answer of a fence open when the stall ends | within the response bound after the stall (2,213,128 cycles at M = 96 before its growth for fences, and the test checks 10,240) | 488 and 486 cycles | `bcast_stall` (seeds 1, 2, commit bdf2cc1) |

### Coverage

Measured by `make coverage` in `bash .ci/run` on commit 87ec70f, whose RTL is
that of this release, over 197 runs (the unit testbenches, every `dv/tree`
run and a `dv/tb` subset, merged). The figures by unit are in
`doc/verification.rst`, which also shows why the four missed branch points
cannot be reached.

| Figure | Target | Measured |
|---|---|---|
| Line coverage of `rtl/` | at least 90% | 100.0% (1,329 of 1,329) |
| Branch coverage of `rtl/` | at least 90% | 99.5% (820 of 824) |
| Cover properties and test plan cover points | every one hit | every one hit |

### Synthesis

Measured by `make synth` at full size, 2.6 ns and the slow corner, before
placement, printed by `scripts/synth_report`, on commit 989a334, whose RTL
is that of this README's commit (about 80 minutes on two CPUs shared with
layouts and testbench runs). The figures by unit are in
`doc/results.rst`.

| Figure | Measured |
|---|---|
| Cells of dkt_top, macros included | 1,777,289 |
| Area of dkt_top, macros included | 244,229.6 um2 |
| RAM macros (fakeram7_128x64) | 72 (64 in the L2 banks, 8 in the G-TLB) |
| Worst setup slack | +334.8 ps (no failing endpoint), at a miss slot response register of dkt_l1 |
| Worst setup slack of a port path | +371.7 ps, from `strap_i` to `core_req_ready_o` |

### Fence models

Measured by `make model` on commit 341c991, whose models are those of this
README's commit, in 451 s on eight CPUs shared with a layout and testbench
runs. It passed again on commit 7e48fd2, whose figures were not recorded,
and on commit b0305a6 with the same state counts in about three minutes
(the longest search 47 seconds) on a machine shared with testbench runs.

| Figure | Measured |
|---|---|
| Models | four, no error |
| States of the largest model | 1,885,342 (`dkt_fence_msgs`) |
| Longest model search | 162 seconds (`dkt_sdn_tree`, 1,015,130 states) |

### Gate-level check

Measured by `make gate` at the reduced sizes, run whole on commit 989a334,
whose RTL and flow files are those of the release (see Release), in about
70 minutes with `JOBS=3` on a machine shared with a CI run and testbench
sweeps. The time and memory of each step are given in
`doc/results.rst`. The netlist smoke leaves out the checks that read signals
inside the block (`doc/verification.rst`).

| Figure | Measured |
|---|---|
| Cells of the reduced dkt_top, macros included | 320,477 |
| Area of the reduced dkt_top, macros included | 54,081.0 um2 |
| RAM macros (fakeram7_128x64) | 40 (32 in the L2 banks, 8 in the G-TLB) |
| Flops of the netlist | 24,592 DFFHQx4 and 11,961 DFFASRHQNx1, each with a model in `dv/gate/seq_cells.sv` |
| Flop models against the PDK's models (Icarus) | 9 models, 100,000 cycles each, no difference |
| `dv/tb` smoke on the RTL at the reduced sizes | passes (12 responses, 1,001 cycles, 98 memory reads) |
| `dv/tb` smoke on the synthesized netlist | passes (12 responses, 1,001 cycles, 98 memory reads) |
| Control outputs unknown after reset from X (Icarus) | none in 64 cycles |

### Layout

Measured by `make pnr` at the reduced sizes, unit by unit, printed by
`scripts/pnr_report`, with slack at the slow (WC) and fast (BC) corner on
extracted parasitics. Every unit listed has every net routed and no router
DRC violation. Cells are standard cells without the physical-only cells. The
hold margin is `HOLD_SLACK_MARGIN` of `syn/config.mk` for the run.

The two units whose netlist changed in this release, dkt_wsched and
dkt_l2_collect (whose miss port gained the force_walk bit), were laid out
again, dkt_wsched on commit 989a334 (1,622 s, two CPUs) and dkt_l2_collect
on commit f56fcd2 (8,233 s, one CPU), beside a full-size synthesis and
testbench runs. dkt_l1_slice, whose RTL gained only an assertion, was laid
out again on commit f56fcd2 too (8,305 s, one CPU) and gave the figures of
its run on commit 3c15285. dkt_l2_front and dkt_sdn_relookup were laid out
on commit 3c15285, dkt_walk and dkt_vswc on commit d83db02 and the other
seven on commit 341c991 (the longest took 7,510 s, dkt_walk). An
elaboration of every unit with Yosys on the commit of its layout and on
commit 989a334, whose RTL is that of the release, gives the same netlist, so
every layout below is of the release RTL (`doc/results.rst` gives the method, which is not a make
target, and the history of each run).

| Unit | Run on | Cells | Setup WC, BC | Hold WC, BC | Hold margin | Result |
|---|---|---|---|---|---|---|
| dkt_sdn_relookup | 3c15285 | 265 | +877.7, +935.8 ps | +16.7, +1.6 ps | 2 ps | pass |
| dkt_scrub | 341c991 | 412 | +1,362.4, +1,578.3 ps | +22.4, +3.1 ps | 2 ps | pass |
| dkt_l2_probe | 341c991 | 4,611 | +1,075.3, +1,433.6 ps | +8.7, +1.6 ps | 2 ps | pass |
| dkt_wsched | 989a334 | 5,011 | +335.8, +674.5 ps | +16.9, +6.9 ps | 10 ps | pass |
| dkt_vswc | d83db02 | 7,215 | +478.4, +1,133.4 ps | +10.5, +1.7 ps | 2 ps | pass |
| dkt_l2_front | 3c15285 | 7,887 | +245.3, +610.4 ps | +26.6, +9.0 ps | 10 ps | pass |
| dkt_l2_huge | 341c991 | 8,226 | +918.5, +1,375.5 ps | +19.2, +1.2 ps | 2 ps | pass |
| dkt_ctx | 341c991 | 64,503 | +40.7, +448.7 ps | +66.5, +5.7 ps | 10 ps | pass |
| dkt_sdn | 341c991 | 37,317 | +195.0, +590.4 ps | +70.6, +7.0 ps | 10 ps | pass |
| dkt_l2_collect | f56fcd2 | 13,879 | +78.8, +482.7 ps | +29.7, +3.6 ps | 10 ps | pass |
| dkt_l1_slice | f56fcd2 | 22,630 | +301.4, +804.9 ps | +41.0, +8.1 ps | 10 ps | pass |
| dkt_l2_bank (8 macros) | 341c991 | 25,521 | +244.9, +674.9 ps | +55.7, +1.7 ps | 2 ps | pass |
| dkt_gtlb (8 macros) | 341c991 | 26,192 | +95.3, +572.0 ps | +51.7, +1.4 ps | 2 ps | pass |
| dkt_walk | d83db02 | 29,865 | +813.4, +908.4 ps | +61.4, +3.8 ps | 10 ps | pass |

dkt_ctx missed hold at the fast corner by 3.3 ps on two endpoints with a
margin of 2 ps, and passes with 10 ps. dkt_sdn missed by 1.4 ps on one
endpoint with 2 ps, and with 10 ps and with 5 ps its clock tree synthesis
stopped at the resizer's default limit of hold buffers. It passes with 10 ps
and twice that share of buffers (`syn/cts_buffers.tcl`). dkt_l2_front passed
on older RTL with no margin, then missed hold at the fast corner on one
endpoint, by 1.5 ps with 2 ps and by 0.1 ps with 5 ps, and passes with 10 ps
and the larger share of buffers. dkt_l1_slice and dkt_wsched missed hold at
the fast corner by 0.8 ps and 0.4 ps with 2 ps, and pass with 10 ps.

## Known issues

A test listed in `dv/known_issues.txt` still runs in every `make test` and
fails on any error that its pattern does not match.

| Issue | Reason |
|---|---|
| Address fences in the same region | An address fence sends an outstanding translation of its context back for a new lookup when the two addresses share a 1 GiB region under Sv39, or a 512 GiB region under Sv48 or a bare VS stage, whatever their pages. Such relookups count toward the restart hold, so a stream of address fences on other pages of that region can still hold the fences of every core while translations there are outstanding. An address fence on a context that holds split L2 entries advances its epoch and sends back every outstanding translation of the context, and an hfence.gvma with an address does the same for its VMID. Fences on other regions send nothing back (`fence_region`). |
| Timing before placement | `make synth` times the netlist before placement, with no wire load and with high-fanout nets unbuffered, so a path can come out slower or faster than after placement. The layout of `make pnr` covers the reduced sizes only, unit by unit. |
| Layout of the whole block | The reduced block is laid out unit by unit, so the paths between units are timed only against the port delays of the SDC. The gate-level checks of `make gate` run on the synthesized netlist of the whole reduced block, not on a routed one. |
| Flop models of the netlist smoke | Verilator 5.052 turns the sequential UDP tables of the PDK's flop models into blocking assignments, so a flop can take the value that its driving flop takes on the same edge. The Verilator build of the netlist therefore takes its flops from `dv/gate/seq_cells.sv`, which update with nonblocking assignments. Every `make gate` first compares these models with the PDK's in Icarus and fails on a flop of the netlist that has no model. The PDK's flop models run only in the Icarus reset check. A routed netlist has not been simulated. |
| `dv/tb` at the reduced sizes | Only `smoke` is part of `make gate`. Of the other tests run once at the reduced sizes, `modes`, `merge`, `corners`, `reset`, `random` (5,000 requests) and `fence_random` pass (seed 1 each). `same_page` sends up to seven back-to-back misses to one page and expects one L2 lookup, which needs more miss slots than the two of the reduced slice. `reset_walks` expects more reads in flight than two walkers make. `bank_storm` answers 8 requests later than the response bound that the testbench checks, with two walkers in place of 16. `perm_mix` fails in the same way on seeds 1, 2, 30 to 33, 35 to 37 and 39 (2 to 12 requests a seed answered up to 7,806 cycles after acceptance, against the testbench's bound of 6,208 cycles with two walkers), and passes on seeds 34 and 38. Every request is answered and matches the model, and commit 72c0e6e, before the relookup change, fails the same seeds with the same errors. All four pass at full size. |
| Mutants | Every one of the 40 rows is enabled. Each row is a deliberate one-line fault, applied to a copy of the repository. Thirty rows were drawn at random. M32 to M41 were placed by hand on lines that changed after the draw (the eviction withhold in dkt_ctx_resolve and dkt_sdn, the alive flop of dkt_ctx_resolve, the relookup hold, the free-entry count of the walk scheduler, the PTE valid of the walker step, the relookup count, the walker match and peer rule of forced misses in the walk scheduler, and the force bit of the L2 collector), and each is killed by a unit test (`doc/verification.rst`). In the `bash .ci/run` of commit f729345, with 37 rows, `make mutants` killed 34 rows, proved M16 equivalent and waived two. M39 to M41 were killed by `scripts/run_mutants` on commit 989a334. Two rows are waived as equivalent, each proved by eqy at reduced sizes on the RTL of this commit (`dv/mutants/M17.result` with 2 miss slots per slice, `dv/mutants/M19.result` with 2 walkers, both written by `dv/mutants/prove_equivalent`). M16 is proved equivalent by its eqy run in every `make mutants`, with 2 cores, 4 VMID and 8 context entries. None of the three proofs covers the full sizes. M27 (a fill fenced while it waits in the L2 fill register is written anyway) runs on `meet_address_answer`, which returns a translation that an sfence.vma with an address had replaced. `fence_fill_wait` seed 2 also kills it, where the array check reports the L2 bank write of a fill whose page an hfence.vvma had probed while the fill waited. M30 left the table because it does not build (a combinational loop that `make elab` rejects), and M31 was drawn in its place. |
| Time of `bash .ci/run` | The requirements aim at about half an hour on eight CPUs. The run on commit 87ec70f took 5,046 s on eight CPUs shared with other runs (see Times), and make test alone 3,884 s. make test is bound by the sum of its runs rather than by one chain of builds: 23,683 s of runs in all on that shared machine, of which the 38 `bcast_stall` runs of `dv/tree` took 7,206 s, after builds of `dv/tree` and `dv/tb` that took 1,577 s and 707 s there. Compiling the models at `-O2` or `-O3` in place of `-O1` gave no gain that stood out from the spread of repeated runs. The two-CPU time was not measured. |
| Reset of one instance of a tree | Every instance of a tree must share one reset. Resetting one instance alone is not supported. |
| Hold of fences after walk restarts | While a walk anywhere in the tree has been restarted twice by fences, or a translation has been looked up again twice, every new fence is held at every core port, not only the fences that cover that request. A core that holds back the response of such a translation keeps the hold raised until it accepts it. In `bcast_stall` on commit bdf2cc1, a leaf whose cores held their responses for 11,240 cycles while broadcasting raised the hold 1,675 and 1,822 cycles into the stall (seeds 1 and 2), and the local fences of the other three instances waited at their ports until the stall ended, up to 9,560 and 9,422 cycles. |
| Fence parked on an epoch floor at the top level | `floor_park` (seeds 1 to 3) steps one context's epoch about 3,930 times in 4,000 fences, one step every 28 cycles with walks that read no memory, while address fences keep one L2 bank probing in 92% of cycles. It fails because no fence is parked. Each step needs a fill from a walk that starts after the fence, and the urgent scrubber moves the floor within 1,541 cycles, so a park needs a step every 12 cycles or less (24 after an idle sweep). `floor_note_park` (seeds 1 to 3) fences on each fill note of the current epoch instead, steps once in about 28 cycles (26 without its checks of the skipped advance) and fails the same way, because two urgent sweeps of 936 to 1,476 cycles each leave too little time for the last 127 steps. A park is shown only by the dkt_ctx unit test `floor_block`. The model binds a parked fence from its retry where the retry can be told apart, otherwise from its answer, and no top-level test changes a table under a parked fence. |
| Address fence with an ASID in the L2 | An sfence.vma or hfence.vvma with an address and an ASID removes its page from the L2 banks, the 1G array and the VS walk cache for every ASID of its VMID, not only the one that it names, and an sfence.vma with V clear removes it for every host ASID. Global entries and other VMIDs are kept. The L2 probe matches an entry on the fence's VMID mask or its context mask (`probe_clears` in `rtl/l2/dkt_l2_pkg.sv`, line 266), and the fence unit fills the VMID mask for both rs2 forms (`rtl/ctx/dkt_ctx_kill.sv`, line 32). The L1 slices read the VMID mask only for rs2 x0. The VS walk cache matches in the same way (`rtl/wc/dkt_vswc.sv`, lines 88, 137 and 179). No translation is wrong. In `asid_fence_scope` (seed 1, `make test UNIT=dv/tb`) a 4K page mapped under four ASIDs of one VMID (Sv48 over Sv48x4) and under four host ASIDs (Sv48) was fenced with one ASID and then looked up from each ASID through an L1 that held none of it. Every other ASID walked again, in 9 of 9 lookups over the three forms, with 4 reads each because the VS walk cache had lost the page's table path too, taking 84 cycles in the guest and 49 on the host against 7 for an L2 hit. The global page (0 of 12 lookups) and the same page in a second VMID (0 of 2) hit in the L2. In a copy of the RTL whose L2, 1G array and VS walk cache match only the named context for rs2 other than x0, as the L1 does, every other ASID hit in the L2 in 7 cycles. The RTL was not changed. |
| Scrubber never idles | dkt_scrub starts a sweep in the cycle after the last one ends (`rtl/scrub/dkt_scrub.sv`, lines 92 and 102), also when no epoch has moved since its snapshot, because it has no input that shows an advance. A sweep that is not urgent takes only RAM cycles that no lookup, fill or probe wants, so it adds no latency, but each set read reads every macro of its L2 bank (16) or of the G-TLB (8). With the block idle the scrubber reads a set in 128 of every 133 cycles of each array, and it took 90.9% of the L2 bank and G-TLB cycles in `smoke`, 89.1% in `l2_hit_latency` (whose hits still took 7 cycles), 95.0% in `fence_stall` (seed 1, mostly idle) and 25.7% in `random` (seed 1, 184,320 L2 and 46,080 G-TLB set reads in 179,584 cycles), with no urgent cycle in any of them (MEASURE lines of `make test UNIT=dv/tb`). With the block idle this is about 69 macro reads per cycle. Idling needs a signal from dkt_ctx that an epoch has advanced since the snapshot. |
| Walk commit serves one walker at a time | dkt_walk_commit writes the fill log of one walker at a time (`rtl/walk/dkt_walk_commit.sv`, line 102). A walk of n log records (at most 5) commits in 3 + 2n cycles, so the commit takes at most one L2 fill every three cycles and, while it writes records, up to three walk-cache fills every two cycles. A walker stays busy until its commit ends, but its response does not wait for the commit. In `random` (seed 1) the commit was busy in 6.9% of cycles (2,098 commits, MEASURE lines of `make test UNIT=dv/tb`), a walker waited for it in 0.6% of cycles, 0.69 cycles on average and 55 at most. In `bank_storm` (seed 1), which has no figure above, it was busy in 19.1% of cycles (20,665 commits) and a walker waited 1.98 cycles on average and 107 at most. No measured figure above is limited by it. In `l2_hit_latency` and `walk_reads` (seed 1) no walker waited for it. |
| Walk result not yet in the L2 after its response | A walk answers its requests before its fills are written. The walk commit offers a walk's L2 fill only after the walk-cache records of its fill log (`rtl/walk/dkt_walk_commit.sv`, line 158) and serves one walker at a time (line 102). A miss of the page before the fill is written finds no L2 entry, and because the walk scheduler attaches no miss to a walker whose result has been taken (`rtl/wsched/dkt_wsched.sv`, line 136), it starts a new walk, which reads only the leaf when earlier commits have warmed the walk caches. No fill is lost and no answer is wrong. In `walk_fill_kept` (seed 1, `make test UNIT=dv/tb`), a lookup from another core 0 or 2 cycles after the response of a lone walk walked again in 8 of 8 cases and none did from 4 cycles on. After a walk beside two merged walks of a neighbouring page it walked again in 16 of 20 cases at 0 to 16 cycles, in 5 of 12 at 20 to 28 cycles and in none from 32 cycles on. Most of these walks made one read and answered in 35 or 36 cycles, the slowest made two reads and took 43 cycles, and every lookup 200 cycles after the response hit in 7 cycles. Offering the L2 fill before the records, with the commit still taking 3 + 2n cycles, removed the lone-walk case and every repeated walk from 20 cycles on in a copy of the RTL. The RTL was not changed. |
| Seed sweeps of the fence tests | After the fix of the held-response watch, `fence_stall_random` and `bcast_stall` were to run on 1,000 new seeds each and `fence_random` and `bcast_random` on 200 each, outside `make test`. Three sweeps reached 357, 476 (and 24 run by hand), 133 and 152 seeds, and every seed passed or is in the test list and passes (`doc/verification.rst`, Seed sweeps of the held-response tests). A seed takes about 50 s of an idle CPU at the full sizes, so the remaining 1,258 seeds need about 21 CPU hours. |
| Review findings not applied | These findings of a reading of every line of `rtl/` were not applied: the L1 refill check against address probes (`rtl/l1/dkt_l1_slots.sv`, line 389) ignores whether the fill is global and drops more refills than it needs to, never fewer; dkt_scrub registers its urgency input once more after dkt_ctx, one cycle of delay; dkt_walk_commit reads one row past its fill log on a walk of five records, whose value is never used but is unknown in simulation; and names, widths, comments and assertion-only logic in several units. |
| Walk ended by the VS permission check fills nothing | A two-stage walk whose VS leaf fails the VS check of every request it serves ends at the leaf and commits nothing, walk caches included, where before it translated the final guest-physical address and filled the L2. A later request of another access type to that page therefore walks again from the root. With a store to a page whose VS leaf lacks W answered by a page fault, a load of the page from another core 17 or more cycles later made a full walk (20 reads under Sv48 over Sv48x4, about 150 cycles) instead of an L2 hit of 7 cycles (a directed run outside `make test`, on commit d83db02, whose walker and walk commit are those of this commit). Committing the walk-cache records of such a walk without its L2 fill would remove most of these reads. |
| First cycle after reset | Every request port keeps its ready low in the first cycle after reset ends, so a request offered then is taken one cycle later. |

## Release

Release 1.3 is the commit that adds this section, of 24 December 2026. A
forced miss, of a G-stage replay or of a walk again after a VS permission
end, now joins no walk that has begun, so its walker counts its VS
permission class and, without fences, a translation makes at most one forced
walk, whatever the other cores send. Its RTL is that of commit 989a334, and
its flow files are those of commit cf290b0. After 989a334 only the
testbenches, the test and mutant scripts and the documents changed. No ECO or metal
change was made, so none is kept. `bash .ci/run` passes on every landing,
and the known issues above hold no data corruption and no hang.

| Check | Passes when | Last result |
|---|---|---|
| `bash .ci/run` | every target passes on a clean clone with an empty HOME | passes at every landing (see Times for the run on f729345) |
| `make model` | every model finishes without error within five minutes | no error on commits 341c991, 7e48fd2 and b0305a6, whose models are those of this release |
| `make synth` | the full-size netlist has no negative setup slack at 2.6 ns and the slow corner | no negative slack on commit 989a334 |
| `make pnr` | every unit has every net routed, no router DRC violation, and no negative setup or hold slack at the WC and BC corners, all on the release RTL | all 14 units pass, three of them laid out again for this release on commits f56fcd2 and 989a334, each with the netlist of the release RTL (see Layout) |
| `make gate` | the flop models match the PDK's, the smoke passes on the RTL and on the netlist, and no control output is unknown after reset from X | passed on commit 989a334. The netlist smoke runs without the fence admission and restart hold checks and the monitors bound into units, which need signals inside the block. |
| Known issues | each is fixed, or is neither a data corruption nor a hang | none of the issues listed is a data corruption or a hang (see Known issues) |

`make synth` fails on negative setup slack, as `make pnr` does, and on a
missing or unparsed report.
