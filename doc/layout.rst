Layout
======

Each unit is synthesized on its own and then placed and routed by the stock
OpenROAD flow scripts on the ASAP7 platform at 533 MHz (1876 ps). Every block
is timed at the slow corner (WC: SS, 0.63 V, 100 C) and the fast corner (BC:
FF, 0.77 V, 25 C) after extraction of the routed wires. A block passes when
every net is routed, the router reports no DRC violation, neither corner
has a negative setup or hold slack, and its routed netlist is proved equal
to its RTL.

Running the layout
------------------

You synthesize, lay out and prove every block, two at a time, and then
report them all:

.. code-block:: sh

    make pnr

You can run one block with ``make pnr-<block>``, for example
``make pnr-mgw_sabm``. The flow needs ``FLOW_HOME`` to point at
OpenROAD-flow-scripts. Each run takes the RTL of the commit in
``PNR_COMMIT`` (default ``HEAD``) with ``git archive``, so changes that are
not committed are never laid out, and the commit is recorded with the block.
Each block is run from scratch. The tools behind each step are listed in
``tools/README.rst``.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``PNR_JOBS``
     - 2
     - Blocks laid out at once
   * - ``PNR_CORES``
     - cores / ``PNR_JOBS``
     - Threads of each layout (``NUM_CORES`` of the flow)
   * - ``PNR_PERIOD``
     - 1876
     - Clock period in ps
   * - ``PNR_COMMIT``
     - ``HEAD``
     - Commit whose RTL is laid out
   * - ``PNR_KEEP_STAGES``
     - 0
     - 1 keeps the stage databases of each block

A block's folder, ``$(BUILD)/<block>/``, contains the following files.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``block.txt``
     - Block, top, parameters, RTL commit, file list, netlist path and clock
       period
   * - ``rtl.f``, ``src/``
     - File list and RTL sources of the commit
   * - ``synth/``
     - Synthesized netlist and synthesis reports
   * - ``results/asap7/<block>/base/6_final.v``
     - Routed netlist, without fill and tap cells
   * - ``results/asap7/<block>/base/6_final.gds``
     - Merged layout
   * - ``reports/asap7/<block>/base/6_figures.rpt``
     - Slack per corner, unrouted nets, cells and area
   * - ``logs/asap7/<block>/base/``
     - Log of every step
   * - ``flow.log``
     - Output of the whole flow
   * - ``equiv-routed-<block>/``
     - Proof of the routed netlist against the RTL, with its verdict in
       ``result.tsv``

After the flow, each block proves its routed netlist equal to the RTL it was
laid out from, as ``make equiv-routed-<block>`` does (``verification.rst``).
``scripts/pnr_report.py`` then prints one line per block with its slacks,
unrouted nets, DRC count, cells, area, clock and proof. A block fails on a
negative worst or total setup or hold slack at either corner (a slack of
-0.0 included), a failing path, an unrouted net, a DRC violation, a clock
period other than 1876 ps, or a proof that is missing, is not a proof, or
belongs to another block, parameter set or commit. It also fails on a
missing report, section or figure, a line it cannot parse and a figure given
twice. ``make pnr``
ends with the report over every block of the list, and ``make pnr-report``
runs it alone on the blocks of the build folder, so a block that has no
report fails either way. Once the proof has run, a block keeps its final
database, netlist, layout, logs and reports, and the stage databases before
them are removed, because the whole store's stages take about 15 GB. Set
``PNR_KEEP_STAGES=1`` to keep them.

Settings
--------

