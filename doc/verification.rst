Verification plan
=================

The block is verified against one transaction-level reference model, written
in C from the interface specification and reached over DPI. The model builds
the page tables, owns the memory image that the testbench's AXI slave serves,
computes two-stage translations with their faults, and keeps table versions,
so a response can be checked against every version that was current while its
request was in flight. The units with the hardest control also have
testbenches of their own, each with a behavioural model written from the
rules of its interface. The fence protocol is model-checked with rumur (see
the fence models document), and the library and four control units are
proved with SymbiYosys.

Every test runs under ``make test`` on a fixed seed, from random initial
register state (``--x-initial unique`` and ``+verilator+rand+reset+2``), with
every assertion enabled and a cycle watchdog. The seeds and plusargs of each
run are those of the ``tests`` file of its folder.

Top-level testbench
-------------------

The testbench in ``dv/tb`` drives eight core agents with random request
rates, random response backpressure and out-of-order matching by id, and an
AXI read slave with random latency, random AR and R backpressure, and SLVERR
and DECERR taken from the model's error map. The scoreboard checks every
response field against the model, and that every request is answered exactly
once within 4 x 24 x (M + 8) + 256 cycles, where M is the longest time from
address to data that the AXI slave is set up for (the rule monitors take M
from the run, see Interface rule monitors). This figure is far tighter than
the response bound of the interface specification at every M, and the
response bound in this plan means this figure.

Port checks
~~~~~~~~~~~

The env checks the following in every cycle of every test.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - Combinational paths
     - Three time units before the sample, ``core_resp_ready_i`` and
       ``axi_ar_ready_i`` are inverted for one unit, and no response or AR
       valid and no ready of an offered request may change. In the next unit
       every idle core offers an identity translation, and the ready of every
       offered translation must not change. The inputs are restored before
       the sample, so no clock edge sees them, but ``make coverage`` counts
       the logic that they evaluate.
   * - One fence per cycle
     - At most one fence is handshaken per cycle in an instance.
   * - Context fence admission
     - A waiting fence with rs1 x0 and without ``broadcast`` sees at most
       seven fences of other cores handshaken before its own, because every
       admission condition of such a fence also holds for any other core
       fence. Turns of the retry and of the tree's applies are not seen at
       the ports and are not counted.
   * - Ready after reset
     - Every ready output is low in the first cycle after reset.
   * - Short answers
     - An identity request, or one that fails the address checks,
       handshaken alone while no other request is outstanding, has its
       response valid at most 2 cycles later. The check is off in
       ``dv/tree``, where applies from other instances can keep an instance
       busy. l1_hit_rate and l1_hit_global require the same latency of every
       L1 hit in their measuring windows.
   * - Response bound
     - Holds in every cycle for every outstanding request. A cycle in which
       any core holds a response back is left out once, however many cores
       hold one.

The assertions on known outputs (``core_resp_known``, ``axi_ar_known`` and
``link_known``) use ``$isunknown``, which Verilator folds to zero because it
simulates two states. They cannot fail in ``dv/tb`` or ``dv/tree``, and known
outputs are checked only by the reset check of ``make gate`` in Icarus.

Fences in the model
~~~~~~~~~~~~~~~~~~~

Every table change made after the tables are sealed is recorded with the
fences that cover it. A fence enters the model at its request handshake,
with its instance, and again when its response is accepted. A translation is
checked against the newest tables first, then against older versions in
which every change that a fence binds on that request stays applied. When no
version matches, the check tries every mix of the free changes at the
entries that the walk reads, because each entry may show its old or new
value until a fence binds its change. A walk can therefore use a new VS leaf
together with a cached G-stage translation whose older change is still free.
A response that matches only a version that a bound fence replaced is
reported as a stale translation. Fence responses are sampled ahead of the
translation responses of the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Fence
     - Binds
   * - Context fence (rs1 x0, or any hfence.gvma)
     - Requests of its own instance handshaken two or more cycles after it.
   * - Parked context fence (reported blocked by dkt_ctx two cycles after
       its handshake)
     - Requests handshaken from its retry, otherwise from its answer. The
       retry is an applied status (``fence_status_valid_o`` without
       ``fence_blocked_o``) two cycles after a cycle with no core fence
       handshake. It binds every parked fence of the instance only when they
       all carry the same operands and no broadcast fence of another instance
       is open, because the status does not say which park entry or tree
       apply it belongs to.
   * - Every fence, address fences included
     - Every response accepted in or after the cycle in which its own
       response is accepted. This also covers the rule on old answers after
       retirement.

A fence covers a change in its scope. hfence.vvma and sfence.vma cover the
VS or host tables of their context. hfence.gvma covers the G-stage tables of
its VMID and also the VS leaf entries of that VMID, because every combined
translation of the VMID dies. An address form covers only leaf entries whose
page holds the fenced address, so the tests change non-leaf entries under
context fences only. The model takes an entry as global for a fence with an
ASID only from the entry's own G bit, so it would require the new answer for
a leaf below a VS pointer with G set, which the interface lets such a fence
keep. No test changes a table below a global pointer under such a fence, and
the model was not changed.

