Aberlour-TLB architecture
=========================

Aberlour-TLB sits between the L1 TLBs of eight RV64H cores and memory. A
lookup from a core goes through its core port to one of eight slices, picked
by VA[14:12], and is answered three cycles later when it hits. A miss is
parked in the miss table, merged with other misses to the same page and
context, and walked by one of sixteen walk contexts that share a single step
pipeline and two walk caches. Invalidations from the cores, from software
and from the remote cluster all go through one invalidation engine, which
retires local tags or probes the slices and restarts affected walks. The whole
block runs on one 400 MHz clock with one synchronous reset.

What the block shows at its ports and registers is specified in the
Aberlour-TLB interface specification. This document explains how the units
produce it, for a designer joining the team.

Units
-----

::

      s_core_req x8   m_core_rsp x8                      s_axil          irq
           |               ^                                |              ^
           v               |                                v              |
   +-------------------------------+    fence     +-----------------------------+
   |       abt_core_port x8        |------------->|        abt_cmd_regs         |
   | shadows, local answers, local |  fence done  | command queue, shadows and  |
   | tags, response slots          |<-------+     | fault records, status, irq  |
   +-------------------------------+        |     +-----------------------------+
      | lookup   ^ slice    ^ walk          |                 | global command
      v          | result   | answer        |                 v
   +----------+  |          |            +------------------------------------+
   | abt_xbar |  |          |            |           abt_shootdown            |<--> abt_xlink <--> link
   +----------+  |          |            | pick, scope, restart, probe, drain |---> m_l1_inv
      | x8       |          |            +------------------------------------+
      v          |          |               | probe    | retire      | restart
   +----------------------+ |               |          v             |
   |    abt_slice x8      |<----------------+    +--------------+    |
   | ways in SRAM,        |<---- scrub ----------| abt_ltag_map |    |
   | superpage array,     |                      | abt_scrubber |    |
   | maintenance queue    |                      +--------------+    |
   +----------------------+ |                                        |
      | miss      ^ fill    |                                        |
      v           |         |                                        |
   +----------------------+ |                                        |
   |    abt_miss_table    |-+                                        |
   | 64 misses, merge,    |<---------------------------------------- +
   | walk scheduling      |
   +----------------------+
      | walk start ^ walk done, fill
      v            |
   +----------------------+     +--------------------------------------+
   |      abt_walker      |<--->| abt_walk_cache_vs, abt_walk_cache_g  |
   | 16 contexts, step    |     +--------------------------------------+
   | pipeline, PTE checks |<--->  abt_pte_port  <--->  m_axi (AR, R)
   +----------------------+

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Job
   * - ``abt_core_port`` (x8)
     - Decodes requests, keeps the satp, vsatp and hgatp shadows, answers
       Bare and non-canonical lookups itself, holds the local tag of the V=0
       and V=1 contexts, turns fences into command records and owns the
       response register
   * - ``abt_xbar``
     - Grants each slice one operation per cycle
   * - ``abt_slice`` (x8), ``abt_slice_array``, ``abt_superpage``
     - 128 sets of 8 ways in SRAM, a 32-entry superpage array in flops, the
       three-cycle lookup pipeline and one in-order maintenance queue
   * - ``abt_miss_table``, ``abt_miss_age``
     - 64 miss entries indexed by {core, ID}, merge with walks, oldest-first
       context allocation, per-core cap of six walks, walk answers
   * - ``abt_walker``, ``abt_walker_step``, ``abt_pte_check``
     - Sixteen walk contexts, the shared step pipeline, PTE checks
   * - ``abt_walk_cache_vs``, ``abt_walk_cache_g``
     - 64-entry VS-stage non-leaf cache and 64-entry G-stage leaf cache
   * - ``abt_pte_port``
     - AXI4 read master, ID per walk context, lane select, error capture
   * - ``abt_shootdown``
     - The invalidation engine
   * - ``abt_ltag_map``, ``abt_ltag_lru``
     - 32 local tags and their life cycle
   * - ``abt_scrubber``
     - Background sweep of retired tags
   * - ``abt_xlink``
     - The cross-cluster link, its flits, acknowledges and restart
   * - ``abt_cmd_regs``
     - AXI4-Lite registers, global command queue, fault records, interrupt
   * - ``abt_sram_1rw``, ``abt_fifo``, ``abt_rr_arbiter``
     - RAM wrapper, FIFO and round-robin arbiter

