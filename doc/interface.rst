Dickite-TLB interface
=====================

Dickite-TLB serves eight cores. Each core sends translation requests and
fences on its own request port and receives one response for each on its own
response port. Page-table entries are read from memory through one AXI4 read
master. Broadcast fences travel between instances over the shootdown links.
Everything is synchronous to ``clk_i``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 20 44

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk_i``
     - in
     - logic
     - Clock. Every port is sampled at its rising edge.
   * - ``rst_ni``
     - in
     - logic
     - Asynchronous active-low reset. Its deassertion must be synchronous to
       ``clk_i``.
   * - ``strap_i``
     - in
     - strap_t
     - Instance id, root flag and child-present bits. Stable whenever
       ``rst_ni`` is high.
   * - ``core_req_valid_i[c]``, ``core_req_ready_o[c]``, ``core_req_i[c]``
     - in, out, in
     - core_req_t
     - Request port of core c (c = 0 to 7).
   * - ``core_resp_valid_o[c]``, ``core_resp_ready_i[c]``, ``core_resp_o[c]``
     - out, in, out
     - core_resp_t
     - Response port of core c.
   * - ``axi_ar_*``
     - out
     - axi_ar_t
     - AXI4 read address channel.
   * - ``axi_r_*``
     - in
     - axi_r_t
     - AXI4 read data channel.
   * - ``up_tx_*``, ``up_rx_*``
     - out, in
     - sdn_flit_t
     - Shootdown link toward the parent.
   * - ``down_tx_*[k]``, ``down_rx_*[k]``
     - out, in
     - sdn_flit_t
     - Shootdown links toward child k (k = 0, 1).

Every port uses a valid/ready handshake, except the shootdown links, which use
credits. A transfer takes place in a cycle in which valid and ready are both
high. A sender keeps valid and its payload stable until the transfer. Valid
outputs of the block never depend combinationally on the ready input of the
same channel.

Core request
------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 2
     - OP_TRANSLATE, OP_SFENCE_VMA, OP_HFENCE_VVMA or OP_HFENCE_GVMA.
   * - ``id``
     - 4
     - Request id, returned in the response. A core must not reuse an id
       until the response carrying it has been accepted.
   * - ``rs1``
     - 64
     - Translate: the virtual address. Fence: the rs1 register value.
   * - ``rs2``
     - 16
     - Fence: bits 15:0 of the rs2 register value (ASID, or VMID in bits
       13:0). Ignored for translate.
   * - ``rs1_x0``, ``rs2_x0``
     - 1, 1
     - Fence: the instruction names x0 as rs1 or rs2.
   * - ``broadcast``
     - 1
     - Fence: send the fence to every instance.
   * - ``access``
     - 2
     - ACC_LOAD, ACC_STORE or ACC_EXEC. HLVX and every other load are
       ACC_LOAD.
   * - ``priv_s``
     - 1
     - Effective privilege of the access is S (1) or U (0).
   * - ``virt``
     - 1
     - Effective V of the access. HLV, HLVX and HSV set it.
   * - ``hlvx``
     - 1
     - The access is HLVX.HU or HLVX.WU.
   * - ``sum``
     - 1
     - vsstatus.SUM when ``virt`` is set, otherwise sstatus.SUM.
   * - ``mxr``
     - 1
     - sstatus.MXR.
   * - ``vmxr``
     - 1
     - vsstatus.MXR. Ignored when ``virt`` is clear.
   * - ``satp``
     - 64
     - vsatp when ``virt`` is set, otherwise satp, in CSR layout
       (mode 4, ASID 16, PPN 44).
   * - ``hgatp``
     - 64
     - hgatp in CSR layout (mode 4, two zero bits, VMID 14, PPN 44).
       Ignored when ``virt`` is clear, except by fences, which take the
       current VMID from it.

The satp modes accepted are bare (0), Sv39 (8) and Sv48 (9). The hgatp modes
accepted are bare (0), Sv39x4 (8) and Sv48x4 (9). Other mode values must not be
presented. The hgatp root PPN must be 16 KiB aligned.

