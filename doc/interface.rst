Dickite-TLB interface
=====================

Dickite-TLB serves eight cores. Each core sends translation requests and
fences on its own request port and receives one response for each on its own
response port. Page-table entries are read from memory through one AXI4 read
master. Broadcast fences travel between instances over the shootdown links.
Everything is synchronous to ``clk_i``. The block has no memory-mapped
registers. Software reaches it through the fence instructions and the CSR
values that the cores pass with each request, and sees its answers as
exceptions.

Ports
-----

The types are packed structs of ``dkt_pkg``. Element k of a port array is
the k-th slice counted from bit 0.

.. list-table::
   :header-rows: 1
   :widths: 26 6 24 44

   * - Port
     - Dir
     - Width or type
     - Use
   * - ``clk_i``
     - in
     - 1
     - Clock. Every input is sampled at its rising edge.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset, deasserted synchronously to ``clk_i``.
   * - ``strap_i``
     - in
     - strap_t (6)
     - Instance id, root flag and child-present bits.
   * - ``core_req_valid_i``
     - in
     - [7:0]
     - Request valid, one bit per core.
   * - ``core_req_ready_o``
     - out
     - [7:0]
     - Request ready.
   * - ``core_req_i``
     - in
     - core_req_t [7:0] (225 each)
     - Request payload.
   * - ``core_resp_valid_o``
     - out
     - [7:0]
     - Response valid.
   * - ``core_resp_ready_i``
     - in
     - [7:0]
     - Response ready.
   * - ``core_resp_o``
     - out
     - core_resp_t [7:0] (129 each)
     - Response payload.
   * - ``axi_ar_valid_o``, ``axi_ar_ready_i``
     - out, in
     - 1, 1
     - AXI4 read address handshake.
   * - ``axi_ar_o``
     - out
     - axi_ar_t (80)
     - AXI4 read address payload.
   * - ``axi_r_valid_i``, ``axi_r_ready_o``
     - in, out
     - 1, 1
     - AXI4 read data handshake.
   * - ``axi_r_i``
     - in
     - axi_r_t (71)
     - AXI4 read data payload.
   * - ``up_tx_valid_o``, ``up_tx_flit_o``
     - out
     - 1, sdn_flit_t (96)
     - Flits toward the parent.
   * - ``up_tx_credit_i``
     - in
     - [1:0]
     - Credit pulses from the parent, one bit per class.
   * - ``up_rx_valid_i``, ``up_rx_flit_i``
     - in
     - 1, sdn_flit_t (96)
     - Flits from the parent.
   * - ``up_rx_credit_o``
     - out
     - [1:0]
     - Credit pulses to the parent, one bit per class.
   * - ``down_tx_valid_o``, ``down_tx_flit_o``
     - out
     - [1:0], sdn_flit_t [1:0]
     - Flits toward child k (k = 0, 1).
   * - ``down_tx_credit_i``
     - in
     - [1:0][1:0]
     - Credit pulses from child k, in bits 2k + 1 (response class) and 2k
       (request class).
   * - ``down_rx_valid_i``, ``down_rx_flit_i``
     - in
     - [1:0], sdn_flit_t [1:0]
     - Flits from child k.
   * - ``down_rx_credit_o``
     - out
     - [1:0][1:0]
     - Credit pulses to child k, in bits 2k + 1 and 2k.

The reduced build (define ``DKT_SMALL``) has four core ports and a 1-bit AXI
id and is used for layout and gate-level checks only. Everything below
describes the full build.

Handshakes
----------

The core ports and the AXI channels use valid and ready. A transfer takes
place in a cycle in which both are high. A sender keeps valid and its payload
stable until the transfer. The block applies the same rule to its own valid
outputs. While an input valid is high its whole payload must be known (no X or
Z). A payload output carries no meaning while its valid is low. ``axi_ar_o``
is not reset and can be unknown until ``axi_ar_valid_o`` is first asserted.

``core_req_ready_o`` is meaningful only while ``core_req_valid_i`` is high.
For a translation it depends on the state of the slice alone. For a fence it
is the grant of the fence unit, which is formed combinationally from the
valid bits and payloads of every core port in that cycle, so a core must
never derive its valid or payload from ready. A fence offered while another
core is granted sees ready low and must stay valid.

Apart from the first cycle after reset (see Reset), ready for a translation is
low only while the slice holds two translations that have not left its first
stage, one in the first stage and one in a skid register. The first stage
keeps its translation while the slice resolves a new context for it (with an
eviction when a context table is full) and while the second stage is occupied.
The second stage keeps an L1 hit, an identity answer or an address-check fault
until the response port takes it, which can be after up to nine other
responses of that core, and a miss until one of the eight miss slots of the
slice is free. A translation leaves the first stage before it is answered, so
ready for a translation rises at most one cycle after the response bound of
the translation in the first stage, with its growth for fences, has run out.
It is therefore never low for longer than that bound, under the bound's
conditions and without the cycles that the bound leaves out. Ready for a fence
is the grant of the fence unit, and the wait for it is bounded under Fence
admission.

Request ids are per core. A core must not offer an id that is still
outstanding, that is, handshaken and not yet answered by an accepted
response. An id becomes free in the cycle in which its response is accepted
and may be offered again in that same cycle. Every response carries the id of
an outstanding request of its core. Translations and fences share the ids.

The shootdown links use credits instead of ready (see Shootdown links).

Port timing
   Every output except ``core_req_ready_o`` is driven from flops through
   logic that no input reaches. ``axi_ar_valid_o``, ``axi_ar_o``,
   ``axi_r_ready_o`` and every flit and credit output come straight from a
   flop. ``core_req_ready_o`` is formed combinationally from
   ``core_req_valid_i`` and ``core_req_i`` of every core, and also from
   ``strap_i``. The block is constrained at a 2.6 ns clock (384 MHz) with
   30% of the period left to the logic outside it on every input and every
   output, and 5% as the minimum delay for hold. A path from a request input
   to ``core_req_ready_o`` therefore has 40% of the period inside the block.

Core request
------------

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 224:223
     - Operation (see Encodings).
   * - ``id``
     - 222:219
     - Request id, returned in the response.
   * - ``rs1``
     - 218:155
     - Translate: the virtual address. Fence: the rs1 register value.
   * - ``rs2``
     - 154:139
     - Fence: bits 15:0 of the rs2 register value (ASID, or VMID in bits
       13:0). Ignored for translate.
   * - ``rs1_x0``
     - 138
     - Fence: the instruction names x0 as rs1. Ignored for translate.
   * - ``rs2_x0``
     - 137
     - Fence: the instruction names x0 as rs2. Ignored for translate.
   * - ``broadcast``
     - 136
     - Fence: apply the fence in every instance of the tree. With the bit
       clear (a local fence) it acts on its own instance only. Ignored for
       translate.
   * - ``access``
     - 135:134
     - Access type. HLVX and every other load are ACC_LOAD.
   * - ``priv_s``
     - 133
     - Effective privilege of the access is S (1) or U (0).
   * - ``virt``
     - 132
     - Effective V of the access. HLV, HLVX and HSV set it.
   * - ``hlvx``
     - 131
     - The access is HLVX.HU or HLVX.WU.
   * - ``sum``
     - 130
     - vsstatus.SUM when ``virt`` is set, otherwise sstatus.SUM.
   * - ``mxr``
     - 129
     - sstatus.MXR.
   * - ``vmxr``
     - 128
     - vsstatus.MXR. Ignored when ``virt`` is clear.
   * - ``satp``
     - 127:64
     - vsatp when ``virt`` is set, otherwise satp, in CSR layout (mode
       127:124, ASID 123:108, PPN 107:64).
   * - ``hgatp``
     - 63:0
     - hgatp in CSR layout (mode 63:60, zero 59:58, VMID 57:44, PPN 43:0).
       Ignored by translations when ``virt`` is clear. hfence.vvma, and
       sfence.vma with ``virt`` set, take the current VMID from it.

