Aberlour-TLB verification plan
==============================

We verify the block at the top level against one transaction-level reference
model, with unit testbenches only for the units that are hardest to reach
from the ports (the local tag map, the slice and the walker). The model and
the tests are written from the Aberlour-TLB interface specification by
engineers who have not read the RTL. When the model and the RTL disagree, the
specification decides which one is fixed. Expected values never come from the
RTL.

Testbench
---------

The top-level testbench is SystemVerilog and runs in Verilator with
assertions on. It contains these behavioral models:

- Eight cores, each with a small L1 TLB model. A core issues lookups, fences
  and context writes with random valid timing, keeps up to eight IDs
  outstanding, installs every translation it receives and applies the L1
  broadcast and its own fences as the specification requires.
- A memory model holding page tables built by the testbench page-table
  generator. It answers each read 150 cycles after the AR handshake (a test
  can set a longer latency), out of order across IDs, with optional random AR
  and R backpressure and injected error responses.
- An OS and hypervisor agent that edits PTEs in the memory model and then
  issues local fences on a core or global commands over AXI4-Lite.
- A remote cluster on the link, with its own engine model, random flit
  backpressure, random acknowledge delay and its own reset.

Every test prints ``TEST PASS <name>`` or ``TEST FAIL <name>: <reason>`` as
its last line, exits non-zero on failure, has a cycle watchdog, and uses
fixed seeds. A check that cannot run counts as a failure. Measured targets
are printed as ``FIGURE`` lines.

Reference model
---------------

The model translates with the rules of the interface specification
(Translation) and keeps, for every PTE in the memory model, the history of its
values with the cycle of each write. For every command it records the accept
and acknowledge cycles and its scope. It predicts:

- for every lookup response, the set of legal answers under the legality rule
  of the interface specification (Ordering, Lookups and invalidations), and
  whether it must arrive exactly three cycles after the accept
- the local answers of the core ports, exactly
- fault kind, ``gpa`` and ``implicit`` for every fault, exactly for the PTE
  values chosen
- the FENCE response, the L1 broadcast with its widening, and the acknowledge
  of every command
- every register value, including counters, status bits and fault records
- the flits and acknowledges on the link

A response is accepted when it matches one element of its legal set. The set
is built by walking the page tables once for every combination of PTE values
that the rule allows, which stays small because a test changes few PTEs at a
time. Over-invalidation is always legal, so the model never predicts a hit.
It only checks that a hit returns a legal translation in three cycles.

The model also counts memory reads per walk, so tests can check coalescing: a
group of outstanding misses to one page and context costs at most one walk's
reads, unless an invalidation restarted it.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - Checker
   * - Once a command is acknowledged, no lookup accepted afterward, and no
       response delivered afterward, uses a translation it covered
     - Model legality check on every response, and the checker
       ``abt_nostale_sva`` bound to ``abt_top`` for every command (see
       Formal properties). The engine checker asserts that the scope holds
       every matching tag that was ACTIVE in the start cycle, including one
       handed out in the cycle before it (``a_scope_start_window``), and the
       tag map checker that nothing holds a tag in the cycle it leaves FREE
       (``a_reuse_unheld``). The checker ``abt_tag_life_sva`` bound to
       ``abt_top`` asserts the tag-life invariants (Formal properties) at
       full size.
   * - Every lookup and fence gets exactly one response with its own ID
     - Model scoreboard (outstanding set per core, empty at the end of every
       test), and an SVA in the miss table that every miss entry is answered
       once with its own VPN
   * - Every walk finishes or restarts within 24 x (L + 32) cycles
     - ``abt_walk_bound_sva`` bound to ``abt_top``, per walk context from the
       walk start to its walk done or restart mark. L is the longest time
       seen so far from ``m_axi_arvalid`` to the R handshake of a read,
       counting reads still outstanding at their age, and never less than
       the memory model's 150 cycles.
   * - A lookup whose context has no local tag gets one within the tag wait
       bound of the interface specification (Local tag waits)
     - ``a_tag_wait_limit`` in the tag map checker, per core port, from the
       cycle the port asks the map for a tag to the cycle it gets one. The
       limit is 600 cycles, plus 258 for each tag retired in the cycle it is
       handed out to the port or to a claim ahead of it. The count leaves
       out the cycles in which the running sweep has been urgent for more
       than 258 cycles in a row, and the cycles in which tags that the port
       counts on are held past the end of their sweep while the FREE tags
       and the unheld tags it counts on are fewer than the ports served
       before it, plus one. A port counts on the tags retired from its first
       waiting cycle to the retirement for its own claim, which include
       those of every older claim. A map that keeps a port waiting while
       those tags have no holder fails the assertion, whatever other tags a
       slow miss holds. In the tag-map unit testbench a miss holds every tag
       for 2,000 cycles while a port waits, and a miss holds a tag that the
       engine retires while another port waits for its own.
   * - A hit or local answer arrives exactly three cycles after its accept
     - Model, on every response with ``hit`` = 1
   * - At most one way or superpage entry hits
     - SVA in the slice
   * - Acknowledge within 40 cycles, or 200 for stage ALL
     - Monitor on the fence response, ``m_xlink_ack`` and ``m_l1_inv_valid``
       against the accept of each command
   * - Handshake rules (valid held until ready, stable payload, no valid or
       ready during reset)
     - SVA on every port and every internal valid/ready pair
   * - ``s_core_req_ready`` is low only in the cases listed in the interface
       specification (Core requests)
     - Core request monitor of the testbench, in every top-level test (below)
   * - Link rules (at most four outstanding, acknowledges in order, no flit
       between a header and its address)
     - SVA in ``abt_xlink`` and in the remote cluster model
   * - No FIFO overflow or underflow
     - SVA bound to ``abt_fifo``

The core request monitor flags a cycle in which a core presents a request
and ``s_core_req_ready`` is low without one of the listed reasons. It accepts
an outstanding fence, counted up to and including the cycle of its response,
and a fence that waits for the engine. A lookup is also allowed to wait when
lookups of the core were accepted in both of the two cycles before and a walk
or fence answer may be waiting, which the monitor assumes whenever a lookup of
the core is still unanswered more than three cycles after its accept. Slot
grants and local tags cannot be seen at the ports, so a lookup that needs a
slice is never flagged. What the monitor does flag is a context write, a
request with op 3 or a lookup that the port answers itself (modes table) held
without a reason, and the test then fails with the core and the cycle.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Target
     - Limit
     - How it is measured
   * - Hit latency
     - Exactly 3 cycles
     - Every hit and local answer in every test, including the full-load
       random tests
   * - Warm nested miss
     - 166 cycles
     - Directed test with a 150-cycle memory, no other traffic, and both walk
       caches warmed by a first walk of a neighbouring page. Accept to
       response.
   * - VA, range, ASID, VMID and GPA shootdown
     - 40 cycles
     - Every command in the shootdown-bound test, with all eight cores
       issuing lookups and every source busy. Accept to acknowledge as the
       interface specification defines them. The test also records the walks
       in flight (from walk start to walk done) at each accept, prints the
       worst acknowledge among the commands accepted with all sixteen in
       flight, and fails when there is none.
   * - Flush-all
     - 200 cycles
     - As above, for stage ALL
   * - Walk bound
     - 24 x (L + 32) cycles
     - Invariant above, in every top-level test. The checker prints the
       longest walk as ``walk_cycles_max`` and L as
       ``walk_memory_latency_max``.

Each test that measures a target prints the worst case as a ``FIGURE`` line.
A missed target is a failing test.

Directed tests
--------------

The names below give the intent of each test.

