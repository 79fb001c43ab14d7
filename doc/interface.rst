Aberlour-TLB interface specification
====================================

Aberlour-TLB is the shared second-level TLB and nested page-table walker of
an eight-core RV64H cluster. Each core's L1 TLB sends its misses, fences and
translation-register writes to the block on its own request channel, and gets
translations, faults and fence completions back on its own response channel.
The block walks Sv48 and Sv48x4 page tables through an AXI4 read master, takes
global invalidation commands from software over AXI4-Lite, and exchanges
invalidations with a remote cluster over a 64-bit link. It has one clock
(``clk``) and one synchronous active-low reset (``rst_n``).

This document specifies what is seen at the ports and registers, completely
enough to build an independent reference model. How the units inside produce
it is described in the Aberlour-TLB architecture document. Where this
document and the RTL disagree, this document decides which one is fixed.

The RISC-V terms follow The RISC-V Instruction Set Manual, Volume II:
Privileged Architecture (version 20211203), in particular Section 4.5 (Sv48),
Chapter 5 (Svnapot), Chapter 6 (Svpbmt) and Section 8.5 (Two-Stage Address
Translation). The AXI terms follow the AMBA AXI and ACE Protocol
Specification, Chapter A3 (Single Interface Requirements), and Chapter B1 for
AXI4-Lite.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - Parameter
     - Default
     - Effect of 0
   * - ``GSTAGE_EN``
     - 1
     - Removes the G stage (the G-stage walk cache and nested walks). Every
       V=1 lookup is answered locally with an access fault. Context writes of
       vsatp and hgatp still update the shadows, and HFENCE fences still get
       their fence response. ``CAP[0]`` reads 0.
   * - ``XLINK_EN``
     - 1
     - Removes the cross-cluster link. ``m_xlink_valid``, ``m_xlink_data``,
       ``m_xlink_ack_valid``, ``m_xlink_ack_tag`` and ``s_xlink_ready`` are
       driven to 0 and the link inputs are ignored. A global command is
       complete when its local work is done. ``CAP[1]`` and ``LINK_STATUS``
       read 0.

The four combinations of the two parameters are supported builds.

Ports
-----

Per-core buses are packed with core *c* in bits ``[c*W+W-1:c*W]``, where *W*
is the width for one core given in the tables. A width written as 8 x *W*
means one field of *W* bits per core.

Every output is driven from flops through at most a shallow decode and the
reset gate, and depends on no input of the same cycle other than ``rst_n``.
The exceptions are the ready outputs (``s_core_req_ready``,
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready`` and
``m_axi_rready``), which may depend on inputs of the same cycle.
``s_xlink_ready`` comes from a flop and the reset gate only. No valid
input may depend on a ready output. The L1 invalidation outputs are decoded
from the shootdown engine's state and ``irq`` is an AND-OR of the interrupt
status and enable flops. The output delays of the synthesis constraints
cover this logic.

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Width
     - Dir
     - Timing
   * - ``clk``
     - 1
     - in
     - Rising edge, 400 MHz
   * - ``rst_n``
     - 1
     - in
     - Synchronous, active low, sampled on the rising edge of ``clk``

Core request
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Width
     - Dir
     - Timing and content
   * - ``s_core_req_valid``
     - 8 x 1
     - in
     - Request valid, held with stable fields until the handshake
   * - ``s_core_req_ready``
     - 8 x 1
     - out
     - Grant, combinational from the request inputs of every core
   * - ``s_core_req_op``
     - 8 x 2
     - in
     - LOOKUP (0), FENCE (1), CTXW (2), reserved (3)
   * - ``s_core_req_id``
     - 8 x 3
     - in
     - Request ID of a lookup or fence
   * - ``s_core_req_addr``
     - 8 x 64
     - in
     - Virtual address (LOOKUP), rs1 value (FENCE), new register value (CTXW)
   * - ``s_core_req_virt``
     - 8 x 1
     - in
     - V bit of a lookup, selects the V=1 (guest) context
   * - ``s_core_req_kind``
     - 8 x 2
     - in
     - Fence kind (FENCE) or register (CTXW)
   * - ``s_core_req_rs1_en``
     - 8 x 1
     - in
     - FENCE only, rs1 is not x0
   * - ``s_core_req_rs2_en``
     - 8 x 1
     - in
     - FENCE only, rs2 is not x0
   * - ``s_core_req_rs2``
     - 8 x 16
     - in
     - FENCE only, rs2 value (ASID, or VMID in bits 13:0)

Core response
~~~~~~~~~~~~~

All response outputs are registered and valid only in the cycle that
``m_core_rsp_valid`` is asserted. There is no ready.

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Width
     - Dir
     - Content
   * - ``m_core_rsp_valid``
     - 8 x 1
     - out
     - One response this cycle
   * - ``m_core_rsp_id``
     - 8 x 3
     - out
     - ID of the request answered
   * - ``m_core_rsp_kind``
     - 8 x 2
     - out
     - XLATE (0), FAULT (1), FENCE (2)
   * - ``m_core_rsp_hit``
     - 8 x 1
     - out
     - 1 for an answer three cycles after the accept, 0 for a walk answer
   * - ``m_core_rsp_ppn``
     - 8 x 44
     - out
     - Host PPN of the 4 KiB page that holds the lookup address
   * - ``m_core_rsp_size``
     - 8 x 3
     - out
     - Cached page size: 4 KiB (0), 64 KiB (1), 2 MiB (2), 1 GiB (3),
       512 GiB (4)
   * - ``m_core_rsp_vsperm``
     - 8 x 7
     - out
     - Bits 7:1 of the VS-stage or single-stage leaf PTE (R in bit 0, D in
       bit 6)
   * - ``m_core_rsp_gperm``
     - 8 x 6
     - out
     - G-stage leaf permissions {D, A, U, X, W, R}, R in bit 0
   * - ``m_core_rsp_gppn``
     - 8 x 38
     - out
     - Guest PPN, bits 49:12 of the guest physical address
   * - ``m_core_rsp_fault``
     - 8 x 2
     - out
     - NONE (0), PAGE (1), GUEST (2), ACCESS (3)
   * - ``m_core_rsp_implicit``
     - 8 x 1
     - out
     - Guest-page fault on an implicit VS-stage PTE access
   * - ``m_core_rsp_gpa``
     - 8 x 56
     - out
     - Faulting guest physical address of a guest-page fault

L1 invalidation broadcast
~~~~~~~~~~~~~~~~~~~~~~~~~