After a fence covering a changed page has been answered, the next access
must see the new tables. The directed fence tests also require that it reads
its leaf from memory, so an entry filled from a walk that started before the
fence is found whether or not the tables changed.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and check
   * - model
     - The model's self-test against translations worked by hand from the
       specification, cold-walk read counts included.
   * - smoke
     - One core, one translation of each mode.
   * - modes
     - Every mode combination (V=0 bare, Sv39, Sv48, and V=1 with VS bare,
       Sv39 or Sv48 over G bare, Sv39x4 or Sv48x4) with every leaf size at
       each stage.
   * - corners
     - About 85 directed cases: a G-stage fault on the implicit read of a VS
       PTE, a VS 1G leaf over G 4K pages giving a 4K combined entry, W
       without R, misaligned superpages, reserved PBMT, G leaves without U,
       GPAs beyond the x4 range, A clear, D clear on a store, SUM, MXR and
       HLVX.
   * - merge
     - Misses with different access types to one page from several cores.
   * - same_page
     - Four to eight misses to one cold page on consecutive cycles from one
       core, in eight contexts (nested, single-stage, superpage leaves over
       smaller G leaves). Each context is made current first by a walk that
       faults at an empty root entry and fills nothing. A monitor on the
       L1-to-L2 lookup port requires exactly one L2 lookup, the AXI slave the
       reads of the model's one cold walk, and the same burst again must be
       answered at L1-hit latency with no lookup and no read.
   * - asid_zero
     - Two pairs of VS page tables under one VMID, every table with ASID 0
       and its own root, map the same addresses to different guest pages.
       Core pairs send one address in both tables in the same cycle, cold and
       then warm with backpressure, so every slice switches between the
       tables. Each table must get its own answer.
   * - epoch_wrap
     - One VMID is fenced with hfence.vvma x0, x0 each time one of its walks
       has refilled, while every core keeps the L2 banks busy with lookups
       beyond its L1, cold walks and lookups of the fenced VM. On seed 2 one
       fence in four is hfence.gvma x0, vmid (seed 1 runs with
       ``+gvma_percent=0``). A monitor on the context-table ports counts
       epoch steps. The test runs until the VS epoch has wrapped four times,
       with every response and fence answered within the response bound.
   * - reset
     - Reset asserted in mid-traffic four times, then a request offered on
       every core in the first cycle after reset ends. Ready must stay low in
       that cycle, and the request must be answered.
   * - reset_walks
     - The same on cold pages only with memory latency 8 to 40 cycles,
       reset asserted eight times while at least eight reads are outstanding.
   * - random
     - Random translations with malformed PTEs and AXI errors (see Random
       traffic).
   * - l1_hit_rate
     - Lookups per cycle at L1 hit on eight cores, also with V alternating
       on every request.
   * - l1_hit_global
     - As l1_hit_rate with V alternating, with every leaf global in both the
       host and the guest context of each slice. 8 lookups per cycle are
       required.
   * - l2_hit_latency
     - L1-miss, L2-hit latency for each page size, with all native sizes
       present at addresses whose naive bank bits collide.
   * - walk_reads
     - Reads of cold walks, counted by the model from the tables: Sv48 over
       Sv48x4 4K (24), Sv39 over Sv39x4 4K, VS 2M over G 4K, VS 1G over G 2M,
       VS 512G over G 1G, VS 4K over G 1G, VS 64K over G 64K, and
       single-stage Sv48 4K and Sv39 2M. For every nested case but the 512G
       leaf, a warm walk to another leaf of the same leaf table on the same
       guest page must make exactly one read.
   * - walk_fill_kept
     - A 4K page is walked under Sv39 over Sv39x4 and Sv48 over Sv48x4,
       either beside a walk of its neighbour in the same leaf table (asked
       for by two other cores in the same cycle) or alone after the
       neighbour's walk has warmed the walk caches. Another core then looks
       the page up 0 to 40 cycles after the walk's response (in steps of 4
       beside the neighbour and 2 alone) or 200 cycles after it. A lookup
       that walks again is counted on a MEASURE line by delay, because the
       interface leaves the number of reads of a request free. A lookup 200
       cycles after the response that reads no memory must be answered
       within 8 cycles of its handshake.
   * - asid_fence_scope
     - One 4K page is mapped at the same address in four VS tables of one
       VMID (Sv48 over Sv48x4) and in four host tables (Sv48), each table
       with its own ASID and final page, beside a global page and, for the
       guest, the same page in a second VMID under the ASID of the first
       table. After the pages are walked, one ASID's leaf is changed and an
       sfence.vma with ``virt`` set, an hfence.vvma or an sfence.vma with
       ``virt`` clear names that page and ASID, and a second fence of the
       same form names the global page. Each table then looks both pages up
       on a core whose L1 160 lookups of a filler space have emptied, after
       a lookup of a third page has made its context current. The fenced
       ASID must read its leaf. A lookup of another ASID, of the global page
       or of the second VMID that walks again is counted on a MEASURE line
       with its reads and cycles, because the interface lets a fence remove
       translations outside its scope, and one that reads no memory must be
       answered within 8 cycles of its handshake.
   * - walk_fault_reads
     - Every entry that a cold 4K walk reads, in each nested mode pair, in
       host Sv39 and Sv48 and in VS-bare guests over Sv39x4 and Sv48x4, is
       made malformed (V clear, W without R, a reserved bit or PBMT 3) or
       answers SLVERR or DECERR, each in a space of its own. A load must get
       the model's fault, and a store on another core then walks again. Both
       walks must read exactly the entries of the model's walk, in its order,
       up to the faulting one. An entry read more than once in a walk (a
       G-stage pointer shared by the VS tables) is faulted where it is first
       read, so 15 of the 24 reads of Sv48 over Sv48x4 are covered.
   * - walk_fault_order
     - Two faults in one cold walk for each nested mode pair, where the one
       earlier in walk order must be answered: a VS-stage permission fault
       over an invalid final G leaf, an erring final G leaf, a final address
       beyond the x4 range or a failing G-stage permission, a G-stage
       permission fault on the implicit read of the VS leaf table over a
       read-only VS leaf, a G leaf without U behind an invalid VS root entry,
       and a DECERR on a final G pointer over a G leaf without R. Each walk
       must read exactly the entries of the model's walk up to the reported
       fault, and a structural fault must be walked again by the next
       request.
   * - walk_fault_merge
     - A load and a store to one cold 4K page whose VS leaf lacks W, in each
       nested mode pair, outstanding together: back to back on one core in
       either order, from two cores in one cycle in either order, the store
       first with the load 4 or 16 cycles later, after 4 reads of the walk or
       once the walk reads the VS leaf, and the load first with the store 4
       cycles later. The store must get the store page fault (cause 15) and
       the load the model's translation. A store and a load from other cores
       follow. Merged misses may share a walk, so reads are not counted.
   * - global_path
     - Three 4K pages share a leaf table below a VS pointer entry (S entry on
       the host) with G set, and are mapped alike under a second ASID. G is set
       on the level-1 pointer, or on the root pointer only, which lies one
       (Sv39) or two (Sv48) levels above the level-1 pointer. The first ASID
       walks one page cold and the other two from the walk caches, and the
       second ASID then looks up the cold page and one cached page from cores
       that never held them. An address fence of the first ASID (hfence.vvma in
       a guest, sfence.vma with V clear on the host) is then made on the cold
       page and on the third page, and the second ASID looks up both from cores
       that never held them. Every lookup before the fences must be served by
       the global L2 entry without a memory read. The reads of the two lookups
       after them are given on MEASURE lines only, because a fence may remove
       translations outside its scope. The level-1 form runs in a guest (Sv48 over
       Sv48x4) and on the host (Sv48), and the root form also under Sv39 over
       Sv39x4 and host Sv39.
   * - l1_replace_virt
     - Four slices are filled with 64 host pages each, one walk at a time.
       The same addresses, mapped in a guest context to other pages and held
       in the L2, are then translated with V set, twelve requests of each
       page in a row, so that each L2-hit refill replaces the host entry of
       the address being looked up. Every answer must be the guest
       translation.
   * - perm_mix
     - Eight cores send bursts of translations to one page of a small set,
       in four VMs (Sv48 over Sv48x4, Sv39 over Sv39x4, Sv39 over Sv48x4 and
       Sv48 over Sv39x4, with two or three ASIDs each and a VS-bare context
       in two of them) and in three host contexts (Sv48). A burst is three
       to six requests back to back on one core, or one to three on each of
       two to eight cores from one cycle, with loads, stores, fetches and
       HLVX, S and U mode, SUM, MXR and VMXR drawn freely. The VS leaves are
       read-only, execute-only, RX, RW with D clear or set, or RWX, with U
       set or clear. Some final pages have no G leaf or a restricted one,
       and one leaf table of each VM faults on its implicit read. A leaf
       table and a directory entry have G set on the pointer above them and
       are mapped alike in every ASID of their group, and a private region
       is mapped differently in each. More than half of the bursts follow a
       fence that removes the page, so that their requests miss together.
       About every sixth burst a VS or G leaf changes under a covering
       fence, in every ASID and without an ASID in the fence for a global
       page. Random fences of every form and five memory latency profiles
       are mixed in. The outcomes are printed by exception code, and the
       test fails unless some burst was taken in one cycle on two cores,
       some back to back on one core, and some had a VS page fault and a
       request that passed the VS check walked together. Seed 44 is listed
       because it stopped on the assertion PendingKeyUnique on commit
       f56fcd2, whose merge let a forced and an unforced miss of one page
       lead apart in one cycle.
   * - walk_again_repeat
     - Sv39 over Sv39x4 with one VM and one ASID. In a 2 MiB region the even
       4K pages have VS leaves without W, and the odd pages with VA bit 16
       clear, which lie in another L2 bank, allow every access. The odd pages
       are walked once to warm the walk caches. Cores 0, 2 and 4 to 7 then
       each keep eight loads of odd pages outstanding, so that the lookups
       of core 2 wait at the L2 front. Each round loads a fresh even page on
       core 2 while cores 1 and 3 store to it and send the store again after
       each page fault until the load is answered. No fence is sent. In 128
       rounds memory answers in 5 cycles, the stores are offered 12 cycles
       after the load and offered again 1 to 5 cycles after each fault. In 128
       more the latency (3 to 8 cycles), the load's offer (12 cycles before
       to 28 cycles after the stores) and one resend delay (1 to 5 cycles
       after the fault) are drawn for each round. Every lookup with ``force_walk`` on the
       L1-to-L2 request port is charged to each translation of its core and
       page that is outstanding in its cycle. The test fails when a
       translation is charged more than one of them, when a forced lookup
       finds no translation of its page outstanding on its core, or when no
       load of the fixed rounds, or none of the drawn ones, makes one. The counts of the two sets of rounds are printed on
       MEASURE lines (``walk_again_repeat_fixed_*`` for the fixed timing,
       ``walk_again_repeat_sweep_*`` for the drawn one). A round meets a
       store walk when a forced lookup of the load comes no earlier than the
       AXI address of another walker's read of the page's VS leaf and no more
       than two cycles after its data, the earliest cycle in which that walk
       can end. Each round that meets one is logged, and the test fails when
       no round of the fixed timing does.
   * - walk_again_replay
     - The region and traffic of walk_again_repeat, with even pages whose VS
       leaf has R and X but not W and whose G leaf has X and U only, so a
       fetch translates, a store faults at the VS leaf (cause 15) and a load
       in the G stage (cause 21). Eight more regions, whose even pages fall
       in the L2 bank of the race, are mapped with every right. Each round
       fetches a fresh even page with VA bit 16 clear (one page to an L2 set)
       on core 2, which fills its L1, and then evicts the page from the L2
       with loads of sixteen pages of its set from cores 4 to 7. The load of
       core 2 then hits in its L1 and replays in the G stage while cores 1
       and 3 store to the page as in walk_again_repeat, over 64 rounds at the
       fixed timing and 64 drawn. The checks are those of walk_again_repeat.
       The test also fails when no load's first lookup was forced, or when
       the VS leaf was read only once in every round, which means that no
       store walked the page beside the load.
   * - hold_one_fence
     - Under Sv48 over Sv48x4, a VS leaf with R and X but not W and a G leaf
       of the final page with X and U only. Core 0 fetches the page cold,
       core 1 stores to it (cause 15 at the VS leaf) and core 2 loads from it
       (cause 21 with the final gpa) after the store's walk reads the VS
       leaf, so that the load makes a forced walk for its G-stage fault. One
       hfence.vvma of the page from core 3 meets that walk 11 cycles after it
       reads the VS leaf. The case with 22-cycle memory, the load 38 cycles
       and the fence 85 cycles after the fetch's answer runs first, and then
       59 cases with memory latency drawn from 20 to 49 and the load 0 to 35
       cycles after the store's leaf read. The restart hold must stay low
       throughout, and unrelated sfence.vma offered by core 0 every 20 or so
       cycles until the load is answered must be taken within 13 cycles. A
       case counts as reaching the state when the load was still outstanding
       at the fence's take-effect with its forced lookup made, and looked up
       again after it, and the test fails if none does.
   * - hold_fences
     - The same tables at memory latencies of 20, 33 and 49 cycles, with a
       cold load and with a load that makes a forced walk as above.
       Covering fences follow one another until the load is answered. The
       hold must rise once, never before the load is taken, fall within 4
       cycles of the answer, and no core fence may be taken while it is
       high.
   * - global_bare
     - Sixteen global 4K VS leaves of an Sv39 context over Sv48x4, whose
       addresses are also guest-physical pages of the same VMID. Each page is
       translated in the Sv39 context, which fills the slice and the L2 with
       the global entry, then in the VMID's VS-bare context on the same core
       and on another core. The VS-bare requests must get the G-stage
       translation of the address.
   * - fence_take_effect
     - Every fence form (each hfence.gvma and hfence.vvma form, sfence.vma
       with V set and clear, broadcast forms) after a leaf change, with
       lookups of the page on seven cores handshaken in every cycle around
       the fence. A context fence fails when a lookup at t+2 or later sees
       the old leaf. The take-effect cycle of each form is printed.
   * - fence_sweep
     - An address fence and a context fence handshaken in every cycle of an
       L2-hit refill and around the last read of a walk. The next access must
       read the leaf from memory and see the new tables. The L2-hit passes
       use a page walked by another core 20 cycles before, and an unfenced
       pass of each form must hit. A fence handshaken before the hit has
       reached the core may remove the page first, and that access then
       walks, which the interface allows. From 8 cycles after the request
       (the L2-hit limit) the access must hit, and each form must have a pass
       that hits with its fence handshaken before the answer.
   * - fence_burst
     - 512 hfence.gvma gpa on one VMID, each after a fill that sets the used
       bit, with hfence.gvma vmid on another VMID every eighth fence and L2
       lookups on every core throughout. The largest take-effect and answer
       time of each VMID's fences are printed.
   * - fence_all_cores
     - All eight cores send a context fence on their own VMID in the same
       cycle, followed by lookups. Each fence is measured from its own
       handshake.
   * - fence_x0_all_cores
     - All eight cores, each with its own VM and host context, send a fence
       with x0 as rs1 or rs2 in the same cycle with four lookups of the
       changed page behind it. First all cores send the same form, for 14
       forms (hfence.gvma and hfence.vvma with x0, sfence.vma with V set and
       clear, two broadcast forms), then every core a different form.
       Context forms must take effect from t+2 of their own handshake, and
       the model binds each change from the first fence that covers it,
       whichever core sent it.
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
       seven cores look up other pages of that region in the L2. A lookup
       past the response bound fails, and the worst latency is printed.
   * - fence_region
     - Address fences from core 0 (hfence.vvma and sfence.vma, with and
       without ASID) while cores 1 to 7 look up each 4K page of one 2M region
       of each context once, half of them L2 hits and half walks. The fenced
       pages lie in another 1 GiB region of the Sv39-over-Sv39x4 guest and of
       the host Sv39 context, and in another 512 GiB region of the
       Sv48-over-Sv48x4 guest. The test fails when a core makes more L2
       lookups than translations, when the relookup unit counts a relookup or
       raises the restart hold, or when fewer than 200 fences take effect
       while a lookup of their context is outstanding.
   * - fence_random
     - Random traffic over a world that the model builds (the host in bare,
       Sv39 and Sv48 and eight VMs, 40 mappings per space and 4 pages per
       mapping, 5% malformed entries, 1% error responses), with fences of
       every form and broadcast bit on every core, and a leaf change (VS,
       host or G) every 40 requests, each covered by a fence before the next
       change. 20,000 requests on seeds 1 and 2 and 100,000 on seed 3. Seed
       32 runs 5,000 requests with a fence in 25% of them and a leaf change
       every 8 requests.
   * - fence_fill_race
     - Sixteen fence forms (every hfence.gvma and hfence.vvma operand form,
       sfence.vma in two forms with V set and four with V clear, and two
       broadcast forms), each handshaken in every cycle from 2 cycles before
       the walk reads the changed leaf to 32 cycles after the walk is
       answered. hfence.gvma changes the G leaf, every other form the VS or
       host leaf. The leaf changes once the walker has read it, or just
       before the fence when the fence comes first. Each pass starts with the
       form itself, so a context form leaves the walk's own fill as the only
       one carrying the current epoch. Every form is swept once more with a
       neighbour page looked up first. For context forms that lookup walks,
       which sets the used bit and warms the walk caches, and for address
       forms it hits in the L2, so the second sweep repeats the cold walk. An
       unfenced pass must find the page in the L2 for a lookup handshaken 24
       cycles after the answer. The next access on the walking core must read
       the changed leaf, unless a walk read it two or more cycles after the
       fence, and must see the new tables. Seeds 1 to 8 take two forms each.
   * - fence_fill_size
     - The sweep of fence_fill_race over 2M pages, whose combined entries go
       to the L2 banks, and with ``+huge`` over 1G pages, which go to the 1G
       array. Each swept page and its neighbour are a VS leaf of that size over
       a G leaf of the same size, or a host leaf, at random addresses, so the
       2M entries fall in the banks at random. Seeds 1 to 8 take the forms two
       at a time on 2M pages, and seeds 11 to 18 on 1G pages. 64K pages are
       left out, because the sweep changes one leaf entry, and software must
       keep the 16 entries of a Svnapot range identical.
   * - fence_walk_cache
     - A 4K page and its neighbour in one leaf table, under Sv48 over Sv48x4
       and host Sv48, or Sv39 over Sv39x4 and host Sv39 with ``+sv39``. The
       leaf table is copied to a spare page with both leaves changed, and the
       path is moved onto the copy. For hfence.vvma x0 with and without an
       ASID, sfence.vma x0 with V set and an ASID, and a broadcast hfence.vvma
       x0 with an ASID, the VS level-1 pointer is moved. For hfence.gvma in
       its four operand forms and a broadcast hfence.gvma with an address and
       a VMID, the G leaf of the leaf table's guest-physical page is moved, and
       the address forms name that page. For sfence.vma x0 with V clear, with
       and without an ASID, the host level-1 pointer is moved. The move lands
       once the walk has read the moved entry, or two cycles before the fence
       handshake when that is earlier. Each pass clears the walk caches of the
       space with a wider fence of the same kind and fences with the form
       itself, so the walk of the page reads the moved entry from memory. The
       fence is handshaken in a cycle from 2 cycles before that read to 24
       cycles after the answer of an unfenced walk. The neighbour, not looked
       up since the clean-up, is then translated on another core and must read
       its leaf in the copy, and both pages must see the change. Every form
       must have a pass in which the walk had made all the reads of the
       unfenced walk by the take-effect cycle of the fence and had not yet
       reached the answer time of that walk. Seeds 1 to 4 take the forms three
       at a time, and seeds 5 to 8 do the same with ``+sv39``.
   * - fence_fill_wait
     - Four cores keep the walked page's 4K bank busy with L2 hits of another
       VM (pages of the same 2M region that share VA bits 16 and 12). On seed
       2 a fifth core adds address fences of a third VM on those pages, whose
       probes go ahead of fills. A fence of the walked VM (hfence.gvma x0 and
       gpa with a VMID, hfence.vvma x0 and va, each with and without an ASID)
       follows a clean-up by the same form, so the context epoch it names is
       unused. It is handshaken in every cycle from 8 cycles before the
       walk's leaf read to 40 cycles after its answer, after a change of the
       leaf. The page is then translated on the walking core and on a core
       that never held it, and both must see the new leaf.
   * - fence_walk_end
     - hfence.vvma va, asid handshaken in every cycle from 4 cycles before
       the last read of a walk to 40 cycles after it, after a change of the
       walked leaf. The leaf is a 4K leaf fenced at the walked page, or a VS
       2M leaf over G-stage 4K pages fenced at another page of the leaf. The
       walked page is then translated on the walking core and on a core that
       never held it, and both must see the new leaf.
   * - fence_inner_page
     - A combined entry smaller than its VS leaf (VS 2M, 1G and 512G leaves
       over G-stage 4K, 64K and 1G pages, Sv39 and Sv48, and a host Sv48 512G
       leaf) is filled into one core's L1 and into the L2. The leaf changes,
       and an address fence from that core names another combined page of the
       same leaf, at five places in the leaf, in six guest forms (hfence.vvma
       and sfence.vma with V set, hfence.vvma with V clear, each with and
       without an ASID) or the two host forms. The page is then translated on
       the fencing core and on a core that never held it, and both must see
       the new leaf. The same check follows a fence handshaken in every cycle
       from 6 cycles before to 40 cycles after the answer of a walk with cold
       walk caches, alone and with cold walks of six other VMs ending just
       ahead of it, so that its commit waits behind theirs.
   * - fence_probe_guard
     - The page's old translation is held in the L1 of one core and in the
       L2, where a lookup from another core must hit it, and its VS leaf then
       changes. Five cores send host lookups to the page's bank, so that aged
       lookups take every other bank cycle, and a sixth streams address
       fences of another VM on the same pages, so that the probe queue stays
       as full as ``probe_ready`` lets it be. An hfence.vvma for the page is
       then offered. The fencing core looks the page up in the cycle after
       its handshake, and a cold core offers a lookup from 12 cycles before to
       7 cycles after the fence offer, over 160 passes that start the fence
       one cycle later each time. A monitor on each L2 bank follows the probe
       ring and counts lookups of the page that the bank grants before taking
       a covering probe while an entry of the page that hit there has not
       been removed. Such a lookup handshaken at dkt_l2 after the probe was
       issued must miss. At least one such miss is required, and in the 4K
       run at least one of a lookup made after the probe was issued
       (``fence_probe_guard_bank_guarded_before`` and ``_after``). A monitor
       on the ports of dkt_l2 flags a hit of the page for a lookup made after
       its probe was issued while that probe is still queued. Once the fence
       is answered, every core that held or looked up the page and a core
       that never held it must see the new leaf. Seed 3 (``+superpage``) uses
       a 4K page inside a 2M VS leaf over a 2M G leaf, so the guarded entry
       is 2M, and the busy pages are 4K pages of other 2M regions whose
       entries share the bank of the 2M entry.
   * - fence_reset
     - Cold walks on every core with reads outstanding, then a fence of every
       core (context, address and broadcast forms) over a changed leaf with
       lookups behind it. Reset is asserted inside cycle t+1 to t+12 of the
       first fence handshake. Every core offers a fence and a translation
       from the first cycle after reset (even cores the fence first). Ready
       must stay low in that cycle, every request must be answered, and each
       translation must read its changed leaf and see the current tables.
   * - fence_stall
     - Sixteen local fence forms (every hfence.gvma and hfence.vvma operand
       form, sfence.vma with V set and clear, and two broadcast forms), each
       on its own page after a change of the leaf that the form orders. Each
       form is fenced once with the block idle. It is fenced again while core
       2 holds an old L1-hit response of the page and core 3 one that the form
       does not cover, for 300 cycles or, for every fourth form, until the
       fence's response bound has passed, while cores 4 to 6 look the page up
       and core 7 fences another VM. Then the fencing core holds its own port
       for 400 cycles with nothing ahead of its fence, and four forms are held
       past the bound behind a covered response of the fencing core. Last,
       every core toggles its ready in every cycle while seven cores look the
       page up around the fence, and a context form must take effect by t+2.
       See Held responses.
   * - fence_stall_random
     - The traffic, fences and leaf changes of fence_random (20,000
       requests) in phases of 500 to 4,000 cycles. In each phase up to three
       cores hold their responses back, at a ready rate of 5% to 60%,
       toggling in every cycle, in low stretches of 50 to 1,500 cycles with up
       to 200 ready cycles between, or, in 5% of choices, past the response
       bound.
   * - fence_held
     - One core holds a translation response back (ready low) while another
       core fences, and the fence is handshaken a few cycles before the cycle
       in which that response became valid, in that cycle, or one or two
       cycles after it. The handshake-to-valid time is first measured on a
       lookup in the same state, and each offset from -2 to 2 must be met
       within three passes. The held response is an L1 hit, an L2 hit, a
       1G-array hit or a walk of a page whose leaf changes first (for a walk,
       just after its leaf read or 3 cycles before the fence handshake,
       whichever is earlier). Seeds 1 to 4 (``+group=0`` to ``3``) take every
       operand form of hfence.gvma, hfence.vvma and sfence.vma with V set
       over Sv39x4, hfence.gvma with VMID 0 or a GPA for a guest with a bare
       G stage, and the four host sfence.vma forms, local on seeds 1 and 2
       and broadcast on seeds 3 and 4, on L1 hits of 4K pages at offsets -4
       to 2. Seed 5 takes 4K, 64K, 2M and 1G pages over an active G stage,
       and seed 6 the same over a bare G stage and for the host, from every
       source at offsets -3 to 2. A covered response valid by t+2 must be
       accepted before the fence's response becomes valid, an old one must be
       accepted before the fence's response is, and the page must then show
       the change on the holding, fencing and warming cores. Seed 7
       (``+group=6``) holds a response that the fence does not cover
       (another VMID, ASID or page, the host, or an identity answer), where
       only the model's answer and the response bound counted from the
       release are checked.
   * - bank_storm
     - Every core works on the even 4K pages of one 2M region in eight
       contexts (two host, five guest over Sv48x4 or Sv39x4 with one of them
       VS-bare, and one guest with a bare G stage), so lookups, walk fills and
       fence probes all meet in one L2 bank. No leaf is global. The G leaves
       are 4K, 2M or 1G, 3% of entries are malformed and 0.5% of entry
       addresses answer with an error. 4% of requests are fences of every
       form (12% on seed 3), 20% of them broadcast, and address fences mostly
       name a page that a core has just asked for. Every 60 requests (20 on
       seed 3) a VS, host or G leaf changes with a covering fence. Rates
       change every 256 to 2,048 cycles. A quarter of the periods offer a
       request on every core in every cycle, and about a third of the cores
       accept responses in only 5% to 30% of cycles. Memory answers each read
       in 1 to 24 cycles. Reset is asserted in mid-traffic three times (eight
       on seed 4, none on seed 2), with a request offered on every core
       through the reset and in the first cycle after it, and a covering
       fence lost in a reset is sent again. Every request must be answered
       once unless a reset dropped it. 30,000 requests, 40,000 on seed 2.
   * - context_evict_stream
     - Core 0 switches through 162 contexts over 72 VMIDs (72 guests with two
       ASIDs each, Sv39 or Sv48 over Sv39x4 or Sv48x4, and 18 host address
       spaces) and translates three pages in each, answered before it
       switches again, so that once the tables are full every switch needs an
       eviction. The first pass runs without fences. In the next two, cores 1
       to 7 fence their own VMs without pause, with two fences queued on each
       (sfence.vma with V set and rs1 x0, with and without an ASID,
       hfence.vvma x0, x0, and sfence.vma with a VA and an ASID). Seeds 3 and
       4 (``+gvma=1``) send hfence.gvma x0 and hfence.gvma gpa instead, each
       naming one of the seven stream VMIDs. No fence covers a context of
       core 0, so every translation must match the model within the response
       bound, which does not grow. Memory answers in 2 to 6 cycles. The worst
       latency of core 0 with and without the stream and the fences
       handshaken per cycle are printed.
   * - meet_core_order
     - Core 0 asks for six pages whose leaves answer each access type
       differently, in the same order and with the same fields in six cold
       passes, while cores 1 and 2 ask for the same pages with random fields
       in another order in each pass. Core 0's answers must be the same in
       every pass.
   * - meet_id_reuse
     - Cores 0 to 3 offer a new request (an L1 hit, a walk or a fence) with
       the id of the response that the core accepts in that cycle. At least
       200 such requests must be taken in that same cycle, and a fence must
       be on either side of at least one such offer.
   * - meet_address_answer
     - Five address forms (hfence.vvma and sfence.vma with V set and clear,
       with and without an ASID) on a changed page held by every L1 and the
       L2. Cores 1 to 7 look the page up in every cycle until 6 cycles after
       the fence's response is accepted, and the fencing core once in the
       cycle after, which holds the response back for 0, 3 and 25 cycles.
       Every lookup handshaken after the acceptance must see the change, and
       one must be handshaken in the next cycle.
   * - meet_error_restart
     - An SLVERR or DECERR on the VS leaf, the G leaf of the final address or
       the VS level-2 entry of a cold nested walk. Three requests made in one
       cycle must all get the access fault, and the next request must read
       the entry again. Then the error is taken away just after the failing
       read is issued on 30-cycle memory, and a covering fence (hfence.vvma
       x0 with an ASID, hfence.vvma va, hfence.gvma gpa) is handshaken in the
       next cycle. The walk must read the entry again and translate.
   * - meet_reset_empty
     - A 4K nested page, a 1G nested page and a host page are held by every
       L1, the L2, the 1G array and the walk caches. Their leaves change
       without a fence, and reset is asserted while cold walks and an address
       fence are in flight. Each page is then translated once and must read
       its leaf, see the change and make exactly the reads of the model's
       cold walk.
   * - meet_context_evict
     - 72 VS-bare guests and 64 host address spaces, one page each, so that
       the VMID and context tables overflow. Cores 0 to 5 ask for a different
       space on every request while core 7 sends 16 context fences on another
       VM (hfence.vvma x0 with and without an ASID, hfence.gvma x0 with its
       VMID, sfence.vma x0, x0 with V set), each after a change of its leaf,
       with lookups of that VM's page on core 6 from t-3 to t+8. Each fence
       must take effect by t+2, a lookup before it must see the old leaf, and
       the VMID epochs must step more than twice as often as the fences alone
       can make them.
   * - meet_gvma_vs
     - An Sv39 guest over Sv39x4. A VS leaf of a page that every core holds
       changes (W), and hfence.gvma x0, x0, hfence.gvma x0 with the VMID and
       hfence.gvma with the VMID and an unrelated guest-physical page are
       handshaken among lookups of the page on seven cores from t-3. Every
       lookup from t+2 on must see the change. A VS level-1 pointer is then
       moved to another leaf table under hfence.gvma x0 with the VMID, which
       leaves that change free, and the answers after the fence are counted
       before an hfence.vvma binds it.
   * - meet_vmid_roots
     - Two Sv48x4 G-stage tables under one VMID, each with its own root, a
       VS-bare context and an Sv48 context of its own ASID. The VS roots of
       both contexts sit at one guest-physical page, which each G-stage root
       maps to its own host page, and 16 guest-physical pages are mapped to
       different host pages under the two roots. Two Sv48 host tables share
       one ASID and map 16 addresses to different pages. Each page is asked
       for under both roots, one after the other and in the same cycle, and
       every answer must be that of its own root.
   * - meet_fence_read
     - A cold nested walk, and an hfence.gvma x0 of its VMID sent while the
       walk's read is stalled on AR (``axi_ar_ready_i`` low), while the beat
       of its first, second or third read is outstanding, and in the cycles
       in which that beat arrives and the next read is formed. A read formed
       in t+2 is still offered in t+3, because of the AR register after the
       decide stage, so the first read offered after t+3 must be the walk's
       first read again, under the same id.
   * - meet_fill_set
     - 256 random 4K pages and 32 1G pages of host Sv39 spaces are filled
       from one core and looked up from another, where any memory read means
       that a fill took a live entry while an invalid one was free. A second
       round does the same after context fences have killed every entry of
       the first, so the fills must take dead or swept entries.
   * - floor_park
     - Cores 0 to 2 send address fences of one VM (hfence.vvma with a VA and
       its ASID, up to 8 outstanding on each core) to 64 pages whose VA bits
       16 and 12 are clear, so one 4K bank takes a probe nearly every cycle.
       The probes hold back every scrub set of that bank that is not urgent
       and make every urgent one wait for its age. Core 7 sends hfence.vvma
       x0 with ASID 0 to a second VM, whose VS stage is bare and whose
       G-stage leaves stay in the G-TLB, so its walks read no memory. Two
       cycles after each such fence, cores 3 and 4 each look up a page of
       that VM in another bank, and the next fence follows the first answer,
       so nearly every fence advances the context epoch. Cores 5 and 6
       measure context fences of a third VM (hfence.vvma x0 with its ASID and
       hfence.gvma x0 with its VMID, in turn) after a leaf change. Monitors
       on the ports of dkt_ctx count epoch steps, blocked statuses and sweeps
       (``sweep_start_i`` to ``sweep_done_i``). The test stops once two
       fences of the second VM have been parked and answered, or after 4,000
       fences, and fails when no fence was parked, when a fence of the third
       VM takes effect later than t+2, or when none of them is handshaken and
       answered while a fence is parked. Memory answers in 1 or 2 cycles.
   * - floor_note_park
     - The VMs, the address fence stream and the third VM's fences of
       floor_park, with the fences of the second VM timed by a monitor of the
       L2 fill notes at dkt_ctx. After two sweeps without such a fence, a
       burst of about 600 follows. Each fence is handshaken as soon as a note
       of the current context epoch has been seen after the status of the
       fence before it, and cores 3 and 4 each look up a page of that VM in
       its status cycle. Every eighth fence is followed at once by a second
       one. A fence after a note must step the epoch by exactly one at t+2,
       and a fence with no note since the last advance must leave it. A note
       in the status cycle of an advancing fence decides nothing. The test
       stops after 3,000 fences or two parked ones, and fails when no fence
       was parked, when a parked fence is answered later than the response
       bound, or when no fence of the third VM is handshaken and answered
       while a fence is parked.

