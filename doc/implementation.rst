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
     - 52,663
     - reduced: 8 superpage entries (30,678 cells), macros placed by hand
   * - ``abt_miss_table``
     - miss table and walk scheduler
     - 116,023
     - reduced: 4 IDs per core, 8 walk contexts (56,172 cells)
   * - ``abt_walker``
     - walk contexts and step pipeline
     - 40,358
     - full size
   * - ``abt_walk_cache_g``
     - G-stage walk cache, 64 entries
     - 46,760
     - full size
   * - ``abt_walk_cache_vs``
     - VS-stage walk cache, 64 entries
     - 34,949
     - full size
   * - ``abt_ltag_map``
     - local tag map
     - 28,842
     - full size, die at 35% for its 2,887 pins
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
     - 5,352
     - full size, die set by its 2,458 pins
   * - ``abt_xbar``
     - lookup crossbar
     - 2,847
     - full size, die set by its 819 pins
   * - ``abt_core_port``
     - one core port
     - 2,770
     - full size, die set by its 1,121 pins
   * - ``abt_xlink``
     - cross-cluster link
     - 2,533
     - full size
   * - ``abt_scrubber``
     - background scrubber
     - 603
     - full size

Cell counts are from the flow's synthesis of each unit alone, in the
first step of ``make pnr-<unit>``. The full-size slice is counted by
``make sta-abt_slice``, and the full-size miss table, with the 10,604 cells
of its age matrix, by ``make synth``. The slice and the core port are
instantiated eight times in the block, and the glue logic
of ``abt_top`` (the result routing from the slices to the core ports, the
miss registers between the slices and the miss table, and a few ORs)
belongs to no unit, so it is timed only by ``make synth``.

Two units do not fit at full size. At 116,000 cells the miss table needs
far more memory than the machine has (a 60,000-cell layout takes about
18 GB), so ``syn/config.mk`` lays it out with ``ABT_NID`` at 4 and
``ABT_NCTX`` at 8, set as defines through ``VERILOG_DEFINES``. That keeps every
structure of the table and halves its entry and context searches, so its
timing is somewhat optimistic against the full size.

Detailed routing of the full slice needs more memory than the build
machine has, because the router's memory grows with the wire it has routed.
We therefore lay the slice out with ``ABT_NSP`` at 8 instead of 32. The
superpage array is the one part of the slice that scales with a count and
holds no macro, and it makes up most of the difference (about 890 cells an
entry). All 16 macros, the way array and the lookup pipeline keep their full
size. The superpage match loses two levels of its OR tree, so the slice's
timing is a little optimistic on that path, while the paths to and from the
macros, which decide the lookup, are the same as at full size.

The macros are placed by hand (``syn/slice_macros.tcl``) on a 150 um square
die, because the macro placer puts them along the die edge, where they block
the IO pins and the router does not converge next to them. A fakeram7_128x64
has all its pins on one short side, so the macros stand in four columns
of four, turned so that two columns face each other across each of two logic
channels. Ways 0 to 3 share the left channel and ways 4 to 7 the right one.
The columns leave 8 um to the die edge and 8 um between the two inner
columns, and the rows leave 28 um at the top and the bottom for IO pins and
the lookup logic.

Units with many ports for their logic get a die sized by the pin count
rather than by the logic, so that the router can reach every pin. The tag
map gets less room for its 2,887 pins (0.15 um of edge a pin at 35%, a
112 um square), because its eviction pick, its key read, its resolve and
its sweep outputs each reduce over all 32 tags. On a die sized by the pins
(12%, 189 um square) the placer spreads that logic along every edge, and
the eviction pick misses setup after global routing on wire alone. At 25%
(131 um) the key read still missed setup by 2.8 ps after detailed routing
(``mr_ltag`` to ``mr_key``).

The IO placer puts a unit's pins where its own logic pulls them, which need
not be where the neighbouring unit sits in ``abt_top``. Left to the
placer, the walker's active mask input from the tag map and its split
report output land on opposite edges of the die, about 120 um apart, on a
path that crosses the walker in the same cycle (the mask arrives at 758 ps
and the report is due at 1,330 ps). ``syn/walker_pins.tcl`` therefore puts
the active mask, the restart marks, the slices' fill ready and the split
report on one edge, the left one, which faces the VS cache, the engine and
the tag map in the floorplan below.

The tag map passes the engine's retirement mask (``rt_mask``) to its
``ltag_active`` outputs in the same cycle, with 217 ps of the map's own, and
the scrubber's sweep mask (``sweep_mask``) to ``sweep_need`` with 232 ps.
``syn/ltag_map_pins.tcl`` places each tag's two pins of each mask side by
side. The retirement mask goes on the right edge, which faces the engine,
and the sweep mask, with ``flush_swept`` in the middle of its group, on the
right half of the bottom edge, which is nearest the scrubber and the
engine. Left to the IO placer, a tag's sweep pins sat far apart, and the
gate before the ``sweep_need`` output buffer drove the wire between them.

Floorplan
---------

Because every unit is laid out alone, ``abt_top`` is put together from hard
blocks, each with the die that its own layout gets from ``syn/config.mk``.
We place them in a block of about 740 um by 760 um, with the cores along the
bottom edge. Coordinates are in micrometres from the lower left corner.

