Aberlour-TLB design review
==========================

The plan was reviewed before any design work by working concrete cases through
it, and reviewed again after the cross-unit decisions were fixed. Each row
below is a case that broke the plan, the fix that went into the design, and
the test or run that covers it. The fixes are part of the Aberlour-TLB
architecture document and the Aberlour-TLB interface specification.

.. list-table::
   :header-rows: 1
   :widths: 5 36 8 28 23

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A second core's miss attaches to a finished walk in the cycle that walk
       frees its context. The context is reused for another page, and the
       miss gets that page's translation or no answer at all.
     - High
     - A context frees only in a cycle with no attach, and an attach in that
       cycle keeps it answering.
     - ``tb-attach_on_context_free``, ``tb-coalesce_same_page``,
       ``tb-random_single`` with the one-response assertion of the miss table
       checker, and the miss-table proof
   * - R2
     - A lookup reads the set one cycle before a fill is written, misses,
       finds the context already freed and starts a second walk. The second
       fill leaves two valid entries with one tag in the set.
     - Medium
     - A finished walk stays matchable until its fill is written and every
       earlier lookup has been compared. A fill replaces a matching way.
       Waiting misses attach to a new walk. At most one way hits (assertion).
     - ``test-slice`` (fill into a set being read, duplicate fill), ``tb-
       coalesce_same_page`` with the read count, and the one-hot hit
       assertion
   * - R3
     - A core resolves its context to tag 9 in the cycle a fence retires tag
       9. The port keeps tag 9, hits covered entries after the acknowledge,
       and later hits another process's entries once tag 9 is reused.
     - High
     - A port loads a resolved tag only if it is ACTIVE and not retiring in
       that cycle. Core port registers count as tag holders.
     - ``tb-resolve_during_retire``, the pipeline Murphi model and the tag
       life-cycle proof
   * - R4
     - A lookup accepted one cycle before a flush-all carries tag 7. The
       flush frees tag 7 at once, another context gets it, and the lookup's
       miss then walks or merges under the other context.
     - High
     - Lookups in slice cycles 0 to 2 hold their tag. A flush-all counts as
       a finished sweep only at its drain step.
     - ``tb-flush_on_back_to_back_lookups`` and the pipeline Murphi model
   * - R5
     - HFENCE.GVMA by VMID or for all VMIDs retires the guest tags but leaves
       the G-stage cache, which is keyed by VMID. The next walk uses the old
       G-stage leaf and fills a stale host page.
     - High
     - A G-stage command clears the G-cache entries of its VMID (or all) in
       the retirement cycle.
     - ``tb-gstage_remap_gvma``
   * - R6
     - A miss waiting under tag 3 is walked after an ASID fence retired tag 3.
       The walk uses tag 3's VS-cache entries, reads a freed table and
       answers after the acknowledge.
     - High
     - Retirement clears the VS-cache and superpage entries of the retired
       tags in the same cycle, and insertions under a tag that is not ACTIVE
       are dropped.
     - ``tb-waiting_miss_after_asid_fence`` and ``tb-random_nested`` (ASID
       fences over waiting misses)
   * - R7
     - A guest 2 MiB page over 4 KiB G-stage pages is cached as many 4 KiB
       entries in several slices. A VA fence for the 2 MiB page probes one set
       and leaves the other pieces, which hit after the acknowledge.
     - High
     - A walk whose cached page is smaller than its VS leaf marks its tag
       split. A VS-stage command by address on a split tag retires the tag.
     - ``tb-split_superpage_va_fence``
   * - R8
     - After a reset in mid-traffic, an AXI read beat or a link acknowledge
       from before the reset matches a new walk or command with the same ID
       or tag.
     - High
     - The cores and the AXI fabric are reset with the block. After a reset
       the link drains for a fixed time, dropping everything it receives,
       then restarts with SYNC and SYNC_ACK, and the peer resends the
       commands it had not seen acknowledged.
     - ``tb-reset_in_traffic``, ``tb-link_remote_reset`` and the link Murphi
       model
   * - R9
     - Two lookups to one slice in consecutive cycles. The second read
       replaces the macro outputs before the first lookup's data select in
       cycle 2, so the first lookup returns the other set's data.
     - High
     - The 8:1 select of the hit way is done in cycle 1 and only the chosen
       entry is registered.
     - ``test-slice`` (back-to-back lookups to different sets) and ``tb-
       hit_latency``
   * - R10
     - The 12-cycle shootdown budget left out the remote leg and the queue
       wait. A busy remote engine or a long range delays the acknowledge, and
       four queued flush-alls can pass 200 cycles.
     - High
     - Remote commands start first. A global command's flits go out when it
       starts. Ranges probe at most 8 pages. The bound runs from the engine's
       start of the command (a dequeue for a global command) to this block's
       own acknowledge.
     - ``tb-shootdown_bound_full_load`` and ``tb-shootdown_bound_nolink``
   * - R11
     - Free contexts go round-robin by core. With fixed walk lengths the
       phase can repeat so that one core never gets a context.
     - Medium
     - A freed context goes to the oldest waiting miss whose core is under
       its cap.
     - ``tb-walk_slot_starvation``
   * - R12
     - A VS-stage VA shootdown retires a split guest superpage in this block,
       but the L1s of the cores still hold pieces of it, which they cannot
       find by guest VA, and keep hitting them after the acknowledge.
     - High
     - The L1 broadcast of a VS-stage command by address is widened to its
       whole ASID and VMID context. On its own HFENCE.VVMA by address, a
       core's L1 drops the whole context.
     - ``tb-split_superpage_va_fence``, ``tb-l1_broadcast_fields`` and
       ``tb-global_under_load`` (L1 model)
   * - R13
     - Under vsatp Bare a guest lookup is a 50-bit GPA. Tags and merge
       compares that keep only VPN bits 35:0 let GPAs that differ in bits
       49:48 share an entry or a walk.
     - High
     - Tags keep VPN[37:10] and every merge and probe compare uses the full
       38-bit VPN.
     - ``tb-gpa_bits_49_48`` and ``qemu-vsbare``
   * - R14
     - A stream of fences that cover a walk's context restarts it forever, so
       its misses are never answered.
     - Medium
     - After four restarts a walk is protected, and the engine holds off
       commands that cover it until it has answered.
     - ``tb-fence_storm_restart_limit``
   * - R15
     - A walk sets the split flag of a tag after the engine has read its
       scope but before it marks walks for restart. The command probes, the
       walk is not restarted, and its split pieces survive the acknowledge.
     - High
     - Retirement and restart marks happen in one cycle. The retire
       decision is taken in the cycle before and counts a split reported in
       that cycle (R17).
     - ``tb-split_in_scope_cycle``, ``tb-inval_on_leaf_return`` and the
       split-race variant of the pipeline Murphi model
   * - R16
     - Every tag is ACTIVE. Core 0 retires tag X to make room and waits for
       the sweep. Core 1 asks for a new context one cycle before the sweep
       frees X and takes it. Core 0 finds no FREE tag, may not retire another
       while its first claim stands, and no sweep is pending, so its lookups
       are never accepted.
     - High
     - A freed tag goes to a claiming port first, and a claim lapses when no
       tag is RETIRED or being evicted, so the port evicts again.
     - ``test-ltag_map``, the stall-bound proof of the tag-map formal job and
       ``tb-tag_exhaustion``
   * - R17
     - The engine's retire decision is registered in the start cycle, to
       keep the walker's split report off the retire mask. A walk under a
       covered tag reports a split in the start cycle and sends its fill.
       A decision that read only the map's split flags, which take the report
       a cycle later, probes one set, and the other pieces of the guest
       superpage survive the acknowledge.
     - High
     - The start-cycle decision counts that cycle's split report directly. A
       walk under a covered tag cannot report in the scope cycle, because the
       restart mark of that cycle holds its result back.
     - ``tb-split_in_scope_cycle``, ``tb-split_scope_cycle_sweep``, checker
       assertion ``a_no_split_in_scope`` and the shootdown proof
   * - R18
     - The core port stalls lookups on the miss table's registered response
       valid, so that the restart mark does not reach the lookup path. If the
       port also sent the response on that signal, a walk answer withdrawn by
       a mark in the scope cycle would leave with a translation from before
       the command.
     - High
     - Only the stall uses ``wr_pending``. The response is sent on
       ``wr_valid``, which the mark withdraws, and only in a slot that no
       lookup owns. A withdrawn answer costs one lookup slot.
     - ``tb-inval_on_leaf_return``, ``tb-hit_latency``, checker assertions
       ``a_walk_stall`` and ``a_walk_pending``
   * - R19
     - An SFENCE.VMA by address for page X starts in cycle 12. A walk for X
       under tag 4 that read the old leaf PTE reports in cycle 12, so it is
       not marked, and its fill joins the maintenance queue of its slice
       behind an earlier fill. The fill of X gets its read slot in cycle 15,
       reads in 16, compares and takes its write slot in 17 and writes in 18.
       The probe, queued in 14, asks in 16. Nothing holds a queue entry back
       while the head waits between its two slots, and maintenance goes
       first, so the probe takes slot 16, reads the set in 17 and compares
       in 18 against the old contents, while the write of X lands in 18. The
       probe clears nothing, and a lookup of X accepted after the fence
       response hits the old PPN.
     - High
     - The design already behaves this way, and the architecture document
       did not say so. The maintenance queue is served in order and its head
       keeps the queue until its own last step, so a probe behind a fill asks
       for its first slot only after the fill has written. The architecture
       document (Lookup path) now states it. Lookups and the scrubber may
       still use the slot between a fill's read and write slots.
     - The probe-behind-fill phase of ``test-slice``, which hands the slot
       between a fill's read and write to a lookup or a scrub and fails on a
       copy whose queue lets the probe ask in that slot (a deliberate test
       bug), and ``tb-probe_behind_fill``, which sweeps a page fence around
       the report of a walk whose fill queues behind another fill (cover
       points ``c_probe_behind_fill_lookup`` and
       ``c_probe_behind_fill_scrub``). The top-level test does not fail on
       that copy, because the extra grant leaves the probe's timing as it
       was.
   * - R20
     - Core 0 has lookups accepted in cycles 10 and 11 and presents another
       in 12, while a walk answer for core 0 waits. The lookup of cycle 10
       misses, so cycle 13 carries no three-cycle answer. The design holds
       ``s_core_req_ready`` low in 12, because both slots in flight are
       owned by lookups, and sends the answer in 15. The interface
       specification lets walk answers take any cycle that no three-cycle
       answer owns and lists ready low only when both slots in flight are
       taken, so a monitor written from it flags the low ready in 12.
     - Low
     - The interface specification (Core requests) now states that walk and
       fence answers take only cycles that no lookup accepted three cycles
       earlier owns, whether that lookup hits or misses, and that a lookup
       is held off when a walk or fence answer waits and lookups were
       accepted in both of the two cycles before.
     - The core port checker (``a_walk_stall``, ``a_walk_progress``) and the
       core request monitor, which checks the ready rule in every top-level
       test and fails ``tb-ctxw_ordering`` on a copy that holds context
       writes off in the stall (a deliberate test bug). The monitor sees
       only the ports, so it never flags a lookup that waits for a slice
       slot or a local tag.
   * - R21
     - R4 on the registered lookup pipeline. A lookup under tag 7 is
       accepted in cycle 11, the start cycle of a flush-all, misses in cycle
       13 against the cleared valid bits, waits in the miss register in 14
       and is in the miss table from 15. R4 names slice cycles 0 to 2 as
       holders, so in cycle 14, after the flush has reached its drain step,
       nothing it lists holds tag 7. The tag can be freed and handed to
       another context, and the miss then walks under that context's roots.
     - High
     - R4 now reads: the core port register holds the tag of a lookup in
       cycle 0, the slice holds it in cycles 1 and 2, and the miss register
       holds a miss in cycle 3 until the miss table entry takes over. A
       flush-all counts as a finished sweep only at its drain step. The
       architecture document already lists these holders.
     - ``tb-flush_on_back_to_back_lookups`` (a lookup accepted in the start
       cycle that misses) and the pipeline Murphi model
   * - R22
     - R9 on the registered lookup pipeline. R9 moves the 8:1 select to
       cycle 1, but the macro address is now driven in cycle 1 and the data
       only comes out in cycle 2. Two lookups to one slice accepted in
       cycles 10 and 11 drive their addresses in 11 and 12, and the first
       lookup's set shows at the macro outputs in 12 only.
     - High
     - R9 now reads: the tag compare and the 8:1 select finish in cycle 2,
       the one cycle in which the macro shows the lookup's own set, and the
       result is registered only in the core port's response register.
     - ``test-slice`` (back-to-back lookups to different sets) and ``tb-
       hit_latency``
   * - R23
     - No test places a hit in the engine start cycle. A lookup to a covered
       entry accepted in the cycle a command starts, or just before or after
       it, could hit and answer after the acknowledge, or a lookup after the
       acknowledge could still hit, and no test would see it, because the
       random tests land there only by chance.
     - Medium
     - No design change. A directed test accepts a lookup to a covered page
       at every offset from three cycles before the start to three after,
       for a VA fence, an ASID fence and a global command, and checks each
       hit against the acknowledge. Testbench cover points count a hit at
       each offset.
     - ``tb-hit_at_engine_start`` and the ``c_start_hit_*`` cover points
   * - R24
     - No random test resets the remote cluster. A reset of the link partner
       with commands outstanding both ways and a flit waiting could lose or
       repeat a command, or leave the link unsynchronized, and only directed
       tests reset the partner, each at a few chosen points.
     - Medium
     - No design change. A random test resets the remote cluster three times
       in mid-traffic, each time with commands outstanding both ways, and
       checks the restart of the interface specification (Cross-cluster
       link, Restart) and a flit taken in the first cycle after each reset.
     - ``tb-random_remote_resets``
   * - R25
     - The no-stale bmc at depth 24 misses a sweep that never clears
       (step 27). The tag is swept, freed and resolved for a new context,
       and the way that the sweep left valid hits under it.
     - Medium
     - The reuse path is proved unbounded by the tag-life job, in which no
       entry, fill or holder keeps a FREE tag. The bmc depth is 26, which
       holds the probe case (step 23) with three cycles to spare.
     - ``make formal-nostale.bmc``, ``make formal-nostale_tags.prove`` and
       ``prove2``
   * - R26
     - A flush-all reaches its drain step in the cycle the scrubber starts a
       sweep. The sweep takes tag 5 into its mask, and the flush credits
       tag 5 as swept in the same cycle, because the sweep's mask is not yet
       on ``sweep_mask``. Tag 5 is freed, handed to a new context, filled
       into a set the sweep has passed and retired again. The sweep's done
       then credits the new retirement, tag 5 is freed with that way still
       valid, and the next context that gets tag 5 hits it.
     - High
     - The map leaves a tag that the flush credits out of the tags it
       reports as needing a sweep, so a sweep that starts in that cycle
       never takes it. Found by the tag-life proof (bmc trace at step 13).
     - ``make formal-nostale_tags.prove`` and ``prove2``, ``make
       formal-ltag_map``, ``test-ltag_map``
   * - R27
     - Thirteen rows of the mutant table named a line that no longer held
       their old text, and the runner silently took the nearest match, so
       the table no longer said where each fault sits.
     - Low
     - The line column was brought to where each row's text now is, with
       every other column unchanged, and the runner prints each row whose
       text has moved, with the recorded and the found line.
     - ``make mutants-ci`` (the moved-row lines in its output)
   * - R28
     - The gate-level test never built on the full netlist, because
       Verilator's inlining step takes time in proportion to the square of
       each cell type's instance count, so one top-level test on the
       synthesized design was never run.
     - Medium
     - Each unit module of the netlist is verilated as a library of its
       own, and ``make gate-units`` runs the test with unit netlists in
       place of their RTL. The build on the whole netlist has not run yet.
     - ``make gate-units`` (every unit module's netlist passes ``tb-smoke``,
       each slice with its own ``SLICE_ID``, on commit db93658) and
       ``make gate-test`` on the whole netlist (see the README)
   * - R29
     - The tag-life invariants are proved only at reduced sizes with a
       one-entry buffer in place of the miss table. A fault that keeps a
       FREE tag in a full-size holder (the real miss table's hold mask, a
       second slice) would pass every proof and show in simulation only as
       a stale hit much later, if at all.
     - Medium
     - Each invariant of ``nostale_tags`` and each new proved property of
       the tag map has a concurrent twin in ``abt_tag_life_sva``, bound at
       ``abt_top`` at full size, and the real miss table's hold mask is
       checked in place of the buffer.
     - Every top-level test, and each of the 30 twins fired on a deliberate
       test bug in a copy (verification plan, Formal properties)
   * - R30
     - The engine proof assumed of the tag map that an entry keeps its
       fields while its tag returns to FREE. The real map clears them, so
       the proof rested on an assumption that the design does not meet, and
       tags that were FREE in the cycle before a start were left out.
     - Medium
     - The ``ltag_map`` proof now proves what the engine proof assumes
       (entries change only while FREE or leaving FREE, a tag leaves FREE
       as ACTIVE unless retired in that cycle, a split flag rises only
       after a report), and the engine proof checks the FREE-before-start
       tags against the reference scope.
     - ``formal-ltag_map.prove``, ``formal-ltag_map.prove8``,
       ``formal-shootdown.prove`` and its new cover point
   * - R31
     - The pipeline Murphi model ran 440 to 461 s, past the five-minute
       limit for ``make model``.
     - Low
     - Tags and ways became scalarsets and idle inputs were cut. Two cuts
       leave behaviour out, each a constant with the test that covers it
       (Aberlour-TLB formal models, Pipeline model).
     - ``make model``, 189 s on two threads, and the five recorded
       counterexamples found again on copies with each fault reinstated
   * - R32
     - The step limits of ``make ci`` added up to 165 minutes and the
       installs to 25 more, so a hang in one step followed by a slow step
       could take a run past the 120 minutes that CI allows.
     - Medium
     - ``make ci`` stops each step at its own limit or at 115 minutes from
       the start of ``.ci/run``, whichever comes first, and a step with no
       time left fails without starting.
     - Dummy hanging steps (verification plan, Continuous integration) and
       the two-CPU run in the README
   * - R33
     - The slice's maintenance phase register stepped on the crossbar's
       grant, which crosses 760 um back from the crossbar, and the fill
       queue's ready came from the queue count through logic. Both passed
       before placement with less than the third of their delay that the
       budgets keep for placement.
     - Medium
     - The head steps as if its request were granted and a refusal flop
       sends it back, so the grant loads one flop, and ``fill_ready`` comes
       from a flop set from the next queue count.
     - ``make sta-abt_slice`` (+89.8 and +149.8 ps), ``test-slice`` and the
       slice assertions on the fill room and the compare key
   * - R34
     - The budget row from the slice compare through the result merge to
       the core port's response register added up to 2,451 ps, 1 ps over
       the cycle less the uncertainty.
     - Low
     - The merge has 569 ps.
     - ``make synth`` on that path
   * - R35
     - The engine's ``flush_swept`` and the scrubber's ``sweep_mask`` pass
       through the tag map to ``sweep_need`` and on to the scrubber's start
       in one cycle, and no split named these nets. Each unit took the
       default 1,015 ps on its side, which left the map nothing, and the
       map's layout stood at -722 ps after clock tree synthesis.
     - High
     - Splits for the three nets: both sources are due at 800 ps and the
       map delivers ``sweep_need`` by 1,100 ps.
     - The map's netlist timed with the new constraints (+50.5 ps worst,
       on another path). The layouts of the map, the engine and the
       scrubber with them are listed in the README.
   * - R36
     - An inbound remote command was offered to the engine straight from
       the link's address flit, so a block input reached the engine's start
       decision in the same cycle, and a reset of the remote cluster
       withdrew a command that the engine had already picked.
     - Medium
     - A one-command inbound register in ``abt_xlink``. ``s_xlink_ready``
       comes from that register and the reset gate only, the engine's start
       is the accept, a ``SYNC`` waits behind a held command and
       ``SYNC_ACK`` for its acknowledge. A peer reset leaves a held command
       to be applied, and a reset of this block drops it for the peer to
       send again.
     - ``formal-xlink.both``, ``xlink.reset``, ``xlink.safety`` and
       ``xlink.cover`` (a held command outliving its sender's reset), the
       strict ``a_lr_stable`` and ``a_lr_hold``, ``tb-reset_during_sync``,
       ``tb-link_remote_reset``, ``tb-random_remote_resets`` and
       ``tb-shootdown_bound_full_load``
   * - R37
     - With the register, a remote command handshaken in the start cycle of
       a local address fence with four fills queued starts about 25 cycles
       later and is acknowledged 50 cycles after its flit. A command held
       by the fence livelock rule is acknowledged thousands of cycles after
       its flit, after the peer's drain. A reset of this block between the
       flit and the return of ready left the accept undefined.
     - Medium
     - The remote bound counts from the engine's start, which is the
       accept, and the interface specification gives no bound from the
       flit. A command lost to a reset of this block has no accept, and an
       acknowledge that arrives after the peer's drain is dropped in WAIT,
       before this block's ``SYNC_ACK``.
     - ``tb-shootdown_bound_full_load`` (remote acknowledge 9 cycles from
       the start) and ``tb-protected_walk_holdoff``. The Murphi link model
       does not hold a command back for the livelock rule (README)

The lookup pipeline change was also worked through these cases, which held:
lookups in every cycle from two before to two after a fill write, a probe
clear, a scrub read and clear, a retirement and a flush-all, a lookup that
misses two cycles before its walk's fill is written and attaches through the
miss register, and the drain after the last ``prb_done``. The last lookup
that can still hit a covered entry responds by the cycle in which the command
completes, and after a retirement that is the lookup accepted in the scope
cycle, which responds at *s* + 4. Note that cycle 2 now carries the wire back
to the core port's response register after the macro output and the tag
compare, over the distance that cycle 0 needs a whole register stage for. The
plan gives no delay for that path, so it was not recomputed and rests on the
synthesis and timing runs.

The retire decision change was reviewed by working these cases: a split
reported in the cycle before the start, in the start cycle, in the scope
cycle and in the cycle after it, and a tag handed out in the start cycle. No
fault was found. A report in the start cycle is counted directly, a covered
walk that finishes in the scope cycle is held back by its mark, and any later
report comes from a restarted walk. Note that a report in the cycle before
the start is counted only through the map's split flag as it stands in the
start cycle, because the early copy of the covered tags is one cycle older.

The core port stall change was reviewed by working these cases: a walk answer
withdrawn in the scope cycle while lookups own both slots in flight, the same
with one slot free, and a hit accepted in the scope cycle whose slot the
answer must not take. No fault was found. A withdrawn answer costs at most one
lookup slot, and the next answer leaves two cycles later in the slot that the
stall freed.

The budgets were recomputed from the two documents. A hit responds in cycle
*t* + 3. A warm nested miss responds in cycle 163 with no other traffic and by
165 when both response slots in flight are taken, counting the miss table's
response register as a step of its own, so it stays within 166. An address
command with four fills ahead completes in cycle 25 by the budget table, or 21
when each fill's write cycle also serves the next slot, and its fence response
falls well inside 40 cycles. A retiring command and a flush-all complete at
*s* + 4. The sweep times of 130 and 258 cycles hold if the first scrub slot
is *s* + 1 and ``sweep_done`` rises with the last ``scr_done``, with one cycle
of phase for the urgent sweep. The plan states neither point, and one more
cycle on either gives 131 and 259. This review used only the architecture
document and the interface specification, and no test or run was made for it.