Random traffic
~~~~~~~~~~~~~~

The random test builds its own world through the model: the host in bare,
Sv39 and Sv48, and eight VMs whose G stage is Sv39x4, Sv48x4 or bare, each
with four VS tables (bare, Sv39, Sv48, Sv39), 40 mappings per space and 4
target pages per mapping. The model then makes 5% of all table entries
malformed (pointers and leaves of both stages), and a fixed share of entry
addresses answer SLVERR or DECERR on every read. A walk that ends in an
access fault fills nothing, so an erring page is walked again on each
request, and the share of reads answered with an error is higher than the
share of addresses. The testbench records the leaf bits of every target
before the corruption and picks the access fields against them.

================  ==========  ================================
Seed              Requests    Entry addresses with an error
================  ==========  ================================
1                 200,000     0.2% (the default, about 1% of reads)
2                 200,000     1%
5, 108            20,000      0.2%
23                20,000      5%
================  ==========  ================================

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Choice
     - Mix
   * - Request kind
     - 1% identity (1 in 10 with a high address bit), 3% unmapped or
       non-canonical addresses in the core's current contexts, 96% target
       pages.
   * - Contexts
     - Each core runs one guest and one host context at a time, and
       neighbouring cores start on the same guest context. 75% of target
       requests use the guest context (V=1). A core moves one of them to
       another space on 1 request in 2,000, and 1% of target requests go to
       a page of any space.
   * - Page reuse
     - Each core keeps 24 recent pages per context and picks one of them 85%
       of the time, otherwise another target page of the same context.
   * - Access fields
     - 94% of target requests take an access type (load 55, store 30, fetch
       15 by weight) that both leaves allow, with privilege, SUM, MXR and
       vsstatus.MXR set to pass, and HLVX on 5% of permitted V=1 loads. The
       other 6%, and targets whose leaves allow nothing, take random fields.
   * - VS and single-stage leaves
     - 4K 45%, 64K 15%, 2M 25%, 1G 10%, 512G 5% (Sv48 only). RWX with A and
       D 70%, RW 10%, RX without D 8%, execute-only 5%, RW with D clear 4%,
       read-only 3%. U on 40%, G on 5%, PBMT NC or IO on 20%.
   * - G leaves
     - 4K 40%, 64K 15%, 2M 25%, 1G 15%, 512G 5% (Sv48x4 only), the largest
       that fits the guest-physical layout. RWXU with A and D 80%, R or RW
       8%, RX 6%, execute-only 3%, RW with D clear 3%. PBMT as above.

A global translation serves every context of its VMID (every host context
when V is clear). A VS leaf therefore keeps its G bit only where no other
space of its VMID, or no other host space, maps a page in its range, and an
unmapped request that falls in another space's global range is sent to its
target page instead. Otherwise the model's answer would not be the only
legal one.

The mix is chosen so that most requests translate and fills, L2 hits,
merges and refills are exercised as much as the fault paths. The test prints
the measured outcome mix. A response counts as answered within 2 cycles when
it became valid within 2 cycles of its request, not counting cycles in which
the core held back an earlier response. Measured by
``make test UNIT=dv/tb TEST=random`` on seed 1:

=========================================  ================  ============
Outcome                                    Requests          Share
=========================================  ================  ============
OK                                         128,699           64.3%
Page fault                                 28,536            14.3%
Guest-page fault (on a VS-stage entry)     34,706 (22,006)   17.4% (11.0%)
Access fault                               8,059             4.0%
Answered within 2 cycles                   59,617            29.8%
Answered within 8 cycles                   90,172            45.1%
=========================================  ================  ============

On that seed 329 of 6,687 table entries (4.9%) are malformed, and 4,139 of
117,612 reads (3.5%) are answered with an error. Seed 5 translates 75.2%.

Forced walks
~~~~~~~~~~~~

Without fences a translation makes at most one lookup with ``force_walk``,
a G-stage replay of an L1 or L2 hit or a walk again after a walk that ended
at its VS leaf. walk_again_repeat and walk_again_replay count these lookups
on the L1-to-L2 request port (``tb_probe::l2_request``, called by
``dv/tb/tb_l2_req_monitor.sv``). The runs below were made on seeds 1 and 2,
each with one load a round in 128 fixed and 128 drawn rounds of
walk_again_repeat, or 64 of each in walk_again_replay.

Every dv/tb test also checks the rule for all of its traffic
(``dv/tb/tb_forced_monitor.sv``, bound into dkt_top). A forced lookup is
charged to every translation of its core and page that was accepted before
it and not yet answered, because the followers of a miss slot share its
lookups, and the charges are counted per life of the miss slot, which starts
again at every lookup without ``force_walk`` and at every relookup. A
translation that no fence or reset met, counted from two cycles before its
handshake to its response, fails the test when one slot life charged it more
than once. A forced lookup that no outstanding translation of its page can
own is an error too. The monitor prints its counts on a ``[rules] forced
lookups`` line. The run of random seed 5 checked 20,000 translations with 29 forced
lookups, perm_mix seed 1 checked 3,114 of 20,586 (the others met a fence)
with 137 forced lookups, and walk_again_repeat seed 1 checked 62,172 with 64,
each at most one a slot life.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Test and RTL
     - Result
     - Loads with forced lookups
   * - walk_again_repeat, commit 674701a
     - fail
     - 11 translations over the limit on each seed. 8 and 9 loads of the
       fixed rounds and 3 and 2 of the drawn ones were forced twice or more,
       one load up to 4 times.
   * - walk_again_replay, commit 674701a
     - fail
     - 23 translations over the limit on each seed. 11 and 13 loads of the
       fixed rounds and 12 and 10 of the drawn ones were forced twice or
       more, one load up to 3 times.
   * - walk_again_repeat, commit f56fcd2
     - pass
     - 39 and 46 loads of the fixed rounds and 25 and 18 of the drawn ones
       were forced once, none twice.
   * - walk_again_repeat, commit 989a334
     - pass
     - 39 and 46 loads of the fixed rounds and 25 and 18 of the drawn ones
       were forced once, none twice.
   * - walk_again_replay, commit 989a334
     - pass
     - All 64 loads of the fixed rounds and all 64 of the drawn ones were
       forced once, none twice.

Rounds that met a store walk (seeds 1 and 2, fixed and drawn timing) were 9
and 9 of 128 and 3 and 3 of 128 in walk_again_repeat, and 21 and 15 of 64 and
16 and 19 of 64 in walk_again_replay, on the RTL of commit 989a334. On the RTL
of commit 674701a with the same testbench every one of the 68 loads over the
limit was in such a round.

``hold_one_fence`` passes on seeds 1 and 2 on commit 989a334, where all 60
cases reached the state on each seed. The restart hold never rose, and every
unrelated fence was taken in the cycle it was offered.

Array writes
------------

Monitors bound into the array units report every write to a checker in C
(``dv/tb/tb_arrays.c``), which compares it with the fences that the
scoreboard has entered into the model at their handshake and answer. No
array may hold a translation from a walk that started before a fence
covering it took effect. Every violation prints an ``ERROR:`` line and counts
as an error of the run. The monitors are bound in ``dv/tb`` and ``dv/tree``
and reach the checker only through DPI-C, so they also work when dkt_top is
verilated as a block of its own. Each monitor names itself by its
hierarchical path, and the monitor bound into dkt_top gives the checker the
instance id of its straps, so every write is checked against the fences of
its own instance.

.. list-table::
   :header-rows: 1
   :widths: 18 34 48

   * - Array
     - Write seen at
     - Live when
   * - L1 entries
     - ``fill_valid_i`` of dkt_l1_array
     - always, because a slice refills only its current contexts with their
       current epochs and clears the rest
   * - L2 banks
     - ``fill_valid_i`` of dkt_l2_bank with ``doomed`` clear
     - the VS and context epochs of the fill equal the current ones
   * - 1G array
     - ``fill_valid_i`` of dkt_l2_huge with ``doomed`` clear
     - as for the L2 banks
   * - VS walk cache
     - fill handshake at dkt_walk
     - as for the L2 banks
   * - G-TLB, G walk cache
     - fill handshakes at dkt_walk
     - the G epoch of the fill equals the current one

An entry written with an epoch that has already moved is dead and is not
checked, which is how a context fence kills fills still in flight. A fence
handshaken in cycle t takes effect at the closing edge of cycle t+2. It
counts as effective before a write in cycle w when t+2 < w and dkt_ctx
reported it applied in cycle t+2 (``fence_status_valid_o`` without
``fence_blocked_o``), or when its answer was accepted before w. A parked
fence counts from the status of its retry when the scoreboard binds it
there, otherwise from its answer. The apply of a broadcast fence in another
instance takes effect at a cycle that the ports do not show, so only its
answer bounds it.

A walk has started before the fence when its walker was allocated
(``start_valid_i`` and ``start_ready_o`` of dkt_walk) and made its last read
in cycle t+2 or earlier. A read is an AR handshake whose ``id`` is the
walker, or a VS walk cache or G-TLB request of the walker. The last read
stands for the attempt, because a walker that a fence poisons starts again
from its root, and a walk that the walk caches serve in full reads no memory.
An L2 fill is tied to its walker when the L2 fill register takes it, since
it may wait there for its bank. The walker of a walk-cache or L2 fill is the
one that dkt_walk_commit shows busy. An L1 refill counts as started at the
latest L2 lookup handshake of its slice on the same page, because a slot
reached by a fence looks up again, and a refill can still wait in the fill
register of the slots after its slot has been freed.

The fence decides which entries it covers by its own operands against the
raw context key (V, VMID, ASID and VS mode) that the walker or the slice's
context resolve gave for the entry.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Fence
     - Covers
   * - hfence.gvma
     - Every combined entry (L1, L2, 1G) and every VS walk cache entry of the
       VMID (every VMID with rs2 x0) when rs1 is x0, and every combined entry
       of the VMID when rs1 names a page. G-TLB entries whose leaf holds the
       page, or all of the VMID with rs1 x0. G walk cache entries with rs1 x0
       only.
   * - hfence.vvma, sfence.vma with V set
     - Combined entries of the current VMID (guest contexts) whose VS leaf
       holds the page (every page with rs1 x0). With an ASID, only non-global
       entries of that ASID in contexts with an active VS stage. VS walk
       cache entries with rs1 and rs2 x0 only.
   * - sfence.vma with V clear
     - The same for host contexts.

Entries of a bare VS stage are matched at their own combined size. Address
and ASID fences do not cover walk-cache entries, because those fences order
leaf changes only and a walk-cache entry may come from a global table. The
coverage is therefore never wider than the interface's.

Every run below passed with no violation. The counts are the writes of live
entries that the check compared with the fences, summed over the runs, from
one ``make test UNIT=dv/tb`` build and one ``make test UNIT=dv/tree`` build.
The fence_fill_race, fence_fill_wait and tree counts were taken with a
stricter form of the check, in which walk-cache lookups did not count as
reads of a walk.

==============================  =======  ======  =====  ======  ======  ======
Run                             L1       L2      1G     VS WC   G-TLB   G WC
==============================  =======  ======  =====  ======  ======  ======
fence_fill_race, seeds 1 to 8   3,243    3,117   0      7,785   2,496   2,381
fence_fill_size, seeds 1 to 8   3,260    3,184   0      5,044   2,003   1,887
fence_fill_size, seeds 11-18    3,260    0       3,210  2,200   1,498   529
fence_walk_cache, seeds 1 to 8  3,512    3,917   0      8,826   5,609   5,025
fence_fill_wait, seeds 1, 2     150,358  4,262   0      5,230   1,538   1,325
fence_random, seed 1            1,786    10,561  1,348  14,272  10,873  7,672
fence_burst, seed 1             202,453  1,174   0      4,564   1,563   1,154
epoch_wrap, seed 1              210,116  10,063  0      31,179  5,290   4,449
bank_storm, seed 1              12,118   20,102  0      7,098   11,386  4,436
random, seed 1                  27,127   1,604   218    2,096   1,611   1,104
dv/tree bcast_fill_race, 1      872      470     0      1,833   1,562   442
dv/tree bcast_random, 1         4,284    6,211   0      14,621  10,062  5,329
==============================  =======  ======  =====  ======  ======  ======

With mutant M27 applied to a copy of the repository, fence_fill_wait
seed 2 fails on two array-check errors, each an L2 bank write of a fill whose
page an hfence.vvma with rs2 x0 had probed while the fill waited in the L2
fill register. Seed 1 passes, and no other check of the test sees the
written fill. The mutant table runs M27 on meet_address_answer instead, which
fails at cycle 2,058 on a stale translation of an sfence.vma with an address
and ASID.

Held responses
--------------

fence_stall and fence_stall_random add a port watch to the scoreboard and
the model. It samples every core port in every cycle one time unit before
the env does, so a fence response is seen before the translations accepted
in its cycle are checked. A fence response must not become valid while a
translation response that the fence covers still waits on a port, when that
response was valid at the fence's take-effect, the closing edge of t+2 for
every form. Cover is judged from the operands as
in the interface's table of fence effects, for RESP_OK answers of requests
that are not identity requests, and for an address form only when the
fenced address lies in the combined page of the answer. No leaf of these
tests is global. The watch also fails a response whose id has no request
outstanding, a count of handshakes that differs from the count of accepted
responses at the end, and a request answered later than the response bound,
counted without the cycles in which any core held a response back and grown
by one walk time for every fence handshaken while the request was open.

The figures come from fence_stall (seed 1) and fence_stall_random (seeds 1
and 2) on commit bdf2cc1, each run by hand from the binary of
``make test UNIT=dv/tb`` with the seed arguments of make test. On an
earlier commit, fence_stall passed on seeds 2 and 3 with the same figures,
and fence_stall_random passed on seed 3, where the fences with no response
held took up to 20 cycles.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Measured
   * - Handshake to response valid, block idle, every core ready (x0 forms,
       hfence.gvma with an address, VA forms, broadcast hfence.gvma x0 and
       hfence.vvma VA)
     - 7, 9, 10, 8 and 11 cycles, each accepted in the cycle it is valid
   * - The same with every core toggling ready in every cycle
     - valid and accepted after 8 to 11 cycles
   * - Acceptance of the last response valid at take-effect, to fence
       response valid
     - 4 cycles, 5 for the broadcast forms
   * - Fences of the random runs with no response held back between
       handshake and acceptance
     - 516 and 500 fences, each valid and accepted within 19 and 17 cycles
   * - Handshake to response valid in the random runs, without the held
       cycles
     - at most 19 cycles
   * - Longest request latency in the random runs, without the held cycles
     - 2,994 and 3,723 cycles