::

    762 +-----------+-----------+-----------+-----------+
        |  slice 0  |  slice 1  |  slice 2  |  slice 3  |
    567 +-----------+-----------+-----------+-----------+
        |  slice 4  |  slice 5  |  slice 6  |  slice 7  |
    372 +-----------+--+--------+-+--------++--------+--+------+---+
        |   tag map    |  engine  |   VS   |  walker | G cache |PTE|
    183 +--+-----------+----------+-+------+-------+-+---------+-+-+
        |lk|      result merge      |     miss     |   command   |
    146 +--+--+-----+---+-----+-----+     table    |    unit     |
        | cp4 | cp5 |scr| cp6 | cp7 |              |             |
     73 +-----+-----+---+-----+-----+              |             |
        | cp0 | cp1 |xbr| cp2 | cp3 |              |             |
      0 +-----+-----+---+-----+-----+--------------+-------------+
        0                          348            531           703

The eight core ports and the crossbar form a cluster on the bottom edge,
because the core's request, the crossbar's grant and the request ready make
one loop in one cycle between the core's pins, a core port and the crossbar.
The crossbar sits in the middle of the cluster, with the scrubber, which
asks it for idle slots, just above it. The result merge of ``abt_top`` fills
the strip between the cluster and the row above, with the link at its left
end on the block edge. The miss table, which answers every core port, sits
next to the cluster, and the command unit takes the rest of the bottom edge
with the AXI4-Lite pins.

The tag map, the engine, the VS cache, the walker and the G cache stand in
one row above, in that order, so that the retirement paths cross at most one
neighbour and both walk caches abut the walker. The PTE port ends the row on
the right edge, where its AXI pins are. The slices fill the top in two rows
of four.

.. list-table::
   :header-rows: 1
   :widths: 26 14 22 38

   * - Unit
     - Die (um)
     - Lower left (um)
     - Die size from
   * - ``abt_core_port`` 0 to 3
     - 73 x 73
     - (0, 0), (73, 0), (202, 0), (275, 0)
     - 402 um² at 8%, set by the pins
   * - ``abt_core_port`` 4 to 7
     - 73 x 73
     - (0, 73), (73, 73), (202, 73), (275, 73)
     - as above
   * - ``abt_xbar``
     - 56 x 56
     - (146, 0)
     - 344 um² at 12%
   * - ``abt_scrubber``
     - 17 x 17
     - (166, 92)
     - 90 um² at 40%
   * - ``abt_xlink``
     - 33 x 33
     - (0, 148)
     - 374 um² at 40%
   * - result merge in ``abt_top``
     - 315 x 36
     - (33, 146)
     - strip left over by the cluster
   * - ``abt_miss_table``
     - 183 x 183
     - (348, 0)
     - about 13,100 um² at 40%, twice the reduced table (57,099 cells,
       6,534 um²) for its 114,890 cells
   * - ``abt_cmd_regs``
     - 172 x 172
     - (531, 0)
     - 2,012 um² at 7%, set by the pins
   * - ``abt_ltag_map``
     - 112 x 112
     - (0, 183)
     - 4,184 um² at 35%. The drawing, the positions and the wire lengths
       use a 189 um die (12%, set by the pins).
   * - ``abt_shootdown``
     - 139 x 139
     - (189, 183)
     - 753 um² at 4%, set by the pins
   * - ``abt_walk_cache_vs``
     - 112 x 112
     - (328, 183)
     - 4,821 um² at 40%
   * - ``abt_walker``
     - 122 x 122
     - (440, 183)
     - 5,796 um² at 40%
   * - ``abt_walk_cache_g``
     - 130 x 130
     - (562, 183)
     - 6,534 um² at 40%
   * - ``abt_pte_port``
     - 45 x 45
     - (692, 183)
     - 737 um² at 40%
   * - ``abt_slice`` 4 to 7
     - 150 x 195
     - (0, 372) to (450, 372)
     - the reduced layout's 150 um die, 45 um taller for the other
       24 superpage entries at the same density
   * - ``abt_slice`` 0 to 3
     - 150 x 195
     - (0, 567) to (450, 567)
     - as above

Areas are those of the flow's synthesis of each unit alone (``make
sta-<unit>``), and a die is the square that the unit's utilization in
``syn/config.mk`` gives, plus the flow's 1 um margin. The areas come from
earlier syntheses than the cell counts in Units, and the drawing and the
wire lengths below use them, so a unit's layout die can differ from the
table by a few micrometres. The full slice and the full miss table are not
synthesized for layout, so their dies are scaled from the reduced ones by
cell count. The pin-limited dies leave room that a block layout would fill
by giving those units long, thin dies along their neighbours, which would
shorten several wires below.

The walker's and the tag map's pins on the retirement path are placed by
hand (Units), the walker's on its left edge and the map's on its right edge,
which faces the engine. The IO placer puts every other pin where its unit's
logic pulls it, so the lengths below assume pins that face the neighbour,
which the unit layouts do not guarantee.

Wire between units
------------------

A net between two units leaves the driving unit's die at a pin on its edge
and enters the receiving unit's die at another, and the wire in between is
in neither unit's layout. We measured what such a wire costs with a small
design of our own, outside the project: seven pairs of flops, each pair
placed by hand at 5 to 1,200 um apart on a 1,240 um by 80 um die, taken
through the flow on ASAP7. Each row's wire delay is its data arrival at the
far flop less that of the 5 um row, at the slow corner (WC).

