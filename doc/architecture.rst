Dickite-TLB architecture
========================

Dickite-TLB translates guest-virtual addresses to host-physical addresses for
the eight cores of one cluster. Each core has its own L1 slice. A slice that
misses looks up the shared four-bank L2, which holds combined (guest-virtual to
host-physical) translations. L2 misses go to the walk scheduler, which merges
duplicates and hands each distinct miss to one of 16 walker contexts. The
walkers share one step pipeline, the VS walk cache, the G-stage TLB with its
walk cache, and one AXI read master. Fences are decoded by the shootdown unit,
which drives the context tables, and the context tables advance epochs, kill
flop arrays, issue address probes and poison walkers. A background scrubber
reclaims entries whose epoch has gone stale.

The block runs on one clock (``clk_i``) with one active-low asynchronous reset
(``rst_ni``). The clock period is given under Budgets.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - dkt_l1
     - Eight slices (dkt_l1_slice), each with its core port, two
       current-context registers selected by V, a 64-entry fully associative
       array, eight miss slots with result registers and no-fill bits, and
       the response merge.
   * - dkt_l2
     - Four banks of 128 sets by 8 ways on single-port SRAM (dkt_l2_bank),
       the 32-entry fully associative 1G array (dkt_l2_huge), the
       slice-to-bank crossbar (dkt_l2_front), the probe queues of each bank
       (dkt_l2_probe), per-bank arbitration of probe, fill, lookup and scrub,
       and the lookup collector (dkt_l2_collect) that joins the probes of one
       lookup and emits its hit or miss on one of four miss lanes.
   * - dkt_ctx
     - 64-entry VMID table and 128-entry context table as CAMs in flops,
       8-bit epoch registers with used bits, floors and sweep snapshots
       (dkt_ctx_epochs), size-present and split bits (dkt_ctx_sizes),
       pinning (dkt_ctx_pin), allocation and eviction (dkt_ctx_resolve), the
       fence match, and the copies of the kill and probes formed from it
       (dkt_ctx_kill).
   * - dkt_wsched
     - 16-entry pending-miss queue, duplicate-miss merge
       (dkt_wsched_merge), oldest-first walker allocation, slot masks and
       the result broadcast.
   * - dkt_walk
     - 16 walker contexts, the shared step pipeline (dkt_walk_step), fill
       logs and commit (dkt_walk_commit), one request issue each for the VS
       walk cache, the G-TLB and the AXI read channel (dkt_walk_issue), and
       the done register (dkt_walk_done).
   * - dkt_pte
     - The PTE check stage of the step pipeline, instantiated in
       dkt_walk_step. The PTE checks, permission checks and fault
       classification are functions in dkt_pte_pkg, and the slices use the
       permission checks too.
   * - dkt_vswc, dkt_gtlb
     - 64-entry VS walk cache, 512-entry 4-way G-stage TLB on single-port
       SRAM, and the 32-entry G walk cache (dkt_gwc, inside dkt_gtlb). Both
       walk caches keep their entries in dkt_wc_array, which holds the valid
       bits, applies clears, places fills and picks the deepest matching
       level.
   * - dkt_scrub
     - Sweep sequencing over the L2 banks and the G-TLB, snapshot and floor
       update.
   * - dkt_sdn
     - Fence grant, decode and sequencing, parking of blocked fences, local
       completion with the slice drains (dkt_sdn_drain), and the shootdown
       tree (dkt_sdn_tree).
   * - dkt_sdn_relookup
     - The relookup count of every miss slot and the restart hold that
       dkt_sdn reads. It sits in ``rtl/sdn`` and is instantiated by dkt_top
       beside dkt_sdn, and it watches the L2 requests of every slice and the
       walk results.
   * - dkt_top
     - Instantiation, wiring and the assertions on the block's ports.

Common library
--------------

