Design review
=============

The architecture was reviewed before any RTL was written, by working concrete
cases through it: operations that meet on the same state, full queues, errors
and resets in mid-operation, and the budgets. Cases R1 to R6 come from a
second reading of the plan, and R7 from a failing random seed. Each failing
case is given against the plan, and each fix as the design has it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 30 23

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - An address fence probes the L1 while an L2 hit or a walk result for the
       same page is on its way to the slice. The refill lands after the probe,
       passes the epoch check (no epoch moved) and leaves a stale live entry.
     - high
     - No-fill bit per miss slot, set by any fence covering the slot while it
       is outstanding. A clear wins over a refill on the same edge.
     - dv/tb fence_sweep sweeps both fence kinds over an L2-hit refill and a
       walk-result delivery and passes with no stale answer.
   * - 2
     - 512 hfence.gvma gpa fences on one VMID exhaust the 8-bit epoch window
       and stall the whole fence unit, so other VMs miss their bounds.
     - high
     - Used bit per epoch register, so an epoch advances only after a fill
       with its current value reached an SRAM array. Only the fence on an
       exhausted register stalls. The scrubber sweeps the banks and the G-TLB
       in parallel and turns urgent at half window.
     - dv/unit/ctx burst512 and starved pass. dv/tb fence_burst passes with
       every fence of the burst within its bound, with L2 traffic on four
       cores and another VMID's fences in between. dv/tb epoch_wrap passes
       with epochs wrapping under lookup traffic on every core and no fence
       blocked on a floor.
   * - 3
     - All three native sizes present and their bank bits equal, so the three
       probes share a bank and the hit answers in cycle 9.
     - high
     - Fixed bank permutation: 2M bank from a hash, 64K bank the 2M bank XOR
       {VA[16], 1}, 4K bank the 64K or 2M bank XOR 2 by VA[12].
     - dv/tb l2_hit_latency passes at every page size.
   * - 4
     - Resolve, two CAMs in series, epoch increment, floor compare and the
       flash clear in one cycle come to about 3.8 ns against 2.6 ns.
     - high
     - Tables keyed by raw values, both CAMs searched in parallel in t+1 with
       registered match lines, precomputed next epochs loaded in t+2. A slice
       takes a fence only with the fence unit's grant.
     - dv/unit/ctx fence_kinds checks status and masks at exactly t+2, and
       dv/tb fence_take_effect and fence_all_cores pass. A unit run of
       dkt_ctx with the flow and timing script of make synth meets 2.6 ns on
       the kill outputs, and ``make synth`` times the full-size block at 2.6 ns
       with no negative slack (``doc/results.rst``).
   * - 5
     - A broadcast fence from a leaf instance takes effect locally only after
       its round trip through the root.
     - high
     - The origin applies its broadcast fence at once. The apply that comes
       back only counts toward its ack.
     - dv/unit/sdn passes on a four-instance tree, and dv/tree
       bcast_local_effect passes at a leaf, the middle node and the root.
   * - 6
     - A VS 2M leaf over G 4K pages is fenced at its base. Probes at the 4K
       combined size leave the other 4K entries of the 2M page live.
     - high
     - Combined entries record their VS leaf size and flop arrays probe at
       it. An L2 fill of a split entry sets a split bit, and an address fence
       that meets it is escalated to an epoch advance.
     - dv/unit/ctx split and dv/tb fence_split pass.
   * - 7
     - A poisoned walk goes on reading tables after its fence retired and
       returns a mix of old and new table contents.
     - high
     - Poison restarts the walk from the root after its outstanding read is
       drained. Only a walk poisoned after its last read answers, and it
       fills nothing.
     - dv/unit/walk poison and restart pass (restart at every step, cold and
       warm caches, read outstanding and answered). dv/tb fence_poison passes
       with the old leaf table reused after each fence, and dv/tb
       fence_random changes tables between fences.
   * - 8
     - A loop of address fences keeps two banks busy with probes, so fills and
       lookups to them never win.
     - medium
     - Age guard in bank arbitration: a fill or lookup that waited 8 cycles
       takes the next bank cycle.
     - dv/tb fence_stream passes within the response bound, and dv/unit/wc
       bank_urgent checks a fill against a probe stream at bank level.
   * - 9
     - Four misses to one page on consecutive cycles send four L2 lookups and
       leave the page in several L1 entries.
     - medium
     - A miss on the page of an outstanding slot is a secondary with no L2
       lookup. A refill is dropped when the page is present. One-hot hit
       assertion.
     - The one-hot assertion runs in every top-level test. dv/tb same_page
       passes (see the verification plan).
   * - 10
     - A copy loop alternating V=1 and V=0 accesses resolves its context on
       every request.
     - medium
     - Two current-context registers per slice, selected by V.
     - dv/tb l1_hit_rate passes with V alternating on every core.
   * - R1
     - An address fence for the base of a 2M page misses a slot whose L2 hit
       on an inner 4K page is in flight, so the old 2M entry enters the L1.
     - high
     - An address fence sets the no-fill bit of every outstanding slot of the
       fenced contexts, whatever its address.
     - dv/tb fence_corners passes, its 2M refill part included.
   * - R2
     - A request made after a context fence merges into a miss slot that
       still returns the old translation.
     - high
     - A slot with its no-fill bit set accepts no secondaries. Lookups are
       keyed by rs1[49:12], the bits of the fence page.
     - dv/tb fence_corners passes, its late-merge part included.
   * - R3
     - A remote instance acks a broadcast fence while a covered old result is
       still waiting for its core, which accepts it after the fence retired.
     - high
     - Before an instance acks, covered results not yet presented are looked
       up again, and covered responses already valid must be accepted. A
       fence completes only after every slice has drained the responses
       formed before it.
     - dv/unit/sdn checks the drain count, and the dv/tb fence tests pass
       with the drain in place. dv/tree bcast_covered_response passes on the
       remote case.
   * - R4
     - Two harts use ASID 0 with different page tables and share
       translations, because the context key had no root.
     - high
     - The root PPNs are part of the context and VMID keys. Fences ignore
       them.
     - dv/tb asid_zero passes (two pairs of roots under ASID 0 in one VM, misses offered in the same cycle, then warm traffic with context switches).
   * - R5
     - After hfence.gvma with an address, a restarted walk uses the G-TLB
       entry before the probe has removed it.
     - high
     - G-TLB and G walk-cache lookups of the fenced VMID are held from the
       epoch advance until the probe has finished.
     - dv/unit/wc probe_hold passes, and dv/tb fence_corners passes its
       remapped leaf table part.
   * - R6
     - One core fencing every 500 cycles keeps restarting another core's
       960-cycle walk, which never answers.
     - medium
     - dkt_walk raises a hold after RESTART_LIMIT restarts of one walk, and
       dkt_sdn_relookup after RESTART_LIMIT fence relookups of one miss slot,
       because a walker count alone let a miss slot drop the clean result of
       the held walk and start a new walk with a zero count. Every instance
       holds new fences at its core ports while any hold in the tree is up.
     - dv/unit/walk restart_limit, dv/unit/sdn hold and relookup, and dv/tree
       restart_limit pass.
   * - R7
     - A broadcast hfence.gvma with rs2 x0 appeared to be answered while
       another core still held a covered translation of a bare G stage on a
       1 GiB page, valid since before the fence took effect.
     - none in the design
     - The response had become valid in the answer cycle itself. The
       translation was outstanding at the take-effect and was looked up
       again, as the interface allows. The testbench watch judged the answer
       before it had updated the first valid cycle of ports with a higher
       index, and now updates every port first.
     - dv/tb fence_stall_random 1100 and 1104 pass. dv/tb fence_held (every
       fence form, local and broadcast, held responses from L1 hits, L2 and
       1G-array hits and walks at every page size, with a bare and an
       active G stage) and dv/tree bcast_held pass. The always-on held
       response checks of both top-level testbenches and the assertions
       FenceAnswerAfterHeldResponses and HeldAcceptedBeforeDrainDone run in
       every test.