With placement parasitics, buffered by ``repair_design`` at a given longest
wire and with each layer's resistance and capacitance from the platform,
a route costs:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Layer
     - ps per 100 um at 600 um
     - ps per 100 um at 1,200 um
     - Buffer spacing
   * - M2
     - 91
     - 93
     - 150 um
   * - M3
     - 74
     - 75
     - 250 um
   * - M4
     - 67
     - 66
     - 250 um
   * - M5
     - 61
     - 62
     - 250 um
   * - M6
     - 51
     - 51
     - 250 um
   * - M7
     - 48
     - 47
     - 250 um
   * - the flow's signal wire estimate (``setRC.tcl``)
     - 75
     - 76
     - 100 um
   * - the same, unbuffered
     - 176
     - 323
     - none

In the flow's own place and route of the same design, with the long rows
buffered every 100 um before legalization (at 178 um or more, the
resizer reported, buffering only adds delay), the global router put the
rows on the horizontal layers M2 and M4, most of the wire on M2, and none
on M6. Timed with global-route parasitics, the rows from 200 um to 1,200 um
cost 94 ps per 100 um, close to M2 alone. We have no extracted figure,
because the detailed router needed more than 7 GB for this mostly empty die.

We adopt 75 ps per 100 um, which ``syn/constraint.sdc`` holds as
``wire_delay``. It is the cost of M3, so it holds only if the nets between
units are kept off M2 when the block is put together (a routing layer range
of M3 to M7 on those nets). Left to itself, the router takes M2 for them,
and at 94 ps per 100 um the splits on the longest wires (crossbar to the
far slices, slices to the result merge) would not fit. Note also that
``repair_design`` buffers a net only where it sees a long wire, and a unit
layout sees none on its ports, so the wire between two units must be
buffered in the block.

Each group of nets below runs between the units named, and its length is
the Manhattan distance from pin edge to pin edge: from the point of the
driving unit's die edge nearest the receiving unit's centre to the point of
the receiving unit's edge nearest the driving unit's centre, for the
farthest receiving instance (for example slice 3 for the crossbar). Centre
to centre distances are given for comparison. The allowance is the length
at 75 ps per 100 um, rounded up to 10 um first.

.. list-table::
   :header-rows: 1
   :widths: 34 26 12 12 16

   * - Nets
     - Between
     - Length (um)
     - Centres (um)
     - Allowance (ps)
   * - lookup request, grant
     - core ports, crossbar
     - 90
     - 219
     - 68
   * - lookup, slot grants, maintenance request
     - crossbar, slices
     - 760
     - 988
     - 570
   * - scrub request, urgency, grant
     - scrubber, crossbar
     - 40
     - 73
     - 30
   * - scrub set, mask, done
     - scrubber, slices
     - 730
     - 914
     - 548
   * - tag wait, sweep done
     - tag map, scrubber
     - 90
     - 256
     - 68
   * - results to the core ports
     - slices, result merge, core ports
     - 490 + 110
     - 835 + 282
     - 450
   * - results, fill done
     - slices, miss table
     - 590
     - 938
     - 443
   * - restart marks
     - engine, miss table and walker
     - 20, 120
     - 342, 251
     - 15, 90
   * - walk response, acknowledge
     - miss table, core ports
     - 320
     - 458
     - 240
   * - marks, active mask, split flags, retire
     - engine, tag map
     - 30
     - 189
     - 23
   * - active mask, split report, map read
     - tag map, walker
     - 290
     - 440
     - 218
   * - active mask, retire mask
     - tag map, slices
     - 460
     - 818
     - 345
   * - retire mask, tag resolve
     - tag map, core ports
     - 200
     - 458
     - 150
   * - split report
     - walker, engine
     - 120
     - 251
     - 90
   * - VS-cache clear
     - engine and tag map, VS cache
     - 20, 180
     - 139, 328
     - 15, 135
   * - walk start, walk done
     - miss table, walker
     - 70
     - 214
     - 53
   * - walk cache lookups, insertions
     - walker, VS cache and G cache
     - 10
     - 122, 130
     - 8
   * - fills, queue space
     - walker, slices
     - 560
     - 846
     - 420
   * - PTE returns, ready
     - PTE port, walker
     - 160
     - 252
     - 120
   * - fence handshake
     - core ports, engine
     - 230
     - 438
     - 173
   * - global command handshake
     - command unit, engine
     - 220
     - 525
     - 165
   * - remote command handshake
     - link, engine
     - 160
     - 330
     - 120
   * - protected tags
     - miss table, engine
     - 20
     - 342
     - 15
   * - fault events, context shadows
     - core ports, command unit
     - 500
     - 630
     - 375
   * - G-cache clears
     - engine, G cache
     - 240
     - 373
     - 180
   * - any other unit port
     - longest: walker to slices
     - 560
     - 846
     - 420

We worked the lengths out from the placement table above.

Budgets
-------

A net between two units is split at one time in the cycle, the split time.
The driving unit gets an output delay that makes it deliver by the split
time, and the receiving unit an input delay of the split time plus the wire
allowance of that net, so the two units and the wire together never take
more than the 2,500 ps cycle less the 50 ps uncertainty. Each split in
``syn/constraint.sdc`` names the length of its wire from the table above,
which ``split_cycle`` turns into picoseconds, and carries its reason. Block
ports keep the block's budget of 600 ps outside the block in each
direction. A unit port that no split names has a flop close behind it on at
least one side. Such ports split the cycle evenly around 560 um of wire,
the longest unnamed net in the floorplan (the fill payload from the walker
to the far slices), so the driving unit delivers by 1,015 ps and the
receiving unit gets the signal at 1,435 ps.