Types that cross a unit boundary live in ``dkt_pkg``, and each unit keeps
its own types in a package beside it (``dkt_l2_pkg``, ``dkt_sdn_pkg`` and
others). Assertion macros come from ``dkt_assert.svh``. Find-first,
round-robin, oldest-first, any-match and all-done selections use the
log-depth primitives of ``rtl/lib`` (dkt_prefix_or, dkt_find_first,
dkt_rr_arb, dkt_age_matrix, dkt_any_match, dkt_all_done), and queues use
dkt_fifo. The walk
scheduler allocates pending entries with a log-depth count of the free entries
below each entry. A new miss takes the free entry that has as many free entries
below it as there are valid lanes ahead of the miss in the rotating lane order.
The age-guarded
arbitration of an L2 bank or the G-TLB RAM between probe, fill, lookup and
scrub is dkt_bank_arb. dkt_id_tracker holds the request ids in flight at a
core port for the response checks of each slice and of dkt_top, and only
assertions read it. RAMs sit behind dkt_ram_sp, which maps arrays over 4,096 bits
to the ASAP7 macros and keeps smaller ones in flops.

Unit interfaces
---------------

Every interface below is a valid/ready handshake unless it is marked as a
pulse, in which case the receiver must take it in the cycle it is valid.
A transfer happens in a cycle where valid and ready are both high. Valid never
depends combinationally on ready.

Context resolve (dkt_l1 to dkt_ctx)
   A slice whose request does not match the current-context register selected
   by its V bit raises ``resolve_valid`` with the normalized key (G fields zero
   when V is low, ASID and root PPN zero when the VS stage is bare). dkt_ctx
   takes at most one resolve per cycle and answers with a ``resolve_done``
   pulse for that slice together with ``resolve_bind`` (VMID and context
   index). ``resolve_ready`` stays low in the first cycle after reset. A
   slice has at most one resolve outstanding. The key includes the
   root PPNs, so two harts with the same ASID and different page tables get
   different contexts. The VMID entry is keyed by V, hgatp and whether the VS
   stage is bare, so a guest context with a bare VS stage never shares a VMID
   entry, and therefore never a global entry, with the paged contexts of the
   same VMID. Fences by VMID still reach both entries.

Context state (dkt_ctx to every unit)
   ``ctx_state`` carries every current epoch (VS and G per VMID entry, one per
   context entry) and the size-present bits. An epoch changes only at the
   closing edge of a cycle in which a kill for it is valid.

Pinning references (dkt_l1, dkt_wsched, dkt_walk to dkt_ctx)
   Every current-context register, outstanding miss slot, pending miss and
   busy walker publishes the VMID and context index it uses. A referenced
   entry is never evicted.

L2 lookup (dkt_l1 to dkt_l2)
   A slice sends a miss with its slot, 4K page number, context indices and
   the union of the context's and the VMID's size-present bits. The L2
   answers a hit with a ``resp_valid`` pulse to that slice carrying the slot,
   the entry and the epochs it was checked against, at most one per slice per
   cycle. A lookup that misses is not answered to the slice and leaves the L2
   on a miss lane. A lookup with ``force_walk`` (a G-stage permission replay
   or a walk again) skips the banks and goes straight to a miss lane with the
   bit set. Its cycles at zero contention are given under Lookup pipeline.

Misses (dkt_l2 to dkt_wsched)
   Four lanes, each a handshake. A lane whose miss is not taken keeps it and
   retries. dkt_wsched_merge attaches a miss to a busy walker of its page and
   context, or else to a pending entry of that key, or else to the entry that
   a lower lane of that key allocates in the same cycle, and otherwise
   allocates an entry. A miss with ``force_walk`` is never attached to a busy
   walker, so it joins a pending entry or allocates one. In the same cycle it
   follows a lower forced lane of its key, and a lower unforced lane only
   while no walker that still takes attached misses holds that key, because
   that lane would then attach to the walker. A miss without ``force_walk``
   may follow a forced lane.

Walker allocation (dkt_wsched to dkt_walk)
   ``start`` names a walker that ``walker_free`` shows free. dkt_walk reads
   the context key through ``ctx_read_idx`` in the handshake cycle and
   records the current epochs. ``walker_attach_ok`` is high for a busy walker
   that may take further attached misses, which is every busy walker except
   one poisoned and not yet restarted.