Every width, field and encoding that crosses a unit boundary is defined once
in ``abt_defs.vh``.

Main internal interfaces
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 26 56

   * - Signals
     - Between
     - Contract
   * - ``lk_*``
     - core port, crossbar
     - Lookup in cycle 0, {VPN, local tag, ID}. ``lk_grant`` is the slice
       slot and is the request handshake. The slice registers the lookup
       payload in every cycle and the grant in a flop of its own, which
       qualifies it.
   * - ``res_*``
     - slice, core port and miss table
     - Result in cycle 2. ``res_hit`` and ``res_xlate`` come straight from
       the compare, unregistered. The core port registers the result, and
       the top level registers a miss (``res_hit`` = 0) for the miss table,
       which writes it at the end of cycle 3.
   * - ``fill_*``, ``fill_done``
     - walker, slice
     - One fill per finished walk to slice VPN[2:0], issued in the same cycle
       as the walk-done report. ``fill_done`` pulses when the fill is written
       or dropped.
   * - ``ws_*``, ``wd_*``
     - miss table, walker
     - Walk start {context, VPN, local tag} and walk done {context, result,
       fault}. A walk done is atomic with its fill.
   * - ``wr_*``
     - miss table, core port
     - Walk answers, valid/ack per core
   * - ``rv_*``, ``ret_mask``
     - core port, local tag map
     - Tag resolve and the mask of every tag retiring this cycle
   * - ``rs_valid``, ``rs_mask``, ``prot_mask``
     - engine, miss table and walker
     - Restart marks by local tag, and the tags of protected walks
   * - ``prb_*``
     - engine, slices
     - Probe {tag mask, base VPN, pages}, ``prb_done`` per slice
   * - ``scr_*``, ``sweep_*``
     - scrubber, slices and map
     - Scrub slots and sweep start and end
   * - ``fn_*``, ``gq_*``, ``lr_*``, ``ls_*``
     - sources, engine
     - Command sources, handshaken only when the engine starts the command

Lookup path
-----------

The slice is VPN[2:0] (VA[14:12]) and the set is VPN[9:3] (VA[21:15]). The
eight ways of a slice hold 4 KiB entries. A way entry is 128 bits: the tag
VPN[37:10] (28 bits), the 5-bit local tag, the 44-bit PPN, both permission
sets and the 38-bit guest PPN. It fits two 128x64 single-port macros, so a
slice has sixteen macros and the block 128. The valid bits (1,024 per slice)
and the tree-PLRU bits are flops, so a probe, a scrub or a flush clears
entries without writing SRAM. The tag keeps the full 38-bit VPN, because
under vsatp Bare a guest lookup is a 50-bit GPA, and dropping GPA bits 49:48
would let two guest pages share an entry.

The superpage array holds 64 KiB NAPOT, 2 MiB, 1 GiB and 512 GiB entries with
a size each. Every slice keeps its own copies, filled on demand by the walks
that miss in that slice.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - Core port raises ``lk_valid``, crossbar grants, request handshake. The
       slice registers the lookup, the scrub set and mask and its slot
       grants at its input.
   * - 1
     - The SRAM set of all sixteen macros is picked from the input
       registers or the queue head. Superpage compare, compare key and the
       valid bits of the set, registered.
   * - 2
     - SRAM data out, tag, local tag and valid compare on eight ways, merge
       with the superpage result, 8:1 select of the hit way. The result
       leaves the slice unregistered and loads the core port's response
       register. A miss is registered in front of the miss table.
   * - 3
     - ``m_core_rsp_valid``. A miss is written into the miss table.