The satp modes accepted are bare, Sv39 and Sv48. The hgatp modes accepted are
bare, Sv39x4 and Sv48x4. Other mode values, and an ``access`` of 3, must not
be presented with a translation. The hgatp root PPN must be 16 KiB aligned,
and hgatp bits 59:58 must be zero in every request.

Core response
-------------

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - 128:125
     - Id of the request answered.
   * - ``status``
     - 124:123
     - Outcome (see Encodings). Fences always answer RESP_OK.
   * - ``cause``
     - 122:118
     - Exception code when the status is a fault, otherwise zero.
   * - ``ppn``
     - 117:74
     - Host-physical page number of the 4 KiB page that holds the address.
   * - ``size``
     - 73:71
     - Size of the combined page, 4 KiB to 1 GiB.
   * - ``perm``
     - 70:67
     - Effective permissions of the combined page, R, W, X and U from bit 70
       down.
   * - ``pbmt``
     - 66:65
     - Effective page-based memory type, encoded as in Svpbmt.
   * - ``gpa``
     - 64:1
     - Guest-physical address on a guest-page fault, otherwise zero. htval
       receives ``gpa >> 2``.
   * - ``implicit_access``
     - 0
     - The guest-page fault occurred on the implicit access to a VS-stage
       page-table entry. Zero in every other response.

On a fault ``ppn``, ``size``, ``perm`` and ``pbmt`` are zero. A fence response
carries its ``id`` and RESP_OK, and every other field is zero.

Encodings
---------

The header ``include/dkt_regs.h`` gives every value below, the response
permission bits, the flit field positions, the message values, the credit
bits, SDN_CREDITS and the strap positions as ``DKT_`` macros. Most macros
carry the name used in this document behind ``DKT_`` (``DKT_OP_TRANSLATE``,
``DKT_SDN_CREDITS``, ``DKT_FLIT_TAG_LSB``). The others are the message
values (``DKT_MSG_REQUEST`` to ``DKT_MSG_HOLD``), the exception codes
(``DKT_EXC_`` followed by ``INST``, ``LOAD`` or ``STORE`` and by
``ACCESS``, ``PAGE`` or ``GUEST_PAGE``), the credit bits
(``DKT_CREDIT_REQUEST_BIT`` and ``DKT_CREDIT_RESPONSE_BIT``), the strap
fields (``DKT_STRAP_INSTANCE``, ``DKT_STRAP_ROOT_BIT`` and
``DKT_STRAP_CHILD``) and the permission bits, which are masks of the 4-bit
``perm`` field (``DKT_PERM_R``, ``DKT_PERM_W``, ``DKT_PERM_X`` and
``DKT_PERM_U``). Every multi-bit flit or strap field has a ``_WIDTH``
macro beside its ``_LSB`` macro, a one-bit field has a ``_BIT`` macro, and
``DKT_FLIT_WIDTH`` and ``DKT_STRAP_WIDTH`` give the whole flit and strap.
The header gives no positions of the core and AXI payloads, which are
those of the tables of this document.
``dv/unit/regs`` checks each of them against ``dkt_pkg`` in both directions,
and fails on any macro of the header that it does not check. It also checks
every value outside the flit, credit and strap layouts against the C
reference model, the permission bits through translations of the model.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Field
     - Value
     - Meaning
   * - ``op``
     - 0, 1, 2, 3
     - OP_TRANSLATE, OP_SFENCE_VMA, OP_HFENCE_VVMA, OP_HFENCE_GVMA
   * - ``access``
     - 0, 1, 2
     - ACC_LOAD, ACC_STORE, ACC_EXEC
   * - satp and hgatp mode
     - 0, 8, 9
     - bare, Sv39 or Sv39x4, Sv48 or Sv48x4
   * - ``status``
     - 0, 1, 2, 3
     - RESP_OK, RESP_PAGE_FAULT, RESP_GUEST_PAGE_FAULT, RESP_ACCESS_FAULT
   * - ``size``
     - 0, 1, 2, 3
     - SIZE_4K, SIZE_64K, SIZE_2M, SIZE_1G

.. list-table:: Exception codes
   :header-rows: 1

   * - Status
     - Load (and HLVX)
     - Store
     - Fetch
   * - RESP_PAGE_FAULT
     - 13
     - 15
     - 12
   * - RESP_GUEST_PAGE_FAULT
     - 21
     - 23
     - 20
   * - RESP_ACCESS_FAULT
     - 5
     - 7
     - 1

Latency and throughput
----------------------

The latencies of single requests below hold at zero contention for a request
whose context is already current in its slice. Zero contention means that
the request is the only one in flight in the block. No other request of any
core is outstanding, and no walk, fill, fence, probe or urgent sweep is in
progress, so the request meets no other requester at its slice, at the L2
banks or at its response port. The rows on lookups per cycle and on fences
state their own conditions. A request whose context is not current waits
for a context resolve, and one whose context table is full waits for an
eviction as well. Neither has a latency of its own beyond the response bound.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Bound
   * - Lookups per cycle while every core offers an L1 hit in every cycle
       and accepts every response
     - 8, one per core
   * - L1 hit, handshake to response valid
     - 2 cycles
   * - Identity request, or one that fails the address checks, handshake to
       response valid (no context resolve)
     - 2 cycles
   * - L1 miss that hits in the L2, handshake to response valid
     - at most 8 cycles
   * - AXI reads of a cold Sv48-over-Sv48x4 walk of a 4K page
     - exactly 24
   * - AXI reads of that walk with the VS walk cache and G-TLB warm
     - exactly 1
   * - Context fence, handshake to take effect
     - 2 cycles (see Take effect)
   * - Local fence, handshake to response valid, with no response held back
       by a core
     - within the response bound (7 to 11 cycles were measured by
       ``fence_stall`` in an idle block, and at most 20 under the traffic of
       ``fence_stall_random``)
   * - Broadcast fence of any form in a tree of four instances two hops deep,
       handshake to response, with every walker busy but no other fence and
       idle links
     - at most 64 cycles (see Response time of a broadcast fence for the
       bound of other tree shapes)

A cold walk in any other mode makes exactly the reads of a two-stage walk
with no walk cache, in which the G-stage walk is repeated for every
guest-physical address. The reference model counts them. Outside these
figures and the rules on faults, fences and reset, the number of reads that
a request causes is free.