The split times come from the synthesized units timed alone before
placement (``make sta-<unit>``). Where a path crosses several units in one
cycle, each unit gets a share of what the cycle leaves after the wires, in
proportion to its own delay on the path, with a third added for placement.
For example, the fence handshake starts at the core request (600 ps after
the clock). The core port decodes it and raises the fence valid by 800 ps,
the engine gets it 173 ps later (230 um) and answers with its ready by
1,400 ps, and the core port gets the ready at 1,573 ps and has until
1,850 ps, the block's budget for the request ready.

Unit ports are timed against the clock as it reaches the unit's own flops
(the first register's clock pin), because the block's clock tree gives every
unit the same insertion delay. A unit is timed with its own clock tree built,
so the skew inside it is computed, and its hold uncertainty (20 ps) covers
only the skew between the trees of two units. The block's clock tree must
keep that skew within 20 ps. Every input assumes that its signal changes
no earlier than 50 ps after the clock, and every output must hold until
50 ps after the clock, the 20 ps hold uncertainty included. In SDC the hold
requirement at an output port is the hold uncertainty minus the port's
minimum delay, so unit outputs carry a minimum delay of -30 ps. The whole
block keeps the 50 ps uncertainty for both checks in ``make synth``, where
the clock is ideal, so its outputs carry a minimum delay of 0 ps and hold
for the same 50 ps that it assumes of its inputs.

There is one timing exception, from ``rst_n`` to the unit outputs that
another unit reads. In the cycle that the reset asserts such an output can
change late, but every flop it reaches is reset in that cycle (or holds
data that a reset valid bit qualifies). In the cycle that the reset is
released every flop still holds its reset value, so the output either keeps
its reset value or rises where no flop of another unit reads it. For
example, the slice's ``fill_ready`` rises then, and the walker reads it only
together with its own output valid, which is still low. The one output that
does reach another unit's flops in that cycle is the core port's
``fn_valid``, because a fence presented in the first cycle after reset goes
to the engine's pick registers (interface specification, Reset). It is left
out of the exception and timed from ``rst_n``. Outputs of the block stay
timed from the reset, because the link partner is not reset with the
block.

Paths that cross several units in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The splits are set by the paths that cross units and wires in one cycle.
The budget below is for the lookup pipeline in which the slice registers
what the crossbar sends in cycle 0, reads the SRAM from those registers in
cycle 1 and compares in cycle 2, when its result leaves the slice toward
the result merge and the miss table. It also assumes the core port's stall
comes from flops and the engine takes its retire decision into a register
at the start of a command. Times are in picoseconds after the clock.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Path
     - Budget
   * - core request, lookup valid, grant, request ready
     - core pins 600, core port to 980, wire 68, crossbar to 1,650,
       wire 68, core port to 1,850, core pins 600
   * - core request, fence valid, engine ready, request ready
     - core pins 600, core port to 800, wire 173, engine to 1,400,
       wire 173, core port to 1,850, core pins 600
   * - crossbar select, slice input registers
     - crossbar to 1,730, wire 570, slice 150
   * - slice compare, result merge, core port response register
     - slice to 1,030, wire 368, merge 569, wire 83, core port 400
   * - slice compare, miss registers in ``abt_top``, miss table
     - slice to 1,030, wire up to 443, register, then from the clock
       100, wire up to 443, miss table 1,907
   * - engine restart mark, miss table withdraw, core port walk response
       acknowledge, miss table response registers
     - engine to 340, wire 15, miss table to 1,050, wire 240, core port to
       1,620, wire 240, miss table 590
   * - engine mark, tag map active mask, walker split report, engine
       retire register
     - engine to 300, wire 23, tag map to 540, wire 218, walker to 1,330,
       wire 90, engine 1,030
   * - engine retire register, tag map retire mask, slices, core ports and
       VS cache
     - engine to 300, wire 23, tag map to 900, wire 345, slice 1,205
   * - tag map active mask, walker fill valid, slice fill queue
     - tag map to 540, wire 218, walker to 1,380, wire 420, slice 650
   * - walker step register, G-cache search, walker step
     - walker to 820, wire 8, G cache to 1,880, wire 8, walker 562
   * - walk start, walker, tag map read, walker
     - miss table to 400, wire 53, walker to 520, wire 218, tag map to
       1,400, wire 218, walker 832
   * - core port key, tag map search, core port
     - core port to 400, wire 150, tag map to 2,000, wire 150, core port
       300

The walker's split report lands on the engine's retire register, so the
retire mask does not wait for the walker. The core port's stall reads a
flop (``wr_pending``), so a restart mark never reaches the crossbar or the
slice SRAM address in its own cycle.

The miss registers in ``abt_top`` feed both the miss table and the slices'
hold masks, so they may sit at either end of the 590 um between them. The
slice therefore delivers its results by 1,030 ps for the core ports, and
the miss table takes them as flop outputs after the whole wire. Only
``make synth`` times the slice side of those registers.

The slice registers the compare key and the valid bits of the read set in
cycle 1, so ``res_xlate`` starts at a macro output and passes only the tag
compare and the hit select. Before placement it leaves at 820 ps, and
syntheses of the same compare logic with other changes in the slice give
745 to 820 ps (``make sta-abt_slice``). The core port gets 400 ps for its
response register (278 ps before placement, ``make sta-abt_core_port``).
The slice and the merge share the rest, each about a quarter over its
delay (820 ps and about 450 ps), so the result split is at 1,030 ps and the
merge gets 569 ps. The layout's reduced slice understates the superpage
search, so the full-size slice (32 superpage entries, 52,663 cells) is also
timed before placement with the same constraints (``make sta-abt_slice``
with ``VERILOG_DEFINES="-D ABT_FAKERAM"``). Its worst path has +89.8 ps, and
every output has at least +100.7 ps.

The G cache answers a lookup in the walker's step cycle. Its key arrives at
828 ps, and the hit and permissions are due at 1,880 ps, 70 ps before the
PPN and size (1,950 ps). The compare takes the page number field by field,
so an entry's size gates four field results (the bits inside 64 KiB, 2 MiB,
1 GiB and 512 GiB) that the entry keeps in flops. Each entry's valid match
drives the 51-bit select of the PPN, size and fields, so the hit and
permissions do not use it. An insertion writes its leaf into every free and
overlapped entry as well as the one it takes, and a live bit marks an entry
that holds a valid leaf or such a copy. We select the hit and permissions
from the live entries, which give the same answer as the valid ones (checker
assertions ``a_live_hit`` and ``a_live_perm``). ABC in the flow's synthesis
does not see the port budgets, and it saves area on every path until that
path is nearly as slow as the unit's longest one, which is an insertion. The
entry that an insertion takes is therefore picked as a one-hot vector from
per-group prefixes, with no encode and decode. Before placement the hit
has +436.7 ps, the permissions +470.7 ps, the size +459.0 ps and the
PPN +425.5 ps, and the unit's worst path, from the clear VMID to an entry's
page number, has +386.6 ps (``make sta-abt_walk_cache_g``, 46,760 cells).