The block answered no fence while a translation response that was valid at
its take-effect still waited, whether the fence covered that response or
not. No fence of another VM was answered while a core held a response back
(0 of 36 in fence_stall), also when that response was the held core's own
fence answer. Such a fence became valid 4 cycles after the held response was
accepted. In fence_stall_random, 28 and 12 fences became valid more than 64
cycles after the last response held at their take-effect was accepted, and
right after another fence's response was accepted, which the response bound
allows because it does not count the held cycles. In four passes the fencing core holds a covered translation
response until its fence's bound has passed, which goes beyond the
interface's rule that a core keeps accepting translation responses while one
of its own fences is outstanding. The fence was answered 4 or 5 cycles after
the core accepted the response.

The RTL checks the rule with simulation-only assertions that count applies
and drains themselves: FenceAnswerAfterHeldResponses and
FenceAnswerAfterDrains (dkt_top), ReportAfterEverySlice (dkt_sdn_drain) and
HeldAcceptedBeforeDrainDone (dkt_l1_resp). The first fails a core fence
response that becomes valid while a translation response held on any port
at the fence's apply, or an older one, waits. It does not judge cover, and a
parked fence is checked from the apply count of its t+2. They pass on
fence_stall seed 1, fence_stall_random seeds 1 and 1104, random seed 1,
bank_storm seed 1 and the dv/unit/sdn tests. In
copies of the RTL run on fence_stall seed 1, a slice that ignores the
response held on its port failed HeldAcceptedBeforeDrainDone (the answers
still waited behind the held hit stage), and a drain table that takes slice
0 as drained failed the other three, while the fence_stall watch passed.

Seed sweeps of the held-response tests
--------------------------------------

fence_stall_random failed on seeds 1100 and 1104, run outside the test list,
with a fence answered while another core was reported to hold a covered
response. The watch had judged the answer before it updated the first valid
cycle of ports with a higher index than the answering core, and the
response had become valid in the answer cycle itself. The watch now updates
every port first, and both seeds are in the test list.

After that fix the four tests below were run on new seeds outside
``make test``, each with the plusargs of its plain seed lines and a build
without coverage at ``-O2``, in three sweeps. The first ran on the testbench
of commit 42205ca for about two hours. The second ran on the testbench and
RTL of commit 341c991 for about three hours, beside layouts, a
synthesis and a CI run, at 50 s a seed on an idle CPU and up to 360 s under
that load. Both were stopped short of the 1,000 seeds of each stall test and
the 200 of each random test that were planned. The held-response checks
were later moved onto one shared cover rule, and nine runs of these tests
printed the same lines before and after that change.

.. list-table:: Second sweep, commit 341c991
   :header-rows: 1
   :widths: 25 20 55

   * - Test
     - Seeds
     - Result
   * - dv/tb fence_stall_random
     - 20151 to 20314
     - all 164 passed
   * - dv/tb fence_random
     - 30030 to 30112
     - all 83 passed
   * - dv/tree bcast_stall
     - 20270 to 20433
     - all 164 passed
   * - dv/tree bcast_random
     - 30051 to 30131
     - all 81 passed

A third sweep ran on the same build for about two hours, one seed at a time
beside layouts, make gate and CI runs. Two of its runs, bcast_stall 20443 and
fence_stall_random 20325, were stopped at their start by the kernel's
out-of-memory killer with empty logs, and both passed when run again.

.. list-table:: Third sweep, commit 341c991
   :header-rows: 1
   :widths: 25 20 55

   * - Test
     - Seeds
     - Result
   * - dv/tb fence_stall_random
     - 20315 to 20357
     - all 43 passed
   * - dv/tb fence_random
     - 30113 to 30133
     - all 21 passed
   * - dv/tree bcast_stall
     - 20434 to 20476
     - all 43 passed
   * - dv/tree bcast_random
     - 30132 to 30152
     - all 21 passed

Over the three sweeps fence_stall_random ran on 357 new seeds, bcast_stall
on 476 (and 24 more run by hand), fence_random on 133 and bcast_random on
152. Every failing seed is in the test list and passes.

.. list-table:: First sweep, commit 42205ca
   :header-rows: 1
   :widths: 25 20 55

   * - Test
     - Seeds
     - Result
   * - dv/tb fence_stall_random
     - 20001 to 20150
     - 147 passed. 20038 and 20109 failed on the test's own cover of a core
       held past the response bound, which 5% of the stall choices make, and
       20081 on the watchdog, because a hold past a response bound of more
       than 20,000 cycles stopped every handshake for that long. The test
       now forces such a hold by half its requests and widens the watchdog by
       the hold, and the three seeds are in the test list and pass.
   * - dv/tb fence_random
     - 30001 to 30029
     - all passed
   * - dv/tree bcast_stall
     - 20001 to 20269
     - 233 passed. 36 failed on the test's own covers only, 33 on a lookup
       of a changed page handshaken 2 to 4 cycles after its context fence at
       the origin and 4 on one that followed the ack of its apply closely
       (one seed missed both). No check of the design failed. With the
       steering of the probe core around context fences that the test now
       has, all 36 seeds are in the test list and pass.
   * - dv/tree bcast_random
     - 30001 to 30050
     - all passed

Interface rule monitors
-----------------------

The monitors of ``dv/tb/tb_rules_monitor.sv`` check timing rules of the
interface in every run of both top-level testbenches. tb_top instantiates
``tb_rules_single``. tb_tree instantiates ``tb_rules_tree``, which places one
port monitor on each instance and one credit monitor on each link port. In
``dv/tb`` three taps bound into the block (``dv/tb/tb_rules_taps.sv``) also
read the restart hold (``restart_hold_o`` of dkt_sdn_relookup), parked fences
(``fence_status_valid_o`` with ``fence_blocked_o`` of dkt_ctx) and the L2
probes (``va_probe_i`` and ``probe_done_o`` of dkt_l2). The tree builds the
block without the taps, so there the hold is read from the hold flits on the
links and the admission check is off.

The netlist smoke of ``make gate`` keeps only the checks that read the ports.
Its file list leaves out the taps and every monitor bound into a unit, because
the netlist keeps none of the signals that they read, and defines
``TB_NO_TAPS``, which compiles out the fence admission and restart hold checks
of ``tb_rules_single`` and prints that they are not checked. The translation
ready and AXI id rules, the port assertions of tb_top and the comparison with
the model run on the netlist as on the RTL.

The bounds take M from the run itself, as the longest time from the first
offer of a read on AR to its beat becoming valid, a read still waiting
counting with its age. A walk time is 24 x (M + 8) cycles, and the response
bound is four walk times plus 256, both tighter than the figures of the
interface specification. Cycles in which a core holds a response back are not
counted, in the tree those of any instance.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Rule
     - Reported as an error
   * - Translation ready
     - A translation offered with ready low, apart from the first cycle
       after reset, while either of the two translations last handshaken on
       that core already has a response, or while the older of them was
       handshaken more than the response bound plus one cycle earlier.
   * - Fence admission (``dv/tb``)
     - More than 13 cycles in a row in which a core offers a fence and no
       core fence is granted, while the hold is low, no fence was parked in
       the last 2 x 1,542 + 27 cycles, fewer than 16 broadcast fences are open
       and no core holds a response back. A cycle that breaks one of these
       conditions ends the run. The 13 cycles are the G-TLB probe of the
       oldest applied fence (two cycles to the probe, four reads every other
       cycle, two to finish) and one eviction cycle.
   * - L2 probe room (``dv/tb``)
     - A probe done later than 5 cycles after the probe reached dkt_l2, or,
       when that is later, 2 cycles after the done before it. The 5 cycles
       include the bank queue cycle before the SRAM read.
   * - Restart hold
     - A high interval, without the held-back cycles, longer than the
       response bound plus one walk time for each fence that can cover the
       translation that raised it. Counted are 2 x RESTART_LIMIT restarts
       before the rise, every core fence handshaken from 32 cycles before
       the rise until the fall, and the broadcast fences open at the rise.
       A level read on a link gets 16 cycles more for the hops.
   * - Link credits (``dv/tree``)
     - A flit of a class sent without a credit counted from a pulse two or
       more cycles earlier (SDN_CREDITS per class after reset), a
       response-class credit not sent exactly in the cycle after a
       response-class flit arrives, and a request-class credit sent with no
       request-class flit that arrived in an earlier cycle and is not yet
       paid back.
   * - AXI ids
     - A read offered with an id whose previous beat has not been accepted,
       unless it is accepted in that cycle.
   * - Old answers after retirement (``dv/tb``)
     - A fence response that becomes valid while a translation response that
       the fence covers, and that was valid on a port at the closing edge of
       t+2 of the fence's handshake, still waits on a port. Requests are
       followed by core and id from the port handshakes. A response counts
       as held only when its first valid cycle is t+2 or earlier, so one that
       becomes valid in the answer cycle does not. A parked fence takes
       effect later, but a response held from t+2 to the answer was valid in
       every cycle between.

The old-answer check (``tb_rules_retire_check``) judges cover from the fence
operands and the request and response alone, and counts only what the
fence's scope in the interface names. A response is covered when it is
RESP_OK and its request is not an identity request, and when it is a guest
request of the fenced VMID for hfence.gvma, or a request of an active VS
stage of the current VMID (a host request with an active satp for
sfence.vma with ``virt`` clear) for the rs2 x0 forms of hfence.vvma and
sfence.vma. For an address form the fenced page (``rs1[49:12]``) must also
lie in the combined page of the response. The ports do not show a global
leaf, a VS leaf larger than the combined page, or whether a fault came from
a cached entry, so forms with an ASID, pages outside the combined page and
faults are never judged, and neither are VS-bare requests under hfence.vvma
or sfence.vma. The second sentence of the rule, that no covered translation
is accepted in or after the cycle in which the fence response is accepted,
needs the table contents and is checked by the scoreboard with the model
(see Fences in the model), not by this monitor. The fence_stall watch (see
Held responses) and ``tb_tree_held_check`` call the same cover rule
(``covers_response`` in ``tb_pkg``), and they also judge the ASID forms
because their tests map no global leaf.

The check was shown to fire on a copy of the RTL in which the fence drain of
dkt_l1_resp ignores the held port response and the held second-stage hit.
fence_stall seed 1 then failed with 7 of its first 40 errors from this check
(74 errors in all, the others from the test's own checks and stale
translations found by the scoreboard), and fence_stall_random seed 1 with 15
of its 30 errors. With the port response alone ignored, fence_stall_random
seed 1 failed with 8 such errors, while fence_stall passed because each of
its covered fences still became valid only after the held response had been
accepted. On the unchanged RTL every run of the ``dv/tb``
tests file passed under ``make test UNIT=dv/tb`` with the check on, apart
from the six known floor_park and floor_note_park runs.

Each port monitor prints its longest translation ready wait, longest fence
refusal, M and longest restart hold at the end of the run. The runs below
were made with ``make test UNIT=dv/tb TEST=<name>`` and
``make test UNIT=dv/tree TEST=<name>`` with JOBS=2, on the seeds that each
row names. The second row and the four-instance row were run on commit
bdf2cc1, fence_stall_random and bcast_stall by hand from the binary of make
test with its seed arguments. The other rows come from runs made before commit
bc85ec2, which first wrote the table.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Runs
     - Result
     - Ready wait, M, fence refusal, restart hold (cycles)
   * - smoke 1, reset 1 and 2, random 1, 2, 5 and 108, meet_error_restart
       1, fence_fill_race 1 to 8
     - pass
     - ready wait at most 611 (reset 1, M 47), no hold
   * - fence_random 1, 2, 3 and 32, fence_stall_random 1 and 2, epoch_wrap 1
       and 2
     - pass
     - ready wait 1,083 to 1,845 (M 13 to 222), refusal at most 6
       (fence_random 32), hold at most 1,685
   * - context_evict_stream 1 to 4
     - pass
     - ready wait 15, refusal 7, 7, 1 and 1
   * - bank_storm 1 and 2
     - pass
     - ready wait 2,859 and 4,235 (M 202 and 233), hold 2,514 and 3,755
   * - bank_storm 3 and 4, fence_stream 1
     - pass
     - 16, 1 and 4 L2 probes done 5 cycles after they reached dkt_l2, the
       bound
   * - meet_fill_set 1
     - pass
     - 256 4K and 32 1G pages in each of two rounds, no memory read when the
       second core looked them up
   * - meet_fence_read 1
     - pass
     - 22 passes. With the fence handshaken 21 cycles after the offer of the
       walk's first, second or third read, the next read of the walk is
       offered in t+3 and the root read 38 cycles later.
   * - tree_smoke 1 and 2, bcast_random 1, 2, 3, 7 and 32, restart_limit 1,
       bcast_backpressure 1 to 3, bcast_stall 1 and 2, tree_reset 1 and 2,
       bcast_flood 1, bcast_apply_room 1 and 2, bcast_walkers_busy 1
     - pass
     - ready wait at most 2,426 (bcast_random 32, M 62), 1,235 and 1,520 in
       bcast_stall 1 and 2, hold on a link at most 1,862 (bcast_apply_room
       1)

Four-instance testbench
-----------------------

The testbench in ``dv/tree`` (top module ``tb_tree``) connects four
instances as a shootdown tree two hops deep and reuses the core agents, AXI
slave, scoreboard and model of ``dv/tb``. Every instance has its own eight
core agents, AXI slave and scoreboard, and all of them read the one memory
image of the model and count cycles alike, so a broadcast fence is checked
in every instance from the cycle in which its origin's core accepts the
answer. A tree run shows up to 10,000 error lines, so that a known issue is
matched against every error that the run found.

========  ========  =================  =============================================
Instance  ``root``  ``child_present``  Position
========  ========  =================  =============================================
0         1         11                 root, child 1 on down-port 0, child 2 on 1
1         0         01                 middle node, child 3 on down-port 0
2         0         00                 leaf below the root
3         0         00                 leaf below instance 1, two hops from the root
========  ========  =================  =============================================

The credit pulses of each link direction pass through a delay line of 0 to
64 cycles that a test sets while the link is idle. Flits pass from sender to
receiver in the same cycle unless a test turns on the flit line of the link
direction. The line delays each flit by a fixed number of cycles for its
class plus a random part, 1 to 64 cycles in all, keeps the flits of each
class in order and delivers at most one flit a cycle, the one due first. It
either keeps the order of all flits or lets the two classes pass each
other, is emptied by a reset of the tree, and changes only while empty.
Ports without a link are tied off and must stay idle.

Link and broadcast checks
~~~~~~~~~~~~~~~~~~~~~~~~~

A monitor on each link direction checks the sender's and the receiver's
ports.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - Credits
     - At most SDN_CREDITS flits of a class are in flight, counting the
       credits as they reach the sender after the delay line. A credit pays
       for flits from the cycle after it reaches the sender. A receiver
       returns no credit for a flit that it has not taken in an earlier
       cycle.
   * - Message kinds
     - Requests and acks travel up, applies and dones down, holds either
       way, and the reserved bits are zero. Acks and dones carry only
       ``origin`` and ``tag``, and a hold carries only the sender's id and
       its level.
   * - Response credits
     - The receiver returns the credit of a response-class flit in exactly
       the next cycle, before the delay line, and sends no other
       response-class credit, because that class is consumed on arrival.
   * - Holds
     - Every hold message changes the level last sent on its link direction.
   * - Transit
     - Each flit that reaches the receiver equals the oldest flit of its
       class that was sent and has not yet arrived, and no flit stays on its
       way longer than LINK_MAX_TRANSIT (72) cycles, the longest line delay
       plus SDN_CREDITS flits of each class due ahead of it. A link that
       loses, adds, duplicates, merges or reorders flits within a class is
       reported.
   * - Registered outputs
     - Flit and credit outputs do not change between the clock edge and the
       sample while the core and AXI inputs are driven. They are low in reset
       and in the first cycle after it.

A checker across the links follows every broadcast fence from its first
flit to its last done.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Rule
   * - Request
     - The request that leaves the origin carries the fence of one of its
       cores, with the operand flags, the VMID of ``hgatp``, rs2 and the
       fenced page. Its tag must be free at the origin. Below the root a tag
       is free once the done of the fence that last used it has reached the
       origin, and at the root once both children have acked that fence,
       because those are the points at which the origin may answer.
   * - Forward and apply
     - A middle node forwards a request only after it arrived, and the root
       sends an apply only after the request reached it. Every link carries
       the applies in the order in which the root first sent them. A node
       sends an apply to both of its present children in the same cycle.
   * - Ack
     - The k-th ack on a link names the k-th apply on that link, and a node
       acks only after each of its children has acked.
   * - Done and answer
     - The root sends a done only after both children have acked, and a node
       forwards it only after it arrived. The origin answers its core only
       after every link carried the apply and its ack and, below the root,
       after the done reached it. Dones follow the root order on every link,
       and by the end of a test every link has carried the done of every
       answered fence.

The root may give a tag to a new fence while the dones of the fence that
last used it are still on their way down, so a flit is matched to the oldest
fence of its origin and tag that still waits for that flit on that link. The
checker keeps the cycle in which a flit left its sender and the cycle in
which it reached its receiver. Rules about what a node has received use the
arrival, and the rule that both children get an apply in one cycle uses the
departure. A reset of the tree drops every fence, tag, credit count and
hold level that the checker holds.

Each instance checks the response bound for every request it has accepted. The
bound grows by one walk time for every fence that takes effect in that
instance while the request is outstanding and matches its context: its own
fences from their handshake, and the applies of other instances from the cycle
they reach it (at the root, from the cycle it sends them). The page of an
address fence and the global bit are not compared, and a fence is counted even
while the request is queued, so every fence that covers the request is
counted. Fences of other contexts are not, although the interface's bound
grows for them as well, so the check is tighter than the interface at every M.
The report lists every request that waited longer than the bound without
growth, with its covering fences and the cycle of the last one.

Every tree test also checks the rule on old answers after retirement from
the core ports alone (``tb_tree_held_check``). In the cycle in which a fence
response first becomes valid at its origin, no translation response that the
fence covers may still wait on a port of an applying instance if it has been
valid there without a break since the fence's handshake cycle, or since two
cycles after it in the origin's own instance. Every port's first valid cycle
is updated before the answers of its cycle are judged, so a response that
first becomes valid in the answer cycle is not held. The take-effect of an apply in
another instance is not shown at the ports, so a response that becomes valid
there after the handshake is not judged. Covered follows the fence table of
the interface and nothing more. Faults, identity answers, VS-bare
translations under VS-stage fences, escalations and pages of a VS leaf
outside the combined page that the response shows are left out, and an ASID
fence counts only in tests that map no global leaf, which every tree test
declares. With ``drain_new_port`` and ``drain_head_port`` of the L1 response
stage tied to 0 in a copy of the RTL, the check reported 63 held responses in
bcast_stall 1 and 32 in bcast_held 6, and none in any tree test on the
unchanged design.