Review cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Case
     - Test
     - Scenario
   * - R1
     - ``attach_on_context_free``
     - Three cores miss on one page, and a fourth core's miss is swept over
       the cycles around the walk's last answer while four other cores keep
       all sixteen walk contexts busy. The late miss attaches or hits, its
       leaf PTE is read once, and every response is checked by the model.
   * - R2
     - ``lookup_in_fill_cycle``
     - Lookups accepted around the fill write, read count checked
   * - R3
     - ``resolve_during_retire``
     - A tag resolve lands in the cycle an ASID fence retires that tag
   * - R4
     - ``flush_on_back_to_back_lookups``
     - Flush-all during back-to-back lookups, context switch right after
   * - R5
     - ``gstage_remap_gvma``
     - Guest page remapped in the G stage, HFENCE.GVMA by VMID and by all
   * - R6
     - ``waiting_miss_after_asid_fence``
     - Core 0 at its walk cap with a miss waiting on a page whose table path
       is in the walk caches. The level-1 PTE is pointed to a new leaf table,
       the old table is reused, and another core issues an ASID fence. The
       waiting miss must answer after the acknowledge with the new leaf, and
       the old table must never be read. Single-stage, then two-stage.
   * - R7
     - ``split_superpage_va_fence``
     - 2 MiB over 4 KiB, 64 KiB over 4 KiB and 2 MiB over 64 KiB, then VA
       fences, every piece checked
   * - R8
     - ``reset_in_traffic``, ``reset_block_only``
     - Reset with the memory model, and reset of the block alone while the
       remote cluster keeps running
   * - R9
     - ``same_slice_back_to_back``
     - Lookups to one slice and different sets in every cycle
   * - R10
     - ``shootdown_bound_full_load``
     - Every source busy under full lookup and walk load
   * - R11
     - ``walk_slot_starvation``
     - Seven cores saturate the walk contexts while one waits
   * - R12
     - ``split_superpage_va_fence``, ``l1_broadcast_fields``
     - Split guest superpages held in the L1 models, then a VS-stage VA
       command from a fence, the global queue and the link in turn, and the
       broadcast fields of global and remote commands by address
   * - R13
     - ``gpa_bits_49_48``
     - vsatp Bare lookups to GPAs that differ only in bits 49:48, from one
       and from two cores
   * - R14
     - ``fence_storm_restart_limit``
     - Fences covering one context in every cycle while its miss walks
   * - R15
     - ``split_in_scope_cycle``
     - Two first walks of a guest 2 MiB page over 4 KiB or 64 KiB G-stage
       pages, under a fresh ASID each round, with the VS leaf remapped and an
       HFENCE.VVMA by address for a third piece swept from six cycles before
       to fourteen after the leaf's R beat. Every piece looked up after the
       acknowledge must use the new leaf.
   * - R19
     - ``probe_behind_fill``, ``test-slice``
     - Cores 0 and 2 miss on two pages of one slice in the same cycle, so
       the later fill queues behind the earlier one. The later page is
       remapped and fenced by address in a cycle swept from one before to
       seven after its leaf R beat, so the probe queues behind its fill.
       Cores 4 to 7 look the page up in every cycle in even rounds, and in
       odd rounds an ASID fence from core 3 starts a sweep and the slice is
       left idle, so a lookup or a scrub takes the slot between the fill's
       read and write. Every lookup of the page accepted after the fence
       response must return the new page. The slice bench queues a fill and
       then a probe of the same page, hands the slot of the fill's read cycle
       to a lookup of the page, a scrub of its set or both (with one write
       slot refused), and checks that no maintenance request is raised in
       that slot and that lookups accepted from ``prb_done`` on miss.
   * - R20
     - every top-level test
     - The core request monitor checks the ready rule (Invariants)

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Scenario
   * - ``inval_on_leaf_return``
     - An invalidation accepted in each cycle from eight before to eight after
       the R beat of a leaf PTE, for a single-stage and a two-stage walk
   * - ``two_vmids_one_gva``
     - Two cores miss on one guest VA under two VMIDs at once. Two walks, two
       correct translations.
   * - ``gstage_fault_on_vs_pte``
     - G-stage fault while translating the address of a VS-stage PTE at each
       level, checking ``implicit`` = 1 and the PTE's GPA
   * - ``tag_exhaustion``
     - More than 32 contexts in rotation while retirements keep the scrubber
       behind, so ports wait for urgent sweeps. Then all eight cores switch
       among 96 contexts that map the same addresses to different frames,
       while ASID commands retire contexts no core uses. Last, on a full map,
       the eight cores switch one after another while the others keep their
       slices busy, so every claim after the first waits for a second sweep.
       Every lookup that waits for a tag must be accepted within the tag wait
       bound, and waiting lookups must be accepted in the order they were
       presented.
   * - ``scrub_sweep_idle``
     - With all 32 tags in use, a core switches to a new context, either
       right after its ASID fence retired a tag or with its port evicting
       one. The wait of its next lookup must be at least the 128 cycles a
       sweep needs and at most one idle sweep plus the hand-off cycles of the
       tag wait bound.
   * - ``scrub_sweep_urgent``
     - As ``scrub_sweep_idle`` while the seven other cores each present a
       lookup to their own slice in every cycle, so the sweep is urgent
   * - ``tag_wait_slow_memory``
     - The memory answers each read 2,500 cycles after its AR handshake.
       Each core in turn switches to four new contexts and leaves one miss
       outstanding in each, so all 32 tags are ACTIVE and held by misses.
       200 cycles later core 0 switches to a 33rd context and holds a lookup
       presented. Every lookup must get exactly one answer, the one the model
       predicts. The waiting lookup must be accepted after a miss that holds
       an unused tag has been answered, and within the tag wait bound counted
       from the last such answer, with a cycle for each fill. It also runs on
       the ``min`` build.
   * - ``alloc_at_fence_start``
     - A core switches to a new context under the ASID or VMID of a fence
       from another core, from eight cycles before the fence is presented to
       four after, so its new tag is handed out in every cycle around the
       start. Four fences: SFENCE.VMA by ASID, by ASID and address,
       HFENCE.VVMA by ASID and address, HFENCE.GVMA by VMID. The page
       changes before each fence, and a third core holds the old
       translation. The model checks every lookup, and the engine checker
       counts the starts that caught a new tag (``shootdown_window_starts``).
   * - ``hit_at_engine_start``
     - Core 2 holds a host page, the page is remapped, and a command covers
       it: a VA fence and an ASID fence from core 0, then a global command by
       VA. A lookup of the page from core 2 is presented at every offset from
       three cycles before the command's start to three after it (the start
       is the fence handshake or the dequeue), with the page warmed again
       before each offset. Every answer must be legal, a hit must answer no
       later than the acknowledge, and lookups from cores 2 and 3 accepted
       after the acknowledge must miss. A lookup presented at an offset can
       be held there with ready low (Core requests in the interface
       specification), and the test prints for each command the offsets that
       hit, missed or were held.
   * - ``hit_at_engine_start_remote``
     - As ``hit_at_engine_start``, for five commands that the remote
       cluster sends over the link without gaps between flits: a host page
       by VA and ASID, a host ASID, a guest VMID at the VS stage, a guest
       page by VA, ASID and VMID, and the guest-physical page under it by
       GPA and VMID. The start is the cycle before ``s_xlink_ready`` returns
       high after the address flit. A hit must answer no later than the L1
       broadcast of the command, which must come between the start and the
       link acknowledge, and lookups accepted after the acknowledge must
       miss.
   * - ``hit_at_engine_start_stage``
     - As ``hit_at_engine_start``, for a guest page on core 2 and two fences
       from core 0: an HFENCE.VVMA by guest VA and ASID, whose VMID comes
       from core 0's hgatp, after the VS-stage leaf moves to another guest
       page, and an HFENCE.GVMA by GPA and VMID after the G-stage leaf of
       that guest page moves.
   * - ``hit_at_engine_start_global``
     - As ``hit_at_engine_start``, for global commands from the queue and a
       flush-all fence from core 0 (fence kind 3). The host commands are VA
       ranges with ASID of four pages (the page third), eight pages (the
       page last, the longest range that is probed) and sixteen pages (a
       range that retires), an ASID, and flush-all. The guest commands are a
       VMID at the VS stage after the VS-stage leaf moves and a VMID at the
       G stage after the G-stage leaf moves.
   * - ``pte_checks``
     - Each check of the PTE check table alone, in each stage, with the
       expected fault kind. This includes misaligned leaves at levels 1 to 3
       and bad NAPOT encodings.
   * - ``bare_combinations``
     - Every row of the modes table, including non-canonical VAs, VA bits
       63:56 and GPA bits 63:50
   * - ``gpa_high_bits``
     - VS-stage PTEs and leaves with GPA bits 55:50 set, under hgatp Sv48x4
       and under hgatp Bare
   * - ``axi_error_each_stage``
     - SLVERR, DECERR and EXOKAY on a VS-stage read, a G-stage read and a
       read whose walk was restarted
   * - ``page_sizes``
     - Every page size in each stage, with the cached size and the merged
       PPN checked
   * - ``warm_nested_miss``
     - The warm-miss target
   * - ``response_slot_contention``
     - A hit issued by one core in every cycle it can, with a miss from that
       core and a second core on one page and a fence response aimed at the
       walk answer. Every response arrives once and every hit in three cycles.
   * - ``ctxw_ordering``
     - Lookups just before and after a context write, and unsupported modes
   * - ``reserved_encodings``
     - Request op 3, fence kind 3 and context-write kind 3
   * - ``coalesce_same_page``
     - Misses to one page from one core (several IDs) and from all cores,
       read count checked
   * - ``release_under_quick_walks``
     - Cores 4 and 5 start ten walks of one read each, and core 7 then
       starts six cold single-stage walks, which are handed out after them.
       Meanwhile cores 0 to 3 and 6 stream two-stage lookups to distinct
       pages whose VS root GPA has bits above 49 set under hgatp Sv48x4, so
       their walks fault at the first step without a read. Once its six walks
       have answered, core 7 misses a seventh time, and that miss must be
       answered within one walk bound of its accept.
   * - ``global_queue_full``
     - Nine pushes without a dequeue, overflow status and SLVERR
   * - ``link_crossing``
     - Commands in both directions at once, four outstanding each way
   * - ``link_remote_reset``
     - The remote cluster resets with commands outstanding both ways, half a
       command on the wire, and acknowledges in flight
   * - ``protected_walk_holdoff``
     - Four covering fences restart a walk, then a fifth covering command
       from a core, the global queue and the link in turn must not be
       accepted until the walk has answered