The walk response handshake is a loop within one cycle. A restart mark from
the engine can withdraw the miss table's ``wr_valid``, the core port turns
``wr_valid`` into ``wr_ack`` with its own flops (the response slot is free
when no lookup is in cycle 2 and no fence answer waits), and the miss
table's response registers take ``wr_ack`` back. Before placement the
three unit shares take 382 ps (restart mask to ``wr_valid``, reduced miss
table), 184 ps (``wr_valid`` to ``wr_ack``) and 321 ps (``wr_ack`` to the
response registers, with setup), from ``make sta-abt_miss_table`` and
``make sta-abt_core_port``. With the engine's 355 ps and 480 ps of wire
that ends at 1,722 ps, 728 ps inside the cycle, so the split gives each
unit its delay plus about 80%. At 94 ps per 100 um (nets on M2) the loop
still has 602 ps left. The core port's stall reads ``wr_pending``, a flop
of the miss table, which arrives by 440 ps.

The engine's restart marks, retire mask and VS cache clear all leave from
one register, which it loads with the command's scope in the start cycle.
They do not pass the decode of its state, because that decode fans out to
32 outputs and missed the 340 ps restart-mark split when laid out. The
retire mask is due at 300 ps. Before placement the engine delivers it at
152 ps (``make sta-abt_shootdown``), and after 23 ps of wire the tag map has
217 ps until ``ltag_active`` is due at 540 ps. On its way there
``rt_mask`` passes one NOR gate with a register of the ACTIVE tags that no
eviction takes (``standing_reg``). Built from the active flops, that gate
was shared by synthesis with the map's acknowledge and eviction candidates,
which spread over the die, and it missed the share after routing.
The map's ``tag_wait`` is due at the scrubber at 300 ps, so it leaves from
a flop of its own (``wait_any_reg``, the OR of the next waiting ports)
rather than through an OR of the eight waiting-port flops, whose place
against the output pin decided whether it met the split.

Running a layout
----------------

``make pnr`` lays out every unit in turn, largest first, each in its own work
folder under ``$(BUILD)/pnr`` (or ``PNR_DIR``), and ``make pnr-<unit>`` lays
out one. ``PNR_CORES`` sets the flow's thread count (6 by default). A run
first empties its unit's folder, because the flow's make does not track
``rtl/abt_defs.vh`` or ``syn/config.mk``, and a step that crashed leaves
the log that marks it done, so a run resumed in place could be judged on an
earlier layout's reports. ``make synth`` and ``make sta-<unit>`` empty
their folders for the same reason. Each run
ends with ``syn/pnr_check.py``, which reads the unit's reports and fails on a
missing report, a missing figure or a line it cannot parse, on negative setup
or hold slack at either corner (a slack written as -0.0 counts as
negative), on any unrouted net and on any detailed-route violation. A hook in the flow's final report step writes the per-corner
figures, because the flow's own reports give the worst slack over both corners
only. ``make pnr-check`` prints the figures of every unit laid out so far.

Gate-level checks
-----------------

Both checks run on the netlist that ``make synth`` leaves (default build,
full size). The flow keeps 24 unit instances as modules of their own and
uniquifies each one, so the netlist holds eight slice modules and eight
core port modules. It flattens the PTE port, the scrubber and the link into
``abt_top``.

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
(``abt_slice_abt_top_g_slice_3__u_slice``). The flow also splits every
internal bus of ``abt_top`` into single bits (``\ws_ctx[0]``), while the
testbench follows the walks in flight through a few of those buses
(``dut.ws_ctx``), so the script puts each bus whose bits are all left
together again under its own name. Verilator's own hierarchical
mode (``--hierarchical`` with a ``hier_block`` line for each unit module)
makes the same split, and we tried it first, but it verilates every block
with the testbench's options and sources, and Verilator refuses a block
library that sees ``--timing`` and the testbench's delays.