The slice does nothing with a grant in cycle 0 but register it, because the
nets from the core ports through the crossbar to a slice run hundreds of
micrometres and need the rest of the cycle. Each grant loads one flop. The
queue head steps as if its request were granted, and a refusal, registered
on its own, sends it back to its issue step in the next cycle. The lookup and the scrub set and mask are registered in every
cycle, granted or not, and the SRAM set is picked after the registers, so
no grant fans out over the input registers. The register stage is fixed, so the latency stays
three cycles. There is no queue between the accept and
the SRAM address. The 8:1 select must finish in cycle 2, because a
single-port macro shows the next operation's set from cycle 3 on (two
lookups to one slice in back-to-back cycles read different sets). The valid
bits of the set are picked in cycle 1, after that cycle's clear or write,
and registered next to the macro outputs, while the PLRU bits are read in
cycle 2. The compare therefore sees every clear and write that lands up to
the end of cycle 1 without a bypass, and neither the 128-way valid select
nor the queue head, whose key is registered in cycle 1 as well, is on the
result path. A lookup is accepted only when it can run to the end
without a stall, so nothing after cycle 0 waits.

Maintenance steps follow the same rule: each runs in the cycle after its
slot. A 4 KiB fill gets a slot for its read, reads its set in the next
cycle, compares in the cycle after that and asks for its write slot in the
same cycle, then writes. A probe that owns a page gets a read slot, reads,
and clears in its compare cycle. A superpage fill writes the array in the
cycle after its slot. The slot rules below are unchanged, so a fill still
takes two slots and a probe one. The queue is served strictly in order, and
its head keeps the queue until its own last step, so an operation behind a
fill asks for its first slot only after the fill has written. Lookups and
the scrubber may use the slots between a fill's read and its write.

The crossbar gives each slice one operation per cycle, in this priority:
maintenance (the slot stays with the queue while it asks), an urgent scrub on
every other slot, lookups round-robin among the cores, and an ordinary scrub
in an idle slot. A core port raises ``lk_valid`` only when it can take the
lookup: it has a tag for the context, no fence outstanding, and a free
response slot three cycles later. Walk and fence answers wait for a cycle that
no lookup owns, whether that lookup hits or misses, and a waiting answer holds
off the port's next request for a cycle when both slots in flight are taken.
A walk answer counts as waiting
from the miss table's response register, even in the cycle a restart mark
withdraws it.

No set holds two valid entries with the same VPN and tag, and no superpage
array holds two overlapping entries under one tag. A fill reads the set (or
compares the superpage array) first and replaces a matching entry, and an
assertion checks that at most one way hits.

The core port answers Bare and non-canonical lookups itself in the same
three-cycle slot, without a slice or a tag. This is also why every lookup can
be accepted in the first cycle after reset.

Miss path
---------

A miss is parked in its {core, ID} entry of the 64-entry miss table, which can
never overflow because a core has at most eight IDs. Each cycle the scheduler
takes one new miss, round-robin by core, and compares it with the sixteen
walk contexts on the 38-bit VPN and the local tag. On a match the miss
attaches to that walk, including one that is already answering. Otherwise it
waits for a context.

A context is IDLE, WALKING or ANSWERING. A freed context goes to the oldest
waiting miss whose core owns fewer than six contexts, so a core waits for a
bounded number of walk completions and the cap never locks it out. Waiting
misses that match a newly allocated walk attach to it in the same cycle.
Misses from two VMIDs on one guest VA have different tags and never merge.

A finished walk stays matchable until its fill is written and every lookup
accepted before the fill write has been compared against it, so a lookup that
read the set just before the fill merges instead of walking again. A context
frees only in a cycle in which no miss attaches to it, and an attach in that
cycle keeps it answering. One context frees per cycle, picked round-robin
among the contexts ready to free, so a ready context frees within sixteen
cycles even while walks that fault at their first step finish in every cycle.
Until it frees, a context still counts toward its core's cap and holds its
local tag.