All outputs come from the shootdown engine's flops and are valid in the one
cycle that ``m_l1_inv_valid`` is asserted. There is no ready, and every L1 applies the
invalidation in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Width
     - Dir
     - Content
   * - ``m_l1_inv_valid``
     - 1
     - out
     - One invalidation this cycle
   * - ``m_l1_inv_mask``
     - 8
     - out
     - Cores that apply it (all ones)
   * - ``m_l1_inv_stage``
     - 2
     - out
     - HOST (0), VS (1), G (2), ALL (3)
   * - ``m_l1_inv_addr_en``
     - 1
     - out
     - Limited to the page range
   * - ``m_l1_inv_asid_en``
     - 1
     - out
     - Limited to one ASID
   * - ``m_l1_inv_vmid_en``
     - 1
     - out
     - Limited to one VMID
   * - ``m_l1_inv_asid``
     - 16
     - out
     - ASID
   * - ``m_l1_inv_vmid``
     - 14
     - out
     - VMID
   * - ``m_l1_inv_vpn``
     - 38
     - out
     - First page, VA[49:12] or GPA[49:12]
   * - ``m_l1_inv_pages``
     - 16
     - out
     - Page count minus one

PTE fetch port (AXI4 read master)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block has no write channels. A and D bits are managed by software, as in
Svade.

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Width
     - Dir
     - Content
   * - ``m_axi_arvalid``
     - 1
     - out
     - Read address valid
   * - ``m_axi_arready``
     - 1
     - in
     - Read address ready
   * - ``m_axi_arid``
     - 4
     - out
     - Walk context that issued the read
   * - ``m_axi_araddr``
     - 56
     - out
     - Physical address of one PTE, 8-byte aligned
   * - ``m_axi_arlen``
     - 8
     - out
     - 0 (one beat)
   * - ``m_axi_arsize``
     - 3
     - out
     - 3 (8 bytes)
   * - ``m_axi_arburst``
     - 2
     - out
     - 1 (INCR)
   * - ``m_axi_arprot``
     - 3
     - out
     - 3'b001 (privileged, secure, data)
   * - ``m_axi_arcache``
     - 4
     - out
     - 4'b0011 (normal, non-cacheable, bufferable)
   * - ``m_axi_rvalid``
     - 1
     - in
     - Read data valid
   * - ``m_axi_rready``
     - 1
     - out
     - Read data ready
   * - ``m_axi_rid``
     - 4
     - in
     - ID of the read answered
   * - ``m_axi_rdata``
     - 128
     - in
     - PTE in bits 63:0 when ``araddr[3]`` is 0, in bits 127:64 when it is 1
   * - ``m_axi_rresp``
     - 2
     - in
     - OKAY (0) or an error
   * - ``m_axi_rlast``
     - 1
     - in
     - Must be 1

AXI4-Lite register slave
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Width
     - Dir
     - Content
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - 1, 1
     - in, out
     - Write address handshake
   * - ``s_axil_awaddr``
     - 12
     - in
     - Byte offset, bits 1:0 ignored
   * - ``s_axil_awprot``
     - 3
     - in
     - Ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - 1, 1
     - in, out
     - Write data handshake
   * - ``s_axil_wdata``
     - 32
     - in
     - Write data
   * - ``s_axil_wstrb``
     - 4
     - in
     - Ignored, every write is a full word
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - 1, 1
     - out, in
     - Write response handshake
   * - ``s_axil_bresp``
     - 2
     - out
     - OKAY (0) or SLVERR (2)
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - 1, 1
     - in, out
     - Read address handshake
   * - ``s_axil_araddr``
     - 12
     - in
     - Byte offset, bits 1:0 ignored
   * - ``s_axil_arprot``
     - 3
     - in
     - Ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - 1, 1
     - out, in
     - Read data handshake
   * - ``s_axil_rdata``
     - 32
     - out
     - Read data
   * - ``s_axil_rresp``
     - 2
     - out
     - OKAY (0) or SLVERR (2)

Cross-cluster link
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Width
     - Dir
     - Content
   * - ``m_xlink_valid``, ``m_xlink_ready``
     - 1, 1
     - out, in
     - Outbound flit handshake
   * - ``m_xlink_data``
     - 64
     - out
     - Outbound flit
   * - ``s_xlink_valid``, ``s_xlink_ready``
     - 1, 1
     - in, out
     - Inbound flit handshake
   * - ``s_xlink_data``
     - 64
     - in
     - Inbound flit
   * - ``m_xlink_ack_valid``
     - 1
     - out
     - One-cycle pulse, this block has applied a remote command
   * - ``m_xlink_ack_tag``
     - 2
     - out
     - Tag of that command
   * - ``s_xlink_ack_valid``
     - 1
     - in
     - One-cycle pulse, the remote cluster has applied one of our commands
   * - ``s_xlink_ack_tag``
     - 2
     - in
     - Tag of that command

Interrupt
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Width
     - Dir
     - Content
   * - ``irq``
     - 1
     - out
     - Level, the OR of ``IRQ_STATUS & IRQ_ENABLE``

Core requests
-------------

A request is transferred in the cycle in which ``s_core_req_valid`` and
``s_core_req_ready`` are both high (the handshake, or accept). Once a core
raises valid it keeps valid and every request field stable until the
handshake.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Op
     - Fields used
     - Result
   * - LOOKUP
     - ``id``, ``addr`` (virtual address), ``virt``
     - One response with the same ID
   * - FENCE
     - ``id``, ``kind``, ``rs1_en``, ``addr``, ``rs2_en``, ``rs2``
     - One FENCE response with the same ID, after the invalidation is
       complete
   * - CTXW
     - ``kind``, ``addr`` (new register value)
     - No response
   * - 3
     - None
     - Accepted and dropped, no response

Each core keeps at most eight lookups and fences outstanding, one per ID. An
ID is outstanding from the handshake until its response. Reusing an
outstanding ID is a protocol error, which an assertion in the testbench
flags. Lookups and fences share the ID space.

The block holds ``s_core_req_ready`` low in these cases only:

- during reset
- for every request while the core has a fence outstanding
- for a fence until the invalidation engine starts it, so the fence handshake
  is the start of the invalidation
- for a lookup that needs a slice while the target slice gives its slot to a
  maintenance operation, the scrubber or another core, or while the context
  of the lookup has no local tag (after reset, a context write or a
  retirement of that tag the tag is resolved again, and while no tag is free
  this waits for a scrubber sweep)
- for a lookup in a cycle in which a walk or fence response is waiting and
  the core had lookups accepted in both of the two cycles before (a walk
  response that an invalidation withdraws in that cycle counts as waiting)