Walk results (dkt_walk to dkt_wsched to dkt_l1)
   dkt_walk presents one result per cycle on ``done``. dkt_wsched frees the
   walker's key in the same cycle and broadcasts the result with the mask of
   every attached slot as a one-cycle pulse ``walk_bcast``. A miss that
   arrives in the cycle of the broadcast is either in the mask or not
   attached.

Commits (dkt_walk to dkt_l2, dkt_vswc, dkt_gtlb)
   A walk that ends without a structural fault and was not poisoned writes
   its fill log: one combined entry into the L2 (a 1G entry goes to the 1G
   array) and its walk-cache entries. Every fill carries the epochs the
   walker recorded and is dropped at the array when those differ from the
   current ones. A combined entry smaller than its VS leaf sets the split bit
   of its context, or of its VMID when it is global, through ``split``. A G
   leaf of 512G stored as 1G sets the VMID's G split bit. A walker whose walk is
   poisoned while its fill waits for ``fill_ready`` may withdraw the fill.
   Only a fill that is still offered in the next cycle must keep its payload.
   The L2 fill register stores the fill's bank and 1G flag when it accepts
   the fill, so ``fill_ready`` and the fill note follow flops and the banks'
   idle bits, not the bank hash.

Fill notes (dkt_l2, dkt_gtlb to dkt_ctx)
   A fill accepted by an SRAM array sets the size-present bit and the used
   bit of the epochs it carries at the closing edge of the cycle in which it
   is accepted. The floor check reads the used bits as registered, so a note
   counts only for fences whose second stage comes after it (see Fence
   pipeline).

Fences (dkt_l1 to dkt_sdn to dkt_ctx)
   A slice offers a fence to dkt_sdn, which grants at most one per cycle
   (``fence_ready``) in rotation among the slices and the tree. A fence
   handshaken in cycle t is presented to dkt_ctx as ``fence_cmd`` in cycle
   t+1, where both CAMs are searched and their match lines registered. In
   cycle t+2 dkt_ctx drives ``kill`` and the probes, and reports
   ``fence_status`` with ``fence_blocked`` when an advance would reach a
   floor, in which case nothing of that fence is applied and dkt_sdn retries
   it later. Epoch registers load and flop arrays clear at the closing edge
   of t+2. The fence response returns to the slice through ``fence_done``
   after the SRAM probes it caused have finished (``probe_done``, in probe
   order). ``probe_ready`` from dkt_l2 and dkt_gtlb means that a probe issued
   two cycles later will be accepted, and dkt_sdn grants an address fence only
   while it is high.

Kill and probe (dkt_ctx to the arrays and walkers)
   ``kill`` names VMID entries and context entries whose entries die:
   non-global entries whose context bit is set, every entry whose VMID bit is
   set, and with ``g_stage`` also the G-stage entries of those VMIDs.
   ``va_probe`` names a 4K page and the matching VMID and context entries.
   An entry matches when its VMID or context bit is set (global entries only
   when ``with_global`` is set) and the probe page falls in the entry's VS
   leaf. A walker matches at its VS leaf size, or before the leaf at the size
   of the VS level it has reached. An outstanding miss slot of a matching
   context is marked no-fill when its page and the probe page agree in the
   nine page bits above the largest VS leaf of the slot's mode (``vpn[26:18]``
   for Sv39, ``vpn[35:27]`` for Sv48 and a bare VS stage). ``gpa_probe`` does
   the same for G-stage entries by guest-physical page, and marks no slot,
   because the VS epoch advance of its fence kills every slot of the VMID.
   dkt_ctx drives ``kill`` and ``va_probe`` as KILL_COPIES equal copies, one
   for each four slices, one for dkt_l2, one for dkt_walk and one for the
   walk caches, so that no copy has to reach every consumer. Each copy is
   formed from the second-stage registers in a module of its own
   (dkt_ctx_kill), which synthesis keeps, and dkt_sdn reads the valid bit of
   the dkt_l2 copy.

   The walk caches compare a lookup with every valid entry, including those
   that the kill or probe of that cycle clears, and the kill and probe then
   only gate the hit at the response register. Every match belongs to the
   lookup's own context (its VMID in the G walk cache), so a kill clears all
   matches or none, and a probe that clears the deepest match clears every
   shallower one, because the level masks are nested. The answer is the same
   as if the cleared entries had been left out of the compare.