Warm walk budget, from the lookup's accept (cycle 0) to its response, with the
150-cycle memory model. The limit is 150 + 16 = 166.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycle
   * - Miss known in the slice
     - 2
   * - Miss registered in front of the miss table
     - 3
   * - Miss table write, merge compare, walk allocated
     - 4 to 5
   * - Step pipeline select, VS-cache hit
     - 6 to 7
   * - ``m_axi_arvalid`` (registered)
     - 8
   * - R valid, 150 cycles after the AR handshake
     - 158
   * - PTE check, G-cache hit for the final GPA
     - 159 to 160
   * - Result registered, response slot taken
     - 161
   * - ``m_core_rsp_valid``
     - 164

Walker
------

Each of the sixteen walk contexts captures its root pointers from the map
entry of its local tag when it starts, and has at most one memory reference
outstanding. Its index is its AXI ID. The contexts share one step pipeline
that takes one action per cycle:

1. Select: a returned PTE, a pending start or restart, or a new walk.
2. Step: check the PTE, look up the walk caches, and either queue the
   context's next PTE read or pass the result to the output register.
3. Output: the walk-done report to the miss table and the fill to the owning
   slice in the same cycle, once that slice can take the fill.

The step's next position and result reach the context one cycle later,
through a write-back register, and the output register takes a step's
result from that register too.

The VS-stage cache is looked up at walk start and gives the deepest cached
level. The G-stage cache is looked up once per step for the GPA that the step
needs translated, the table address of a VS-stage PTE or the final GPA. On a
G-cache miss the step walks the G stage for that GPA first, so the context
only ever waits on memory. A walk whose cached page is smaller than its
VS-stage leaf reports the split flag of its tag to the map with its result.

A restart mark for the walk's tag in the same cycle as a result suppresses the
result: no walk done, no fill, no split flag and no cache insertion, and the
walk starts again from its roots. A read that is outstanding at the mark is
dropped when it returns. Insertions into the walk caches and fills are made
only under tags that are ACTIVE and not retiring in that cycle.

Walk caches
~~~~~~~~~~~

Both caches are 64-entry CAMs in flops, looked up and answered in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Cache
     - Key
     - Data and clearing
   * - VS stage
     - {local tag, level, VA prefix above the level}
     - Host PPN of the next-level table, already translated through the G
       stage. Also used by single-stage walks. Cleared by tag mask (retired
       tags, and covered tags of a VA command) and by a flush.
   * - G stage
     - {VMID, GPA page} with the leaf size
     - Host PPN and {D, A, U, X, W, R} of a completed G-stage leaf, for PTE
       addresses and final GPAs alike. Cleared by VMID, by one GPA page, all
       at once, or by a flush.

Retirement alone hides nothing in the G-stage cache, because it is keyed by
VMID, so a G-stage command clears it explicitly. A G-stage command by one GPA
page clears the entries that contain that page, and a G-stage range of more
than one page clears the whole VMID.

Local tags
----------

A local tag names one translation context, the key {V, VMID, ASID, satp or
vsatp mode and PPN, hgatp mode and PPN}. Keeping the root pointers in the key
means two cores can never share a tag while they walk different tables. The
map has 32 entries, each FREE, ACTIVE or RETIRED.

::

              allocate (resolve,                retire (command,
              no ACTIVE match)                  or eviction)
     FREE  ---------------------->  ACTIVE  ---------------------->  RETIRED
      ^                                                                 |
      |        a sweep started after the retirement has finished        |
      +------------ (or a flush-all drained), and no holder left -------+