Reset tests
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Scenario
   * - ``reset_in_traffic``
     - Reset while every interface is busy, with cores, L1 models and memory
       reset too, then full traffic again
   * - ``reset_first_cycle_access``
     - A request on every port in the first cycle after reset: a lookup, a
       context write, a fence, an AXI4-Lite read and write, an inbound flit
   * - ``reset_block_only``
     - The block resets while the remote cluster keeps running and resends
   * - ``reset_during_sync``
     - The block resets again zero to eight cycles after its ``SYNC``, the
       remote cluster resets while the block waits for ``SYNC_ACK``, both
       reset together, the block resets while it drains, and the remote
       cluster resets with commands outstanding both ways. Every block reset
       has an access on every port in its first cycle after.
   * - ``link_ack_against_sync``
     - The remote cluster acknowledges one of two commands and resets one to
       four cycles later, with both flit directions slowed and the
       acknowledge at full speed. Only the other command is sent again.
   * - ``link_staggered_resets``
     - The block and the remote cluster reset 20 to 900 cycles apart, in
       both orders, under traffic. Both sides reach synced and every command
       is acknowledged.
   * - ``random_remote_resets``
     - The random traffic of ``random_nested`` with global and remote
       commands, and three resets of the remote cluster, one to eight cycles
       long. Before each reset the remote cluster holds its acknowledges and
       its ready and sends one command, so the reset begins with commands
       outstanding both ways and a block flit waiting for ready. The block
       must hold that flit through
       the reset, and the remote cluster takes it in the first cycle after.
       After the ``SYNC`` exchange the block must send again the commands the
       remote cluster had not acknowledged, in order and with their tags.
       Every remote command the block took must be broadcast and acknowledged
       once, and every global command must complete and be counted in
       ``DONE_COUNT``.
   * - ``reset_one_cycle``
     - A one-cycle reset pulse in mid-traffic
   * - ``reset_outputs_low``
     - Every ready output low in every reset cycle, and every valid output
       and ``irq`` low from the first reset edge on, for resets of 1 to 28
       cycles under traffic, on the default and the no-link build

Every test starts from random flop values (Verilator's random reset with a
fixed seed), so nothing may rely on initial values.

Register tests
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Scenario
   * - ``reg_reset_values``
     - Every register after reset, for each build
   * - ``reg_access_rules``
     - RW read-back, writes to RO registers, unmapped offsets, reads of
       ``CMD_PUSH``, address bits 1:0 and ``wstrb`` ignored
   * - ``reg_w1c_set_wins``
     - ``IRQ_STATUS[4]``, ``IRQ_STATUS[1]`` and ``CTXW_STATUS[0]`` cleared
       with the event from three cycles before to three after the clearing
       cycle, timed by ``irq``
   * - ``reg_fault_records``
     - Fault records from local and walk faults on each core, clearing, and
       a fault in the clearing cycle
   * - ``reg_w1c_irq``
     - Four interrupt causes, then ``irq`` against each enable bit and the
       W1C clear of each status bit, on the default and the no-link build
   * - ``reg_done_count``
     - ``DONE_COUNT`` with remote acknowledges early, held and after a restart
       of the remote cluster, polled throughout, on the default and the
       no-link build
   * - ``reg_channel_order``
     - W before AW, AW before W and both together, with B and R held low for
       up to eight cycles and a read of the same or another register in
       flight with every write

Build options
~~~~~~~~~~~~~

Each of the four builds (``default``, ``nog``, ``nolink`` and ``min`` in the
make targets) runs the smoke test, ``reg_reset_values`` and a short random
test. The ``nolink`` build also runs ``reg_w1c_irq``, ``reg_done_count``,
the shootdown bound, the first-cycle and reset-output tests and
``global_under_load``, the ``nog`` build also runs ``bare_combinations``,
and the ``min`` build also runs ``tag_wait_slow_memory``. The other register
tests run on the default build only.

On ``nog`` the smoke test checks that a V=1 lookup gets an access fault and
that HFENCE fences complete. On ``nolink`` every test fails if a link output
is active, global commands must complete locally, and ``reg_reset_values``
checks ``LINK_STATUS`` and ``CAP``.

Random tests
------------

Random tests run all eight cores at once with a mix of lookups over a working
set that overflows the TLB, context switches, local fences, PTE edits followed
by shootdowns, global commands and remote commands. Memory latency is 150
cycles with random AR and R backpressure, and the link partner applies random
backpressure and acknowledge delay. Each random test runs on one to three
fixed seeds (three for ``random_nested``, two for ``random_single``).
``random_resets`` adds resets of the block in mid-traffic, and
``random_remote_resets`` resets of the remote cluster.
The full-load random test also measures the hit latency and the shootdown
bounds.

Cover points
------------

Coverage is collected with Verilator's line, branch and user coverage. The
target is 90% of RTL lines and branches, with every exclusion given a reason.
These cover points must each be hit:

- a hit in every slice and way, and a superpage hit of every size
- a miss merged with a walk from the same core, another core, and an
  answering walk
- a core at its cap of six walks, and an oldest-first grant to a capped core
- a restart of a walking and of an answering context, a restart in the cycle
  of a leaf return, and a protected walk holding off a command
- each reason to retire (ALL, context-wide, G stage, long range, split, split
  set in the scope cycle) and a probe of 1 and of 8 pages
- an urgent sweep, a tag eviction, and a scrub that skips a way filled after
  its read
- every fault kind in every stage, with and without ``implicit``, and every
  PTE check
- every mode combination of the modes table
- every RRESP value
- a full global queue, four outstanding link commands each way, a ``SYNC``
  with half a command received, a resend, and an acknowledge dropped before
  ``SYNC_ACK``
- every register access kind (read, write, W1C, SLVERR)
- a probe that reads its set right after a 4 KiB fill of that set, after
  waiting behind the fill while a lookup or a scrub took the slot between
  the fill's read and write (``c_probe_behind_fill_lookup``,
  ``c_probe_behind_fill_scrub``)
- a hit of a lookup to a covered page accepted at each offset from three
  cycles before an engine start to three after it (``c_start_hit_before_3``
  to ``c_start_hit_after_3``), and the same for the starts of HFENCE.VVMA
  (``c_start_vs_hit_*``), of HFENCE.GVMA (``c_start_g_hit_*``), of remote
  commands (``c_start_remote_hit_*``), of global commands by a range of
  more than one page (``c_start_range_hit_*``) and by ASID or VMID
  (``c_start_context_hit_*``), and of flush-alls from the queue or a fence
  (``c_start_all_*``, with a miss in place of the hit at the start and in
  the cycle after it)

The last group is testbench cover points in ``dv/tb/abt_tb_cover.sv``. They
see the ports only and count the hits of the lookup that the four
``hit_at_engine_start`` tests mark, against fence handshakes (every kind,
then HFENCE.VVMA, HFENCE.GVMA and kind 3 alone), dequeues of the global
queue and remote starts. The ports show a remote start only in the next
cycle, when ``s_xlink_ready`` returns high after an address flit, so the
remote points compare it with the hit of a cycle before. The ports show
what a global command covers only in its L1 broadcast, so the range,
context and flush-all points keep the offsets of the hits since the
dequeue and count them at the broadcast, by its fields (``addr_en`` with a
nonzero page count, no ``addr_en`` below stage ALL, and stage ALL). The
block answers a lookup accepted at the start of a flush-all, or in the
cycle after it, with a walk, which the legality rule allows, so
``c_start_all_miss_at`` and ``c_start_all_miss_after_1`` count that miss.
The report counts these points with the RTL's cover points.

Coverage results
~~~~~~~~~~~~~~~~

``make coverage`` builds the four top-level builds and the unit testbenches
with Verilator line, branch and user coverage, runs every top-level and unit
test on its fixed seed, and merges the data.
Testbench code is not instrumented. A line counts as hit when any point that
spans it was hit, and every arm of an ``if``, ``case`` or ``?:`` counts as one
branch, summed over instances and builds. The report prints these figures per
RTL file and in total, and the count of every cover point. It fails when a
total is under 90%, when a cover point is missed or absent from the data, when
an RTL file has no points, or when a run that did not report a failure left no
data. A failing test exits before it writes its data, so its coverage is not
counted and ``make test`` reports the failure.

The coverage data comes from the test pass itself. ``make test-cov`` builds
every parameter set and unit testbench once, instrumented and with assertions
on, runs every test once and takes both its verdict and its data from that
run. ``make coverage`` is that pass followed by the report. ``make test`` runs
the same tests with the same seeds on uninstrumented builds and gives the
same verdicts, so it stays the quick check while a change is in progress.

The CI run of commit 8c5a763 (96 tests in 98 coverage runs, all passing)
gives the figures below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``abt_cmd_regs.v``
     - 230/230
     - 114/115
   * - ``abt_core_port.v``
     - 192/192
     - 84/84
   * - ``abt_fifo.v``
     - 17/17
     - 15/15
   * - ``abt_ltag_lru.v``
     - 7/7
     - 4/4
   * - ``abt_ltag_map.v``
     - 85/85
     - 39/39
   * - ``abt_miss_age.v``
     - 8/8
     - 4/4
   * - ``abt_miss_table.v``
     - 262/262
     - 112/113
   * - ``abt_pte_check.v``
     - 4/4
     - 8/8
   * - ``abt_pte_port.v``
     - 28/28
     - 20/20
   * - ``abt_rr_arbiter.v``
     - 18/18
     - 5/5
   * - ``abt_scrubber.v``
     - 19/19
     - 9/9
   * - ``abt_shootdown.v``
     - 113/113
     - 59/59
   * - ``abt_slice.v``
     - 134/134
     - 73/73
   * - ``abt_slice_array.v``
     - 35/35
     - 17/17
   * - ``abt_sram_1rw.v``
     - 6/6
     - 4/4
   * - ``abt_superpage.v``
     - 47/47
     - 20/20
   * - ``abt_top.v``
     - 28/28
     - 8/8
   * - ``abt_walk_cache_g.v``
     - 72/72
     - 17/17
   * - ``abt_walk_cache_vs.v``
     - 71/71
     - 34/34
   * - ``abt_walker.v``
     - 249/249
     - 98/98
   * - ``abt_walker_step.v``
     - 154/154
     - 75/75
   * - ``abt_xbar.v``
     - 23/23
     - 4/4
   * - ``abt_xlink.v``
     - 120/120
     - 50/51
   * - Total
     - 1,922/1,922 (100.0%)
     - 873/876 (99.7%)

