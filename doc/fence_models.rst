Fence protocol models
=====================

The fence, in-flight walk and fill protocol is checked with four Murphi models. The message model (``dv/rumur/dkt_fence_msgs.m``) follows fences, walks, fills and responses across two instances joined by the shootdown link. The pipeline model (``dv/rumur/dkt_fence_pipe.m``) follows one instance cycle by cycle, with the epoch register, the scrubber, one L2 bank, the L1 refill path, a walker commit and the fence unit. The tree model (``dv/rumur/dkt_sdn_tree.m``) follows the shootdown tree protocol as dkt_sdn builds it, across three instances. The hold model (``dv/rumur/dkt_sdn_hold.m``) follows the restart hold across the four-instance tree. Each model is the smallest configuration at which the requests of interest collide.

``make model`` (``scripts/model``) generates each verifier with rumur, compiles it with ``gcc -O2 -mcx16``, and runs it with a limit of five minutes. A model that does not build, does not finish, or reports an error fails the run. Idle fields are undefined so that they do not multiply the state space.

Results
-------

Every model finishes without error. The figures of the first two models were measured in two runs on an eight-core host shared with other jobs (load average about 25), with eight checker threads. The figures of the tree and hold models were measured in two runs each on the same host at a load average of about 16, the second one through ``make model``.

============== =========== ======== ================================================
Model          States      Run time Properties
============== =========== ======== ================================================
dkt_fence_msgs 1,885,342   58-74 s  3 invariants, 8 assertions, 4 liveness, deadlock
dkt_fence_pipe 1,018,552   20-26 s  2 invariants, 5 assertions, 2 liveness
dkt_sdn_tree   1,015,130   74-172 s 3 invariants, 20 assertions, 2 liveness
dkt_sdn_hold   186,624     8-22 s   3 invariants, 5 assertions, 1 liveness
============== =========== ======== ================================================

Liveness in rumur means that from every reachable state a state satisfying the property can be reached. Deadlock means a state without an enabled rule that changes the state. Starvation is checked as a bound on a counter.

Message model
-------------

The root instance holds a datapath and the child holds only its core and its end of the link. Every fence is on one guest VMID and every translation request is for page 1. A table of small pages or of big pages is chosen per run, and a big translation covers pages 0 and 1, so an address fence at page 0 covers it.

The root datapath has one L1 slice and one L2 bank, each with one entry per page size, one miss slot that can take one secondary request, one walker with one pending key, the commit path that carries a fill to the bank, and the core response port. A walk reads two PTEs. The first read records the table version, and the second reads the leaf through the table page that the first read found. A poisoned walk waits for its outstanding read, discards it, records its epoch again and restarts. A walk poisoned after its second read answers its slots and fills nothing. The bank checks a fill against the current epoch and drops it when an address fence covering it took effect after the commit.

Epochs are abstracted to one bit per in-flight item and entry that says whether the recorded epoch is still current, which is exact when an epoch never wraps. Wrap is covered by the pipeline model. The used bit decides whether a context fence advances the epoch. A local fence takes effect in one step. A broadcast fence takes effect at once in its own instance, travels to the root, and comes back down as an apply in the root's order. The child acks each apply. The root sends a done to the child when the child originated the fence.

The tree link has a request class (requests and applies) and a response class (acks and dones) in each direction, each with one credit. Response-class messages are consumed on arrival.

Software changes the tables only through broadcast fences. A broadcast fence that is issued while no change is pending, and that covers the current translation, rewrites the tables just before it is handshaken, and the old table pages are freed when it retires. Every translation carries its version as current, stale (the tables have changed and the old pages are not yet freed) or freed.

=========================== =============================================================
Size                        Value
=========================== =============================================================
Instances                   2 (root with datapath, child with core and link)
VMIDs, contexts             1
Pages requested             1 (fences may name either of 2 pages)
Miss slots                  1, with at most one secondary
Walkers, pending keys       1, 1
Fence kinds                 context fence, address fence at page 0, at page 1
Outstanding fences per core 1
Root order queue            2
Link credits                1 per class and direction
Restart limit               1 walk restart or 1 slot relaunch
=========================== =============================================================

The model checks the following.

