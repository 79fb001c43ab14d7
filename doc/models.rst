Aberlour-TLB formal models
==========================

Two Murphi models check the parts of the shootdown protocol that simulation
reaches least easily. The link model follows the messages between two
clusters, including the restart after one side's reset. The pipeline model
follows one slice, one walk and the local-tag map cycle by cycle while the
invalidation engine runs a shootdown. Both are run with rumur at the smallest
sizes at which requests collide. The rules they forced are part of the
Aberlour-TLB interface specification, and every counterexample below is a
directed test.

Running the models
------------------

``make model`` translates each model with rumur into C, compiles it with
``gcc -O2 -mcx16`` into ``build/model``, and runs it. The target fails when
rumur or the compiler is missing, when a model reports any error or
counterexample, and when a verifier exits non-zero. It is not part of CI.

.. list-table::
   :header-rows: 1
   :widths: 20 25 25 30

   * - Model
     - States
     - Rules fired
     - Time
   * - ``model/link.m``
     - 2,473,022
     - 13,500,444
     - 218 s
   * - ``model/pipeline.m``
     - 336,240
     - 1,242,830
     - 26 s

The figures come from ``make model`` with two verifier threads
(``MODEL_THREADS``, 2 by default) on a shared 8-core host. The link row is
from a run with a load average of about 26. The pipeline row is from a later
run of the whole target with a load average of 22 to 24, which took 189 s
from an empty build folder, translation and compilation included, and 140 s
of it in the link model. A model must finish within five minutes on two
threads, or be cut down, and the pipeline model was cut down as its section
below says. The time depends on the host's load as much as on the states.
Before the last cut the pipeline model took 440 to 461 s with a load average
of about 26, and 137 s with one of about 10.

Each model states the no-stale property as an assertion that the verifier
evaluates in every state it reaches. In the link model it is checked when an
acknowledge arrives (the peer may no longer hit an entry that the command
covers), and in the pipeline model on every response at the port (no
translation that an acknowledged shootdown covered). A failed assertion ends
the search with an error trace and a non-zero exit, and ``make model`` then
prints the failed property and stops with an error. We confirmed this on a
copy of the models with one fault planted in each: a link engine that
acknowledges a remote command without applying it, and a drain of two cycles
instead of three in the pipeline model. Each run stopped on its no-stale
assertion, the link model after 2,351 states and the pipeline model after
217,791 states (15 s, on a copy of the model as cut down below, built and
run with the options of ``make model``), and the verifier exited with an
error, which fails ``make model``.

Each model keeps its design choices as constants at the top of the file.
Changing them as the counterexample tables below say, and running the model
again, reproduces each counterexample.

Link model
----------

What it contains
~~~~~~~~~~~~~~~~

Each of the two sides has a transmit part (the buffer of outstanding
commands, the send pointer and a flag for a header whose address flit is not
out yet), a receive part (a header waiting for its address flit), and an
invalidation engine that runs one command at a time, either a remote command
or one of its own global commands. The restart state of a side is its phase
(DRAIN, WAIT or RUN) and three flags: a ``SYNC`` still to send, a
``SYNC_ACK`` still to send, and a ``SYNC_ACK`` expected for our own ``SYNC``.

The wires are modelled as in-order queues, one for flits and one for
acknowledges in each direction, so any delay is possible. Each flit records
how many acknowledges were already on the wire when it was sent and cannot
arrive before them. That is how the model states that acknowledges are never
slower than flits.

A reset of either side can happen in any state, up to twice in a run. What the
resetting side has already put on the wires either survives or is lost. The
drain time after a reset is modelled by its effect. A side leaves DRAIN only
once the peer has answered every ``SYNC`` and acknowledged every command that
this side sent before the reset, and those answers have arrived.

Each side also holds checker state: whether its L1s or TLB may still hold an
entry that a given command of the peer covers. The peer sets it when it
starts the command, and the engine clears it when it applies the command.
Reset leaves it alone, because the L1s are not reset with the block.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Size
     - Model
     - Design
   * - Sides
     - 2
     - 2
   * - Outstanding commands per side
     - 2
     - 4
   * - Tags
     - 4
     - 4
   * - Command identities per side (checker)
     - 4
     - unbounded
   * - Flits on the wire per direction
     - 2
     - any
   * - Acknowledges on the wire per direction
     - 2
     - any
   * - Resets per run
     - 2
     - any