Scrub (dkt_scrub to dkt_l2, dkt_gtlb, dkt_ctx)
   dkt_scrub pulses ``sweep_start`` (dkt_ctx copies every epoch into its
   snapshot), offers every set of every array once, and pulses
   ``sweep_done`` SCRUB_LATENCY cycles after the last set was accepted, when
   dkt_ctx loads every floor from its snapshot. An array that accepts a set
   reads it in an idle cycle, or ahead of lookups when ``scrub_urgent`` is
   high, and clears the valid bit of every way whose epochs are not current
   within SCRUB_LATENCY cycles.

Lookup pipeline
---------------

A slice takes one request per cycle. The table gives the cycles of one
request counted from its handshake, at zero contention and with its context
already current in the slice.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - L1 hit
     - L1 miss, L2 hit
   * - 0
     - request handshake
     - request handshake
   * - 1
     - context compare, tag compare
     - context compare, tag compare
   * - 2
     - permission check, response valid
     - miss slot allocated, L2 request registered
   * - 3
     -
     - L2 handshake, bank arbitration, SRAM address
   * - 4
     -
     - SRAM data and valid snapshot registered
   * - 5
     -
     - tag and epoch compare, way select, response pulse to the slice
   * - 6
     -
     - result in the slot, permission check
   * - 7
     -
     - response valid, L1 fill

The valid bits of every L2 set are kept in flops. A bank reads the valid
snapshot of the set in cycle 4 from its registered set address, with the clears
and the fill write of that cycle masked, so the 128-set read does not follow
the bank arbitration in cycle 3.

Cycle 3 is arranged so that few gates lie between a bank request and the RAM
address. The front places a new lookup in its banks straight from the slice's
request register. A lookup that some bank did not grant keeps its per-bank
requests and sizes in flops, so the bank hash never follows the hold register.
A bank decodes from flops whether an aged requester, a probe, a fill or an
urgent scrub owns the cycle. Aged lookups are included, because the front
holds every bank request until it is granted, so a lookup's age can pass the
limit only while it is requested. Only the presence of a lookup and the grant
arrive late. The set of the granted lookup is selected by an AND-OR on the
one-hot grant, and each way RAM has its own address and enable gates
(``dkt_l2_ram_port``), kept as separate module instances so that synthesis
cannot merge them into one gate driving all sixteen macro tiles. The write
enable of a way RAM is that way's own write, since the other ways are idle
in a write cycle.

A context switch adds the resolve, which answers three cycles after its
handshake when no eviction is needed. A context eviction adds two cycles and a
VMID eviction three, and each can wait for the fence pipeline as described
under Fence pipeline. Each L1 entry records the V bit of the current-context
register it was filled under, and rebinding a register drops the non-global
entries of that V (its global ones too when the VMID changes), so the array
only ever holds entries of the slice's two current contexts and kills and
probes are decoded per register rather than per entry.

The page of a request is ``rs1[49:12]`` in every translation mode, the bits
that name the page of a VA fence, so a high-half virtual address keeps its
sign bits 49:48 in the L1 and L2 keys and in the walker's key, and probes and
walker poison find it.

A miss slot that a kill or probe marks while its lookup is outstanding, or
while it holds a result that is not yet on the core port, drops that result
(when it arrives, or at once when it is already held) and sends a new L2
request, because the result may carry the translation that the fence removed.
A result that arrives in the cycle of the kill counts as covered. Secondaries
of the slot wait for the new lookup. A result already on the port stays there
until the core takes it. The new lookup is handshaken after the kill edge, so
the slot's no-fill bit is cleared when the result is dropped.