Response bound
   A request is answered exactly once. While memory accepts every read
   address and returns its data within M cycles of the cycle in which the
   address is first offered, a request is answered within
   B = 18,598 x M + 427,720 cycles of its handshake, not counting the cycles
   in which a core holds a response back (``core_resp_valid_o`` high and
   ``core_resp_ready_i`` low). For a translation and a local fence these are
   the cycles of the cores of the request's own instance. For a broadcast
   fence they are the cycles of every core of the tree, because its answer
   waits for the responses held in each instance that applies it (see Old
   answers after retirement). The bound grows by F = 6,341 x M + 144,079
   cycles for every fence that takes effect in the request's instance while
   the request is outstanding (for a broadcast fence, in any instance of the
   tree). Every fence counts, whether or not it covers the request,
   because a fence that restarts the walks or lookups ahead of a request
   delays it as much as one that covers it. At M = 8, B is 576,504 cycles and
   F is 194,807.

   B and F take the worst case at every shared resource at once, so the
   latencies measured under load lie far below them. They are built from the
   terms below, with the sizes of ``dkt_pkg`` (16 walkers, 8 miss slots per
   slice, a pending queue of 16 entries and 4 miss lanes) and the AGE_LIMIT
   of 8 cycles of the L2 banks and the G-TLB.

   .. list-table::
      :header-rows: 1
      :widths: 20 20 60

      * - Term
        - Cycles
        - Derivation
      * - Event
        - 19
        - The step pipeline takes one event per cycle in rotation among the
          16 walkers. A start, walk-cache answer or R beat waits behind at
          most 15 other events, and the next request is written 3 cycles
          after the pick.
      * - Read step R
        - 17 x M + 19
        - The AR register is loaded in rotation, and each read holds it
          until it is accepted, at most M cycles after its first offer. A
          read is therefore first offered at most 16 x M cycles after it is
          requested. Its beat follows within M, and then one event.
      * - VS walk-cache step V
        - 36
        - One request per cycle in rotation (16), the answer one cycle later
          and one event.
      * - G-TLB step G
        - 1,197
        - At most 20 lookups go ahead of one (the four lookup slots, the
          request register and one more of each other walker). Each reads up
          to four G leaf sizes. Behind probes, fills and urgent scrub sets a
          lookup read gets the RAM at least every 13 cycles (8 of aging, then
          an aged fill and an aged scrub set, each followed by a closed guard
          cycle). With 4 cycles between lookups this gives
          21 x (4 x 13 + 4), then 2 cycles to the answer and one event.
      * - Walk attempt W
        - 408 x M + 6,513
        - A cold Sv48-over-Sv48x4 walk has the most steps. Its start event,
          one VS walk-cache step, five G-TLB steps and 24 read steps are
          followed by at most 17 cycles at the done register
          (24 R + 5 G + V + 19 + 17).
      * - Restart delay D
        - 17 x M + 1,252
        - A poisoned walker restarts at its next read, or ends, after at
          most one VS walk-cache step, one G-TLB step and one read step
          (R + V + G).
      * - Commit wait
        - 2,416
        - A commit writes up to five log records and the L2 fill. Each waits
          at most 23 cycles for its array (two aged RAM operations) and 2
          cycles in the commit unit, so a commit takes at most
          1 + 6 x 25 = 151 cycles. The commit unit serves the 16 walkers in
          rotation (16 x 151).
      * - L2 lookup
        - 467
        - The L2 request register of a slice serves its eight miss slots in
          rotation, and each lookup holds the L2 front until every bank that
          it needs has granted it. A bank grants a waiting lookup within 56
          cycles (8 of aging, then at most eight aged lookups in rotation,
          each behind an aged fill and an aged scrub set with a closed guard
          cycle after each). This gives 8 x (56 + 2), and 3 cycles to the
          collector.
      * - Walk starts ahead
        - 83
        - A miss waits behind the miss in its lane register and at most 15
          other misses of the two slices that share its lane. While the
          pending queue is full each of them, and the miss itself, can be
          passed by 3 misses of the other lanes. The queue holds at most 16
          entries and starts the oldest first (16 + 16 x 4 + 3). The 84
          starts, its own included, take at most six rounds of the 16
          walkers.
      * - Miss path P
        - 2,958 x M + 68,151
        - The L2 lookup, one start per cycle, six rounds of the longest time
          for which a walker stays busy with one walk (D + W + 2,416), the
          miss's own attempt and the result broadcast
          (467 + 84 + 6 x (D + W + 2,416) + W + 1).
      * - Miss slot L
        - 5,916 x M + 136,314
        - Without a fence a slot makes its first walk, or hits in the L1 or
          the L2, and then at most one forced walk (a G-stage replay of a
          hit, or a walk again after its first walk ended at the VS leaf). A
          forced miss joins no walk that has begun, only a pending miss of
          its page and context or a new one, so it waits in the miss path
          like a first miss, and its walker counts its VS permission class
          from the start. That walk continues past the VS leaf whenever the
          slot's own check passes there, so the slot does not walk again. Its
          response can then wait for 9 others at the port (2 P + 12).
      * - F
        - 6,341 x M + 144,079
        - A fence restarts a walk (D), which then takes a whole attempt (W),
          and a miss slot that the fence marked discards the result, even a
          clean one of the restarted attempt, and looks up again behind full
          queues (L). This gives D + W + L.
      * - B
        - 18,598 x M + 427,720
        - A translation can find a translation in the first stage and one in
          the second ahead of it, and every miss slot of its slice taken. A
          slot taken before the handshake frees within F + 16 cycles, because
          an earlier fence may have marked it and its refill can wait 16
          cycles. A context resolve on a full table waits no longer than
          that for an entry to be released, plus two urgent sweeps
          (2 x 1,542) while epoch floors block every free entry, and 8 cycles
          for each of the eight slices in rotation. Only one of the two
          resolves waits that long. This gives
          2 x (F + 16) + 2 x 1,542 + 2 x 64 + L + 4.

   The restart hold stops the fences of the cores once a walk has been
   restarted, or a translation looked up again, RESTART_LIMIT (2) times, so
   beyond that only the fences that pass the hold can reach it (see Restart
   hold).

Translation
-----------

A request is translated in the context given by ``virt``, ``satp`` and
``hgatp``. With ``virt`` clear, satp selects single-stage translation and the
G stage is bare. With ``virt`` set, vsatp selects the VS stage and hgatp the
G stage. Two-stage translation follows the RISC-V privileged architecture,
with the hypervisor extension, Svnapot and Svpbmt. The points below fix what
that document leaves to the implementation and what the block adds.

Identity requests (``virt`` clear and satp bare, or ``virt`` set and both
vsatp and hgatp bare) are not translated. They are answered with
``ppn = rs1[55:12]``, SIZE_4K, every permission bit set and PBMT zero. If
``rs1[63:56]`` is not zero the answer is an access fault.

Address checks are made before any lookup. When the VS stage (or the single S
stage) is active, ``rs1`` must be sign-extended from bit 38 for Sv39 or from
bit 47 for Sv48, otherwise the answer is a page fault. When the VS stage is
bare and the G stage is active, ``rs1`` is the guest-physical address, and
bits 63:41 for Sv39x4 or 63:50 for Sv48x4 must be zero, otherwise the answer
is a guest-page fault with ``gpa = rs1``.