``bcast_flood``, ``bcast_walk_mix`` and ``bcast_flit_delay`` also check the
restart hold at both ends of every link. An instance that receives a raised
hold may take no core fence from 4 cycles after its arrival until the fall
arrives. The sender may take none from 4 cycles after the rise until 8
cycles before the fall. The sender side is checked only on links that return
credits at once and pass flits without delay, because a fall can wait for a
credit after the sender's own view has dropped. These tests remap at most
one leaf per VM at a time until its fence is answered, while
``bcast_random`` can leave a VS and a G-stage remap of one VM pending
together.

Tree tests
~~~~~~~~~~

The scoreboards check translations against the model. A context fence binds
its own instance for requests handshaken two or more cycles after it, or
after its retry when it was parked, and every fence binds each instance it
reaches for responses accepted from its answer on.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and check
   * - tree_smoke
     - Random translations and local fences of every form on all four
       instances. No flit may cross a link.
   * - bcast_forms
     - Each of the 16 fence forms (sfence.vma with V clear and set,
       hfence.vvma, hfence.gvma, each with x0 or a value in rs1 and rs2) as a
       broadcast from each instance, over a remapped page that every instance
       holds in its L1 and L2. After the answer the page is translated again
       on the warm core and on a cold core of every instance.
   * - bcast_random
     - Translations on six cores and fences on two cores of every instance,
       two thirds of them broadcast and most of those with a remap. At least
       three origins must have broadcasts in flight at the same time. Seed 2
       runs 6,000 requests and 120 fences, seed 32 500 fences in 4,000
       requests, the others 12,000 requests and 240 fences.
   * - bcast_backpressure
     - Bursts of broadcasts from every instance with slow credit return on
       one link below the middle node, on the up link of the middle node, and
       on every link, three from each of cores 6 and 7. A last phase returns
       every credit at once, and every core of every instance offers four.
       Each phase must run its chosen link out of credit, the last one link 0
       down.
   * - bcast_walkers_busy
     - 24 cold nested walks per instance on 400-cycle memory keep all 16
       walkers of every instance waiting on a read, while broadcasts of six
       forms are issued from each instance in turn. Each must be answered
       within 64 cycles of its handshake, the address forms as well as the
       context forms.
   * - bcast_local_effect
     - Every context form, local and broadcast, at a leaf, the root and the
       middle node, under a stream of L1 hits of the remapped page from six
       cores. A probe handshaken two or more cycles after the fence must see
       the new translation.
   * - bcast_fill_race
     - A cold walk in one instance while a broadcast from another remaps its
       page, the fence handshake swept cycle by cycle over the walk and
       around its end. No instance may answer from the raced fill.
   * - bcast_covered_response
     - A core of another instance, of the origin's instance, or of the
       instance of a local fence holds ready low on an old L1 hit of the
       fenced page for 200 cycles. The fence must not be answered meanwhile,
       and must be answered within 64 cycles once ready rises.
   * - restart_limit
     - A cold walk on 40-cycle memory while another core fences its context
       every 30 cycles, locally in the walking instance or at the root, and
       as broadcasts from another instance, and broadcast address fences from
       two instances on a page that a third keeps missing. A core of a
       bystander instance fences another VM every 50 cycles. The restart hold
       must cross the links, and no fence of any core may be handshaken while
       it is raised. That span starts when the hold leaves the walking
       instance on its link, or 16 cycles later in the other instances, and
       ends 4 cycles before its fall leaves the walking instance. The hold
       must not rise a second time before the miss is answered, and the miss
       is checked against the grown bound. The cycle in which the hold rises
       is not checked, because restart counts are not seen at the ports.
   * - tree_reset
     - Random traffic with broadcasts, reset of all four instances while an
       apply is on its way down, and a broadcast fence and a translation
       offered on every instance in the first cycle after reset.
   * - bcast_flood
     - Cores 0 to 3 of every instance offer five broadcasts each in one
       cycle and keep fencing, while cores 4 to 7 translate with response
       ready at 5 to 40% and core 7 holds its responses for 60 to 300 cycles
       at times. Three phases: every credit delay at 64, mixed delays, no
       delay. Every instance must have all 16 tags in use, every link with a
       delay of 40 or more must run out of both credit classes, the root may
       hold at most 32 applies without their dones (the middle node 32 plus
       its four receive buffers), and no instance takes two core fences in
       one cycle.
   * - bcast_apply_room
     - Cores 4 to 7 of the flooding instances keep two broadcasts each
       waiting while cores 1 to 3 translate, for 2,000 cycles per phase. In
       the first two phases a core of instance 3, then of instance 2, keeps a
       translation response on its port, so no apply completes there, and
       takes it at the end. In the last phase every instance floods and
       credits for flits up link 1 return after 64 cycles, so instance 2
       sends four acks in that time. The root must hold 32 applies without
       their dones in the last phase and never more, and every broadcast must
       be answered once the hold or the flood ends.
   * - bcast_walk_mix
     - Fences of all 16 forms, half of them broadcast, from cores 6 and 7 of
       every instance over translations on 20 to 60-cycle memory, then cold
       misses at instances 3, 0 and 2 in turn while cores 6 and 7 of the
       other three instances broadcast context fences of the walking VM every
       24 cycles. A restart hold must rise on the links.
   * - tree_meet_apply_local
     - A broadcast context fence of one VM from another instance, and a local
       context fence of a second VM at a middle node, a leaf and the root,
       each after a change of its own. The local fence is offered from 3
       cycles before to 6 cycles after the cycle in which the apply reaches
       the instance (measured once without load), with lookups of both pages
       on six cores. The local fence must take effect by t+2 of its own
       handshake, the instance must see the broadcast's change once it is
       answered, and at least six local fences must be handshaken within two
       cycles of the apply.
   * - bcast_stall
     - Cores 6 and 7 of every instance broadcast fences of all 16 forms, half
       of them on the page of a translation response that waits on a port,
       while the other cores translate and core 5 looks up the page of the
       newest open change. A core under stall holds ready low for 100 to
       1,500 cycles, toggles it every cycle for 20 to 400 cycles or holds it
       high for 20 to 300 cycles, in random turns. In two phases the fencing
       cores stall, with mixed credit delays and with none. In three more
       every core of one instance stalls while the others broadcast (leaf 3,
       the root, the middle node), with credit delays of up to 64 cycles. In
       the last two every core of leaf 2 holds ready low for the response
       bound plus 1,000 cycles while the other instances translate and fence
       locally, once with the leaf quiet and once with it broadcasting. A
       response that shows the tables from before a fence's change must be
       accepted before the fence's response is valid, and must not be
       handshaken two or more cycles after a context fence at the origin, or
       after its instance sent the ack of the apply (the root its first
       done). Every request open when the stalls end must be answered within
       the response bound from then, and a local fence handshaken a response
       bound before the long stall ends must be answered before it ends. The
       quiet leaf must not raise the restart hold. Every form must be
       broadcast, an old answer must be held across its fence's handshake, a
       broadcast answer must wait on its stalled core, a broadcast must be
       handshaken while another instance stalls, and every link with a delay
       of 40 or more must run out of credit. In the first five phases each
       origin steers one context fence with a change at a time, offered once
       core 5 there hits on its page (at most 1,500 cycles later), with core 5
       looking up only that page until 8 cycles after the fence's handshake
       (elsewhere until 8 cycles after the ack or done) and a stalling
       fencing core holding ready low until those lookups are answered. Some
       lookups of a changed page handshaken 2 to 4 cycles after its context
       fence at the origin, and some up to 8 cycles after an ack or done
       elsewhere, must be answered before the fence.
   * - hold_forced_walk
     - In leaf 2, under Sv48 over Sv48x4, a fetch of a page whose VS leaf
       lacks W and whose G leaf allows only X, then a store that ends its
       walk at the VS leaf (cause 15) and a load that fails the G stage
       (cause 21) and makes a forced walk. Each case starts with every array
       of the VM cold, and the fetch must make the 24 reads of a cold walk.
       One hfence.vvma of the page then meets the load, half a memory
       latency after the load's walk reads the VS leaf. The case with
       22-cycle memory, the store 4 cycles, the load 38 and the fence 85
       cycles after the fetch's answer runs first. A case with the load 80
       cycles after the store's leaf read follows, and then 59 cases a seed
       with the memory latency (20 to 49 cycles) and the load's offset from
       the store's leaf read (0 to 35 cycles) drawn. With one covering fence
       no hold may rise on link 1, and fences of another VM offered at root
       core 3 from the fence's answer until the load is answered must be
       taken within 9 cycles. A case reaches the state when the load,
       handshaken before the store's answer, read the VS leaf after that
       answer and no later than the fence's take-effect, and was still open
       then. The first case must reach it. Loads handshaken after the
       store's answer give the time from a load's handshake to the leaf read
       of its own forced walk (the most common of their times), and a
       MEASURE line counts the cases whose load read the leaf at another
       time.
   * - bcast_held
     - A core of one instance holds ready low on a covered translation
       response while another instance broadcasts a fence of each of the 16
       forms, at each page size, over a bare and an active G stage (VMID 0
       for the bare one), with the response coming from an L1 hit, an L2 or
       1G-array hit or a walk, told apart by latency and reads. A case whose
       response came from elsewhere is set up again on a new page up to three
       times and then run as it is, and each line must see every source at
       every page size. The PBMT of the VS leaf, or of
       the G leaf for hfence.gvma over an active G stage, changes before the
       fence. The fence must not be answered within 100 cycles, the held
       response must show the old tables and be accepted before the answer,
       and lookups in every instance must then see the change. In the last
       line local fences of every form must be answered within the response
       bound while another instance holds, and their own instance must see
       the change. Each line runs one form group or G stage.
   * - bcast_flit_delay
     - Fences of every form from cores 6 and 7 of every instance, 60% of them
       broadcast and most broadcasts with a remap, over translations on the
       other cores, in three phases of 1,200 translations. First each link
       direction delays both classes by its own fixed 1 to 9 cycles in order.
       Then requests take 1 to 24 cycles and responses 1 to 4 at random with
       the classes apart and credit delays of up to 16, and cold misses at
       instance 3 under broadcast context fences of the walking VM must raise
       the restart hold. Last, requests take 48 to 64 cycles, responses 1 or 2
       and credits 24. Every flit of the first phase must take exactly its
       set delay, a response flit must pass a request flit in each later
       phase, and a link must run out of request credit in the last.
   * - bcast_flit_time
     - A lone broadcast fence of four forms (sfence.vma x0, x0, hfence.gvma
       x0, vmid, hfence.vvma va, asid and hfence.gvma gpa, vmid) from every
       instance, with the same flit delay F of 1, 8 and 24 cycles on every
       link, no translation in the tree and every core accepting its
       responses. Each must be answered within T of the interface's Response
       time of a broadcast fence, with D = 2 and P = 0 for the forms without
       an address, 3 for hfence.vvma and 1 for hfence.gvma (no G leaf size is
       held, because nothing is translated). Every flit must take exactly F
       cycles.

Tree results
~~~~~~~~~~~~

``bcast_flood`` passes on seed 1 under ``make test UNIT=dv/tree
TEST=bcast_flood`` and on seeds 2 and 3 with the same binary, with 16 to 18
broadcast fences open per instance at the peak and the slowest fence of a
burst answered 1,154 to 1,312 cycles after its handshake at the longest
credit delay. The root held at most 22 to 25 applies without their dones, so
the stop at 32 is reached only by ``bcast_apply_room``. ``bcast_walk_mix``
passes on seeds 1 and 2, with 24 restart holds rising on the links during
the broadcast streams of seed 1 and no core fence taken inside a hold span.

``hold_forced_walk`` passes on seeds 1 and 2 on commit 7380006, where 34 and
30 of 61 cases reached the state and one load on each seed read the leaf at
another time than its own forced walk. The leaf raised no hold, and the 965
and 859 root fences were taken at once. On the RTL of commit 72c0e6e the test failed
on both seeds, because the leaf raised the hold in 4 and 7 cases and a root
fence waited up to 67 cycles.

``bcast_held`` passes on its eight lines under ``make test UNIT=dv/tree``,
in 18 to 35 seconds each. In the three lines over an active G stage, 10 cases
meant to hold an L2 hit got a walk that read only the leaf, although the warm
core's walk of the page had ended 20 cycles before, and were set up again on
a new page, where they passed. The interface leaves the reads of a lookup
free, so this is not checked.

The tests file runs ``bcast_stall`` on 38 seeds. The figures below come
from seeds 1 and 2 on commit bdf2cc1, each run by hand from the binary of
``make test UNIT=dv/tree`` with the seed arguments of make test, and
both passed. On seeds 1 and 2, 31 and 24 answers from before a change were
accepted after the handshake of the fence that covers it, and every fence
open when the stalls ended was answered at most 488 and 486 cycles later.
While every core of leaf 2 held ready low and the leaf broadcast fences of
its own contexts, it raised the restart hold 1,675 and 1,822 cycles into the
stall and kept it until its cores took responses again. The local fences of
the other three instances then waited at their ports for up to 9,560 and
9,422 cycles, about the rest of the stall. The interface allows this,
because a translation that fences have sent back twice keeps the hold
raised until it is answered, and a translation behind a held response is not
answered. With leaf 2 quiet no hold came from it, and the longest wait at a
port was 945 and 896 cycles, under holds raised by the other instances.
Every local fence that was handshaken was answered within 10 cycles.

The check of old answers at the origin counts from the second cycle after
the fence's handshake, which is the take-effect of a fence that is not
parked. A park is not shown at the ports, and the interface lets a parked
fence take effect two cycles after its retry, so a park would make this
check fail although the block is right. The test rules a park out only by
its fence rate: seed 20270 of the sweep below issued 564 fences in 457,955
cycles, one in about 800, where a park at the top level needs an epoch
step every 12 cycles or less (see ``floor_park``).

``bcast_flit_delay`` and ``bcast_flit_time`` pass on seed 1 (``make test
UNIT=dv/tree TEST='bcast_flit_*'``) in 34 and 8 seconds of simulator CPU
time. In ``bcast_flit_delay`` 177 and 120 response flits passed earlier
request flits in the two phases with the classes apart, the links ran out of
request credit for 105, 1,420 and 2,748 cycles in the three phases, and 71
restart holds rose on the links and were checked at their receivers.
``bcast_flit_time`` measured the response times below, in cycles from the
handshake. Every fence from instances 0 to 2 was answered exactly at its T,
and every fence from instance 3 5 to 8 cycles before it, because no other
instance sits at depth 2.

====  ====================  ===========================  =====================
F     Instance 0 (d = 0)    Instances 1 and 2 (d = 1)    Instance 3 (d = 2)
====  ====================  ===========================  =====================
1     22 to 25 (T same)     28 to 31 (T same)            29 to 31 (T 34 to 37)
8     50 to 53 (T same)     70 to 73 (T same)            85 (T 90 to 93)
24    114 to 117 (T same)   166 to 169 (T same)          213 (T 218 to 221)
====  ====================  ===========================  =====================

Checks shown to fail
--------------------

Each check below was shown to fail on a deliberate violation in a build of
an edited copy that is not part of the repository, run outside
``make test``. Verilator did not pass a force of a core port or of
``probe_done_o`` through to every reader, so the first three rows changed
what the monitor sees instead, and the ready bound row lowered the bound
itself.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Violation (run)
     - Error reported
   * - The port monitor's view of every core's ready held low for 40 of
       every 2,000 cycles (context_evict_stream 1, fence_stream 1)
     - ready low for a translation while the slice holds fewer than two
       translations without a response, and core fences refused for 14
       cycles
   * - Translation ready bound lowered to 20 cycles (fence_random 1)
     - ready still low past the bound, on real waits of 21 cycles
   * - Every probe done seen two cycles late by the probe tap
       (fence_stream 1)
     - L2 probe done 2 cycles after its deadline
   * - ``restart_hold_o`` of dkt_sdn_relookup forced high for 20,000 cycles
       (fence_random 1)
     - restart hold high for 7,601 cycles against a bound of 7,600 (M 26, 5
       fences counted)
   * - ``axi_ar_valid_o`` forced high for 3 cycles after a read of id 1
       (random 5)
     - read of id 1 offered while the beat of its previous read is not
       accepted
   * - Instance 3 sends four acks with its credits withheld, gets one credit
       pulse and sends an ack in the next cycle (bcast_random 1)
     - response-class flit sent without a credit counted two cycles before
   * - Credits of instance 1 to its parent forced low for 400 cycles from
       cycle 5,000 (bcast_random 1)
     - response-class credit not returned in the cycle after the flit
       arrived
   * - A request-class credit pulse forced from instance 1 to its parent
       (bcast_random 1)
     - request-class credit returned with no request-class flit received
   * - meet_fence_read with the fence on another VM
     - first read after the fence is not the walk's root read, in all 22
       passes
   * - meet_fill_set with 40 1G pages for the 32-entry 1G array
     - 12 memory reads for 40 pages, in both rounds
   * - A done dropped on link 0 (bcast_flit_delay 1)
     - done not delivered within 72 cycles
   * - A done delivered twice (bcast_flit_delay 1)
     - done never sent, and dkt_sdn_track asserts
   * - Two applies swapped on link 0 (bcast_flit_delay 1)
     - apply arriving ahead of the older one
   * - Arrivals recorded 40 cycles late (bcast_flit_delay 1)
     - forward, ack, done and answer rules
   * - One extra cycle on link 2 down, or a random extra cycle on every flit
       (bcast_flit_time 1)
     - transit check and T
   * - Hold falls recorded 300 cycles late (bcast_flit_delay 1)
     - core fences taken under a hold
   * - A flit line that keeps the classes in order (bcast_flit_delay 1)
     - cover of a response passing a request