Core response
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - 4
     - Id of the request answered.
   * - ``status``
     - 2
     - RESP_OK, RESP_PAGE_FAULT, RESP_GUEST_PAGE_FAULT or RESP_ACCESS_FAULT.
       Fences always answer RESP_OK.
   * - ``cause``
     - 5
     - Exception code when the status is a fault, otherwise zero.
   * - ``ppn``
     - 44
     - Host-physical page number of the 4 KiB page that holds the address.
   * - ``size``
     - 3
     - Size of the combined page: SIZE_4K, SIZE_64K, SIZE_2M or SIZE_1G.
   * - ``perm``
     - 4
     - Effective permissions of the combined page (see below).
   * - ``pbmt``
     - 2
     - Effective page-based memory type.
   * - ``gpa``
     - 64
     - Guest-physical address on a guest-page fault, otherwise zero. htval
       receives ``gpa >> 2``.
   * - ``implicit_access``
     - 1
     - The guest-page fault occurred on the implicit access to a VS-stage
       page-table entry.

On a fault ``ppn``, ``size``, ``perm`` and ``pbmt`` are zero. A fence response
carries only ``id`` and RESP_OK, every other field is zero.

Responses of one core may return in any order and are matched by id. A core
may hold ``core_resp_ready_i`` low for any time. A request is answered exactly
once. While every core accepts responses and memory answers every read within M
cycles of its address handshake, a translation is answered within 4 x 24 x (M + 8) + 256 cycles, plus
one walk time of 24 x (M + 8) cycles for every fence covering it that takes
effect while it is being walked.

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

The ASID and root PPN of a bare satp or vsatp, and the VMID and root PPN of
a bare hgatp, are ignored. The G bit of a G-stage entry is ignored. HLVX is
only presented with ``virt`` set and ``access`` ACC_LOAD. Software must keep
the 16 entries of a 64 KiB Svnapot range identical, including the AXI response
their reads get.

A translation reached through a VS entry with G set, leaf or pointer (an S
entry when ``virt`` is clear), serves every ASID of its VMID, or every host
context. A global range must be mapped alike in every address space that
contains it, otherwise the answer may come from any of those mappings.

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

The current VMID is ``hgatp.id[13:0]`` of the fence request. The page of an
hfence.gvma address is ``rs1[47:10]``, and the page of a VA fence is
``rs1[49:12]``. A
fence acts on every context that matches its VMID and ASID, whatever the root
PPNs of that context. A removed translation is one whose VS leaf contains the
fenced page, so a fence on any page of a superpage removes all of it.

Take effect
   A context fence (one with rs1 x0, and every hfence.gvma) handshaken in
   cycle t takes effect for every translation handshaken on any core in
   cycle t + 2 or later. A translation handshaken before t + 2 may be
   answered with the old or the new translation, and the choice is free. The
   fence is answered once it has completed, which for an hfence.gvma with an
   address includes the removal of the G-stage page. An address fence takes
   effect for every translation handshaken after its response has been
   accepted. An apply of a broadcast fence from another instance takes effect
   in the same way, two cycles after the fence unit takes it from its link
   buffer. A fence that meets an epoch floor is retried after the scrubber
   has swept, and takes effect two cycles after its retry is taken.

   A fence handshake needs room in the fence unit: at most 16 applied fences
   may wait for their completion, and a broadcast fence needs one of its
   instance's 16 broadcast tags. While ``restart_hold`` is raised, every new
   fence of every core is held at its request port, whether it covers the
   request that raised the hold or not. The hold is raised while, in any
   instance of the tree, a walk has been restarted ``RESTART_LIMIT`` times
   and has not ended, or a translation has been looked up again
   ``RESTART_LIMIT`` times because fences made its result stale, and has not
   been answered. After a walk at the limit ends, the hold stays raised until
   every translation that its result reached has been answered, so it rises
   once for such a miss. Fences already handshaken, applies of broadcast fences and
   their acks go on. In the instance that raised the hold it takes effect in
   the cycle after the restart or the handshake of the L2 lookup that
   reached the limit.
   In the other instances it takes effect within 4 cycles per link hop plus
   the time that each hop waits for a response-class credit, which is 16
   cycles in a tree two hops deep with credits returned at once.

