Aberlour-TLB implementation
===========================

The block is about 740,000 cells on ASAP7, most of them in the flop arrays
of the slices, the miss table and the walk caches. One layout of that size
cannot be routed on our build machines, so we lay it out unit by unit with
the stock OpenROAD flow, from one flow configuration (``syn/config.mk``) and
one constraint file (``syn/constraint.sdc``). The whole block is still
synthesized and timed before placement by ``make synth``.

Units
-----

``abt_top`` instantiates each unit module on its own, and we lay out each
module alone (``ABT_UNIT`` selects it as the flow's design). Groups such as
the walker with its two walk caches would need a wrapper that exists only for
layout and repeats the top-level wiring, and the biggest groups would not fit
in memory. Instead, every port between two units gets a share of the cycle
in the constraints (see Budgets below), so a unit that meets its own
constraints meets its part of every path that crosses it.

.. list-table::
   :header-rows: 1
   :widths: 22 38 12 28

   * - Unit
     - Contents
     - Cells
     - Layout
   * - ``abt_slice``
     - one slice: 16 fakeram7_128x64 macros, superpage array, pipeline
     - 51,694
     - reduced: 8 superpage entries (30,200 cells), macros placed by hand
   * - ``abt_miss_table``
     - miss table and walk scheduler
     - 114,890
     - reduced: 4 IDs per core, 8 walk contexts (57,099 cells)
   * - ``abt_walker``
     - walk contexts and step pipeline
     - 42,271
     - full size
   * - ``abt_walk_cache_g``
     - G-stage walk cache, 64 entries
     - 42,197
     - full size
   * - ``abt_walk_cache_vs``
     - VS-stage walk cache, 64 entries
     - 34,949
     - full size
   * - ``abt_ltag_map``
     - local tag map
     - 28,624
     - full size, die set by its 2,887 pins
   * - ``abt_cmd_regs``
     - command queue, shadows, fault records
     - 16,288
     - full size, die set by its 2,647 pins
   * - ``abt_pte_port``
     - AXI4 PTE fetch port
     - 5,079
     - full size
   * - ``abt_shootdown``
     - invalidation engine
     - 3,685
     - full size, die set by its 2,458 pins
   * - ``abt_xbar``
     - lookup crossbar
     - 2,847
     - full size, die set by its 819 pins
   * - ``abt_core_port``
     - one core port
     - 2,831
     - full size, die set by its 1,121 pins
   * - ``abt_xlink``
     - cross-cluster link
     - 2,556
     - full size
   * - ``abt_scrubber``
     - background scrubber
     - 613
     - full size

Cell counts are from the flow's synthesis of each unit alone. The slice and
the core port are instantiated eight times in the block, and the glue logic
of ``abt_top`` (the result routing from the slices to the core ports and a
few ORs) belongs to no unit, so it is timed only by ``make synth``.

Two units do not fit at full size. At 115,000 cells the miss table needs
far more memory than the machine has (a 60,000-cell layout takes about
18 GB), so ``syn/config.mk`` lays it out with ``ABT_NID`` at 4 and
``ABT_NCTX`` at 8, set as defines through ``VERILOG_DEFINES``. That keeps every
structure of the table and halves its entry and context searches, so its
timing is somewhat optimistic against the full size.

The full slice (51,694 cells) was killed at 24 GB in the first pass of
detailed routing, with 23,132 violations left. Its router memory grows with
the wire it has routed, so we lay it out with ``ABT_NSP`` at 8 instead of 32.
The superpage array is the one part of the slice that scales with a count
and holds no macro, and it makes up most of the difference (about 890 cells
an entry). All 16 macros, the way array and the lookup pipeline stay as
they are. The superpage match loses two levels of its OR tree, so the
slice's timing is a little optimistic on that path, while the paths to and
from the macros, which decide the lookup, are unchanged.

The macros are placed by hand (``syn/slice_macros.tcl``) on a 150 um square
die. The macro placer had put them along the die edge, where they blocked
the IO pins, and the router did not converge next to them. A fakeram7_128x64
has all its pins on one short side, so the macros now stand in four columns
of four, turned so that two columns face each other across each of two logic
channels. Ways 0 to 3 share the left channel and ways 4 to 7 the right one.
The columns leave 8 um to the die edge and 8 um between the two inner
columns, and the rows leave 28 um at the top and the bottom for IO pins and
the lookup logic.

Units with many ports for their logic get a die sized by the pin count
rather than by the logic, so that the router can reach every pin.

The IO placer puts a unit's pins where its own logic pulls them, which need
not be where the neighbouring unit sits in ``abt_top``. In the walker's
first layout the active mask from the tag map came in on one edge and the
split report left from the far edge, about 120 um of wire on a path that
has 490 ps in the walker. ``syn/walker_pins.tcl`` therefore puts the active
mask, the restart marks, the slices' fill ready and the split report on one
edge, facing the tag map and the engine.

Budgets
-------

A port between two units is split at one time in the cycle, the same for
both units. The driving unit gets an output delay that makes it deliver by
that time, and the receiving unit an input delay of that time, so the two
together never take more than the 2,500 ps cycle less the 50 ps uncertainty.
Block ports keep the block's budget of 600 ps outside the block in each
direction, and a port with a flop close behind it on at least one side meets
the other unit at mid-cycle (1,225 ps).

The split times come from a timing run of the synthesized units stitched
together as in ``abt_top``, before placement. Where a path crosses several
units, each unit gets a share of that path's slack in proportion to its own
delay on it. For example, the lookup path starts at the core request (600 ps
after the clock), leaves the core port for the crossbar at 1,010 ps and
reaches the slice at 1,620 ps, which leaves the slice 830 ps to the SRAM
address. Each split in ``syn/constraint.sdc`` carries its reason.

Layouts then moved a few splits between the two units on a net, where one
side came out short and the other had time to spare. The two shares still
add up to the cycle. The crossbar missed setup on the lookup payload and the
grant by up to 11 ps after global routing, so three moves were made:

- The grant reaches the core port at 1,630 ps instead of 1,610 ps. The core
  port had 44 ps to spare from the grant to its request ready.
- Only the valid, the scrub grant and the set bits of the page number
  (bits 3 to 9) reach the slice's SRAM address. They meet the slice at
  1,620 ps instead of 1,600 ps, because the placed slice had more than
  250 ps to spare from them to its macros.
- The rest of the lookup payload only loads the slice's cycle-1 registers
  and meets the slice at 2,050 ps.

Timed again with these splits, the crossbar's global-route database has
14 ps of setup slack left, where it had -9 ps before. No crossbar layout
has yet been run with them.

Unit ports are timed against the clock as it reaches the unit's own flops
(the first register's clock pin), because the block's clock tree gives every
unit the same insertion delay. A unit is timed with its own clock tree built,
so the skew inside it is computed, and its hold uncertainty (20 ps) covers
only the skew between the trees of two units. The block's clock tree must
keep that skew within 20 ps. The minimum delays are 50 ps on inputs and
30 ps on outputs, and the 20 ps hold uncertainty on the output side
guarantees the input side's 50 ps. The whole block keeps the 50 ps
uncertainty for both checks in ``make synth``, where the clock is ideal.

There is one timing exception. An output that another unit reads and that
is gated by the reset can change late only in the cycle the reset asserts,
and every flop it reaches is reset in that cycle (or holds data that a reset
valid bit qualifies), so the path from ``rst_n`` to such an output is false.
Outputs of the block stay timed from the reset, because the link partner is
not reset with the block.

Paths that cross several units in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four paths set most splits. Their slack in the stitched run before placement
was:

.. list-table::
   :header-rows: 1
   :widths: 60 15 25

   * - Path
     - Slack
     - Units
   * - walker context select, G-cache search, walker step
     - 60 ps
     - walker, G cache
   * - restart mark, miss table response cancel, core port stall, crossbar,
       slice SRAM address
     - 236 ps
     - shootdown, miss table, core port, crossbar, slice
   * - restart mark, tag map active mask, walker split report, engine
       retirement, tag map retire mask, VS-cache clear
     - 253 ps
     - shootdown, tag map, walker, tag map, VS cache
   * - walker context select, VS-cache search, walker step
     - 259 ps
     - walker, VS cache

The first and the last are fixed in the walker. Its select stage now copies
the chosen context into step registers, so both cache keys leave flops, and
the G-cache path gained about 430 ps. The walk takes the same cycles, because
no context is written in the cycle it is selected except by the walk start,
whose key the copy takes from the ports. The walker also keeps its output
tag one-hot, which turns the mark and active checks on the retirement path
into an AND-OR tree. The other two paths still cross four or five units in
one cycle with a few tens of picoseconds for each.

Running a layout
----------------

``make pnr`` lays out every unit in turn, largest first, each in its own work
folder under ``$(BUILD)/pnr`` (or ``PNR_DIR``), and ``make pnr-<unit>`` lays
out one. ``PNR_CORES`` sets the flow's thread count (6 by default). Each run
ends with ``syn/pnr_check.py``, which reads the unit's reports and fails on a
missing report, a missing figure or a line it cannot parse, on negative setup
or hold slack at either corner, on any unrouted net and on any detailed-route
violation. A hook in the flow's final report step writes the per-corner
figures, because the flow's own reports give the worst slack over both corners
only. ``make pnr-check`` prints the figures of every unit laid out so far.

Gate-level checks
-----------------

Both checks run on the netlist that ``make synth`` leaves (default build,
full size). The flow keeps every unit above 2,000 cells as a module of its
own and uniquifies each instance, so the netlist holds eight slice modules
and eight core port modules.

``make gate-reset`` starts the netlist from X in Icarus with the PDK's cell
models (the ``*RVT*.v`` and ``empty.v`` files) and our fakeram model. Reset
is held for four cycles with every valid input low, every ready input high
and every payload input at X, and then the block idles for 16 cycles. The
testbench prints every output of ``abt_top`` after each clock edge in reset
and in each idle cycle, and ``dv/gate/reset_check.sh`` judges that log
against the output list of the ``abt_top`` that was simulated.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Outputs
     - Rule
   * - valids, readies, ``irq``
     - known in every checked cycle, and low while reset is held
   * - fixed AXI read fields, AXI-Lite ``bresp`` and ``rresp``, and any
       output not named below
     - known in every checked cycle
   * - core response fields other than the valid, L1 invalidation fields,
       ``m_axi_arid``, ``m_axi_araddr``, ``s_axil_rdata``, link data and
       acknowledge tag
     - may be X, because a valid qualifies them, and are listed

The check also fails on a build or simulation error, on an output that is
missing from the log in any checked cycle, and on a line it cannot parse.
To make sure it cannot pass vacuously, we ran it on a copy of the netlist in
which the flop behind ``m_xlink_valid`` feeds its own input, so that it
never leaves X, and the check failed in every idle cycle.

``make gate-test`` runs one top-level test (``smoke`` unless ``GATE_TEST``
says otherwise) on the netlist in Verilator, with the top-level testbench
unchanged. Verilator cannot read the PDK's flop models, which are UDP tables,
so ``dv/gate/abt_gate_cells.v`` stands in for the flops that synthesis uses,
with two-state behaviour and random initial values. The SVA checkers are left
out because they bind to RTL signals.

Verilator 5.052 cannot take the netlist in one piece. Before its inlining
step inlines anything, it decides for every cell instance whether to inline
it, and each decision counts the instances of that cell's module by walking a
list. The step therefore takes time in proportion to the sum, over the cell
types, of the square of each type's instance count, on one thread. On a unit
netlist it is already the longest step of the verilation, and on the whole
netlist it had not finished after 38 minutes (7.0 GB). Turning inlining off
(``-fno-inline``) only moves the cost into scope building and linking, which
were no faster on the miss table netlist.

So ``dv/gate/build_blocks.sh`` splits the netlist along the units. Every unit
module that the flow keeps under ``abt_top`` is verilated as a library of its own (``--lib-create``) and compiled without
optimization, ``GATE_JOBS`` of them at a time (three by default). The
testbench is then verilated with the netlist's ``abt_top`` and the wrapper
module that Verilator writes for each library, so the inlining step sees the
cells of one unit at a time. The flow names each uniquified module after its
instance path (``\abt_slice$abt_top.g_slice[3].u_slice``), which cannot name
a C++ class, so the script first renames each one to a plain identifier
(``abt_slice_abt_top_g_slice_3__u_slice``). Verilator's own hierarchical
mode (``--hierarchical`` with a ``hier_block`` line for each unit module)
makes the same split, and we tried it first, but it verilates every block
with the testbench's options and sources, and Verilator refuses a block
library that sees ``--timing`` and the testbench's delays.

``make gate-units`` runs the same test with unit netlists in place of their
RTL. ``GATE_UNIT_NETLISTS`` names the netlist files, each holding one module
named as in the RTL, such as the result of the flow's ``synth`` step with
``ABT_UNIT`` set. Every unit without a netlist stays RTL. One core port
netlist stands in for all eight core ports, which are the same module. The
slices cannot be checked this way, because their eight netlists differ in
``SLICE_ID``.

The table gives every gate-level run so far. Times are wall times on an
8-core machine that was fully loaded with other jobs, and memory is the peak
of the largest single process. Tree 4789e4e is the one before the engine's
start-cycle compare, and d065142 is this RTL.

.. list-table::
   :header-rows: 1
   :widths: 16 34 26 12 12

   * - Target
     - Netlist
     - Result
     - Wall time
     - Peak memory
   * - ``make gate-reset``
     - ``make synth`` on 4789e4e, 735,855 cells
     - pass: every control output known in reset and in 16 idle cycles,
       15 payload outputs X
     - 6.4 min
     - 7.4 GB
   * - ``make gate-test``
     - the same, verilated in one piece
     - not passed: Verilator was stopped in its inlining step before it had
       written any C++
     - 38 min
     - 7.0 GB
   * - ``make gate-test``
     - ``make synth`` on d065142, split into unit libraries
     - not run, because that ``make synth`` had not finished
     -
     -
   * - ``make gate-units``
     - flow ``synth`` on d065142 of ``abt_xlink``, ``abt_scrubber``,
       ``abt_core_port`` and ``abt_xbar``, each alone
     - pass
     - 20 min
     - 0.45 GB
   * - ``make gate-units``
     - the same of ``abt_shootdown``, ``abt_pte_port`` and ``abt_cmd_regs``
     - pass
     - 33 min
     - 0.45 GB
   * - ``make gate-units``
     - the same of ``abt_ltag_map`` and ``abt_walk_cache_vs``
     - pass
     - 17 min
     - 2.2 GB

To make sure that the netlist in place is the one that runs, we also ran
``make gate-units`` on a copy of the ``abt_core_port`` netlist with one
deliberate test fault: the AND gate behind ``m_rsp_valid`` was made an OR
gate. The copy was not kept. ``tb-smoke`` failed on it with responses in
reset (54,996 model errors), and it passed on the netlist as synthesized.

No netlist of ``abt_slice``, ``abt_miss_table``, ``abt_walker`` or
``abt_walk_cache_g`` has been through a Verilator test yet. The slices need
the whole netlist, and the flow runs of the other three were stopped before
they finished, for lack of time. The peak memory of a unit run comes from
compiling the largest unit library, so a whole netlist with three jobs at a
time may need several times that.

Results
-------

Sign-off figures are those of ``make pnr-<unit>`` as ``syn/pnr_check.py``
prints them. Slack is the worst over all paths at the slow (WC) and fast
(BC) corners after detailed routing and extraction, cells exclude fillers
and taps, and time and memory are the whole flow's on an 8-core machine
shared with other jobs. Three small units have passed, each with an earlier
tree and an earlier constraint set. The current splits have not been
through a complete layout of them yet.

.. list-table::
   :header-rows: 1
   :widths: 18 9 9 9 9 9 7 9 8 8 5

   * - Unit
     - Cells
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - DRC
     - Unrouted
     - Hours
     - Peak GB
     - Pass
   * - ``abt_xlink``
     - 2,685
     - 120.8
     - 303.8
     - 43.5
     - 30.3
     - 0
     - 0
     - 0.26
     - 2.6
     - yes
   * - ``abt_core_port``
     - 4,507
     - 1.2
     - 94.8
     - 38.0
     - 12.6
     - 0
     - 0
     - 0.71
     - 4.6
     - yes
   * - ``abt_scrubber``
     - 863
     - 51.5
     - 78.1
     - 40.0
     - 18.9
     - 0
     - 0
     - 0.13
     - 1.7
     - yes

The larger units have only reached global routing with the current
configuration. Their worst setup slack at the slow corner, from the flow's
own reports with estimated parasitics, is:

.. list-table::
   :header-rows: 1
   :widths: 24 16 16 44

   * - Unit
     - After clock tree
     - After global route
     - Worst path
   * - ``abt_slice`` (8 superpage entries)
     - 161.7
     - 132.7
     - none failing
   * - ``abt_miss_table`` (reduced)
     - 35.5
     - 27.9
     - none failing
   * - ``abt_walker``, pins placed by the IO placer
     - -20.7
     - -24.5
     - active mask to split report
   * - ``abt_walker``, retirement pins together
     - 3.1
     - 0.4
     - none failing
   * - ``abt_xbar``, one split for the whole payload
     - -2.5
     - -8.9
     - lookup payload to the slices
   * - ``abt_core_port``
     - -12.7
     - -13.6
     - walk response valid to lookup valid (180 ps in the unit)

The first walker row and the crossbar row are from layouts made before the
pin and split changes above. No unit has yet passed with the current flow
configuration and constraints.

The slice's first detailed routing pass was stopped by the machine running
out of memory at 8.1 GB, about a fifth of the way through, while other jobs
held most of the memory. The detailed router's memory grows with the wire it
has routed (roughly 30 MB a millimetre of global route), so the slice
(365 mm) and the reduced miss table (486 mm) each need 11 to 15 GB, and
they can only be routed one at a time on a quiet machine.