* No L1 or L2 entry is live if it comes from a walk that read its tables before a covering fence took effect, or if its version has been freed.
* No fill is written after a covering fence took effect.
* A request accepted after a fence took effect is never answered from a translation read before that fence.
* A core never accepts a translation whose pages were freed by a broadcast fence that retired while the response was not yet accepted.
* Applies reach the child in the root's order, and every ack and done meets an outstanding apply or fence.
* A walk restarts, and a miss slot is looked up again, at most ``RESTART_LIMIT + 1`` times.
* Every fence retires, every miss slot is answered and the response port drains (liveness), and no state is dead.

The message model leaves out the datapath of the child, a second miss slot, a change of page size within a run, split bits and their escalation, the G stage (G-TLB, G walk cache, the root PPN in the context key), context allocation and eviction, epoch wrap and floors, cycle timing, more than one walker, more than two instances, and the time that the fence hold takes to reach the other instances. The child datapath is the same logic as the root's, and the root sees broadcast fences both as originator and as receiver. A second miss slot made the model run past five minutes.

Pipeline model
--------------

One instance is followed one clock edge per rule firing. Every rule fires the same clock procedure with the inputs of its cycle: at most one new fence (context or address) and at most one of a lookup handshake, a walk start or a returned PTE read. The model has one context with a 2-bit epoch register, its floor, snapshot and used bit, and one page whose L2 entry lives in set 0 of the bank. Set 1 is never filled and only gives the sweep a second step.

The lookup follows the L1-miss, L2-hit schedule of the architecture (L1 compare in cycle 1, miss slot in cycle 2, bank arbitration from cycle 3, SRAM data in cycle 4, tag and epoch compare in cycle 5, result in cycle 6, response and L1 refill in cycle 7). The bank serves one operation per cycle in the order probe, fill, urgent scrub, lookup, scrub, except that a fill or lookup that has waited ``AGE_LIMIT`` cycles goes first. The scrubber reads a set in a bank cycle, compares it in the next cycle and invalidates a dead entry. A sweep copies the epoch into the snapshot when it starts, and the floor takes the snapshot when it ends. It is urgent while the window is half used or a fence is stalled.

A fence is handshaken in cycle t, searches the CAMs and computes the next epoch in t+1, and loads the epoch, clears the L1, poisons the walker, sets the no-fill bit and queues its probe on the edge that ends t+2. A clear wins over a refill on the same edge. A context fence whose advance would reach the floor is parked instead, and re-enters through the grant after a sweep has ended.

======================= ======================================
Size                    Value
======================= ======================================
Epoch width             2 bits
Contexts                1
L2 sets                 2 (traffic in set 0), 1 way
L1 entries              1
Lookups in flight       1
Walkers                 1
Fill queue              1
Probe queue             2
Age guard               1 cycle
Fence sources           1, with a held-fence register
Park entries            1
======================= ======================================

The model checks the following.

* An epoch never advances onto a value that a valid SRAM entry holds, and every valid SRAM entry holds an epoch between the floor and the current value.
* No fill from a walk that read its tables before a covering fence took effect is written live.
* A lookup handshaken in t+2 or later never hits an entry killed by that fence.
* The L1 never holds a killed entry.
* A fence is parked only when its advance would reach the floor.
* The probe queue never overflows.
* A held fence is always handshaken and a parked fence always completes (liveness).

The pipeline model leaves out a second context register, the other page sizes and banks, more than one lookup, walker or fence source, the tree, the G-TLB and the full 8-cycle age guard. With a second context and address fences to a second set the model ran past five minutes.

Tree model
----------

The root (instance 0) has two children (1 and 2), and each instance has its core, the own-request queue, the apply buffer, the table of applies in flight, the drain queue of its fence unit and one slice. The model follows dkt_sdn message by message. A broadcast fence takes effect at its origin when it is handshaken and raises a drain there, goes up as a request, is ordered at the root, and comes down as an apply. An instance takes an apply only with a request credit toward each child, room in its apply table and room for the local apply, sends it to every child at once, and applies it unless it is the origin, which counts the completion of its own apply instead. The apply table counts acks per child, sends acks in apply order once the local apply is complete and every child has acked, and forwards dones in apply order. The root completes an apply when it holds every ack. Each drain waits until the slice's response, if one was valid when the fence took effect, has been accepted by the core. Every rule fires in any order, so the model covers every arbitration that the RTL may choose.