The ASID and root PPN of a bare satp or vsatp, and the root PPN of a bare
hgatp, are ignored. The VMID of a bare hgatp is not ignored. It names the VM
of the request for fences and keeps the contexts of two VMIDs apart, as for
an active hgatp. Requests whose active satp, vsatp or hgatp differ only in
the root PPN are translated through their own tables, and neither uses a
translation cached for the other. The G bit of a G-stage entry is ignored.
HLVX is only presented with ``virt`` set and ``access`` ACC_LOAD. Software
must keep the 16 entries of a 64 KiB Svnapot range identical, including the
AXI response their reads get.

A translation reached through a VS entry with G set, leaf or pointer (an S
entry when ``virt`` is clear), is shared by every ASID of its VMID, or every
host context, so that a lookup of any of them can hit the entry that its walk
filled. It never serves a context with ``virt`` set and vsatp bare. A global
range must be mapped alike in every address space that contains it, the AXI
responses of its page-table reads included, otherwise the answer may come from
any of those mappings.

The block does not update A or D bits. A leaf with A clear is a fault. A store
to a leaf with D clear is a permission fault.

Page-table entries are checked at both stages. The following are structural
faults, which are the same for every access:

* V clear, or W set without R.
* Any of bits 60:54 set, or PBMT equal to 3.
* PBMT, N, D, A or U set on a non-leaf entry, or a non-leaf entry at level 0.
* N set on an entry that is not a level-0 leaf with PPN bits 3:0 equal to
  1000 (a 64 KiB Svnapot page).
* A superpage leaf whose PPN is not aligned to its size.
* A leaf with A clear.
* A G-stage leaf with U clear.
* A guest-physical address beyond the range of the G-stage mode, for a VS
  table address or for the final address (bits above 40 for Sv39x4, above 49
  for Sv48x4).
* An AXI read of a page-table entry answered SLVERR or DECERR.

A walk that meets a structural fault fills nothing, walk caches included, so
the next request for the page walks again. The same holds for a two-stage
walk whose VS leaf fails the VS-stage permission check of every request it
serves, which ends at that leaf without translating the final guest-physical
address.

Faults are reported in walk order:

#. A fault while the VS stage is walked: a structural fault of a VS entry
   (page fault), a fault in the G-stage translation of a VS table address
   (guest-page fault with ``implicit_access`` set and ``gpa`` the entry's
   guest-physical address), or an AXI error (access fault).
#. The VS-stage permission check (page fault).
#. A fault in the G-stage translation of the final guest-physical address
   (guest-page fault with ``gpa`` the final guest-physical address of the
   accessed byte, or access fault on an AXI error).
#. The G-stage permission check (guest-page fault with the same ``gpa``).

The G-stage translation of a VS table address is a read at user level. It
needs R, and MXR does not apply.

The VS-stage permission check follows the privileged architecture: U pages
need ``sum`` for S-mode loads and stores, and S mode never executes a U page.
Loads may read executable pages when ``mxr`` is set, or, with ``virt`` set,
when ``vmxr`` is set. HLVX needs X instead of R. Stores need W and D. The
G-stage check treats every access as a user access: loads need R (or X with
``mxr``), HLVX needs X, stores need W and D, and fetches need X.

On success the combined page size is the smaller of the VS leaf size and the
G leaf size, and never more than 1 GiB. A bare stage counts as a leaf of
unlimited size. The effective permissions are ``r = vs.r & g.r``,
``w = vs.w & g.w``, ``x = vs.x & g.x`` and ``u = vs.u``, where a bare stage
counts as every bit set. The effective PBMT is the G-stage type where that is
not PMA (0), overridden by the VS-stage type where that is not PMA.

Fences
------

A fence request carries the operands of the instruction unchanged. Its effect
depends on its form.

A fence uses ``op``, ``id``, ``rs1``, ``rs2``, ``rs1_x0``, ``rs2_x0`` and
``broadcast``, and the fields named below. Every other field is ignored.
The value of ``rs1`` is ignored while ``rs1_x0`` is set, and that of ``rs2``
while ``rs2_x0`` is set.
hfence.vvma takes the current VMID from ``hgatp[57:44]``, whatever its
``virt`` bit. sfence.vma reads ``virt``, and with ``virt`` set takes the
current VMID in the same way. hfence.gvma names its VMID in ``rs2[13:0]`` and
ignores ``rs2[15:14]``, ``virt`` and ``hgatp``.

.. list-table::
   :header-rows: 1
   :widths: 30 12 12 46

   * - Instruction
     - rs1
     - rs2
     - Effect
   * - hfence.gvma
     - x0
     - x0
     - Every guest translation and every G-stage translation of every VMID
       dies.
   * - hfence.gvma
     - x0
     - VMID
     - Every translation of that VMID dies, combined and G-stage.
   * - hfence.gvma
     - GPA >> 2
     - x0 or VMID
     - Every combined translation of the VMID (every VMID with x0) dies, and
       the G-stage translation of that guest-physical page is removed.
   * - hfence.vvma
     - x0
     - x0
     - Every combined translation of the current VMID dies.
   * - hfence.vvma
     - x0
     - ASID
     - Every non-global translation of that ASID in the current VMID dies.
   * - hfence.vvma
     - VA
     - x0
     - Every translation of the current VMID for that guest-virtual page is
       removed, global ones included.
   * - hfence.vvma
     - VA
     - ASID
     - Every non-global translation of that ASID in the current VMID for that
       page is removed.
   * - sfence.vma with ``virt`` set
     -
     -
     - Acts as hfence.vvma with the same operands.
   * - sfence.vma with ``virt`` clear
     -
     -
     - Acts like hfence.vvma on the host's own translations (those made with
       ``virt`` clear).

The page of an hfence.gvma address is ``rs1[47:10]``, and the page of a VA
fence is ``rs1[49:12]``. A fence acts on every context that matches its VMID
and ASID, whatever the root PPNs of that context. A removed translation is one
whose VS leaf contains the fenced page, so a fence on any page of a superpage
removes all of it. A fence may remove translations outside its scope as well
(an ASID fence on ASID 0 also kills the contexts of its VMID with a bare VS
stage, and an address fence can escalate as described below). Such
translations are walked again.

Take effect
   A fence that the fence unit takes in cycle t (a core fence at its
   handshake) takes effect at the closing edge of cycle t + 2, unless it is
   parked there. The rules below on translations in flight, fills and held
   responses refer to that edge for every form. A context fence (one with rs1
   x0, and every hfence.gvma) is seen by every translation handshaken on any
   core of the instance in cycle t + 2 or later. A translation handshaken
   before t + 2 may be answered with the old or the new translation, and the
   choice is free. The fence is answered once it has completed, which for an
   hfence.gvma with an address includes the removal of the G-stage page. An
   address fence removes its page from the SRAM arrays by probes that start
   in t + 3, so it is seen by every translation handshaken after its response
   has been accepted, and an earlier one may see either. An apply of a
   broadcast fence from another instance takes effect in the same way, two
   cycles after the fence unit takes it from its link buffer. That cycle is
   not shown at the ports. A translation of that instance handshaken after
   the fence's response has been accepted at its origin sees the fence, and
   one handshaken earlier may see either.

   A fence that would advance an epoch onto its floor is parked and retried
   16 cycles later, and again until the scrubber has swept. It takes effect
   at the closing edge of the second cycle after the retry that is taken, and
   fences on other contexts go on meanwhile. A park is not shown at the ports
   either, so a checker that cannot rule one out must accept either answer
   for a translation handshaken before the fence's response is accepted.

