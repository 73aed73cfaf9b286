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

The model also tracks fences. Every table change made after the tables are
sealed is recorded with the fences that cover it, and each fence enters the
model at its request handshake with its instance, and again when its
response is accepted. A translation is checked against the newest tables
first. When that differs, the check tries older table versions, but every
change that a fence binds on that request stays applied. A context fence
(rs1 x0, or any hfence.gvma) binds the requests of its own instance
handshaken two or more cycles after it. Every fence binds each response
accepted in or after the cycle in which the fence's own response is
accepted, which also covers address fences and the rule on old answers
after retirement. A response that matches only a version that a bound fence
replaced is reported as a stale translation. Fence responses are sampled
ahead of translation responses of the same cycle.

Because the design's arrays are not observed, the fill invariant is checked
at the ports. After a fence covering a changed page has been answered, the
next access must see the new tables, and the directed fence tests also
require that it reads its leaf from memory, so an entry filled from a walk
that started before the fence is found whether or not the tables changed.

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
   * - fence_take_effect
     - Every fence form (each hfence.gvma and hfence.vvma form, sfence.vma
       with V set and clear, broadcast forms) after a leaf change, with
       lookups of the page on seven cores handshaken in every cycle around
       the fence. Prints the take-effect cycle of each form and fails a
       context fence whose lookups at t+2 or later see the old leaf.
   * - fence_sweep
     - An address fence and a context fence handshaken in every cycle of an
       L2-hit refill and around the last read of a walk, then the next access
       must read the leaf from memory and see the new tables.
   * - fence_burst
     - 512 hfence.gvma gpa on one VMID, each after a fill that sets the used
       bit, with hfence.gvma vmid on another VMID every eighth fence and L2
       lookups on every core throughout. Prints the largest take-effect and
       answer time of each VMID's fences.
   * - fence_all_cores
     - All eight cores send a context fence on their own VMID in the same
       cycle, followed by lookups. Each fence is measured from its own
       handshake.
   * - fence_split
     - VS 2M and VS 1G leaves over G 4K pages, fenced at the base and at an
       inner page while a walker is on another inner page. Every filled page
       and the walked page must then read the VS leaf and see the change.
   * - fence_poison
     - A walk poisoned after each of its reads by a context fence that moves
       its page to another leaf table. The old leaf table is reused once the
       fence is answered, and the walk must answer from the new tables.
   * - fence_corners
     - A fence swept over a forced walk (G-stage write missing on an L1
       hit), an address fence on a 2M page while an L2 hit of an inner page
       is on its way to the slice, requests made just after an address fence
       answered while the old walk result is still being delivered, and
       hfence.gvma gpa on a VS leaf table page moved to a new host page while
       a walk reads it.
   * - fence_stream
     - A continuous address-fence stream on pages of one 2M region while
       seven cores look up other pages of that region in the L2. Prints the
       worst lookup latency and fails one past the response bound.
   * - fence_random
     - Random traffic as in random with fences of every form and broadcast
       bit on every core, and a leaf change (VS, host or G) every 40 requests,
       each followed by a fence that covers it before the next change. 20,000
       requests on two seeds and 100,000 on a third.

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

The four-instance tree, coverage measurement, formal proofs, synthesis and
layout have not been run. The fence tests exist but most of them stop at a
G-TLB assertion, and two find stale translations after address fences on
upper-half pages. The known issues list in the README names each.