Fills
   No array of the block holds a translation from a walk that read a
   page-table entry before a fence covering it took effect. A walk that is
   covered by a fence while it runs is restarted from its root. A walk covered
   after its last read answers its requests and fills nothing.

Old answers after retirement
   Once a fence has been answered, no core of an instance that has applied it
   receives a response carrying a translation that the fence covered, unless
   that response was already valid on its port when the fence took effect.
   Before the fence is answered, such responses must have been accepted. This
   holds for local fences and for the apply of a broadcast fence in every
   instance, so a core that holds ``core_resp_ready_i`` low delays the
   answer to every fence that takes effect in its instance meanwhile,
   broadcast fences of other instances included. A core must keep accepting
   translation responses while one of its own fences is outstanding.

Table changes
   Software may change a page-table entry only in a way that is made visible
   by a later fence. Between the change and that fence either version may be
   used, and the choice is free.

Broadcast fences
   A fence with ``broadcast`` set is applied in its own instance at once,
   with the same two-cycle bound, and travels up the shootdown tree as a
   request. The root orders broadcast fences and sends each down the tree as
   an apply. Every instance takes the applies of other instances' fences
   into its fence unit in the root's order. The origin does not apply its own
   fence a second time when the apply comes back, it only counts it. The
   fence is answered to its core when every instance has acknowledged its
   apply. Each instance may have 16 of its own broadcast fences outstanding,
   and any number of instances may have broadcast fences in flight at once.
   With four instances in a tree two hops deep, a broadcast context fence is
   answered within 64 cycles of its handshake while the other fences, the
   slices and the links are otherwise idle, also while every walker is busy.
   A broadcast fence whose apply meets an epoch floor in some instance is
   answered after that instance's retry, and an address fence after the
   probes of every instance.

Fences from several cores
   At most one fence enters the fence unit per cycle. Fences offered in the
   same cycle are taken in rotation, and their order is free. Each is bounded
   from its own handshake.

Requests that meet
   Two translations of the same page from any cores are each answered with
   the translation of the tables current while they were in flight. They may
   share one walk or use two, and that choice is free. Responses to one core
   never depend on the order of another core's requests.

AXI read master
---------------

Every read is one beat: ``len`` 0, ``size`` 3 (8 bytes), ``burst`` INCR,
``prot`` 3'b001 and ``cache`` 4'b0011. The address is the 8-byte aligned
address of the page-table entry. ``id`` is the walker number (0 to 15), and at
most one read per id is outstanding, so at most 16 reads are outstanding.
Read data of different ids may return in any order. ``last`` must be set.
OKAY and EXOKAY deliver the entry. SLVERR and DECERR give an access fault for
the walk that issued the read. The block asserts ``axi_r_ready_o`` in every
cycle in which a read is outstanding, except for at most 4 cycles in a row.

Shootdown links
---------------

The instances of a cluster chip are joined in a tree. Each instance has one
up-port toward its parent and two down-ports toward its children. The straps
name the root and the children that are present. The root's up-port and the
down-ports of absent children are unused: their outputs stay low and their
inputs must be held low.

Each link direction carries at most one 96-bit flit per cycle (``valid`` and
``flit``) and returns credits in the other direction as one-cycle pulses, one
bit per message class (bit SDN_CLASS_REQUEST = 0, bit SDN_CLASS_RESPONSE =
1). A pulse returns one credit of its class. A sender starts with
SDN_CREDITS (4) credits per class after reset, spends one for every flit of
that class and never sends a flit without a credit. A receiver has
SDN_CREDITS buffers per class. Flit outputs are registered, so a flit is
valid in the cycle after the sender decides to send it.

