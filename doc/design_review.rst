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
       three-cycle answer owns. A withdrawn answer costs one lookup slot.
     - ``tb-inval_on_leaf_return``, ``tb-hit_latency``, checker assertions
       ``a_walk_stall`` and ``a_walk_pending``