``make gate-units`` runs the same test with unit netlists in place of their
RTL. ``GATE_UNIT_NETLISTS`` names the netlist files, each holding one module
named as in the RTL, such as the result of the flow's ``synth`` step with
``ABT_UNIT`` set, which ``make sta-<unit>`` leaves under
``$(BUILD)/synth-unit``. That target synthesizes the miss table and the slice
at the reduced sizes of their layouts, which the testbench cannot take, so
for a full-size netlist we give ``VERILOG_DEFINES="-D ABT_FAKERAM"`` on the
command line, which drops the size defines of ``syn/config.mk``. Every unit
without a netlist stays RTL. One core port
netlist stands in for all eight core ports, which are the same module. A
slice netlist holds one ``SLICE_ID`` (0 unless ``SYNTH_SLANG_ARGS`` sets
another), so ``GATE_SLICE_ID`` must name it. The build then puts a small
module in front of the slices that takes the netlist for that slice and the
RTL for the other seven, and it fails on a slice netlist without
``GATE_SLICE_ID``.

The table gives the gate-level runs. Times are wall times on an 8-core
machine that ran unit layouts beside them, and memory is the peak of the
largest single process. The whole netlist is that of ``make synth`` on
commit 7484cab, whose RTL is this tree's. The unit netlists were run on
commits d065142 and db93658. Of those netlists, only the core port's, the
crossbar's, the scrubber's, the PTE port's, the command unit's and the VS
cache's are of this tree's RTL. The slice, the link, the walker, the G
cache, the miss table, the tag map and the engine have changed since.

.. list-table::
   :header-rows: 1
   :widths: 16 34 26 12 12

   * - Target
     - Netlist
     - Result
     - Wall time
     - Peak memory
   * - ``make gate-reset``
     - ``make synth`` on 7484cab, 743,862 cells
     - pass: every control output known in reset and in 16 idle cycles,
       15 payload outputs X
     - 1.9 min
     - 7.6 GB
   * - ``make gate-test``
     - the same, split into its 24 unit libraries, three built at a time
     - ``tb-smoke`` passes: 48 responses (25 hits, 23 misses), 193 reads
     - 7 min
     - 3.7 GB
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
   * - ``make gate-units``
     - flow ``synth`` on db93658 of ``abt_walker`` alone, 41,712 cells
     - pass
     - 12 min
     - 0.72 GB
   * - ``make gate-units``
     - the same of ``abt_walk_cache_g``, 42,197 cells
     - pass
     - 22 min
     - 3.6 GB
   * - ``make gate-units``
     - the same of ``abt_miss_table`` at full size, 115,209 cells
     - pass
     - 17 min
     - 3.9 GB
   * - ``make gate-units``
     - the same of ``abt_core_port``, ``abt_ltag_map``, ``abt_shootdown``
       and ``abt_xbar``
     - pass
     - 10 min
     - 1.8 GB
   * - ``make gate-units``
     - the same of ``abt_slice`` at full size with ``SLICE_ID`` 0, 51,796
       cells, in place of slice 0
     - pass
     - 8 min
     - 0.96 GB
   * - ``make gate-units``
     - the same with ``SLICE_ID`` 7 (``SYNTH_SLANG_ARGS`` with
       ``-G SLICE_ID=7``), in place of slice 7
     - pass
     - 8 min
     - 0.96 GB
   * - ``make gate-units``
     - the same with ``SLICE_ID`` 1 to 6, one run for each, every netlist in
       place of its own slice
     - pass
     - 5 to 7 min each
     - 0.98 GB

To make sure that the netlist in place is the one that runs, we also ran
``make gate-units`` on a copy of the ``abt_core_port`` netlist with one
deliberate test fault: the AND gate behind ``m_rsp_valid`` was made an OR
gate. The copy was not kept. ``tb-smoke`` failed on it with responses in
reset (54,996 model errors), and it passed on the netlist as synthesized.
We did the same with the netlist of slice 0, in which the OA21 gate that
drives ``res_hit`` was made an AO21 gate, and ``tb-smoke`` failed with six
false hits, which also shows that the test reaches slice 0.

The whole-netlist run also checks the glue logic that the flow leaves in
``abt_top`` itself, where ``abt_pte_port``, ``abt_scrubber`` and
``abt_xlink`` sit too (the flow keeps them in no module of their own), and
the unit netlists working together.

Results
-------