A core port holds the tag of its current V=0 and V=1 contexts. A context write
clears the affected one, and the next lookup in that mode waits while the
port resolves it: an ACTIVE key match returns that tag, otherwise a FREE tag
is allocated, otherwise the least recently resolved ACTIVE tag that no core
holds is retired and the port waits for the scrubber. Among those, a tag that
no lookup, miss or fill holds either is taken first, because a tag held by a
miss stays RETIRED until the walk answers. One port is served per cycle,
round-robin. A port loads the answer only if the tag is still ACTIVE and is
not retiring in that cycle. Otherwise it resolves again.

A port that retired a tag this way holds a claim until it is answered, and it
retires no second tag while its claim stands. Every claim is owed one of the
tags that come back to FREE, so a port without a claim allocates only while
there are more FREE tags than claims. Otherwise it retires a tag of its own
and waits too. For example, when all 32 tags are ACTIVE and core 0 has retired
tag 12, a new context from core 1 that arrives in the cycle the sweep frees
tag 12 does not take it. Core 1 retires another tag and is answered after the
next sweep.

Claims are answered in the order they began. An age matrix over the eight
ports records that order, and while a tag is FREE and a claim waits, the
oldest claim is picked ahead of the round robin and allocates in the next
cycle. A younger claim that is selected meanwhile does not allocate. Every
claim ahead of a new one retired its tag earlier, so all those tags are in
the first sweep that starts after the new claim, and a port waits for at
most the rest of the running sweep and one more. A port that resolves
without a claim keeps the plain round-robin path, with no extra cycle.

A claim holds a port back only while some tag is RETIRED, being retired or
FREE for an older claim. When none is, nothing will come back for the port
(its key changed while it waited, or its new tag was retired before the
answer), so it retires another tag when it is next served. A waiting port
therefore always has a tag on its way back, and it waits only for sweeps.

A RETIRED entry keeps its fields until it is freed. It is freed when a sweep
that started after its retirement has finished in all eight slices, or a
flush-all has reached its drain step, and nothing holds the tag any more. The
holders are the core port registers, lookups in cycles 1 and 2 of the slice
pipeline, misses in the register in front of the miss table (cycle 3), miss
table entries, walk contexts and queued fills. A fill, walk-cache insertion or
superpage write under a tag that is not ACTIVE is dropped, so a freed and
reused tag can never be written by an old fill.

The split flag of a tag is set by a walk whose cached page is smaller than its
VS-stage leaf. The pieces of such a leaf sit in many sets and slices, so a
VS-stage command by address on a split tag retires the tag instead of
probing.

Scrubber
~~~~~~~~

The scrubber is idle until the map reports RETIRED tags that need a sweep. A
sweep snapshots them as its mask and walks sets 0 to 127 in every slice. Each
slice has its own set counter, which steps on every scrub grant, so back-to-
back scrub slots read consecutive sets and no set is read twice. The slice
registers the counter's set in every cycle and the grant in a flop of its
own, reads the set in the next cycle, and in the cycle after that clears the valid bit of every way whose tag is in the
mask and raises ``scr_done``. The clear lands at the end of that cycle, before
the map can free a tag on the strength of the pulse. The sweep ends when every
slice has been granted all 128 sets and the last ``scr_done`` is back, and the
mask goes back to the map. Superpage and walk-cache entries of retiring tags
are cleared by mask in the retirement cycle, so the sweep only deals with the
SRAM ways.

A fill reads its set, compares, and writes in a later slot, so a scrub slot
can fall in between. For example, a fill gets the slot of cycle 10 and reads
set 9 in cycle 11. The scrubber gets the slot of cycle 11 and reads set 9 in
cycle 12, while the fill compares and takes its write slot. The scrub clear of
set 9 lands in cycle 13 together with the fill write. The write wins for its
own way, because the scrub read the old contents. A fill makes its way valid
only if its tag is still ACTIVE in the write cycle, so a fill whose tag
retired after its compare leaves the way invalid and cannot revive a way that
a scrub has cleared. The tags in a sweep's mask were RETIRED before the sweep
started, so every fill of them that a sweep can miss writes an invalid way.