dkt_sdn raises ``drain_req`` in the cycle whose closing edge applies a fence's
kill or probe. Each slice answers every drain with one ``drain_done`` pulse, in
request order, once the core has taken the response that was on its port at
that edge and the hit that the second stage held just after it. A slice that
holds neither answers in the next cycle. A take and the pulse it releases can
fall in the same cycle. Up to DRAIN_DEPTH (16) drains can be outstanding.

A refill offered in a cycle with an address probe waits one cycle, because the
probe uses the array's second compare port, and it is dropped when the next
cycle has a probe too. A kill or probe of its context in the waiting cycle
drops it as well.

Fence pipeline
--------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Action
   * - t
     - Fence handshake with the rotating grant of dkt_sdn.
   * - t+1
     - Decoded command in dkt_ctx, both CAMs searched, match lines
       registered.
   * - t+2
     - Status (applied or blocked), kill and probes valid. At the closing
       edge epochs load their next value, flop arrays clear, walkers are
       poisoned and miss slots take their no-fill bits.
   * - t+3
     - First lookup compare that sees the fence. SRAM probes start.

A blocked fence is parked in dkt_sdn and retried 16 cycles later, in rotation
with the slices and the tree. A fill note that arrives in t+2 sets
its used bit at the closing edge of t+2 and does not take part in the floor
check of t+2, which keeps the walk commit, the L2 fill register and the note
compare off the kill path. The fill itself never reaches the array, because
the L2 fill register drops a fill accepted in the cycle of a kill that names
its VMID or context, and the G-TLB one that a G-stage kill of its VMID meets.
The next fence on that register advances it. A split note of t+2 still counts
in t+2. The floor check and the valid bit of the kill reduce the candidates
built from registers, and the one entry that the note can add is selected by
its index and joined after the reduction.

A context eviction also passes through the second stage, in a cycle in which
no fence is in the first stage, so fences keep their timing. When a fence
holds the first stage while the resolve has its victim, dkt_ctx raises
``evict_pending`` for one cycle and dkt_sdn grants no fence in that cycle,
which leaves the first stage empty in the next. An eviction therefore waits
at most two cycles for the second stage, whatever the fence traffic. Because
``evict_pending`` is never high in two cycles in a row, fences still get at
least every other cycle.

Miss path
---------

A walk runs on one of 16 walker contexts. Each context holds the walk key,
written at start (modes and roots of both stages, the page, the VMID and
context indices), and the walk state, which the step pipeline rewrites. The
slices answer identity requests themselves, so no walk starts with both
stages bare. The contexts share one step pipeline that takes one event per
cycle, picked in rotation among the walkers that have one: a start, a
walk-cache answer or an R beat. The event is registered with its walker's
key, state and answer in the cycle it is picked, dkt_pte checks the PTE of an
R beat in the next cycle, and in the third the decide stage computes the next
state and the next request (VS walk cache, G-TLB, PTE read or end) and writes
both back. A walker has at most one event or request in flight, so its state
is never read by the pipeline while it is being written.

Each translated VS table address and the final guest page leave a record in
the walker's fill log, five at most. A VS table record also holds the OR of
the G bits of the VS pointers above its table, which its VS walk-cache entry
keeps, so a walk that starts from that entry is global when a skipped pointer
was. A walk that ends without a structural
fault and unpoisoned is queued for the commit unit, which writes the records
into the walk caches one at a time and then the combined entry into the L2.
The walker is freed when its result has been taken on ``done`` and its commit
has ended. The commit unit serves one walker at a time. It takes a walker in
one cycle, spends two on each record (whose walk-cache fills are offered
together) and two on the L2 fill, so a walk of n records commits in 3 + 2n
cycles and the L2 receives at most one fill every three cycles.