Sign-off figures are those of ``make pnr-<unit>`` as ``syn/pnr_check.py``
prints them. Slack is the worst over all paths at the slow (WC) and fast
(BC) corners after detailed routing and extraction, and cells exclude
fillers and taps. Time and memory are the whole flow's, on an 8-core
machine that ran other layouts and builds beside it, so the hours say more
about the machine's load than about the unit. A run that was stopped and
resumed from its last finished step (the command unit's and the VS cache's)
counts only the steps that finished. Every layout below was made
with this tree's RTL, constraints and flow settings for its unit. The
scrubber, the PTE port, the crossbar, the link, the engine, the walker and
the miss table were laid out on commit d0e1fb3, the slice on commit
6449050, the command unit and the VS cache on commit edb1d28, the G cache
and the tag map on commit 7484cab, and the core port on commit 8c5a763.
Each of those commits has this tree's RTL, constraints and flow settings
for the unit. The flow gives the same figures for the same inputs: the
scrubber, the PTE port, the crossbar and the link gave the same figures on
d0e1fb3 as on earlier commits, and the G cache on 7484cab the same as on
6354e7a.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 8 8 8 6 8 7 7 6

   * - Make target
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
   * - ``make pnr-abt_scrubber``
     - 694
     - 99.6
     - 122.2
     - 17.7
     - 8.5
     - 0
     - 0
     - 0.48
     - 1.2
     - yes
   * - ``make pnr-abt_core_port``
     - 3,628
     - 5.5
     - 73.7
     - 28.0
     - 7.0
     - 0
     - 0
     - 0.08
     - 4.2
     - yes
   * - ``make pnr-abt_pte_port``
     - 5,166
     - 390.5
     - 579.6
     - 64.3
     - 6.5
     - 0
     - 0
     - 1.79
     - 3.3
     - yes
   * - ``make pnr-abt_xbar``
     - 3,503
     - 18.2
     - 341.2
     - 46.2
     - 32.2
     - 0
     - 0
     - 0.75
     - 2.7
     - yes
   * - ``make pnr-abt_xlink``
     - 2,735
     - 74.9
     - 295.6
     - 55.2
     - 9.0
     - 0
     - 0
     - 1.42
     - 3.2
     - yes
   * - ``make pnr-abt_shootdown``
     - 7,834
     - 27.4
     - 189.0
     - 64.6
     - 6.7
     - 0
     - 0
     - 0.87
     - 11.9
     - yes
   * - ``make pnr-abt_cmd_regs``
     - 18,396
     - 103.5
     - 234.6
     - 43.2
     - 10.2
     - 0
     - 0
     - 0.62
     - 13.8
     - yes
   * - ``make pnr-abt_walk_cache_vs``
     - 34,094
     - 46.1
     - 577.5
     - 70.6
     - 31.5
     - 0
     - 0
     - 1.77
     - 12.8
     - yes
   * - ``make pnr-abt_walker``
     - 38,480
     - 13.7
     - 43.0
     - 43.6
     - 5.2
     - 0
     - 0
     - 2.46
     - 14.0
     - yes
   * - ``make pnr-abt_walk_cache_g``
     - 43,066
     - 21.4
     - 477.4
     - 50.4
     - 30.9
     - 0
     - 0
     - 0.86
     - 17.4
     - yes
   * - ``make pnr-abt_ltag_map``
     - 31,909
     - 4.4
     - 142.0
     - 62.4
     - 20.0
     - 0
     - 0
     - 0.72
     - 13.3
     - yes
   * - ``make pnr-abt_slice`` (8 superpage entries)
     - 30,633
     - 34.3
     - 92.6
     - 16.2
     - 8.0
     - 0
     - 0
     - 2.11
     - 13.7
     - yes
   * - ``make pnr-abt_miss_table`` (reduced)
     - 54,790
     - 30.9
     - 120.5
     - 64.4
     - 3.5
     - 0
     - 0
     - 2.42
     - 17.7
     - yes

The walker's worst path is ``ws_ltag`` to ``mr_ltag``, a feed-through
between the tag map's walk start and its key read, the engine's is the
fence handshake from ``fn_valid`` to ``fn_ready``, and the miss table's
runs from its response valid flops to ``wr_pending``. The core port's worst
setup path runs from the crossbar's grant to ``s_req_ready``, and its
``fn_valid``, which is timed from ``rst_n`` (Budgets), has +59.0 ps
from the reset. The crossbar's worst setup path runs
from the lookup payload to the slices, which takes 1,712 ps of its
1,730 ps share.

At the fast corner the worst hold slack of most units is at an output
port. A flop's clock-to-output delay and the port buffer take about 58 ps
there, only a little more than the 50 ps that the output must hold plus the
skew to the unit's reference flop, and the flow's hold repair pads the
outputs that come out short. In the core port it adds one buffer on each of
five response outputs (``m_rsp_gpa[0]`` to ``[2]``, ``m_rsp_xlate[3]`` and
``m_rsp_kind[1]``), one on
``m_axi_araddr`` in the PTE port and one on the scrubber's
``scr_urgent``, which passes ``tag_wait`` straight through.

The tag map's worst path is its key read, from ``mr_ltag`` to ``mr_key``,
which decodes the tag, fans the pick out to every key bit of that tag and
ORs 32 keys down to the output, across the die and back in 662 ps. Its
resolve, from ``rv_key`` through the port select and the key compare to
``rv_ltag``, comes within a few picoseconds of it. Detailed routing costs
these long paths 17 to 28 ps against the estimate after global routing, so
the map's setup repair aims 40 ps above zero, and the layout reached
+33.2 ps after global routing and +4.4 ps after detailed routing.

The slice's result path (``cmp_tag`` to ``res_xlate``) lost 20.6 ps
between global and detailed routing in a layout with a setup repair margin
of zero, where it missed the result split by 16.2 ps. ``syn/config.mk``
therefore gives the slice a margin of 40 ps, which left +32.0 ps after
global routing and +34.3 ps after detailed routing. The G cache lost
18.8 ps the same way with a zero margin, from ``clr_vmid`` through the
insertion's clear check to the write enables of every entry's PPN, and
missed setup by 18.6 ps. With a margin of 40 ps it reached +29.6 ps after
global routing and +21.4 ps after detailed routing.