Fences that reach a translation in flight
   A fence reaches a translation that is outstanding when the fence takes
   effect if the fence can remove what that translation is about to return.
   A reached translation is looked up again, unless its response is already
   valid on the port or is an L1 hit that becomes valid in cycle t + 3, and
   is not filled into the L1. Such a hit may carry the old translation, and
   for the rule of Old answers after retirement it counts as a response valid
   when the fence took effect.
   Other translations are answered from the lookup or walk already under
   way. A context fence reaches every outstanding translation of the
   contexts it kills. An hfence.gvma with an address reaches every
   outstanding translation of its VMID, because the fenced guest-physical
   page may be any VS table page or the final page of a walk, and the
   translation does not show which pages those are.

   An address fence (sfence.vma or hfence.vvma with rs1 other than x0) orders
   stores to the leaf entries of its address only, as the privileged
   architecture states (The RISC-V Instruction Set Manual, Volume II:
   Privileged Architecture, sections Supervisor Memory-Management Fence
   Instruction and Hypervisor Memory-Management Fence Instructions). A
   combined translation of address X uses one VS leaf, which is never larger
   than the largest leaf of its mode, and G-stage leaves, which only
   hfence.gvma orders. An address fence therefore reaches an outstanding
   translation of a context it matches only when the fenced address and the
   translation's address lie in one region of the size below. With rs2 x0
   it matches every context of the VMID, and with an ASID only the contexts
   of that ASID.

   .. list-table::
      :header-rows: 1
      :widths: 30 25 45

      * - satp or vsatp mode of the translation
        - Region
        - Bits compared
      * - Sv39
        - 1 GiB
        - ``rs1[38:30]``
      * - Sv48
        - 512 GiB
        - ``rs1[47:39]``
      * - Bare, with hgatp active
        - 512 GiB
        - ``rs1[47:39]``

   The bits above the region are not compared, so a fence address that is
   not canonical may reach more translations than it needs to, never fewer.
   When a context that the address fence matches holds an L2 entry smaller
   than its VS leaf, the fence also advances that context's epoch (the VS
   epoch of the VMID when the entry is global), and it then reaches every
   outstanding translation of that context (or VMID) as a context fence does.

Fills
   No array of the block holds a translation from a walk that read a
   page-table entry before a fence covering it took effect. A read counts as
   before the fence when its AR handshake falls in cycle t + 2 or earlier. A
   walk that is covered by a fence while it runs is restarted from its root.
   A walk covered after its last read answers its requests, and no array
   writes its fills after cycle t + 2. This holds also for a fill that the
   L2 or the G-TLB accepts in cycle t + 2 itself, whether or not the fence
   advances an epoch. Fills written before are removed by the fence, as
   every entry written before the fence is.

Old answers after retirement
   The response of a fence becomes valid only after every response that the
   fence covers, a fault that follows from a covered entry included, and that
   was valid on a core port of an applying instance when the fence took effect
   has been accepted. No core of an applying instance accepts a response
   carrying a translation that the fence covered, or a fault that follows from
   a covered entry (a permission fault computed from the old leaf, for
   example), in or after the cycle in which the fence's response is accepted,
   whatever the cycle in which that request was handshaken. This holds for
   local fences and for the apply of a broadcast fence in every instance, so a
   core that holds ``core_resp_ready_i`` low delays the answer to every fence
   that takes effect in its instance meanwhile, broadcast fences of other
   instances included. A core must keep accepting translation responses while
   one of its own fences is outstanding.

Table changes
   Software may change a page-table entry only in a way that is made visible
   by a later fence. Between the change and that fence either version may be
   used, and the choice is free.

   A fence makes visible the changes of the entries that it covers.
   sfence.vma and hfence.vvma cover the host or VS-stage tables of the
   contexts in their scope, and hfence.gvma the G-stage tables of its VMIDs,
   each form with an address only the leaf entries of that address. Every
   form of hfence.gvma also covers the VS-stage leaf entries of its VMIDs,
   because every combined translation of those VMIDs dies. It does not cover
   a VS-stage non-leaf entry, so a translation may use the old or the new
   entry after an hfence.gvma until an hfence.vvma, or an sfence.vma with
   ``virt`` set, covers the change.

Broadcast fences
   A fence with ``broadcast`` set is applied in its own instance at once,
   with the same two-cycle bound, and travels up the shootdown tree as a
   request. The root orders broadcast fences and sends each down the tree as
   an apply. Every instance takes the applies of other instances' fences
   into its fence unit in the root's order. The origin does not apply its own
   fence a second time when the apply comes back, it only counts it. The
   fence is answered to its core when every instance has acknowledged its
   apply. Any number of instances may have broadcast fences in flight at
   once. A broadcast fence whose apply meets an epoch floor in some instance
   is answered after that instance's retry, and an address fence after the
   probes of every instance.

Fence admission
~~~~~~~~~~~~~~~

The fence unit takes at most one fence per cycle. It grants in rotation
among ten requesters (the eight cores, the retry of a parked fence and the
link buffer of applies from the tree), and each of them is granted at most
once ahead of a fence that stays eligible. Such a fence is therefore taken
after at most nine other fences, of which at most seven come from other
cores. A fence is eligible only while every condition below that applies
to it holds. Fences already taken, and the acks and dones of the tree, go
on regardless. The last column gives how long each condition can keep a
fence waiting while every core of the tree accepts its responses and memory
answers within the response bound's M. These waits are derived from the
RTL and have not been measured one by one.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Condition
     - Applies to
     - Longest wait
   * - The restart hold is low
     - every core fence
     - Until every translation that raised the hold has been answered (see
       Restart hold).
   * - No context eviction waits for the fence pipeline
     - every fence, the retry and the applies from the tree included
     - 1 cycle, never in two cycles in a row.
   * - A broadcast tag is free (16 per instance)
     - fences with ``broadcast`` set
     - Until one of the instance's open broadcast fences has completed in
       the tree (see Response time of a broadcast fence).
   * - Fewer than 16 applied fences wait for their completion, counting the
       two in the fence pipeline
     - every fence
     - Until the oldest applied fence completes. With every core accepting
       its responses it waits only for its own probes (the last two rows).
   * - Fewer than 4 fences are parked on a floor, counting the two in the
       fence pipeline
     - every fence but the retry
     - Until a parked fence is applied. The floor that parked it moves
       within two urgent sweeps of the scrubber, 2 x 1,542 cycles from the
       park. The parked fences are retried one at a time, at most 27 cycles
       apart (the retry gap of 16 cycles, the rotation and the fence
       pipeline), so one is applied at most 27 cycles after the floor moves.
   * - The L2 takes a probe two cycles later, and fewer than 8 address
       fences wait for their L2 probes, counting the two in the pipeline
     - sfence.vma and hfence.vvma with an address
     - Until enough queued probes finish. A probe reaches the L2 in t+2 of
       its fence and waits one cycle in the queue of each bank it needs.
       Each bank gives its oldest probe at least every other cycle and
       finishes it 3 cycles after its SRAM read, so the L2 finishes its
       oldest probe within 5 cycles of its arrival and each later one within
       2 cycles of the one before.
   * - The G-TLB takes a probe two cycles later, and fewer than 8 fences
       wait for their G-TLB probes, counting the two in the pipeline
     - hfence.gvma with an address
     - Until enough queued probes finish. A probe reads one G-TLB set for
       each G leaf size that the fenced VMIDs hold (at most four), at least
       every other cycle, and finishes 2 cycles after its last read.