Three branch arms are not covered. The saturation of ``FAULT_COUNT`` at
0xFFFF_FFFF needs 2^32 fault responses. In ``abt_xlink``, a ``SYNC`` from the
peer in the one cycle after the drain, before our own ``SYNC`` has been
loaded, needs both sides to leave their drain in the same cycle. The third is
the implicit else of ``ws_open`` in the miss table's walk start register
(line 361), which cannot run (table below). Its exclusion names line 360, one
line above the arm, so the report counts the arm as uncovered.

All 195 reachable cover points are hit, and the 11 in the table below are
excluded. A split flag that a walk reports in the scope cycle of a VS-stage
command that covers it (``c_retire_split_in_scope``) never appears, because
in that cycle the restart mask marks the walk and a marked walk does not hand
over its result. ``split_in_scope_cycle`` and ``split_scope_cycle_sweep``
sweep fences across that cycle and check that no stale piece survives.

The other ten excluded points belong to the start-cycle sweep of the four
``hit_at_engine_start`` tests. Their figures in the CI run show the swept
lookup hitting at every offset up to the second cycle after the start for a
command that probes (VA fence, global commands by VA and by ranges of four
and eight pages, remote commands by VA, HFENCE.VVMA by address), and up to
the first for one that retires (ASID fence, global commands by a
sixteen-page range, ASID or VMID, remote commands by ASID, VMID or GPA,
HFENCE.GVMA). A lookup presented later is held with ready low and misses
after its accept. After the start of a flush-all, from the queue or a fence,
the lookup hits when accepted in one of the three cycles before, misses when
accepted in the start cycle or the cycle after it, and is held after that.

Lines, arms and cover points that cannot be reached are excluded in
``dv/coverage/exclusions.txt``, each with its reason:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Reason
   * - ``abt_walker.v``, default arm of the context state case
     - The state register only ever holds the seven encoded states, so the
       default arm never runs.
   * - ``abt_miss_table.v``, ``else if (ws_open)`` of the walk start register
     - The walker takes a walk start in every cycle out of reset, so
       ``ws_open`` is always true there.
   * - Cover point ``c_retire_split_in_scope``
     - A walk under a covered tag is marked in the scope cycle and does not
       report its split flag in that cycle.
   * - Cover point ``c_start_hit_after_3``
     - A lookup to a covered page presented in the third cycle after an
       engine start is held with ready low and misses after its accept, for
       every command kind of ``hit_at_engine_start``.
   * - Cover points ``c_start_vs_hit_after_3`` and
       ``c_start_remote_hit_after_3``
     - As ``c_start_hit_after_3``, for the HFENCE.VVMA of
       ``hit_at_engine_start_stage`` and every remote command of
       ``hit_at_engine_start_remote``.
   * - Cover points ``c_start_g_hit_after_2`` and ``c_start_g_hit_after_3``
     - An HFENCE.GVMA always retires, and a lookup presented in the second
       or third cycle after a retiring start is held with ready low and
       misses after its accept, as after the ASID fence.
   * - Cover point ``c_start_range_hit_after_3``
     - As ``c_start_hit_after_3``, for the three ranges of
       ``hit_at_engine_start_global``.
   * - Cover points ``c_start_context_hit_after_2``,
       ``c_start_context_hit_after_3``, ``c_start_all_hit_after_2`` and
       ``c_start_all_hit_after_3``
     - As ``c_start_g_hit_after_2`` and ``c_start_g_hit_after_3``, for the
       global commands by ASID and VMID and for the flush-alls from the
       queue and from a fence, which all retire.

Formal properties
-----------------

SymbiYosys proves at small sizes what simulation reaches least easily. Each
property is written for Yosys as an immediate assertion or a
single-expression clocked assertion, and again as concurrent SVA in the
checker bound into the unit, so it also runs in every top-level test.
``make formal`` runs the default tasks of every job in ``formal/`` side by
side, and fails on any result other than PASS unless the README's Known
issues list the job as a failing proof. The two-core no-stale tasks run by
hand as ``make formal-nostale.walks2`` (and ``bmc2``, ``cover2``), the
tag-life trace as ``make formal-nostale_tags.bmc``, the other link tasks as
``make formal-xlink.progress`` (and ``safety``, ``full``, ``cover``), and
the rest with ``sby -f formal/<job>/<job>.sby <task>``.

The times of the tasks that ``make formal`` runs are wall times from the CI
run of commit bcc9650, where the tasks shared two CPUs with each other and
with the mutant rows. The other link tasks were run outside CI on commit
7f3cddf, whose link and engine are this tree's, each on its own with its
make target, and ``full`` took 3.9 GB of
memory at its peak. The remaining tasks were not run on this tree, and their
rows name the commit that their result comes from.

