Verification plan
=================

The block is verified at the top level against one transaction-level
reference model, written in C from the interface specification and reached
over DPI. The model builds the page tables, owns the memory image that the
testbench's AXI slave serves, computes two-stage translations with their
faults, and keeps table versions so that a response can be checked against
every version current while its request was in flight. The units with the
hardest control (the walker with its PTE checks, the walk scheduler, the
context tables, the walk caches) also have testbenches of their own, each
with a behavioural model written from the rules of its interface. The fence
protocol is model-checked with rumur (see the fence models document).

Every test runs on a fixed seed from random initial register state
(``--x-initial unique`` and ``+verilator+rand+reset+2``), with every
assertion enabled and a cycle watchdog, under ``make test``.

Top-level testbench
-------------------

The testbench drives eight core agents with random request rates, random
response backpressure and out-of-order matching by id, and an AXI read slave
with random latency, random AR and R backpressure and SLVERR and DECERR taken
from the model's error map. The scoreboard checks every response field
against the model and that every request is answered exactly once within the
bound of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and check
   * - model
     - The model's own self-test, with translations worked by hand from the
       specification, including the cold-walk read counts.
   * - smoke
     - One core, one translation of each mode.
   * - modes
     - Every mode combination (V=0 bare, Sv39, Sv48, and V=1 with VS bare,
       Sv39 or Sv48 over G bare, Sv39x4 or Sv48x4) with every leaf size at
       each stage.
   * - corners
     - About 85 directed cases: a G-stage fault on the implicit read of a VS
       PTE, a VS 1G leaf over G 4K pages giving a 4K combined entry, W without
       R, misaligned superpages, reserved PBMT, G leaves without U, GPAs
       beyond the x4 range, A clear, D clear on a store, SUM, MXR and HLVX.
   * - merge
     - Misses with different access types to one page from several cores.
   * - reset
     - Reset asserted in mid-traffic, then a request offered in the first
       cycle after reset ends.
   * - random
     - 200,000 requests (20,000 on a second seed) over random tables with 5%
       malformed PTEs and 1% AXI error responses.
   * - l1_hit_rate
     - Lookups per cycle at L1 hit on eight cores, also with V alternating.
   * - l2_hit_latency
     - L1-miss, L2-hit latency for each page size, with all native sizes
       present at addresses whose naive bank bits collide.
   * - walk_reads
     - Reads of a cold Sv48-over-Sv48x4 4K walk and of a warm walk.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Folder
     - Coverage
   * - dv/unit/lib
     - Prefix primitives, round-robin arbiter, age matrix, FIFO and RAM
       wrapper against loops written in the testbench.
   * - dv/unit/ctx
     - Resolve, allocation and eviction with pins, every fence kind with its
       kill and probe masks at exactly t+2, used-bit skip, floor block and
       unblock after a sweep, a 512-fence burst with fills between, split
       escalation, reset under traffic.
   * - dv/unit/wsched
     - Four-lane merges, queue-full backpressure, oldest-first starts,
       poisoned walkers, result broadcast with every slot exactly once.
   * - dv/unit/walk
     - Every mode and leaf size at both stages, every structural fault, AXI
       errors, exact read counts, poison at every step with restart, 16 walks
       in flight, backpressure and reset.
   * - dv/unit/wc
     - VS walk cache levels and fences, G-TLB sizes, replacement, epochs,
       G walk cache, the lookup hold during a GPA probe, scrub and epoch wrap.

Cover points
------------

The cover points below are written as assertions of the test that measures
them, so a run that does not reach a point fails.

* Every mode combination, every leaf size at each stage, every structural
  fault kind at each stage (modes, corners).
* A merged miss with different access types, a four-lane merge in one cycle,
  a full pending queue (merge, wsched tests).
* A walk poisoned at each step, a parked fence unblocked by a sweep, a
  512-fence burst (walk and ctx tests).
* Reset in mid-traffic and a request in the first cycle after reset (reset
  tests).

Not yet run
-----------

Fence tests at the top level (the take-effect bound, fills racing each fence
type, the design-review sweeps), the four-instance tree, coverage
measurement, formal proofs, synthesis and layout have not been run. The known
issues list in the README names each.