What it checks
~~~~~~~~~~~~~~

* No command is acknowledged while the peer may still hit an entry that it
  covers.
* The engine takes the peer's commands in order, with none lost or
  duplicated, between two restarts of that stream. A restart is a reset of
  either side or a ``SYNC`` or ``SYNC_ACK`` from the sender.
* Every message is expected in the state that receives it. An acknowledge in
  RUN must be for the oldest command sent since the last ``SYNC_ACK`` and
  carry its tag. An address flit needs a header, a header may not follow a
  header, and a ``SYNC_ACK`` must answer a ``SYNC`` of this side.
* Nothing is sent before the restart finishes.
* No state is stuck, and from every state both sides can reach RUN with
  nothing outstanding (a rumur liveness property), so crossing commands and
  restarts cannot deadlock.

What it leaves out
~~~~~~~~~~~~~~~~~~

With four outstanding commands per side the model passed 25 million states
in nine minutes without finishing, so it runs with two. Tags still wrap,
because the tag counter keeps its four values. The contents of a command
other than its tag are left out, as is the time the drain takes. The drain
time is an assumption about the peer's response time, stated in the
interface specification. A command lost with its sender's reset leaves the
checked property, because the software that issued it is reset as well.

What we had to decide
~~~~~~~~~~~~~~~~~~~~~

The plan's two-message handshake cannot tell an answer to the current
``SYNC`` from an answer to a ``SYNC`` sent before a second reset. Nothing
that survives a reset can carry that difference, so we added the drain. A
side that leaves reset drops everything for a fixed time before it sends
``SYNC``, so any answer to an older ``SYNC`` has arrived and been dropped.
The block uses 1,024 cycles. This block answers a ``SYNC`` within about 300
cycles (a flush-all in the engine, one remote command, and one flit).

A side that is waiting for ``SYNC_ACK`` also takes the peer's ``SYNC`` as its
answer, because that peer has just left its own drain and owes nothing.

``SYNC_ACK`` waits for the end of the command being sent and for the
acknowledge of the remote command being applied. The model finds no error
without either wait, because the drain already empties the peer. We kept
both, since they cost nothing and keep every header next to its address
flit.

A side that has received a command's address flit takes no flit until its
engine starts the command (the FULL receive state). This is the inbound
register of ``abt_xlink``, and the model keeps the held command through a
reset of its sender. The model does not let this side's engine hold a
command back for the fence livelock rule, so an acknowledge that arrives
after the sender's drain is not explored. The interface specification
(Restart) states that the sender drops it in WAIT.

Counterexamples
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Constant
     - Counterexample
     - Rule it led to
   * - ``DRAIN_AFTER_RESET``
     - Side A sends ``SYNC`` and is reset again. The ``SYNC_ACK`` for the
       first ``SYNC`` arrives after the second reset, and A moves to RUN on
       it. A applies commands that B sent before B saw the second ``SYNC``,
       and acknowledges them, while B has already rewound for its resend. B
       takes an acknowledge for a command it has not sent again, which in
       hardware retires a command that A has not applied.
     - Drain after every reset, then ``SYNC``.
   * - ``ACK_NOT_SLOWER``
     - B applies A's command and pulses its acknowledge, then is reset and
       sends ``SYNC``. A sees ``SYNC``, sends ``SYNC_ACK`` and rewinds. B's
       old acknowledge only then reaches A, which matches it to the resent
       copy that B has not applied.
     - The acknowledge wires are never slower than the flit wires, and an
       acknowledge and a flit seen in one cycle are taken in that order.
   * - ``SYNC_ANSWERS_WAIT``
     - Both sides are reset. A's drain ends first and B drops A's ``SYNC``
       while it still drains. B sends ``SYNC``, A answers and B moves to RUN,
       but A waits for ever.
     - A ``SYNC`` from the peer also answers a waiting side.
   * - ``ENGINE_WAITS_FOR_LINK``
     - Both engines take a global command while their outbound buffers are
       full, and wait for the link. Each buffer waits for acknowledges from
       an engine that is itself waiting.
     - The engine starts a global command only in a cycle with ``ls_ready``
       high.

