# Dickite-TLB

Dickite-TLB is a nested-paging translation subsystem for a cluster of eight
RISC-V cores with the hypervisor extension. It translates guest-virtual
addresses to host-physical addresses under Sv39 and Sv48 over Sv39x4 and
Sv48x4 (and bare at either stage), with Svnapot and Svpbmt, and kills a whole
VM's or address space's translations with epoch-tagged lazy shootdown. One
instance serves one eight-core cluster, and the instances of a die are joined
by a shootdown tree.

```
 core 0..7 ──► dkt_l1 (8 slices, 64 entries each) ──► dkt_l2 (4 SRAM banks x 128 x 8, 1G array)
                 │  ▲                                     │ misses (4 lanes)
                 │  └──── walk results ───────────────────┼──────────────┐
                 ▼                                        ▼              │
              dkt_ctx (VMID 64, context 128, epochs) ◄── dkt_wsched ──► dkt_walk (16 walkers)
                 ▲                                                       │  │  │
              dkt_sdn (fences) ── shootdown links                 dkt_vswc dkt_gtlb AXI4 read
              dkt_scrub (sweeps L2 and G-TLB)
```

## Features

- Eight core ports, one lookup per cycle each, two-cycle L1 hit.
- 64-entry fully associative L1 slices with 4K, 64K, 2M and 1G pages and two
  current contexts per slice, selected by V.
- 4,096-entry L2 of combined translations in four banks of single-port SRAM,
  with a size permutation that keeps one lookup's probes in different banks,
  and a 32-entry 1G array.
- 16 two-stage walkers sharing one step pipeline, a 64-entry VS walk cache,
  a 512-entry G-stage TLB and a 32-entry G walk cache.
- 64-entry VMID table and 128-entry context table with 8-bit epochs, used
  bits, floors and a background scrubber with a bounded urgent mode.
- sfence.vma, hfence.vvma and hfence.gvma in every operand form. A context
  fence takes effect for lookups handshaken two cycles after it, and a fence
  is answered only once every response formed before it has been accepted.
- Broadcast fences over the shootdown tree: one up-link and two down-links of
  96-bit flits with two credit classes, root ordering, in-order acks, and a
  hold of new fences while a walk has been restarted twice by fences or a
  translation has been looked up again twice because fences made its result
  stale.
- AXI4 64-bit read master with 16 IDs, one per walker.