All blocks share ``syn/pnr/config.mk`` and ``syn/pnr/constraints.sdc``. The
core is sized for 40% utilization with a placement density of 0.60, and pins
may take every routing track, because most units have far more ports than
their area would carry. Blocks with several thousand ports (the ingress,
the bank column, lane end, RAM banks and hard frame store, and the
demapper's input and output stages) also place pins on M6 and M7. Blocks
with RAM macros read the ``fakeram7_64x256`` LEF and Liberty files, with a
macro halo of 2 um. Note that the platform
characterizes the macro at the typical corner only, so both corners use the
same macro timing.

The clock ``clk`` has a period of 1876 ps. Every input and output has a
maximum delay of 30% of the period (562.8 ps) and a minimum delay of 0. The
delays are measured from the clock at one register of the block that the
clock reaches without a clock gate (``-reference_pin``), so a neighbour is
taken to sit on a clock tree like this one at each corner, and an input need
not be held for the whole insertion delay of the tree. A block whose every
register sits behind its own clock gate, such as a demapper slice, measures
them from one of its gated registers instead, because the registers on the
other side of its ports are on the same balanced tree.

The resets (``rst_n``, ``presetn``) are synchronous, but until placement each
one is a single unbuffered net to every control register. Their paths are
therefore false paths during synthesis, floorplan and placement, and are
timed in full from clock tree synthesis on (``syn/pnr/time_resets.tcl``).
There are no other timing exceptions.

The egress, the soft ingress, the demapper's input stage, the soft bank
column and the hard build's whole frame store are repaired with a hold
margin of 10 ps (``HOLD_SLACK_MARGIN``), and the hard bank column with
20 ps. Without it, inputs of each ended up to 4 ps short of hold at the fast
corner once the routed wires were extracted (with 10 ps, one write-data
input of the hard bank column still ended 0.02 ps short).

Frame store
~~~~~~~~~~~

The frame store is laid out as the blocks that it repeats. One bank column
stands for all 16, because ``BANK`` changes only constants (its address
skew and which half of a staircase stripe it holds), and one lane end for
all 16. The columns and lane ends meet only through registered crossings,
so the paths between them are the wires from a register to a register. Each
column and each lane end registers its own copy of ``rst_n`` for the same
reason. The allocator and one channel bank and one state bank of the RAM
wrapper are laid out as well.

* The bank column places its macros with
  ``syn/pnr/place_fbuf_col_macros.tcl`` in a grid of one column a slice and
  one row a frame set, because the four sets of a slice share its write data.
  The channel slices come first, and the grid columns are placed in pairs
  with channels between them. The hard column's core is sized for 20%,
  because at 40% its rows of macros and their channels are taller than the
  core. Its hold is repaired after clock tree synthesis with a larger buffer
  allowance (``syn/pnr/repair_hold.tcl``).
* The two RAM banks, the egress block store and the encoder's block store
  place their macros in two columns back to back with the pins facing
  outward (``syn/pnr/place_macros.tcl``), because the flow's
  macro placer put them against the die edge with a channel of 4 to 5 um that
  could not carry the nets that cross it. Their hold is repaired as in the
  bank column, because a macro input must be held for 50 ps after the clock
  and a port with a minimum delay of 0 gives about 17 ps.
* The hard build's whole frame store places its 128 macros with
  ``syn/pnr/place_fbuf_macros.tcl``. Each bank column gets a column of eight
  macros, with the channel macros of the four frame sets in the lower half
  and the state macros in the upper half. The columns are placed in pairs,
  back to back with the pins facing outward, and every channel between
  columns, rows and the core edge is of one width. The core is sized for 20%
  (a die of 1,069 um square), which gives channels of about 58 um beside the
  columns and 77 um beside the rows, because at 40% global routing ran short
  of tracks.
* The whole store's pins are placed in regions
  (``syn/pnr/place_fbuf_pins.tcl``). Each bank column's ingress data
  (``ch_wr_data``) and egress read data (``eg_rd_h``) enter and leave at the
  bottom edge below its own macros, so the ingress data runs up beside its
  channel macros. Each lane end's engine words (``eng_in_ch``,
  ``eng_in_st``, ``eng_in_lane`` and ``eng_out_st``) take a sixteenth of the
  top edge, as the engine's lanes would sit beside the store, and the
  requests and other controls take the middle quarter of the top edge, where
  no column or lane end is more than half the die away. Left to the pin
  placer, the pins of one lane end spread over the die and pulled its
  registers apart. In that layout 178 endpoints missed setup after global
  routing, and the router left 80 violations. The whole store is placed
  with the timing-driven passes of global placement, which took about
  3 minutes on four cores.

Both frame-store macro scripts stop with an error if they cannot read the
set and store from a macro's name or if two macros would take the same place.
The bank column's script also stops when the core is too small for its grid,
and the whole store's script when a channel would be narrower than 10 um.

Blocks
------