A walk serves every miss of its page that the scheduler attaches to it, and
the attached misses may differ in access type, privilege and the ``sum``,
``mxr`` and HLVX bits. Each request falls in one of twelve classes of the
VS-stage permission check, by its user rule (user mode, supervisor mode,
supervisor mode with ``sum`` for a load or store) and by the right it needs
(R, R or X, X, W with D). A miss slot keeps the class of its request in
``need_q`` and adds the class of every follower that joins it, and dkt_wsched
registers for each walker the OR of the ``slot_need`` masks of the slots that
it holds, two cycles behind an attach. dkt_walk passes the mask of the picked
walker into the step pipeline with its event. When a two-stage walk reads a
VS leaf that no class of the mask may use, the decide stage ends the walk
with ``FAULT_AT_VS_PERM``, so it reads no more than the VS walk, and the walk
commits nothing. Every slot of the result checks its own request against the
leaf's permissions and answers the page fault. A slot whose own check passes,
because it joined within about four cycles of the leaf's event or after it,
walks again with ``force_walk``. No fence caused that lookup, so
dkt_sdn_relookup does not count it.

A forced miss, of a walk again or of a G-stage replay, joins only a pending
entry (see Misses), because attached late to a running walk it could see that
walk end at the leaf again while its own check passes. The walker that takes
a pending entry counts the class of every miss in it from its start, long
before the VS leaf, so the walk continues past the leaf whenever the forced
slot's check passes. Without fences a slot therefore makes at most two walks,
its first (none when it hits in the L1 or the L2) and one forced walk.

Walk restart
------------

A kill or an address probe that matches a busy walker sets its poison bit.
An address probe matches at the walker's VS leaf size once the leaf has been
read, and before that at the size of the VS level the walk has reached. From
a start or a restart until its first step the walker is matched at its root
level, never at the levels or leaf size of the walk or attempt before it. The
first step records the epochs and clears the poison bit, because nothing has
been read yet. A fence in the cycle of that step keeps the bit set.

A poisoned walker starts over at its next PTE read: it drops a read it has not
issued, discards the beat of a read already outstanding, or stops when the
decide stage asks for a read. It then walks again from the root with an empty
fill log. Walk-cache lookups of a poisoned walker go on, because they read no
page-table memory. A poisoned walk that ends without another read answers
with ``no_fill`` set and commits nothing, and a commit in progress stops when
its walker is poisoned.

Each walker counts the restarts of its walk, up to RESTART_LIMIT (2), and the
count clears when the walker is freed. ``restart_hold_o`` is a register. It
rises in the cycle after the restart that brings a count to the limit and
stays high until the cycle in which no walker at the limit is busy any more.

The walker hold alone does not bound a miss. A miss slot that a fence marked
while its walk ran discards the result of that walk, even a clean one from a
walk restarted after the fence, and looks up again. The new lookup starts a
new walk with a count of zero if the L2 misses, and the walker hold drops when
the old walker is freed, so a steady stream of fences can keep the slot
relooking forever. dkt_sdn_relookup therefore watches the L2 request port of
every slice and counts, per miss slot, the lookups that carry the
``relookup`` bit of ``l2_req_t``. A slot sets that bit on the lookup that
follows a discard, which only a kill or an address probe that reaches the
slot causes. Its first lookup and its forced walks, for a G-stage replay or
a walk again after a VS permission end, are not counted. A slot that reaches
RESTART_LIMIT relookups raises the hold from the next cycle until the slot
is freed. A slot
that a walk result reaches while the walker hold is high keeps the hold up in
the same way, so the hold does not fall between the end of a walk at the limit
and the answer of its requests. The walker hold and the relookup hold together
drive ``restart_hold`` of dkt_sdn.

A walk result carries ``no_fill`` when its walker was poisoned at any time up
to and including the cycle in which the result is loaded into the done
register. A result without ``no_fill`` therefore comes from an attempt that no
covering fence reached before the result was presented. dkt_wsched takes
every result in the cycle in which it is presented, which dkt_top asserts.

RAMs and flops
--------------

.. list-table::
   :header-rows: 1

   * - Array
     - Organisation
     - Storage
   * - L2 bank (four)
     - 128 sets by 8 ways, one RAM per way of 122 bits
     - dkt_ram_sp, two fakeram7_128x64 per way
   * - G-TLB
     - 128 sets by 4 ways, one RAM per way of 104 bits
     - dkt_ram_sp, two fakeram7_128x64 per way
   * - L1 slice (eight), 1G array, VS walk cache, G walk cache, context
       tables, valid bits of every RAM
     - 64, 32, 64, 32, 64 plus 128 entries
     - flops