Pipeline model
--------------

What it contains
~~~~~~~~~~~~~~~~

Every rule of the model is one clock cycle, and its parameters are the
inputs of that cycle: what the core asks for, what the OS agent does, whether
the memory returns the outstanding read, and which way or tag is taken where
there is a choice (the victim of a fill into a full set, or the tag handed
out when both tags are FREE).

* One core port with two contexts (two ASIDs), a local-tag register that is
  resolved through the map, two request IDs and a context switch.
* The owning set of one page with two ways, and one way of another set. Only
  context 0 has a split page, whose second piece lives in that other set,
  where a probe by address does not look.
* The lookup pipeline (accept in cycle 0, SRAM read from the input register
  in cycle 1, compare in cycle 2, response at the port or miss register in
  cycle 3, miss written into the table at the end of cycle 3), the
  maintenance queue of depth two, and the grant order maintenance, lookup,
  scrub. Every maintenance step runs in the cycle after its slot. A fill
  takes a slot, reads, compares and takes its write slot, then writes. A
  probe takes a slot, reads, then clears.
* The scrubber sweeping both sets. It takes a free slot, reads the set in
  the next cycle, clears in the cycle after that, and spares a way written
  in the clear cycle.
* The map with two tags (FREE, ACTIVE, RETIRED, the split flag and the sweep
  state). A tag becomes FREE after a sweep that started after its
  retirement, or after a flush-all's drain step, and only when no holder had
  it in the previous cycle. The holders are the port register, the lookups in
  cycles 1 and 2, a miss in cycle 3, the miss table, the walk and queued
  fills.
* One walk context with one read outstanding, its restart (drop the data of
  the read in flight, or restart at once when the mark and the data meet),
  its answer and fill, and the window after the fill in which it stays
  matchable. Misses wait in the table and attach to a matching walk, and
  the oldest waiting miss takes the free context.
* The engine running VA fences on either context (probe, or retire when a
  covered tag is split), ASID fences on context 0 and flush-all. Its scope
  step applies the retirement, the restart marks and the flush in one cycle,
  then the probe goes in behind queued fills, and the drain ends in the
  acknowledge.
