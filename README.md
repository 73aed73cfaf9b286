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
  hold of new fences while a walk has been restarted twice by fences.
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
elab, test, formal, mutants).

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on every file list |
| `make elab` | Yosys elaboration of the whole block, no latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench and both top-level testbenches (`UNIT=dv/tb`, `UNIT=dv/tree`, `TEST=name` to select) |
| `make formal` | SymbiYosys proofs of the common library, and the same properties as assertions in Verilator |
| `make mutants` | the enabled rows of the mutant table |
| `make coverage` | line and branch coverage of `rtl/` on a subset of `dv/tb` tests (outside CI) |
| `make model` | the rumur models of the fence and tree protocols (outside CI) |
| `make synth` | ASAP7 synthesis of `dkt_top` and slow-corner timing of the netlist (outside CI) |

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
| 512 hfence.gvma gpa on one VMID with fills between, and another VMID's fences meanwhile | at most 2 cycles | 2 and 2 | `fence_burst` |
| Worst lookup latency under an address fence every cycle on the same banks | within the response bound (9,472) | 5,657 | `fence_stream` |
| Epoch wraps under lookup traffic on every core, with every response and fence in its bound | no hang | 4 VS wraps (and 1 G wrap on seed 2) in about 1,030 fences | `epoch_wrap` |
| Random requests, 5% malformed PTEs, 1% of PTE addresses answering with an AXI error | no mismatch, no hang | 200,000 requests, 67.6% translated, no mismatch | `random` |

Measured by the four-instance testbench, `make test UNIT=dv/tree`, on a tree
of four instances two hops deep (root, two children, one grandchild).

| Figure | Target | Measured | Test |
|---|---|---|---|
| Broadcast fence, origin handshake to its response, all 16 walkers of every instance busy, every form from every instance | at most 64 cycles | 18 to 25 | `bcast_walkers_busy` |
| Broadcast fence take-effect in its own instance, at a leaf, the middle node and the root | at most 2 cycles | 2, 2, 2 | `bcast_local_effect` |
| Context fence take-effect in the tree | at most 2 cycles | 2 | `bcast_local_effect` |

Synthesis (`make synth`) has not completed on the whole block, so there is
no cell count, area or slack yet. See known issues.

## Known issues

The test runner reads `dv/known_issues.txt`. A listed test still runs in
every `make test`, and its run counts as known only when every error line it
prints matches the listed pattern, so any other mismatch, hang or assertion
still fails.

| Issue | Reason |
|---|---|
| Late answers under random broadcasts | `dv/tree` test `bcast_random` on seed 1 answers some translations more than 10,240 cycles after they were accepted, while broadcasts from every instance keep restarting walks. The run completes and 150 broadcasts are answered, but the testbench shows only its first 40 errors, so other errors of that run may be hidden. The cause is not found yet. Listed in `dv/known_issues.txt`. Seed 2 passes. |
| Restart limit not effective at the top level | `dv/tree` test `restart_limit`: a miss under a stream of covering fences from another core (local and broadcast forms) is not answered within its bound and the instance stops making progress, so the second plan review's case 6 is not closed at the top level even though `dv/unit/walk restart_limit` and `dv/unit/sdn hold` pass. Listed in `dv/known_issues.txt`. |
| Reset of the tree in mid-broadcast | `dv/tree` test `tree_reset` (both seeds): after a reset of all four instances while broadcasts are in flight, the link checker reports reused tags and applies and dones out of the root's order, and broadcasts answered without being seen on the links. It is not yet known whether the checker or the tree keeps state across the reset. Listed in `dv/known_issues.txt`. |
| L2 fill missing in early fence passes | In `dv/tb` test `fence_sweep` the first L2-hit pass of each VA fence form finds the page that another core walked 20 cycles earlier missing from the L2, so those passes test a walk instead of an L2 hit. No response is wrong. The cause is not found yet. Listed in `dv/known_issues.txt`. |
| Address fence stream throughput | Under an address fence every cycle on the same banks, lookups wait up to 5,657 cycles (`fence_stream`), within the response bound but far above the L2-hit latency, because probes keep at least half of each bank. |
| Synthesis and timing not measured | `make synth` runs the ASAP7 flow, but its technology mapping did not finish on the whole block in the time available (ABC ran for over 45 minutes on dkt_ctx alone). dkt_wsched alone through the same configuration gives 30,336 cells and +249.6 ps worst slack at 2.6 ns, run by hand, not by `make synth`. No path has been fixed for timing, and layout and the gate-level check have not been run. |
| Coverage outside CI | `make coverage` measures 96.2% of lines and 93.3% of branches of `rtl/` (ctx 84.6% and 83.3%, sdn 93.5% and 80.4%) on a subset of the `dv/tb` tests, run once by hand. It is not part of CI because its build and runs add about ten minutes, and it leaves out the unit, tree and long top-level tests. The context and VMID eviction paths of dkt_ctx are not reached by those tests. |
| Mutants | 26 of the 30 rows are enabled, two of them waived as equivalent (M16, M17). M12 and M27 survive `fence_walk_end`, the address fence swept over the end of a walk, and have no killing test yet. M30 makes the L1 array's write enable depend on the V bit that it writes, a combinational loop, so every simulation stops at time 0 without converging and `make elab` rejects the copy. It is to be replaced by a new draw. M19 is believed equivalent, and the eqy partitions that read its changed line are proved (`dv/mutants/M19.result`), but the full proof has not been run to the end, so it is not enabled. |
| Reset of one instance of a tree | Every instance of a tree must share one reset. Resetting one instance alone is not supported. |
| Hold of fences after walk restarts | While a walk anywhere in the tree has been restarted twice by fences, every new fence is held at every core port, not only the fences that cover that walk. |
| First cycle after reset | Every request port keeps its ready low in the first cycle after reset ends, so a request offered then is taken one cycle later. |
| L2 probe window guard | The L2 suppresses a hit while a queued probe covers its page. No test checks that case on its own. |