=========================== =============================================================
Size                        Value
=========================== =============================================================
Instances                   3 (root with two children)
Origins                     the root and instance 2, one tag each
Link credits                1 per class and direction
Apply table entries         2 per instance
Drain queue                 2 per instance
Slices holding a response   1 (instance 1), the others drain at once
Apply buffer                none, an apply is granted as it is taken
=========================== =============================================================

The model checks the following.

* Credits are conserved on every link and class, no flit is sent without a credit, and no counter overflows.
* No slice holds a response that was valid when a fence took effect once that fence has been answered.
* A fence is answered only after every instance has applied it, and no instance applies it twice.
* Every ack and every done meets an outstanding apply in apply order, and every request-class and response-class message meets a state that expects it.
* Every broadcast fence is answered and the tree drains (liveness).

The tree model leaves out the depth of the real tree (a middle instance that forwards requests and dones), more than one tag per origin, the restart hold, the apply buffer, epoch floors and retries, and the probes of the SRAM arrays, which complete like a drain. Taking the apply buffer, a response slice in every instance and the hold into the same model ran past five minutes. The four-instance unit testbench covers the middle instance, 16 tags per origin, the apply buffer, retries and probes.

Hold model
----------

The four instances of the top-level tree (root 0 with children 1 and 2, instance 3 below instance 1) exchange hold messages in the response class, with acks and dones modelled as other responses that compete for the same credit. A walker of instance 2 or instance 3 can reach its restart limit or end its walk at any time. An instance sends its subtree hold (its own hold and the holds last received from its children) up when it changes, and the root sends the tree hold down. Hold changes go ahead of other responses. A core fence can be accepted in any instance that is not held.

The model checks the following.

* Credits are conserved and every hold message carries a change.
* Once no hold change is in flight or waiting, every instance sees the OR of every restart hold, and no instance accepts a fence while a hold is raised.
* The hold views always settle (liveness).

The hold model leaves out the fences themselves, which go on whatever the hold, and the cycle bound of the hold, which the dkt_sdn unit testbench measures.

Rules
-----

Each rule below holds in the models as they stand, and the RTL keeps it unless the rule says otherwise. Removing any of the rules marked with a failing case in the next section makes the named check fail.

1. An address fence sets the no-fill bit of every outstanding miss slot of the fenced VMID (and ASID when given), whatever the slot's address.
2. A miss slot whose no-fill bit is set accepts no secondary request. A later request for the page takes its own slot, or waits for one.
3. Before an instance acks a broadcast fence (or, at the root, completes it), every covered miss slot whose result has not reached the core port is marked to be looked up again, and a covered response already valid on a core port must have been accepted. A marked slot discards the result when it arrives and looks up again from the L2. The relookup clears the no-fill bit, because it starts after every fence that set it.
4. A core must keep accepting translation responses while its own broadcast fence is outstanding, because rule 3 makes the ack wait for that acceptance.
5. After ``RESTART_LIMIT`` restarts of one walk, or ``RESTART_LIMIT`` relookups of one miss slot under rule 3, new fences of that VMID are held at the core ports of all instances until the walk ends or the slot is answered. Fences already accepted still proceed, so a walk restarts at most ``RESTART_LIMIT`` plus the number of broadcast fences already accepted elsewhere (one in the model).
6. The used bit is set when the commit issues a fill that carries the current epoch, not when the fill reaches the SRAM. In the RTL the fill note is made when the L2 fill register or the G-TLB port accepts the fill, which is still before the SRAM write.
7. An address fence that takes effect drops every fill still queued for a covered bank.
8. The advance decision of a context fence is taken on the load edge of t+2 from the used bit of that cycle, including a fill that a walker commit issues on the same edge. The next value itself can be computed in t+1. The RTL closes the same hole in another way, to keep the fill path off the kill. Its floor check reads the used bits as registered, so a note of t+2 counts only for later fences, and the L2 fill register and the G-TLB drop a fill accepted in the cycle of a kill that names its context (architecture, Fence pipeline).
9. An address fence is handshaken only when it can take a probe-queue credit. The credit is held from the handshake until the probe has had its bank cycle, and a fence without a credit waits at the grant.
10. A clear wins over an L1 refill on the same edge.
11. A stalled fence waits in a park entry of its epoch register and re-enters through the grant, ahead of the slices and the tree, once a sweep that started after it stalled has ended. Another fence on the same register that would also stall joins the same entry. Fences on other registers and address fences go on. The RTL instead retries a parked fence every 16 cycles in rotation with the slices and the tree, and the retry is blocked again until the sweep has ended.
12. When a fill and a scrub invalidation reach the same set on the same edge, the fill wins.
13. A walker that starts in the load cycle of a fence records the old epoch and is not poisoned by it. Its fill is dropped at the bank if the epoch advanced, which costs a refill and nothing else.
14. The message model takes the fence hold of rule 5 as reaching every instance at once. dkt_sdn carries it across the tree as hold messages in the response class (rule 20) and holds every new core fence, not only those of the walk's VMID, which the message model allows because fewer fences are accepted.
15. A fence, local or applied from the tree, completes in an instance only when every slice has answered the drain raised on its apply edge and its probes are done. A slice answers a drain once every response valid on its port or already formed at that edge has been accepted.
16. An instance acks an apply only when its own apply is complete and every present child has acked it. The root completes an apply on the same condition.
17. The origin does not apply its own fence when the apply comes back. It counts the completion of the apply made at the handshake.
18. Acks leave each instance in apply order and dones follow the same order, so a child's acks are matched by a count, and a done by the oldest acked entry.
19. Responses are consumed on arrival, and their credits return without waiting on anything else (dkt_sdn returns each in the cycle after its flit arrives). An instance takes an apply only with a request credit toward every present child and room for it, and the fence unit never waits for a credit because the own-request queue has one entry per tag.
20. An instance sends the OR of its own restart hold and its children's last holds up when it changes, the root sends that OR of the whole tree down, and every instance holds new core fences while its own hold, a child's hold or its parent's hold is raised. Hold changes go ahead of acks and dones on a link.