.. list-table:: Messages
   :header-rows: 1
   :widths: 20 12 12 56

   * - Message
     - Class
     - Direction
     - Meaning
   * - SDN_MSG_REQUEST
     - request
     - up
     - A broadcast fence on its way to the root. An instance forwards the
       requests of its children and its own in rotation.
   * - SDN_MSG_APPLY
     - request
     - down
     - A broadcast fence in the root's order. It is sent to every present
       child in the same cycle.
   * - SDN_MSG_ACK
     - response
     - up
     - The sender's subtree has completed the apply named by ``origin`` and
       ``tag``.
   * - SDN_MSG_DONE
     - response
     - down
     - Every instance has acknowledged the apply named by ``origin`` and
       ``tag``. It is sent to every present child.
   * - SDN_MSG_HOLD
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
ready for one link, the response is sent first, and a hold change goes ahead
of an ack or a done.

.. list-table:: Flit fields (most significant first)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``msg``
     - 3
     - Message, see above.
   * - ``origin``
     - 3
     - Instance id of the instance whose core issued the fence. A hold
       carries the sender's id.
   * - ``tag``
     - 4
     - Fence tag, unique among the origin's broadcast fences that the tree
       has not completed for it. Below the root a fence is complete for its
       origin when its done arrives there, and at the root when its own
       apply is complete and every present child has acked it. The tag may be
       taken again from the next cycle, before the core response of the
       completed fence is valid.
   * - ``op``
     - 2
     - Fence instruction.
   * - ``virt``, ``rs1_x0``, ``rs2_x0``
     - 3
     - Fence operand flags.
   * - ``vmid``
     - 14
     - Current VMID of the issuing core.
   * - ``rs2``
     - 16
     - rs2 operand.
   * - ``page``
     - 38
     - Fenced page number, ``rs1[47:10]`` for hfence.gvma and ``rs1[49:12]``
       otherwise.
   * - ``hold``
     - 1
     - Hold level of SDN_MSG_HOLD, zero otherwise.
   * - ``reserved``
     - 12
     - Zero.

Requests, acks and dones carry ``origin`` and ``tag``. Acks and dones carry
nothing else, every other field is zero. Applies carry the fields of the
request unchanged.

Tree protocol
   An instance takes an apply from its parent (the root takes the next
   request in rotation among its own and its children's) once it holds a
   request-class credit toward every present child and has room for it. It
   then sends the apply to its children and, unless it is the origin, places
   it in its link buffer, where it waits for the rotating fence grant like a
   core fence. The local apply of an instance is complete when its probes are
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

Protocol errors
   A flit whose message does not belong to its class and direction, an ack
   for no outstanding apply or out of order, a done before its ack or out of
   order, a hold message that does not change the hold, a request from a
   child that carries the receiver's own id, a flit on an unused port, a credit
   pulse that would raise a counter above SDN_CREDITS, and a flit sent
   without a credit are protocol errors. The block asserts on each of them
   and does not recover.

Reset of a tree
   All instances of one tree must share one reset, asserted and released in
   the same cycle. While ``rst_ni`` is low an instance drives no flit and no
   credit pulse on any port and ignores its inputs. When reset ends every
   sender holds SDN_CREDITS credits per class, every buffer is empty and no
   fence, tag or hold is outstanding. Because a neighbour in reset sends
   nothing and its partner is in reset with it, no flit or credit crosses a
   link during reset or is lost at its end. Resetting one instance of a tree
   alone is not supported. Its neighbours would keep credits and applies
   that the reset instance has forgotten, and fences that wait for its acks
   would never be answered.

Straps
------

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``instance_id``
     - 3
     - Unique id of this instance in the tree.
   * - ``root``
     - 1
     - This instance is the root, and its up-port is unused.
   * - ``child_present``
     - 2
     - Child k is connected to down-port k.

Reset
-----

While ``rst_ni`` is low every ready, valid and credit output is low, so no port
accepts or offers a transfer. Requests and reads in flight when reset is
asserted are abandoned, and the memory and the cores share the reset and drop
them too. When reset ends every array is empty, every epoch and floor is zero
and no fence is pending. A request may be offered in the first cycle after
reset ends. Every ready output stays low in that cycle, so the request is
taken one cycle later at the earliest.