Walk and fence responses use only cycles that no lookup owns. A lookup
accepted in cycle N owns cycle N + 3, whether it hits or misses, so a walk
or fence response is never sent in the cycle after a miss's slot would have
carried a hit.

A context write is accepted whenever the core has no fence outstanding.

Local tag waits
~~~~~~~~~~~~~~~

When no local tag is FREE, a core whose lookup finds no tag for its context
retires an unused tag and claims one of the tags that the scrubber frees.
Claims are answered in the order they began. With eight cores, at most seven
claims are ahead of a new one, and each of them retired its tag before the
new claim did, so all those tags are in the first sweep that starts after
the new claim. The lookup therefore waits for the rest of the running sweep,
one more sweep, and the cycles it takes to retire a tag and hand out the
freed ones.

Under full load the wait is at most 600 cycles, from the first cycle in which
the lookup is presented and its context has no tag to its handshake. Full
load means that all eight cores issue lookups and switch among more contexts
than there are tags, so every sweep is urgent and takes the 258 cycles given
for an urgent sweep. The figure is two such sweeps plus 84 cycles. Each fill
or probe slot that lengthens one of the two sweeps adds a cycle, as it does
to the sweep. A tag retired while a miss still holds it comes back only when
that miss is answered, so the bound assumes that the retired tags have no
other holder when their sweep ends. The block retires such a tag only when
every unused tag has a holder. A command that retires a tag in the cycle it
is handed out makes that core claim again, which can add a sweep.

Context writes
~~~~~~~~~~~~~~

``kind`` selects satp (0), vsatp (1) or hgatp (2). The block keeps one shadow
of each register per core. The field positions are those of the ISA: MODE in
bits 63:60, ASID in bits 59:44 (satp and vsatp), VMID in bits 57:44 (hgatp)
and the root PPN in bits 43:0.

The supported modes are Bare (0) and Sv48 (9) for satp and vsatp, and Bare
(0) and Sv48x4 (9) for hgatp. A write with another mode, or with ``kind``
3, is ignored, so the shadow keeps its value, and it sets the core's bit in
``CTXW_STATUS`` and ``IRQ_STATUS[4]``. A supported write takes effect for
every lookup accepted after its handshake. Lookups accepted before it are
translated in the old context, even if they are answered later. A VMID that
is reused with another hgatp root needs a G-stage command first (see
Ordering).

The shadows reset to zero, which is Bare mode for every register. The
Sv48x4 root table is 16 KiB aligned, so the block treats hgatp PPN bits 1:0
as zero when it forms a root PTE address, as the ISA allows for this WARL
field. The shadow keeps the value as written.

Core responses
--------------

Each core gets at most one response per cycle.

A lookup accepted in cycle *t* with a hit, or answered locally by the port,
gets its response in cycle *t* + 3 with ``hit`` = 1. This holds under any
walk, shootdown, register or link load, and it is the hit-latency target of
the block. A lookup that misses gets exactly one response later with
``hit`` = 0. Its latency is not fixed. Walk answers and fence responses take
cycles that no three-cycle answer owns.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Kind
     - Meaningful fields
   * - XLATE
     - ``id``, ``hit``, ``ppn``, ``size``, ``vsperm``, ``gperm``, ``gppn``.
       ``fault`` is NONE.
   * - FAULT
     - ``id``, ``hit``, ``fault``. For GUEST also ``gpa`` and ``implicit``,
       and for a GUEST fault with ``implicit`` = 0 also ``vsperm``. The
       other translation fields carry no meaning.
   * - FENCE
     - ``id``. Every other field is zero.

``ppn`` and ``gppn`` name the 4 KiB page that holds the lookup address, with
the page offset bits of a larger page already merged. For example, a V=0
lookup of VA 0x4035_6789 that hits a 2 MiB leaf with PPN 0x8_0200 returns
``ppn`` = 0x8_0356 and ``size`` = 2. For V=0 lookups ``gperm`` and ``gppn``
are zero.

Translation
-----------

Modes and local answers
~~~~~~~~~~~~~~~~~~~~~~~

The core port checks every lookup against the current shadows. The
cases in the table marked "local" are answered by the port in cycle *t* + 3
with ``hit`` = 1 and never reach a slice. The others are looked up in the
TLB and walked on a miss. In the table, "sign" means VA[63:47] are all equal.