Failing cases and directed tests
--------------------------------

Each case below is the shortest trace that the checker reports when the rule is taken out of the model. The last column gives the directed test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 12 54

   * - Rule
     - Trace without the rule
     - Check that fails
     - Directed test (stimulus, expected)
   * - 1
     - Big pages. Core misses page 1 and the walk commits. A local hfence.vvma for page 0 takes effect. The result is presented and the big entry is written into the L1.
     - no live entry from before a fence
     - VS 2M leaf, L2 entry present, no split bit. Core 0 misses at GVA 0x201000, and hfence.vvma 0x200000 is swept over every cycle of the L2-hit return. The next access to 0x200000 and 0x201000 must miss the L1 and look up the L2 again. The case is covered by dv/tb fence_corners (2M refill part).
   * - 2
     - Miss walks to its last read and commits. A context fence takes effect. A second request for the page merges into the slot and is answered with the old result.
     - request after a fence answered from before it
     - Core 0 misses page P, the walk is held after its last PTE read, core 0 issues sfence.vma, and requests P again two cycles after the fence handshake. The second request must take its own miss slot and its own L2 lookup, and return the remapped translation. The case is covered by dv/tb fence_corners (late-merge part).
   * - 3
     - The walk commits a result. A broadcast fence that remaps the page takes effect. The old result is presented, the fence retires, and the core accepts a freed page.
     - core took a freed translation
     - Four instances. A remote slot holds a result for P with the response not yet valid. A broadcast fence for P is issued, the page is remapped, and the old page is rewritten after the done. The remote response must carry the new host page. The case is covered by dv/tree bcast_fill_race.
   * - 3
     - The old result is already valid on the port when a remapping broadcast fence takes effect. The fence retires and the core then accepts the freed page.
     - core took a freed translation
     - Remote core ready held low with an old response valid. A broadcast fence for that page must not complete (no ack from that instance) until ready rises, and it completes within 64 cycles after it. The case is covered by dv/tree bcast_covered_response.
   * - 4
     - The core holds its response ready low until its own broadcast fence is done. An old response waits on its port with the port hold set. The ack never leaves and nothing can fire.
     - deadlock
     - No test, because the rule binds the core. The interface requires that a core keep accepting translation responses while its own fence is outstanding. No testbench check flags a core that breaks it. dv/tree bcast_covered_response shows that a fence held back by a response waiting on a port completes once ready rises.
   * - 5
     - A miss walks. Local context fences land between its PTE reads, and each one poisons and restarts it.
     - walk restarts bounded
     - One core's cold walk with 40-cycle memory, another core issuing sfence.vma x0, x0 every 30 cycles. After ``RESTART_LIMIT`` restarts the fences must be held at the core ports, and the miss must be answered within the response bound. The case is covered by dv/tree restart_limit and dv/unit/walk restart_limit.
   * - 5
     - A slot hits in the L2 repeatedly. Broadcast address fences from both instances arrive before each result is presented, and each one sends the slot back for another lookup.
     - relookups bounded
     - Two instances issue back-to-back broadcast hfence.vvma for a page that a third core keeps missing. After ``RESTART_LIMIT`` relookups the fences must be held, and the miss must be answered within the response bound. The case is covered by dv/tree restart_limit and dv/unit/sdn relookup.
   * - 6
     - The walk commits with the used bit still clear (set only at the SRAM write). A context fence skips the advance, and the queued fill is written with the old epoch.
     - fill written after a covering fence
     - Empty L2, first walk of a fresh context commits, sfence.vma x0, asid handshaken in the commit cycle and in each of the next 4 cycles. Every later lookup of the page must walk again. The case is covered by dv/tb fence_fill_race and fence_fill_wait.
   * - 7
     - The walk commits. A local hfence.vvma for the page takes effect while the fill is queued. The fill is written.
     - fill written after a covering fence
     - Bank kept busy with probes so that a commit waits, then hfence.vvma for that page. The page must be absent from the L2 afterwards. The case is covered by dv/tb fence_fill_wait.
   * - 8
     - Fence and walk start in cycle t, the last PTE read returns in t+1 and the commit lands on the load edge of t+2. The CAM stage had seen the used bit clear, so the epoch does not advance, and the fill is written in t+3.
     - fill from before a covering fence written live
     - A context fence on a register whose used bit is clear, handshaken in every cycle around the commit of the only fill that carries its epoch. The next access must read the leaf again (dv/tb fence_fill_race). A fill note in the second cycle of a fence must count only for later fences (dv/unit/ctx used_skip).
   * - 9
     - Address fences every cycle while a fill and a lookup each take an aged bank cycle. The probe queue is full when the next probe arrives.
     - probe queue overflow
     - Address fences every cycle from all slices on one bank with lookup and fill traffic to it. The grant must stop while no probe credit is free, no probe is lost, and every fence takes effect within 2 cycles of its own handshake. The case is covered by dv/tb fence_probe_guard and fence_stream.
   * - 10
     - A lookup's response and L1 refill fall on the load edge of a context fence handshaken two cycles earlier. The refill is written after the clear.
     - no killed entry in the L1
     - Fence handshake swept across every cycle of an L1-miss, L2-hit refill. A lookup two cycles after each fence must not hit the L1. The case is covered by dv/tb fence_sweep.
   * - 15
     - Tree model. Instance 1 holds a response when the root's broadcast fence takes effect there, its slice answers the drain at once, the ack goes up and the root answers its core while the response is still on the port.
     - no stale response after its fence is answered
     - dkt_sdn unit tests ``local_random`` and ``bcast_random``: slices answer each drain after a random delay, and a fence answered before every slice of every instance has answered its drain is an error.
   * - 16
     - Tree model. The root completes its own broadcast fence when its own apply is done, before instance 2 has taken the apply.
     - fence answered before every instance applied it
     - dkt_sdn unit test ``bcast_three``: a broadcast fence answered before an instance has applied and drained it, or a done on a link ahead of that link's ack, is an error.
   * - 17
     - Tree model. Instance 2 issues a broadcast fence, and applies it again when the apply comes back from the root.
     - fence applied twice in one instance
     - dkt_sdn unit test ``bcast_random``: a second apply of a fence in one instance, or a tree apply of an instance's own fence, is an error.
   * - 20
     - Hold model. Instance 1 does not pass its child's hold up. Instance 3 reaches its restart limit, and instances 0, 1 and 2 never see the hold.
     - hold reaches every instance once the links are quiet
     - dkt_sdn unit test ``hold``: a fence handshaken in any instance more than 4 hops of 4 cycles plus one credit delay each after a restart hold rose is an error.