Restart hold
   The hold is raised while, in any instance of the tree, a walk has been
   restarted RESTART_LIMIT (2) times and has not ended, or a translation has
   been looked up again RESTART_LIMIT times because fences that reach it made
   its result stale, and has not been answered. After a walk at the limit
   ends, the hold stays raised until every translation that its result
   reached has been answered, so it rises once for such a miss. A
   translation counts as answered here when its response has been accepted,
   so a core that holds ``core_resp_ready_i`` low with such a response on its
   port keeps the hold raised, and the core fences of every instance wait at
   their ports until it accepts the response. In the
   instance that raised the hold it takes effect in the cycle after the
   restart or the handshake of the L2 lookup that reached the limit. In the
   other instances it takes effect within 4 cycles per link hop, plus the
   flit delay of each link and the time that each hop waits for a
   response-class credit, which is 16 cycles in a tree two hops deep with
   links without delay. A fall travels the same way.

   While every core of the tree accepts its responses, the hold falls once
   every translation that raised it has been answered. Such a translation
   already holds its miss slot, so in the instance that raised the hold this
   is at most F cycles after the rise (see Response bound), grown by F for
   every fence that takes effect there while the hold is high. Those fences
   can only be ones taken before the hold reached their instance, retries of
   parked fences, or applies of broadcast fences already in the tree (at most
   16 open per instance), so their number is bounded.

Requests that meet
------------------

The table gives the outcome wherever requests can meet on one address or
resource. Where it says the order is free, a verifier must accept every
order.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - Two translations of one page, from one core or from several
     - Each is answered with the translation of the tables current while it
       was in flight. Whether they share one walk is free. The content of a
       response to one core never depends on the order of another core's
       requests, although its latency can.
   * - Several requests of one core outstanding
     - Responses return in any order, matched by id. Fence and translation
       responses of one core take turns on the port, and their order is free.
   * - A translation and a context fence of its context
     - As Take effect states. A translation handshaken in cycle t + 2 or
       later sees the fence, an earlier one may see either, and the choice is
       free. An apply from another instance and a parked fence follow the
       rules given there.
   * - A translation and an address fence of its page
     - A translation handshaken after the fence's response was accepted sees
       the fence. One handshaken before that, or in the cycle of the
       acceptance, may see either answer, but an old answer is accepted
       before the fence's response is (see Old answers after retirement).
   * - A fence and a walk in flight for a covered page
     - The walk restarts from its root, or, covered after its last read,
       answers and writes no further fill (see Fills). A reached translation
       is looked up again.
   * - A fence and a page-table read of a walk that it covers
     - A read already offered on AR stays offered until it is accepted, and
       its beat is accepted and discarded. The walk then reads again from its
       root under the same id. Walk-cache entries that the fence does not
       cover may serve the new attempt. A read first offered in t+3, one
       cycle after the fence takes effect, may still belong to the covered
       attempt and is treated in the same way. No read of the covered attempt
       is first offered after t+3.
   * - A fill and a fence of its page
     - The fill is dropped when its walk made a read in cycle t + 2 or
       earlier of the fence, and also when the L2 or the G-TLB accepts it in
       cycle t + 2 (see Fills). A walk whose reads all fall after t + 2 may
       fill.
   * - Fills of two walks into one L2 set or the 1G array, from one core or
       from several
     - Each fill reads the set before it writes. A fill replaces a live
       entry that one lookup could hit together with it (same page, size and
       VMID, and the same context unless either is global), and any other
       fill takes an invalid or dead entry before a replacement victim.
       Fills are written in the order in which their walks commit, and that
       order is free. At the ports this shows only as which later lookups
       hit, and two fills of one key from different table versions follow
       Table changes.
   * - A background sweep and lookups, fills or probes of one set
     - No effect at the ports other than latency. The sweep removes only
       entries whose epochs are no longer current.
   * - Two or more fences offered in one cycle, from any cores and the tree
     - Taken one per cycle in rotation, and their order is free. Each is
       bounded from its own handshake, and each is answered once complete,
       in any order.
   * - Two fences on one context
     - Both take effect, each by the rule of its own form. A fence advances
       an epoch only when the L2 or the G-TLB has accepted a fill carrying
       the epoch's current value since its last advance, and otherwise kills
       without advancing. A fill accepted in cycle t + 2 of the first fence
       does not count for the first fence. It counts for the second when
       the first left the epoch. When the first advanced the epoch, whether
       it counts for the second is free. An advance cannot be seen at the ports, except that it
       brings the epoch nearer its floor and so nearer a park.
   * - A broadcast apply and a local fence in one instance
     - The apply waits in the link buffer and competes with the cores in the
       rotation. Their order is free. Each takes effect two cycles after the
       fence unit takes it, and each is answered independently.
   * - Broadcast fences in flight at once, from one instance or several
     - The root orders them, and every instance applies them in that order.
       The origin applies its own fence at its handshake, so its local order
       may differ from the root's. Their answers may return in any order.
   * - A fence that meets an epoch floor
     - It is parked and retried. Other fences go on, and acks still leave the
       instance in the root's order.
   * - A fence and a response held back by a core
     - The fence's response does not become valid while a response that it
       covers, valid on a port of an applying instance when the fence took
       effect, waits to be accepted (see Old answers after retirement).
   * - A table change and a translation
     - Either version is allowed until a fence that covers the change takes
       effect (see Table changes).
   * - A fence and an identity request
     - The identity answer is never cached, so no fence changes it.
   * - A CSR write on a core (V, satp, vsatp, hgatp, sstatus or vsstatus)
       and requests in flight
     - The block has no software-visible registers and keeps no copy of
       the CSRs. Every request is translated in the context carried by its
       own payload and checked with its own ``access``, ``priv_s``,
       ``hlvx``, ``sum``, ``mxr`` and ``vmxr``, also when it hits an entry
       filled for a request that carried other values. Allocating a context,
       or evicting an unused one when a table is full, has no effect at the
       ports other than latency and later walks.
   * - A context eviction and a fence
     - An eviction uses the second fence stage only in a cycle in which no
       fence is in the first, so a handshaken fence keeps its two-cycle
       timing. A fence offered while an eviction waits can see ready low for
       one cycle (see Fence admission).
   * - Context resolves of several slices
     - Served one at a time in rotation, and their order is free.
   * - Reads of different AXI ids
     - The block offers the reads of different walkers in any order, which
       need not follow the order of the requests that caused them. Data may
       return in any order. Each id has at most one read outstanding.
   * - Reads of one address under several ids
     - Each is answered on its own id, in any order. Walks of two contexts
       that share a table page can read the same entry at once.
   * - A read and the beat of the previous read of its id
     - The block offers a read with an id at the earliest in the cycle in
       which the beat of that id's previous read is accepted.
   * - Requests of an instance and of its children on the way to the root
     - Forwarded and, at the root, ordered in rotation among the instance's
       own queue and its two down-ports. Their order is free, and every
       instance applies them in the root's order.
   * - A response-class and a request-class flit ready for one link
     - The response goes first. Their order on the way is free (see Link
       delay).
   * - A credit pulse and a flit of its class on one link in one cycle
     - Both count. The pulse cannot pay for the flit of that cycle.
   * - An AXI error response
     - The walk that issued the read ends with an access fault, fills
       nothing, and answers every request attached to it with that fault.
       A walk reached by a covering fence that took effect while the read was
       outstanding discards the beat and walks again instead. An error beat
       accepted in cycle t + 2 of such a fence may give either, and the
       choice is free. The next request for the page walks again.
   * - Reset with requests, reads or fences in flight
     - Everything in flight is abandoned and never answered (see Reset).
       Every array is empty after reset, so no translation cached before the
       reset is used after it.