Requests that meet
------------------

The interface specification gives the outcome of every pair of requests
that can meet on one address or resource. The table names the tests that
drive each meeting. Every test also checks each response against the model
and every array write against the fences.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Requests
     - Tests
     - What is checked
   * - Two translations of one page
     - merge, same_page, asid_zero, random, meet_core_order
     - The model's answer for each request. One L2 lookup and one walk for
       a burst on one page. One core's answers do not change when other
       cores ask for the same pages in another order.
   * - Several requests of one core outstanding
     - random, fence_random, bank_storm, meet_id_reuse
     - Responses matched by id, each request answered once, fence and
       translation responses on one port, an id taken again in the cycle in
       which its response is accepted.
   * - A translation and a context fence of its context
     - fence_take_effect, fence_all_cores, fence_x0_all_cores,
       bcast_local_effect, meet_gvma_vs
     - Lookups handshaken at t+2 or later see the change.
   * - A translation and an address fence of its page
     - meet_address_answer, fence_corners, fence_take_effect
     - Lookups handshaken in and after the cycle that follows the
       acceptance of the fence's response see the change, also when the
       core held the response back.
   * - A fence and a walk in flight for a covered page
     - fence_poison, fence_fill_race, fence_walk_end, fence_split,
       fence_region, meet_fence_read, dv/unit/walk restart
     - The walk restarts and answers from the new tables, and reached
       translations are looked up again.
   * - A fill and a fence of its page
     - fence_sweep, fence_fill_race, fence_fill_wait, fence_inner_page,
       bcast_fill_race
     - No array write of a walk that read an entry before the fence took
       effect, and the next access reads the leaf.
   * - Two or more fences offered in one cycle
     - fence_all_cores, fence_x0_all_cores, bcast_flood
     - Each fence bounded from its own handshake, one core fence taken per
       cycle.
   * - Two fences on one context
     - fence_burst, epoch_wrap
     - Every fence takes effect and is answered within its bound.
   * - A broadcast apply and a local fence in one instance
     - tree_meet_apply_local, bcast_random
     - The local fence takes effect by t+2 of its handshake, and the apply's
       change is seen once its fence is answered.
   * - Broadcast fences from several instances
     - bcast_random, bcast_flood, bcast_apply_room
     - Applies in the root's order on every link, acks in order, every
       fence answered.
   * - A fence that meets an epoch floor
     - dv/unit/ctx floor_block, epoch_wrap, floor_park, floor_note_park
     - The unit test parks and retries a fence and lets others go on.
       floor_park and floor_note_park require a parked fence at the top
       level and fail because none is parked (see Epoch floor at the top
       level). epoch_wrap counts parked fences but does not require one, and
       no tree test meets a floor.
   * - A fence and a response held back by a core
     - bcast_covered_response, bcast_stall, bcast_held, fence_stall,
       fence_stall_random
     - The fence is not answered while the covered response waits, no
       answer from before a broadcast fence's change is accepted once the
       fence's response is valid, and the fence is answered within the
       response bound once ready rises.
   * - A table change and a translation
     - fence_random, bank_storm, bcast_random
     - Either version until a covering fence binds the change.
   * - A request with a new context and earlier requests of the old one
     - asid_zero, l1_replace_virt, l1_hit_rate, random, meet_context_evict,
       meet_vmid_roots
     - Each request translated in its own context, also while both tables
       overflow and when two contexts differ only in a root PPN.
   * - A context eviction and a fence
     - meet_context_evict, context_evict_stream
     - Context fences take effect by t+2 while evictions run.
   * - A fill and the entries of its set
     - meet_fill_set
     - A fill takes an invalid or dead entry before a live one.
   * - Reads of different AXI ids
     - every test
     - The AXI slave answers due reads in random order and fails a second
       read on an id that has one outstanding.
   * - An AXI error response
     - corners, random, meet_error_restart
     - An access fault for every attached request, a new walk for the next
       request, and a walk restarted while its failing read was outstanding
       walks again and translates.
   * - Reset with requests, reads or fences in flight
     - reset, reset_walks, fence_reset, bank_storm, tree_reset,
       meet_reset_empty
     - Nothing in flight is answered after reset, and each translation
       after reset reads its leaf and makes the reads of a cold walk.

The ``meet_`` tests of ``dv/tb`` and tree_meet_apply_local pass on seed 1
under ``make test UNIT=dv/tb TEST='meet_*'`` and ``make test UNIT=dv/tree
TEST=tree_meet_apply_local``. The six of them that ``TEST='meet_*'`` ran
(all but meet_fence_read and meet_fill_set) also pass on seeds 2 and 3 with
the same build.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Result on seed 1
   * - meet_id_reuse
     - 3,978 requests offered with the id of the response accepted in the
       same cycle, 2,882 of them taken in that cycle, 363 with a fence on
       either side.
   * - meet_address_answer
     - Every form answered 10 cycles after its handshake. With the response
       held 0, 3 and 25 cycles, every lookup handshaken after its
       acceptance saw the change.
   * - meet_error_restart
     - In all nine cases the restarted walk read the failing entry again and
       translated. With the error on the VS leaf the leaf was read three
       times during the request, twice otherwise.
   * - meet_reset_empty
     - Three resets with 6 or 7 reads outstanding. Every translation after
       them made exactly the model's cold-walk reads.
   * - meet_context_evict
     - Every fence took effect at t+2, with 414 VMID epoch steps against 16
       fences.
   * - meet_gvma_vs
     - Every form took effect at t+2 in each of four rounds, answered after
       7 cycles (9 with an address). All 28 lookups after the pointer change
       saw the new table. Seeds 2 and 3, run by hand, give the same counts.
   * - meet_vmid_roots
     - 192 answers, each that of its own root. Seeds 2 and 3, run by hand
       from the binary of the same build, pass as well.
   * - tree_meet_apply_local
     - Every local fence took effect at t+2. 10 of the 30 were handshaken
       within two cycles of the apply, and 3 waited one cycle for the grant.

Epoch floor at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A park needs the epoch to come within one step of its floor, 255 steps
above it. The floor is the epoch at the start of the sweep before the
current one, and the scrubber turns urgent once 128 steps have been made
above it, after which the sweep ends within U = 128 x 12 + SCRUB_LATENCY + 1
= 1,541 cycles. With one step every s cycles, a sweep that turns urgent
after its start began with the U/s steps of the urgent sweep before it
already above its floor, so the epoch reaches at most 128 + U/s steps above
the floor, and a park needs s of 12 cycles or less. Only when the epoch
stood still for a whole sweep before a burst does it reach 128 + 2U/s, which
needs s of 24 cycles or less. Each step needs a fill under the current epoch
from a walk that makes its first step after the fence took effect.

floor_park fails on seeds 1 to 3 (``dv/known_issues.txt``). In it such a
walk reads no memory, and its lookup, handshaken at t+2, is answered 23
cycles later. On each seed the second VM's context epoch stepped 3,920 to
3,938 times in 4,000 fences over about 110,000 cycles (one step every 28
cycles) and wrapped 15 times, and no fence status was blocked. About 100,600
address fences of the first VM were handshaken meanwhile (0.92 per cycle),
53 or 54 sweeps ended, and the longest took 3,097 to 3,201 cycles from
``sweep_start`` to ``sweep_done``. The 573 or 574 fences of the third VM each
took effect by t+2 and were answered within 12 cycles. In a run outside the
testbench that watched the urgent signal of the scrubber, the urgent part of
each sweep lasted 630 to 1,050 cycles under the probe stream, so the burst
would need a step every 10 to 16 cycles.

floor_note_park fences on the fill note itself and fails on seeds 1 to 3 as
well. On every seed each full burst of 601 fences made 526 context epoch
steps in 14,890 to 14,980 cycles (28.3 or 28.4 cycles a step). Of the 3,000
fences of a run, 2,626 followed a note and advanced, 301 to 321 had no note
and left the epoch, the rest were not decided, and no status was blocked.
Every response matched the model, the array checker found no violation, and
each of the 1,102 to 1,112 fences of the third VM took effect by t+2. A
lookup handshaken in the status cycle t+2 of a fence reaches dkt_ctx with its
note at t+23 or later, so the next fence cannot advance unless it is
handshaken at t+22 or later. The floor trails the epoch by one sweep, so the
last 127 steps before a park must fit in two urgent sweeps, at most
2 x 1,541 = 3,082 cycles. A step every 22 cycles would need both sweeps to
last at least 2,794 cycles, within 10% of their bound. In runs outside the
testbench, the stimulus without the second fences stepped once in 25.6
cycles, and with ``+sweep_log`` the shortest sweeps of a burst took 936 to
1,476 cycles. Fixed fence delays of 19 to 22 cycles, lookups streamed every 1
to 10 cycles, or a second fence after a note in the status cycle of an
advance all stepped less often (27 to 44 cycles a step).

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Folder
     - Coverage
   * - dv/unit/lib
     - Prefix primitives, round-robin arbiter, age matrix, FIFO and RAM
       wrapper against loops written in the testbench.
   * - dv/unit/ctx
     - Resolve, allocation and eviction with pins, every fence kind with its
       kill and probe masks at exactly t+2 (fence_kinds), used-bit skip
       (used_skip), floor block and unblock after a sweep (floor_block), a
       512-fence burst with fills between (burst512), split escalation,
       reset under traffic, VMID and context evictions whose victim meets
       its epoch floor after it was chosen (evict_blocked), and evictions
       behind a fence offered in every cycle, each within its bound
       (evict_fence_stream).
   * - dv/unit/wsched
     - Four-lane merges, queue-full backpressure, oldest-first starts,
       poisoned walkers, and result broadcast with every slot exactly once.
       The VS permission classes of every walker are predicted a cycle
       ahead from the testbench's own record of the slots that the walker
       holds and the classes that those slots offer in that cycle, and must
       be zero for a free walker and in reset. A slot that matched several
       records when it was accepted may sit with any of them, so until the
       broadcast names its walker the check requires the classes of the
       slots that can only belong to this walker and allows no class beyond
       those of the slots that can. Every walk is then checked again cycle
       by cycle against the classes that the slots of its broadcast offered.
       need_masks changes the classes of every slot in every cycle and
       requires 50,000 cycles in which a walker's classes change while it
       keeps its slots. It also adds four-lane merges, misses that join an
       entry in its start cycle and misses attached to busy walkers.
   * - dv/unit/wsched, forced_misses
     - Forced and unforced misses on two contexts and three pages, 45% of
       them forced and 40% on the key of a running walk, with one key on
       every lane in a quarter of the idle cycles. The testbench places a
       forced miss in the pending entry of its key, in the new entry of a
       lower lane of its key or in a new entry, never with a walker, and
       lets it follow an unforced lower lane only while no walker holds the
       key. A forced slot must be answered by a walk that started no earlier
       than its acceptance, and from the second cycle of that walk on the
       walker's classes must contain the class that the slot offered in the
       cycle before. Each seed requires at least 20 of each kind of
       collision. The rarest, a forced miss behind an unforced lower lane
       that leads a new entry, occurred 74 and 62 times on seeds 1 and 2.
   * - dv/unit/wsched, forced_full and forced_reset
     - The same share of forced misses on six and three contexts of eight
       pages. forced_full stalls walker starts for 300 of every 600 cycles,
       so forced misses meet a full pending queue (49,227 refusals and 2,320
       attachments when full on seed 25), and forced_reset resets the unit
       every 1,700 cycles (11 resets on seed 27). Each seed requires 2,000
       forced misses and 100 beside a walker of their key.
   * - dv/unit/walk
     - Every mode and leaf size at both stages, every structural fault, AXI
       errors at random and on every G-stage read of the final
       guest-physical address (an access fault with no fill), exact read
       counts, poison at every step with restart, 16 walks in flight,
       backpressure and reset, and a G-TLB hit whose G-stage leaf denies the
       implicit read of a VS table (gtlb_implicit). Every fill must equal an
       entry that the reference walk of the same page writes. A fence swept
       over the end of a walk must set ``no_fill`` whenever it lands before
       the cycle in which the result is presented, no fill may be handshaken
       after the cycle in which a covering fence reaches the walker, and a
       result that carries ``no_fill`` after some fills needs such a fence
       between its last fill and the result. The entries filled before the
       fence are removed by the fence's own kill or probe at the arrays,
       which this testbench does not model. backpressure fails when no fence
       stops a commit in progress (on seed 8 a fence stops the commits of 13
       walks, and 9 of them answer with ``no_fill`` after one to three
       fills). Every other test drives ``walker_need_i`` with every class
       set. In vs_need each walker gets the classes of one to four random
       requests, and a two-stage walk whose VS leaf passes none of them in
       the testbench's own permission check must end at the leaf with
       FAULT_AT_VS_PERM, read nothing after it and fill nothing. A walker's
       classes change only before its first step or after its result, each
       time to a set with the other outcome. In vswc_global the VS pointers
       carry G at random levels and the VS walk cache answers with the
       entry's global bit or a random one. Every VS walk-cache fill and L2
       fill must carry the OR of the answer's bit and the G bits of the VS
       entries read below it.
   * - dv/unit/sdn
     - Four fence units joined as a tree with delayed credits: every fence
       kind, parked retries, probes, broadcasts from every instance, the
       restart hold across the links and reset in mid-traffic. The relookup
       hold is checked every cycle against the testbench's count of the
       lookups of each miss slot that carry the relookup bit, among first
       lookups and forced walks with and without it. A waiting eviction withholds the grant
       of every source for one cycle (evict_withhold).
   * - dv/unit/wc
     - VS walk cache levels and fences, G-TLB sizes, replacement, epochs, G
       walk cache, the lookup hold during a GPA probe, scrub and epoch wrap,
       and the L2 bank (replacement, scrub and the age guard against a probe
       stream). Every VS answer must carry the G bit of the entry that
       answers, and a miss carries none. vswc_global fills every level with
       the bit set and clear, replaces entries with the other value, and
       kills or probes a hit in its own lookup cycle, which must answer a
       miss.
   * - dv/unit/l2
     - The 1G array and the L2 collector at the reduced sizes (``DKT_SMALL``,
       four entries and four cores). huge_victim fills every entry, looks every page up
       from one core each in every cycle of a stream of 4 to 8 cycles, and
       fills a fifth page from the third cycle of the stream on. The fifth
       page must then hit from every core, exactly three of the four old
       pages must still hit, and every answer must carry the slot of its
       lookup and, on a hit, the data filled for its page. Each seed runs
       200 rounds.
   * - dv/unit/l2, collect_force
     - dkt_l2_collect at the reduced sizes. About half of the lookups carry
       ``force_walk``, and the others get their bank and 1G results in
       random later cycles, under random backpressure on the miss lanes.
       Every lookup must leave exactly once within 400 cycles, as a hit with
       its payload after its last result or as a miss on the lane of its
       core with its page, VMID index, context index and force flag. Each
       seed runs 20,000 cycles and requires 1,000 forced misses, other
       misses and hits.
   * - dv/unit/regs
     - Every value of the register header in ``include/``, compiled as C++
       into the testbench's DPI code, against the encodings, the flit and
       strap field positions and widths, the flit and strap widths and the
       credit bits of ``dkt_pkg``, in both directions, so a value missing
       from either side also fails. A field that the header names by one
       ``_BIT`` macro must be one bit wide in ``dkt_pkg``. The test also reads
       the header text and fails on a macro that it does not check. The 33
       values outside the flit, credit and strap layouts are compared once
       more with the C reference model, the exception codes through its
       cause function and the permission bits through its translations of
       four Sv39 leaves that differ in one permission each.

Every unit testbench ends its run through ``tb_unit_pkg`` in
``dv/unit/common``, which stops with ``$fatal`` and ``TEST FAILED`` when any
error was counted and prints ``TEST PASSED`` otherwise. The package also
reads ``+test`` and ``+seed`` for every unit except dv/unit/regs, which has
a single test. Without ``+test`` the unit's default test runs, and without
``+seed`` the seed is 1. The folder holds no tests of its own.

A copy of the RTL that shows the poison to the walker commit one cycle late
fails the fill check of dv/unit/walk in backpressure (seed 8), done_fence and
every seed of stress and poison. Fills after an address probe move no
epoch, so only this check reports them.

Formal
------

``make formal`` runs every task of the eleven SymbiYosys files in
``dv/formal``, then builds the same wrappers in Verilator and runs their
properties as concurrent assertions on random stimulus (tb_formal,
tb_formal_units and tb_formal_sdn), 20,000 cycles on each of seeds 1 to 3.
It prints one line per proof and per seed and fails on any other result
than a pass, including a time-out of fifteen minutes or a missing tool. A
k-induction that closes is a proof for every depth, so only the cover run is
bounded. The whole target takes about four and a half minutes with JOBS=2,
most of it the three dkt_wsched sizes and the larger dkt_ctx_epochs size.

.. list-table::
   :header-rows: 1
   :widths: 20 24 18 38

   * - File
     - Module
     - Engine and depth
     - Left out
   * - dkt_fifo.sby
     - dkt_fifo
     - abc pdr, unbounded
     - other widths and depths
   * - dkt_rr_arb.sby
     - dkt_rr_arb
     - abc pdr, unbounded
     - the widths that the block uses (3 to 128)
   * - dkt_age_matrix.sby
     - dkt_age_matrix
     - abc pdr, unbounded
     - other widths
   * - dkt_bank_arb.sby
     - dkt_bank_arb
     - abc pdr, unbounded
     - other values of ``AGE_LIMIT``
   * - dkt_reduce.sby
     - dkt_prefix_or, dkt_find_first, dkt_any_match, dkt_all_done
     - abc pdr, unbounded
     - widths above 13
   * - dkt_wsched.sby
     - dkt_wsched, dkt_wsched_merge
     - abc pdr, unbounded
     - the block's sizes, the result payload, the pinning references and
       the bound on how often the rotating lane order lets a waiting miss be
       passed
   * - dkt_walk_issue.sby
     - dkt_walk_issue
     - abc pdr, unbounded
     - everything of dkt_walk but the read flags
   * - dkt_ctx_epochs.sby
     - dkt_ctx_epochs
     - abc pdr, unbounded
     - the block's sizes, the tables, rebinding, scrub urgency, the real
       scrubber and the arrays' own epoch checks
   * - dkt_sdn_link.sby
     - dkt_sdn_link_tx, dkt_sdn_link_rx
     - abc pdr, unbounded
     - see Shootdown link and tracker
   * - dkt_sdn_track.sby
     - dkt_sdn_track
     - smtbmc yices, k-induction of length 6, unbounded
     - see Shootdown link and tracker
   * - dkt_unit_cover.sby
     - the dkt_wsched, dkt_walk_issue and dkt_ctx_epochs wrappers
     - smtbmc yices, cover to a depth of 24 cycles
     - proves no property, it shows that each case is reached