An idle sweep reads one set a cycle. When no tag is FREE and a port waits,
the sweep becomes urgent and takes every other slot of each slice, so it
reads a set every two cycles whatever the lookup load. Fill and probe slots
still go first. The sweep times are given in the interface specification
(Invalidation, Scrubber sweeps).

Invalidation
------------

One engine serves local fences, global commands and remote commands, one at a
time. Inbound remote commands go first, and the fences and the global queue
share a round-robin pointer. The engine picks a candidate and computes its
covered tags two cycles ahead, and handshakes the source only in the cycle it
starts the command. A candidate whose covered tags include a protected walk
(``prot_mask``), or a global command while the link cannot take it, waits
without a handshake.

The covered tags computed ahead come from the map entries of the cycle before
the start, so a tag handed out in that cycle is missing from them. The engine
therefore compares the entries once more in the start cycle, adds every
ACTIVE tag that matches, and scopes with the union. The protected-walk check
still reads the early copy, which is safe because a tag that has just been
handed out has no walk. For example, an SFENCE.VMA for ASID 5 is picked in
cycle 10 and starts in cycle 12, and core 3 is handed tag 9 for a new ASID 5
context, ACTIVE from cycle 12. The cover taken in cycle 11 misses tag 9, the
compare in cycle 12 adds it, and the scope cycle 13 retires it. A tag handed
out in the start cycle itself is ACTIVE only from the scope cycle on and is
left out. Nothing holds it before its port loads it at the end of that
cycle, so every walk and entry under it comes after the accept.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Work
   * - *s*
     - Start: source handshake. For a global command, the link takes the
       outbound command. The scope and the retire decision are registered,
       counting a split flag reported in this cycle.
   * - *s* + 1
     - Scope: retire the covered tags if the command retires, clear the
       VS-cache entries of covered tags, clear the G cache for a G-stage
       command, flush everything for ALL, mark every walk under a covered tag
       for restart
   * - *s* + 2
     - Probe (address commands only): one probe into the maintenance queue of
       all eight slices, behind any fills already queued
   * - ...
     - Each slice reads the owning set of each page, clears matching ways,
       compares its superpage array and pulses ``prb_done``
   * - last ``prb_done`` + 1 to + 3
     - Drain: every lookup accepted before the probe finished has responded
   * - end of drain
     - Complete: fence done, link acknowledge or local done of a global
       command, and the L1 broadcast for global and remote commands

Retirement and restart marks share the scope cycle, and the decision to
retire is taken one cycle earlier, in the start cycle. It counts every
covered tag whose split flag is set or is reported by a walk in that cycle.
No split can fall between the decision and the marks. A walk under a covered
tag that finishes in the scope cycle is marked in that cycle, so it reports
nothing, and any result it gives later comes from a restarted walk that read
the tables again. For example, a walk under tag 4 that reports a split in the
start cycle 12 of an HFENCE.VVMA by address makes the command retire tag 4 in
cycle 13. Had it finished in cycle 13, its mark would have held the result
back and the walk would have restarted.

The decision is registered so that the walker's split report does not reach
the retire mask in the same cycle. Without the register, one cycle would run
from the engine's scope through the map's active mask, the walker's output
stage, the engine's split check and the map's retire mask to the VS cache,
the slices and the core ports. A retiring tag that is freed in the scope cycle can still be
counted as split, which only turns the probe into a retirement.

Shootdown budget for a command by address, worst case:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles after the accept
   * - Scope
     - 1
   * - Probe queued
     - 2
   * - Up to four queued fills ahead (slot, read, compare and write slot,
       write)
     - 3 to 18
   * - Probe slot, read, then clear and ``prb_done``
     - 19 to 21
   * - Drain
     - 22 to 24
   * - Complete, fence done to the port
     - 25
   * - Response slot at the port, ``m_core_rsp_valid``
     - up to 29

That leaves about 11 cycles of margin against the 40-cycle bound. A command
that retires skips the probe and completes at *s* + 4. Flush-all clears every
valid bit, superpage entry and both walk caches in the scope cycle, retires
every tag and completes at *s* + 4, far inside its 200-cycle bound.