AXI read master
---------------

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Value
   * - ``id``
     - 79:76
     - Walker number, 0 to 15.
   * - ``addr``
     - 75:20
     - 8-byte aligned address of the page-table entry.
   * - ``len``
     - 19:12
     - 0, one beat.
   * - ``size``
     - 11:9
     - 3, 8 bytes.
   * - ``burst``
     - 8:7
     - 1, INCR.
   * - ``prot``
     - 6:4
     - 3'b001.
   * - ``cache``
     - 3:0
     - 4'b0011.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field of ``axi_r_i``
     - Bits
     - Meaning
   * - ``id``
     - 70:67
     - Id of the read answered. It must name an outstanding read, one whose
       AR handshake took place in an earlier cycle and whose beat has not yet
       been accepted.
   * - ``data``
     - 66:3
     - The page-table entry.
   * - ``resp``
     - 2:1
     - OKAY and EXOKAY deliver the entry. SLVERR and DECERR give an access
       fault for the walk that issued the read.
   * - ``last``
     - 0
     - Must be set.

At most one read per id is outstanding, so at most 16 reads are
outstanding. The block asserts ``axi_r_ready_o`` in every cycle in which a
read is outstanding, except for at most 4 cycles in a row.

The master has no write channels. Its AR channel has no lock, QoS, region or
user signals. Where the interconnect has them, they are tied to zero (a
normal access).

Shootdown links
---------------

The instances of a cluster chip are joined in a tree. Each instance has one
up-port toward its parent and two down-ports toward its children. The straps
name the root and the children that are present. The root's up-port and the
down-ports of absent children are unused. Their outputs stay low and their
inputs must be held low.

Each link direction carries at most one 96-bit flit per cycle (``valid`` and
``flit``) and returns credits in the other direction as one-cycle pulses, one
bit per message class (bit 0 for the request class, bit 1 for the response
class). There is no ready. Every cycle in which ``valid`` is high carries one
flit, which the receiver takes, and the whole flit must be known in that
cycle. Every cycle in which a credit bit is high returns one credit of its
class. A sender starts with SDN_CREDITS (4) credits per class after reset,
spends one for every flit of that class and never sends a flit without a
credit. A receiver buffers up to SDN_CREDITS request-class flits and consumes
response-class flits on arrival. Flit and credit outputs are registered, so a
flit is valid in the cycle after the sender decides to send it. A credit
pulse received in cycle c is counted at the end of that cycle, so the flit
that it pays for is valid on the sender's port in cycle c + 2 at the
earliest.

The block returns a response-class credit in the cycle after the flit
arrives, and a request-class credit in the cycle after the flit leaves its
receive buffer. A request or apply leaves the buffer only as the tree
protocol below allows, so request-class credits can be held for as long as
the receiver's own children hold theirs. A partner on a link that is not an
instance of the block must keep the same rules: it never sends a flit
without a credit, it consumes every response-class flit in the cycle of its
arrival and returns that credit without waiting for any other flit, and it
returns a request-class credit only after the flit has left its buffer. It
may keep request-class flits and their credits for any time, which stalls
the request class of that link only.

Link delay
   The wiring between two instances may delay flits and credit pulses by any
   number of cycles, and the delay may vary, provided that the link loses,
   adds, duplicates and merges none of them, keeps the flits of each class in
   the order sent, delivers at most one flit, and one pulse per credit bit,
   in a cycle, and is reset with the instances. The order between flits of
   the two classes may change on the way. No flit depends on an earlier flit
   of the other class on the same link, because a done goes down a link only
   after the child has acked the apply that it names. Delays change no
   outcome, only latency and throughput. A credit goes round a loop of at
   least 3 + F + G cycles in the response class and 4 + F + G in the request
   class, where F is the flit delay and G the credit delay, because the
   receiver returns the credit one cycle after it frees the entry and the
   sender counts it at the end of the cycle it arrives. SDN_CREDITS credits
   therefore carry a flit every cycle while F + G is 0, and at most
   SDN_CREDITS flits per loop otherwise. The latency figures of this
   document assume links without delay. The four-instance testbench delays
   credit pulses by up to 64 cycles (``bcast_backpressure``,
   ``bcast_flood``, ``bcast_stall`` and ``bcast_apply_room``), and flits by
   a fixed or random 1 to 64 cycles, with response-class flits passing
   request-class flits on the way in ``bcast_flit_delay`` and with a fixed
   delay on every link in ``bcast_flit_time``.

.. list-table:: Messages
   :header-rows: 1
   :widths: 20 8 12 12 48

   * - Message
     - Value
     - Class
     - Direction
     - Meaning
   * - SDN_MSG_REQUEST
     - 0
     - request
     - up
     - A broadcast fence on its way to the root. An instance forwards the
       requests of its children and its own in rotation.
   * - SDN_MSG_APPLY
     - 1
     - request
     - down
     - A broadcast fence in the root's order. It is sent to every present
       child in the same cycle.
   * - SDN_MSG_ACK
     - 2
     - response
     - up
     - The sender's subtree has completed the apply named by ``origin`` and
       ``tag``.
   * - SDN_MSG_DONE
     - 3
     - response
     - down
     - Every instance has acknowledged the apply named by ``origin`` and
       ``tag``. It is sent to every present child.
   * - SDN_MSG_HOLD
     - 4
     - response
     - both
     - The restart hold changed to ``hold``. Up, it is the OR of the
       sender's own hold and the holds last received from its children.
       Down, it is the hold of the whole tree as the root sees it.

A request-class flit waits in its receive buffer until the receiver takes it,
and its credit returns in the cycle after it leaves the buffer. A response is
consumed in the cycle in which it arrives and its credit returns in the next
cycle, so responses never wait behind requests. Within each class a link
delivers flits in the order sent. Where a response and a request are both
ready for one link, the response is sent first, and the request also waits
while the response waits for a response-class credit. A hold change goes
ahead of an ack or a done.