No proof covers more than the module it wraps, and each holds at the sizes
given only. The fence protocol across units and instances is checked by the
rumur models and by simulation. Reset is asserted in the first cycle and is
free afterwards, so every property also holds across reset in mid-traffic.
The properties are clocked assertions of one expression each, because
read_slang takes nothing else. An implication is written as ``!a || b``, and
a counter or a history register in the wrapper stands in for a sequence.

Library proofs
~~~~~~~~~~~~~~

Each library proof wraps one module with a reference written beside it (a
shift-register queue for the FIFO, an oldest-first list of slots for the age
matrix, plain loops for the reductions) and asserts equality with it every
cycle. The bank arbiter proof bounds waits instead. Its inputs are free
except for the two rules that the L2 bank and the G-TLB keep: an aged lookup
is valid, and a valid lookup is pending. tb_formal drives the same wrappers
with reset about once in 1,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Property
     - Module
     - Sizes
   * - Output data equals the head of the reference queue (nothing lost,
       duplicated or reordered), count equals the reference count, valid
       exactly when not empty, ready exactly when not full from the second
       cycle after reset, no push when full, no pop when empty (InOrder,
       CountExact, EmptyExact, FullExact, NoOverflow, NoUnderflow)
     - dkt_fifo
     - WIDTH 3, DEPTH 4 and 3
   * - Grant one-hot or zero and a subset of the requests, found exactly
       when a request is present, index names the grant (GrantOneHot,
       GrantRequested, FoundExact, GrantWhenFound, IndexMatches)
     - dkt_rr_arb
     - WIDTH 4 and 5
   * - A request held high is granted after at most WIDTH-1 advancing
       grants to other requesters, so within WIDTH cycles when advance_i is
       held (WaitBounded). A limit of WIDTH-2 fails, so the bound is exact.
     - dkt_rr_arb
     - WIDTH 4 and 5
   * - Oldest requester, its index and found equal the first requester in
       the reference order list, which appends new slots in index order
       (FoundExact, OldestExact, IndexExact)
     - dkt_age_matrix
     - WIDTH 4 and 3
   * - Prefix OR, find-first grant, index and found, any-match and all-done
       equal a loop over the bits (PrefixExact, FirstGrantExact,
       FirstIndexExact, FirstFoundExact, AnyExact, DoneExact)
     - dkt_prefix_or, dkt_find_first, dkt_any_match, dkt_all_done
     - WIDTH 2, 3, 5, 8 and 13
   * - The fill age counter stays at or below AGE_LIMIT+1 and the urgent
       scrub age counter at or below AGE_LIMIT+3, both read by hierarchical
       reference, and an aged lookup is granted after at most five aged
       cycles without a grant (FillAgeBounded, ScrubAgeBounded,
       AgedWaitBounded). Each limit one lower fails, so the bounds are
       exact.
     - dkt_bank_arb
     - AGE_LIMIT 8

Every library proof passes unbounded with abc pdr. The units use these
modules at larger widths, where simulation covers them.

Unit proofs
~~~~~~~~~~~

The walk scheduler, the request issue of the walkers and the epoch registers
are proved through wrappers that build a legal environment from free inputs
instead of assuming one. dkt_wsched and dkt_wsched_merge take ``WALKERS``,
``PENDING_ENTRIES``, ``LANES`` and ``SLOTS``, and dkt_ctx_epochs takes
``ENTRIES`` and ``EPOCH_BITS``, each defaulting to the package size, so the
proofs run small and the block is unchanged.

A property that a unit can state on its own is computed into a named signal
of the unit (``owner_live``, ``sent_once``, ``snapshot_in_window`` and the
like), which the unit asserts with its own macros and the wrapper asserts by
hierarchical reference, so renaming the signal breaks the proof. A property
that needs a reference is asserted twice. The wrapper builds its reference
from the environment that it drives, and the unit builds one of its own from
its ports in code compiled only while SYNTHESIS is undefined. The proofs read
the units with SYNTHESIS defined, which leaves the units' copies out, and the
units' copies run in every unit and top-level test.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Property
     - Module
     - Sizes
   * - An owned miss slot belongs to a valid pending entry or a busy walker,
       every valid entry and busy walker holds a slot, and no slot refers to
       a walker that is not busy (OwnerIsLive, PendingHoldsSlot,
       WalkerHoldsSlot, FreedUnreferenced)
     - dkt_wsched
     - three sizes, below
   * - No two valid pending entries hold one key, and a start names a walker
       that is free and not busy and a valid entry that holds the start's
       key (PendingKeyUnique, StartOnFreeWalker, StartFromPending)
     - dkt_wsched
     - three sizes, below
   * - The owned slots equal a reference set that adds a slot when its miss
       is accepted and removes it when a result broadcast names it, the
       broadcast names owned slots only, and the record that owns a slot
       holds that slot's own key (OwnedExact, ReleaseOwned, OwnerKeyMatches)
     - dkt_wsched, wrapper and unit
     - three sizes, below
   * - The VS permission classes of each walker equal the OR of the
       classes that its owned slots offered in the cycle before
       (WalkerNeedFromSlots)
     - dkt_wsched, wrapper
     - three sizes, below
   * - An accepted forced lane is owned by a pending entry, never by a
       walker (ForcedOwnerPending). The wrapper drives a free force bit on
       every lane, and the cover ForcedBesideWalker reaches a forced lane
       accepted while a walker of its key takes attachments.
     - dkt_wsched, wrapper
     - three sizes, below
   * - A request is sent only while no earlier request of its requester is
       open, and a requester is taken only while none of its requests is
       held or open (OneOpenPerRequester, TakenOnlyWhenClosed)
     - dkt_walk_issue
     - WIDTH 4, 5 and 16
   * - No AR is sent on an ID that has a read open, counted from the IDs
       sent and answered at the port. A walker is taken only when it wants a
       read, is not poisoned and waits for none, and every R beat finds its
       walker waiting (OneReadPerId, TakenWanted, AnswerAwaited)
     - dkt_walk_issue, wrapper and unit
     - WIDTH 4, 5 and 16
   * - An epoch never advances onto its floor, and the sweep snapshot lies
       in the window from the floor to the current epoch
       (NoAdvanceOntoFloor, SnapshotInWindow)
     - dkt_ctx_epochs, wrapper and unit
     - ENTRIES 2 and EPOCH_BITS 3, ENTRIES 3 and EPOCH_BITS 4
   * - An epoch never advances onto the value of a live SRAM entry, a live
       entry's epoch lies in the window from the floor to the current epoch,
       and a live entry that holds the current epoch has the used bit set
       (NoAdvanceOntoLive, LiveWithinWindow, CurrentLiveIsUsed)
     - dkt_ctx_epochs, wrapper and unit
     - ENTRIES 2 and EPOCH_BITS 3, ENTRIES 3 and EPOCH_BITS 4

Every unit proof passes unbounded with abc pdr. dkt_wsched is proved with
two walkers, two pending entries, two lanes and four slots, the same with
four lanes, and three walkers, three pending entries, two lanes and four
slots. dkt_walk_issue at WIDTH 16 is the size of the block.
``dv/formal/dkt_unit_cover.sby`` reaches the cases that make each proof worth
having: a result that frees two slots, a miss attached in the cycle its entry
moves to a walker or its walker's result is accepted, every entry and walker
busy, three reads open at once, a send, a take and an answer in one cycle, a
request withdrawn by poison beside a send, a walker poisoned in the cycle it
is taken, a full window with a live current entry, an epoch wrapping past
zero with a live entry, and a floor raised under a live entry.
tb_formal_units runs the three wrappers at larger sizes (four walkers, four
pending entries, four lanes and 16 slots, WIDTH 16, four epoch registers of
three bits), with reset about once in 2,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Wrapper
     - Environment and reference
   * - dkt_wsched
     - A lane holds its miss until it is accepted and offers a slot only
       when no other lane offers it and the unit does not own it. Misses
       carry one page bit and one context bit, so four keys meet often. A
       walker is busy from its start until some time after its result, gives
       a result only while busy and not yet answered, and refuses
       attachments at random while busy, as a poisoned walker does. The
       result payload is zero. In the unit, a slot is owned from the cycle
       after its miss handshake at a lane until the cycle after a result
       broadcast names it, and its key is the context index and page of that
       miss. Every slot offers all twelve VS permission classes, which
       change freely in every cycle. A register of the wrapper holds for
       each walker the OR of the classes of the slots that the reference set
       owns and whose owner in the unit is that walker, so the property
       reads the unit's owners, which OwnerKeyMatches covers.
   * - dkt_walk_issue
     - The read flags of each walker (``want_read``, ``wait_read`` and the
       poison) are rebuilt with the equations of dkt_walk, and the step
       pipeline is a free input that asks for a read only while the walker
       has none wanted or waiting, which dkt_walk checks in simulation with
       OneStepAtATime. The memory answers any open read after any delay and
       in any order. In the unit, the requester named by ``taken_o`` is
       recorded with the output register, a send opens it and an answer with
       its index closes it. In dkt_walk the index is the walker number, which
       is also the ARID, and the same checks also run on the VS walk cache
       and G-TLB request ports, with the cache response as the answer.
   * - dkt_ctx_epochs
     - One SRAM entry of one watched register stands for every entry of
       every register, because the register is chosen freely while no entry
       is watched and no sweep runs. The entry is written by a fill whose
       note is current, can be overwritten or evicted at any time, and is
       removed by a sweep that finds its epoch stale when it visits the
       entry's set. Sweeps run one at a time and end only after visiting the
       entry at least once. A fence applies only while ``block_o`` is low.
       The arrays drop a fill whose epoch moved before its write, so the
       entry is live from its note on. In the unit, each register keeps the
       set of epoch values that an SRAM entry may still hold. A current fill
       note adds the current value, and a sweep keeps only the values that
       were current at some cycle from its start to its done.

Shootdown link and tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~

The link proof (dkt_sdn_link_formal) connects one dkt_sdn_link_tx to one
dkt_sdn_link_rx, flits one way and credit pulses the other, through LATENCY
register stages in each direction, with one reset for both ends and the
wire. The sender is offered free response flits (DONE or HOLD) and request
flits (APPLY), each with two free tag bits, and the receive buffer is popped
on a free input, so the request consumer can stall for ever. The wrapper
counts per class the credits that the sender holds, the flits sent and not
yet consumed and the credit pulses on their way back, and keeps a reference
queue of the flits in flight in each class.

The tracker proof (dkt_sdn_track_formal) gives dkt_sdn_track only what a tree
can give: a push while the table is not full, a local completion for a live
apply of another origin that has not yet completed, an ack from a present
child for the next apply that the child has not acked, and a done from the
parent for the next acked apply. Acks and dones carry the origin and tag of
the apply they name. Own completions, readies and the straps are free, and
the straps change only in reset. A reference table holds the live applies
oldest first, with the slot each was given and whether its local apply is
complete, and counts how many have been acked up, done by the parent, acked
by each child and done to each child. An absent child is left out of every
condition, so a property that holds with it absent shows that it is never
waited for.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Property
     - Module
     - Sizes
   * - A flit is sent only while the sender holds a credit of its class, the
       sender's counter equals the reference count and never exceeds the
       credit count, only sent flits are consumed, and credits held, flits
       outstanding and pulses returning add up to the credit count
       (SendHasCredit, CounterExact, CreditNoOverflow, ConsumedWasSent,
       CreditsConserved)
     - dkt_sdn_link_tx, dkt_sdn_link_rx
     - CREDITS 2 with LATENCY 0, 3 with 1, and 4 with 2
   * - Exactly one credit pulse of the class comes back in the cycle after
       each consumed flit (CreditOncePerFlit)
     - dkt_sdn_link_rx
     - as above
   * - Response ready exactly while a response credit is held, whatever the
       request side does, and request ready exactly while a request credit
       is held and no response is offered (RspReadyExact, ReqReadyExact). A
       response waits at most ``2 * LATENCY + 3 - CREDITS`` cycles, and not
       at all when the credits cover the round trip (RspWaitBounded). A
       bound one cycle lower fails at every size, so the bound is exact.
     - dkt_sdn_link_tx, dkt_sdn_link_rx
     - as above
   * - The receive buffer never overflows and holds a request exactly when
       one has arrived and not been popped, and each class delivers its
       flits in the order sent, message, hold and tag bits compared
       (BufferRoom, BufferExact, ReqInOrder, RspInOrder)
     - dkt_sdn_link_rx
     - as above
   * - The table holds exactly the reference's live applies, slot by slot
       from the oldest, every pointer is the reference count from the
       oldest, a push gets a slot that no live apply holds, and the table is
       full exactly when DEPTH applies are live (TableExact, PointersExact,
       SlotUnused, FullExact)
     - dkt_sdn_track
     - DEPTH 2 and 4, two children, every strap setting
   * - An ack is offered exactly when the oldest unacked apply has completed
       locally (the own fence's completion for an own apply) and every
       present child has acked it, never at the root, and names that apply
       (AckExact, AckInOrder)
     - dkt_sdn_track
     - as above
   * - A done is offered to a child exactly while the child is present and
       has had fewer dones than the applies done at this instance (acked at
       the root, done by the parent elsewhere), and names the next one
       (DoneExact, DoneInOrder)
     - dkt_sdn_track
     - as above
   * - The origin is answered exactly once per own apply, at the root when
       it is acked and elsewhere when its done arrives, with its tag
       (AnswerExact, AnswerTag)
     - dkt_sdn_track
     - as above
   * - The unit's own pointer order assertions (PointerOrder,
       ChildPointerOrder)
     - dkt_sdn_track
     - as above

The link proofs pass unbounded with abc pdr. The tracker proofs pass as
k-induction of length 6 with smtbmc and yices, because TableExact and
PointersExact make the properties inductive within six cycles, which closes
in seconds where abc pdr took minutes at DEPTH 4. CREDITS of the link ends
and DEPTH of the tracker default to the package values, so the design is
unchanged at default sizes.

The properties that need the reference run as concurrent assertions in
tb_formal_sdn, which drives three links (CREDITS 2 with LATENCY 0, 3 with 1,
and 4 with 2) and four trackers (DEPTH 2 at the root with both children,
DEPTH 4 with one child, DEPTH 4 with none, and DEPTH 32 with both). The
properties that a unit can state alone are assertions in the unit and run in
dv/unit/sdn and both top-level testbenches.

================  ==========================================================
Module            Assertions
================  ==========================================================
dkt_sdn_link_tx   CreditNoUnderflow, CreditNoOverflow, CreditInRange,
                  RspNotBehindReq
dkt_sdn_link_rx   ReqBufferNoOverflow, ReqCreditPerPop, RspCreditPerArrival
dkt_sdn_track     TableNoOverflow, AckBehindWrite, DoneBehindAck,
                  ChildAckOrder, ChildDoneOrder, DoneOnlyPresent, and the
                  input checks AckHasApply, AckInOrder, DoneHasAck,
                  DoneInOrder, PushNotFull and LocalDoneLive
================  ==========================================================

These proofs leave out the following:

- A reset of one end of a link alone, which the interface does not
  support.
- Flit fields other than message, hold and tag, which are zero in the link
  proof. The data path of the receive buffer is covered by the FIFO proof.
- Progress of the request class. Requests wait behind responses by design,
  and a sender that offers a response in every cycle can hold requests back.
- The choice among hold changes, acks and dones in dkt_sdn_tree, and the
  own-completion bits and tags that dkt_sdn_tree keeps, which the tracker
  proof takes as free inputs.
- The tracker's default DEPTH of 32, which runs only in tb_formal_sdn, and
  any child count other than two.
- The behaviour of the neighbours. The tracker proof assumes acks and dones
  that name outstanding applies in order. The unit asserts that in
  simulation, and nothing proves it across instances.

Planted faults
~~~~~~~~~~~~~~

Each fault below was planted in a copy of the RTL, run by hand and not as
part of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Fails
   * - FIFO read pointer wrapping to one
     - dkt_fifo proof
   * - Age matrix ordering simultaneous allocations the other way round
     - dkt_age_matrix proof
   * - Mutant rows M02 and M31
     - OwnerIsLive and OwnedExact. M31 also fails OwnedExact first in
       dv/unit/wsched merge_random.
   * - Owned slots that a result never releases, and a walker key loaded
       with the page of the oldest pending entry
     - OwnedExact and OwnerKeyMatches in the unit, each as the first error
       of dv/unit/wsched merge_random on seeds 1 and 2
   * - An issue register that sends its request again after the handshake
     - OneOpenPerRequester and AnswerAwaited in the proof, and OneReadPerId
       first in dv/unit/walk stress on seeds 6, 7, 12, 21 and 22. With
       ``+verilator+error+limit`` raised, the same run shows it on the AR, VS
       walk cache and G-TLB request ports, beside OneOpenPerRequester.
   * - Floors loaded from the current epoch instead of the snapshot
     - SnapshotInWindow and LiveWithinWindow
   * - A used bit that notes never set
     - CurrentLiveIsUsed
   * - A sweep snapshot loaded again at every fence apply
     - no proof (the snapshot stays in the window). dv/unit/ctx stops it
       first, with the scrubber not urgent while a window is half used, and
       with the error limit raised NoAdvanceOntoLive fails in floor_block,
       starved (seeds 15 and 16) and evict_blocked.
   * - A response ready that also waits for the request side, a request
       credit returned on arrival instead of on the pop
     - dkt_sdn_link proof
   * - An ack that waits for an absent child, a done offered to an absent
       child, a table slot freed before the done of the second child
     - dkt_sdn_track proof