.. list-table::
   :header-rows: 1
   :widths: 14 40 16 10 10 10

   * - Job and task
     - Properties
     - Engine and kind
     - Result
     - Time
     - Run by
   * - ``fifo`` ``prove``
     - At depths 3, 4 and 8 the count follows the handshakes with no
       overflow or underflow, and a tracked item leaves once, in order and
       with its own data. Nothing is accepted or offered in reset.
     - abc pdr, unbounded
     - PASS
     - 23 s
     - ``make formal``
   * - ``ltag_map`` ``prove``, ``prove8``
     - At four tags and two ports, and at eight tags and four ports, a held
       tag is never FREE and is reused only when nothing holds it. A port
       gets only a live tag of its own key, and one port is answered per
       cycle, never in reset. The tag states exclude each other. A key read
       of any tag gives the fields of its entry, and zero for a FREE tag.
       What the ``shootdown`` proof assumes of the map: an entry changes only
       while its tag is FREE or leaves FREE, a tag that leaves FREE is
       ACTIVE unless it is retired in that cycle, and a split flag rises
       only in the cycle after a split report for its tag.
     - abc pdr, unbounded
     - PASS
     - 3 s and 72 s
     - ``make formal``
   * - ``miss_table`` ``prove``, ``prove3``
     - Every response answers an outstanding miss of its own core and ID
       with a fresh translation of its own page and tag. A walk goes only to
       a free walker context, a context never frees with a miss attached or
       attaching, and a core owns at most the cap. One context frees per
       cycle, and a context ready to free is freed within as many cycles as
       there are contexts. The arrival order is total, so the oldest
       eligible miss is unique. Run at two cores, two IDs and two contexts
       with a cap of 1, and at three contexts with a cap of 2.
     - smtbmc yices, k-induction of depth 3, unbounded
     - PASS
     - 11 s and 24 s
     - ``make formal``
   * - ``pte_port`` ``full``
     - At sixteen contexts, reads go out on AR in order with at most two
       waiting and one read per ID, and every R beat returns once to its own
       context with its own half. An error beat gives ``pr_err`` and then
       the error record. Nothing is accepted or offered in reset.
     - abc pdr, unbounded
     - PASS
     - 20 s
     - ``make formal``
   * - ``shootdown`` ``prove``, ``nolink``
     - At two cores, two slices and four tags, with and without the link, one
       source is handshaken per start and gets exactly one completion. With
       slices that take a probe within 3 cycles and answer it within 4, the
       acknowledge comes within 40 cycles, or 200 for flush-all. Restart
       marks and retirement match a reference scope in the scope cycle for
       every tag that was not FREE from the cycle before the start on, and
       hold the scope of a tag handed out in that cycle (the engine may
       cover more of it, from its FREE fields). Completion waits for every
       probe and the drain. Nothing is accepted, started or finished in
       reset. The tag map is assumed to behave as the ``ltag_map`` proof
       shows.
     - abc pdr, unbounded
     - PASS
     - 27 s and 25 s
     - ``make formal``
   * - ``xlink`` ``both``
     - Two full-size links back to back, either side reset at any time.
       Commands reach the peer engine once each and in order, and after a
       restart the peer's oldest unacknowledged command comes first. At most
       four are outstanding, each acknowledge is of the oldest command after
       the peer applied it, and no global command is taken before RUN. Once
       both sides run, the oldest command is acknowledged within 40 cycles
       (the helper steps bound it by 23). Once neither side drains, both run
       within 32 cycles.
     - abc pdr, unbounded
     - PASS
     - 811 s
     - ``make formal``
   * - ``xlink`` ``reset``
     - One link of each build with free inputs. Every ready and valid output
       is low in every reset cycle. The drain lasts exactly 1,024 cycles, and
       in it every inbound flit is taken and nothing is sent or started.
     - abc pdr, unbounded
     - PASS
     - 1 s
     - ``make formal``
   * - ``nostale`` ``walks``
     - At one core, one slice, two local tags and one walk context, with the
       real core port, crossbar, slice, miss table, tag map, scrubber and
       engine and a walker stand-in, for one command picked by the solver
       (a fence, a global or a remote command of any stage and scope): no
       walk in flight at the command's scope cycle finishes, fills or
       reaches the miss table with data read before that cycle. Reset may
       come at any time.
     - abc pdr, unbounded
     - PASS
     - 188 s
     - ``make formal``
   * - ``nostale`` ``bmc``
     - The ``walks`` property, no miss-table answer with such data from the
       scope cycle on, and no response at the core port with such data (hit
       or walk answer) from the cycle after the command's completion, from
       one reset
     - abc bmc3, bounded, depth 26
     - PASS
     - 56 s
     - ``make formal``
   * - ``nostale`` ``cover``
     - Each source completes a command, a marked translation reaches the
       core through a hit (step 17) and through a walk answer (step 15), a
       scope cycle restarts a walk with old data, and a lookup hits after a
       completion
     - smtbmc boolector, depth 20
     - PASS
     - 32 s
     - ``make formal``
   * - ``nostale_tags`` ``prove``, ``prove2``
     - With the sizes of ``walks`` and of ``walks2``, the one-entry miss
       buffer of ``responses`` in place of the miss table, and reset at any
       time: no valid way or superpage entry, queued fill, lookup in slice
       cycle 1 or 2, walk, unfinished fill or waiting miss has a FREE tag,
       and a superpage entry or core port tag is ACTIVE. Helper invariants,
       proved with the rest: a tag is never ACTIVE and RETIRED at once, the
       tags of a running sweep are RETIRED and not yet swept, no set below a
       slice's scrub count holds a way of them (except the set whose clear
       lands in that cycle, which the scrub compare has read), a swept tag
       and a tag that a flush in its drain has cleared hold no way, and a
       flush always retires.
     - smtbmc yices, 3-step induction, unbounded
     - PASS
     - 9 s and 15 s
     - ``make formal``
   * - ``fifo``, ``miss_table``, ``pte_port``, ``shootdown`` ``cover``
     - Each job reaches its corner cases (listed in its ``.sby`` file).
     - smtbmc, depth 12 to 24
     - PASS
     - 2 to 12 s
     - ``make formal``
   * - ``xlink`` ``progress``
     - As ``both``, with side 0 reset only at the start
     - abc pdr, unbounded
     - PASS
     - 465 s
     - ``make formal-xlink.progress``
   * - ``xlink`` ``safety``
     - As ``progress`` without the two bounds and their helpers
     - abc pdr, unbounded
     - PASS
     - 272 s
     - ``make formal-xlink.safety``
   * - ``xlink`` ``full``
     - As ``progress``, with the real 1,024-cycle drain instead of the cut
     - abc pdr, unbounded
     - PASS
     - 1,575 s
     - ``make formal-xlink.full``
   * - ``xlink`` ``cover``
     - Four commands outstanding each way, an acknowledge after a full pass
       through the peer engine on each side, a command acknowledged after
       side 1 restarted (step 77), and a command held across a reset of its
       sender and then applied
     - smtbmc yices, depth 80
     - PASS
     - 46 s
     - ``make formal-xlink.cover``
   * - ``ltag_map`` ``bmc``
     - The ``prove`` properties at the full 32 tags and eight ports
     - smtbmc boolector, bounded, depth 10
     - PASS on commit 4118c94, not run on this tree
     - 224 s
     - by hand
   * - ``pte_port`` ``small``
     - The ``full`` properties at four contexts
     - abc pdr, unbounded
     - PASS on commit bf65e42, not run on this tree
     - 1 s
     - by hand
   * - ``nostale`` ``answers``
     - The ``walks`` property and no miss-table answer with data read before
       the scope cycle, reset at any time
     - abc pdr, unbounded
     - not closed on commit 2263d4e (the ``walks`` part proved), not run on
       this tree
     - stopped after 43 min
     - by hand
   * - ``nostale`` ``responses``
     - No response at the core port with data read before the scope cycle
       after the completion, with a one-entry miss buffer in place of the
       miss table and nothing answering misses, reset at any time. Helper
       invariants: every tag holder and every valid entry holds a tag that
       is not FREE, a marked entry or queued fill is covered under its tag's
       present key, and after completion no marked entry has an active tag.
     - abc pdr, unbounded
     - not closed on commit 2263d4e (the holder and queue invariants and
       the first two superpage invariants proved, the way invariants, the
       superpage completion invariant and the response property open), not
       run on this tree
     - stopped after 47 min
     - by hand
   * - ``nostale`` ``walks2``
     - The ``walks`` property at two cores and two slices
     - abc pdr, unbounded
     - not closed on commit 5debb45, not run on this tree
     - stopped after 30 min
     - by hand
   * - ``nostale`` ``bmc2``
     - The ``bmc`` properties at two cores and two slices
     - abc bmc3, bounded, depth 22
     - PASS on commit 5debb45, not run on this tree
     - 459 s
     - by hand
   * - ``nostale`` ``cover2``
     - The ``cover`` points at two cores and two slices, and a fence of
       core 1 that completes (step 7) and that restarts a walk with old data
       (step 11), a marked hit from slice 1 to core 1 (step 15), both slices
       answering different cores in one cycle (step 9), a fill into slice 1
       inside the scope of a fence of core 0 (step 11), and a hit of core 0
       in slice 1 after a fence of core 1 (step 15)
     - smtbmc boolector, depth 24
     - PASS on commit 5debb45, not run on this tree
     - 714 s
     - by hand
   * - ``nostale_tags`` ``bmc``
     - The ``prove`` invariants from one reset, which gives a trace where
       the induction fails
     - abc bmc3, bounded, depth 24
     - PASS on commit 4118c94, not run on this tree
     -
     - ``make formal-nostale_tags.bmc``

The pair tasks of the link cut the RTL's 1,024-cycle drain counter, and the
harness lets each drain end at any time from 32 cycles after reset on. The
RTL's drain is one of those lengths, so whatever holds for the cut model
holds for the RTL. The ``reset`` task proves the length itself on the uncut
RTL, and the ``full`` task repeats ``progress`` on it. The remote engines in
the harness start a command within 3 cycles of being free and finish it
within 6, and the two bounds are for that engine. Put together, both sides
run within 1,056 cycles of the last reset. The side reset last leaves DRAIN
exactly 1,024 cycles after its reset, the other side has left it by then,
and both run within 32 cycles more.

The no-stale job puts the units that keep a translation from outliving its
shootdown into one harness. Its sizes are set for this job only, through the
guarded size groups of ``abt_defs.vh`` (``formal/nostale/nostale_sizes.f``):
one core, one slice of two sets of eight ways with two superpage entries, two
local tags, one walk context and two IDs. The slice owns the even pages. The
odd pages belong to a slice that is not built, so lookups to them wait, and a
probe spans at most two pages, so that the slice owns at most one page of it
as at full size. The solver picks a command record and the start at which we
follow it.

The tasks whose names end in 2 run the same harness with two cores and two
slices (``formal/nostale/nostale_sizes2.f``). The second slice owns the odd
pages, so every page has a slice and a two-page probe reaches both, as at
full size. This brings in what one core and one slice leave out: the
crossbar's arbitration between cores, two ports resolving tags at once,
misses of two cores merging in the miss table, and a fence from one core that
lands while the other core's lookup, walk or fill is under way in either
slice.