.. list-table:: Flit fields
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ``msg``
     - 95:93
     - Message, see above.
   * - ``origin``
     - 92:90
     - Instance id of the instance whose core issued the fence. A hold
       carries the sender's id.
   * - ``tag``
     - 89:86
     - Fence tag, unique among the origin's broadcast fences that the tree
       has not completed for it. Below the root a fence is complete for its
       origin when its done arrives there, and at the root when its own
       apply is complete and every present child has acked it. The tag may be
       taken again from the next cycle, before the core response of the
       completed fence is valid.
   * - ``op``
     - 85:84
     - Fence instruction, encoded as the request ``op``.
   * - ``virt``, ``rs1_x0``, ``rs2_x0``
     - 83, 82, 81
     - Fence operand flags.
   * - ``vmid``
     - 80:67
     - Current VMID of the issuing core.
   * - ``rs2``
     - 66:51
     - rs2 operand.
   * - ``page``
     - 50:13
     - Fenced page number, ``rs1[47:10]`` for hfence.gvma and ``rs1[49:12]``
       otherwise.
   * - ``hold``
     - 12
     - Hold level of SDN_MSG_HOLD, zero otherwise.
   * - ``reserved``
     - 11:0
     - Zero.

Requests, acks and dones carry ``origin`` and ``tag``. Acks and dones carry
nothing else, and every other field is zero. A hold carries ``origin`` and
``hold`` only. A request carries ``op``, ``virt``, ``rs1_x0``, ``rs2_x0``,
``rs2`` and ``page`` of its fence request and ``hgatp[57:44]`` as ``vmid``,
whatever the form of the fence, except that ``page`` is free while
``rs1_x0`` is set. A receiver ignores the fields that the form does not use
(see Fences). Applies carry the fields of the request unchanged.

Tree protocol
   An instance takes an apply from its parent (the root takes the next
   request in rotation among its own and its children's) once it holds a
   request-class credit toward every present child, has no response offered
   to any of them, and has room for it. It then sends the apply to its
   children and, unless it is the origin, places it in its link buffer of
   four entries, where it waits for the rotating fence grant like a core
   fence. The local apply of an instance is complete when its probes are
   done and every slice has drained it (see Old answers after retirement).
   The origin counts the completion of its own fence's local apply instead.
   An instance sends an ack for an apply once its local apply is complete,
   every present child has acked that apply, and it has acked every earlier
   apply, so acks leave in the root's order. The root, instead of acking,
   sends a done to every present child, and every other instance forwards
   each done to its present children in the order received. The origin
   answers its core when the done reaches it, or, at the root, when the root
   has every ack. An absent child is never waited for. Each instance holds at
   most 32 applies between taking them and forwarding their dones, and stops
   taking applies while it has no room, which stops its parent through the
   credits.

Response time of a broadcast fence
   Let D be the depth of the tree (the number of links on the longest path
   from the root to an instance, at most 7), d the depth of the origin and
   F the flit delay of every link (0 for direct wiring). When no other fence
   is in the tree or offered to a fence unit on the way, every link holds
   its credits, every core of the tree accepts its responses and no other
   response waits at the origin's port, the response of a broadcast fence is
   valid at the origin at most

   T = 2 x (d + D) x (2 + F) + 10 + P

   cycles after its handshake, whatever the walkers are doing, because a walk
   that the fence covers restarts and is not waited for. The request crosses d
   links up, the apply D links down to the deepest instance, its ack D links
   back up and the done d links down to the origin, 2 + F cycles each. The
   root takes the request in 1 cycle, an instance acks 6 cycles after it takes
   the apply (grant, the two fence stages, drain and report), and the origin's
   response is valid 3 cycles after the done reaches it. P is 0 for the forms
   without an address. For the forms with an address it is the time by which
   the probes of the slowest instance outlast its drain, 3 cycles for the L2
   probe of sfence.vma and hfence.vvma, and 1 + s cycles for the G-TLB probe
   of hfence.gvma, where s is the number of G leaf sizes that the fenced VMIDs
   hold in that instance. These values hold for idle arrays. An aged fill,
   scrub set or lookup can take the array cycle ahead of a probe read, which
   adds a cycle for each read. T is reached when an instance other than the
   origin sits at depth D. An instance used alone answers in 8 + P cycles.

   In the tested tree (D = 2, F = 0) T is 18 + P for an origin at the root,
   22 + P at depth 1 and 26 + P at depth 2, and ``bcast_walkers_busy``
   measured 18 to 25 cycles over every form and origin. With links without
   delay and P at most 5, T meets the 64-cycle target of the specification
   for every origin in a tree of depth 6 or less. A chain of eight instances
   (D = 7) can exceed it for an origin at depth 6 or 7.

   Contention adds to T. Each fence that a fence unit on the way grants ahead
   of the apply adds a cycle (at most one rotation in each instance, see
   Fence admission), and so does each response that the origin's port takes
   ahead of the fence's response (bounded under Handshakes). A parked apply,
   probes queued ahead and responses held back by cores add their own waits
   (see Fence admission and Old answers after retirement).

Protocol errors
   A flit whose message does not belong to its class and direction, an ack
   for no outstanding apply or out of order, a done before its ack or out of
   order, a hold message that does not change the hold, a request from a
   child that carries the receiver's own id, a flit on an unused port, a
   non-zero reserved field, a credit pulse that would raise a counter above
   SDN_CREDITS, and a flit sent without a credit are protocol errors. The
   block asserts on each of them and does not recover.

Reset of a tree
   All instances of one tree must share one reset, asserted and released in
   the same cycle. While ``rst_ni`` is low an instance drives no flit and no
   credit pulse on any port and ignores its inputs. When reset ends every
   sender holds SDN_CREDITS credits per class, every buffer is empty and no
   fence, tag or hold is outstanding. Because a neighbour in reset sends
   nothing and its partner is in reset with it, no flit or credit crosses a
   link during reset or is lost at its end. Link inputs must also be low in
   the first cycle after reset, which a neighbour that shares the reset
   meets, because it has nothing to send before it has taken a fence.
   Resetting one instance of a tree alone is not supported. Its neighbours
   would keep credits and applies that the reset instance has forgotten, and
   fences that wait for its acks would never be answered.

Straps
------

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``instance_id``
     - 5:3
     - Unique id of this instance in the tree.
   * - ``root``
     - 2
     - This instance is the root, and its up-port is unused.
   * - ``child_present``
     - 1:0
     - Child k is connected to down-port k.

Exactly one instance of a tree has ``root`` set, and every other instance
has its up-port linked to a down-port of its parent. ``child_present`` names
exactly the down-ports that are linked to a child. A tree holds at most eight
instances. An instance used alone has ``root`` set and no child present, and
it answers a broadcast fence once its own apply is complete. The straps must
be stable whenever ``rst_ni`` is high.

Reset
-----

Reset must be held low for at least 8 cycles of ``clk_i``, the length that
every testbench uses. Shorter pulses have not been tested. While ``rst_ni`` is
low every ready, valid and credit output is low, so no port accepts or offers a
transfer. Requests and reads in flight when reset is
asserted are abandoned, and the memory and the cores share the reset and drop
them too. When reset ends every array is empty, every epoch and floor is zero,
no fence is pending and every request id of every core is free.

The first cycle after reset is the cycle that ends with the first rising edge
of ``clk_i`` at which ``rst_ni`` is high. A request may be offered in that
cycle. Every ready output stays low in it, so the request is taken one cycle
later at the earliest.