Mutants
-------

Each row of ``dv/mutants/table.tsv`` is a deliberate one-line fault in the
RTL, given as the old and new text of the line and the test that must fail
on it. ``make mutants`` applies every enabled row to its own copy of the
repository, and a row counts as killed only when its test fails there after
passing unmutated. A build error, a wall-clock time-out or a test that fails
unmutated fails the target. A testbench's own cycle watchdog is a failure of
the test and counts as a kill.

The table holds 40 rows, all enabled. Thirty were drawn by
``scripts/draw_mutants``, which picks lines at random across the units, half
of them in control logic, and a fault for each from a fixed list of
operators. M30 left the table because it does not build, and M31 was drawn
in its place. M16, M17 and M19 are equivalent, proved by eqy, and the README
gives the sizes of those proofs. In the ``bash .ci/run`` of commit f729345,
``make mutants`` killed 34 rows, proved M16 equivalent and waived M17 and
M19.

Rows M32 to M41 were placed by hand on lines that changed after the draw and
are not part of the drawn sample. Each plants a plausible design error and
is killed by a unit test. The first error of each run is given below. For
M36 and M37, where an assertion of the RTL stops the run, the first error of
the testbench's own checks is taken from a rerun with
``+verilator+error+limit+100000``.

.. list-table::
   :header-rows: 1
   :widths: 7 20 30 16 27

   * - Row
     - Line
     - Fault
     - Test
     - First error
   * - M32
     - dkt_sdn, grant eligibility
     - A fence is granted in the cycle of an eviction request.
     - sdn evict_withhold, seed 16
     - A grant beside an eviction request at cycle 6, then
       NoGrantForEviction.
   * - M33
     - dkt_ctx_resolve, evict_stalled
     - The eviction request is raised when the second fence stage is free
       instead of when a fence occupies it.
     - ctx evict_fence_stream, seed 23
     - A resolve behind the fence stream does not finish within its bound
       (cycle 4,632).
   * - M34
     - dkt_ctx_resolve, alive_q reset
     - The alive flop resets to 1, so the resolve ready follows a request
       held across reset.
     - ctx reset_traffic, seed 21
     - An output active during reset.
   * - M35
     - dkt_sdn_relookup, at_limit
     - The relookup hold is decoded from the registered count, one cycle
       late.
     - sdn relookup, seed 15
     - The hold is low in the cycle after the relookup that reaches the
       limit (cycle 15), then HoldMatchesCounts.
   * - M36
     - dkt_wsched_merge, free-entry count
     - The count of free entries below an entry wraps at 8 instead of
       saturating at LANES.
     - wsched merge_random, seeds 1 and 2
     - FreeGrantOneHot at cycle 5. The testbench finds 8 pending references
       against 4 in its model at cycle 7.
   * - M37
     - dkt_walk_step, check_read
     - A VS read step is not presented to dkt_pte as valid, so the walk
       decides on the previous PTE result.
     - walk count, seed 1
     - PteStageAligned at cycle 52. The testbench sees a wrong read address
       at cycle 55.
   * - M38
     - dkt_sdn_relookup, relooked
     - Every lookup of a busy slot counts, forced walks and first lookups
       included.
     - sdn relookup, seed 15
     - The hold is high from cycle 5, after a first lookup and a forced walk
       without the relookup bit.
   * - M39
     - dkt_wsched_merge, walker_match
     - A forced lane matches busy walkers of its key like any other.
     - wsched forced_misses, seeds 1 and 2
     - ForcedJoinsNoWalker at cycle 12 and 9. The testbench finds one
       pending reference fewer than its model at cycle 13 and 10.
   * - M40
     - dkt_wsched_merge, peer_match
     - A forced lane follows any lower lane of its key, also one that
       attaches to a busy walker.
     - wsched forced_misses, seeds 1 and 2
     - FollowerLeads at cycle 18 and 9. The testbench finds one pending
       reference fewer than its model at cycle 19 and 10.
   * - M41
     - dkt_l2_collect, miss_d
     - A miss never carries ``force_walk``.
     - l2 collect_force, seeds 1 and 2
     - The first forced miss arrives at its lane without the flag.

Run alone with ``scripts/run_mutants --only``, JOBS=2 and ccache disabled on
a shared machine, the mutated builds of M32 to M37 took 27 s, 47 s, 52 s,
28 s, 33 s and 51 s, and every test run took under a second except
evict_fence_stream (7 s). M35 and M38 ran together in 64 s, builds
included.

Probe of later tests
~~~~~~~~~~~~~~~~~~~~

A second sample of ten faults was drawn on commit 341c991 to probe the tests
added after the table. These are deliberate test bugs, each applied to its
own copy of the repository. They are not rows of ``dv/mutants/table.tsv`` and
``make mutants`` does not run them.

They were drawn with ``scripts/draw_mutants --add 10``, half in control
logic. The script draws uniformly over the candidate lines of ``rtl/`` and
cannot weight recently changed units. It calls shuf without a seed, so shuf
was run with ``--random-source`` reading ``openssl enc -aes-256-ctr -pass
pass:41 -nosalt -pbkdf2 </dev/zero``, and a second draw with that source
gave the same ten lines. The script numbered them M38 to M47. They are
called P1 to P10 here because those ids may be taken by later rows of the
table.

Each fault was run against every line of its unit testbench's tests file,
and P4 against dv/tb smoke, l1_hit_rate and l2_hit_latency, with
``scripts/run_tests --mutant`` and JOBS=2. The same lines passed on the
unmutated RTL, built the same way. Where an RTL assertion stops the run,
the failing test was also run with ``+verilator+error+limit+100000`` to
find the first error of the testbench's own checks.

.. list-table::
   :header-rows: 1
   :widths: 6 20 30 16 28

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - P1
     - dkt_sdn_tree, 268
     - A child's request never enters the order at the root.
     - sdn, 13 of 16 lines fail
     - Killed. hold_long seed 13 accepts a fence while a hold is open at
       cycle 513, and the broadcast tests end with fences outstanding.
   * - P2
     - dkt_sdn_tree, 407
     - A done is sent down only while a hold is also waiting.
     - sdn, 13 of 16 lines fail
     - Killed. bcast_latency seed 11 sees a done before the ack on that
       link at cycle 25. DoneInOrder fails in the tests that stop first.
   * - P3
     - dkt_ctx_epochs, 158
     - Every epoch advance counts as an advance onto a live epoch.
     - ctx, 16 of 21 lines fail
     - Killed by NoAdvanceOntoLive. The line feeds only that assertion, so
       the design is unchanged and the testbench's own checks pass.
   * - P4
     - dkt_l2_collect, 87
     - A lookup's pending sizes keep only those that arrive, so every L2
       lookup ends as a miss before its banks answer.
     - dv/tb, all 3 lines fail
     - Killed by ArrivalExpected. l2_hit_latency seed 1 also fails its own
       check with a 4K L2 hit answered after 34 cycles. smoke and
       l1_hit_rate pass their own checks, since a walk returns the same
       translation.
   * - P5
     - dkt_wsched, 426
     - The walker-free check of a start is inverted.
     - wsched, 10 of 10 lines fail
     - Killed by StartOnFreeWalker. The line feeds only that assertion, so
       the design is unchanged and the testbench's own checks pass.
   * - P6
     - dkt_wsched, 216
     - A walker key is loaded in every cycle except the start.
     - wsched, 10 of 10 lines fail
     - Killed. OwnerKeyMatches in merge_random seed 1, and the testbench
       finds 2 pending references against 1 in its model at cycle 17.
   * - P7
     - dkt_ctx_resolve, 366
     - A resolve that finds a free context entry writes it but does not
       complete.
     - ctx, 12 of 21 lines fail
     - Killed. CtxKeyUnique in evict_pinned seed 4, and random seed 11
       reads context sizes 000 against 100 in the model at cycle 396.
   * - P8
     - dkt_vswc, 62
     - The alive flop stays low after reset, so the VS walk cache is never
       ready.
     - wc, 12 of 25 lines fail
     - Killed. vswc_levels seed 1 finds a lookup not answered at cycle 24.
   * - P9
     - dkt_sdn_drain, 107
     - The drain table's write pointer does not advance on an allocation.
     - sdn, 15 of 16 lines fail
     - Killed. DrainDoneOutstanding, and local_random seed 2 sees a local
       fence done before its drains and probes at cycle 126.
   * - P10
     - dkt_vswc, 168
     - A fill is dropped when its page matches the probe address, whatever
       the probe's valid bit and context.
     - wc, 11 of 25 lines fail
     - Killed. vswc_fence seed 2 gets a miss where the model allows a
       level-0 hit at cycle 63.

Every row was killed, so no test was added. P3 and P5 mutate logic that
exists only for an assertion, and they show that the assertion fires rather
than that a design fault is seen.

Coverage
--------

``make coverage`` measures line and branch coverage of ``rtl/`` and checks
the cover points of this plan. Every model that ``make test`` builds counts
line, branch and cover-property coverage of ``rtl/``
(``dv/coverage/rtl_only.vlt`` keeps the testbench free of counters), and the
target merges the data of the runs named in ``dv/coverage/runs`` with
verilator_coverage and counts the points that fall in ``rtl/`` by unit. How
it reuses the runs of ``make test`` is given in the build and test flow
document.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Folder
     - Runs
   * - dv/unit/ctx, sdn, wsched, wc, lib, l2
     - every line of the tests file
   * - dv/unit/walk
     - restart (a poison at each walk step) and gtlb_implicit (seed 24, a
       G-TLB hit that denies the implicit read of a VS table)
   * - dv/tb
     - epoch_wrap 1, fence_burst, reset_walks 1, random 5 (20,000
       requests), reset, fence_random 1, smoke, modes, corners, merge,
       same_page, asid_zero 1, l1_hit_rate, l2_hit_latency, walk_reads,
       fence_take_effect, fence_sweep, fence_all_cores, fence_split,
       fence_poison, fence_corners and fence_stream
   * - dv/tree
     - every line of the tests file, so the tree paths of dkt_sdn are
       counted where the four-instance testbench runs them

The other lines of ``dv/tb`` and ``dv/unit/walk`` are not selected.

Verilator places a line point on each block of procedural code (always
blocks, functions, case arms) and a branch point on each arm of an if or a
conditional operator. The line figure counts the source lines those blocks
span, so continuous assignments and declarations carry no point. A point is
covered when any instance in any build reaches it. The data file is written
only at $finish, so a run that stops on an error adds nothing, and a run that
fails as a listed known issue is not counted.

The target fails when any of the following holds:

* total line or branch coverage of ``rtl/`` is below 90%,
* a cover property of the RTL is not reached, or a cover point of
  ``dv/coverage/points.tsv`` is not hit,
* a build fails or times out, or a selected run fails, times out or writes
  no data (a known issue is reported and not counted),
* a line of the runs, exclusion or point files, of a tests file or of a
  coverage data file cannot be parsed, an exclusion matches no line or no
  point, or a unit folder of ``rtl/`` has no point in the data.

The per-unit table is written to ``coverage/summary.txt`` and every missed
point to ``coverage/missed.txt`` in the build folder, with annotated sources
in ``coverage/annotated``.

Exclusions are listed in ``dv/coverage/exclusions.tsv`` by file and source
text, so each follows its line when the file changes, and the script prints
each with its reason. Every point on an excluded line is left out. The only
exclusions are the three case arms of ``l2_page`` in dkt_l2_pkg, because
Verilator 5.052 places the counter of a case arm that holds only a return
after the return statement, so the arm reads zero even when it is taken. The
function block counts its calls.

Results
~~~~~~~

The figures come from the ``make coverage`` of one ``bash .ci/run`` on a
clean clone of commit 87ec70f with an empty HOME, 197 runs, all passing. The
target reported them as met and listed the four points below as missed.

=========  ============  =======  ==========  =======
Unit       Lines         Share    Branches    Share
=========  ============  =======  ==========  =======
ctx        174 of 174    100.0%   104 of 104  100.0%
dkt_top    32 of 32      100.0%   21 of 22    95.5%
l1         117 of 117    100.0%   148 of 148  100.0%
l2         265 of 265    100.0%   116 of 116  100.0%
lib        66 of 66      100.0%   40 of 42    95.2%
pte        13 of 13      100.0%   6 of 6      100.0%
scrub      15 of 15      100.0%   14 of 14    100.0%
sdn        119 of 119    100.0%   106 of 106  100.0%
walk       283 of 283    100.0%   96 of 96    100.0%
wc         175 of 175    100.0%   111 of 112  99.1%
wsched     70 of 70      100.0%   58 of 58    100.0%
total      1329 of 1329  100.0%   820 of 824  99.5%
=========  ============  =======  ==========  =======

All four cover properties of the RTL (FourLaneMerge, QueueFullBackpressure,
AttachOnBroadcast and AttachWhileMoving in dkt_wsched) are reached, and
every cover point is hit. Five branch points of ``rtl/`` cannot be reached
at the full sizes, and none is excluded. Four of them are reached by no
stimulus at all, and ``make coverage`` reports them as missed. The fifth is
reached by the reduced-size build of dv/unit/l2, whose data the target
merges with the rest:

* The hold arms of the fill and urgent scrub age counters of dkt_bank_arb,
  which the L2 bank and the G-TLB both use (two points), hold a four-bit
  counter at 15. dkt_bank_arb.sby proves that the fill counter stays at or
  below AGE_LIMIT+1 (9) and the scrub counter at or below AGE_LIMIT+3 (11)
  on free inputs that keep the two rules of the callers (see Library
  proofs).
* The hold arm of the lookup age counter of dkt_gtlb also waits for 15. The
  counter runs only while a slot wants the RAM, and from 8 on it marks the
  lookup aged in each of those cycles. The same proof grants an aged lookup
  after at most five aged cycles, so the counter stops at 13.
* The R-stall count in the port checks of dkt_top counts cycles in which a
  read is open and ``axi_r_ready_o`` is low. R ready is low only in reset
  and in the first cycle after it, and the mask of open reads is reset by the
  same ``rst_ni`` and set only at the end of an AR handshake, so it is empty
  in that cycle. The interface allows stalls of up to 4 cycles, but the
  block makes none.
* The last fallback of the 1G array's victim choice is taken when no entry
  is invalid, none holds the key of the fill and every entry has been used
  since the used bits last restarted. The used bits restart to the hits and
  the fill of the cycle in which they would all be set, and one cycle marks
  at most one entry per core and one for a fill, nine of the 32 entries. At
  the reduced sizes four lookups mark all four entries, and dv/unit/l2
  huge_victim fills while they are marked.

gtlb_implicit reaches the four lines of the walker step for a G-TLB hit on
the implicit read of a VS table whose G-stage leaf denies that read. It maps
a guest page that holds a VS table as a data page too, makes the page's
G-stage leaf execute-only under a G-stage fence, and walks the data page,
which puts that leaf in the G-TLB. A walk through the table then hits the
leaf and must end there, with the implicit guest-page fault of the reference
walk. Each of its 30 cases, at every VS level below the root of Sv39 and
Sv48 over Sv39x4 and Sv48x4, takes that hit. With the permission test of that
hit removed in a copy of the RTL, the walk goes on to read the table and
gtlb_implicit fails.

``make coverage`` builds and runs nothing when the last ``make test`` built
the same sources and passed every selected run. It took 2 seconds in the CI
run above.

Cover points
~~~~~~~~~~~~

Each cover point is checked by the test that measures it, which fails when
the point is not reached, or by a cover property of the RTL.
``make coverage`` fails when the test did not pass in its run or the
property was not reached.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Point
     - Test or property
     - Case
   * - modes
     - dv/tb modes
     - every mode combination with every leaf size at each stage
   * - fault_kinds
     - dv/tb corners
     - every structural fault kind at each stage, and the corner cases of the requirements
   * - merge_access
     - dv/tb merge
     - a merged miss with different access types
   * - four_lane_merge
     - FourLaneMerge
     - four misses merged in one cycle
   * - queue_full
     - QueueFullBackpressure
     - a full pending-miss queue holding a bank
   * - poison_steps
     - dv/unit/walk restart
     - a walk poisoned at each step and restarted
   * - park_sweep
     - dv/unit/ctx floor_block
     - a parked fence unblocked by a sweep
   * - burst
     - dv/unit/ctx burst512
     - 512 fences on one VMID with fills between
   * - reset_traffic
     - dv/tb reset
     - reset in mid-traffic and a request in the first cycle after it
   * - reset_reads
     - dv/tb reset_walks
     - reset with at least eight reads outstanding
   * - one_lookup
     - dv/tb same_page
     - one L2 lookup for a burst of misses to one page
   * - asid_zero
     - dv/tb asid_zero
     - two ASID 0 misses on different roots accepted in the same cycle
   * - epoch_wrap
     - dv/tb epoch_wrap
     - four wraps of one VMID's VS epoch

Not checked
-----------

* No test parks a fence on an epoch floor at the top level, so that meeting
  rests on dv/unit/ctx floor_block (see Epoch floor at the top level).
* The G-TLB probe room is not tapped, so only the admission run bounds it.
  The wait for four parked fences (2 x 1,542 cycles and retries 27 cycles
  apart) is not measured, and the admission check skips the cycles after a
  park. The eviction wait of one cycle is not told apart from the other
  reasons at the ports and is part of the 13-cycle run.
* An eviction in the cycle after a fence handshake cannot be seen at the
  ports, and meet_context_evict does not show that one happened.
* That a response flit goes ahead of a request flit cannot be seen at the
  ports, because they do not show when a flit became ready.
* A fill that reaches an array in the cycle in which a covering fence takes
  effect is not checked by the monitors, and the array check counts a fence
  as effective for writes after t+2 only.
* meet_fill_set does not show the replacement of a live entry of the same
  key, because the merge of duplicate misses leaves no way to make two walks
  fill one key from the ports.
* No test checks that a core keeps accepting translation responses while its
  own fence is outstanding (fence models, rule 4).
* ``make coverage`` leaves out the lines of ``dv/tb`` and ``dv/unit/walk``
  that its run list does not name.