.. list-table::
   :header-rows: 1
   :widths: 6 14 14 66

   * - V
     - satp or vsatp
     - hgatp
     - Result
   * - 0
     - Bare
     - (unused)
     - Local. VA[63:56] not zero gives ACCESS. Otherwise identity:
       ``ppn`` = VA[55:12], ``size`` 4 KiB, ``vsperm`` 0x6F (R W X U A D
       set, G clear), ``gperm`` and ``gppn`` zero.
   * - 0
     - Sv48
     - (unused)
     - Not sign gives a local PAGE fault. Otherwise single-stage Sv48.
   * - 1
     - any
     - any
     - With ``GSTAGE_EN`` = 0, local ACCESS fault. Otherwise one of the
       rows below.
   * - 1
     - Bare
     - Bare
     - Local. VA[63:56] not zero gives ACCESS. Otherwise identity as for V=0,
       with ``gperm`` 0x3F and ``gppn`` = VA[49:12].
   * - 1
     - Bare
     - Sv48x4
     - VA[63:50] not zero gives a local GUEST fault with ``gpa`` =
       {VA[55:12], 12'h000} and ``implicit`` = 0. Otherwise a G-stage walk
       of GPA = VA[49:0], with ``vsperm`` 0x6F.
   * - 1
     - Sv48
     - Bare
     - Not sign gives a local PAGE fault. Otherwise a VS-stage walk in which
       every GPA is used as a host physical address, with ``gperm`` 0x3F.
   * - 1
     - Sv48
     - Sv48x4
     - Not sign gives a local PAGE fault. Otherwise a two-stage walk.

Walks
~~~~~

Sv48 and the VS stage use four levels. The VPN fields of a virtual address
are VPN[3] = VA[47:39], VPN[2] = VA[38:30], VPN[1] = VA[29:21] and VPN[0] =
VA[20:12]. Sv48x4 uses the same fields of a 50-bit GPA, except that its root
index is GPA[49:39] (11 bits), so the root table is 16 KiB. A PTE is read at
address (table PPN x 4096) + (index x 8). The root table PPN comes from the
root PPN field of satp, vsatp or hgatp (with bits 1:0 taken as zero for
hgatp).

In a two-stage walk the root PPN of vsatp and the PPN of every VS-stage
non-leaf PTE are guest physical. The block translates the address of every
VS-stage PTE through the G stage before it reads it (an implicit access),
and translates the final GPA as well. A cold two-stage walk therefore makes
at most 4 x (4 + 1) + 4 = 24 reads.

Leaves can sit at every level:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Level
     - Page
     - Alignment rule
   * - 3
     - 512 GiB
     - PTE PPN[26:0] zero
   * - 2
     - 1 GiB
     - PTE PPN[17:0] zero
   * - 1
     - 2 MiB
     - PTE PPN[8:0] zero
   * - 0
     - 4 KiB
     - None
   * - 0 with N = 1
     - 64 KiB NAPOT
     - PTE PPN[3:0] = 1000b. The page is the 64 KiB block {PPN[43:4],
       VPN[0][3:0]}.

The same levels, sizes and NAPOT encoding apply to G-stage PTEs.

PTE checks and faults
~~~~~~~~~~~~~~~~~~~~~

Every PTE read is checked. A failed check ends the walk. In the VS stage or
in a single-stage walk it gives a PAGE fault. In the G stage it gives a GUEST
fault.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Check
     - Applies to
   * - V = 0
     - Every PTE
   * - W = 1 with R = 0
     - Every PTE
   * - Reserved bits 60:54 not zero
     - Every PTE
   * - PBMT (bits 62:61) not zero (Svpbmt is not implemented)
     - Every PTE
   * - Non-leaf (R = W = X = 0) with A, D, U or N set
     - Every non-leaf PTE
   * - Non-leaf PTE at level 0
     - Every non-leaf PTE
   * - N = 1 on a leaf above level 0, or with PPN[3:0] other than 1000b
     - Every leaf
   * - Misaligned superpage (table above)
     - Every leaf
   * - U = 0 on a G-stage leaf
     - Every G-stage leaf
   * - R = 0 or A = 0 on the G-stage leaf that maps a VS-stage PTE address
     - G-stage leaves of implicit accesses
   * - GPA bits 55:50 not zero, where the GPA comes from vsatp or a VS-stage
       PTE and hgatp is Sv48x4
     - VS-stage PTE addresses and the final GPA

The last check gives a GUEST fault. With hgatp Bare no GPA check is made.

A read answered with any RRESP other than OKAY ends the walk with an ACCESS
fault, at any stage.

A GUEST fault reports ``gpa`` and ``implicit``:

- A fault while translating the address of a VS-stage PTE, or the address of
  the root table, has ``implicit`` = 1 and ``gpa`` = that PTE's guest
  physical byte address.
- A fault while translating the final GPA has ``implicit`` = 0 and ``gpa`` =
  the guest page address, {guest PPN, 12'h000}, with all 44 bits of the guest
  PPN. A walk answers every miss merged onto it, so it does not know each
  request's page offset. The L1 forms htval from ``gpa`` and its own
  VA[11:0].
- A fault while translating the final GPA also returns ``vsperm`` of the
  VS-stage leaf (0x6F for a Bare VS stage). The privileged specification
  checks the VS-stage leaf (R, U, SUM, MXR and A) before the G-stage
  translation of the final GPA, and these checks belong to the L1, so the L1
  must apply them first and report a page fault instead of the guest-page
  fault when one of them fails.
- ``gpa`` is 56 bits wide, which holds every GPA that vsatp or a VS-stage PTE
  can name, so a fault caused by GPA bits 55:50 reports the exact address.
  For example, a VS leaf with PPN 0x400_0000_0000 faults with ``gpa`` =
  0x40_0000_0000_0000. With vsatp Bare the GPA is the lookup address and can
  be wider than 56 bits, so the L1 takes VA[63:56] and VA[11:0] from its own
  VA.

Faults are never cached. A miss to the same page and context that attaches
to a walk while the walk still answers shares the walk and its fault, and
each miss that attaches keeps the walk answering, so no fixed number of
cycles after a fault response ends the sharing. A lookup accepted after the
acknowledge of a command that covers the page walks again.

Translation results
~~~~~~~~~~~~~~~~~~~

``vsperm`` carries bits 7:1 of the VS-stage (or single-stage) leaf, and
0x6F for a Bare VS stage. A Bare stage reports U set, so the L1 skips its U
and SUM checks for that stage. ``gperm`` carries {D, A, U, X, W, R} of the G-stage
leaf of the final GPA, and 0x3F for a Bare G stage.

The cached page, and so ``size``, is the smaller of the VS-stage leaf and the
G-stage leaf that contain the address. When it is smaller than the VS-stage
leaf, the guest superpage is split over several TLB entries.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - VS leaf
     - G leaf
     - Cached size
     - Split
   * - 2 MiB
     - 4 KiB
     - 4 KiB
     - Yes
   * - 64 KiB
     - 4 KiB
     - 4 KiB
     - Yes
   * - 2 MiB
     - 64 KiB
     - 64 KiB
     - Yes
   * - 4 KiB
     - 2 MiB
     - 4 KiB
     - No
   * - 1 GiB
     - 1 GiB
     - 1 GiB
     - No

The L1 keeps the checks that depend on the access: the R, W and X
permissions of both stages for loads, stores and fetches, U against the
privilege mode with SUM, MXR of either stage, and the A and D bits of the
final VS-stage and G-stage leaves (a leaf with A = 0, or D = 0 on a store,
faults in the L1 as in Svade). That is why the response returns both
permission sets and the guest PPN. The G bit has no effect on matching in
this block. A global mapping is cached once per address space.

Walk bounds
~~~~~~~~~~~

Let *L* be the longest time the memory takes from the cycle the block raises
``m_axi_arvalid`` for a read to the R handshake of that read. Every walk
finishes (with a translation or a fault) or is restarted by an invalidation
within 24 x (*L* + 32) cycles of its start. A walk that has been restarted
four times is not restarted again (see Fence livelock rule), so every miss
is answered.

With both walk caches warm, a miss is answered within one memory round trip
plus 16 cycles of its accept. With the 150-cycle memory model of the
testbench (AR handshake to R valid) and no other traffic, the response is
valid no later than cycle *t* + 166. Warm means the VS-stage walk cache holds
the table that contains the leaf PTE of the address and the G-stage walk
cache holds the G-stage leaf of the final GPA, so the walk needs one read.

Invalidation
------------

Commands
~~~~~~~~

Local fences, global commands and remote commands are all turned into one
command record and executed by one invalidation engine, one command at a
time.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Width
     - Meaning
   * - ``stage``
     - 2
     - HOST (0) covers V=0 translations. VS (1) covers V=1 translations by
       guest VA and ASID. G (2) covers V=1 translations through their
       guest-physical mapping. ALL (3) covers everything.
   * - ``addr_en``
     - 1
     - HOST, VS and G only, the pages ``vpn`` to ``vpn`` + ``pages``
   * - ``asid_en``, ``asid``
     - 1, 16
     - HOST and VS only, one ASID
   * - ``vmid_en``, ``vmid``
     - 1, 14
     - VS and G only, one VMID. VS without ``vmid_en`` covers every VMID.
   * - ``vpn``
     - 38
     - VA[49:12] for HOST and VS, GPA[49:12] for G
   * - ``pages``
     - 16
     - Page count minus one

Fields that do not apply to a stage are ignored. Local fences map as follows
(``hgatp`` is the shadow of the fencing core at the fence handshake):

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Fence (``kind``)
     - Command
   * - SFENCE.VMA (0)
     - HOST, ``addr_en`` = rs1_en, ``vpn`` = rs1[49:12], ``asid_en`` =
       rs2_en, ``asid`` = rs2
   * - HFENCE.VVMA (1)
     - VS, ``vmid_en`` = 1, ``vmid`` = hgatp VMID, ``addr_en`` = rs1_en,
       ``vpn`` = rs1[49:12], ``asid_en`` = rs2_en, ``asid`` = rs2
   * - HFENCE.GVMA (2)
     - G, ``addr_en`` = rs1_en, ``vpn`` = rs1[47:10] (rs1 holds the GPA
       shifted right by 2, as in the ISA), ``vmid_en`` = rs2_en, ``vmid`` =
       rs2[13:0]
   * - 3
     - ALL (reserved kind, treated as a flush of everything)

Fences have ``pages`` = 0. Global commands come from the staging registers
(see Registers), with any stage and page count. Remote commands arrive on the
link with the same fields.

Scope and action
~~~~~~~~~~~~~~~~

A command covers a translation when it matches the translation's context:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Covered translations
   * - HOST
     - V=0, with the ASID if ``asid_en``, and in the page range if
       ``addr_en``
   * - VS
     - V=1, with the VMID if ``vmid_en``, the ASID if ``asid_en``, and the
       guest VA in the page range if ``addr_en``
   * - G
     - V=1, with the VMID if ``vmid_en``, and whose guest-physical mapping
       (of the final GPA or of any VS-stage PTE) lies in the page range if
       ``addr_en``
   * - ALL
     - Every translation, and both walk caches

For HOST and VS, a leaf that maps a page of the range is covered for every
page it maps.

Inside the block, a command either retires the local tags of the contexts it
covers, which hides all their entries at once, or probes the page range. It
retires when any of these holds:

- the stage is ALL
- ``addr_en`` is 0
- the stage is G (entries cannot be found by GPA)
- ``pages`` is more than 7
- the stage is VS and a covered context has a split guest superpage,
  including one reported by a walk that completes in the cycle of the
  command's handshake

Otherwise (HOST or VS, by address, at most 8 pages, no split) it probes every
page in all eight slices. Both actions also clear the walk-cache entries the
command needs cleared and restart every walk under a covered context. This
choice is not visible at the ports except through timing and the number of
walks that follow. Over-invalidation is always allowed. A translation that is
not covered may be removed too, and the reference model must accept the walk
that follows.

L1 invalidation broadcast
~~~~~~~~~~~~~~~~~~~~~~~~~

Every global and remote command is broadcast to the eight L1 TLBs with
``m_l1_inv_valid`` in the cycle the command completes in this block, which is
no later than its acknowledge. The broadcast carries the command fields, with
one change. A VS-stage command with ``addr_en`` is sent with ``addr_en``,
``vpn`` and ``pages`` zero, so every L1 drops the whole ASID and VMID context,
because the L1 entries of a split guest superpage cannot be found by guest
VA. An L1 applies the broadcast with the scope table above. A G-stage broadcast drops every V=1
entry of the VMID, or every V=1 entry if ``vmid_en`` is 0, whatever
``addr_en`` says. A response can arrive in the same cycle as a broadcast that
covers it (a hit accepted just before a retirement). The L1 installs that
response first and then applies the broadcast.

A local fence is not broadcast. The fencing core's L1 applies its own fence
when it receives the FENCE response, so that entries installed from earlier
responses are dropped too. For an HFENCE.VVMA with rs1 not x0, the L1 must
drop the whole ASID and VMID context of the fence (or the whole VMID if rs2
is x0), for the same reason as the widened broadcast.

Acknowledge bounds
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Source
     - Accept
     - Acknowledge
   * - Local fence
     - Fence handshake on ``s_core_req``
     - FENCE response valid on ``m_core_rsp``
   * - Remote command
     - Start by the engine from the link's inbound register, the cycle
       before ``s_xlink_ready`` returns high after its address flit. A
       command lost to a reset of this block has no start and no accept
     - ``m_xlink_ack_valid`` pulse with its tag
   * - Global command
     - Dequeue from the command queue by the engine (counted by
       ``DEQ_COUNT``)
     - ``m_l1_inv_valid`` for that command

A command of stage ALL is acknowledged within 200 cycles of its accept. Every
other command (by VA, VA range, ASID, VMID, GPA or stage) is acknowledged
within 40 cycles of its accept. Both bounds hold with all eight cores issuing
lookups, sixteen walks in flight and every source busy.

The accept is always the start of the command in the engine. A fence waits
with ready low, a remote command waits in the link's inbound register, and a
global command waits in the queue. The engine takes inbound remote
commands first and the local fences and the global queue round-robin among
themselves. A global command is dequeued only when the link can take it (in
RUN, with fewer than four outbound commands outstanding), and its flits are
sent when it starts. The testbench reads the dequeue cycle from the queue
handshake inside the block (``u_cmd_regs``, ``gq_valid`` and ``gq_ready``).

A global command is complete, and counted in ``DONE_COUNT``, when its local
work is done and, with the link, the remote cluster has acknowledged it.
That remote leg is not part of the bound.

Fence livelock rule
~~~~~~~~~~~~~~~~~~~

A stream of commands can restart the same walk again and again. A walk that
has been restarted four times (the restart limit) is protected. The engine
does not start a command that covers the context of a protected walk until
that walk has answered its misses. The acknowledge bounds count from the
start, so they still hold, but the accept of such a command waits.

Scrubber sweeps
~~~~~~~~~~~~~~~

A retired local tag becomes FREE again only after a scrubber sweep that
started after its retirement has finished, so the time a lookup waits for a
tag (with ``s_core_req_ready`` low) follows from the sweep time below. A
sweep starts in cycle *s*, in which the scrubber is idle and the tag map
reports a retired tag that no finished sweep has covered. It reads each of
the 128 sets of every slice once, one set in each slot that the slice gives
to the scrubber, and it ends with ``sweep_done`` in cycle *s* + *T*. A tag
retired after cycle *s* waits for the next sweep, which can start in cycle
*s* + *T* + 1.

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Traffic during the sweep
     - *T* (cycles)
   * - None (idle sweep)
     - 130
   * - A port waits for a tag for the whole sweep (urgent sweep), and every
       slice has a lookup to take in every cycle, with no fills or probes
     - 258

An ordinary sweep takes only the slots that no lookup, fill or probe wants,
so under lookup load its time has no bound. An urgent sweep takes at least
every other slot of each slice from the lookups, whatever their load. Fill
and probe slots go ahead of it, and each one can delay it by a cycle, so an
urgent sweep ends within 258 cycles plus the number of fill and probe slots
of the busiest slice during the sweep. The testbench takes *s* and *s* + *T*
from the scrubber (``u_scrubber``, ``sweep_need`` and ``sweep_done``).

PTE fetch port
--------------

Each walk context has at most one read outstanding and uses its own index
(0 to 15) as ARID, so at most sixteen reads are outstanding, each with a
different ID. The memory may return them in any order. Every read is a single
8-byte beat (ARLEN 0, ARSIZE 3, ARBURST INCR) at an 8-byte aligned address,
and the PTE is taken from the byte lane that ``araddr[3]`` selects. The block
may hold ``m_axi_rready`` low.

A read whose walk was restarted in the meantime is still accepted and its data
is dropped. A read answered with an error (SLVERR, DECERR, or EXOKAY, which
is not expected on a normal read) ends the walk with an ACCESS fault, unless
the walk was restarted, and always updates ``AXI_ERR_ADDR_LO``,
``AXI_ERR_ADDR_HI`` and ``AXI_ERR_RESP`` and sets ``IRQ_STATUS[2]``.

Registers
---------

The register space is 4 KiB of 32-bit registers on the AXI4-Lite slave. The
block handles one write and one read at a time. A write takes effect once
both its address and data have arrived, in either order, and before its B
response. A read returns a value sampled after its address handshake. A read
and a write that are in flight together are not ordered against each other.

A write gets SLVERR and has no effect when its offset is not mapped or names a
read-only register. A push to a full queue gets SLVERR and is dropped (see
``CMD_PUSH``). A read of an offset that is not mapped gets SLVERR and returns
zero. Every other access gets OKAY. Fields not listed read as zero and ignore
writes.

.. list-table::
   :header-rows: 1
   :widths: 9 19 8 13 51

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4142_5401
     - Block identifier
   * - 0x004
     - ``CAP``
     - RO
     - 0x2010_0703
     - [0] ``GSTAGE_EN``, [1] ``XLINK_EN``, [11:8] cores minus one (7),
       [20:16] walk contexts (16), [31:24] local tags (32)
   * - 0x010
     - ``CMD_OP``
     - RW
     - 0
     - [1:0] stage, [2] addr_en, [3] asid_en, [4] vmid_en
   * - 0x014
     - ``CMD_ASID``
     - RW
     - 0
     - [15:0] ASID
   * - 0x018
     - ``CMD_VMID``
     - RW
     - 0
     - [13:0] VMID
   * - 0x01C
     - ``CMD_ADDR_LO``
     - RW
     - 0
     - [31:12] address bits 31:12
   * - 0x020
     - ``CMD_ADDR_HI``
     - RW
     - 0
     - [17:0] address bits 49:32
   * - 0x024
     - ``CMD_PAGES``
     - RW
     - 0
     - [15:0] page count minus one
   * - 0x028
     - ``CMD_PUSH``
     - WO
     - (none)
     - Any write pushes the staged command. Reads return zero.
   * - 0x030
     - ``QUEUE_STATUS``
     - RO
     - 0
     - [3:0] commands in the queue (0 to 8)
   * - 0x034
     - ``PUSH_COUNT``
     - RO
     - 0
     - Commands pushed since reset. A push dropped on a full queue is not
       counted.
   * - 0x038
     - ``DEQ_COUNT``
     - RO
     - 0
     - Commands dequeued (accepted by the engine) since reset
   * - 0x03C
     - ``DONE_COUNT``
     - RO
     - 0
     - Commands complete since reset, in push order
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] command complete, [1] fault response, [2] AXI read error, [3]
       queue overflow, [4] unsupported context write
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x048
     - ``LINK_STATUS``
     - RO
     - 0
     - [0] synced, [3:1] outbound commands not yet acknowledged (0 to 4)
   * - 0x04C
     - ``TAG_STATUS``
     - RO
     - 0x0000_0020
     - [5:0] free local tags (0 to 32), [21:16] busy walk contexts (0 to 16)
   * - 0x050
     - ``AXI_ERR_ADDR_LO``
     - RO
     - 0
     - Address bits 31:0 of the last read answered with an error
   * - 0x054
     - ``AXI_ERR_ADDR_HI``
     - RO
     - 0
     - [23:0] address bits 55:32 of that read
   * - 0x058
     - ``AXI_ERR_RESP``
     - RO
     - 0
     - [1:0] its RRESP, [31] an error has been recorded
   * - 0x05C
     - ``CTXW_STATUS``
     - W1C
     - 0
     - [7:0] one bit per core, set by an unsupported context write
   * - 0x100 + 0x40 *c*
     - per core *c*
     - 
     - 
     - Block of twelve registers for core *c* (0 to 7), below

.. list-table::
   :header-rows: 1
   :widths: 9 19 8 13 51

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00, +0x04
     - ``SATP_LO``, ``SATP_HI``
     - RO
     - 0
     - satp shadow bits 31:0 and 63:32
   * - +0x08, +0x0C
     - ``VSATP_LO``, ``VSATP_HI``
     - RO
     - 0
     - vsatp shadow
   * - +0x10, +0x14
     - ``HGATP_LO``, ``HGATP_HI``
     - RO
     - 0
     - hgatp shadow
   * - +0x18
     - ``FAULT_INFO``
     - RO
     - 0
     - [1:0] fault kind, [4] implicit, [8] valid
   * - +0x1C
     - ``FAULT_COUNT``
     - RW
     - 0
     - Fault responses since the last clear, saturating at 0xFFFF_FFFF. Any
       write clears the count and ``FAULT_INFO[8]``.
   * - +0x20
     - ``FAULT_VA_LO``
     - RO
     - 0
     - [31:12] VA bits 31:12 of the faulting lookup
   * - +0x24
     - ``FAULT_VA_HI``
     - RO
     - 0
     - [17:0] VA bits 49:32
   * - +0x28
     - ``FAULT_GPA_LO``
     - RO
     - 0
     - ``gpa`` bits 31:0 of the fault response
   * - +0x2C
     - ``FAULT_GPA_HI``
     - RO
     - 0
     - [23:0] ``gpa`` bits 55:32

The ``CAP`` reset value is that of the default build. With a parameter at 0,
its bit reads 0 (0x2010_0700 with both at 0). A read of ``TAG_STATUS``
handshaken in the first cycle after reset returns 0x0000_0020. The counters
are 32 bits wide and wrap.

Global commands
~~~~~~~~~~~~~~~

Software writes the staging registers and then writes ``CMD_PUSH``, which
copies the staged command into an 8-entry queue. A push does not change the
staging registers, so the same command can be pushed again. The address in
``CMD_ADDR_LO`` and ``CMD_ADDR_HI`` is a byte address, a guest VA for HOST and
VS and a GPA for G (not shifted as in HFENCE.GVMA). A push to a full queue is
dropped, gets SLVERR and sets ``IRQ_STATUS[3]``.

For example, to remove guest VA 0x12_3456_7000 of ASID 5 in VMID 3 from every
cluster, software writes ``CMD_OP`` = 0x1D (stage VS, addr_en, asid_en,
vmid_en), ``CMD_ASID`` = 5, ``CMD_VMID`` = 3, ``CMD_ADDR_LO`` = 0x4567_0000,
``CMD_ADDR_HI`` = 0x12, ``CMD_PAGES`` = 0, then writes ``CMD_PUSH``. When
``DONE_COUNT`` has passed the command's position in push order, the command
is complete here and in the remote cluster.

``DONE_COUNT`` advances once per command, in push order, when the command has
completed locally and, with ``XLINK_EN`` = 1, its remote acknowledge has
arrived. Each step sets ``IRQ_STATUS[0]``.

Status, faults and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every FAULT response on core *c*, local or from a walk, overwrites that
core's ``FAULT_INFO``, ``FAULT_VA`` and ``FAULT_GPA``, sets ``FAULT_INFO[8]``,
increments ``FAULT_COUNT`` and sets ``IRQ_STATUS[1]``. ``FAULT_VA`` holds
VA[49:12] of the lookup. ``FAULT_GPA`` and ``FAULT_INFO[4]`` have meaning only
for a GUEST fault.

``AXI_ERR_*`` hold the most recent read error until the next one or a reset.

In the cycle a hardware event sets an ``IRQ_STATUS`` or ``CTXW_STATUS`` bit
that a write clears, the bit stays set. A fault response in the cycle a write
clears ``FAULT_COUNT`` is counted after the clear (the count reads 1 and the
record is valid). Seen from the bus, the write takes effect in one cycle
between its last handshake and its B response, so software must treat a
fault in that window as counted either way.

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set, and
follows a change of either register in the next cycle.

Cross-cluster link
------------------

Flits
~~~~~

Both directions carry 64-bit flits with valid and ready. The type is in bits
63:61. Fields that a type does not use are sent as zero and ignored on
receipt.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Flit
     - Type
     - Fields
   * - ``CMD_HDR``
     - 1
     - [60:59] tag, [58:57] stage, [56] addr_en, [55] asid_en, [54] vmid_en,
       [53:38] asid, [37:24] vmid, [23:8] pages
   * - ``CMD_ADDR``
     - 2
     - [37:0] vpn
   * - ``SYNC``
     - 3
     - None
   * - ``SYNC_ACK``
     - 4
     - None

Types 0, 5, 6 and 7 are reserved. A command is a ``CMD_HDR`` flit followed
by its ``CMD_ADDR`` flit, with no other flit between them in that direction.

Commands and acknowledges
~~~~~~~~~~~~~~~~~~~~~~~~~

Each side tags its commands 0, 1, 2, 3, 0 and so on, starting at 0 after its
own reset, and has at most four commands outstanding (sent and not yet
acknowledged). The receiver applies each command through its invalidation
engine and answers with a one-cycle acknowledge pulse carrying the command's
tag. Acknowledges come back in the order the commands were sent, so the
sender matches each one to its oldest outstanding command.

This block takes the address flit of an inbound command into a
one-command inbound register, and the engine starts the command from that
register. The start is the accept of the remote command. While a command is
held, ``s_xlink_ready`` is low and no flit of any type is taken, so a
``SYNC`` never passes a held command. ``s_xlink_ready`` is high again in the
cycle after the start. ``s_xlink_ready`` is low only during reset and while
a command is held. For example, with the engine idle, an address flit
handshaken in cycle *t* starts its command in cycle *t* + 3, and the next
flit can be taken in cycle *t* + 4. The engine takes inbound commands ahead
of its other sources, so a held command waits only for the end of the
command in progress, or for the fence livelock rule.
Inbound commands never wait for outbound ones, so two commands crossing on
the link cannot deadlock.

The acknowledge wires must be no slower than the flit wires. An acknowledge
pulsed in a cycle reaches the peer no later than a flit that this side hands
over in the same or a later cycle. A receiver that sees an acknowledge and a
flit in the same cycle processes the acknowledge first.

Restart
~~~~~~~

The remote cluster is reset separately from this block, so the link restarts
itself. Each side is in one of three phases, DRAIN, WAIT or RUN, and reset
puts it in DRAIN.

1. DRAIN. For the drain time after its reset, a side sends nothing, and
   accepts and drops every flit and every acknowledge it receives. The drain
   time is 1,024 cycles. It is long enough for the peer to answer any
   ``SYNC`` and to acknowledge every command this side sent before its
   reset, so nothing from before the reset is left on the wires when it
   ends. This rests on the peer answering a ``SYNC``, and acknowledging
   every command it has fully received, within 1,024 cycles (this block
   needs about 300). The exception is a command held in this block's
   inbound register while the fence livelock rule holds its start back. Its
   acknowledge can come after the peer's drain, and the peer then drops it
   in WAIT, before this block's ``SYNC_ACK``, which waits for it. Acknowledge wires must be no slower than flit wires,
   and an acknowledge and a flit seen in one cycle are taken acknowledge
   first.
2. WAIT. The side sends ``SYNC`` and waits. It drops command flits and
   acknowledges. ``SYNC_ACK`` moves it to RUN. A ``SYNC`` from the peer is
   answered with ``SYNC_ACK``, and once the side's own ``SYNC`` is out it
   also moves the side to RUN, because a peer that sends ``SYNC`` has just
   left reset and owes nothing. A ``SYNC_ACK`` that still arrives for that
   ``SYNC`` later is consumed in RUN.
3. RUN. Commands are sent, accepted and acknowledged as in Commands and
   acknowledges. A side that receives ``SYNC`` drops a half-received
   command, finishes the remote commands it has accepted and pulses their
   acknowledges, finishes sending the
   command whose header is already out, and then sends ``SYNC_ACK``. After
   it, the side sends again every command that the peer has not
   acknowledged, oldest first and with its original tag, and then carries
   on with new commands.

A reset of either side affects a command in the inbound register as
follows:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Reset
     - Held command
   * - This block
     - Lost with the register, and never acknowledged. The peer sends it
       again after the restart, because it is still outstanding there.
   * - The peer
     - Applied and acknowledged as usual, within the remote bound. The
       peer is in reset, DRAIN or WAIT by then and drops the acknowledge. The
       peer's ``SYNC`` waits on the link until the held command has
       started, and ``SYNC_ACK`` waits for its acknowledge, so the
       acknowledge always reaches the peer before it runs again.

A flit that the peer was still offering when it was reset was never
taken, and the peer forgets it. A header taken without its address flit
is dropped when the peer's ``SYNC`` arrives.

``LINK_STATUS[0]`` (synced) reads 1 in RUN. The engine starts a global
command only in RUN, so a global command never waits for the peer inside the
engine.

An acknowledge that arrives in RUN while nothing is outstanding or with a tag
other than that of the oldest outstanding command, a header while a command
is half received, an address flit without a header, a ``SYNC_ACK`` in RUN
that answers no ``SYNC`` of this side, and a flit of a reserved type are
protocol errors. They are dropped and flagged by assertions. The
message-level Murphi model of this protocol, the drain time it assumes and
the cases it covers are described in the Aberlour-TLB formal models document.

Ordering
--------

This section gives the outcome, or states that the order is free, wherever two
requests can meet on one address or resource.

Lookups and invalidations
~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model must accept any answer that this rule allows. A
translation depends on a set of PTEs: the VS-stage (or single-stage) PTE of
every level, and in a two-stage walk the G-stage PTEs that translate each
VS-stage PTE address and the final GPA. A response is legal when, for every
PTE it depends on, the value used is one that the PTE held at some time after
the accept of the latest command that covers that PTE for this lookup and was
acknowledged before the lookup's accept (or after reset, if there is none).

A command covers a VS-stage or single-stage PTE for a lookup when it covers
the lookup's context and address (scope table above). It covers a G-stage
PTE for a lookup when it is of stage G or ALL, matches the VMID, and, with
``addr_en``, its page range contains the GPA that the PTE translates. A
G-stage command covers no VS-stage PTE.

Some consequences:

- A lookup accepted after a command's acknowledge never uses a PTE value that
  the command covers and that was replaced before the command's accept.
- A lookup accepted before the acknowledge may return the old or the new
  translation, even if its response comes later.
- Any response delivered in a cycle after the acknowledge, or after the L1
  broadcast of a global or remote command, also follows the rule for lookups
  accepted after it. The block guarantees this because hits
  accepted earlier have all responded by then and covered walks were
  restarted. The L1s rely on it, because an L1 installs what it receives.
- A PTE changed without a covering invalidation may be seen old or new.
- A fault is never cached, so a lookup after a fault may see a repaired PTE
  without any invalidation.

Lookup and context write on one core
  Lookups accepted before the context write's handshake use the old context,
  and lookups accepted after it use the new one. A VMID names one G-stage
  address space. Before a VMID is used with another hgatp root, a G-stage or
  ALL command that covers the VMID must complete. Until then lookups may use
  translations of the old root.

Two misses to one page
  Two outstanding misses with the same VPN (VA[49:12]) and the same context
  (V, VMID, ASID, both modes and both root PPNs), from one core or several,
  share one walk and get the same result, unless an invalidation restarts
  the walk between their answers. A miss that arrives while such a
  walk is in progress, or until its fill is written and every lookup accepted
  before the fill has been compared, attaches to it and causes no read.
  Misses that differ in any context field (for example two VMIDs on one guest
  VA) never share a walk.

Miss and fill
  A lookup accepted before a fill is written misses and attaches to the walk
  that makes the fill. A lookup accepted after it hits the new entry. Either
  way it gets the walk's translation, and no second walk starts. A fill
  under a tag that was retired in the meantime is dropped, and a fault
  result makes no fill, so a later lookup that does not attach to the walk
  walks again.

Fences from two cores
  The engine starts them one at a time and the order is free. Each is bounded
  from its own handshake. A fence that waits has not been accepted.

Global, remote and local commands
  Inbound remote commands start first. The order among the others is free.
  Invalidations commute, so the result does not depend on the order.

A link command crossing an outbound one
  Both are applied and both are acknowledged. Neither waits for the other.

Register accesses
  Writes take effect in handshake order. A read and a write in flight
  together are not ordered (see Registers for hardware updates in the same
  cycle as a clearing write). A push copies the staged fields at its write,
  and later staging writes do not change queued commands.

Responses of one core
  Three-cycle answers come in accept order. The order of walk answers and
  fence responses among themselves and against three-cycle answers is free
  across IDs.

Fence and other requests on one core
  While a core has a fence outstanding, its port accepts nothing else.
  Lookups accepted before the fence may be answered before or after the fence
  response, under the legality rule above.

Reset
-----

Reset clears every valid bit of the TLB, both walk caches, every local tag,
the miss table, every walk, the invalidation engine, the command queue (queued
commands are lost), the shadows, the fault records, every register to its
reset value, and the link state (a remote command in the inbound register is
lost, and the remote cluster sends it again, see Restart). During reset no port accepts a transfer.
Every ready output and every valid output is low, and ``irq`` is low. In the
first cycle after reset every port can accept: a lookup (answered locally,
because the shadows are Bare), a context write, an AXI4-Lite read or write,
and an inbound flit. A fence presented in that cycle is handshaken when the
engine starts it, two cycles later, as for any fence (the engine picks a
source in one cycle and registers its scope in the next).

The block has one clock domain, and its reset is that domain's reset. The
environment must follow these rules:

- The cores and their L1 TLBs are reset with the block, so no request or
  response crosses the reset.
- The AXI fabric and the memory behind ``m_axi`` are reset with the block, so
  no R beat of a read issued before the reset arrives after it.
- The link partner is not reset with the block. The link restarts with the
  ``SYNC`` exchange, and the partner sends again the commands this block had
  not acknowledged.
- A reset of the link partner alone is seen by this block as a ``SYNC`` on
  ``s_xlink``, handled as in Restart.