We follow data rather than entries. A walk result carries a mark bit (the G
bit of its VS-stage permissions, which the core port's own answers never set)
when its walk started before the scope cycle of the followed command and was
not restarted since, and the command covers its context and, for a 4 KiB
result, its page. The bit travels with the data through the miss table, the
fill queue, the ways and the superpage array, so one bit follows every copy
of a stale translation without a model of the array. The walker stand-in
restarts a walk on a restart mark, never finishes a walk in a cycle that
marks it, and finishes with a fill only when the slice can take it, as the
walker does. A G-stage command is taken to cover every V=1 page of its VMID,
because the stand-in has no GPAs, and a superpage of this build spans the
whole page space, so it overlaps every range. The environment holds core
requests and commands until their handshake and reuses a lookup ID only
after its response. The twin of these properties is the checker
``abt_nostale_sva``, bound to ``abt_top``. It keeps a record of every walk,
walk result and landed fill in place of the mark bit, marks in each scope
cycle the records that the command covers and whose data is older, and checks
the three properties for every command of every top-level test.

The ``bmc`` task is a bounded result, to depth 26 from one reset. The depth
follows from how long the stale cases of the reduced build take, which we read
from the counterexamples of three planted faults (below, run on copies of
commit 4118c94). A stale hit needs a tag, a stale fill under it, a command
that covers it and a lookup answered after the completion. With the
shortest schedule these steps are:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Steps
     - What happens
   * - 1 to 5
     - Reset ends, the core writes a context, and the map resolves it. The
       tag is ACTIVE at step 5.
   * - 6 to 9
     - A lookup is granted and misses (slice cycles 0 to 2), and the miss
       is registered for the miss table.
   * - 11 to 12
     - The walk starts and returns its result with a fill.
   * - 12 to 13
     - The engine takes a command and reaches its scope cycle.
   * - 14 to 17
     - A retiring command drains and completes at step 16. A lookup
       granted in the drain is answered at step 17.
   * - 14 to 23
     - A command that probes spends six more cycles on the probe,
       completes at step 22, and the lookup is answered at step 23.
   * - up to 29
     - The tag is retired, the scrubber sweeps both sets (four cycles), the
       tag is FREE and is resolved again for a new context, and a lookup
       under it is answered at step 29.

Of these, the longest case without a reused tag is the probe, and depth 26
holds it with three cycles to spare. A bounded result says nothing about stale
cases that need more steps than these, for example behind a full fill queue or
a walk restarted several times. The case with reuse adds the sweep of the
reduced set count, the free and a new resolve, and at depth 30 or more it is
more than a CI run can afford, because the time of abc bmc3 grows steeply
with depth. The whole task takes 238 s at depth 26 in the CI run, while the
sweep fault below needed 814 s of CPU to fail at step 29 of a depth-30 run
on a copy of commit f720a84, not of this tree. That case is instead closed
unbounded by ``nostale_tags``, which proves that no entry, fill or holder
keeps a tag that is FREE, so a way cannot outlive its tag's sweep into a new
context.

These planted faults are deliberate test bugs. Each was applied to a copy of
commit 4118c94, never to the product, and run against the no-stale tasks of
that copy with ``make formal-nostale.bmc``, ``make formal-nostale_tags.prove``,
``make formal-nostale_tags.prove2`` and ``make formal-nostale_tags.bmc``.
They were not run on copies of this tree. CPU times are in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 22 34 22 22

   * - Planted fault (deliberate test bug)
     - Change in the copy
     - ``nostale`` ``bmc``
     - ``nostale_tags``
   * - The engine never retires
     - ``abt_shootdown.v``: ``assign rt_valid = scope & cur_retire_reg;``
       becomes ``assign rt_valid = 1'b0;``
     - fails at step 17 (9 s)
     - ``prove`` and ``prove2`` pass, ``bmc`` passes at depth 24
   * - A probe never clears a way
     - ``abt_slice.v``: the probe arm of ``clear_ways``
       (``look_valid & tag_equal & in_mask``) becomes ``{NWAY{1'b0}}``
     - fails at step 23 (44 s)
     - ``prove`` and ``prove2`` pass, ``bmc`` passes at depth 24
   * - A sweep never clears a way
     - ``abt_slice.v``: the scrub arm of ``clear_ways``
       (``look_valid & in_mask``) becomes ``{NWAY{1'b0}}``
     - passes at depth 26 (115 s). A depth-30 run on a copy of commit
       f720a84 fails at step 29 (814 s).
     - ``prove`` and ``prove2`` fail in the induction step (7 s and 11 s),
       and ``bmc`` fails at step 21 (11 s). ``prove`` and ``bmc`` stop on
       the invariant that no set below the scrub count holds a way of the
       sweep's tags, and ``prove2`` on the one that a swept tag holds no
       way.

The first two faults leave the life of a tag as it was, so ``nostale_tags``
passes on them, as it should. They are caught by ``nostale`` ``bmc``, and
the third by ``nostale_tags``, so each fault fails one default task.

The two-core figures are from commit 5debb45, not from this tree. There the
``bmc2`` task unrolled about 1.7 times the logic of ``bmc`` per step, and
the steps after 20 were where the solver spent its time. In ten minutes of
CPU abc bmc3 finished step 21 (depth 22) but not step 22. The planted faults
failed it at steps 17 (the engine that never retires) and 21 (the probe that
never clears a way), the same steps as ``bmc`` at one core on that commit,
and the sweep that never clears showed nothing to depth 22. On copies of
commit 4118c94 the probe fault fails ``bmc`` at step 23, one past depth 22,
so whether ``bmc2`` holds the probe case on this tree is not known. At
459 s of CPU the task is more than a CI run affords, so it is run by hand
with ``walks2`` and ``cover2``, and the default ``bmc`` task covers the
pipeline depth at one core.

``walks2`` did not close in 30 minutes of CPU on commit 5debb45, so the walk
property is proved unbounded at one core and one slice only, and at two
cores and two slices it is checked only by ``bmc2``.

The ``answers`` and ``responses`` figures are from commit 2263d4e, whose
harness left the scrubber grant free.

The ``nostale_tags`` job runs the same harness with the helper invariants of
the tag life switched on and the response properties off. It replaces the miss
table with the one-entry miss buffer of ``responses``, because the table's own
invariants (its queues, entries and contexts) would have to be carried along
for the induction to close. The buffer holds the tag of its miss until the
walk starts, and the walk and its fill hold it after that, as the table does.
As at the top level, slice misses pass through a register before the miss
table or the buffer, and the register holds their tags. Each holder must hold
a tag that is ACTIVE or was held in the cycle before, which is what keeps the
map from freeing it in the next cycle. The scrubber invariants tie the running
sweep's mask and set count to the ways, and a flush is followed through its
three drain cycles by the age that each RETIRED tag keeps in the map.

A flush-all credits the tags it cleared in the cycle it completes
(``flush_swept``). A tag in the mask of a running sweep waits for that sweep
instead, and a tag that the flush credits is kept out of a sweep that starts
in the same cycle, so no tag is freed while a sweep still holds it in its
mask.

Every property proved in a unit job has a twin in the checker bound into
that unit in ``dv/sva``. The tag-life invariants of ``nostale_tags`` span
the block, so their twins are in ``abt_tag_life_sva``, bound to ``abt_top``,
where they run at full size in every top-level test. The table below gives
each twin with the deliberate test bug that makes it fire. Where the
proof has the one-entry miss buffer, the twin asserts that every tag in the
miss table's hold mask stays out of FREE. The same checker holds the twins of
what the ``shootdown`` proof takes from the map (``a_entry_kept``,
``a_leave_free_active``, ``a_split_reported``) and of its check of tags
handed out in the cycle before a start (``a_scope_fresh``).

The bugs below are deliberate test bugs. All of them were planted in one copy
of commit 4118c94, not of this tree, each behind a plusarg of its own in that
copy only, and the copy's default build was run once per bug with the test
in its row. The testbench stops on the first assertion that fires. In every
run the twin of its row fired, in some runs in the same cycle as other
assertions. The bug for ``a_scrub_busy`` starts a scrub with no grant,
because a sweep that ends with its last scrub still in the slice trips the
scrubber checker a cycle before the twin. The product has no such switch.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Twin in ``abt_tag_life_sva``
     - Deliberate test bug in the copy
     - Result
   * - ``a_flush_cand_retires``
     - The engine's candidate stage drops the retire flag of a flush-all.
     - fires in ``tb-flush_on_back_to_back_lookups``
   * - ``a_flush_cur_retires``
     - The engine drops the retire flag of a flush-all at its start.
     - fires in ``tb-flush_on_back_to_back_lookups``
   * - ``a_flush_no_probe``
     - A flush-all goes from its scope cycle to the probe state.
     - fires in ``tb-flush_on_back_to_back_lookups``
   * - ``a_drain_count``
     - A retiring command loads a drain count of 3.
     - fires in ``tb-smoke``
   * - ``a_tag_state``
     - A retired tag stays ACTIVE.
     - fires in ``tb-resolve_during_retire``
   * - ``a_retired_age``
     - A retired tag starts at age 0.
     - fires in ``tb-resolve_during_retire``
   * - ``a_swept_retired``
     - A tag that is handed out is marked swept.
     - fires in ``tb-smoke``
   * - ``a_sweep_tags_due``
     - A sweep takes every tag into its mask.
     - fires in ``tb-scrub_sweep_urgent``
   * - ``a_miss_reg_kept``
     - The miss register takes the miss's tag with its low bit flipped.
     - fires in ``tb-smoke``
   * - ``a_miss_hold_kept``
     - The miss table's hold mask flips the low bit of a waiting miss's tag.
     - fires in ``tb-smoke``
   * - ``a_port_tag_active``
     - A core port keeps its host tag when the tag is retired.
     - fires in ``tb-resolve_during_retire``
   * - ``a_way_not_free``
     - The map frees a RETIRED tag that no sweep has passed.
     - fires in ``tb-scrub_sweep_urgent``
   * - ``a_sweep_passed_clear``
     - A scrub clears no way (the third planted fault above).
     - fires in ``tb-scrub_sweep_urgent``
   * - ``a_swept_unheld``
     - The map credits a sweep's tags while it runs, not at its end.
     - fires in ``tb-scrub_sweep_urgent``
   * - ``a_flushed_unheld``
     - A flush-all leaves the ways valid.
     - fires in ``tb-flush_on_back_to_back_lookups``
   * - ``a_scrub_flight``
     - The scrubber does not count a granted scrub as in flight.
     - fires in ``tb-scrub_sweep_urgent``
   * - ``a_scrub_done``
     - The slice never reports a scrub as done.
     - fires in ``tb-scrub_sweep_urgent``
   * - ``a_scrub_busy``
     - A slice starts a scrub with no grant.
     - fires in ``tb-smoke``
   * - ``a_scrub_read_step``
     - The slice flips a bit of the scrub mask in cycle 1.
     - fires in ``tb-scrub_sweep_urgent``
   * - ``a_scrub_clear_step``
     - The slice flips a bit of the scrub mask in cycle 2.
     - fires in ``tb-scrub_sweep_urgent``
   * - ``a_scrub_read_data``
     - A scrub does not read the ways.
     - fires in ``tb-scrub_sweep_urgent``
   * - ``a_superpage_active``
     - Superpage entries stay valid when their tag retires.
     - fires in ``tb-split_superpage_va_fence``
   * - ``a_fill_kept``
     - A queued fill takes its tag with the low bit flipped.
     - fires in ``tb-smoke``
   * - ``a_queue_count``
     - The slice queue count resets to 5.
     - fires in ``tb-smoke``
   * - ``a_phase_queued``
     - The queue head resets to its read step.
     - fires in ``tb-smoke``
   * - ``a_lookup_kept``
     - A lookup's tag gets its low bit flipped in slice cycle 1.
     - fires in ``tb-smoke``
   * - ``a_entry_kept``
     - Every entry, FREE or not, takes the key being resolved.
     - fires in ``tb-smoke``
   * - ``a_leave_free_active``
     - A tag that is handed out becomes RETIRED, not ACTIVE.
     - fires in ``tb-smoke``
   * - ``a_split_reported``
     - Every tag out of FREE gets its split flag with no report.
     - fires in ``tb-smoke``
   * - ``a_scope_fresh``
     - The engine drops its start-cycle compare.
     - fires in ``tb-alloc_at_fence_start``

The link's pair properties need both ends, and the top-level testbench has
one ``abt_xlink`` facing the remote cluster model, so they are checked from
each end on its own. The checker keeps the drain, tag order, in-order
acknowledges and the send backlog at our end, and the remote cluster model
checks order, duplicates and acknowledges at the other.

Murphi models
-------------

Two Murphi models are run with rumur (``make model``), each at the smallest
size at which requests collide. The message model of the link checks the
restart handshake, in-order acknowledges, resends and the no-stale property
across resets of either side. The pipeline model checks the shootdown engine
against tag resolve, walk results, split flags and fills, cycle by cycle. What
each model covers and leaves out, and the decisions they forced, are in the
Aberlour-TLB formal models document. Every counterexample found becomes a
directed test.

QEMU cross-check
----------------

Spike is not served by the package registries we can reach, so we confirm the
reference model's translations with QEMU's riscv64 system emulator and its
hypervisor extension (Debian package qemu-system-riscv), the nearest served
simulator. Each case holds a page-table image, values for satp, vsatp and
hgatp, and a list of loads, each with the mode it runs in. The cases are
written by a short generator script and kept with the other test inputs, so
they change only when the generator does.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Case
     - Contents
   * - ``sv48``
     - Sv48 in S and U mode with every leaf size, every PTE check, an error on
       a PTE read and non-canonical addresses
   * - ``nested``
     - Sv48 over Sv48x4 in VS and VU mode with every pairing of leaf sizes,
       G-stage faults on the final address and on implicit PTE reads
       (including GPAs with bits 55:50 set), VS-stage faults and errors in
       either stage
   * - ``order``
     - VS-stage leaf faults that must win over a G-stage fault on the final
       address
   * - ``vsbare``
     - vsatp Bare over Sv48x4, with GPA bits 49:48 and addresses above 2^50,
       then both stages Bare and satp Bare
   * - ``gbare``
     - Sv48 guest tables with hgatp Bare

Every case is compiled with gcc-riscv64-unknown-elf into one bare-metal
program for the virt machine (``-cpu rv64,h=true,svnapot=true``), which
carries the case text and applies it line by line. The program fills the data
region with its own addresses, so a load returns the physical address it
reached, and a PMP entry with no permissions stands for a page whose reads are
answered with an error. Hardware A/D updating and PBMT are turned off in
menvcfg and henvcfg, and SUM and MXR are clear, to match the block. A load in
S or U mode is entered from M mode with mret. A load in VS or VU mode goes
through HS mode and an sret with hstatus.SPV set. Nothing is delegated, so
every trap is taken in M mode, including the ecall that ends a load that
succeeded. The trap handler records mcause, mtval, mtval2, mtinst and the mode
saved in mstatus.MPP and MPV. We take the implicit flag from mtinst, which
holds a PTE-read pseudoinstruction after a guest-page fault on an implicit
access.

A Verilator testbench (``make qemu-<case>``, or ``make qemu`` for every case)
loads the same case into the reference model and takes the one legal outcome
of each load. It then applies the checks that the block leaves to the L1, as
an L1 would for a load:

- The VS-stage or single-stage leaf needs R and A, and U set for a user load
  and clear otherwise. A failure here wins over a guest-page fault on the
  final address.
- The G-stage leaf of the final address needs R and A.
- htval is ``gpa`` for an implicit fault, and ``gpa`` with the load's own
  VA[11:0] for a final-address fault. Under vsatp Bare the GPA is the VA, so
  VA[63:56] also comes from the load.

The result must match QEMU on every load in the trapping mode, the loaded
value or the cause, mtval, mtval2 (htval, the GPA shifted right by two) and
the implicit flag. For example, a VS-mode load of VA 0x4001_B0A8 whose VS leaf
names guest page 0xA4_0000_2001_B000 gets a guest-page fault with ``gpa`` =
0xA4_0000_2001_B000, and QEMU reports mtval2 = 0x29_0000_0800_6C2A. A case
fails when QEMU lacks the H extension, leaves hardware A/D updating on, or
reports fewer loads than the case holds.

Mutants
-------

One-line RTL faults are drawn with shuf across the units, half of them in
control logic. The table holds 33 rows, 30 from the first draw and four from
a later one, less one whose line is gone. A script applies each fault from a
fixed list of operators to a copy of the RTL and runs the test that is meant
to catch it.
The table of old text, new text and catching test is committed before any
run. A row leaves the table only if it does not build or its line is gone,
and later draws only add rows. A surviving mutant gets a new test or is
proved equivalent with eqy or mcy, and at most two are waived, each with a
reason.

CI runs every row against the test in its ``kill`` column, the shortest run
that kills it, and ``make mutants`` runs a row's tests in order until one
kills it. Rows run side by side, each on its own copy of the tree, built like
the coverage pass with assertions on. The copies share the pass's compiler
cache, so a row compiles only the parts of the model that its line changes.
A test that prints ``TEST FAIL`` or a design assertion that fires kills the
row, and the testbench's cycle watchdog ends a hung run with ``TEST FAIL``.
A build error, a time-out or a run without a verdict is never a kill and
fails the step.

In the CI run of commit 8c5a763, 29 rows are killed, M02 and M24 are proved
equivalent with eqy, and M13 and M34 are waived. The compiler cache serves
2,933 of the 3,120 mutant compiles.

Planted faults
~~~~~~~~~~~~~~

These planted faults are deliberate test bugs. Each was applied by hand to a
copy of the tree, never to the product, to show that a new check fires, and
each copy was built and run with the tests named below. The copies are of
commits 54100bc and 3a3daee (the slice and core port rows) and 5636e41 (the
tag map rows), not of this tree.

.. list-table::
   :header-rows: 1
   :widths: 18 24 30 28

   * - Planted fault (deliberate test bug)
     - Old text
     - New text
     - Result
   * - A probe queued behind a 4 KiB fill asks for a slot in the fill's
       read cycle
     - ``abt_slice.v``: ``assign mnt_req = (issue && (!head_probe ||
       head_own)) || fill_compare;``
     - ``assign mnt_req = (issue && (!head_probe || head_own)) ||
       fill_compare || (fill_read && queue_count_reg > 3'd1 &&
       queue_probe_reg[1]);``
     - ``test-slice`` fails on both RAM models. In each of the 24 rounds of
       the probe-behind-fill phase the bench sees the maintenance request
       in the fill's read cycle and the planned lookup or scrub is left
       without its slot. The grant does not start the probe early in this
       copy, so nothing is left stale, and in ``tb-probe_behind_fill``
       every lookup accepted after a fence response returns the new page.
   * - The core port holds a lookup off when one slot in flight is owned
       and a walk or fence answer waits
     - ``abt_core_port.v``: ``wire stall = rsp_wait && s1_valid_reg &&
       s2_valid_reg;``
     - ``wire stall = rsp_wait && (s1_valid_reg || s2_valid_reg);``
     - Not caught. ``tb-smoke``, ``tb-response_slot_contention``,
       ``tb-bare_combinations``, ``tb-hit_latency``, ``tb-random_single``,
       ``tb-random_nested``, ``tb-ctxw_ordering`` and ``tb-tag_exhaustion``
       pass. The core request monitor never flags a lookup that needs a
       slice, and the extra stall did not meet a lookup that the port
       answers itself in these runs.
   * - The core port holds a context write off in the same stall
     - ``abt_core_port.v``: ``wire ctxw_take = req_open && op_ctxw;``
     - ``wire ctxw_take = req_open && op_ctxw && !stall;``
     - ``tb-ctxw_ordering`` fails with the core request monitor's message
       (core 3, ready low in cycle 657 for a context write).
       ``tb-smoke`` and ``tb-random_single`` pass.
   * - The tag map keeps a swept tag that nothing holds RETIRED while any
       port waits
     - ``abt_ltag_map.v``: ``assign free_now = retired_reg & swept_reg &
       ~hold_reg;``
     - ``assign free_now = retired_reg & swept_reg & ~hold_reg &
       ~{NTAG{tag_wait}};``
     - ``tb-tag_exhaustion`` fails with ``a_tag_wait_limit`` (core 4, cycle
       3,439), the only assertion that fires. In ``test-ltag_map`` the
       bench's own bound fails first, and ``a_tag_wait_limit`` fires in
       ``hold_elsewhere`` (port 1, cycle 4,939).
   * - A claiming port never takes a FREE tag
     - ``abt_ltag_map.v``: ``assign can_alloc = sel_claim ? sel_first &
       |free_vec : spare_free;``
     - ``assign can_alloc = sel_claim ? 1'b0 : spare_free;``
     - ``test-ltag_map`` fails with ``a_claim_serve`` (cycle 206). With that
       assertion also taken out of the copy's checker, ``a_tag_wait_limit``
       fires in ``hold_elsewhere`` (port 1, cycle 4,939), while the tag that
       the engine retired is still held by a miss.

Continuous integration
----------------------

``bash .ci/run`` installs the packages that the checks use and then runs
``make ci``. Its steps run one after another, each in its own process session,
and every step runs even after an earlier one has failed. Within a step the
work is spread over ``NPROC`` jobs, the CPU count unless it is set, and
``TEST_JOBS`` and ``MUTANT_JOBS`` can set the test and mutant parallelism on
their own. Each step prints its verdict, its wall time and its CPU time.

.. list-table::
   :header-rows: 1
   :widths: 20 65 15

   * - Step
     - What runs
     - Limit (min)
   * - install
     - ``apt-get update`` and ``apt-get install`` in ``.ci/run``
     - 10 and 15
   * - ``lint-elab``
     - Verilator and slang lint and Yosys elaboration of the four builds, all
       side by side
     - 10
   * - ``test-cov``
     - every unit and top-level test, once, on coverage builds
     - 70
   * - ``coverage-ci``
     - the coverage report and its targets, from the data of ``test-cov``
     - 5
   * - ``qemu-ci``
     - the QEMU cross-check cases
     - 10
   * - ``formal-mutants``
     - the default tasks of every SymbiYosys job, and all 33 mutant rows
       against their ``kill`` tests, the two side by side
     - 60

A step stops at its own limit or at the end of the run's budget of
115 minutes, whichever comes first. The budget counts from the start of
``.ci/run``, before the installs, so a hang in any step fails that step and
the run still ends inside the 120 minutes that CI allows. A step that finds
no time left fails without starting. Whatever is left of a stopped step's
session is killed. The limits need not add up to the budget.

Formal and the mutants share a step because the longest proof
(``xlink.both``) runs on one CPU, and the mutant builds use the other
meanwhile. Within each step the longest jobs start first, so that none of
them is left running alone at the end: ``xlink.both`` among the formal
tasks, the eight longest tests (table below), and the mutant rows M22, M23
and M14. M22 misses the compiler cache on its model's files, and M23 and
M14 have the longest kill runs.

No model is built twice in one run, no test or formal task is listed twice,
and the formal tasks run only in ``formal-mutants``. A mutant copy
verilates its model again, and the QEMU cross-check builds a small model of
its own.

Figures of the CI run
~~~~~~~~~~~~~~~~~~~~~

``bash .ci/run`` was run on a clean clone of commit bcc9650, whose CI
content is that of 8c5a763, with an empty ``HOME``, pinned to two CPUs of
an otherwise idle 8-CPU machine. It passed in 2,438 s (41 minutes) with
4,831 s of CPU, over the half-hour aim and inside the budget. The same run
of commit 8cc9ddd, with unit layouts, a synthesis and gate-level runs on
the other six CPUs, took 5,155 s and 10,063 s of CPU, so the load beside a
run roughly doubles its CPU time.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Step
     - Wall (s)
     - CPU (s)
     - Result
   * - install
     - 2
     -
     - pass
   * - ``lint-elab``
     - 50
     - 100
     - pass
   * - ``test-cov``
     - 1,398
     - 2,781
     - 96 of 96 tests pass
   * - ``coverage-ci``
     - 1
     - 2
     - pass
   * - ``qemu-ci``
     - 12
     - 12
     - 5 of 5 cases pass
   * - ``formal-mutants``
     - 975
     - 1,936
     - every default task passes, 29 rows killed, 2 equivalent, 2 waived
   * - whole run
     - 2,438
     - 4,831
     - pass

The CPU of the earlier CI run of commit 7f3cddf (10,092 s in all, with
the same tests, builds and mutant rows) went as follows. It was not broken
down again for the run above. The test runs are the rest of
``test-cov`` after its builds.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Part of the run
     - CPU (s)
     - Share
   * - ``lint-elab``
     - 247
     - 2%
   * - Four top-level coverage builds, Verilator included (default 707,
       nolink 693, nog 518, min 509)
     - 2,427
     - 24%
   * - Five unit bench builds
     - 458
     - 5%
   * - The 96 test runs, and make's own work in that step
     - 3,122
     - 31%
   * - ``coverage-ci`` and ``qemu-ci``
     - 27
     -
   * - Mutant row builds (M22 492, the 17 other top-level rows 50 to 64
       each, the 11 unit rows 13 to 40 each)
     - 1,679
     - 17%
   * - Mutant kill runs
     - 344
     - 3%
   * - The rest of ``formal-mutants``: the formal tasks (``xlink.both``
       1,375 s of wall time), the eqy proofs of M02 (748 s of wall time)
       and M24, and the mutant copies
     - 1,788
     - 18%
   * - whole run
     - 10,092
     -

The eight longest tests of that earlier run, which start first:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Test
     - CPU (s)
   * - ``tb-random_remote_resets``
     - 335
   * - ``tb-reset_in_traffic``
     - 192
   * - ``tb-random_nested_s2``
     - 162
   * - ``tb-shootdown_bound_full_load``
     - 150
   * - ``tb-random_resets``
     - 147
   * - ``tb-random_nested_s3``
     - 143
   * - ``tb-shootdown_bound_nolink``
     - 139
   * - ``tb-reset_one_cycle``
     - 134

The longest kill run is M23's (236 s of CPU in the run of commit 7f3cddf), because the mutant hangs every
register access and only the 400,000-cycle watchdog ends the test. The
interface specification sets no bound on a register access that a shorter
check could use.

Compile settings
~~~~~~~~~~~~~~~~

These settings cut the CPU of a run and change no result:

- Verilator writes each model with ``--output-groups 24``. Every compile
  loads the precompiled header, which costs about a second of CPU, so the
  small slow-path class files of the testbench are joined into a few
  groups. At 24 groups every split of the RTL still has a file of its own,
  so a mutant misses the compiler cache only on the splits that hold its
  line. Verilator joins groups in file order, and the class files come
  after the RTL splits, so a smaller count would join RTL splits too.
- ccache runs with the sloppiness ``pch_defines,time_macros``. Without it
  ccache does not store the precompiled header, and no mutant compile that
  includes it is served.
- The default and nolink models compile their fast-path C++ at ``-O1`` and
  their slow-path C++ (Verilator's ``__Slow`` files, which run once) at
  gcc's default ``-O0``.
- The nog and min models compile at ``-Og``. Their eight tests take 86 s of
  CPU together, while each of their builds costs nearly as much as the
  default model's.
- A mutant copy whose generated headers differ from those of the coverage
  build is also compiled at ``-Og`` (``VL_CACHE_FROM`` in
  ``dv/tb/top.mk``). Such a mutant changes the precompiled header that
  every model file includes, so ccache serves none of the model's compiles
  and the row pays for a whole build. In the CI run M22 is the only such
  row. A row whose headers match keeps ``-O1`` and the cache.

The levels were chosen from measurements of older commits, not of this
tree. On commit 412038e the nog and min models took 259 and 270 s of CPU to
build at ``-Og``, against 342 and 337 s at ``-O1``. Their eight tests took
36.8 s against 29.0 s, and each wrote the same log and, byte for byte, the
same coverage data both ways. M22 was killed at both levels by
``tb-walk_slot_starvation`` with the same log.

On commit edb1d28, ``-Og`` made the long tests of the default model slower
by more than it saved in its build (``tb-random_remote_resets`` 230 s
against 187 s), ``-O0`` made ``tb-random_short_nog`` four times slower, and
slow-path C++ at ``-O1`` or ``-Os`` kept the coverage set-up file alone
compiling for more than 1,750 s, against 16 s at ``-O0``. The unit benches
keep their own settings, because at ``-Og`` on that commit ``test-walker``,
the kill test of the walker's mutant rows, ran 16.1 s against 12.4 s. Other
ABC preparations of the ``xlink.both`` model (``scorr``, ``dc2``, ``fold``)
also proved it there, and none was faster than the task's ``pdr``. The
nolink model stays at ``-O1``, because its nine tests (338 s of CPU in the
CI run) are long enough that slower runs at ``-Og`` would take back much of
what the build saves.

Status
------

This plan lists what the suite must contain. Which tests exist, which pass,
the measured figures and the known issues are recorded in the README's
Measured results and Known issues, which say what was run and what was not.