Epochs and floors
-----------------

Every epoch register has a used bit, a floor and a sweep snapshot. The used
bit is set by a fill note carrying the current value and cleared when the
epoch advances, and a fence on a register whose used bit is clear kills and
poisons without advancing. An advance that would make the epoch equal to its
floor blocks the fence. dkt_scrub copies every epoch into its snapshot when a
sweep starts and loads every floor from it when the sweep ends, 132 cycles
later when the arrays are idle.

Scrubber
--------

dkt_scrub sweeps the four L2 banks and the G-TLB in parallel and offers each
array one set at a time. It turns urgent while any epoch window is half used
or an eviction waits, which covers every fence parked on a floor. Each L2
bank and the G-TLB give every cycle of their RAM to one requester, in the
order below.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Order
     - Requester
   * - 1
     - A fill that has waited AGE_LIMIT (8) cycles, if the guard is open.
   * - 2
     - An urgent scrub set that has waited 8 cycles, if the guard is open.
   * - 3
     - A lookup that has waited 8 cycles, if the guard is open. Aged lookups
       of several slices take turns.
   * - 4
     - The oldest probe.
   * - 5
     - A fill, reading its set or writing its way.
   * - 6
     - A scrub set, if the scrubber is urgent or no lookup wants the RAM.
   * - 7
     - A lookup.

The guard closes for the cycle after every aged grant, so probes keep at
least half of the RAM cycles. While ``scrub_urgent`` is high, a set offered to
an array waits at most 11 cycles before it is accepted: 8 cycles of aging, a
closed guard cycle, one aged fill and a second closed guard cycle. An urgent
sweep of 128 sets therefore takes at most 128 x 12 + SCRUB_LATENCY + 1 cycles
from ``sweep_start`` to ``sweep_done``, whatever the lookup, fill and probe
traffic. An aged scrub set can hold the aged lookups back by one grant and one
closed guard cycle.

A sweep starts in the cycle after the previous one ends, also when no epoch
has moved since its snapshot, because dkt_scrub has no input that shows an
advance. An idle array therefore gives 128 of every 133 RAM cycles to scrub
reads, each of which reads every macro of the bank or of the G-TLB.

Shootdown tree
--------------

dkt_sdn_tree joins the fence unit to the up link and the two down links.
Each link has a receiver (dkt_sdn_link_rx), which buffers up to SDN_CREDITS
(4) request-class flits, and a sender (dkt_sdn_link_tx), which counts the
credits of each class. A broadcast fence granted from a core takes one of
SDN_TAGS (16) tags and waits in a queue of the same depth. The requests of
the instance and of its children are picked in rotation and sent up, and at
the root each pick becomes the next apply. An apply of another instance's
fence waits for the fence grant in a queue of APPLY_DEPTH (4). dkt_sdn_track
follows up to TRACK_DEPTH (32) applies in order and acks the oldest once its
local completion and the acks of every present child are in (a dkt_all_done
reduction). dkt_sdn_hold sends the restart hold of the subtree toward the
parent and that of the whole tree toward the children.

In dkt_sdn, a blocked fence waits in a park queue of PARK_DEPTH (4) entries,
and an applied fence waits for the probes it caused in one queue of
WAIT_DEPTH (8) for the L2 and one for the G-TLB.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Budget
     - Where it is set
   * - L1 hit
     - 2 cycles
     - slice stages 1 and 2
   * - L1 miss, L2 hit
     - 8 cycles (7 used)
     - lookup pipeline above
   * - Context fence
     - 2 cycles
     - fence pipeline above
   * - Cold nested 4K walk
     - 24 reads
     - 5 reads per VS level, 4 for the final page
   * - Warm walk
     - 1 read
     - VS walk cache gives the leaf table, G-TLB the final page
   * - Clock
     - 2.6 ns at the ASAP7 slow corner
     - syn/constraint.sdc