The detailed router's memory grows with the wire it has routed (roughly
30 MB a millimetre of global route) and with the die, so the walker, the
slice and the VS cache each take 13 to 15 GB, the reduced miss table
18 GB, and even the engine's pin-sized die takes 12 GB. On a 24 GB machine these
units are routed one at a time, with only small jobs beside them.

Before placement, each unit as it goes to layout is synthesized alone by
the flow and timed with ``syn/sta.tcl`` against the current constraints
(``make sta-<unit>``). No setup path of these units fails there, and the walk
response loop (Paths that cross several units in one cycle) has 728 ps to
share. The hold figures are those of an ideal clock. The failing ones (at
the miss table's ``wr_id``, the engine's ``prb_mask`` and the walker's
``fill_vpn`` outputs) are repaired by the flow after clock tree synthesis,
and the core port's, the crossbar's and the slice's were taken with an
earlier output minimum delay, so they are left out, as is the G cache's,
which was not taken. The walker's row was taken with the G cache's answer
due at 1,850 ps (Walker timing).

.. list-table::
   :header-rows: 1
   :widths: 30 18 36 16

   * - Make target
     - Worst setup WC
     - At
     - Worst hold BC
   * - ``make sta-abt_core_port``
     - +60.1
     - ``s_req_ready`` (block budgets)
     - not taken
   * - ``make sta-abt_walker``
     - +45.6
     - ``mr_ltag``, which is ``ws_ltag`` passed through (walker flops +239.3)
     - -6.4
   * - ``make sta-abt_walk_cache_g``
     - +386.6
     - ``clr_vmid`` to an entry's page number (``lk_hit`` +436.7,
       ``lk_perm`` +470.7)
     - not taken
   * - ``make sta-abt_miss_table`` (reduced)
     - +63.2
     - ``wr_pending``
     - -6.4
   * - ``make sta-abt_shootdown``
     - +59.4
     - ``rt_valid`` (``rt_mask`` +148.0)
     - -6.4
   * - ``make sta-abt_ltag_map``
     - +118.1
     - ``tag_wait`` (``ltag_active`` +150.5, ``mr_key`` +314.2)
     - +5.6
   * - ``make sta-abt_xbar``
     - +146.4
     - ``lk_grant``
     - not taken
   * - ``make sta-abt_slice`` (8 superpage entries)
     - +89.8
     - maintenance grant to ``refused_reg``
     - not taken

With the slice's result at 820 ps, the path from the slice compare through
the result merge to the core port's response register takes 1,999 ps
before placement with its wire allowances. That leaves 451 ps for
placement, 29% of the units' 1,548 ps, a little short of the third that the
other budgets allow.

Walker timing
~~~~~~~~~~~~~

The G cache's hit and permissions (``gc_lk_hit``, ``gc_lk_perm``) reach the
walker at 1,888 ps with their wire, and its size and PPN (``gc_lk_size``,
``gc_lk_ppn``) at 1,958 ps. If the answer fanned out to the held results of
all sixteen contexts, the read queue's count, the VS-cache insert and the
output register, placement would buffer each of those fan-outs, and in a
layout of such a walker nine of the ten worst endpoints after global routing
started at the answer. The walker therefore keeps the answer to a few flops:

* The step builds every outcome of a G-cache lookup from its registers, and
  the answer only picks one of them.
* A write-back register takes the step's next position and result, and
  writes them into the context in the next cycle. In that cycle the output
  register reads its result fields from it, and a waiting result that the
  output register picks then is read from it too. The context waits that
  cycle in ``CTX_BACK``, which stands for the state that the write-back
  register records.
* A PTE read enters the read queue through a stage register, which goes
  straight to ``rd_*`` while the queue is empty, so a read leaves in the
  cycle after its step.
* The drop flag of the stepping context is kept in a flop beside it, so the
  G-cache key (``gc_lk_gpn``) does not wait for a 16-way select on
  ``step_ctx_reg``.
* The select stage reads the chosen context through an AND-OR over a
  one-hot select.

Before placement, each group of endpoints has the worst slack below
(``make sta-abt_walker``).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Endpoints
     - Worst slack (ps)
   * - read queue count
     - +710.8, stage register +272.0
   * - context states
     - +497.3
   * - held results of the contexts (``ctx_xlate_reg``, ``ctx_gpa_reg``)
     - +2,004.5, write-back register +260.8
   * - output register result (``fill_xlate``, ``wd_gpa``)
     - +982.9
   * - VS-cache insert
     - +239.3
   * - step registers
     - +348.6
   * - ``gc_lk_gpn`` output
     - +350.0
   * - all walker flops
     - +239.3

The unit's worst endpoint is ``mr_ltag`` at +45.6 ps, a feed-through of
``ws_ltag`` between the 453 ps input and 520 ps output budgets, which no
walker logic touches. The walker has 7,684 flops and 40,358 cells in the
same synthesis.

Because the answer reaches only a few flops, the G cache's hit and
permissions can be due at 1,880 ps (Budgets). The figures above were taken
with the answer due at 1,850 ps, so under the 1,880 ps split the paths from
the G cache's answer have 30 ps less than the table shows.