* The OS agent, which edits a page table and then queues the command, which
  the engine takes in the next cycle. Every copy of the edited translation
  (entries, queued fills, the walk's data, results in flight) is marked
  stale at the edit.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Size
     - Model
     - Design
   * - Cores
     - 1
     - 8
   * - Contexts (ASIDs)
     - 2
     - any
   * - Contexts that an ASID fence can name
     - 1
     - any
   * - Cycles from the page-table edit to the engine's start
     - 1
     - any
   * - Request IDs
     - 2
     - 8 per core
   * - Local tags
     - 2
     - 32
   * - Ways of the owning set
     - 2
     - 8
   * - Sets swept
     - 2
     - 128 in 8 slices
   * - Walk contexts
     - 1
     - 16
   * - Maintenance queue
     - 2
     - 4

What it checks
~~~~~~~~~~~~~~

* No response seen at the port after a shootdown's acknowledge carries a
  translation that the shootdown covered. This holds for hits and for walk
  answers.
* No response carries a translation of another context (a reused tag).
* No entry is written under a tag that is not ACTIVE or that now names
  another context.
* No tag is allocated while anything holds it.
* At most one way hits.
* Every request gets at most one response, every outstanding request is in
  the pipeline or the miss table, and an attached miss always has a walk
  that will answer it.
* The port holds only ACTIVE tags.

What it leaves out
~~~~~~~~~~~~~~~~~~

Progress is not checked. A liveness property (every request answered, every
shootdown acknowledged) would have needed about 15 minutes on top of the
state search, so the model checks the structural invariants above instead, and the walk bound is left to
simulation and SymbiYosys. Also left out are the superpage array, the walk
caches and the G stage, more than one core or slice, range commands, the
fence livelock protection, the one-cycle stall for a walk response slot, and
PLRU (the victim is chosen freely). The window in which a finished walk stays
matchable only saves a second walk, because a fill replaces a matching way,
so the model cannot see it fail.

Cuts for run time
~~~~~~~~~~~~~~~~~

The model must finish within five minutes on two threads. It had 5,709,162
states with the design constants of the earlier engine and 1,653,340 before
its last cut, and it now has 336,240. We found the variables that split the
most states by dropping each from the stored states in turn and counting
what was left. The tag map, the walk, the core's context, the miss table and
the command waiting for the engine came out on top. Most of the cut changes
only how states are counted and leaves every behavior in. Two steps leave
behavior out. Each is a constant at the top of the file, and with both set
back the model has 641,473 states and passes as well.

These steps keep every behavior:

* The request IDs, the tags and the ways are scalarsets, so the verifier
  stores one state for all that differ only by a renaming. The design never
  uses the value of an ID, a local tag or a way, only whether two are equal,
  so every collision still has a stored state. For the reduction to be
  exact, no rule may prefer one value to another. A lookup takes the first
  free ID, and a fill the first invalid way, which is exact because two free
  IDs, or two invalid ways, are identical in the state. The walk context goes
  to the oldest waiting miss, as in the design, and each waiting miss records
  whether another one has waited longer. The victim of a fill into a full
  set, and the tag handed out when both tags are FREE, are inputs of the
  cycle. The tags and ways took the model from 1,653,340 states to 689,606.
* Fields that no rule reads in a state are undefined there or held at a
  fixed value, so that two states that differ only in them are one state:
  the command fields once the engine has started, the engine's mask once the
  probe is queued or the command retires, its retire and flush flags once
  used, the local tag and piece of a hit in cycle 3 (a hit holds no tag),
  the staleness of a walk read that will be dropped, the staleness of an
  entry under a RETIRED tag once no lookup in cycle 1 or 2 carries that tag,
  and the registered hold of a tag that is not RETIRED, because the map
  reads only a RETIRED tag's hold. With ``FLUSH_SWEPT_AT_DRAIN`` false a tag
  can be freed in its retirement cycle, so there every hold is kept. A read
  of an undefined field stops the run with an error, so a field undefined by
  mistake cannot pass unseen. The retired entries' staleness took the model
  to 641,473 states.
* Inputs that would give the same successor are offered once. A lookup
  request is an input only in a cycle in which the port would take it, and
  one boolean input picks both the victim and the new tag. The two never
  fall in one cycle, because no entry is valid while both tags are FREE, and
  the model asserts this. The verifier copies the state and evaluates the
  guard once for every combination of inputs, so this saves time without
  changing a state. One input for both choices, instead of one for each,
  took ``make model MODELS=pipeline`` from 26 s to 17 s in two runs on the
  same host.

These steps leave behavior out:

.. list-table::
   :header-rows: 1
   :widths: 18 12 40 30

   * - Constant
     - States after
     - What it leaves out
     - Test that covers it
   * - ``START_WAIT`` 0
     - 550,082
     - The engine takes the command in the cycle after the page-table edit,
       so the model never leaves a queued command waiting. Lookups, walks and
       fills between the edit and the start are left out beyond that one
       cycle. Every alignment of the start against the pipeline is still
       reached, because the edit can come in any cycle, and a copy made
       before the edit is as stale as one made after it.
     - ``tb-inval_on_leaf_return`` (edit and fence swept over the cycles
       around a leaf PTE return, the fence waiting a cycle or two for the
       engine), ``tb-hit_at_engine_start`` (hits from three cycles before the
       start to three after it)
   * - ``ASID_CONTEXTS`` 1
     - 336,240
     - ASID fences name only context 0, the context with the split page.
       Context 1 is still retired by eviction and by flush-all, and an ASID
       fence on context 0 reaches the same steps with a set B entry as well.
       What is left out is an ASID fence of a context that has no split
       page while the other context walks or hits.
     - ``tb-resolve_during_retire``, ``tb-hit_at_engine_start`` and
       ``tb-waiting_miss_after_asid_fence``, all with ASID fences on host
       contexts without a split page

Each state count above comes from a run of the verifier built with the
options of ``make model``. Three further cuts were tried on the model of
689,606 states and not kept. With ``HOLD_AFTER_FILL`` at 0 it grew to
796,662 states, because walks are freed and started again more often. One
request ID gave 177,011 states, but it leaves out two requests in flight and
every collision in the miss table. Dropping the VA fence on context 1 gave
543,187 states, but then a probe would never find an entry of its context,
because a walk of context 0 sets the split flag before its fill is written.

What we had to decide
~~~~~~~~~~~~~~~~~~~~~

We count a walk's data as stale when the page table was edited while its
read was outstanding, whenever the memory actually sampled it. That is the
worst case.

The hold masks are registered, so the map sees the holders of the previous
cycle. The model found no case in which that is too late, provided a flush
counts as a finished sweep only at its drain step. The model counts it in
the first drain cycle and the design when the engine completes, two cycles
later. Freeing later is safe, because nothing takes a RETIRED tag.

The drain length had to be worked out in cycles. A lookup accepted in the
cycle of a retirement or of the last probe clear still uses the old tag or
the old set, and its response is valid three cycles later. That response
may arrive in the same cycle as the L1 broadcast that covers it, because the
L1 installs it first (interface specification, L1 invalidation broadcast),
so the engine completes in the third cycle after the retirement or the last
probe clear. The model's acknowledge stands for the first cycle after that
completion, in which every response must already be fresh. A
``DRAIN_CYCLES`` of 3 is the design's drain, and 2 would complete a cycle
before that response.

The engine takes the retire decision in the start cycle and registers it,
and applies the scope one cycle later. The model folds the two cycles into
one step, which stands for the scope cycle. Its decision reads the split
flags as they were at the end of the previous cycle, which is the start
cycle, so they include a split reported in the start cycle, as the design's
decision does (``SPLIT_BYPASS`` false). A split reported in the scope cycle
itself is not counted, and the restart marks of that cycle
(``MARK_IN_SCOPE_CYCLE`` true) hold that walk's result back, so it sets no
split and writes no fill. The design takes its scope from the map of the
start cycle and leaves out a tag handed out in that cycle, while the model
scopes a cycle later and covers such a tag too. That tag has no entry, walk
or lookup from before the accept, so leaving it out hides nothing, and
covering it only retires or probes a fresh tag.

For the split race, the restart marks in the scope cycle are enough, and the
design has them. With the marks a cycle late as well, the model fails on the
no-stale assertion (see the counterexamples below). A split bypass into the
scope cycle alone was enough in a run made before the slice gained its input
registers (2,910,722 states without an error), and the earlier design with
both bypass and marks passed ``make model`` before the cut. Neither has been
run since.

Counterexamples
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Constant
     - Counterexample
     - Rule it led to
   * - ``DRAIN_CYCLES`` below 3
     - An ASID fence reaches its scope cycle in the cycle a lookup with the
       old tag is accepted. The lookup hits the old entry in cycle 2 and its
       response is valid in the cycle after the engine completes.
     - The engine completes in the third cycle after the retirement or the
       last probe clear, or later.
   * - ``RESOLVE_SKIPS_RETIRING``
     - A flush-all retires the tag that the port's resolve finds in the same
       cycle. The port loads a RETIRED tag, issues a lookup under it, and the
       tag is freed and allocated again while that lookup still holds it
       (plan review R3).
     - A port loads a resolved tag only if it is ACTIVE and not retiring in
       that cycle.
   * - ``LOOKUPS_HOLD_TAGS``
     - A lookup in cycles 1 to 3 carries a tag that is freed under it. Its
       miss reaches the table and the walk reads the key of a FREE tag, in
       hardware the key of whichever context got the tag next (plan review
       R4).
     - Lookups in cycles 1 and 2, and a miss in cycle 3, are tag holders.
   * - ``FLUSH_SWEPT_AT_DRAIN``
     - A flush-all frees its tags in its own cycle. A lookup accepted in that
       cycle holds one of them, but the registered hold mask does not show it
       yet, and the tag is allocated again.
     - A flush-all counts as a finished sweep only at its drain step.
   * - ``MARK_IN_SCOPE_CYCLE``
     - A VA fence for context 0 reaches its scope cycle in the cycle a walk
       of its second piece finishes. The decision did not see the split and
       chose to probe, and the walk is marked a cycle too late, so it fills
       the second piece with the old translation. The probe clears only the
       owning set, and a lookup of the second piece after the acknowledge
       hits (second plan review, the split race).
     - The retirement and the restart marks share the scope cycle, and the
       retire decision counts a split reported in the start cycle.

Each counterexample was found again on a copy of the model after the cut,
with one constant flipped and the options of ``make model``, two threads
included. The first failure the verifier reports can be an earlier symptom
of the same fault than the one described above. With two threads the number
of states searched before the failure changes a little from run to run.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - Constant flipped
     - First failure reported
     - States
     - Time
   * - ``DRAIN_CYCLES`` 2
     - stale translation after the acknowledge
     - 217,791
     - 15 s
   * - ``RESOLVE_SKIPS_RETIRING`` false
     - the port holds only ACTIVE tags
     - 25
     - 0 s
   * - ``LOOKUPS_HOLD_TAGS`` false
     - read of an undefined value, the key of a FREE tag read by a walk
     - 3,071
     - 0 s
   * - ``FLUSH_SWEPT_AT_DRAIN`` false
     - tag reused while still held
     - 225
     - 0 s
   * - ``MARK_IN_SCOPE_CYCLE`` false
     - stale translation after the acknowledge
     - 304,451
     - 18 s

Tests from the counterexamples
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 34 28 20

   * - Test
     - Stimulus
     - Expected
     - Make target
   * - Second reset in the restart
     - Reset the block while traffic runs, and again zero to eight cycles
       after its ``SYNC`` has gone out. Repeat with the remote side reset
       while the block waits for ``SYNC_ACK``.
     - No command is acknowledged before the other side applied it, the
       remote model applies commands in order between restarts, and both
       sides reach synced with nothing outstanding.
     - ``tb-reset_during_sync``
   * - Acknowledge against ``SYNC``
     - Let the remote cluster acknowledge one of two commands, then reset it
       one to four cycles later, with both flit directions slowed but the
       acknowledge path not.
     - The acknowledge retires the command before the remote ``SYNC`` is
       seen, and only the other command is sent again.
     - ``tb-link_ack_against_sync``
   * - Staggered resets
     - Reset one side, then the other 20 to 900 cycles later, so that the
       first ``SYNC`` lands in the other side's drain. Both orders, under
       traffic.
     - Both sides reach synced and all commands are acknowledged.
     - ``tb-link_staggered_resets``
   * - Crossing commands with full buffers
     - Both sides send commands back to back while the remote cluster holds
       its acknowledges, so that both outbound buffers fill.
     - Remote commands keep being applied and acknowledged, and every global
       command completes.
     - ``tb-link_crossing``
   * - Lookup on the retirement cycle
     - Issue an ASID fence and, in the cycles around the engine's start of
       it, lookups on the same context that hit.
     - The lookup's response is valid before the fence's acknowledge, and a
       lookup accepted after the acknowledge misses.
     - ``tb-resolve_during_retire``
   * - Resolve on the retirement cycle
     - Switch context so that the port resolves a tag in the cycle a
       flush-all (or an ASID fence) retires it, then issue lookups.
     - The port resolves again and gets a new tag, and no lookup accepted
       after the acknowledge hits an old entry.
     - ``tb-resolve_during_retire``
   * - Flush-all on back-to-back lookups
     - Flush-all in the cycle a lookup is accepted and in the cycles around
       it, with a context switch right after.
     - No tag is reused while a lookup or miss still carries it, and every
       miss is answered with its own context's translation.
     - ``tb-flush_on_back_to_back_lookups``
   * - Split race
     - VS-stage VA fence timed to land on the cycle a walk of a split guest
       superpage finishes, swept over offsets of a few cycles.
     - The tag is retired, and no piece of the superpage hits after the
       acknowledge.
     - ``tb-split_in_scope_cycle``, ``tb-split_scope_cycle_sweep``