A unit is laid out whole where it synthesizes to at most 40,000 cells.
Larger units are laid out at a reduced size where they have one, or as their
sub-units. The ingress and egress have no reduced size, because the beat
width is a fixed definition in ``mgw_defs.vh``, so both are laid out whole.
The hard build adds the blocks that differ from the soft build. In the
register file, the scheduler, the egress and the demapper's register file,
``HARD`` only ties a constant or removes logic (the build bit of the BUILD
register, the scheduler's weight-order check) or is unused, so the soft
layout of each stands for both builds.

.. list-table::
   :header-rows: 1

   * - Block
     - Top and parameters
     - Size laid out
   * - ``mgw_regs``
     - ``mgw_regs``, HARD=0
     - Whole unit
   * - ``mgw_mon``
     - ``mgw_mon``
     - Whole unit
   * - ``mgw_sched``
     - ``mgw_sched``, HARD=0
     - Whole unit
   * - ``mgw_sabm``, ``mgw_sabm_hard``
     - ``mgw_sabm``, HARD=0 and 1
     - Lane sub-unit
   * - ``mgw_bdd``, ``mgw_bdd_hard``
     - ``mgw_bdd``, HARD=0 and 1
     - Lane sub-unit
   * - ``mgw_lane``, ``mgw_lane_hard``
     - ``mgw_lane``, HARD=0 and 1
     - Whole unit (the soft lane is past 40,000 cells)
   * - ``mgw_engine``, ``mgw_engine_hard``
     - ``mgw_engine``, HARD=0 and 1, LANES=4
     - Whole engine at reduced size (4 of 16 lanes)
   * - ``mgw_ingress``, ``mgw_ingress_hard``
     - ``mgw_ingress``, HARD=0 and 1
     - Whole unit (the soft ingress is past 40,000 cells)
   * - ``mgw_egress``
     - ``mgw_egress``, HARD=0
     - Whole unit, past 40,000 cells, with the macros of the staircase
       block store (7 of 8: synthesis removes the macro of tile column 7,
       which holds only parity columns and is never sent)
   * - ``mgw_enc``
     - ``mgw_enc``
     - Whole unit, with the 8 macros of the staircase block store
   * - ``mgw_alloc``
     - ``mgw_alloc``
     - Frame-store sub-unit
   * - ``mgw_fbuf_col``, ``mgw_fbuf_col_hard``
     - ``mgw_fbuf_col``, HARD=0 and 1, BANK=0
     - One of 16 bank columns, with the 24 (soft) or 8 (hard) macros of its
       bank in all four frame sets
   * - ``mgw_fbuf_lane``, ``mgw_fbuf_lane_hard``
     - ``mgw_fbuf_lane``, HARD=0 and 1
     - One of 16 lane ends
   * - ``mgw_ram_ch``
     - ``mgw_ram_sp``, DEPTH=16, WIDTH=1024
     - One channel bank of a frame set, 4 macros
   * - ``mgw_ram_st``
     - ``mgw_ram_sp``, DEPTH=16, WIDTH=512
     - One state bank of a frame set, 2 macros
   * - ``mgw_fbuf_hard``
     - ``mgw_fbuf``, HARD=1
     - Whole unit in the hard build, 128 macros, as the soft frame store's
       reduced size. It also holds the store's own request registers, which
       are the same in both builds.

Results
-------

The table gives the routed figures of each block at 533 MHz from the run
of plain ``make synth`` and then plain ``make pnr`` on a clean clone of
commit ad435bb, as ``scripts/pnr_report.py`` read them. Slack is in ps after extraction of the
routed wires. Cells count every placed cell but fill and tap cells, and area
is the area of those cells. Every block passes, so its total negative slack
is 0, and every routed netlist was proved equal to its RTL in the same run.
The demapper's blocks are in their own table below. An earlier run at
commit d23a794, whose RTL differs only in two comments (``mgw_fbuf_lane.v``
and ``mgw_dm_in_gear.v``), gave the same figures. The RTL has not changed
since commit ad435bb.

.. list-table::
   :header-rows: 1

   * - Block
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Unrouted nets
     - DRC
     - Cells
     - Area (um²)
     - Utilization
     - RTL commit
     - Make target
   * - ``mgw_regs``
     - +192.1
     - +21.6
     - +483.6
     - +8.2
     - 0
     - 0
     - 2,888
     - 313
     - 63%
     - ad435bb
     - ``make pnr-mgw_regs``
   * - ``mgw_mon``
     - +682.3
     - +31.4
     - +1015.8
     - +8.6
     - 0
     - 0
     - 11,646
     - 1,575
     - 45%
     - ad435bb
     - ``make pnr-mgw_mon``
   * - ``mgw_bdd``
     - +646.0
     - +21.6
     - +990.4
     - +8.4
     - 0
     - 0
     - 4,049
     - 485
     - 44%
     - ad435bb
     - ``make pnr-mgw_bdd``
   * - ``mgw_enc``
     - +295.7
     - +21.0
     - +529.4
     - +7.6
     - 0
     - 0
     - 71,533
     - 22,482
     - 42%
     - ad435bb
     - ``make pnr-mgw_enc``
   * - ``mgw_alloc``
     - +945.9
     - +37.1
     - +1137.4
     - +16.8
     - 0
     - 0
     - 94
     - 11
     - 56%
     - ad435bb
     - ``make pnr-mgw_alloc``
   * - ``mgw_fbuf_col``
     - +904.8
     - +14.0
     - +1122.8
     - +13.3
     - 0
     - 0
     - 20,626
     - 40,391
     - 41%
     - ad435bb
     - ``make pnr-mgw_fbuf_col``
   * - ``mgw_ram_ch``
     - +1058.5
     - +60.4
     - +1074.9
     - +6.0
     - 0
     - 0
     - 5,159
     - 6,719
     - 43%
     - ad435bb
     - ``make pnr-mgw_ram_ch``
   * - ``mgw_ram_st``
     - +1066.4
     - +53.8
     - +1080.3
     - +4.1
     - 0
     - 0
     - 2,591
     - 3,368
     - 43%
     - ad435bb
     - ``make pnr-mgw_ram_st``
   * - ``mgw_bdd_hard``
     - +646.7
     - +21.6
     - +990.4
     - +7.0
     - 0
     - 0
     - 2,355
     - 299
     - 45%
     - ad435bb
     - ``make pnr-mgw_bdd_hard``
   * - ``mgw_egress``
     - +392.5
     - +22.0
     - +575.1
     - +9.3
     - 0
     - 0
     - 157,623
     - 33,028
     - 44%
     - ad435bb
     - ``make pnr-mgw_egress``
   * - ``mgw_engine``
     - +274.2
     - +27.6
     - +320.7
     - +7.4
     - 0
     - 0
     - 198,052
     - 25,559
     - 44%
     - ad435bb
     - ``make pnr-mgw_engine``
   * - ``mgw_engine_hard``
     - +303.8
     - +25.8
     - +336.8
     - +7.8
     - 0
     - 0
     - 67,031
     - 9,968
     - 44%
     - ad435bb
     - ``make pnr-mgw_engine_hard``
   * - ``mgw_fbuf_col_hard``
     - +1023.8
     - +22.6
     - +1185.2
     - +10.0
     - 0
     - 0
     - 7,895
     - 13,715
     - 21%
     - ad435bb
     - ``make pnr-mgw_fbuf_col_hard``
   * - ``mgw_fbuf_lane``
     - +1011.2
     - +7.5
     - +1162.2
     - +2.6
     - 0
     - 0
     - 24,616
     - 3,028
     - 48%
     - ad435bb
     - ``make pnr-mgw_fbuf_lane``
   * - ``mgw_fbuf_lane_hard``
     - +1025.4
     - +10.8
     - +1171.3
     - +1.4
     - 0
     - 0
     - 8,927
     - 1,111
     - 48%
     - ad435bb
     - ``make pnr-mgw_fbuf_lane_hard``
   * - ``mgw_fbuf_hard``
     - +204.8
     - +28.2
     - +625.5
     - +12.0
     - 0
     - 0
     - 379,359
     - 247,533
     - 22%
     - ad435bb
     - ``make pnr-mgw_fbuf_hard``
   * - ``mgw_ingress``
     - +341.6
     - +24.3
     - +550.2
     - +10.0
     - 0
     - 0
     - 166,852
     - 20,529
     - 46%
     - ad435bb
     - ``make pnr-mgw_ingress``
   * - ``mgw_ingress_hard``
     - +398.5
     - +20.9
     - +577.9
     - +6.9
     - 0
     - 0
     - 25,896
     - 3,436
     - 47%
     - ad435bb
     - ``make pnr-mgw_ingress_hard``
   * - ``mgw_lane``
     - +312.6
     - +23.9
     - +341.5
     - +9.3
     - 0
     - 0
     - 47,784
     - 6,278
     - 43%
     - ad435bb
     - ``make pnr-mgw_lane``
   * - ``mgw_lane_hard``
     - +305.5
     - +23.2
     - +337.3
     - +10.6
     - 0
     - 0
     - 16,351
     - 2,442
     - 44%
     - ad435bb
     - ``make pnr-mgw_lane_hard``
   * - ``mgw_sabm``
     - +321.1
     - +20.2
     - +346.9
     - +5.2
     - 0
     - 0
     - 44,327
     - 5,877
     - 44%
     - ad435bb
     - ``make pnr-mgw_sabm``
   * - ``mgw_sabm_hard``
     - +317.1
     - +6.8
     - +343.2
     - +1.6
     - 0
     - 0
     - 14,862
     - 2,224
     - 45%
     - ad435bb
     - ``make pnr-mgw_sabm_hard``
   * - ``mgw_sched``
     - +93.7
     - +29.4
     - +434.1
     - +7.7
     - 0
     - 0
     - 10,447
     - 1,458
     - 44%
     - ad435bb
     - ``make pnr-mgw_sched``

The area of a block with macros includes its macros.
The fast-corner hold slack is the closest figure of most blocks, because each
input port has a minimum delay of 0.

Demapper
--------

The demapper is laid out as six blocks with the settings and constraints of
the decoder's blocks. Its input stage and register file are laid out whole,
and its output stage whole in each build. The 96 symbol units sit in 24
slices of four, each slice with its own table copy and clock gate, and one
slice is laid out whole in each build. ``mgw_demap`` itself holds only the
wiring between these blocks. The register file decodes the applied table into the picks that the slices load,
and the output stage counts the saturated LLRs of each word it takes.

.. list-table::
   :header-rows: 1

   * - Block
     - Top and parameters
     - Size laid out
   * - ``mgw_dm_in``
     - ``mgw_dm_in``
     - Whole unit
   * - ``mgw_dm_out``
     - ``mgw_dm_out``, HARD=0
     - Whole unit
   * - ``mgw_dm_out_hard``
     - ``mgw_dm_out``, HARD=1
     - Whole unit, hard build
   * - ``mgw_dm_regs``
     - ``mgw_dm_regs``, HARD=0
     - Whole unit
   * - ``mgw_dm_slice4``
     - ``mgw_dm_slice``, HARD=0, UNITS=4
     - One slice of 4 units, with its table copy and clock gate
   * - ``mgw_dm_slice4_hard``
     - ``mgw_dm_slice``, HARD=1, UNITS=4
     - One slice of 4 units, with its table copy and clock gate, hard build

Every register of a slice sits behind the slice's clock gate, so its port
delays are measured from one of its gated registers (see Settings). Hold
repair would otherwise have to hold every input of the slice for the whole
insertion delay of the gated tree, which filled the rows with hold buffers.

.. list-table::
   :header-rows: 1

   * - Block
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Unrouted nets
     - DRC
     - Cells
     - Area (um²)
     - Utilization
     - RTL commit
     - Make target
   * - ``mgw_dm_in``
     - +657.8
     - +13.2
     - +701.4
     - +5.9
     - 0
     - 0
     - 114,218
     - 15,978
     - 46%
     - ad435bb
     - ``make pnr-mgw_dm_in``
   * - ``mgw_dm_out``
     - +133.2
     - +30.8
     - +451.2
     - +18.4
     - 0
     - 0
     - 134,100
     - 17,239
     - 45%
     - ad435bb
     - ``make pnr-mgw_dm_out``
   * - ``mgw_dm_out_hard``
     - +255.8
     - +14.8
     - +508.0
     - +2.9
     - 0
     - 0
     - 20,293
     - 2,718
     - 45%
     - ad435bb
     - ``make pnr-mgw_dm_out_hard``
   * - ``mgw_dm_regs``
     - +124.4
     - +38.3
     - +442.3
     - +12.6
     - 0
     - 0
     - 36,627
     - 4,698
     - 46%
     - ad435bb
     - ``make pnr-mgw_dm_regs``
   * - ``mgw_dm_slice4``
     - +258.9
     - +15.3
     - +311.3
     - +6.3
     - 0
     - 0
     - 136,372
     - 18,226
     - 43%
     - ad435bb
     - ``make pnr-mgw_dm_slice4``
   * - ``mgw_dm_slice4_hard``
     - +256.4
     - +23.4
     - +326.4
     - +8.3
     - 0
     - 0
     - 119,382
     - 16,076
     - 43%
     - ad435bb
     - ``make pnr-mgw_dm_slice4_hard``

Not laid out
------------

The following are not laid out, so their timing with placed wires is not
known:

* The soft frame store as a whole. Its 16 bank columns and 16 lane ends are
  laid out one of each, and the wiring between them runs from register to
  register. Its own request registers are laid out in the hard build's whole
  store.
* The full-size top level of either build: ``mgw_top``, ``mgw_rx`` and the
  wiring between the units. Apart from wiring, the two tops hold the APB read
  select of the two register files and the OR of their interrupts in
  ``mgw_rx``, and three OR gates of event inputs in ``mgw_top``, about 45
  cells.