A range probes up to eight pages, one page per owning slice, and a longer
range retires its contexts instead, so no command holds the engine for long.
HFENCE.GVMA cannot find combined entries by GPA, so every G-stage command
retires the tags of its VMID.

A walk restarted four times is protected. Its tag shows in ``prot_mask`` and
the engine does not start a command that covers it until the walk has
answered. The walk then completes, so a stream of fences cannot starve a miss.

Cross-cluster link
------------------

``abt_xlink`` turns outbound global commands into header and address flits,
tracks up to four outstanding tags, and matches in-order acknowledges
(``ls_acked``). Inbound flits are assembled into a command record for the
engine (``lr_*``). The address flit completes the record in a one-command
inbound register, and the engine starts the command from there, so no link
input reaches the engine's start decision. While a command is held the link
takes no flit. The engine's start is the accept of the command, and its
completion becomes the acknowledge pulse on ``m_xlink_ack``.

The link restarts after either side's reset with the ``SYNC`` exchange
specified in the interface specification. Its message-level Murphi model is
described in the Aberlour-TLB formal models document. The engine starts a
global command only when the link is synced and has fewer than four commands
outstanding, so a global command never waits inside the engine for the peer.

Command and fault unit
----------------------

``abt_cmd_regs`` holds the staging registers and the 8-entry global command
queue. It counts pushes, dequeues and completions, and counts a completion
when both the local done and the remote acknowledge have arrived (both come
in order). It also reads the shadows of the core ports, keeps one fault record
per core from the fault responses, records the last AXI read error, and drives
``irq``. A C register header for software is kept with the RTL.

Reset and build options
-----------------------

Every control register is reset, including every valid bit, the PLRU bits,
both walk caches, the map, the miss table, the walk contexts, the engine, the
queue, the link state and all registers. SRAM contents are not reset. They
are never read as valid, because the valid bits are flops. Ports hold their
ready and valid outputs low during reset.

``GSTAGE_EN`` = 0 removes the G-stage walk cache and the two-stage paths of
the walker, and the core ports answer every V=1 lookup with an access fault.
``XLINK_EN`` = 0 removes ``abt_xlink``. The link outputs are tied to zero, and
the engine treats every global command as acknowledged remotely when it
starts it. The four builds are linted and tested.

Timing at 400 MHz
-----------------

The clock period is 2.5 ns on ASAP7. At the slow corner a 32-bit add takes
about 1.1 ns, so each pipeline stage does at most one wide compare or one
add. The paths we watch are these:

- Cycle 0 of a lookup. The core's valid, the crossbar grant and the wire to
  the slice input registers share the cycle, and ``s_core_req_ready`` is
  combinational from the request inputs. The grant is a one-hot round-robin
  per slice.
- Cycle 1 of a lookup. The macro address is picked from flops, and the
  superpage compare of 32 entries has the cycle to itself.
- Cycle 2 of a lookup. Macro clock-to-output, eight 28-bit tag compares, the
  8:1 select and the wire to the core port's response register share the
  cycle. The port gives a walk or fence answer only a slot that no lookup
  owns, so ``res_hit`` ends at the response register and never reaches
  ``wr_ack`` in the miss table. The slot of a lookup that misses stays empty.
- The walk caches. A 64-entry CAM compare and a priority pick of the deepest
  level fit one cycle. Insertion is registered.
- The engine. Covered tags are computed a cycle before the start from
  registered map state, and the retire decision is registered at the start,
  so the scope cycle only applies masks.
- The core port stall. A waiting walk response stalls lookups through the
  miss table's ``wr_pending``, a flop that does not see the restart mark, so
  the mark reaches only the response path and not the lookup valid. A
  response withdrawn by a mark can therefore cost the port one lookup slot.

Ports carry separate minimum and maximum delays in the SDC. Every output is
registered except the ready outputs named in the interface specification.