What is not yet done or not yet measured is listed under known issues below.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/dkt_top.f` is the whole block) |
| `dv/unit/` | unit testbenches (library, context tables, walk scheduler, walker, walk caches and L2 bank, fence unit and tree links) |
| `dv/tb/` | single-instance top-level testbench |
| `dv/tree/` | four-instance top-level testbench (a shootdown tree two hops deep) |
| `dv/formal/` | SymbiYosys proofs of the common library |
| `dv/model/` | C reference model, reached over DPI |
| `dv/rumur/` | Murphi models of the fence protocol |
| `dv/mutants/` | mutant table |
| `doc/` | interface, architecture, design review, test plan, fence models |
| `syn/` | flow configuration, SDC, timing script and RAM macro models for the ASAP7 flow |
| `include/` | C header with the port encodings |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
rumur for the models and OpenROAD-flow-scripts for synthesis. `bash .ci/run`
installs what is missing from apt and runs the checks that CI runs (lint,
elab, test, coverage, formal, mutants). Lint and elab run beside test,
because each of them is a single process.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on every file list |
| `make elab` | Yosys elaboration of the whole block, no latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench and both top-level testbenches (`UNIT=dv/tb`, `UNIT=dv/tree`, `TEST=name` to select) |
| `make formal` | SymbiYosys proofs of the common library, and the same properties as assertions in Verilator |
| `make mutants` | the enabled rows of the mutant table |
| `make coverage` | line, branch and cover-point coverage of `rtl/` on the runs listed in `dv/coverage/runs` (unit testbenches and a `dv/tb` subset), at least 90% of lines and branches |
| `make model` | the rumur models of the fence and tree protocols (outside CI) |
| `make synth` | ASAP7 synthesis of `dkt_top` and slow-corner timing of the netlist (outside CI) |

`make test` starts the longest builds first (`dv/tree`, `dv/unit/walk`,
`dv/tb`) and runs the tests of each directory as soon as its own build is
done. Verilator runs, C++ compile jobs and test runs all take their slots
from one GNU make jobserver of `JOBS` tokens, so a long build uses the jobs
that the others leave free. A `BUILT` line gives the time of each build,
split into the Verilator run and the make run that compiles the model.
Models are compiled with `-O1`. `make mutants` builds each test directory
once for the baseline runs, starts every row at once on one jobserver of
`JOBS` tokens, and compiles its models with `-O0`, because a mutant run is
short and its build is not.

## Measured results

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
| Context fence take-effect, every form, from its handshake | at most 2 cycles | 2 | `fence_take_effect` |
| Eight cores fencing in one cycle, each from its own handshake | at most 2 cycles | 2 | `fence_all_cores` |
| Eight cores fencing in one cycle with x0 forms (hfence.gvma, hfence.vvma, sfence.vma with V set and clear, broadcast), each from its own handshake | at most 2 cycles | 2 | `fence_x0_all_cores` |
| 512 hfence.gvma gpa on one VMID with fills between, and another VMID's fences meanwhile | at most 2 cycles | 2 and 2 | `fence_burst` |
| Worst lookup latency under an address fence every cycle on the same banks | within the response bound (9,472) | 274 (1.48 lookups per cycle) | `fence_stream` |
| Epoch wraps under lookup traffic on every core, with every response and fence in its bound | no hang | 4 VS wraps (and 1 G wrap on seed 2) in about 1,030 fences | `epoch_wrap` |
| Random requests, 5% malformed PTEs, 1% of PTE addresses answering with an AXI error | no mismatch, no hang | 200,000 requests, 67.6% translated, no mismatch | `random` |

Measured by `make coverage` (100 runs of unit testbenches and a `dv/tb`
subset, merged).

| Figure | Target | Measured |
|---|---|---|
| Line coverage of `rtl/` | at least 90% | 99.4% (1,296 of 1,304) |
| Branch coverage of `rtl/` | at least 90% | 99.0% (774 of 782) |
| Cover properties and test plan cover points | every one hit | every one hit |

Measured by the four-instance testbench, `make test UNIT=dv/tree`, on a tree
of four instances two hops deep (root, two children, one grandchild).

| Figure | Target | Measured | Test |
|---|---|---|---|
| Broadcast fence, origin handshake to its response, all 16 walkers of every instance busy, every form from every instance | at most 64 cycles | 18 to 25 | `bcast_walkers_busy` |
| Broadcast fence take-effect in its own instance, at a leaf, the middle node and the root | at most 2 cycles | 2, 2, 2 | `bcast_local_effect` |
| Context fence take-effect in the tree | at most 2 cycles | 2 | `bcast_local_effect` |
| Random translations on every instance with broadcast and local fences of every form from every instance, 12,000 requests and 240 fences on seeds 1 and 3, 6,000 and 120 on seed 2 | no mismatch, every request within the response bound | no mismatch, no request past the bound before its growth for covering fences | `bcast_random` (seeds 1, 2, 3) |
| Cold miss under a covering fence every 30 cycles from another core (local and broadcast forms, and broadcast address fences from two instances), acceptance to response | within the response bound grown by the restart limit (19,264 to 31,936 cycles) | 671 to 1,327 | `restart_limit` |

`make synth` synthesizes dkt_top at full size, with ABC mapping each unit
submodule alone, and times the netlist at 2.6 ns and the slow corner before
placement. Only data pins are timed, because the reset still fans out
unbuffered. `scripts/synth_report` prints the figures below from the flow's
reports. The last run took 100 minutes of synthesis with a peak of 3.4 GB,
and 5 minutes of timing. Its RTL differs from the landed RTL in one
rewritten line of the L1 miss slots with the same logic, and in the cycle-3
rework of the L2 described below.

| Figure | Measured |
|---|---|
| Cells of dkt_top, macros included | 1,748,764 |
| Area of dkt_top, macros included | 241,239 um2 |
| RAM macros (fakeram7_128x64) | 72 (64 in the L2 banks, 8 in the G-TLB) |
| Worst setup slack | -95.6 ps (206 endpoints, total -3,434.7 ps) |

Worst slack is given by the unit of the endpoint, among the 20,000 worst
endpoints of the block.

| Unit | Cells | Area (um2) | Macros | Worst setup slack |
|---|---|---|---|---|
| dkt_l1 | 686,779 | 88,018 | 0 | +274.8 ps |
| dkt_l2 | 451,005 | 72,910 | 64 | -95.6 ps |
| dkt_ctx | 233,130 | 29,181 | 0 | above +318.6 ps |
| dkt_walk | 135,657 | 18,449 | 0 | above +318.6 ps |
| dkt_vswc | 116,622 | 14,047 | 0 | +3.9 ps |
| dkt_gtlb | 60,725 | 10,218 | 8 | +142.8 ps |
| dkt_sdn | 31,730 | 4,252 | 0 | above +318.6 ps |
| dkt_wsched | 30,988 | 3,861 | 0 | above +318.6 ps |
| dkt_sdn_relookup | 1,813 | 261 | 0 | above +318.6 ps |
| dkt_scrub | 315 | 41 | 0 | above +318.6 ps |

Every failing endpoint is the set address of an L2 bank in cycle 3, the RAM
address pins and the register that keeps the set: a front hold flop, the
bank hash of the held lookup (730 ps), the bank arbitration (1,170 ps), and
two unbuffered gates of 18 and 17 loads (535 ps each). The run before
(the session's first RTL, 1,710,784 cells) had no L2 endpoint among its
20,000 worst, with the same front and bank RTL, so this path's slack before
placement moves by some 400 ps with the mapping. That run failed instead
in one path through three units (-20.7 ps, 44 endpoints): the L2 fill
register's bank hash into `fill_ready` and the fill note, the floor check
of dkt_ctx and its kill output to 64 loads, and the walk-cache lookup into
dkt_vswc's response register. The fill register now stores the fill's bank
when it takes the fill, and that path has +3.9 ps.

The cycle-3 path has been reworked since that run. The front places a new
lookup from the slice's request register and keeps a held lookup's bank
requests in flops, a bank decodes the owner of the cycle from flops and
selects the granted set by an AND-OR on the one-hot grant, and each way RAM
has its own address, enable and write-enable gates. The walk caches no longer
take the entries cleared by a kill or probe out of their compare, and the
kill and probe only gate the hit at the response register. The reworked
units were synthesized and timed alone with the same flow, SDC and timing
script, with `DESIGN_NAME` set to the unit. Every port of a unit run carries
the SDC's delay of 30% of the period, so a path from an input of the unit
starts 780 ps late. The whole block has not been timed with this RTL.

| Unit run | Cells | Worst setup slack | Worst path |
|---|---|---|---|
| dkt_l2_front | 35,276 | +544.1 ps | `req_i` through the epoch read to `lookup_o` |
| dkt_l2_bank | 57,395 | +633.9 ps | `ring_i` through the bank arbitration to `lookup_grant_o` |
| dkt_vswc | 115,924 | +513.1 ps | `req_i` through the compare to the response register |
| dkt_gtlb | 60,534 | +416.0 ps | `req_i` to `scrub_ready_o` |

The cycle-3 path crosses the front and a bank. The front needs 326 ps from
`req_i` to `lookup_valid_o`, and the bank 582 ps from `lookup_valid_i` to
the RAM address pins, where the worst address pin has +1,137.9 ps, the
enable +1,172.0 ps and the write enable +1,241.1 ps. The kill from dkt_ctx
reaches a walk-cache response register in far fewer gates than before.

| Path in a unit run | Before | After |
|---|---|---|
| dkt_vswc, `kill_i.valid` to the response register | 894 ps (+841.2 ps) | 148 ps (+1,585.3 ps) |
| dkt_vswc, `va_probe_i.valid` to the response register | 1,042 ps (+693.1 ps) | 331 ps (+1,425.0 ps) |
| dkt_gtlb, `kill_i.valid` to the response register | 858 ps (+900.1 ps) | 375 ps (+1,361.8 ps) |
| dkt_gtlb, `gpa_probe_i.valid` to the response register | 894 ps (+841.2 ps) | 346 ps (+1,389.0 ps) |

## Known issues

The test runner reads `dv/known_issues.txt`. A listed test still runs in
every `make test`, and its run counts as known only when every error line it
prints matches the listed pattern, so any other mismatch, hang or assertion
still fails.

| Issue | Reason |
|---|---|
| Address fences in the same region | An address fence sends an outstanding translation of its context back for a new lookup when the two addresses share a 1 GiB region under Sv39, or a 512 GiB region under Sv48 or a bare VS stage, whatever their pages. Such relookups count toward the restart hold, so a stream of address fences on other pages of that region can still hold the fences of every core while translations there are outstanding. An address fence on a context that holds split L2 entries advances its epoch and sends back every outstanding translation of the context, and an hfence.gvma with an address does the same for its VMID. Fences on other regions send nothing back (`fence_region`). |
| Cycle-3 set address of the L2 banks | The last `make synth` gave -95.6 ps (206 endpoints) on the path from a front hold flop through the bank hash and the bank arbitration to the set address (see the measured results). The reworked path has been timed only in unit runs, and the whole block has not been synthesized with it. An earlier form of the rework was reverted because its assertion that an ungranted bank request stays requested (`\|=>` on the grant) failed on `epoch_wrap` seed 102. The RTL was right and the assertion was not. Verilator 5.052 reported the failure in instances that had no request in either cycle, and a monitor that samples the same property one time unit before each clock edge found no dropped request in the 167,000 cycles that the run lasted before it reached its error limit of 100,000 reported failures. The bank now checks the same rule in one cycle, as a nonzero age with no request (`LookupHeld`). |
| Timing before placement | `make synth` times the netlist before placement, with no wire load and with high-fanout nets unbuffered, so a path can come out slower or faster than after placement. No layout has been run, and no gate-level check of the netlist in Icarus. |
| Mutants | 28 of the 30 rows are enabled, two of them waived as equivalent (M16, M17). M12 is killed by `fence_inner_page`, where the fencing core keeps the old translation of a 4K or 64K combined entry under a VS 2M or 1G leaf after an hfence.vvma with an ASID at another page of the leaf. M27 (a fill fenced while it waits in the L2 fill register is written anyway) is not enabled. `fence_fill_wait` killed it only through the FillHeld assumption of dkt_l2, and once that assumption allowed a poisoned walker to withdraw its waiting fill, the mutant survives both seeds (`scripts/run_mutants --only M27`), so no test shows the written fill as a wrong answer. M19 is believed equivalent, and the eqy partitions that read its changed line are proved (`dv/mutants/M19.result`), but the full proof has not been run to the end, so it is not enabled. M30 left the table because it does not build: it made the L1 array's write enable depend on the V bit that it writes, a combinational loop that `make elab` rejects and that stops every simulation at time 0. M31, drawn in its place, is killed by `dv/unit/wsched merge_random`. |
| Reset of one instance of a tree | Every instance of a tree must share one reset. Resetting one instance alone is not supported. |
| Hold of fences after walk restarts | While a walk anywhere in the tree has been restarted twice by fences, or a translation has been looked up again twice, every new fence is held at every core port, not only the fences that cover that request. |
| First cycle after reset | Every request port keeps its ready low in the first cycle after reset ends, so a request offered then is taken one cycle later. |
| Pending remaps in `bcast_random` | The model matches whole table versions, plus the changes that an answered fence binds. `bcast_random` can leave a VS remap and a G remap of one VM pending at the same time, and a walk that reads the new VS leaf while it uses an older cached G translation then matches no version, although the interface allows either version of each entry until its fence. Seed 7 fails on one guest page (ppn only) and is listed in `dv/known_issues.txt`. Its fence trace points to this cause, which has not been confirmed with a trace of the remaps. The stress tests `bcast_flood` and `bcast_walk_mix` keep at most one remap per VM pending. |
| Cover of the phase without credit delay in `bcast_backpressure` | The phase without credit delay requires link 0 down to run out of credit, but with credits returned at once it need not. Seeds 1, 2 and 3 fail on that cover line alone and are listed in `dv/known_issues.txt`, and every other check of those runs passes. |
| Apply limit of the tree | An instance stops taking applies while it holds 32 between taking them and forwarding their dones. `bcast_flood` has reached at most 26 at the root, so no test reaches that stop. |
| L2 probe window guard | The L2 suppresses a hit while a queued probe covers its page. No test checks that case on its own. |
